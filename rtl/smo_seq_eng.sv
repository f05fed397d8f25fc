// Weight-formation engine of smo_seq, in two halves that each own a channel
// buffer's PRB. The front whitens a tile, forms the Gram matrix on the array
// and sends it to smo_ldl or smo_ssor. The back takes the rows of M in Gram
// order, sizes the weight rows, and loads and column-scales W once the apply
// of the previous PRB has issued its last word. For SSOR PRBs the front may
// run ahead of the back, so that smo_ssor holds up to SSOR_PRBS of them. A
// precoding PRB skips the whitening and loads W transposed, and smo_seq_prec
// has its rows normalized by smo_prec before the apply.
module smo_seq_eng
  import smo_pkg::*;
  import smo_cmac_pkg::*;
  import smo_seq_pkg::*;
#(
    parameter int unsigned SSOR_PRBS = 2,
    parameter bit PRECODER = 1'b0
) (
    input logic clk,
    input logic rst_n,
    // channel tiles
    input smo_chan_tile_t [1:0] tile_seq_chan,
    output logic seq_tile_chan_rd_en,
    output logic seq_tile_chan_rd_buf,
    output logic [SMO_LAYER_W-1:0] seq_tile_chan_rd_col,
    output logic [1:0] seq_tile_chan_rd_word,
    input smo_word8_t tile_seq_chan_rd_data,
    output logic seq_tile_chan_wr_en,
    output logic seq_tile_chan_wr_buf,
    output logic [SMO_LAYER_W-1:0] seq_tile_chan_wr_col,
    output logic [1:0] seq_tile_chan_wr_word,
    output smo_word8_t seq_tile_chan_wr_data,
    output logic seq_tile_chan_release,
    output logic seq_tile_chan_release_buf,
    // Gram out and M back, exact mode
    output logic seq_ldl_gram_valid,
    input logic seq_ldl_gram_ready,
    output smo_gram_t seq_ldl_gram,
    input logic ldl_seq_minv_valid,
    output logic ldl_seq_minv_ready,
    input smo_minv_row_t ldl_seq_minv,
    // Gram out and M back, SSOR mode
    output logic seq_ssor_gram_valid,
    input logic seq_ssor_gram_ready,
    output smo_gram_t seq_ssor_gram,
    input logic ssor_seq_minv_valid,
    output logic ssor_seq_minv_ready,
    input smo_minv_row_t ssor_seq_minv,
    // norms out and scale factors back, precoding PRBs
    output logic seq_prec_norm_valid,
    input logic seq_prec_norm_ready,
    output smo_prec_norm_t seq_prec_norm,
    input logic prec_seq_scale_valid,
    output logic prec_seq_scale_ready,
    input smo_prec_scale_t prec_seq_scale,
    input smo_cmac_res_t cmac_seq_res,
    input logic [SMO_LAYERS-1:0][SMO_IQ_W-2:0] gram_changes,
    // slot state
    input logic [SMO_SLOTS-1:0] white_valid,
    input logic [SMO_SLOTS-1:0][SMO_PORTS-1:0][SMO_WHITE_W-1:0] white_wp,
    input logic [SMO_SLOTS-1:0][SMO_EXP_W-1:0] white_kmin,
    input logic [SMO_SLOTS-1:0] drop,
    input logic [SMO_SLOTS-1:0] drop_now,
    // apply and array state
    input logic apply_active,
    input logic apply_end,
    input logic ssor_acc_busy,
    // engine state
    output smo_chan_tile_t chan,
    output logic chan_take,
    output logic chan_skip,
    output logic eng_issue,
    output logic eng_acc_claim,
    output logic [SMO_SLOTS-1:0] eng_gram_open,
    output logic eng_handoff,
    output logic eng_drop_q,
    output logic eng_prec_q,
    output logic eng_idle,
    output smo_seq_issue_t eng_sel,
    // context of the PRB being prepared
    output smo_slot_t eng_slot_q,
    output logic [SMO_LAYER_CNT_W-1:0] eng_layers_q,
    output logic [SMO_PRB_W-1:0] hdr_prb_q,
    output smo_layer_ctx_t [SMO_LAYERS-1:0] hdr_layer_q,
    output logic [SMO_EXP_W:0] hdr_exponent_q,
    output logic [SMO_LAYERS-1:0][SMO_BETA_W-1:0] beta_q,
    output logic [SMO_LAYERS-1:0] erased_q,
    output logic [SMO_LAYERS-1:0][SMO_MEXP_W-1:0] em_q,
    output logic [SMO_LAYERS-1:0][SMO_CMAC_SHIFT_W-1:0] row_shift
);

  localparam int unsigned ROWS = SMO_LAYERS;
  localparam int unsigned COLS = SMO_SAMPLES_PER_WORD;
  localparam int unsigned WORDS = SMO_WORDS_PER_RE;
  localparam int unsigned WAIT_W = 3;
  localparam bit PREC = PRECODER;
  // Cycles between the last select of a weight write and the first select that reads it
  localparam logic [WAIT_W-1:0] LOAD_WAIT = WAIT_W'(SMO_CMAC_WLOAD_WR_LAT - 1);

  typedef enum logic [1:0] {
    FRONT_CHAN,
    FRONT_WORK,
    FRONT_READOUT,
    FRONT_READOUT_WAIT
  } front_e;

  typedef enum logic [2:0] {
    BACK_WAIT_M,
    BACK_SIZE,
    BACK_SIZE_WAIT,
    BACK_FREE,
    BACK_LOAD,
    BACK_SCALE,
    BACK_SCALE_WAIT,
    BACK_PREC
  } back_e;

  // PRB of each channel buffer
  logic           [                1:0]                                 held_q;
  logic           [                1:0]                                 open_q;
  logic           [                1:0]                                 dropped_q;
  smo_seq_prb_t   [                1:0]                                 prb_q;

  // Front: whitening, Gram pass and readout
  front_e                                                               front_q;
  logic                                                                 front_buf_q;
  smo_slot_t                                                            front_slot;
  logic           [SMO_LAYER_CNT_W-1:0]                                 front_layers;
  logic                                                                 front_drop;
  logic                                                                 front_free;
  logic                                                                 front_release;
  logic                                                                 release_wait_q;
  logic                                                                 release_wait_buf_q;
  logic                                                                 front_pass;
  logic                                                                 front_claim;
  logic                                                                 front_whiten_go;
  logic                                                                 front_gram_go;
  logic                                                                 run_ahead;
  logic                                                                 chan_ok;
  logic                                                                 chan_bad;
  logic           [    SMO_LAYER_W-1:0]                                 eng_col_q;
  logic           [                1:0]                                 eng_word_q;
  logic           [    SMO_LAYER_W-1:0]                                 gram_port_q;
  logic           [                2:0]                                 white_word_q;
  logic           [SMO_LAYER_CNT_W+1:0]                                 white_count_q;
  logic           [SMO_LAYER_CNT_W+1:0]                                 white_target;
  logic                                                                 white_ready;
  logic                                                                 gram_ready;
  logic                                                                 white_landed_q;
  logic                                                                 front_ssor;
  logic           [SMO_LAYER_CNT_W-1:0]                                 readout_count_q;
  logic           [SMO_LAYER_CNT_W-1:0]                                 gram_rows_q;
  logic                                                                 front_last_col;
  logic                                                                 front_prec;
  logic                                                                 front_copy_go;
  logic                                                                 copy_valid_q;
  logic           [    SMO_LAYER_W-1:0]                                 copy_col_q;
  logic                                                                 copy_bank_q;

  // Back: M rows, sizing, load and column scaling
  back_e                                                                back_q;
  logic                                                                 back_buf_q;
  smo_seq_prb_t                                                         back_prb;
  logic                                                                 back_drop;
  logic                                                                 back_release;
  logic                                                                 back_acc_go;
  logic                                                                 back_op;
  logic                                                                 back_holds_issue;
  logic                                                                 scale_go;
  logic           [    SMO_LAYER_W-1:0]                                 weight_col_q;
  logic           [                1:0]                                 weight_word_q;
  logic           [         WAIT_W-1:0]                                 wait_q;
  logic           [                2:0]                                 size_count_q;
  logic           [SMO_LAYER_CNT_W+1:0]                                 load_margin;
  logic                                                                 weight_last_col;
  logic                                                                 back_prec;
  logic                                                                 back_weight_pass;
  logic                                                                 back_reads;
  logic                                                                 back_last_load;

  // Precoding part
  logic                                                                 prec_start;
  logic                                                                 prec_acc_go;
  logic                                                                 prec_done;
  logic                                                                 prec_go;
  logic                                                                 prec_holds_issue;
  logic                                                                 prec_acc_claim;
  logic                                                                 prec_shift;
  smo_cmac_op_t                                                         prec_op;
  smo_cint16_t    [           COLS-1:0]                                 load_col_data;
  logic           [           ROWS-1:0][SMO_CMAC_SHIFT_W-1:0]           load_row_shift;

  smo_cint16_t    [                1:0][            COLS-1:0][ROWS-1:0] trans_q;
  smo_cint16_t    [           ROWS-1:0][            ROWS-1:0]           m_q;
  logic           [           ROWS-1:0][  SMO_CMAC_MAG_W-1:0]           size_or_q;
  smo_seq_tag_t                                                         sel_tag;
  smo_seq_issue_t                                                       sel;
  smo_seq_tag_t                                                         white_tag;
  smo_seq_tag_t                                                         size_tag;

  // M rows of the back's PRB
  logic                                                                 minv_valid;
  smo_minv_row_t                                                        minv;
  logic                                                                 minv_take;

  // Gram buffer and sender
  logic                                                                 send_busy_q;
  logic                                                                 gram_send_start;
  logic                                                                 gram_readout_start;

  function automatic logic [SMO_CMAC_SHIFT_W-1:0] row_exponent(
      input logic [SMO_CMAC_MAG_W-1:0] mag);
    int unsigned bits;
    bits = 0;
    for (int unsigned b = 0; b < SMO_CMAC_MAG_W; b++) begin
      if (mag[b]) bits = b + 1;
    end
    return bits > SMO_IQ_W - 1 ? SMO_CMAC_SHIFT_W'(bits - (SMO_IQ_W - 1)) : '0;
  endfunction

  // Leading zeros of a column's sign changes, 15 for a column of zeros and minus ones
  function automatic logic [SMO_EXP_W-1:0] left_shift(input logic [SMO_IQ_W-2:0] changes);
    logic [SMO_EXP_W-1:0] n;
    n = SMO_EXP_W'(SMO_IQ_W - 1);
    for (int b = 0; b < SMO_IQ_W - 1; b++) begin
      if (changes[b]) n = SMO_EXP_W'(SMO_IQ_W - 2 - b);
    end
    return n;
  endfunction

  function automatic smo_cint16_t scale_word(input logic [SMO_WHITE_W-1:0] factor);
    smo_cint16_t v;
    v.re = factor;
    v.im = '0;
    return v;
  endfunction

  assign front_slot = prb_q[front_buf_q].slot;
  assign front_layers = prb_q[front_buf_q].n_layers;
  assign back_prb = prb_q[back_buf_q];
  assign front_drop = dropped_q[front_buf_q] || drop_now[front_slot];
  assign back_drop = dropped_q[back_buf_q] || drop_now[back_prb.slot];
  assign front_prec = PREC && prb_q[front_buf_q].precode;
  assign back_prec = PREC && back_prb.precode;

  // Channel tile of the front
  assign chan = tile_seq_chan[front_buf_q];
  assign chan_ok = chan.valid && !chan.err && !(drop[chan.cmd.slot] && !chan.cmd.job_first) &&
      white_valid[chan.cmd.slot];
  assign chan_bad = chan.valid && (chan.err || (drop[chan.cmd.slot] && !chan.cmd.job_first));

  // The front looks at its buffer only once the PRB there has left the back
  // and the release of that buffer has reached the tile unit, because the
  // tile status stays valid for a cycle after the release.
  assign front_free = front_q == FRONT_CHAN && !held_q[front_buf_q] && !release_wait_q &&
      !(seq_tile_chan_release && seq_tile_chan_release_buf == front_buf_q);

  // Run-ahead: an SSOR PRB may be taken while the back holds another SSOR
  // PRB, as long as smo_ssor has room for both. The first tile of a job and
  // a tile that is skipped wait for an idle back, as they did without
  // run-ahead. The slot's whitening factors may still be the previous job's
  // until its end-of-job item passes, and errors are seen where they were.
  assign run_ahead = chan.cmd.ssor && !chan.cmd.job_first && prb_q[!front_buf_q].ssor &&
      (SSOR_PRBS >= 2 || !open_q[!front_buf_q]);
  assign chan_take = front_free && chan_ok && (!held_q[!front_buf_q] || run_ahead);
  assign chan_skip = front_free && chan_bad && !held_q[!front_buf_q];

  // Accumulator use. The back has the engine's slot first, and the front's
  // Gram pass and the back's sizing and load passes never overlap: a Gram
  // pass opens only outside a weight pass, and a weight pass waits for the
  // readout of an open Gram pass.
  assign front_last_col = eng_col_q == SMO_LAYER_W'(front_layers - 1'b1);
  assign weight_last_col = weight_col_q == SMO_LAYER_W'(back_prb.n_layers - 1'b1);

  // For an SSOR PRB, whitening runs one word ahead of the Gram pass, into
  // the other bank of the transposer. Word w may be whitened once the Gram of
  // word w - 2 has read its bank, and the Gram of a word starts as soon as all
  // of its whitened layers are back. An exact PRB keeps the schedule that the
  // exact-mode figures were measured with: it whitens a word only after the
  // Gram of the previous one, and its Gram starts one cycle after the last
  // whitened layer. Whitening ahead made the full-slot exact job slower, as its
  // engine operations then meet the apply words at other times.
  assign front_ssor = prb_q[front_buf_q].ssor;
  assign white_target = (SMO_LAYER_CNT_W + 2)'({1'b0, eng_word_q} + 3'd1) *
      (SMO_LAYER_CNT_W + 2)'(front_layers);
  assign white_ready = white_word_q != 3'(WORDS) &&
      (front_ssor ? white_word_q <= {1'b0, eng_word_q} + 3'd1 : white_word_q == {1'b0, eng_word_q});
  assign gram_ready = {1'b0, eng_word_q} < white_word_q &&
      (front_ssor ? white_count_q >= white_target : white_landed_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      white_landed_q <= 1'b0;
    end else begin
      white_landed_q <= white_count_q >= white_target;
    end
  end

  assign front_pass = (front_q == FRONT_WORK && (eng_word_q != '0 || gram_port_q != '0)) ||
      front_q == FRONT_READOUT ||
      (front_q == FRONT_READOUT_WAIT && readout_count_q != SMO_LAYER_CNT_W'(ROWS));
  assign front_claim = front_q == FRONT_WORK || front_q == FRONT_READOUT ||
      (front_q == FRONT_READOUT_WAIT && readout_count_q != SMO_LAYER_CNT_W'(ROWS));

  assign back_weight_pass = back_q == BACK_SIZE || back_q == BACK_LOAD;
  assign back_acc_go = !ssor_acc_busy && !front_pass;
  assign back_op = (back_weight_pass && back_acc_go) || prec_go ||
      (back_q == BACK_SCALE && scale_go && !ssor_acc_busy);
  // The column scaling keeps the slot while it waits, as the apply cannot use it
  assign back_holds_issue = (back_weight_pass && back_acc_go) || prec_holds_issue ||
      back_q == BACK_SCALE;

  // Whitening leaves an open SSOR pass alone, so that its products keep their grant bound.
  // A precoding PRB copies its channel words into the transposer by tile reads alone, so
  // the copy leaves the array slot to the apply.
  assign front_whiten_go = front_q == FRONT_WORK && white_ready && !back_op && !ssor_acc_busy;
  assign front_copy_go = front_whiten_go && front_prec;
  assign front_gram_go = front_q == FRONT_WORK && !white_ready && gram_ready && !back_op &&
      !ssor_acc_busy && (front_pass || !(back_weight_pass || prec_acc_claim));

  assign eng_issue = back_holds_issue || (front_whiten_go && !front_prec) || front_gram_go;
  assign eng_acc_claim = front_claim || back_weight_pass || prec_acc_claim;
  assign eng_handoff = back_q == BACK_SCALE_WAIT;
  assign eng_idle = front_q == FRONT_CHAN && held_q == '0 && open_q == '0 && back_q == BACK_WAIT_M;

  // Column scaling starts straight after the load. Register k was last
  // written (3 - k) * L selects before register 3, so it may be scaled once
  // the wait for register 3 is down to that margin.
  always_comb begin
    unique case (weight_word_q)
      2'd0:
      load_margin = (SMO_LAYER_CNT_W + 2)'({back_prb.n_layers, 1'b0}) +
                          (SMO_LAYER_CNT_W + 2)'(back_prb.n_layers);
      2'd1: load_margin = (SMO_LAYER_CNT_W + 2)'({back_prb.n_layers, 1'b0});
      2'd2: load_margin = (SMO_LAYER_CNT_W + 2)'(back_prb.n_layers);
      default: load_margin = '0;
    endcase
  end

  assign scale_go = (SMO_LAYER_CNT_W + 2)'(wait_q) <= load_margin;

  // Tile buffer releases. When the front and the back release in the same
  // cycle, the front's release goes out one cycle later, and the front
  // releases nothing more until it has.
  assign front_release = chan_skip || (front_q == FRONT_READOUT && front_drop && !release_wait_q);
  assign back_release = (back_q == BACK_WAIT_M && open_q[back_buf_q] && minv_valid && minv.last &&
                         back_drop) ||
      (back_q == BACK_FREE && back_drop) ||
      back_last_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_tile_chan_release <= 1'b0;
      seq_tile_chan_release_buf <= 1'b0;
      release_wait_q <= 1'b0;
      release_wait_buf_q <= 1'b0;
    end else begin
      seq_tile_chan_release <= front_release || back_release || release_wait_q;
      if (back_release) begin
        seq_tile_chan_release_buf <= back_buf_q;
        if (front_release) begin
          release_wait_q <= 1'b1;
          release_wait_buf_q <= front_buf_q;
        end
      end else if (release_wait_q) begin
        seq_tile_chan_release_buf <= release_wait_buf_q;
        release_wait_q <= 1'b0;
      end else begin
        seq_tile_chan_release_buf <= front_buf_q;
      end
    end
  end

  // Buffer state: held from the take to the hand-off of the weights, open
  // while the Gram is in a weight unit, dropped once the slot drops
  for (genvar b = 0; b < 2; b++) begin : g_buf
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[b] <= 1'b0;
        open_q[b] <= 1'b0;
        dropped_q[b] <= 1'b0;
      end else begin
        if (chan_take && front_buf_q == b) begin
          held_q[b] <= 1'b1;
          dropped_q[b] <= 1'b0;
        end else if (held_q[b] && drop_now[prb_q[b].slot]) begin
          dropped_q[b] <= 1'b1;
        end
        if (gram_send_start && front_buf_q == b) begin
          open_q[b] <= 1'b1;
        end else if (minv_take && minv.last && back_buf_q == b) begin
          open_q[b] <= 1'b0;
        end
        if ((front_release && !chan_skip && front_buf_q == b) ||
            (back_q == BACK_SCALE_WAIT && back_buf_q == b) ||
            (back_release && back_q != BACK_LOAD && back_buf_q == b)) begin
          held_q[b] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (chan_take && front_buf_q == b) begin
        prb_q[b].ssor <= chan.cmd.ssor;
        prb_q[b].precode <= PREC && chan.cmd.precode;
        prb_q[b].slot <= chan.cmd.slot;
        prb_q[b].n_layers <= chan.cmd.n_layers;
        prb_q[b].prb <= chan.cmd.prb;
        prb_q[b].layer <= chan.cmd.layer;
        prb_q[b].exponent <= (SMO_EXP_W + 1)'(chan.exponent) +
            (SMO_EXP_W + 1)'(white_kmin[chan.cmd.slot]);
      end
      // Column shifts, complete from the readout wait on
      if (front_q == FRONT_READOUT_WAIT && front_buf_q == b) begin
        for (int j = 0; j < ROWS; j++) begin
          prb_q[b].col_shift[j] <= j < int'(front_layers) ? left_shift(gram_changes[j]) : '0;
        end
      end
    end
  end

  // Front
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_q <= FRONT_CHAN;
      front_buf_q <= 1'b0;
      eng_col_q <= '0;
      eng_word_q <= '0;
      white_word_q <= '0;
      gram_port_q <= '0;
      readout_count_q <= '0;
    end else begin
      unique case (front_q)
        FRONT_CHAN: begin
          eng_col_q <= '0;
          eng_word_q <= '0;
          white_word_q <= '0;
          gram_port_q <= '0;
          if (chan_skip) begin
            front_buf_q <= !front_buf_q;
          end else if (chan_take) begin
            front_q <= FRONT_WORK;
          end
        end
        FRONT_WORK: begin
          if (front_whiten_go) begin
            eng_col_q <= eng_col_q + 1'b1;
            if (front_last_col) begin
              eng_col_q <= '0;
              white_word_q <= white_word_q + 1'b1;
            end
          end
          if (front_gram_go) begin
            gram_port_q <= gram_port_q + 1'b1;
            if (gram_port_q == SMO_LAYER_W'(COLS - 1)) begin
              eng_word_q <= eng_word_q + 1'b1;
              if (eng_word_q == 2'(WORDS - 1)) begin
                front_q <= FRONT_READOUT;
              end
            end
          end
        end
        FRONT_READOUT: begin
          readout_count_q <= '0;
          if (front_drop) begin
            if (!release_wait_q) begin
              front_buf_q <= !front_buf_q;
              front_q <= FRONT_CHAN;
            end
          end else if (!send_busy_q) begin
            front_q <= FRONT_READOUT_WAIT;
          end
        end
        FRONT_READOUT_WAIT: begin
          if (readout_count_q != SMO_LAYER_CNT_W'(ROWS)) begin
            readout_count_q <= readout_count_q + 1'b1;
          end
          if (gram_rows_q == SMO_LAYER_CNT_W'(ROWS)) begin
            front_buf_q <= !front_buf_q;
            front_q <= FRONT_CHAN;
          end
        end
        default: front_q <= FRONT_CHAN;
      endcase
    end
  end

  // Back. It follows the buffers in the order the front handed them over,
  // and steps past a buffer whose PRB the front abandoned or skipped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_q <= BACK_WAIT_M;
      back_buf_q <= 1'b0;
      weight_col_q <= '0;
      weight_word_q <= '0;
      wait_q <= '0;
    end else begin
      if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end
      unique case (back_q)
        BACK_WAIT_M: begin
          weight_col_q  <= '0;
          weight_word_q <= '0;
          if (!open_q[back_buf_q]) begin
            if (open_q[!back_buf_q]) begin
              back_buf_q <= !back_buf_q;
            end
          end else if (minv_valid && minv.last) begin
            if (back_drop) begin
              back_buf_q <= !back_buf_q;
            end else begin
              back_q <= BACK_SIZE;
            end
          end
        end
        BACK_SIZE: begin
          if (back_acc_go) begin
            weight_col_q <= weight_col_q + 1'b1;
            if (weight_last_col) begin
              weight_col_q  <= '0;
              weight_word_q <= weight_word_q + 1'b1;
              if (weight_word_q == 2'(WORDS - 1)) begin
                back_q <= BACK_SIZE_WAIT;
              end
            end
          end
        end
        BACK_SIZE_WAIT: begin
          if (size_count_q == 3'(WORDS)) begin
            back_q <= BACK_FREE;
          end
        end
        BACK_FREE: begin
          if (back_drop) begin
            back_buf_q <= !back_buf_q;
            back_q <= BACK_WAIT_M;
          end else if (!apply_active || apply_end) begin
            back_q <= BACK_LOAD;
          end
        end
        BACK_LOAD: begin
          if (back_acc_go) begin
            weight_col_q <= weight_col_q + 1'b1;
            if (weight_last_col) begin
              weight_col_q  <= '0;
              weight_word_q <= weight_word_q + 1'b1;
              if (weight_word_q == 2'(WORDS - 1)) begin
                wait_q <= LOAD_WAIT;
                back_q <= back_prec ? BACK_PREC : BACK_SCALE;
              end
            end
          end
        end
        BACK_SCALE: begin
          if (scale_go && !ssor_acc_busy) begin
            weight_word_q <= weight_word_q + 1'b1;
            if (weight_word_q == 2'(WORDS - 1)) begin
              back_q <= BACK_SCALE_WAIT;
            end
          end
        end
        BACK_SCALE_WAIT: begin
          back_buf_q <= !back_buf_q;
          back_q <= BACK_WAIT_M;
        end
        BACK_PREC: begin
          if (prec_done) begin
            back_q <= BACK_SCALE_WAIT;
          end
        end
        default: back_q <= BACK_WAIT_M;
      endcase
    end
  end

  // A Gram in smo_ldl or smo_ssor until its last M row is back. Both send the
  // PRB's statistics to smo_sinr before that row, so holding the slot's
  // end-of-job item until then keeps every statistic of a job ahead of it.
  for (genvar s = 0; s < SMO_SLOTS; s++) begin : g_gram_open
    assign eng_gram_open[s] = (front_q == FRONT_READOUT_WAIT && front_slot == s) ||
        (open_q[0] && prb_q[0].slot == s) || (open_q[1] && prb_q[1].slot == s);
  end

  // Context of the back's PRB, for the hand-off to the apply
  assign eng_slot_q = back_prb.slot;
  assign eng_layers_q = back_prb.n_layers;
  assign hdr_prb_q = back_prb.prb;
  assign hdr_layer_q = back_prb.layer;
  assign hdr_exponent_q = back_prb.exponent;
  assign eng_drop_q = dropped_q[back_buf_q];
  assign eng_prec_q = back_prec;

  // Whitened words back to the tile and into the transposer
  assign white_tag = smo_seq_tag_t'(cmac_seq_res.white_tag);
  assign seq_tile_chan_wr_en = cmac_seq_res.white_valid;
  assign seq_tile_chan_wr_buf = front_buf_q;
  assign seq_tile_chan_wr_col = white_tag.col;
  assign seq_tile_chan_wr_word = white_tag.word;
  assign seq_tile_chan_wr_data = cmac_seq_res.white;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      white_count_q <= '0;
    end else if (chan_take) begin
      white_count_q <= '0;
    end else if (cmac_seq_res.white_valid || copy_valid_q) begin
      white_count_q <= white_count_q + 1'b1;
    end
  end

  // Layers at or above L stay zero from the clear at the start of the PRB.
  // Word w of the tile goes to bank w mod 2.
  for (genvar k = 0; k < 2; k++) begin : g_bank
    for (genvar p = 0; p < COLS; p++) begin : g_trans
      for (genvar j = 0; j < ROWS; j++) begin : g_layer
        always_ff @(posedge clk) begin
          if (chan_take) begin
            trans_q[k][p][j] <= '0;
          end else if (cmac_seq_res.white_valid && white_tag.col == j && white_tag.word[0] == k) begin
            trans_q[k][p][j] <= cmac_seq_res.white[p];
          end else if (copy_valid_q && copy_col_q == j && copy_bank_q == k) begin
            trans_q[k][p][j] <= tile_seq_chan_rd_data[p];
          end
        end
      end
    end
  end

  // Gram readout and sender
  assign gram_readout_start = front_q == FRONT_READOUT;
  assign gram_send_start = front_q == FRONT_READOUT_WAIT && gram_rows_q == SMO_LAYER_CNT_W'(ROWS);

  smo_seq_gram u_gram (
      .clk                (clk),
      .rst_n              (rst_n),
      .readout_start      (gram_readout_start),
      .gram_valid         (cmac_seq_res.gram_valid),
      .gram               (cmac_seq_res.gram),
      .gram_rows_q        (gram_rows_q),
      .send_start         (gram_send_start),
      .send_buf           (front_buf_q),
      .prb                (prb_q),
      .send_busy_q        (send_busy_q),
      .seq_ldl_gram_valid (seq_ldl_gram_valid),
      .seq_ldl_gram_ready (seq_ldl_gram_ready),
      .seq_ldl_gram       (seq_ldl_gram),
      .seq_ssor_gram_valid(seq_ssor_gram_valid),
      .seq_ssor_gram_ready(seq_ssor_gram_ready),
      .seq_ssor_gram      (seq_ssor_gram)
  );

  // Rows of M, from the unit that has the back's PRB
  assign minv_valid = back_prb.ssor ? ssor_seq_minv_valid : ldl_seq_minv_valid;
  assign minv = back_prb.ssor ? ssor_seq_minv : ldl_seq_minv;
  assign ldl_seq_minv_ready = back_q == BACK_WAIT_M && open_q[back_buf_q] && !back_prb.ssor;
  assign ssor_seq_minv_ready = back_q == BACK_WAIT_M && open_q[back_buf_q] && back_prb.ssor;
  assign minv_take = back_q == BACK_WAIT_M && open_q[back_buf_q] && minv_valid;

  always_ff @(posedge clk) begin
    if (minv_take) begin
      m_q[minv.row] <= minv.value;
      beta_q[minv.row] <= minv.beta;
      erased_q[minv.row] <= minv.erased;
      em_q[minv.row] <= minv.exponent;
    end
  end

  // Row sizes from the sizing pass
  assign size_tag = smo_seq_tag_t'(cmac_seq_res.size_tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_count_q <= '0;
    end else if (back_q == BACK_WAIT_M) begin
      size_count_q <= '0;
    end else if (cmac_seq_res.size_valid) begin
      size_count_q <= size_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (back_q == BACK_WAIT_M) begin
      size_or_q <= '0;
    end else if (cmac_seq_res.size_valid) begin
      size_or_q <= size_or_q | cmac_seq_res.row_mag;
    end
  end

  for (genvar i = 0; i < ROWS; i++) begin : g_shift
    assign row_shift[i] = row_exponent(size_or_q[i]);
  end

  // Engine operations, the back's first
  always_comb begin
    sel = '0;
    sel_tag = '0;
    sel.op.mode = SMO_CMAC_IDLE;
    sel.op.row_shift = row_shift;
    sel_tag.col = eng_col_q;
    sel_tag.word = eng_word_q;
    if (back_q == BACK_SIZE || back_q == BACK_LOAD) begin
      sel_tag.col = weight_col_q;
      sel_tag.word = weight_word_q;
      sel.op.valid = back_acc_go;
      sel.op.mode = back_q == BACK_SIZE ? SMO_CMAC_WSIZE : SMO_CMAC_WLOAD;
      sel.op.first = weight_col_q == '0;
      sel.op.last = weight_last_col;
      sel.op.reg_sel = weight_word_q;
      sel.col_source = SMO_SEQ_SRC_TILE;
      sel.tile_shift = back_prb.col_shift[weight_col_q];
      for (int i = 0; i < ROWS; i++) begin
        sel.op.row_data[i] = m_q[i][weight_col_q];
      end
      // Transposed load: the channel word on the rows and column j of M on the columns
      if (back_prec && back_q == BACK_LOAD) begin
        sel.op.mode = SMO_CMAC_TLOAD;
        sel.row_source = SMO_SEQ_SRC_TILE;
        sel.col_source = SMO_SEQ_SRC_NONE;
        sel.op.row_data = '0;
        sel.op.col_data = load_col_data;
        sel.op.row_shift = load_row_shift;
      end
    end else if (back_q == BACK_SCALE) begin
      sel_tag.word = weight_word_q;
      sel.op.valid = scale_go && !ssor_acc_busy;
      sel.op.mode = SMO_CMAC_WSCALE;
      sel.op.first = 1'b1;
      sel.op.last = 1'b1;
      sel.op.reg_sel = weight_word_q;
      for (int c = 0; c < COLS; c++) begin
        sel.op.col_data[c] = scale_word(white_wp[back_prb.slot][COLS*weight_word_q+c]);
      end
    end else if (back_q == BACK_PREC) begin
      sel_tag.word = prec_op.reg_sel;
      sel.op = prec_op;
    end
    if (!back_op && front_q == FRONT_WORK) begin
      sel = '0;
      sel_tag.col = eng_col_q;
      sel_tag.word = eng_word_q;
      sel.op.row_shift = row_shift;
      if (white_ready && front_prec) begin
        sel_tag.word = white_word_q[1:0];
      end else if (white_ready) begin
        sel_tag.word = white_word_q[1:0];
        sel.op.valid = front_whiten_go;
        sel.op.mode = SMO_CMAC_WHITEN;
        sel.op.first = 1'b1;
        sel.op.last = 1'b1;
        sel.row_source = SMO_SEQ_SRC_TILE;
        for (int c = 0; c < COLS; c++) begin
          sel.op.col_data[c] = scale_word(white_wp[front_slot][COLS*white_word_q[1:0]+c]);
        end
      end else begin
        sel.op.valid = front_gram_go;
        sel.op.mode = SMO_CMAC_GRAM;
        sel.op.first = eng_word_q == '0 && gram_port_q == '0;
        sel.op.last = eng_word_q == 2'(WORDS - 1) && gram_port_q == SMO_LAYER_W'(COLS - 1);
        sel.op.row_data = trans_q[eng_word_q[0]][gram_port_q];
        sel.op.col_data = trans_q[eng_word_q[0]][gram_port_q];
      end
    end
    sel.op.gram_shift = (front_q == FRONT_READOUT_WAIT && readout_count_q != SMO_LAYER_CNT_W'(ROWS)) ||
        prec_shift;
    sel.op.tag = sel_tag;
  end

  assign eng_sel = sel;

  // Precoding part, none of it in the uplink build. The norm pass waits for the
  // last readout row of the front's own Gram, so that it counts only its own rows.
  assign back_last_load = back_q == BACK_LOAD && back_acc_go && weight_last_col &&
      weight_word_q == 2'(WORDS - 1);
  assign prec_start = back_prec && back_last_load;
  assign prec_acc_go = back_acc_go && gram_rows_q == SMO_LAYER_CNT_W'(ROWS);

  if (PREC) begin : g_prec
    smo_seq_prec u_prec (
        .clk                 (clk),
        .rst_n               (rst_n),
        .copy_go             (front_copy_go),
        .copy_col            (eng_col_q),
        .copy_bank           (white_word_q[0]),
        .copy_valid_q        (copy_valid_q),
        .copy_col_q          (copy_col_q),
        .copy_bank_q         (copy_bank_q),
        .start               (prec_start),
        .slot                (back_prb.slot),
        .prb                 (back_prb.prb),
        .n_layers            (back_prb.n_layers),
        .m_rows              (m_q),
        .load_col            (weight_col_q),
        .row_shift           (row_shift),
        .load_col_data       (load_col_data),
        .load_row_shift      (load_row_shift),
        .acc_go              (prec_acc_go),
        .ssor_acc_busy       (ssor_acc_busy),
        .gram_valid          (cmac_seq_res.gram_valid),
        .gram                (cmac_seq_res.gram),
        .done                (prec_done),
        .op_go               (prec_go),
        .holds_issue         (prec_holds_issue),
        .acc_claim           (prec_acc_claim),
        .shift               (prec_shift),
        .op                  (prec_op),
        .seq_prec_norm_valid (seq_prec_norm_valid),
        .seq_prec_norm_ready (seq_prec_norm_ready),
        .seq_prec_norm       (seq_prec_norm),
        .prec_seq_scale_valid(prec_seq_scale_valid),
        .prec_seq_scale_ready(prec_seq_scale_ready),
        .prec_seq_scale      (prec_seq_scale)
    );
  end else begin : g_no_prec
    assign copy_valid_q = 1'b0;
    assign copy_col_q = '0;
    assign copy_bank_q = 1'b0;
    assign load_col_data = '0;
    assign load_row_shift = '0;
    assign prec_done = 1'b0;
    assign prec_go = 1'b0;
    assign prec_holds_issue = 1'b0;
    assign prec_acc_claim = 1'b0;
    assign prec_shift = 1'b0;
    assign prec_op = '0;
    assign seq_prec_norm = '0;
    assign seq_prec_norm_valid = 1'b0;
    assign prec_seq_scale_ready = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    // the uplink build leaves the precoding inputs unread
    logic unused_prec;
    assign unused_prec = ^{seq_prec_norm_ready, prec_seq_scale_valid, prec_seq_scale,
                           tile_seq_chan_rd_data, front_copy_go, prec_start, prec_acc_go};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Tile reads for whitening and weight passes, data the next cycle. The address is
  // the back's whenever the back reads, else the front's, which is what the
  // whitening grant would pick in every cycle with a read. The grant comes too late
  // for the tile's read decode (-501 ps under ideal clocks).
  assign back_reads = back_weight_pass && back_acc_go;
  assign seq_tile_chan_rd_en = front_whiten_go || back_reads;
  assign seq_tile_chan_rd_buf = back_reads ? back_buf_q : front_buf_q;
  assign seq_tile_chan_rd_col = back_reads ? weight_col_q : eng_col_q;
  assign seq_tile_chan_rd_word = back_reads ? weight_word_q : white_word_q[1:0];

  /* verilator lint_off UNUSEDSIGNAL */
  // the size tag is read by the checker only, and the apply results go to the output stage
  logic unused_signals;
  assign unused_signals = ^{size_tag, white_tag, minv.slot, minv.prb, cmac_seq_res.valid,
                            cmac_seq_res.tag, cmac_seq_res.row_sum};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
