// Array sequencer. A background engine prepares the next PRB while the
// current one is applied: it whitens the channel tile and forms the Gram
// matrix, hands it to smo_ldl, sizes the weight rows once M is back, and
// loads and column-scales W as soon as the apply of the previous PRB has
// issued its last word. Apply operations fill every array cycle the engine
// leaves free, and no IQ word reaches the array before its PRB's W is loaded.
module smo_seq
  import smo_pkg::*;
(
    input logic clk,
    input logic rst_n,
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
    input logic tile_seq_iq_valid,
    output logic tile_seq_iq_ready,
    input smo_iq_word_t tile_seq_iq,
    output logic seq_ldl_gram_valid,
    input logic seq_ldl_gram_ready,
    output smo_gram_t seq_ldl_gram,
    input logic ldl_seq_minv_valid,
    output logic ldl_seq_minv_ready,
    input smo_minv_row_t ldl_seq_minv,
    input logic ldl_seq_whiten_valid,
    output logic ldl_seq_whiten_ready,
    input smo_whiten_t ldl_seq_whiten,
    output smo_cmac_pkg::smo_cmac_op_t seq_cmac_op,
    input smo_cmac_pkg::smo_cmac_res_t cmac_seq_res,
    output logic seq_demap_valid,
    input logic seq_demap_ready,
    output smo_dm_in_t seq_demap,
    output logic seq_wr_cmd_valid,
    input logic seq_wr_cmd_ready,
    output smo_prb_cmd_t seq_wr_cmd,
    output logic seq_jobq_array_busy
);

  import smo_cmac_pkg::*;
  import smo_seq_pkg::*;

  localparam int unsigned ROWS = SMO_LAYERS;
  localparam int unsigned COLS = SMO_SAMPLES_PER_WORD;
  localparam int unsigned WORDS = SMO_WORDS_PER_RE;
  localparam int unsigned GRAM_W = $clog2(SMO_GRAM_ENTRIES);
  localparam int unsigned FREE_W = $clog2(SMO_SEQ_OUT_DEPTH + 1);
  localparam int unsigned WAIT_W = 3;
  localparam int unsigned LAST_RE = SMO_RE_PER_PRB - 1;
  // Cycles between the last select of a weight write and the first select that reads it
  localparam logic [WAIT_W-1:0] LOAD_WAIT = WAIT_W'(SMO_CMAC_WLOAD_WR_LAT - 1);
  localparam logic [WAIT_W-1:0] SCALE_WAIT = WAIT_W'(SMO_CMAC_WSCALE_WR_LAT);

  typedef enum logic [3:0] {
    ENG_CHAN,
    ENG_WHITEN,
    ENG_WHITE_WAIT,
    ENG_GRAM,
    ENG_READOUT,
    ENG_READOUT_WAIT,
    ENG_WAIT_M,
    ENG_SIZE,
    ENG_SIZE_WAIT,
    ENG_FREE,
    ENG_LOAD,
    ENG_SCALE,
    ENG_SCALE_WAIT
  } engine_e;

  typedef enum logic [1:0] {
    SRC_NONE,
    SRC_TILE
  } source_e;

  typedef struct packed {
    smo_cmac_op_t op;
    source_e      row_source;
    source_e      col_source;
  } issue_t;

  // Whitening factors per job slot
  logic             [       SMO_SLOTS-1:0]                                        white_valid_q;
  logic             [       SMO_SLOTS-1:0][       SMO_PORTS-1:0][SMO_WHITE_W-1:0] wp_q;
  logic             [       SMO_SLOTS-1:0][       SMO_EXP_W-1:0]                  kmin_q;
  logic             [       SMO_SLOTS-1:0]                                        drop_q;
  logic             [       SMO_SLOTS-1:0]                                        drop_set;
  logic             [       SMO_SLOTS-1:0]                                        drop_clear;
  logic             [       SMO_SLOTS-1:0]                                        drop_now;
  logic             [       SMO_SLOTS-1:0]                                        iq_drop_q;
  logic             [       SMO_SLOTS-1:0]                                        iq_drop_set;
  logic             [       SMO_SLOTS-1:0]                                        iq_drop_clear;
  logic             [       SMO_SLOTS-1:0]                                        white_clear;

  // Engine
  engine_e                                                                        engine_q;
  logic                                                                           buf_q;
  smo_chan_tile_t                                                                 chan;
  logic                                                                           eng_drop_q;
  smo_slot_t                                                                      eng_slot_q;
  logic             [ SMO_LAYER_CNT_W-1:0]                                        eng_layers_q;
  logic             [     SMO_LAYER_W-1:0]                                        eng_col_q;
  logic             [                 1:0]                                        eng_word_q;
  logic             [     SMO_LAYER_W-1:0]                                        gram_port_q;
  logic             [ SMO_LAYER_CNT_W-1:0]                                        white_count_q;
  logic             [                 2:0]                                        size_count_q;
  logic             [ SMO_LAYER_CNT_W-1:0]                                        readout_count_q;
  logic             [ SMO_LAYER_CNT_W-1:0]                                        gram_rows_q;
  logic             [          WAIT_W-1:0]                                        wait_q;
  logic                                                                           eng_issue;
  logic                                                                           scale_go;
  logic             [ SMO_LAYER_CNT_W+1:0]                                        load_margin;
  logic                                                                           eng_last_col;
  logic                                                                           chan_take;
  logic                                                                           chan_skip;
  logic                                                                           eng_release;
  logic                                                                           eng_gram_open;
  smo_cint16_t      [            COLS-1:0][            ROWS-1:0]                  trans_q;
  smo_cint16_t      [            ROWS-1:0][            ROWS-1:0]                  m_q;
  logic             [            ROWS-1:0][      SMO_BETA_W-1:0]                  beta_q;
  logic             [            ROWS-1:0]                                        erased_q;
  logic signed      [      SMO_MEXP_W-1:0]                                        em_q;
  logic             [            ROWS-1:0][  SMO_CMAC_MAG_W-1:0]                  size_or_q;
  logic             [            ROWS-1:0][SMO_CMAC_SHIFT_W-1:0]                  row_shift;
  logic             [     SMO_LAYER_W-1:0]                                        minv_row_q;

  // Gram buffer and sender
  smo_cacc_t        [SMO_GRAM_ENTRIES-1:0]                                        gram_q;
  logic                                                                           send_busy_q;
  logic             [          GRAM_W-1:0]                                        send_index_q;
  logic             [     SMO_LAYER_W-1:0]                                        send_row_q;
  logic             [     SMO_LAYER_W-1:0]                                        send_col_q;
  smo_slot_t                                                                      hdr_slot_q;
  logic             [       SMO_PRB_W-1:0]                                        hdr_prb_q;
  smo_layer_ctx_t   [      SMO_LAYERS-1:0]                                        hdr_layer_q;
  logic             [         SMO_EXP_W:0]                                        hdr_exponent_q;

  // Apply context
  logic                                                                           apply_active_q;
  logic                                                                           apply_started_q;
  smo_slot_t                                                                      apply_slot_q;
  logic             [       SMO_PRB_W-1:0]                                        apply_prb_q;
  logic                                                                           apply_ctx_q;
  logic             [          WAIT_W-1:0]                                        apply_wait_q;
  smo_seq_out_ctx_t [                 1:0]                                        out_ctx_q;
  logic             [                 1:0]                                        result_gap_q;

  // Issue
  issue_t                                                                         sel;
  issue_t                                                                         issue_q;
  logic                                                                           issue_valid_q;
  logic                                                                           issue_shift_q;
  smo_cmac_op_t                                                                   op_q;
  logic                                                                           op_valid_q;
  logic                                                                           op_shift_q;
  logic                                                                           iq_take;
  logic                                                                           iq_apply;
  logic                                                                           iq_mark;
  logic                                                                           close_mark;
  logic                                                                           apply_end;
  logic             [                 2:0]                                        reserve_items;
  logic             [          FREE_W-1:0]                                        free_items;
  logic                                                                           wr_cmd_load;
  logic                                                                           wr_cmd_free;
  logic                                                                           out_idle;
  smo_seq_tag_t                                                                   sel_tag;
  smo_seq_tag_t                                                                   white_tag;
  smo_seq_tag_t                                                                   size_tag;

  // Gram entry index of row r, column c (c >= r), row-major upper triangle
  function automatic int unsigned gram_index(input int unsigned r, input int unsigned c);
    return r * ROWS - (r * (r - 1)) / 2 + (c - r);
  endfunction

  function automatic logic [SMO_CMAC_SHIFT_W-1:0] row_exponent(
      input logic [SMO_CMAC_MAG_W-1:0] mag);
    int unsigned bits;
    bits = 0;
    for (int unsigned b = 0; b < SMO_CMAC_MAG_W; b++) begin
      if (mag[b]) bits = b + 1;
    end
    return bits > SMO_IQ_W - 1 ? SMO_CMAC_SHIFT_W'(bits - (SMO_IQ_W - 1)) : '0;
  endfunction

  function automatic smo_cint16_t scale_word(input logic [SMO_WHITE_W-1:0] factor);
    smo_cint16_t v;
    v.re = factor;
    v.im = '0;
    return v;
  endfunction

  // Whitening factors
  assign ldl_seq_whiten_ready = !white_valid_q[ldl_seq_whiten.slot];

  for (genvar s = 0; s < SMO_SLOTS; s++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        white_valid_q[s] <= 1'b0;
      end else if (white_clear[s]) begin
        white_valid_q[s] <= 1'b0;
      end else if (ldl_seq_whiten_valid && ldl_seq_whiten_ready && ldl_seq_whiten.slot == s) begin
        white_valid_q[s] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (ldl_seq_whiten_valid && ldl_seq_whiten_ready && ldl_seq_whiten.slot == s) begin
        wp_q[s]   <= ldl_seq_whiten.wp;
        kmin_q[s] <= ldl_seq_whiten.kmin;
      end
    end

    // Dropping a job's data from its first bad tile on
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drop_q[s] <= 1'b0;
      end else if (drop_set[s] || drop_clear[s]) begin
        drop_q[s] <= drop_set[s];
      end
    end
    assign drop_now[s] = (drop_q[s] && !drop_clear[s]) || drop_set[s];

    // IQ words are dropped from an error up to the job's end-of-job item
    // only. The next job of the slot may send IQ words before its first
    // channel tile is taken, and these must wait rather than be dropped.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        iq_drop_q[s] <= 1'b0;
      end else if (iq_drop_set[s] || iq_drop_clear[s]) begin
        iq_drop_q[s] <= iq_drop_set[s];
      end
    end
  end

  // Engine
  assign chan = tile_seq_chan[buf_q];
  assign eng_last_col = eng_col_q == SMO_LAYER_W'(eng_layers_q - 1'b1);
  assign chan_take = engine_q == ENG_CHAN && chan.valid && !chan.err &&
      !(drop_q[chan.cmd.slot] && !chan.cmd.job_first) && white_valid_q[chan.cmd.slot];
  assign chan_skip = engine_q == ENG_CHAN && chan.valid &&
      (chan.err || (drop_q[chan.cmd.slot] && !chan.cmd.job_first));
  assign eng_issue = engine_q == ENG_WHITEN || engine_q == ENG_GRAM || engine_q == ENG_SIZE ||
      engine_q == ENG_LOAD || engine_q == ENG_SCALE;

  // Column scaling starts straight after the load. Register k was last
  // written (3 - k) * L selects before register 3, so it may be scaled once
  // the wait for register 3 is down to that margin.
  always_comb begin
    unique case (eng_word_q)
      2'd0:
      load_margin = (SMO_LAYER_CNT_W + 2)'({eng_layers_q, 1'b0}) +
                          (SMO_LAYER_CNT_W + 2)'(eng_layers_q);
      2'd1: load_margin = (SMO_LAYER_CNT_W + 2)'({eng_layers_q, 1'b0});
      2'd2: load_margin = (SMO_LAYER_CNT_W + 2)'(eng_layers_q);
      default: load_margin = '0;
    endcase
  end

  assign scale_go = (SMO_LAYER_CNT_W + 2)'(wait_q) <= load_margin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_q <= ENG_CHAN;
      buf_q <= 1'b0;
      eng_drop_q <= 1'b0;
      eng_col_q <= '0;
      eng_word_q <= '0;
      gram_port_q <= '0;
      readout_count_q <= '0;
      wait_q <= '0;
      minv_row_q <= '0;
    end else begin
      if (engine_q != ENG_CHAN && drop_now[eng_slot_q]) begin
        eng_drop_q <= 1'b1;
      end
      if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end
      unique case (engine_q)
        ENG_CHAN: begin
          eng_col_q  <= '0;
          eng_word_q <= '0;
          eng_drop_q <= 1'b0;
          if (chan_skip) begin
            buf_q <= !buf_q;
          end else if (chan_take) begin
            engine_q <= ENG_WHITEN;
          end
        end
        ENG_WHITEN: begin
          eng_col_q <= eng_col_q + 1'b1;
          if (eng_last_col) begin
            eng_col_q <= '0;
            engine_q  <= ENG_WHITE_WAIT;
          end
        end
        ENG_WHITE_WAIT: begin
          gram_port_q <= '0;
          if (white_count_q == eng_layers_q) begin
            engine_q <= ENG_GRAM;
          end
        end
        ENG_GRAM: begin
          gram_port_q <= gram_port_q + 1'b1;
          if (gram_port_q == SMO_LAYER_W'(COLS - 1)) begin
            eng_word_q <= eng_word_q + 1'b1;
            engine_q   <= (eng_word_q == 2'(WORDS - 1)) ? ENG_READOUT : ENG_WHITEN;
          end
        end
        ENG_READOUT: begin
          readout_count_q <= '0;
          if (eng_drop_q || drop_now[eng_slot_q]) begin
            buf_q <= !buf_q;
            engine_q <= ENG_CHAN;
          end else if (!send_busy_q) begin
            engine_q <= ENG_READOUT_WAIT;
          end
        end
        ENG_READOUT_WAIT: begin
          if (readout_count_q != SMO_LAYER_CNT_W'(ROWS)) begin
            readout_count_q <= readout_count_q + 1'b1;
          end
          if (gram_rows_q == SMO_LAYER_CNT_W'(ROWS)) begin
            minv_row_q <= '0;
            engine_q   <= ENG_WAIT_M;
          end
        end
        ENG_WAIT_M: begin
          if (ldl_seq_minv_valid) begin
            minv_row_q <= minv_row_q + 1'b1;
            if (ldl_seq_minv.last) begin
              eng_col_q  <= '0;
              eng_word_q <= '0;
              if (eng_drop_q || drop_now[eng_slot_q]) begin
                buf_q <= !buf_q;
                engine_q <= ENG_CHAN;
              end else begin
                engine_q <= ENG_SIZE;
              end
            end
          end
        end
        ENG_SIZE: begin
          eng_col_q <= eng_col_q + 1'b1;
          if (eng_last_col) begin
            eng_col_q  <= '0;
            eng_word_q <= eng_word_q + 1'b1;
            if (eng_word_q == 2'(WORDS - 1)) begin
              engine_q <= ENG_SIZE_WAIT;
            end
          end
        end
        ENG_SIZE_WAIT: begin
          if (size_count_q == 3'(WORDS)) begin
            engine_q <= ENG_FREE;
          end
        end
        ENG_FREE: begin
          if (eng_drop_q || drop_now[eng_slot_q]) begin
            buf_q <= !buf_q;
            engine_q <= ENG_CHAN;
          end else if (!apply_active_q || apply_end) begin
            engine_q <= ENG_LOAD;
          end
        end
        ENG_LOAD: begin
          eng_col_q <= eng_col_q + 1'b1;
          if (eng_last_col) begin
            eng_col_q  <= '0;
            eng_word_q <= eng_word_q + 1'b1;
            if (eng_word_q == 2'(WORDS - 1)) begin
              buf_q <= !buf_q;
              wait_q <= LOAD_WAIT;
              engine_q <= ENG_SCALE;
            end
          end
        end
        ENG_SCALE: begin
          if (scale_go) begin
            eng_word_q <= eng_word_q + 1'b1;
            if (eng_word_q == 2'(WORDS - 1)) begin
              engine_q <= ENG_SCALE_WAIT;
            end
          end
        end
        ENG_SCALE_WAIT: begin
          engine_q <= ENG_CHAN;
        end
        default: engine_q <= ENG_CHAN;
      endcase
    end
  end

  // A Gram in smo_ldl until its last M row is back. smo_ldl sends the PRB's
  // statistics to smo_sinr before that row, so holding the slot's end-of-job
  // item until then keeps every statistic of a job ahead of its end-of-job.
  assign eng_gram_open = engine_q == ENG_READOUT_WAIT || engine_q == ENG_WAIT_M;

  // Tile buffer release: skipped tiles, abandoned PRBs, and after the last weight read
  assign eng_release = chan_skip ||
      (engine_q == ENG_READOUT && (eng_drop_q || drop_now[eng_slot_q])) ||
      (engine_q == ENG_WAIT_M && ldl_seq_minv_valid && ldl_seq_minv.last &&
       (eng_drop_q || drop_now[eng_slot_q])) ||
      (engine_q == ENG_FREE && (eng_drop_q || drop_now[eng_slot_q])) ||
      (engine_q == ENG_LOAD && eng_last_col && eng_word_q == 2'(WORDS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_tile_chan_release <= 1'b0;
      seq_tile_chan_release_buf <= 1'b0;
    end else begin
      seq_tile_chan_release <= eng_release;
      seq_tile_chan_release_buf <= buf_q;
    end
  end

  // Engine context of the PRB being prepared
  always_ff @(posedge clk) begin
    if (chan_take) begin
      eng_slot_q <= chan.cmd.slot;
      eng_layers_q <= chan.cmd.n_layers;
      hdr_slot_q <= chan.cmd.slot;
      hdr_prb_q <= chan.cmd.prb;
      hdr_layer_q <= chan.cmd.layer;
      hdr_exponent_q <= (SMO_EXP_W + 1)'(chan.exponent) + (SMO_EXP_W + 1)'(kmin_q[chan.cmd.slot]);
    end
  end

  // Whitened words back to the tile and into the transposer
  assign white_tag = smo_seq_tag_t'(cmac_seq_res.white_tag);
  assign seq_tile_chan_wr_en = cmac_seq_res.white_valid;
  assign seq_tile_chan_wr_buf = buf_q;
  assign seq_tile_chan_wr_col = white_tag.col;
  assign seq_tile_chan_wr_word = white_tag.word;
  assign seq_tile_chan_wr_data = cmac_seq_res.white;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      white_count_q <= '0;
    end else if (engine_q == ENG_GRAM || chan_take) begin
      white_count_q <= '0;
    end else if (cmac_seq_res.white_valid) begin
      white_count_q <= white_count_q + 1'b1;
    end
  end

  // Layers at or above L stay zero from the clear at the start of the PRB
  for (genvar p = 0; p < COLS; p++) begin : g_trans
    for (genvar j = 0; j < ROWS; j++) begin : g_layer
      always_ff @(posedge clk) begin
        if (chan_take) begin
          trans_q[p][j] <= '0;
        end else if (cmac_seq_res.white_valid && white_tag.col == j) begin
          trans_q[p][j] <= cmac_seq_res.white[p];
        end
      end
    end
  end

  // Gram readout, the upper triangle only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_rows_q <= '0;
    end else if (engine_q == ENG_READOUT) begin
      gram_rows_q <= '0;
    end else if (cmac_seq_res.gram_valid && gram_rows_q != SMO_LAYER_CNT_W'(ROWS)) begin
      gram_rows_q <= gram_rows_q + 1'b1;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_gram_row
    for (genvar c = r; c < COLS; c++) begin : g_gram_col
      always_ff @(posedge clk) begin
        if (cmac_seq_res.gram_valid && gram_rows_q == r) begin
          gram_q[gram_index(r, c)] <= cmac_seq_res.gram[c];
        end
      end
    end
  end

  // Gram sender
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_busy_q  <= 1'b0;
      send_index_q <= '0;
      send_row_q   <= '0;
      send_col_q   <= '0;
    end else if (engine_q == ENG_READOUT_WAIT && gram_rows_q == SMO_LAYER_CNT_W'(ROWS)) begin
      send_busy_q  <= 1'b1;
      send_index_q <= '0;
      send_row_q   <= '0;
      send_col_q   <= '0;
    end else if (seq_ldl_gram_valid && seq_ldl_gram_ready) begin
      send_index_q <= send_index_q + 1'b1;
      if (send_col_q == SMO_LAYER_W'(COLS - 1)) begin
        send_row_q <= send_row_q + 1'b1;
        send_col_q <= send_row_q + 1'b1;
      end else begin
        send_col_q <= send_col_q + 1'b1;
      end
      if (send_index_q == GRAM_W'(SMO_GRAM_ENTRIES - 1)) begin
        send_busy_q <= 1'b0;
      end
    end
  end

  always_comb begin
    seq_ldl_gram = '0;
    seq_ldl_gram.slot = hdr_slot_q;
    seq_ldl_gram.prb = hdr_prb_q;
    seq_ldl_gram.n_layers = eng_layers_q;
    seq_ldl_gram.layer = hdr_layer_q;
    seq_ldl_gram.exponent = hdr_exponent_q;
    seq_ldl_gram.row = send_row_q;
    seq_ldl_gram.col = send_col_q;
    seq_ldl_gram.last = send_index_q == GRAM_W'(SMO_GRAM_ENTRIES - 1);
    seq_ldl_gram.value = gram_q[send_index_q];
  end
  assign seq_ldl_gram_valid = send_busy_q;

  // Rows of M
  assign ldl_seq_minv_ready = engine_q == ENG_WAIT_M;

  always_ff @(posedge clk) begin
    if (ldl_seq_minv_valid && ldl_seq_minv_ready) begin
      m_q[ldl_seq_minv.row] <= ldl_seq_minv.value;
      beta_q[ldl_seq_minv.row] <= ldl_seq_minv.beta;
      erased_q[ldl_seq_minv.row] <= ldl_seq_minv.erased;
      if (ldl_seq_minv.row == '0) begin
        em_q <= ldl_seq_minv.exponent;
      end
    end
  end

  // Row sizes from the sizing pass
  assign size_tag = smo_seq_tag_t'(cmac_seq_res.size_tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_count_q <= '0;
    end else if (engine_q == ENG_WAIT_M) begin
      size_count_q <= '0;
    end else if (cmac_seq_res.size_valid) begin
      size_count_q <= size_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_q == ENG_WAIT_M) begin
      size_or_q <= '0;
    end else if (cmac_seq_res.size_valid) begin
      size_or_q <= size_or_q | cmac_seq_res.row_mag;
    end
  end

  for (genvar i = 0; i < ROWS; i++) begin : g_shift
    assign row_shift[i] = row_exponent(size_or_q[i]);
  end

  // Apply context and output context of each PRB whose weights are loaded
  assign apply_end = iq_apply && tile_seq_iq.last_symbol && tile_seq_iq.last &&
      tile_seq_iq.re == SMO_RE_W'(LAST_RE) && tile_seq_iq.word == 2'(WORDS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_active_q <= 1'b0;
      apply_started_q <= 1'b0;
      apply_ctx_q <= 1'b1;
      apply_wait_q <= '0;
    end else begin
      if (apply_wait_q != '0) begin
        apply_wait_q <= apply_wait_q - 1'b1;
      end
      if (engine_q == ENG_SCALE_WAIT && !eng_drop_q && !drop_now[eng_slot_q]) begin
        apply_active_q <= 1'b1;
        apply_started_q <= 1'b0;
        apply_ctx_q <= !apply_ctx_q;
        apply_wait_q <= SCALE_WAIT;
      end else if (apply_end || close_mark ||
                   (apply_active_q && !apply_started_q && drop_now[apply_slot_q])) begin
        apply_active_q <= 1'b0;
      end else if (iq_apply) begin
        apply_started_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (engine_q == ENG_SCALE_WAIT) begin
      apply_slot_q <= eng_slot_q;
      apply_prb_q <= hdr_prb_q;
      out_ctx_q[!apply_ctx_q].slot <= eng_slot_q;
      out_ctx_q[!apply_ctx_q].prb <= hdr_prb_q;
      out_ctx_q[!apply_ctx_q].n_layers <= eng_layers_q;
      out_ctx_q[!apply_ctx_q].layer <= hdr_layer_q;
      out_ctx_q[!apply_ctx_q].beta <= beta_q;
      out_ctx_q[!apply_ctx_q].erased <= erased_q;
      for (int i = 0; i < ROWS; i++) begin
        out_ctx_q[!apply_ctx_q].shift_base[i] <= SMO_SEQ_SHIFT_W'(em_q) +
            SMO_SEQ_SHIFT_W'(hdr_exponent_q) + SMO_SEQ_SHIFT_W'(kmin_q[eng_slot_q]) -
            SMO_SEQ_SHIFT_W'(row_shift[i]);
      end
    end
  end

  // Apply path: IQ words, the closing marker of a cut PRB and end-of-job markers
  always_comb begin
    drop_set = '0;
    drop_clear = '0;
    iq_drop_set = '0;
    iq_drop_clear = '0;
    white_clear = '0;
    iq_take = 1'b0;
    iq_apply = 1'b0;
    iq_mark = 1'b0;
    close_mark = 1'b0;
    wr_cmd_load = 1'b0;
    if (chan_skip || chan_take) begin
      if (chan.cmd.job_first) begin
        drop_clear[chan.cmd.slot] = 1'b1;
        iq_drop_clear[chan.cmd.slot] = 1'b1;
      end
      if (chan.err) begin
        drop_set[chan.cmd.slot] = 1'b1;
        iq_drop_set[chan.cmd.slot] = 1'b1;
      end
    end
    if (apply_active_q && apply_started_q && drop_q[apply_slot_q]) begin
      close_mark = !eng_issue && result_gap_q == '0 && free_items >= FREE_W'(1);
    end else if (tile_seq_iq_valid) begin
      if (tile_seq_iq.eoj) begin
        drop_set[tile_seq_iq.slot] = 1'b1;
        if (!(apply_active_q && apply_slot_q == tile_seq_iq.slot) &&
            !(eng_gram_open && eng_slot_q == tile_seq_iq.slot) && !eng_issue &&
            result_gap_q == '0 && free_items >= FREE_W'(1)) begin
          iq_take = 1'b1;
          iq_mark = 1'b1;
          white_clear[tile_seq_iq.slot] = 1'b1;
          iq_drop_clear[tile_seq_iq.slot] = 1'b1;
        end
      end else if (tile_seq_iq.err || iq_drop_q[tile_seq_iq.slot]) begin
        drop_set[tile_seq_iq.slot] = 1'b1;
        iq_drop_set[tile_seq_iq.slot] = 1'b1;
        iq_take = 1'b1;
      end else if (apply_active_q && apply_wait_q == '0 && apply_slot_q == tile_seq_iq.slot &&
                   apply_prb_q == tile_seq_iq.prb && !eng_issue &&
                   (tile_seq_iq.word != '0 || free_items >= FREE_W'(SMO_SEQ_ITEMS_PER_RE)) &&
                   (apply_started_q || wr_cmd_free)) begin
        iq_take = 1'b1;
        iq_apply = 1'b1;
        wr_cmd_load = !apply_started_q;
      end
    end
  end

  assign tile_seq_iq_ready = iq_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_gap_q <= '0;
    end else if (iq_mark || close_mark || (iq_apply && tile_seq_iq.word == 2'(WORDS - 1))) begin
      result_gap_q <= 2'(SMO_SEQ_ITEMS_PER_RE - 1);
    end else if (result_gap_q != '0) begin
      result_gap_q <= result_gap_q - 1'b1;
    end
  end

  assign reserve_items = iq_mark || close_mark ? 3'd1 :
      (iq_apply && tile_seq_iq.word == '0) ? 3'(SMO_SEQ_ITEMS_PER_RE) : 3'd0;

  // Operation select
  always_comb begin
    sel = '0;
    sel_tag = '0;
    sel.op.mode = SMO_CMAC_IDLE;
    sel.op.row_shift = row_shift;
    sel_tag.col = eng_col_q;
    sel_tag.word = eng_word_q;
    sel_tag.ctx = apply_ctx_q;
    sel_tag.slot = apply_slot_q;
    sel_tag.prb = apply_prb_q;
    sel.op.gram_shift = engine_q == ENG_READOUT_WAIT && readout_count_q != SMO_LAYER_CNT_W'(ROWS);
    unique case (engine_q)
      ENG_WHITEN: begin
        sel.op.valid = 1'b1;
        sel.op.mode = SMO_CMAC_WHITEN;
        sel.op.first = 1'b1;
        sel.op.last = 1'b1;
        sel.row_source = SRC_TILE;
        for (int c = 0; c < COLS; c++) begin
          sel.op.col_data[c] = scale_word(wp_q[eng_slot_q][COLS*eng_word_q+c]);
        end
      end
      ENG_GRAM: begin
        sel.op.valid = 1'b1;
        sel.op.mode = SMO_CMAC_GRAM;
        sel.op.first = eng_word_q == '0 && gram_port_q == '0;
        sel.op.last = eng_word_q == 2'(WORDS - 1) && gram_port_q == SMO_LAYER_W'(COLS - 1);
        sel.op.row_data = trans_q[gram_port_q];
        sel.op.col_data = trans_q[gram_port_q];
      end
      ENG_SIZE, ENG_LOAD: begin
        sel.op.valid = 1'b1;
        sel.op.mode = engine_q == ENG_SIZE ? SMO_CMAC_WSIZE : SMO_CMAC_WLOAD;
        sel.op.first = eng_col_q == '0;
        sel.op.last = eng_last_col;
        sel.op.reg_sel = eng_word_q;
        sel.col_source = SRC_TILE;
        for (int i = 0; i < ROWS; i++) begin
          sel.op.row_data[i] = m_q[i][eng_col_q];
        end
      end
      ENG_SCALE: begin
        sel.op.valid = scale_go;
        sel.op.mode = SMO_CMAC_WSCALE;
        sel.op.first = 1'b1;
        sel.op.last = 1'b1;
        sel.op.reg_sel = eng_word_q;
        for (int c = 0; c < COLS; c++) begin
          sel.op.col_data[c] = scale_word(wp_q[eng_slot_q][COLS*eng_word_q+c]);
        end
      end
      default: begin
        if (iq_apply) begin
          sel.op.valid = 1'b1;
          sel.op.mode = SMO_CMAC_APPLY;
          sel.op.first = tile_seq_iq.word == '0;
          sel.op.last = tile_seq_iq.word == 2'(WORDS - 1);
          sel.op.reg_sel = tile_seq_iq.word;
          sel.op.col_data = tile_seq_iq.data;
          sel_tag.kind = SMO_SEQ_TAG_RE;
          sel_tag.data_symbol = tile_seq_iq.data_symbol;
          sel_tag.re = tile_seq_iq.re;
          sel_tag.last_symbol = tile_seq_iq.last_symbol;
          sel_tag.first_seg = !apply_started_q;
          sel_tag.ey = tile_seq_iq.exponent;
        end else if (close_mark) begin
          sel.op.valid = 1'b1;
          sel.op.mode  = SMO_CMAC_MARK;
          sel_tag.kind = SMO_SEQ_TAG_CLOSE;
        end else if (iq_mark) begin
          sel.op.valid = 1'b1;
          sel.op.mode = SMO_CMAC_MARK;
          sel_tag.kind = SMO_SEQ_TAG_EOJ;
          sel_tag.slot = tile_seq_iq.slot;
          sel_tag.eoj_status = tile_seq_iq.cmd.eoj_status;
        end
      end
    endcase
    sel.op.tag = sel_tag;
  end

  // Tile reads for whitening and weight passes, data the next cycle
  assign seq_tile_chan_rd_en = engine_q == ENG_WHITEN || engine_q == ENG_SIZE || engine_q == ENG_LOAD;
  assign seq_tile_chan_rd_buf = buf_q;
  assign seq_tile_chan_rd_col = eng_col_q;
  assign seq_tile_chan_rd_word = eng_word_q;

  // Issue stage and operation register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      issue_shift_q <= 1'b0;
      op_valid_q <= 1'b0;
      op_shift_q <= 1'b0;
    end else begin
      issue_valid_q <= sel.op.valid;
      issue_shift_q <= sel.op.gram_shift;
      op_valid_q <= issue_valid_q;
      op_shift_q <= issue_shift_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sel.op.valid) begin
      issue_q <= sel;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_q) begin
      op_q <= issue_q.op;
      if (issue_q.row_source == SRC_TILE) begin
        op_q.row_data <= tile_seq_chan_rd_data;
      end
      if (issue_q.col_source == SRC_TILE) begin
        op_q.col_data <= tile_seq_chan_rd_data;
      end
    end
  end

  always_comb begin
    seq_cmac_op = op_q;
    seq_cmac_op.valid = op_valid_q;
    seq_cmac_op.gram_shift = op_shift_q;
  end
  assign seq_jobq_array_busy = op_valid_q && op_q.mode != SMO_CMAC_MARK;

  // Output stage
  smo_seq_out u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .res_valid       (cmac_seq_res.valid),
      .res_tag         (cmac_seq_res.tag),
      .res_row_sum     (cmac_seq_res.row_sum),
      .out_ctx         (out_ctx_q),
      .reserve_items   (reserve_items),
      .free_items      (free_items),
      .wr_cmd_load     (wr_cmd_load),
      .wr_cmd_data     (tile_seq_iq.cmd),
      .wr_cmd_free     (wr_cmd_free),
      .seq_demap_valid (seq_demap_valid),
      .seq_demap_ready (seq_demap_ready),
      .seq_demap       (seq_demap),
      .seq_wr_cmd_valid(seq_wr_cmd_valid),
      .seq_wr_cmd_ready(seq_wr_cmd_ready),
      .seq_wr_cmd      (seq_wr_cmd),
      .out_idle        (out_idle)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // the size tag and the output idle flag are read by the checker only
  logic unused_signals;
  assign unused_signals = ^{size_tag, out_idle, minv_row_q, white_tag, hdr_slot_q, ldl_seq_minv.slot,
                            ldl_seq_minv.prb, tile_seq_iq};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
