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

  function automatic logic [SMO_IDFT_MAG_W-1:0] smo_idft_mag(input smo_cint16_t v);
    logic [SMO_IDFT_MAG_W-1:0] re_mag;
    logic [SMO_IDFT_MAG_W-1:0] im_mag;
    re_mag = v.re[SMO_IQ_W-1] ? SMO_IDFT_MAG_W'(-$signed({v.re[SMO_IQ_W-1], v.re})) :
        SMO_IDFT_MAG_W'(v.re);
    im_mag = v.im[SMO_IQ_W-1] ? SMO_IDFT_MAG_W'(-$signed({v.im[SMO_IQ_W-1], v.im})) :
        SMO_IDFT_MAG_W'(v.im);
    return re_mag | im_mag;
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

  // rnd(u, f) for 1 <= f, into 16 bits; the leaf guards keep the result in range
  function automatic logic signed [SMO_IQ_W-1:0] smo_idft_round(
      input logic signed [SMO_ACC_W-1:0] u, input logic [4:0] f);
    logic signed [SMO_ACC_W-1:0] t;
    t = u >>> (f - 5'd1);
    t = t + SMO_ACC_W'(1);
    t = t >>> 1;
    return t[SMO_IQ_W-1:0];
  endfunction

  // Alignment of a pass-1 word to the symbol's smallest scale
  function automatic logic signed [SMO_IQ_W-1:0] smo_idft_align(input logic signed [SMO_IQ_W-1:0] w,
                                                                input logic [5:0] s);
    logic signed [SMO_IQ_W+1:0] t;
    if (s == '0) begin
      return w;
    end
    if (s > 6'd18) begin
      return '0;
    end
    t = (SMO_IQ_W + 2)'(w) >>> (s - 6'd1);
    t = t + (SMO_IQ_W + 2)'(1);
    t = t >>> 1;
    return t[SMO_IQ_W-1:0];
  endfunction

  // Time-domain value of an exact sum at scale s
  function automatic logic signed [SMO_X_W-1:0] smo_idft_out(
      input logic signed [SMO_ACC_W-1:0] acc, input logic signed [SMO_IDFT_SIGMA_W:0] s);
    localparam int unsigned WIDE = 64;
    logic signed [WIDE-1:0] t;
    logic [5:0] amount;
    if (s >= 0) begin
      amount = (s > 9'sd48) ? 6'd48 : 6'(s);
      t = WIDE'(acc);
      if (amount != '0) begin
        t = t >>> (amount - 6'd1);
        t = t + WIDE'(1);
        t = t >>> 1;
      end
    end else begin
      amount = (s < -9'sd24) ? 6'd24 : 6'(-s);
      t = WIDE'(acc) <<< amount;
    end
    if (t > WIDE'(131071)) begin
      return 18'sd131071;
    end
    if (t < -WIDE'(131071)) begin
      return -18'sd131071;
    end
    return t[SMO_X_W-1:0];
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
