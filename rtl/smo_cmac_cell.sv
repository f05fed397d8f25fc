// One complex MAC of the array: four 16x16 multipliers, complex add, 40-bit
// accumulator and four local weight registers. Control arrives already staged
// by smo_cmac, so the cell holds datapath only. The accumulator doubles as one
// link of the Gram readout chain that runs up each column.
module smo_cmac_cell
  import smo_pkg::*;
  import smo_cmac_pkg::*;
#(
    parameter bit DIAG = 1'b0,
    parameter bit PRECODER = 1'b0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // operand select, on the operation's cycle
    input  logic                                 op_load,
    input  logic                                 op_use_reg,
    input  logic                                 op_b_use_reg,
    input  logic          [  SMO_CMAC_REG_W-1:0] op_reg_sel,
    input  smo_cint16_t                          op_row,
    input  smo_cint16_t                          op_col,
    // conjugation, two stages ahead of the complex add
    input  logic                                 conj_a_s1,
    input  logic                                 conj_b_s1,
    // accumulate, scale write-back and readout, one stage ahead of use
    input  logic                                 acc_en_s3,
    input  logic                                 acc_first_s3,
    input  logic                                 gram_shift_s3,
    input  smo_cacc_t                            gram_below,
    input  logic                                 scale_wr_s3,
    input  logic                                 white_en_s3,
    input  logic          [  SMO_CMAC_REG_W-1:0] reg_sel_s3,
    // weight load and row size, one stage ahead of use
    input  logic                                 load_wr_s4,
    input  logic                                 size_en_s4,
    input  logic          [  SMO_CMAC_REG_W-1:0] reg_sel_s4,
    input  logic          [SMO_CMAC_SHIFT_W-1:0] load_shift_s4,
    input  logic                                 shift_from_col_s4,
    input  logic          [SMO_CMAC_SHIFT_W-1:0] load_col_shift_s4,
    output smo_cmac_sum_t                        sum_s4,
    output smo_cacc_t                            acc_s5,
    output smo_cint16_t                          white_s5,
    output logic          [  SMO_CMAC_MAG_W-1:0] mag_s6
);

  localparam bit PREC = PRECODER;
  localparam int unsigned ROUND_W = SMO_ACC_W + 1;
  localparam logic signed [SMO_IQ_W-1:0] SAT_MAX = 16'sd32767;
  localparam logic signed [SMO_IQ_W-1:0] SAT_MIN = -16'sd32767;
  localparam logic signed [ROUND_W-1:0] SHIFTED_MAX = ROUND_W'(2 * 32767 + 1);
  localparam logic signed [ROUND_W-1:0] SHIFTED_MIN = -ROUND_W'(2 * 32767 + 2);
  localparam int unsigned HALF_W = SMO_IQ_W / 2;
  localparam int unsigned PART_LO_W = SMO_IQ_W + HALF_W + 1;
  localparam int unsigned PART_HI_W = SMO_IQ_W + HALF_W;

  // A times the low byte of B (taken unsigned) and times the high byte (signed)
  typedef struct packed {
    logic signed [PART_HI_W-1:0] hi;
    logic signed [PART_LO_W-1:0] lo;
  } part_t;

  // Products that enter the complex add negated
  typedef struct packed {
    logic ii;
    logic ri;
    logic ir;
  } negate_t;

  typedef struct packed {
    logic                      acc_en;
    logic                      acc_first;
    logic                      gram_shift;
    logic                      scale_wr;
    logic                      white_en;
    logic [SMO_CMAC_REG_W-1:0] reg_sel;
  } acc_ctl_t;

  typedef struct packed {
    logic                      load_wr;
    logic                      size_en;
    logic [SMO_CMAC_REG_W-1:0] reg_sel;
  } load_ctl_t;

  // Weight rounding shift, held as s - 1 and a flag for s = 0
  typedef struct packed {
    logic                        zero;
    logic [SMO_CMAC_SHIFT_W-1:0] less_one;
  } round_ctl_t;

  // Every cell keeps its own copy of the control it uses, so that no control
  // net of the array drives more than one cell's datapath. Joined, one net
  // would drive the muxes of all 64 cells.
  (* keep *)
  negate_t                              negate_s2;
  (* keep *)
  negate_t                              negate_s3;
  (* keep *)
  acc_ctl_t                             acc_ctl_s4;
  (* keep *)
  load_ctl_t                            load_ctl_s5;
  // One copy of the shift for each half, because each drives a 40-bit shifter
  (* keep *)
  round_ctl_t                           round_re_s5;
  (* keep *)
  round_ctl_t                           round_im_s5;

  smo_cint16_t                          regs_q         [SMO_CMAC_REGS];
  logic          [SMO_CMAC_SHIFT_W-1:0] round_shift_s4;
  smo_cint16_t                          a_s1;
  // Every cell keeps its own copy of the column operand. Joined into one
  // register a column, it would drive sixteen multipliers and their shared
  // recoding logic from one net, which misses the clock.
  (* keep *)
  smo_cint16_t                          b_s1;
  part_t                                part_rr_s2;
  part_t                                part_ii_s2;
  part_t                                part_ri_s2;
  part_t                                part_ir_s2;
  logic signed   [ SMO_CMAC_PROD_W-1:0] prod_rr_s3;
  logic signed   [ SMO_CMAC_PROD_W-1:0] prod_ii_s3;
  logic signed   [ SMO_CMAC_PROD_W-1:0] prod_ri_s3;
  logic signed   [ SMO_CMAC_PROD_W-1:0] prod_ir_s3;
  smo_cmac_sum_t                        sum_q;
  smo_cacc_t                            acc_q;
  smo_cint16_t                          scaled;
  smo_cint16_t                          loaded;
  logic          [  SMO_CMAC_MAG_W-1:0] mag_q;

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

  function automatic part_t partial(input logic signed [SMO_IQ_W-1:0] a,
                                    input logic signed [SMO_IQ_W-1:0] b);
    partial.lo = a * $signed({1'b0, b[HALF_W-1:0]});
    partial.hi = a * $signed(b[SMO_IQ_W-1:HALF_W]);
  endfunction

  function automatic logic signed [SMO_CMAC_PROD_W-1:0] product(input part_t p);
    return (SMO_CMAC_PROD_W'(p.hi) <<< HALF_W) + SMO_CMAC_PROD_W'(p.lo);
  endfunction

  // round_sat with the shift decoded a stage ahead. For s > 0 the saturation
  // is read from t = v >>> (s - 1) before the rounding add: (t + 1) >>> 1,
  // which equals (t >>> 1) + t[0], is above 32767 exactly when t >= 65535 and
  // below -32767 when t <= -65536.
  function automatic logic signed [SMO_IQ_W-1:0] round_sat_shift(
      input logic signed [SMO_ACC_W-1:0] v, input round_ctl_t s);
    logic signed [ROUND_W-1:0] t;
    if (s.zero) begin
      return sat16(ROUND_W'(v));
    end
    t = ROUND_W'(v) >>> s.less_one;
    if (t >= SHIFTED_MAX) begin
      return SAT_MAX;
    end else if (t <= SHIFTED_MIN) begin
      return SAT_MIN;
    end
    return t[SMO_IQ_W:1] + SMO_IQ_W'(t[0]);
  endfunction

  function automatic logic [SMO_CMAC_MAG_W-1:0] magnitude(input logic signed [SMO_ACC_W-1:0] v);
    return v[SMO_ACC_W-1] ? SMO_CMAC_MAG_W'(-v) : SMO_CMAC_MAG_W'(v);
  endfunction

  // The transposed modes round by the column's shift. The choice is made in
  // front of the local shift registers to keep it off the rounding path.
  assign round_shift_s4 = (PREC && shift_from_col_s4) ? load_col_shift_s4 : load_shift_s4;

  // Local control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      negate_s2   <= '0;
      negate_s3   <= '0;
      acc_ctl_s4  <= '0;
      load_ctl_s5 <= '0;
      round_re_s5 <= '0;
      round_im_s5 <= '0;
    end else begin
      negate_s2.ii          <= !conj_a_s1 && !conj_b_s1;
      negate_s2.ri          <= conj_b_s1 && !conj_a_s1;
      negate_s2.ir          <= conj_a_s1;
      negate_s3             <= negate_s2;
      acc_ctl_s4.acc_en     <= acc_en_s3;
      acc_ctl_s4.acc_first  <= acc_first_s3;
      acc_ctl_s4.gram_shift <= gram_shift_s3;
      acc_ctl_s4.scale_wr   <= scale_wr_s3;
      acc_ctl_s4.white_en   <= white_en_s3;
      acc_ctl_s4.reg_sel    <= reg_sel_s3;
      load_ctl_s5.load_wr   <= load_wr_s4;
      load_ctl_s5.size_en   <= size_en_s4;
      load_ctl_s5.reg_sel   <= reg_sel_s4;
      round_re_s5.zero      <= round_shift_s4 == '0;
      round_re_s5.less_one  <= round_shift_s4 - 1'b1;
      round_im_s5.zero      <= round_shift_s4 == '0;
      round_im_s5.less_one  <= round_shift_s4 - 1'b1;
    end
  end

  // Operands. NORM takes B from the register as well, and that choice is made
  // here so that the column operand register still drives the multipliers alone.
  always_ff @(posedge clk) begin
    if (op_load) begin
      a_s1 <= op_use_reg ? regs_q[op_reg_sel] : op_row;
      b_s1 <= (PREC && op_b_use_reg) ? regs_q[op_reg_sel] : op_col;
    end
  end

  // Products over two stages: each 16x16 multiplier is split by the bytes of
  // B into two partial products, and the second stage adds them. The stage
  // registers have no enable because they only move when the operands load.
  always_ff @(posedge clk) begin
    part_rr_s2 <= partial(a_s1.re, b_s1.re);
    part_ii_s2 <= partial(a_s1.im, b_s1.im);
    part_ri_s2 <= partial(a_s1.re, b_s1.im);
    part_ir_s2 <= partial(a_s1.im, b_s1.re);
  end

  // A product to be subtracted is stored inverted, and the complex add puts
  // in the +1 as a carry. No control then reaches the 33-bit adders.
  always_ff @(posedge clk) begin
    prod_rr_s3 <= product(part_rr_s2);
    prod_ii_s3 <= product(part_ii_s2) ^ {SMO_CMAC_PROD_W{negate_s2.ii}};
    prod_ri_s3 <= product(part_ri_s2) ^ {SMO_CMAC_PROD_W{negate_s2.ri}};
    prod_ir_s3 <= product(part_ir_s2) ^ {SMO_CMAC_PROD_W{negate_s2.ir}};
  end

  // Complex add. Conjugation is folded into the signs so that -32768 needs no
  // negation. The sum runs without an enable because every reader takes it in
  // stage 4 under an enable of its own.
  always_ff @(posedge clk) begin
    sum_q.re <= SMO_CMAC_SUM_W'(prod_rr_s3) + SMO_CMAC_SUM_W'(prod_ii_s3) +
        SMO_CMAC_SUM_W'(negate_s3.ii);
    sum_q.im <= SMO_CMAC_SUM_W'(prod_ri_s3) + SMO_CMAC_SUM_W'(prod_ir_s3) +
        SMO_CMAC_SUM_W'(negate_s3.ri || negate_s3.ir);
  end

  assign sum_s4 = sum_q;

  // Accumulator and Gram readout chain
  always_ff @(posedge clk) begin
    if (acc_ctl_s4.gram_shift) begin
      acc_q <= gram_below;
    end else if (acc_ctl_s4.acc_en) begin
      acc_q.re <= (acc_ctl_s4.acc_first ? '0 : acc_q.re) + SMO_ACC_W'(sum_q.re);
      acc_q.im <= (acc_ctl_s4.acc_first ? '0 : acc_q.im) + SMO_ACC_W'(sum_q.im);
    end
  end

  assign acc_s5 = acc_q;

  // Scaling by a real factor with rounding at 15 bits
  assign scaled.re = round_sat(SMO_ACC_W'(sum_q.re), SMO_CMAC_SHIFT_W'(SMO_CMAC_SCALE_SHIFT));
  assign scaled.im = round_sat(SMO_ACC_W'(sum_q.im), SMO_CMAC_SHIFT_W'(SMO_CMAC_SCALE_SHIFT));

  // Weight rounding by the row exponent
  assign loaded.re = round_sat_shift(acc_q.re, round_re_s5);
  assign loaded.im = round_sat_shift(acc_q.im, round_im_s5);

  // Local weight registers
  for (genvar k = 0; k < SMO_CMAC_REGS; k++) begin : g_reg
    always_ff @(posedge clk) begin
      if (acc_ctl_s4.scale_wr && acc_ctl_s4.reg_sel == k) begin
        regs_q[k] <= scaled;
      end else if (load_ctl_s5.load_wr && load_ctl_s5.reg_sel == k) begin
        regs_q[k] <= loaded;
      end
    end
  end

  // Whitened sample out of the diagonal cells only
  if (DIAG) begin : g_white
    smo_cint16_t white_q;
    always_ff @(posedge clk) begin
      if (acc_ctl_s4.white_en) begin
        white_q <= scaled;
      end
    end
    assign white_s5 = white_q;
  end else begin : g_no_white
    assign white_s5 = '0;
    /* verilator lint_off UNUSEDSIGNAL */
    // the whitening enable reaches every cell; only the diagonal keeps a result
    logic unused_white;
    assign unused_white = acc_ctl_s4.white_en;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Row size: OR of the magnitudes, whose bit length is that of the largest
  always_ff @(posedge clk) begin
    if (load_ctl_s5.size_en) begin
      mag_q <= magnitude(acc_q.re) | magnitude(acc_q.im);
    end
  end

  assign mag_s6 = mag_q;

endmodule
