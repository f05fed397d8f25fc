// Row adder tree of the array with the row accumulator behind it. Every level
// is registered, so each stage holds a single carry-propagate add.
module smo_cmac_tree
  import smo_pkg::*;
  import smo_cmac_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // enables, one stage ahead of use
    input  logic                              level1_en_s3,
    input  logic                              level2_en_s4,
    input  logic                              level3_en_s5,
    input  logic                              acc_en_s6,
    input  logic                              acc_first_s6,
    input  smo_cmac_sum_t [SMO_CMAC_COLS-1:0] sum_s4,
    output smo_cacc_t                         row_sum_s8
);

  localparam int unsigned L1_W = SMO_CMAC_SUM_W + 1;
  localparam int unsigned L2_W = SMO_CMAC_SUM_W + 2;
  localparam int unsigned L3_W = SMO_CMAC_SUM_W + 3;

  logic signed [L1_W-1:0] level1_re_q  [4];
  logic signed [L1_W-1:0] level1_im_q  [4];
  logic signed [L2_W-1:0] level2_re_q  [2];
  logic signed [L2_W-1:0] level2_im_q  [2];
  logic signed [L3_W-1:0] level3_re_q;
  logic signed [L3_W-1:0] level3_im_q;
  smo_cacc_t              acc_q;

  // The row keeps its own copy of the enables, so that the array's control
  // does not fan out into all eight trees.
  (* keep *)
  logic                   level1_en_s4;
  (* keep *)
  logic                   level2_en_s5;
  (* keep *)
  logic                   level3_en_s6;
  (* keep *)
  logic                   acc_en_s7;
  (* keep *)
  logic                   acc_first_s7;

  // Local enables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level1_en_s4 <= 1'b0;
      level2_en_s5 <= 1'b0;
      level3_en_s6 <= 1'b0;
      acc_en_s7    <= 1'b0;
      acc_first_s7 <= 1'b0;
    end else begin
      level1_en_s4 <= level1_en_s3;
      level2_en_s5 <= level2_en_s4;
      level3_en_s6 <= level3_en_s5;
      acc_en_s7    <= acc_en_s6;
      acc_first_s7 <= acc_first_s6;
    end
  end

  // Level 1
  for (genvar n = 0; n < 4; n++) begin : g_level1
    always_ff @(posedge clk) begin
      if (level1_en_s4) begin
        level1_re_q[n] <= L1_W'(sum_s4[2*n].re) + L1_W'(sum_s4[2*n+1].re);
        level1_im_q[n] <= L1_W'(sum_s4[2*n].im) + L1_W'(sum_s4[2*n+1].im);
      end
    end
  end

  // Level 2
  for (genvar n = 0; n < 2; n++) begin : g_level2
    always_ff @(posedge clk) begin
      if (level2_en_s5) begin
        level2_re_q[n] <= L2_W'(level1_re_q[2*n]) + L2_W'(level1_re_q[2*n+1]);
        level2_im_q[n] <= L2_W'(level1_im_q[2*n]) + L2_W'(level1_im_q[2*n+1]);
      end
    end
  end

  // Level 3
  always_ff @(posedge clk) begin
    if (level3_en_s6) begin
      level3_re_q <= L3_W'(level2_re_q[0]) + L3_W'(level2_re_q[1]);
      level3_im_q <= L3_W'(level2_im_q[0]) + L3_W'(level2_im_q[1]);
    end
  end

  // Row accumulator over the words of one RE
  always_ff @(posedge clk) begin
    if (acc_en_s7) begin
      acc_q.re <= (acc_first_s7 ? '0 : acc_q.re) + SMO_ACC_W'(level3_re_q);
      acc_q.im <= (acc_first_s7 ? '0 : acc_q.im) + SMO_ACC_W'(level3_im_q);
    end
  end

  assign row_sum_s8 = acc_q;

endmodule
