// Stand-in for the twiddle pipeline in the unit testbench: the rotation of the arithmetic specification,
// computed at the request and delayed by a fixed latency
module smo_idft_tw
  import smo_pkg::*;
#(
    parameter int unsigned TAG_W   = 16,
    parameter int unsigned LATENCY = 20
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          req_valid,
    input  logic        [      7:0][31:0] angle,
    input  logic        [     14:0]       start,
    input  logic        [      7:0]       lane_valid,
    input  logic        [TAG_W-1:0]       req_tag,
    output logic                          res_valid,
    output smo_cint16_t [      7:0]       twiddle,
    output logic        [TAG_W-1:0]       res_tag
);

  localparam int STEP_ANGLE[16] = '{
      536870912,
      316933406,
      167458907,
      85004756,
      42667331,
      21354465,
      10679838,
      5340245,
      2670163,
      1335087,
      667544,
      333772,
      166886,
      83443,
      41722,
      20861
  };

  logic                    valid_q[LATENCY];
  smo_cint16_t [      7:0] value_q[LATENCY];
  logic        [TAG_W-1:0] tag_q  [LATENCY];

  function automatic smo_cint16_t rotate(input logic [31:0] a, input logic [14:0] x0);
    longint x, y, z, d, xn, yn, tr, ti, t;
    logic [31:0] biased;
    int quarter;
    smo_cint16_t out;
    biased = a + 32'h2000_0000;
    quarter = int'(biased[31:30]);
    z = longint'({2'b00, biased[29:0]}) - longint'(32'h2000_0000);
    x = 16 * longint'(x0);
    y = 0;
    for (int i = 0; i < 16; i++) begin
      d  = z >= 0 ? 1 : -1;
      xn = x - d * (y >>> i);
      yn = y + d * (x >>> i);
      z  = z - d * STEP_ANGLE[i];
      x  = xn;
      y  = yn;
    end
    tr = (x + 8) >>> 4;
    ti = (y + 8) >>> 4;
    for (int q = 0; q < quarter; q++) begin
      t  = tr;
      tr = -ti;
      ti = t;
    end
    out.re = 16'(tr);
    out.im = 16'(ti);
    return out;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < LATENCY; s++) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[0] <= req_valid;
      for (int s = 1; s < LATENCY; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 8; c++) begin
      value_q[0][c] <= lane_valid[c] ? rotate(angle[c], start) : '0;
    end
    tag_q[0] <= req_tag;
    for (int s = 1; s < LATENCY; s++) begin
      value_q[s] <= value_q[s-1];
      tag_q[s]   <= tag_q[s-1];
    end
  end

  assign res_valid = valid_q[LATENCY-1];
  assign twiddle   = value_q[LATENCY-1];
  assign res_tag   = tag_q[LATENCY-1];

endmodule
