// Scalar service between smo_sinr and smo_ldl, and the internal operation types of smo_ldl
package smo_ldl_pkg;
  import smo_pkg::*;

  // Scalar service operations
  localparam logic [2:0] SMO_SCALAR_MUL = 3'd0;
  localparam logic [2:0] SMO_SCALAR_ADD = 3'd1;
  localparam logic [2:0] SMO_SCALAR_RECIP = 3'd2;
  localparam logic [2:0] SMO_SCALAR_RSQRT = 3'd3;

  typedef struct packed {
    logic [2:0] op;
    logic [3:0] tag;
    smo_fp32_t  a;
    smo_fp32_t  b;
  } smo_scalar_req_t;

  typedef struct packed {
    logic [3:0] tag;
    smo_fp32_t  result;
  } smo_scalar_rsp_t;

  // Register file address: bank and index
  localparam int unsigned LDL_LANES = 4;
  localparam int unsigned LDL_ADDR_W = 9;
  localparam int unsigned LDL_TRI = 36;

  typedef enum logic [2:0] {
    LDL_BANK_S     = 3'd0,
    LDL_BANK_N     = 3'd1,
    LDL_BANK_P     = 3'd2,
    LDL_BANK_B     = 3'd3,
    LDL_BANK_LAYER = 3'd4,
    LDL_BANK_CONST = 3'd5
  } ldl_bank_e;

  // Per-layer scalars: index = kind * 8 + layer
  typedef enum logic [3:0] {
    LDL_SC_DIAG  = 4'd0,
    LDL_SC_RDIAG = 4'd1,
    LDL_SC_GAIN  = 4'd2,
    LDL_SC_RGAIN = 4'd3,
    LDL_SC_U     = 4'd4,
    LDL_SC_SINR  = 4'd5,
    LDL_SC_K     = 4'd6,
    LDL_SC_LAM   = 4'd7,
    LDL_SC_T     = 4'd8,
    LDL_SC_T2    = 4'd9
  } ldl_scalar_e;

  localparam int unsigned LDL_SCALARS = 80;

  // Constants: index 0 zero, 1 one, 8 + layer c_Q or zero when erased, 16 + layer e_Q, 24 LLR scale
  localparam logic [5:0] LDL_CONST_ZERO = 6'd0;
  localparam logic [5:0] LDL_CONST_ONE = 6'd1;
  localparam logic [5:0] LDL_CONST_CQ = 6'd8;
  localparam logic [5:0] LDL_CONST_EQ = 6'd16;
  localparam logic [5:0] LDL_CONST_SCALE = 6'd24;

  typedef struct packed {
    ldl_bank_e  bank;
    logic [6:0] index;
  } ldl_addr_t;

  typedef enum logic [1:0] {
    LDL_PRE_NONE  = 2'd0,
    LDL_PRE_FLOOR = 2'd1,
    LDL_PRE_CLAMP = 2'd2
  } ldl_pre_e;

  typedef struct packed {
    logic      valid;
    ldl_addr_t dst;
    ldl_addr_t c;
    ldl_addr_t a;
    ldl_addr_t b;
    logic      a_shared;
    logic      conj_a;
    logic      conj_b;
    logic      subtract;
  } ldl_lane_op_t;

  typedef struct packed {
    logic                   valid;
    ldl_pre_e               pre;
    ldl_addr_t              src;
    ldl_addr_t              aux;
    ldl_addr_t              dst;
    ldl_addr_t              side;
    logic [SMO_LAYER_W-1:0] layer;
  } ldl_recip_op_t;

  // A group stays in one row of its phase, so the operand that follows the row is read once for every lane
  typedef struct packed {
    logic                         valid;
    ldl_addr_t                    shared;
    ldl_lane_op_t [LDL_LANES-1:0] lane;
    ldl_recip_op_t                recip;
  } ldl_group_t;

  // Program phases, in program order within a column and after the last column
  typedef enum logic [4:0] {
    LDL_PH_RCP   = 5'd0,
    LDL_PH_RCPA  = 5'd1,
    LDL_PH_BACC  = 5'd2,
    LDL_PH_NROW  = 5'd3,
    LDL_PH_PCOMP = 5'd4,
    LDL_PH_UPD   = 5'd5,
    LDL_PH_ZUPD  = 5'd6,
    LDL_PH_RCPCL = 5'd7,
    LDL_PH_K     = 5'd8,
    LDL_PH_U     = 5'd9,
    LDL_PH_LAM   = 5'd10,
    LDL_PH_SNR   = 5'd11,
    LDL_PH_T     = 5'd12,
    LDL_PH_T2    = 5'd13,
    LDL_PH_MUP   = 5'd14,
    LDL_PH_MLO   = 5'd15,
    LDL_PH_MDG   = 5'd16,
    LDL_PH_DONE  = 5'd17
  } ldl_phase_e;

  // Upper-triangle index of (row, col), row <= col
  function automatic logic [5:0] ldl_tri(input logic [3:0] row, input logic [3:0] col);
    logic [5:0] row_base;
    unique case (row[2:0])
      3'd0: row_base = 6'd0;
      3'd1: row_base = 6'd8;
      3'd2: row_base = 6'd15;
      3'd3: row_base = 6'd21;
      3'd4: row_base = 6'd26;
      3'd5: row_base = 6'd30;
      3'd6: row_base = 6'd33;
      default: row_base = 6'd35;
    endcase
    return row_base + 6'(col - row);
  endfunction

  function automatic ldl_addr_t ldl_tri_addr(input ldl_bank_e bank, input logic [3:0] row,
                                             input logic [3:0] col);
    return '{bank: bank, index: {1'b0, ldl_tri(row, col)}};
  endfunction

  // Row and column of an upper-triangle index
  function automatic int ldl_tri_row(input int index);
    int base;
    base = 0;
    for (int row = 0; row < SMO_LAYERS; row++) begin
      if (index >= base && index < base + SMO_LAYERS - row) return row;
      base += SMO_LAYERS - row;
    end
    return 0;
  endfunction

  function automatic int ldl_tri_col(input int index);
    int base;
    base = 0;
    for (int row = 0; row < SMO_LAYERS; row++) begin
      if (index >= base && index < base + SMO_LAYERS - row) return row + index - base;
      base += SMO_LAYERS - row;
    end
    return 0;
  endfunction

  // Lane banks. A lane's operation always has the column of its destination equal to the lane modulo 4, so a
  // lane reads its accumulator from the entries of its own columns and its varying operand and destination
  // from the entries with its row or column.
  function automatic logic ldl_lane_col_entry(input int lane, input int index);
    return ldl_tri_col(index) % LDL_LANES == lane;
  endfunction

  function automatic logic ldl_lane_entry(input int lane, input int index);
    return ldl_tri_row(index) % LDL_LANES == lane || ldl_tri_col(index) % LDL_LANES == lane;
  endfunction

  function automatic logic ldl_diag_entry(input int index);
    return ldl_tri_row(index) == ldl_tri_col(index);
  endfunction

  // The same views as constant masks, one bit an entry, for the register file's ports
  typedef logic [LDL_LANES-1:0][LDL_TRI-1:0] ldl_tri_mask_t;

  function automatic ldl_tri_mask_t ldl_lane_col_mask();
    ldl_tri_mask_t mask;
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      for (int index = 0; index < LDL_TRI; index++)
      mask[lane][index] = ldl_lane_col_entry(lane, index);
    end
    return mask;
  endfunction

  function automatic ldl_tri_mask_t ldl_lane_mask();
    ldl_tri_mask_t mask;
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      for (int index = 0; index < LDL_TRI; index++) mask[lane][index] = ldl_lane_entry(lane, index);
    end
    return mask;
  endfunction

  function automatic logic [LDL_TRI-1:0] ldl_diag_mask();
    logic [LDL_TRI-1:0] mask;
    for (int index = 0; index < LDL_TRI; index++) mask[index] = ldl_diag_entry(index);
    return mask;
  endfunction

  // Layer indices are four bits wide in the program, and only layers 0 to 7 address a scalar
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ldl_addr_t ldl_scalar_addr(input ldl_scalar_e kind, input logic [3:0] layer);
    return '{bank: LDL_BANK_LAYER, index: {kind[3:0], layer[2:0]}};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ldl_addr_t ldl_const_addr(input logic [5:0] index);
    return '{bank: LDL_BANK_CONST, index: {1'b0, index}};
  endfunction

  // Service requesters: smo_sinr, smo_ssor and, in the precoder build, smo_prec
  localparam int unsigned LDL_REQ_SINR = 0;
  localparam int unsigned LDL_REQ_SSOR = 1;
  localparam int unsigned LDL_REQ_PREC = 2;

  typedef logic [1:0] ldl_requester_t;

  // Service request identity, carried with an operation to its response
  typedef struct packed {
    ldl_requester_t requester;
    logic [3:0]     tag;
  } ldl_srv_id_t;

  // Reciprocal square root of the service: result exponent correction and the +0 of an invalid operand
  typedef struct packed {
    ldl_srv_id_t id;
    logic        rsqrt;
    logic        zero;
    logic [7:0]  shift;
  } ldl_srv_recip_t;

  // Operation in flight on a lane: the register it writes, or the service request it answers
  typedef struct packed {
    logic        valid;
    logic        service;
    ldl_addr_t   dst;
    ldl_srv_id_t srv;
  } ldl_lane_tag_t;

  // Binary32 helpers
  localparam logic [15:0] LDL_WP_MAX = 16'd32767;
  localparam logic [17:0] LDL_BETA_MAX = 18'h3FFFF;

  // Leading-zero count and left-justified magnitude of a 40-bit value
  function automatic logic [45:0] ldl_normalize40(input logic [39:0] magnitude);
    logic [5:0] lead_zeros;
    lead_zeros = 6'd40;
    for (int bit_index = 0; bit_index < 40; bit_index++) begin
      if (magnitude[bit_index]) begin
        lead_zeros = 6'(39 - bit_index);
      end
    end
    return {lead_zeros, magnitude << lead_zeros};
  endfunction

  // Round a left-justified magnitude to binary32; exp_msb is the biased exponent of bit 39
  function automatic logic [31:0] ldl_round_fp(input logic sign, input logic [39:0] justified,
                                               input logic [5:0] lead_zeros,
                                               input logic signed [10:0] exp_msb);
    logic        [24:0] mant;
    logic               unused_hidden;
    logic               round_up;
    logic signed [10:0] exponent;
    if (lead_zeros == 6'd40) begin
      return 32'd0;
    end
    round_up = justified[15] & ((|justified[14:0]) | justified[16]);
    mant = {1'b0, justified[39:16]} + 25'(round_up);
    unused_hidden = mant[23];
    exponent = exp_msb - 11'(lead_zeros) + (mant[24] ? 11'sd1 : 11'sd0);
    if (exponent <= 11'sd0) begin
      return 32'd0;
    end
    return {sign, exponent[7:0], mant[24] ? 23'd0 : mant[22:0]};
  endfunction

  function automatic logic ldl_fp_less(input logic [31:0] a, input logic [31:0] b);
    logic a_zero;
    logic b_zero;
    a_zero = (a[30:23] == 8'd0);
    b_zero = (b[30:23] == 8'd0);
    if (a_zero && b_zero) return 1'b0;
    if (a_zero) return !b[31];
    if (b_zero) return a[31];
    if (a[31] != b[31]) return a[31];
    return a[31] ? (a[30:0] > b[30:0]) : (a[30:0] < b[30:0]);
  endfunction

  function automatic logic [31:0] ldl_const_cq(input smo_mod_e modulation);
    unique case (modulation)
      SMO_MOD_QPSK: return 32'h4035_04F3;
      SMO_MOD_16QAM: return 32'h3FA1_E89B;
      SMO_MOD_64QAM: return 32'h3F1E_01B3;
      default: return 32'h3E9D_130E;
    endcase
  endfunction

  // Cap of lambda in a detection PRB, 2^16 / ((2^m - 1) d_Q) with m bits per axis
  function automatic logic [31:0] ldl_const_lambda_max(input smo_mod_e modulation);
    unique case (modulation)
      SMO_MOD_QPSK: return 32'h47B5_04F3;
      SMO_MOD_16QAM: return 32'h4786_EC81;
      SMO_MOD_64QAM: return 32'h476D_028C;
      default: return 32'h475E_85A9;
    endcase
  endfunction

  function automatic logic [31:0] ldl_const_eq(input smo_mod_e modulation);
    unique case (modulation)
      SMO_MOD_QPSK: return 32'h3FB5_04F3;
      SMO_MOD_16QAM: return 32'h3F21_E89B;
      SMO_MOD_64QAM: return 32'h3E9E_01B3;
      default: return 32'h3E1D_130E;
    endcase
  endfunction

  // Phase-1 scale of a transform-precoded row, 2^13
  localparam logic [31:0] LDL_TP_SCALE = 32'h4600_0000;

  // Column shifts c_j of a PRB
  typedef logic [SMO_LAYERS-1:0][SMO_EXP_W-1:0] ldl_col_shift_t;

  // One part of a row of M on its way to 16 bits. The exponent is the biased exponent less c_j, offset by 15 so
  // that it stays positive, and 0 marks a zero part or a column at or above the layer count. The row's largest
  // part lands in [2^14, 2^15), so every part drops at least the low 8 bits of its mantissa, and only the top 15
  // fraction bits are kept.
  typedef struct packed {
    logic        sign;
    logic [8:0]  exponent;
    logic [14:0] fraction;
  } ldl_m_part_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ldl_m_part_t ldl_m_part(input logic [31:0] value, input logic [3:0] col_shift,
                                             input logic used);
    /* verilator lint_on UNUSEDSIGNAL */
    ldl_m_part_t part;
    part.sign = value[31];
    part.exponent = (!used || value[30:23] == 8'd0) ? 9'd0 : {1'b0, value[30:23]} + {5'd0, ~col_shift};
    part.fraction = value[22:8];
    return part;
  endfunction

  // Round half away from zero of a part that lies drop powers of two below the row's largest, saturated to 16
  // bits. The mantissa is shifted to half-LSBs and then halved with the carry of the rounding. A part 16 or more
  // powers of two down is below 1/4 after scaling and rounds to zero.
  function automatic logic [15:0] ldl_m_part_to_m16(input ldl_m_part_t part,
                                                    input logic [8:0] drop);
    logic [15:0] halves;
    logic [16:0] magnitude;
    logic [15:0] limited;
    if (part.exponent == 9'd0 || drop > 9'd15) return 16'd0;
    halves = {1'b1, part.fraction} >> drop[3:0];
    magnitude = ({1'b0, halves} + 17'd1) >> 1;
    limited = (magnitude > 17'(LDL_WP_MAX)) ? LDL_WP_MAX : magnitude[15:0];
    return part.sign ? 16'(-limited) : limited;
  endfunction

  // Round half up of a non-negative value, saturated to 18 bits
  function automatic logic [17:0] ldl_to_beta(input logic [31:0] value);
    logic signed [10:0] exponent;
    logic [5:0] shift;
    logic [39:0] mant;
    logic [39:0] magnitude;
    if (value[31] || value[30:23] == 8'd0) return 18'd0;
    exponent = $signed({3'b000, value[30:23]}) - 11'sd127;
    if (exponent < -11'sd1) return 18'd0;
    if (exponent >= 11'sd18) return LDL_BETA_MAX;
    shift = 6'(11'sd23 - exponent);
    mant = {16'd0, 1'b1, value[22:0]};
    magnitude = (mant + (40'd1 << (shift - 6'd1))) >> shift;
    return (magnitude > 40'(LDL_BETA_MAX)) ? LDL_BETA_MAX : magnitude[17:0];
  endfunction

  // Noise floor of a job, in powers of four below the lower median of the enabled ports' variances
  localparam int unsigned LDL_NOISE_FLOOR_STEPS = 3;

endpackage
