// Twiddle generator of smo_idft. Each lane turns the start value (x, 0) by its binary angle a, a fraction
// of a turn in 32 bits, and gives the result as 16-bit I and Q, eight lanes a cycle at a fixed latency.
// We split off the nearest quarter turn, turn the rest of at most an eighth of a turn in 16 shift-and-add
// steps, round by 4 bits and then apply the quarter turns exactly. A lane whose lane_valid
// bit is clear gives zero.
module smo_idft_tw
  import smo_pkg::*;
  import smo_idft_tw_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      req_valid,
    input  logic        [SMO_IDFT_TW_LANES-1:0][SMO_IDFT_ANGLE_W-1:0] angle,
    input  logic        [ SMO_IDFT_START_W-1:0]                       start,
    input  logic        [SMO_IDFT_TW_LANES-1:0]                       lane_valid,
    input  logic        [            TAG_W-1:0]                       req_tag,
    output logic                                                      res_valid,
    output smo_cint16_t [SMO_IDFT_TW_LANES-1:0]                       twiddle,
    output logic        [            TAG_W-1:0]                       res_tag
);

  localparam int unsigned LANES = SMO_IDFT_TW_LANES;
  localparam int unsigned STAGES = SMO_IDFT_ROT_STAGES;
  localparam int unsigned XY_W = SMO_IDFT_ROT_XY_W;
  localparam int unsigned Z_W = SMO_IDFT_ROT_Z_W;
  localparam int unsigned REST_W = SMO_IDFT_ANGLE_W - SMO_IDFT_QUARTER_W;
  localparam int unsigned IN_SHIFT = SMO_IDFT_ROT_IN_SHIFT;
  localparam logic signed [XY_W-1:0] ROUND_HALF = XY_W'(1 << (IN_SHIFT - 1));

  typedef logic [SMO_IDFT_QUARTER_W-1:0] quarter_t;

  // Directions of two steps, bit 0 first, set where the step turns back
  typedef logic [1:0] turns_t;

  // Stage 0 is the request itself
  logic                     valid_s       [STAGES+1];
  logic         [LANES-1:0] lane_s        [STAGES+1];
  logic         [TAG_W-1:0] tag_s         [STAGES+1];
  quarter_t                 quarter_s     [STAGES+1] [LANES];
  smo_idft_xy_t             xy_s          [STAGES+1] [LANES];
  logic signed  [  Z_W-1:0] z_s           [  STAGES] [LANES];
  turns_t                   turns_s       [1:STAGES] [LANES];

  logic                     out_valid_q;
  smo_cint16_t  [LANES-1:0] out_twiddle_q;
  logic         [TAG_W-1:0] out_tag_q;

  // One shift-and-add step in a known direction
  function automatic smo_idft_xy_t rotate(input smo_idft_xy_t v, input int unsigned i,
                                          input logic back);
    smo_idft_xy_t r;
    if (!back) begin
      r.x = v.x - (v.y >>> i);
      r.y = v.y + (v.x >>> i);
    end else begin
      r.x = v.x + (v.y >>> i);
      r.y = v.y - (v.x >>> i);
    end
    return r;
  endfunction

  // Steps i and i + 1
  function automatic smo_idft_xy_t rotate_pair(input smo_idft_xy_t v, input int unsigned i,
                                               input turns_t turns);
    return rotate(rotate(v, i, turns[0]), i + 1, turns[1]);
  endfunction

  // From stage 2 on, stage s holds the angle left after step 2s - 2. After step k that lies in
  // [-A(k-1), A(k-1)), so it fits in 34 - 2s bits, and the adds of a stage are exact in that width.
  function automatic int unsigned rest_width(input int unsigned s);
    return s <= 1 ? REST_W : REST_W + 4 - 2 * s;
  endfunction

  // rnd(v, 4), which the start value's bound keeps within 16 bits
  function automatic logic signed [SMO_IQ_W-1:0] round_part(input logic signed [XY_W-1:0] v);
    return SMO_IQ_W'((v + ROUND_HALF) >>> IN_SHIFT);
  endfunction

  // Quarter turn and rest of the angle
  assign valid_s[0] = req_valid;
  assign lane_s[0]  = lane_valid;
  assign tag_s[0]   = req_tag;

  for (genvar l = 0; l < LANES; l++) begin : g_split
    // h = floor((a + 2^29) / 2^30) mod 4, and the rest is the low 30 bits of a read as signed
    assign quarter_s[0][l] = angle[l][SMO_IDFT_ANGLE_W-1-:SMO_IDFT_QUARTER_W] + quarter_t'(angle[l][REST_W-1]);
    assign xy_s[0][l].x = XY_W'(start) <<< IN_SHIFT;
    assign xy_s[0][l].y = '0;
    assign z_s[0][l] = Z_W'($signed(angle[l][REST_W-1:0]));
  end

  // Rotation stages. X and Y take step 0 in stage 1, step 1 in stage 2, two steps a stage from then on and
  // the last two with the rounding, always in directions that a stage before settled. The angle runs a
  // stage ahead: from stage 2 on each stage takes two step angles off z and finds the directions of the
  // next two steps, the second from both ways side by side.
  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      smo_idft_xy_t turned;

      if (s == 1) begin : g_step0
        assign turned = rotate(xy_s[0][l], 0, z_s[0][l][Z_W-1]);
      end else if (s == 2) begin : g_step1
        assign turned = rotate(xy_s[1][l], 1, turns_s[1][l][1]);
      end else begin : g_steps
        assign turned = rotate_pair(xy_s[s-1][l], 2 * s - 4, turns_s[s-1][l]);
      end

      always_ff @(posedge clk) begin
        if (valid_s[s-1] && lane_s[s-1][l]) begin
          xy_s[s][l]      <= turned;
          quarter_s[s][l] <= quarter_s[s-1][l];
        end
      end
    end

    if (s == 1) begin : g_hold
      for (genvar l = 0; l < LANES; l++) begin : g_lane
        always_ff @(posedge clk) begin
          if (valid_s[0] && lane_s[0][l]) begin
            z_s[1][l] <= z_s[0][l];
          end
        end

        // The rest r lies in [-2^29, 2^29), so r - 2^29 is always negative and r + 2^29 never is, and
        // step 1 always turns against step 0
        assign turns_s[1][l] = {!z_s[1][l][REST_W-1], z_s[1][l][REST_W-1]};
      end
    end else begin : g_ahead
      localparam int unsigned J = 2 * s - 4;
      localparam int unsigned W = rest_width(s - 1);
      localparam logic signed [W-1:0] BOTH = W'(SMO_IDFT_ROT_ANGLE[J] + SMO_IDFT_ROT_ANGLE[J+1]);
      localparam logic signed [W-1:0] SPLIT = W'(SMO_IDFT_ROT_ANGLE[J] - SMO_IDFT_ROT_ANGLE[J+1]);
      localparam logic signed [W-1:0] NEXT = W'(SMO_IDFT_ROT_ANGLE[J+2]);

      for (genvar l = 0; l < LANES; l++) begin : g_lane
        logic signed [W-1:0] rest;
        logic signed [W-1:0] taken;
        logic signed [W-1:0] left;
        logic signed [W-1:0] left_on;
        logic signed [W-1:0] left_back;

        assign rest = z_s[s-1][l][W-1:0];

        // Both step angles
        always_comb begin
          case (turns_s[s-1][l])
            2'b00:   taken = -BOTH;
            2'b01:   taken = SPLIT;
            2'b10:   taken = -SPLIT;
            default: taken = BOTH;
          endcase
        end

        // Angle left and the directions of the next two steps
        assign left      = rest + taken;
        assign left_on   = rest + taken - NEXT;
        assign left_back = rest + taken + NEXT;

        always_ff @(posedge clk) begin
          if (valid_s[s-1] && lane_s[s-1][l]) begin
            turns_s[s][l] <= {left[W-1] ? left_back[W-1] : left_on[W-1], left[W-1]};
          end
        end

        if (s < STAGES) begin : g_keep
          always_ff @(posedge clk) begin
            if (valid_s[s-1] && lane_s[s-1][l]) begin
              z_s[s][l] <= Z_W'(left);
            end
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s[s] <= 1'b0;
        lane_s[s]  <= '0;
      end else begin
        valid_s[s] <= valid_s[s-1];
        if (valid_s[s-1]) begin
          lane_s[s] <= lane_s[s-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (valid_s[s-1]) begin
        tag_s[s] <= tag_s[s-1];
      end
    end
  end

  // Last two steps, rounding and quarter turns
  for (genvar l = 0; l < LANES; l++) begin : g_out
    smo_idft_xy_t last;
    smo_cint16_t  rounded;
    smo_cint16_t  turned;

    assign last       = rotate_pair(xy_s[STAGES][l], SMO_IDFT_ROT_STEPS - 2, turns_s[STAGES][l]);
    assign rounded.re = round_part(last.x);
    assign rounded.im = round_part(last.y);

    always_comb begin
      case (quarter_s[STAGES][l])
        2'd1: begin
          turned.re = -rounded.im;
          turned.im = rounded.re;
        end
        2'd2: begin
          turned.re = -rounded.re;
          turned.im = -rounded.im;
        end
        2'd3: begin
          turned.re = rounded.im;
          turned.im = -rounded.re;
        end
        default: turned = rounded;
      endcase
    end

    always_ff @(posedge clk) begin
      if (valid_s[STAGES]) begin
        out_twiddle_q[l] <= lane_s[STAGES][l] ? turned : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid_s[STAGES];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[STAGES]) begin
      out_tag_q <= tag_s[STAGES];
    end
  end

  assign res_valid = out_valid_q;
  assign twiddle   = out_twiddle_q;
  assign res_tag   = out_tag_q;

endmodule
