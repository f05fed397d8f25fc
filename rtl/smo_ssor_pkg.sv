// Pass program, matrix store and scalar types of smo_ssor (doc/ssor.rst)
package smo_ssor_pkg;
  import smo_pkg::*;

  // One PRB context with two chains of passes. smo_ssor holds two PRBs: the one in the context and the next
  // one in the Gram capture.
  localparam int unsigned SSOR_PRBS = 2;
  localparam int unsigned SSOR_CHAINS = 2;
  localparam int unsigned SSOR_MATS = 9;
  localparam int unsigned SSOR_MAT_W = 4;
  localparam int unsigned SSOR_VECS = 3;
  localparam int unsigned SSOR_VEC_W = 2;
  localparam int unsigned SSOR_PC_W = 7;
  localparam int unsigned SSOR_SPC_W = 5;
  localparam int unsigned SSOR_SREGS = 6;
  localparam int unsigned SSOR_SREG_W = 3;
  localparam int unsigned SSOR_EXP_W = 10;
  localparam int unsigned SSOR_WIDE_W = 64;
  localparam int unsigned SSOR_LEN_W = 7;
  localparam int unsigned SSOR_SHIFT_W = 8;
  localparam int unsigned SSOR_BUF_W = 18;
  localparam int unsigned SSOR_GRAM_ENTRIES = SMO_LAYERS * (SMO_LAYERS + 1) / 2;

  typedef logic signed [SSOR_EXP_W-1:0] ssor_exp_t;
  typedef logic signed [SSOR_SHIFT_W-1:0] ssor_shift_t;
  typedef logic [$clog2(SSOR_CHAINS)-1:0] ssor_chain_t;
  typedef logic [SSOR_MAT_W-1:0] ssor_mat_t;
  typedef logic signed [SSOR_WIDE_W-1:0] ssor_wide_t;
  typedef smo_cint16_t [SMO_LAYERS-1:0] ssor_row16_t;
  typedef ssor_row16_t [SMO_LAYERS-1:0] ssor_mat16_t;
  typedef ssor_exp_t [SMO_LAYERS-1:0] ssor_exps_t;

  typedef struct packed {
    ssor_wide_t im;
    ssor_wide_t re;
  } ssor_cwide_t;

  // Readout buffer entry: v = (re, im) * 2^(top - 17), where top is floor(log2 |v|) + 1 of the entry. The parts
  // are truncated toward minus infinity, and im_sticky marks lost bits of im, so that the conjugate can be
  // truncated the same way.
  typedef struct packed {
    ssor_exp_t                    top;
    logic                         im_sticky;
    logic signed [SSOR_BUF_W-1:0] im;
    logic signed [SSOR_BUF_W-1:0] re;
  } ssor_buf_t;

  // Matrix slots. Chain 0 runs the unit diagonal, the fixed factor, the squarings and the tail, chain 1 the
  // job's factor and sweeps. A slot is reused once the matrix before it is dead (doc/units/ssor.rst).
  localparam ssor_mat_t SSOR_MAT_AM = 4'd0;
  localparam ssor_mat_t SSOR_MAT_AW = 4'd0;
  localparam ssor_mat_t SSOR_MAT_VS = 4'd0;
  localparam ssor_mat_t SSOR_MAT_Y = 4'd1;
  localparam ssor_mat_t SSOR_MAT_RG = 4'd1;
  localparam ssor_mat_t SSOR_MAT_V = 4'd1;
  localparam ssor_mat_t SSOR_MAT_AH = 4'd2;
  localparam ssor_mat_t SSOR_MAT_PR = 4'd2;
  localparam ssor_mat_t SSOR_MAT_N2B = 4'd3;
  localparam ssor_mat_t SSOR_MAT_T2B = 4'd3;
  localparam ssor_mat_t SSOR_MAT_F1 = 4'd3;
  localparam ssor_mat_t SSOR_MAT_C = 4'd3;
  localparam ssor_mat_t SSOR_MAT_P = 4'd3;
  localparam ssor_mat_t SSOR_MAT_N4B = 4'd4;
  localparam ssor_mat_t SSOR_MAT_T4B = 4'd4;
  localparam ssor_mat_t SSOR_MAT_RESB = 4'd4;
  localparam ssor_mat_t SSOR_MAT_T1B = 4'd5;
  localparam ssor_mat_t SSOR_MAT_Z = 4'd5;
  localparam ssor_mat_t SSOR_MAT_M = 4'd5;
  localparam ssor_mat_t SSOR_MAT_N2A = 4'd6;
  localparam ssor_mat_t SSOR_MAT_T2A = 4'd6;
  localparam ssor_mat_t SSOR_MAT_T4A = 4'd6;
  localparam ssor_mat_t SSOR_MAT_RESA = 4'd6;
  localparam ssor_mat_t SSOR_MAT_N4A = 4'd7;
  localparam ssor_mat_t SSOR_MAT_X = 4'd7;
  localparam ssor_mat_t SSOR_MAT_T1A = 4'd8;
  localparam ssor_mat_t SSOR_MAT_F = 4'd8;

  // Slots each read port of the store reaches, as they are and conjugate transposed. The program reads nothing
  // else (the checker asserts it), which keeps the read multiplexers small.
  localparam logic [SSOR_MATS-1:0] SSOR_ONE = SSOR_MATS'(1);
  localparam logic [SSOR_MATS-1:0] SSOR_X_PLAIN = SSOR_ONE << SSOR_MAT_AM | SSOR_ONE << SSOR_MAT_AH |
      SSOR_ONE << SSOR_MAT_N2B | SSOR_ONE << SSOR_MAT_C | SSOR_ONE << SSOR_MAT_F1 |
      SSOR_ONE << SSOR_MAT_N2A | SSOR_ONE << SSOR_MAT_F | SSOR_ONE << SSOR_MAT_AW |
      SSOR_ONE << SSOR_MAT_T1B | SSOR_ONE << SSOR_MAT_T1A | SSOR_ONE << SSOR_MAT_P |
      SSOR_ONE << SSOR_MAT_Z;
  localparam logic [SSOR_MATS-1:0] SSOR_X_HERM = SSOR_ONE << SSOR_MAT_F1 | SSOR_ONE << SSOR_MAT_F;
  localparam logic [SSOR_MATS-1:0] SSOR_Y_PLAIN = SSOR_ONE << SSOR_MAT_AW | SSOR_ONE << SSOR_MAT_Y |
      SSOR_ONE << SSOR_MAT_AH | SSOR_ONE << SSOR_MAT_N2B | SSOR_ONE << SSOR_MAT_C |
      SSOR_ONE << SSOR_MAT_F1 | SSOR_ONE << SSOR_MAT_N2A | SSOR_ONE << SSOR_MAT_X |
      SSOR_ONE << SSOR_MAT_RG | SSOR_ONE << SSOR_MAT_PR | SSOR_ONE << SSOR_MAT_T2B |
      SSOR_ONE << SSOR_MAT_T4B | SSOR_ONE << SSOR_MAT_RESB | SSOR_ONE << SSOR_MAT_T2A |
      SSOR_ONE << SSOR_MAT_T4A | SSOR_ONE << SSOR_MAT_RESA;
  localparam logic [SSOR_MATS-1:0] SSOR_Y_HERM = SSOR_ONE << SSOR_MAT_V;
  localparam logic [SSOR_MATS-1:0] SSOR_T0_PLAIN = SSOR_ONE << SSOR_MAT_Z;
  localparam logic [SSOR_MATS-1:0] SSOR_T0_HERM = SSOR_ONE << SSOR_MAT_Y;
  localparam logic [SSOR_MATS-1:0] SSOR_T1_PLAIN = SSOR_ONE << SSOR_MAT_AW | SSOR_ONE << SSOR_MAT_AH |
      SSOR_ONE << SSOR_MAT_N2B | SSOR_ONE << SSOR_MAT_N4B | SSOR_ONE << SSOR_MAT_N2A |
      SSOR_ONE << SSOR_MAT_N4A | SSOR_ONE << SSOR_MAT_C | SSOR_ONE << SSOR_MAT_X |
      SSOR_ONE << SSOR_MAT_PR;
  localparam logic [SSOR_MATS-1:0] SSOR_T1_HERM = '0;

  // Diagonal vectors: Rd, Rd diag(2^(2E - 2t)) and Cd
  localparam ssor_mat_t SSOR_VEC_R = 4'd0;
  localparam ssor_mat_t SSOR_VEC_G = 4'd1;
  localparam ssor_mat_t SSOR_VEC_C = 4'd2;

  // Matrix source of a pass operand or of a term of an exact sum
  typedef enum logic [2:0] {
    SSOR_SRC_NONE  = 3'd0,
    SSOR_SRC_MAT   = 3'd1,
    SSOR_SRC_VEC   = 3'd2,
    SSOR_SRC_EYE   = 3'd3,
    SSOR_SRC_OMEGA = 3'd4
  } ssor_src_e;

  typedef enum logic [1:0] {
    SSOR_MASK_ALL     = 2'd0,
    SSOR_MASK_LOWER   = 2'd1,
    SSOR_MASK_OFFDIAG = 2'd2
  } ssor_mask_e;

  typedef struct packed {
    ssor_src_e  kind;
    ssor_mat_t  id;
    logic       herm;
    ssor_mask_e mask;
    logic       negate;
  } ssor_src_t;

  // Exponent offsets of the first term
  typedef enum logic [1:0] {
    SSOR_ADJ_NONE     = 2'd0,
    SSOR_ADJ_COLSHIFT = 2'd1,
    SSOR_ADJ_MOUT     = 2'd2
  } ssor_adjust_e;

  // Diagonal entries kept at full width for the scalars
  typedef enum logic [1:0] {
    SSOR_CAP_NONE = 2'd0,
    SSOR_CAP_Z    = 2'd1,
    SSOR_CAP_V    = 2'd2
  } ssor_capture_e;

  // A jump goes to target + 4 (4 - m) for a job of m sweeps. A fork starts chain 1 at target, a join waits
  // for its end, and done ends the chain (and the PRB's passes on chain 0).
  typedef enum logic [2:0] {
    SSOR_STEP_PASS   = 3'd0,
    SSOR_STEP_ADD    = 3'd1,
    SSOR_STEP_SCALAR = 3'd2,
    SSOR_STEP_JUMP   = 3'd3,
    SSOR_STEP_DONE   = 3'd4,
    SSOR_STEP_FORK   = 3'd5,
    SSOR_STEP_JOIN   = 3'd6
  } ssor_step_e;

  // One step of the pass program. A pass sums X Y (or term0 for an add step) and term1 exactly, then
  // normalizes the sum into dst.
  typedef struct packed {
    ssor_step_e           kind;
    ssor_src_t            x;
    ssor_src_t            y;
    logic                 prod_negate;
    ssor_src_t            term0;
    ssor_src_t            term1;
    ssor_adjust_e         adjust;
    logic                 sym;
    logic                 row_norm;
    ssor_capture_e        capture;
    ssor_mat_t            dst;
    logic [SSOR_PC_W-1:0] target;
  } ssor_step_t;

  // Per-PRB values the passes need besides the store
  typedef struct packed {
    logic [SMO_LAYER_CNT_W-1:0]           layers;
    logic [7:0]                           omega;
    logic [SMO_EXP_W:0]                   exponent;
    logic [SMO_LAYERS-1:0][5:0]           shift;
    logic [SMO_LAYERS-1:0][SMO_EXP_W-1:0] col_shift;
  } ssor_prb_t;

  // A pass as the issue and the readout see it: the step and the exponents of the product
  typedef struct packed {
    ssor_chain_t chain;
    ssor_step_t  step;
    ssor_exps_t  x_exp;
    ssor_exps_t  y_exp;
  } ssor_pass_t;

  // Scalar program
  typedef enum logic [3:0] {
    SSOR_SOP_MUL   = 4'd0,
    SSOR_SOP_ADD   = 4'd1,
    SSOR_SOP_RECIP = 4'd2,
    SSOR_SOP_RSQRT = 4'd3,
    SSOR_SOP_GAIN  = 4'd4,
    SSOR_SOP_EARLY = 4'd5,
    SSOR_SOP_LATE  = 4'd6,
    SSOR_SOP_BETA  = 4'd7
  } ssor_sop_e;

  typedef enum logic [3:0] {
    SSOR_OPD_REG    = 4'd0,
    SSOR_OPD_AMDG   = 4'd1,
    SSOR_OPD_RF     = 4'd2,
    SSOR_OPD_CAPZ   = 4'd3,
    SSOR_OPD_CAPV   = 4'd4,
    SSOR_OPD_ONE    = 4'd5,
    SSOR_OPD_CQ     = 4'd6,
    SSOR_OPD_EQ     = 4'd7,
    SSOR_OPD_SCALE  = 4'd8,
    SSOR_OPD_LAMBDA = 4'd9
  } ssor_opd_e;

  typedef struct packed {
    ssor_opd_e              kind;
    logic [SSOR_SREG_W-1:0] index;
  } ssor_operand_t;

  // live: erased layers are skipped
  typedef struct packed {
    ssor_sop_e              op;
    logic                   live;
    ssor_operand_t          a;
    ssor_operand_t          b;
    logic [SSOR_SREG_W-1:0] dst;
  } ssor_sinstr_t;

  // Scalar registers of a layer. A register is reused once every operation that reads it has been issued;
  // G, V, SINR, IA, C and T4 stay until the PRB leaves. T4 and C take the registers of their own operands.
  localparam logic [SSOR_SREG_W-1:0] SSOR_SR_Y = 3'd0;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SR_G = 3'd0;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SR_Q = 3'd1;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SR_V = 3'd1;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SR_TG = 3'd2;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SR_RV = 3'd2;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SR_IA = 3'd2;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SR_TV = 3'd3;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SR_K = 3'd3;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SR_SINR = 3'd3;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SR_GR = 3'd4;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SR_T3 = 3'd4;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SR_T4 = 3'd4;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SR_LAM = 3'd5;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SR_C = 3'd5;

  // Phase-1 scale of a transform-precoded layer, 2^13
  localparam smo_fp32_t SSOR_TP_SCALE = 32'h4600_0000;

  // Per-layer results of a PRB
  typedef struct packed {
    logic                  erased;
    logic [SMO_BETA_W-1:0] beta;
    smo_fp32_t             gain;
    smo_fp32_t             inv_diag;
    smo_fp32_t             noise;
    smo_fp32_t             sinr;
  } ssor_layer_res_t;

  // Constants of the modulation orders (doc/ldl.rst)
  function automatic smo_fp32_t ssor_cq(input smo_mod_e mod);
    unique case (mod)
      SMO_MOD_QPSK: return 32'h403504F3;
      SMO_MOD_16QAM: return 32'h3FA1E89B;
      SMO_MOD_64QAM: return 32'h3F1E01B3;
      default: return 32'h3E9D130E;
    endcase
  endfunction

  function automatic smo_fp32_t ssor_eq(input smo_mod_e mod);
    unique case (mod)
      SMO_MOD_QPSK: return 32'h3FB504F3;
      SMO_MOD_16QAM: return 32'h3F21E89B;
      SMO_MOD_64QAM: return 32'h3E9E01B3;
      default: return 32'h3E1D130E;
    endcase
  endfunction

  function automatic smo_fp32_t ssor_lambda_limit(input smo_mod_e mod);
    unique case (mod)
      SMO_MOD_QPSK: return 32'h47B504F3;
      SMO_MOD_16QAM: return 32'h4786EC81;
      SMO_MOD_64QAM: return 32'h476D028C;
      default: return 32'h475E85A9;
    endcase
  endfunction

  // Bit length of a magnitude
  // A tree of halves: each node keeps the position of the leading one of the upper half if it has one, else of
  // the lower half, so the depth grows with log2 of the width.
  localparam int unsigned SSOR_LEVELS = $clog2(SSOR_WIDE_W);

  function automatic logic [SSOR_LEN_W-1:0] ssor_bitlen(input logic [SSOR_WIDE_W-1:0] value);
    logic [SSOR_LEVELS:0][SSOR_WIDE_W-1:0] found;
    logic [SSOR_LEVELS:0][SSOR_WIDE_W-1:0][SSOR_LEN_W-1:0] position;
    found = '0;
    position = '0;
    found[0] = value;
    for (int unsigned level = 1; level <= SSOR_LEVELS; level++) begin
      for (int unsigned node = 0; node < (SSOR_WIDE_W >> level); node++) begin
        found[level][node] = found[level-1][2*node+1] || found[level-1][2*node];
        position[level][node] = found[level-1][2*node+1] ?
            (position[level-1][2*node+1] | SSOR_LEN_W'(1 << (level - 1))) : position[level-1][2*node];
      end
    end
    return found[SSOR_LEVELS][0] ? position[SSOR_LEVELS][0] + 1'b1 : '0;
  endfunction

  function automatic logic [SSOR_WIDE_W-1:0] ssor_magnitude(input ssor_wide_t value);
    return value[SSOR_WIDE_W-1] ? SSOR_WIDE_W'(-value) : SSOR_WIDE_W'(value);
  endfunction

  // sat16(rnd(v, s)) for s > 0 and sat16(v * 2^-s) for s <= 0, in two halves for a pipeline register between
  // them: the shift and the range test first, then the rounding increment and the saturation on a narrow word
  localparam int unsigned SSOR_PRE_W = 19;

  typedef struct packed {
    logic                         right;
    logic                         saturate;
    logic                         negative;
    logic signed [SSOR_PRE_W-1:0] value;
  } ssor_pre_t;

  function automatic ssor_pre_t ssor_round_shift(input ssor_wide_t value, input ssor_shift_t shift);
    ssor_pre_t  pre;
    ssor_wide_t shifted;
    logic       fits;
    pre.right = shift > 0;
    pre.negative = value[SSOR_WIDE_W-1];
    if (shift > 0) begin
      shifted = value >>> ((shift > 8'sd64 ? 8'sd64 : shift) - 8'sd1);
      fits = shifted[63:17] == '0 || shifted[63:17] == '1;
      pre.saturate = !fits;
    end else begin
      shifted = value <<< (shift < -8'sd16 ? 8'sd16 : -shift);
      fits = shifted[63:15] == '0 || shifted[63:15] == '1;
      pre.saturate = !fits || (value != '0 && shift < -8'sd16);
    end
    pre.value = shifted[SSOR_PRE_W-1:0];
    return pre;
  endfunction

  function automatic logic signed [SMO_IQ_W-1:0] ssor_round_finish(input ssor_pre_t pre);
    logic signed [SSOR_PRE_W-1:0] narrow;
    if (pre.right) narrow = (pre.value + SSOR_PRE_W'(1)) >>> 1;
    else narrow = pre.value;
    if (pre.saturate) return pre.negative ? -16'sd32767 : 16'sd32767;
    if (narrow > SSOR_PRE_W'(32767)) return 16'sd32767;
    if (narrow < -SSOR_PRE_W'(32767)) return -16'sd32767;
    return narrow[SMO_IQ_W-1:0];
  endfunction

  // Sign and magnitude to binary32, round to nearest even, zero to +0
  function automatic smo_fp32_t ssor_mag_to_fp(input logic negative,
                                               input logic [SSOR_WIDE_W-1:0] magnitude);
    logic [SSOR_LEN_W-1:0] length;
    logic [SSOR_WIDE_W-1:0] aligned;
    logic [23:0] mantissa;
    logic round_bit;
    logic sticky;
    logic [24:0] rounded;
    logic [7:0] exponent;
    if (magnitude == '0) return '0;
    length = ssor_bitlen(magnitude);
    aligned = magnitude << (SSOR_WIDE_W - 32'(length));
    mantissa = aligned[SSOR_WIDE_W-1-:24];
    round_bit = aligned[SSOR_WIDE_W-25];
    sticky = |aligned[SSOR_WIDE_W-26:0];
    rounded = {1'b0, mantissa} + 25'(round_bit && (sticky || mantissa[0]));
    exponent = 8'(32'd126 + 32'(length));
    if (rounded[24]) begin
      exponent = exponent + 8'd1;
      rounded  = rounded >> 1;
    end
    return {negative, exponent, rounded[22:0]};
  endfunction

  // Signed integer to binary32
  function automatic smo_fp32_t ssor_int_to_fp(input logic signed [SMO_ACC_W-1:0] value);
    return ssor_mag_to_fp(value[SMO_ACC_W-1], ssor_magnitude(SSOR_WIDE_W'(value)));
  endfunction

  // x * 2^k of a binary32 value, exact while the result is normal; zero and tiny results give +0
  function automatic smo_fp32_t ssor_scale2(input smo_fp32_t value, input ssor_exp_t amount);
    logic signed [SSOR_EXP_W+1:0] exponent;
    if (value[30:23] == '0) return '0;
    exponent = (SSOR_EXP_W + 2)'(value[30:23]) + (SSOR_EXP_W + 2)'(amount);
    if (exponent <= 0) return '0;
    if (exponent >= 255) return {value[31], 8'hFF, 23'd0};
    return {value[31], exponent[7:0], value[22:0]};
  endfunction

  // Compares of binary32 values, false for a NaN. The sign of a positive limit is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic ssor_fp_nan(input smo_fp32_t value);
    return value[30:23] == 8'hFF && value[22:0] != '0;
  endfunction

  function automatic logic ssor_fp_above_zero(input smo_fp32_t value);
    return !value[31] && value[30:0] != '0 && !ssor_fp_nan(value);
  endfunction

  // value >= limit for a positive limit
  function automatic logic ssor_fp_at_least(input smo_fp32_t value, input smo_fp32_t limit);
    return !value[31] && !ssor_fp_nan(value) && value[30:0] >= limit[30:0];
  endfunction

  // Positive normal c as cm * 2^(p - 14) with cm = floor(c * 2^(14 - p) + 1/2) in [2^14, 2^15)
  function automatic logic [SMO_IQ_W+7:0] ssor_fp_to_mantissa(input smo_fp32_t value);
    logic [ 7:0] power;
    logic [15:0] mantissa;
    logic [24:0] rounded;
    power = 8'(int'(value[30:23]) - 127);
    rounded = (25'({1'b1, value[22:0]}) + 25'd256) >> 9;
    mantissa = rounded[15:0];
    if (rounded == 25'd32768) begin
      mantissa = 16'd16384;
      power = power + 8'd1;
    end
    return {power, mantissa};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // min(2^18 - 1, floor(x + 1/2)) of a non-negative binary32 value
  function automatic logic [SMO_BETA_W-1:0] ssor_fp_to_beta(input smo_fp32_t value);
    logic [47:0] fixed;
    int exponent;
    if (value[31] || value[30:23] == '0) return '0;
    exponent = int'(value[30:23]) - 127;
    if (exponent >= int'(SMO_BETA_W)) return '1;
    if (exponent < -1) return '0;
    fixed = 48'({1'b1, value[22:0]}) << (exponent + 1);
    fixed = ((fixed >> 23) + 48'd1) >> 1;
    if (fixed >= 48'(2 ** SMO_BETA_W - 1)) return '1;
    return fixed[SMO_BETA_W-1:0];
  endfunction

  // r = floor(y * 2^21 + 1/2) of a positive binary32 value below 2^-5
  function automatic logic signed [SMO_IQ_W-1:0] ssor_fp_to_r(input smo_fp32_t value);
    logic [47:0] fixed;
    int exponent;
    if (value[31] || value[30:23] == '0) return '0;
    exponent = int'(value[30:23]) - 127 + 21;
    if (exponent < -1) return '0;
    if (exponent > 14) return 16'sd32767;
    fixed = 48'({1'b1, value[22:0]}) << (exponent + 1);
    fixed = ((fixed >> 23) + 48'd1) >> 1;
    return fixed[SMO_IQ_W-1:0];
  endfunction

  // Matrix id of a port, zero for a slot the port does not reach
  function automatic ssor_mat16_t ssor_pick(input ssor_mat16_t [SSOR_MATS-1:0] store,
                                            input ssor_mat_t id,
                                            input logic [SSOR_MATS-1:0] allowed);
    ssor_mat16_t picked;
    picked = '0;
    for (int unsigned m = 0; m < SSOR_MATS; m++) begin
      if (allowed[m] && id == SSOR_MAT_W'(m)) picked = store[m];
    end
    return picked;
  endfunction

  function automatic ssor_exps_t ssor_pick_exp(input ssor_exps_t [SSOR_MATS-1:0] store,
                                               input ssor_mat_t id,
                                               input logic [SSOR_MATS-1:0] allowed);
    ssor_exps_t picked;
    picked = '0;
    for (int unsigned m = 0; m < SSOR_MATS; m++) begin
      if (allowed[m] && id == SSOR_MAT_W'(m)) picked = store[m];
    end
    return picked;
  endfunction

endpackage
