// Types and arithmetic helpers of smo_idft
package smo_idft_pkg;
  import smo_pkg::*;

  localparam int unsigned SMO_IDFT_VEC = 64;
  localparam int unsigned SMO_IDFT_POS_W = 6;
  localparam int unsigned SMO_IDFT_LIST_W = 7;
  localparam int unsigned SMO_IDFT_PANEL = 16;
  localparam int unsigned SMO_IDFT_TILE_ADDR_W = 8;
  localparam int unsigned SMO_IDFT_MAG_W = SMO_IQ_W + 1;
  localparam int unsigned SMO_IDFT_SIGMA_W = 8;
  localparam int unsigned SMO_IDFT_GROUPS = 4;
  localparam int unsigned SMO_IDFT_WLOAD_WAIT = SMO_IDFT_PANEL / 2;

  // What the current step does with each list entry
  typedef enum logic [1:0] {
    SMO_IDFT_RUN_LEAF = 2'd0,
    SMO_IDFT_RUN_UNIT = 2'd1,
    SMO_IDFT_RUN_UE   = 2'd2,
    SMO_IDFT_RUN_UE0  = 2'd3
  } smo_idft_run_e;

  // Tag of an array operation or twiddle request: its lanes are list entries base to base + 7 of the
  // step of context ctx
  typedef struct packed {
    logic [1:0]                 ctx;
    logic [SMO_IDFT_LIST_W-1:0] base;
    logic [7:0]                 mask;
  } smo_idft_tag_t;

  localparam int unsigned SMO_IDFT_TAG_W = $bits(smo_idft_tag_t);

  typedef struct packed {
    logic signed [SMO_X_W-1:0] im;
    logic signed [SMO_X_W-1:0] re;
  } smo_idft_x_t;

  // A value with the bit length of a part's magnitude, which is all that a step's shift needs. For a negative
  // part p the magnitude is ~p + 1, and ~p with its lowest clear bit set has the same bit length without a
  // carry chain.
  function automatic logic [SMO_IDFT_MAG_W-1:0] smo_idft_span(input logic signed [SMO_IQ_W-1:0] p);
    logic [SMO_IDFT_MAG_W-1:0] wide;
    logic [SMO_IDFT_MAG_W-1:0] span;
    wide = SMO_IDFT_MAG_W'(p);
    span = wide;
    if (p[SMO_IQ_W-1]) begin
      for (int i = 0; i < SMO_IDFT_MAG_W; i++) begin
        span[i] = !wide[i] || (wide & ((SMO_IDFT_MAG_W'(1) << i) - SMO_IDFT_MAG_W'(1))) == '0;
      end
    end
    return span;
  endfunction

  function automatic logic [SMO_IDFT_MAG_W-1:0] smo_idft_mag(input smo_cint16_t v);
    return smo_idft_span(v.re) | smo_idft_span(v.im);
  endfunction

  // x + carry, each bit's carry taken as an AND over the bits below it rather than rippled
  function automatic logic [SMO_X_W-1:0] smo_idft_inc(input logic [SMO_X_W-1:0] x,
                                                      input logic carry);
    logic [SMO_X_W-1:0] sum;
    for (int i = 0; i < SMO_X_W; i++) begin
      sum[i] = x[i] ^ (carry && (x | ~((SMO_X_W'(1) << i) - SMO_X_W'(1))) == '1);
    end
    return sum;
  endfunction

  function automatic logic [4:0] smo_idft_bits(input logic [SMO_IDFT_MAG_W-1:0] v);
    logic [4:0] length;
    length = '0;
    for (int b = 0; b < SMO_IDFT_MAG_W; b++) begin
      if (v[b]) begin
        length = 5'(b + 1);
      end
    end
    return length;
  endfunction

  // rnd(u, f) for 1 <= f, into 16 bits, given f - 1; the leaf guards keep the result in range. The bit shifted
  // out last rounds the rest up.
  function automatic logic signed [SMO_IQ_W-1:0] smo_idft_round(
      input logic signed [SMO_ACC_W-1:0] u, input logic [4:0] f_less_one);
    logic [SMO_IQ_W:0] t;
    t = (SMO_IQ_W + 1)'(u >>> f_less_one);
    return SMO_IQ_W'(smo_idft_inc(SMO_X_W'(t[SMO_IQ_W:1]), t[0]));
  endfunction

  // Alignment of a pass-1 word to the symbol's smallest scale
  function automatic logic signed [SMO_IQ_W-1:0] smo_idft_align(input logic signed [SMO_IQ_W-1:0] w,
                                                                input logic [5:0] s);
    logic [SMO_IQ_W:0] t;
    if (s == '0) begin
      return w;
    end
    if (s > 6'd18) begin
      return '0;
    end
    t = (SMO_IQ_W + 1)'((SMO_IQ_W + 2)'(w) >>> (s - 6'd1));
    return SMO_IQ_W'(smo_idft_inc(SMO_X_W'(t[SMO_IQ_W:1]), t[0]));
  endfunction

  // Shift of an exact sum at scale s: right by min(s, 48), or left by min(-s, 24) when s is negative
  typedef struct packed {
    logic       left;
    logic [5:0] amount;
  } smo_idft_out_shift_t;

  function automatic smo_idft_out_shift_t smo_idft_out_shift(
      input logic signed [SMO_IDFT_SIGMA_W:0] s);
    smo_idft_out_shift_t shift;
    shift.left = s < 0;
    if (s >= 0) begin
      shift.amount = (s > 9'sd48) ? 6'd48 : 6'(s);
    end else begin
      shift.amount = (s < -9'sd24) ? 6'd24 : 6'(-s);
    end
    return shift;
  endfunction

  // Time-domain value of an exact sum, sat_18(rnd(acc, s)). We shift to h and take the last bit shifted out as
  // the carry c, so the result is h + c. Saturation is read from the bits of h above the 18-bit range, with
  // h + c = 2^17 and -2^17 as the two edge cases.
  function automatic logic signed [SMO_X_W-1:0] smo_idft_out(input logic signed [SMO_ACC_W-1:0] acc,
                                                             input smo_idft_out_shift_t shift);
    localparam int unsigned WIDE = 64;
    localparam int unsigned TOP = SMO_X_W - 1;
    logic signed [WIDE-1:0] wide;
    logic signed [WIDE-1:0] h;
    logic carry;
    logic high_zero;
    logic high_ones;
    logic over;
    logic under;
    wide  = WIDE'(acc);
    h     = wide;
    carry = 1'b0;
    if (shift.left) begin
      h = wide <<< shift.amount;
    end else if (shift.amount != '0) begin
      h = wide >>> shift.amount;
      carry = wide[shift.amount-6'd1];
    end
    high_zero = h[WIDE-1:TOP] == '0;
    high_ones = h[WIDE-1:TOP] == '1;
    over = !h[WIDE-1] && (!high_zero || (h[TOP-1:0] == '1 && carry));
    under = h[WIDE-1] && (!high_ones || (h[TOP-1:0] == '0 && !carry));
    if (over) begin
      return 18'sd131071;
    end
    if (under) begin
      return -18'sd131071;
    end
    return smo_idft_inc(h[SMO_X_W-1:0], carry);
  endfunction

  function automatic logic [3:0] smo_idft_qm(input smo_mod_e mod, input logic bpsk);
    if (bpsk) begin
      return 4'd1;
    end
    case (mod)
      SMO_MOD_QPSK: return 4'd2;
      SMO_MOD_16QAM: return 4'd4;
      SMO_MOD_64QAM: return 4'd6;
      default: return 4'd8;
    endcase
  endfunction

  // v * Qm by shifts, Qm being 1, 2, 4, 6 or 8
  function automatic logic [23:0] smo_idft_times_qm(input logic [23:0] v, input logic [3:0] qm);
    case (qm)
      4'd1: return v;
      4'd2: return v << 1;
      4'd4: return v << 2;
      4'd6: return (v << 2) + (v << 1);
      default: return v << 3;
    endcase
  endfunction

endpackage
