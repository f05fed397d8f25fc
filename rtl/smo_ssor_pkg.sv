// Pass program, matrix store and scalar types of smo_ssor
package smo_ssor_pkg;
  import smo_pkg::*;

  // PRBs in flight and matrices kept per PRB
  localparam int unsigned SSOR_CTX = 2;
  localparam int unsigned SSOR_CTX_W = $clog2(SSOR_CTX);
  localparam int unsigned SSOR_MATS = 6;
  localparam int unsigned SSOR_MAT_W = $clog2(SSOR_MATS);
  localparam int unsigned SSOR_VECS = 2;
  localparam int unsigned SSOR_VEC_W = $clog2(SSOR_VECS);
  localparam int unsigned SSOR_PC_W = 6;
  localparam int unsigned SSOR_SPC_W = 5;
  localparam int unsigned SSOR_SREGS = 8;
  localparam int unsigned SSOR_SREG_W = $clog2(SSOR_SREGS);
  localparam int unsigned SSOR_CAPS = 4;
  localparam int unsigned SSOR_CAP_W = $clog2(SSOR_CAPS);
  localparam int unsigned SSOR_OPS_W = 5;
  localparam int unsigned SSOR_BITLEN_W = 6;
  localparam int unsigned SSOR_TICKET_W = 4;

  typedef logic signed [SMO_MEXP_W-1:0] ssor_exp_t;
  typedef logic [SSOR_CTX_W-1:0] ssor_ctx_t;
  typedef logic [SSOR_MAT_W-1:0] ssor_mat_t;
  typedef logic [SSOR_VEC_W-1:0] ssor_vec_t;
  typedef smo_cint16_t [SMO_LAYERS-1:0] ssor_row16_t;
  typedef ssor_row16_t [SMO_LAYERS-1:0] ssor_mat16_t;
  typedef smo_cacc_t [SMO_LAYERS-1:0] ssor_row40_t;

  // Matrix slots of a PRB context
  localparam ssor_mat_t SSOR_MAT_A = 3'd0;
  localparam ssor_mat_t SSOR_MAT_G = 3'd1;
  localparam ssor_mat_t SSOR_MAT_T = 3'd2;
  localparam ssor_mat_t SSOR_MAT_P = 3'd3;
  localparam ssor_mat_t SSOR_MAT_R = 3'd4;
  localparam ssor_mat_t SSOR_MAT_Q = 3'd5;

  // Per-layer 16-bit vectors of a context
  localparam ssor_vec_t SSOR_VEC_D = 1'd0;
  localparam ssor_vec_t SSOR_VEC_LAMBDA = 1'd1;

  // Row bus operand of op k: row_data[a] = conj(X[a][k])
  typedef enum logic [2:0] {
    SSOR_X_ZERO  = 3'd0,
    SSOR_X_MAT   = 3'd1,
    SSOR_X_HERM  = 3'd2,
    SSOR_X_DIAG  = 3'd3,
    SSOR_X_IDENT = 3'd4
  } ssor_x_form_e;

  // Column bus operand of op k: col_data[b] = Y[k][b]
  typedef enum logic [2:0] {
    SSOR_Y_ZERO  = 3'd0,
    SSOR_Y_MAT   = 3'd1,
    SSOR_Y_HERM  = 3'd2,
    SSOR_Y_DIAG  = 3'd3,
    SSOR_Y_IDENT = 3'd4
  } ssor_y_form_e;

  // Shift of the readout rounding
  typedef enum logic [1:0] {
    SSOR_SHIFT_BLOCK = 2'd0,
    SSOR_SHIFT_FIXED = 2'd1,
    SSOR_SHIFT_FINAL = 2'd2
  } ssor_shift_e;

  // One segment of operations: count ops with the same operand forms
  typedef struct packed {
    logic [3:0]   count;
    ssor_x_form_e x_form;
    ssor_mat_t    x_mat;
    ssor_y_form_e y_form;
    ssor_mat_t    y_mat;
  } ssor_seg_t;

  // Program step kinds
  typedef enum logic [2:0] {
    SSOR_STEP_PASS   = 3'd0,
    SSOR_STEP_SCALAR = 3'd1,
    SSOR_STEP_LOOP   = 3'd2,
    SSOR_STEP_DONE   = 3'd3
  } ssor_step_e;

  // Loop counters of a context: sweeps and correction steps
  typedef enum logic [0:0] {
    SSOR_LOOP_SWEEP   = 1'd0,
    SSOR_LOOP_CORRECT = 1'd1
  } ssor_loop_e;

  typedef struct packed {
    ssor_step_e               kind;
    ssor_seg_t [1:0]          seg;
    ssor_mat_t                dst;
    ssor_shift_e              shift_mode;
    logic [SSOR_BITLEN_W-1:0] shift_fixed;
    logic                     negate;
    logic                     add_ident;
    logic                     capture_diag;
    logic [SSOR_CAP_W-1:0]    capture;
    ssor_loop_e               loop;
    logic [SSOR_PC_W-1:0]     target;
  } ssor_step_t;

  // A pass as the issue and readout see it
  typedef struct packed {
    ssor_ctx_t  ctx;
    ssor_step_t step;
  } ssor_pass_t;

  // Scalar program: one operation for every layer of the PRB
  typedef enum logic [2:0] {
    SSOR_SOP_MUL   = 3'd0,
    SSOR_SOP_ADD   = 3'd1,
    SSOR_SOP_RECIP = 3'd2,
    SSOR_SOP_RSQRT = 3'd3,
    SSOR_SOP_CLAMP = 3'd4,
    SSOR_SOP_DONE  = 3'd7
  } ssor_sop_e;

  // Scalar operand: a register of the layer, a captured array value or a constant
  typedef enum logic [2:0] {
    SSOR_SRC_REG   = 3'd0,
    SSOR_SRC_CAP   = 3'd1,
    SSOR_SRC_ONE   = 3'd2,
    SSOR_SRC_CQ    = 3'd3,
    SSOR_SRC_EQ    = 3'd4,
    SSOR_SRC_SCALE = 3'd5,
    SSOR_SRC_NEG1  = 3'd6
  } ssor_src_e;

  typedef struct packed {
    ssor_src_e              kind;
    logic [SSOR_SREG_W-1:0] index;
  } ssor_operand_t;

  typedef struct packed {
    ssor_sop_e              op;
    ssor_operand_t          a;
    ssor_operand_t          b;
    logic [SSOR_SREG_W-1:0] dst;
  } ssor_sinstr_t;

  // Scalar registers that the output and the last pass read
  localparam logic [SSOR_SREG_W-1:0] SSOR_SREG_GAIN = 3'd0;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SREG_INV = 3'd1;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SREG_SINR = 3'd2;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SREG_LAMBDA = 3'd3;
  localparam logic [SSOR_SREG_W-1:0] SSOR_SREG_BETA = 3'd4;

  // Per-layer results of the scalar phase
  typedef struct packed {
    logic                  erased;
    logic [SMO_BETA_W-1:0] beta;
    smo_fp32_t             gain;
    smo_fp32_t             inv_diag;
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

  // Bit length of a magnitude
  function automatic logic [SSOR_BITLEN_W-1:0] ssor_bitlen(input logic [SMO_ACC_W-1:0] value);
    logic [SSOR_BITLEN_W-1:0] length;
    length = '0;
    for (int unsigned b = 0; b < SMO_ACC_W; b++) begin
      if (value[b]) length = SSOR_BITLEN_W'(b + 1);
    end
    return length;
  endfunction

  function automatic logic [SMO_ACC_W-1:0] ssor_magnitude(input logic signed [SMO_ACC_W-1:0] value);
    return value[SMO_ACC_W-1] ? SMO_ACC_W'(-value) : SMO_ACC_W'(value);
  endfunction

  // sat16(rnd(v, s)) of doc/arithmetic.rst
  function automatic logic signed [SMO_IQ_W-1:0] ssor_round(
      input logic signed [SMO_ACC_W-1:0] value, input logic [SSOR_BITLEN_W-1:0] shift);
    logic signed [SMO_ACC_W:0] wide;
    wide = (SMO_ACC_W + 1)'(value);
    if (shift != '0) begin
      wide = (wide >>> (shift - 1'b1)) + 1'sb1;
      wide = wide >>> 1;
    end
    if (wide > 41'sd32767) return 16'sd32767;
    if (wide < -41'sd32767) return -16'sd32767;
    return wide[SMO_IQ_W-1:0];
  endfunction


  // Signed integer times 2^-scale to binary32, round to nearest even, zero to +0
  function automatic smo_fp32_t ssor_int_to_fp(input logic signed [SMO_ACC_W-1:0] value,
                                               input ssor_exp_t scale);
    logic [SMO_ACC_W-1:0] magnitude;
    logic [SSOR_BITLEN_W-1:0] length;
    logic [SMO_ACC_W+24:0] aligned;
    logic [23:0] mantissa;
    logic round_bit;
    logic sticky;
    logic [24:0] rounded;
    logic signed [9:0] exponent;
    magnitude = ssor_magnitude(value);
    if (magnitude == '0) return '0;
    length = ssor_bitlen(magnitude);
    // Put the leading one at bit SMO_ACC_W + 24
    aligned = (SMO_ACC_W + 25)'(magnitude) << (SMO_ACC_W + 25 - 32'(length));
    mantissa = aligned[SMO_ACC_W+24-:24];
    round_bit = aligned[SMO_ACC_W];
    sticky = |aligned[SMO_ACC_W-1:0];
    rounded = {1'b0, mantissa} + 25'(round_bit && (sticky || mantissa[0]));
    exponent = 10'sd127 + 10'(length) - 10'sd1 - 10'(scale);
    if (rounded[24]) begin
      exponent = exponent + 10'sd1;
      rounded  = rounded >> 1;
    end
    if (exponent <= 10'sd0) return '0;
    return {value[SMO_ACC_W-1], exponent[7:0], rounded[22:0]};
  endfunction

  // llr_scale / 256, exact
  function automatic smo_fp32_t ssor_scale_fp(input logic [15:0] llr_scale);
    return ssor_int_to_fp(SMO_ACC_W'(llr_scale), 8'sd8);
  endfunction

  // Compare of binary32 values as sign and magnitude
  function automatic logic ssor_fp_less(input smo_fp32_t a, input smo_fp32_t b);
    if (a[31] != b[31]) return a[31] && (a[30:0] != '0 || b[30:0] != '0);
    if (a[31]) return a[30:0] > b[30:0];
    return a[30:0] < b[30:0];
  endfunction

  function automatic smo_fp32_t ssor_fp_min(input smo_fp32_t a, input smo_fp32_t b);
    return ssor_fp_less(b, a) ? b : a;
  endfunction

  function automatic smo_fp32_t ssor_fp_max(input smo_fp32_t a, input smo_fp32_t b);
    return ssor_fp_less(a, b) ? b : a;
  endfunction

  // min(2^18 - 1, round_half_up(x)) of a binary32 value, zero when negative
  function automatic logic [SMO_BETA_W-1:0] ssor_fp_to_beta(input smo_fp32_t value);
    logic [47:0] fixed;
    int exponent;
    if (value[31] || value[30:23] == '0) return '0;
    exponent = int'(value[30:23]) - 127;
    if (exponent >= SMO_BETA_W) return '1;
    if (exponent < -1) return '0;
    // value * 2^1 as a fixed-point number with 23 + 1 fraction bits dropped after the add
    fixed = 48'({1'b1, value[22:0]}) << (exponent + 1);
    fixed = (fixed >> 23) + 48'd1;
    fixed = fixed >> 1;
    if (fixed >= 48'(2 ** SMO_BETA_W - 1)) return '1;
    return fixed[SMO_BETA_W-1:0];
  endfunction

  // Non-negative binary32 value as a 16-bit integer scaled so that exponent emax maps to [2^14, 2^15)
  function automatic logic signed [SMO_IQ_W-1:0] ssor_fp_to_q14(input smo_fp32_t value,
                                                                input logic [7:0] emax);
    logic [ 7:0] drop;
    logic [24:0] fixed;
    if (value[31] || value[30:23] == '0) return '0;
    drop = emax - value[30:23] + 8'd9;
    if (drop > 8'd24) return '0;
    fixed = 25'({1'b1, value[22:0]}) >> (drop - 8'd1);
    fixed = (fixed + 25'd1) >> 1;
    if (fixed > 25'd32767) return 16'sd32767;
    return fixed[SMO_IQ_W-1:0];
  endfunction

endpackage
