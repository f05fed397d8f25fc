// One complex MAC of the array: four 16x16 multipliers, complex add, 40-bit
// accumulator and four local weight registers. Control arrives already staged
// by smo_cmac, so the cell holds datapath only. The accumulator doubles as one
// link of the Gram readout chain that runs up each column.
module smo_cmac_cell
  import smo_pkg::*;
  import smo_cmac_pkg::*;
#(
    parameter bit DIAG = 1'b0
) (
    input  logic                                 clk,
    // operand select, on the operation's cycle
    input  logic                                 op_load,
    input  logic                                 op_use_reg,
    input  logic          [  SMO_CMAC_REG_W-1:0] op_reg_sel,
    input  smo_cint16_t                          op_row,
    input  smo_cint16_t                          op_col,
    // complex add
    input  logic                                 sum_en_s3,
    input  logic                                 conj_a_s3,
    input  logic                                 conj_b_s3,
    // accumulate, scale write-back and readout, driven by stage 4 control
    input  logic                                 acc_en_s4,
    input  logic                                 acc_first_s4,
    input  logic                                 gram_shift_s4,
    input  smo_cacc_t                            gram_below,
    input  logic                                 scale_wr_s4,
    input  logic                                 white_en_s4,
    input  logic          [  SMO_CMAC_REG_W-1:0] reg_sel_s4,
    // weight load and row size, driven by stage 5 control
    input  logic                                 load_wr_s5,
    input  logic                                 size_en_s5,
    input  logic          [  SMO_CMAC_REG_W-1:0] reg_sel_s5,
    input  logic          [SMO_CMAC_SHIFT_W-1:0] load_shift_s5,
    output smo_cmac_sum_t                        sum_s4,
    output smo_cacc_t                            acc_s5,
    output smo_cint16_t                          white_s5,
    output logic          [  SMO_CMAC_MAG_W-1:0] mag_s6
);

  localparam int unsigned ROUND_W = SMO_ACC_W + 1;
  localparam logic signed [SMO_IQ_W-1:0] SAT_MAX = 16'sd32767;
  localparam logic signed [SMO_IQ_W-1:0] SAT_MIN = -16'sd32767;

  smo_cint16_t                         regs_q     [SMO_CMAC_REGS];
  smo_cint16_t                         a_s1;
  // Every cell keeps its own copy of the column operand. Joined into one
  // register a column, it would drive sixteen multipliers and their shared
  // recoding logic from one net, which misses the clock.
  (* keep *)
  smo_cint16_t                         b_s1;
  logic signed   [SMO_CMAC_PROD_W-1:0] prod_rr_s2;
  logic signed   [SMO_CMAC_PROD_W-1:0] prod_ii_s2;
  logic signed   [SMO_CMAC_PROD_W-1:0] prod_ri_s2;
  logic signed   [SMO_CMAC_PROD_W-1:0] prod_ir_s2;
  logic signed   [SMO_CMAC_PROD_W-1:0] prod_rr_s3;
  logic signed   [SMO_CMAC_PROD_W-1:0] prod_ii_s3;
  logic signed   [SMO_CMAC_PROD_W-1:0] prod_ri_s3;
  logic signed   [SMO_CMAC_PROD_W-1:0] prod_ir_s3;
  smo_cmac_sum_t                       sum_q;
  smo_cacc_t                           acc_q;
  smo_cint16_t                         scaled;
  smo_cint16_t                         loaded;
  logic          [ SMO_CMAC_MAG_W-1:0] mag_q;

  function automatic logic signed [SMO_IQ_W-1:0] sat16(input logic signed [ROUND_W-1:0] v);
    if (v > ROUND_W'(SAT_MAX)) begin
      return SAT_MAX;
    end else if (v < ROUND_W'(SAT_MIN)) begin
      return SAT_MIN;
    end
    return v[SMO_IQ_W-1:0];
  endfunction

  // rnd(v, s) = ((v >>> (s - 1)) + 1) >>> 1 for s > 0, which equals (v + 2^(s-1)) >>> s
  function automatic logic signed [SMO_IQ_W-1:0] round_sat(input logic signed [SMO_ACC_W-1:0] v,
                                                           input logic [SMO_CMAC_SHIFT_W-1:0] s);
    logic signed [ROUND_W-1:0] t;
    if (s == '0) begin
      return sat16(ROUND_W'(v));
    end
    t = ROUND_W'(v) >>> (s - 1'b1);
    t = t + ROUND_W'(1);
    return sat16(t >>> 1);
  endfunction

  function automatic logic [SMO_CMAC_MAG_W-1:0] magnitude(input logic signed [SMO_ACC_W-1:0] v);
    return v[SMO_ACC_W-1] ? SMO_CMAC_MAG_W'(-v) : SMO_CMAC_MAG_W'(v);
  endfunction

  // Operands
  always_ff @(posedge clk) begin
    if (op_load) begin
      a_s1 <= op_use_reg ? regs_q[op_reg_sel] : op_row;
      b_s1 <= op_col;
    end
  end

  // Products over two stages. Both registers run without an enable so that
  // synthesis can retime the first one into the multiplier; they only move
  // when the operand registers do.
  always_ff @(posedge clk) begin
    prod_rr_s2 <= a_s1.re * b_s1.re;
    prod_ii_s2 <= a_s1.im * b_s1.im;
    prod_ri_s2 <= a_s1.re * b_s1.im;
    prod_ir_s2 <= a_s1.im * b_s1.re;
  end

  always_ff @(posedge clk) begin
    prod_rr_s3 <= prod_rr_s2;
    prod_ii_s3 <= prod_ii_s2;
    prod_ri_s3 <= prod_ri_s2;
    prod_ir_s3 <= prod_ir_s2;
  end

  // Complex add. Conjugation is folded into the signs so that -32768 needs no negation.
  always_ff @(posedge clk) begin
    if (sum_en_s3) begin
      if (conj_a_s3) begin
        sum_q.re <= SMO_CMAC_SUM_W'(prod_rr_s3) + SMO_CMAC_SUM_W'(prod_ii_s3);
        sum_q.im <= SMO_CMAC_SUM_W'(prod_ri_s3) - SMO_CMAC_SUM_W'(prod_ir_s3);
      end else if (conj_b_s3) begin
        sum_q.re <= SMO_CMAC_SUM_W'(prod_rr_s3) + SMO_CMAC_SUM_W'(prod_ii_s3);
        sum_q.im <= SMO_CMAC_SUM_W'(prod_ir_s3) - SMO_CMAC_SUM_W'(prod_ri_s3);
      end else begin
        sum_q.re <= SMO_CMAC_SUM_W'(prod_rr_s3) - SMO_CMAC_SUM_W'(prod_ii_s3);
        sum_q.im <= SMO_CMAC_SUM_W'(prod_ri_s3) + SMO_CMAC_SUM_W'(prod_ir_s3);
      end
    end
  end

  assign sum_s4 = sum_q;

  // Accumulator and Gram readout chain
  always_ff @(posedge clk) begin
    if (gram_shift_s4) begin
      acc_q <= gram_below;
    end else if (acc_en_s4) begin
      acc_q.re <= (acc_first_s4 ? '0 : acc_q.re) + SMO_ACC_W'(sum_q.re);
      acc_q.im <= (acc_first_s4 ? '0 : acc_q.im) + SMO_ACC_W'(sum_q.im);
    end
  end

  assign acc_s5 = acc_q;

  // Scaling by a real factor with rounding at 15 bits
  assign scaled.re = round_sat(SMO_ACC_W'(sum_q.re), SMO_CMAC_SHIFT_W'(SMO_CMAC_SCALE_SHIFT));
  assign scaled.im = round_sat(SMO_ACC_W'(sum_q.im), SMO_CMAC_SHIFT_W'(SMO_CMAC_SCALE_SHIFT));

  // Weight rounding by the row exponent
  assign loaded.re = round_sat(acc_q.re, load_shift_s5);
  assign loaded.im = round_sat(acc_q.im, load_shift_s5);

  // Local weight registers
  for (genvar k = 0; k < SMO_CMAC_REGS; k++) begin : g_reg
    always_ff @(posedge clk) begin
      if (scale_wr_s4 && reg_sel_s4 == k) begin
        regs_q[k] <= scaled;
      end else if (load_wr_s5 && reg_sel_s5 == k) begin
        regs_q[k] <= loaded;
      end
    end
  end

  // Whitened sample out of the diagonal cells only
  if (DIAG) begin : g_white
    smo_cint16_t white_q;
    always_ff @(posedge clk) begin
      if (white_en_s4) begin
        white_q <= scaled;
      end
    end
    assign white_s5 = white_q;
  end else begin : g_no_white
    assign white_s5 = '0;
    /* verilator lint_off UNUSEDSIGNAL */
    // the whitening enable reaches every cell; only the diagonal keeps a result
    logic unused_white;
    assign unused_white = white_en_s4;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Row size: OR of the magnitudes, whose bit length is that of the largest
  always_ff @(posedge clk) begin
    if (size_en_s5) begin
      mag_q <= magnitude(acc_q.re) | magnitude(acc_q.im);
    end
  end

  assign mag_s6 = mag_q;

endmodule
