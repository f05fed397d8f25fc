// Assertions of smo_idft_tw, bound into every instance
module smo_idft_tw_chk
  import smo_pkg::*;
  import smo_idft_tw_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      req_valid,
    input logic        [SMO_IDFT_TW_LANES-1:0][SMO_IDFT_ANGLE_W-1:0] angle,
    input logic        [ SMO_IDFT_START_W-1:0]                       start,
    input logic        [SMO_IDFT_TW_LANES-1:0]                       lane_valid,
    input logic                                                      res_valid,
    input smo_cint16_t [SMO_IDFT_TW_LANES-1:0]                       twiddle
);

  localparam int unsigned LAT = SMO_IDFT_TW_LAT;
  localparam int unsigned AGE_W = $clog2(LAT + 1);
  localparam logic signed [SMO_IQ_W-1:0] PART_MAX = 16'sd32766;

  logic [AGE_W-1:0] age_q;
  logic [  LAT-1:0] sent_q;

  // Cycles since reset, up to the latency, and the requests of the last LAT cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q  <= '0;
      sent_q <= '0;
    end else begin
      if (age_q != AGE_W'(LAT)) age_q <= age_q + 1'b1;
      sent_q <= {sent_q[LAT-2:0], req_valid};
    end
  end

  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_valid))
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft_tw: unknown request valid");
  end

  a_req_operands_known :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !$isunknown(
      {angle, start, lane_valid}
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft_tw: request with unknown angle, start or lanes");
  end

  // A start above the unit start could give a part of 32768 or leave the 20-bit rotation
  a_start_bound :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> start <= SMO_IDFT_UNIT_START)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft_tw: start %0d above %0d", start, SMO_IDFT_UNIT_START);
  end

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_q == AGE_W'(LAT) |-> res_valid == sent_q[LAT-1])
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft_tw: result not exactly %0d cycles after its request", LAT);
  end

  a_no_early_result :
  assert property (@(posedge clk) disable iff (!rst_n) age_q != AGE_W'(LAT) |-> !res_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft_tw: result sooner than %0d cycles after reset", LAT);
  end

  for (genvar l = 0; l < SMO_IDFT_TW_LANES; l++) begin : g_lane
    a_part_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        res_valid |-> twiddle[l].re >= -PART_MAX && twiddle[l].re <= PART_MAX &&
        twiddle[l].im >= -PART_MAX && twiddle[l].im <= PART_MAX)
    else begin
      smo_chk_pkg::failed();
      $error("smo_idft_tw: lane %0d twiddle (%0d, %0d) beyond 32766", l, twiddle[l].re,
             twiddle[l].im);
    end
  end

endmodule

bind smo_idft_tw smo_idft_tw_chk #(.TAG_W(TAG_W)) u_chk (.*);
