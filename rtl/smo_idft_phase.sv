// Phase keeper of smo_idft. Lane c holds a phase index j_c below M and its binary angle a_c = j_c R_M mod
// 2^32 for the twiddle generator. A step or a stride adds its pair (d, d R_M) to every lane modulo
// (M, M R_M), and a load puts c times the step into lane c and eight times it into the stride, each from
// shifts, adds and its own wrap count, so the angles stay exact without a multiplier.
module smo_idft_phase
  import smo_pkg::*;
  import smo_tp_sizes_pkg::*;
  import smo_idft_tw_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       size_valid,
    input  logic               [SMO_TP_SIZE_IDX_W-1:0] size_index,
    input  smo_idft_phase_op_e                         op,
    input  smo_idft_phase_t                            op_step,
    output smo_idft_phase_t    [SMO_IDFT_TW_LANES-1:0] lane,
    output smo_idft_phase_t                            stride,
    output smo_idft_phase_t                            unit,
    output smo_idft_phase_t                            modulus
);

  localparam int unsigned LANES = SMO_IDFT_TW_LANES;
  localparam int unsigned PHASE_W = SMO_IDFT_PHASE_W;
  localparam int unsigned ANGLE_W = SMO_IDFT_ANGLE_W;
  localparam int unsigned SIZE_SLOTS = 2 ** SMO_TP_SIZE_IDX_W;
  localparam int unsigned WIDE_W = PHASE_W + 4;
  localparam int unsigned WRAP_W = SMO_IDFT_WRAP_W;

  // Eight times an index below M, with a sign
  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [ANGLE_W-1:0] angle_t;

  // (a + b) mod (M, M R_M), for a and b below M
  function automatic smo_idft_phase_t add_mod(input smo_idft_phase_t a, input smo_idft_phase_t b,
                                              input smo_idft_phase_t m);
    logic            [PHASE_W:0] sum;
    logic            [PHASE_W:0] over;
    smo_idft_phase_t             r;
    sum  = {1'b0, a.phase} + {1'b0, b.phase};
    over = sum - {1'b0, m.phase};
    if (!over[PHASE_W]) begin
      r.phase = over[PHASE_W-1:0];
      r.angle = a.angle + b.angle - m.angle;
    end else begin
      r.phase = sum[PHASE_W-1:0];
      r.angle = a.angle + b.angle;
    end
    return r;
  endfunction

  // c times a pair below M, for c up to 8. The wrap count w = floor(c d / M) is the number of k below c with
  // c d >= k M, so all compares run side by side and the angle needs one subtract of w M R_M.
  function automatic smo_idft_phase_t times(input smo_idft_phase_t step, input int unsigned c,
                                            input wide_t [LANES-1:0] phase_times,
                                            input angle_t [LANES-1:0] angle_times);
    wide_t           product;
    wide_t           rest;
    int unsigned     wraps;
    smo_idft_phase_t r;
    product = WIDE_W'(c) * WIDE_W'(step.phase);
    r.phase = product[PHASE_W-1:0];
    wraps   = 0;
    for (int unsigned k = 1; k < c; k++) begin
      rest = product - phase_times[k];
      if (!rest[WIDE_W-1]) begin
        r.phase = rest[PHASE_W-1:0];
        wraps   = k;
      end
    end
    r.angle = ANGLE_W'(c) * step.angle - angle_times[wraps];
    return r;
  endfunction

  smo_tp_size_t                                 size_entry;
  logic            [SIZE_SLOTS-1:0][WRAP_W-1:0] wrap_angle;
  logic                                         unused_size;
  smo_idft_phase_t                              unit_q;
  logic            [   PHASE_W-1:0]             modulus_phase_q;
  logic            [    WRAP_W-1:0]             wrap_q;
  smo_idft_phase_t                              modulus_pair;
  wide_t           [     LANES-1:0]             phase_times;
  angle_t          [     LANES-1:0]             angle_times;
  smo_idft_phase_t [       LANES:0]             multiple;
  smo_idft_phase_t [     LANES-1:0]             lane_next;
  smo_idft_phase_t [     LANES-1:0]             lane_q;
  smo_idft_phase_t                              stride_q;

  // Size of the UE, with M R_M mod 2^32 of every size a constant of elaboration
  assign size_entry = smo_tp_size_at(size_index);
  assign unused_size = ^{size_entry.prbs, size_entry.m1, size_entry.m2, size_entry.groups,
                         size_entry.half_beats};

  // Indices past the last size give zero, as the size table does. M R_M mod 2^32 read as signed lies within
  // [-2^11, 2^11) for every size, which the checker asserts, so we hold its low bits and widen it by its sign.
  for (genvar i = 0; i < SIZE_SLOTS; i++) begin : g_wrap
    localparam smo_tp_size_t ENTRY = smo_tp_size_at(SMO_TP_SIZE_W'(i));
    assign wrap_angle[i] = WRAP_W'(64'(ENTRY.m) * 64'(ENTRY.angle_step));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_q          <= '0;
      modulus_phase_q <= '0;
      wrap_q          <= '0;
    end else if (size_valid) begin
      unit_q.phase    <= PHASE_W'(1);
      unit_q.angle    <= size_entry.angle_step;
      modulus_phase_q <= size_entry.m;
      wrap_q          <= wrap_angle[size_index];
    end
  end

  assign modulus_pair.phase = modulus_phase_q;
  assign modulus_pair.angle = ANGLE_W'($signed(wrap_q));

  // Multiples of M and of M R_M, ready long before the step
  assign phase_times[0] = '0;
  assign angle_times[0] = '0;
  for (genvar k = 1; k < LANES; k++) begin : g_times
    assign phase_times[k] = WIDE_W'(k) * WIDE_W'(modulus_pair.phase);
    assign angle_times[k] = ANGLE_W'(k) * modulus_pair.angle;
  end

  // Multiples of the step, each from its own wrap count
  assign multiple[0] = '0;
  assign multiple[1] = op_step;
  assign multiple[2] = times(op_step, 2, phase_times, angle_times);
  assign multiple[3] = times(op_step, 3, phase_times, angle_times);
  assign multiple[4] = times(op_step, 4, phase_times, angle_times);
  assign multiple[5] = times(op_step, 5, phase_times, angle_times);
  assign multiple[6] = times(op_step, 6, phase_times, angle_times);
  assign multiple[7] = times(op_step, 7, phase_times, angle_times);
  assign multiple[8] = times(op_step, 8, phase_times, angle_times);

  // Lanes
  always_comb begin
    for (int unsigned c = 0; c < LANES; c++) begin
      case (op)
        SMO_IDFT_PHASE_LOAD:   lane_next[c] = multiple[c];
        SMO_IDFT_PHASE_STEP:   lane_next[c] = add_mod(lane_q[c], op_step, modulus_pair);
        SMO_IDFT_PHASE_STRIDE: lane_next[c] = add_mod(lane_q[c], stride_q, modulus_pair);
        default:               lane_next[c] = lane_q[c];
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q <= '0;
    end else if (op != SMO_IDFT_PHASE_HOLD) begin
      lane_q <= lane_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stride_q <= '0;
    end else if (op == SMO_IDFT_PHASE_LOAD) begin
      stride_q <= multiple[LANES];
    end
  end

  assign lane    = lane_q;
  assign stride  = stride_q;
  assign unit    = unit_q;
  assign modulus = modulus_pair;

endmodule
