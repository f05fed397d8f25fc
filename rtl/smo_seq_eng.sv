// Weight-formation engine of smo_seq. It takes one channel tile at a time,
// whitens it, forms the Gram matrix on the array and sends it to smo_ldl or,
// for a PRB of an SSOR job, to smo_ssor. Once every row of M is back it sizes
// the weight rows, and it loads and column-scales W when the apply of the
// previous PRB has issued its last word.
module smo_seq_eng
  import smo_pkg::*;
  import smo_cmac_pkg::*;
  import smo_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // channel tiles
    input smo_chan_tile_t [1:0] tile_seq_chan,
    output logic seq_tile_chan_rd_en,
    output logic seq_tile_chan_rd_buf,
    output logic [SMO_LAYER_W-1:0] seq_tile_chan_rd_col,
    output logic [1:0] seq_tile_chan_rd_word,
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
    input smo_cmac_res_t cmac_seq_res,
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
    output logic eng_gram_open,
    output logic eng_handoff,
    output logic eng_drop_q,
    output smo_seq_issue_t eng_sel,
    // context of the PRB being prepared
    output smo_slot_t eng_slot_q,
    output logic [SMO_LAYER_CNT_W-1:0] eng_layers_q,
    output logic [SMO_PRB_W-1:0] hdr_prb_q,
    output smo_layer_ctx_t [SMO_LAYERS-1:0] hdr_layer_q,
    output logic [SMO_EXP_W:0] hdr_exponent_q,
    output logic [SMO_LAYERS-1:0][SMO_BETA_W-1:0] beta_q,
    output logic [SMO_LAYERS-1:0] erased_q,
    output logic signed [SMO_MEXP_W-1:0] em_q,
    output logic [SMO_LAYERS-1:0][SMO_CMAC_SHIFT_W-1:0] row_shift
);

  localparam int unsigned ROWS = SMO_LAYERS;
  localparam int unsigned COLS = SMO_SAMPLES_PER_WORD;
  localparam int unsigned WORDS = SMO_WORDS_PER_RE;
  localparam int unsigned GRAM_W = $clog2(SMO_GRAM_ENTRIES);
  localparam int unsigned WAIT_W = 3;
  // Cycles between the last select of a weight write and the first select that reads it
  localparam logic [WAIT_W-1:0] LOAD_WAIT = WAIT_W'(SMO_CMAC_WLOAD_WR_LAT - 1);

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

  // Engine
  engine_e                                                   engine_q;
  logic                                                      buf_q;
  logic                                                      eng_ssor_q;
  logic           [     SMO_LAYER_W-1:0]                     eng_col_q;
  logic           [                 1:0]                     eng_word_q;
  logic           [     SMO_LAYER_W-1:0]                     gram_port_q;
  logic           [ SMO_LAYER_CNT_W-1:0]                     white_count_q;
  logic           [                 2:0]                     size_count_q;
  logic           [ SMO_LAYER_CNT_W-1:0]                     readout_count_q;
  logic           [ SMO_LAYER_CNT_W-1:0]                     gram_rows_q;
  logic           [          WAIT_W-1:0]                     wait_q;
  logic                                                      acc_go;
  logic                                                      scale_go;
  logic           [ SMO_LAYER_CNT_W+1:0]                     load_margin;
  logic                                                      eng_last_col;
  logic                                                      eng_release;
  smo_cint16_t    [            COLS-1:0][          ROWS-1:0] trans_q;
  smo_cint16_t    [            ROWS-1:0][          ROWS-1:0] m_q;
  logic           [            ROWS-1:0][SMO_CMAC_MAG_W-1:0] size_or_q;
  smo_seq_tag_t                                              sel_tag;
  smo_seq_issue_t                                            sel;
  smo_seq_tag_t                                              white_tag;
  smo_seq_tag_t                                              size_tag;

  // M rows of the PRB's mode
  logic                                                      minv_valid;
  smo_minv_row_t                                             minv;
  logic                                                      minv_take;

  // Gram buffer and sender
  smo_cacc_t      [SMO_GRAM_ENTRIES-1:0]                     gram_q;
  smo_gram_t                                                 gram_entry;
  logic                                                      send_busy_q;
  logic                                                      send_ssor_q;
  logic                                                      send_take;
  logic           [          GRAM_W-1:0]                     send_index_q;
  logic           [     SMO_LAYER_W-1:0]                     send_row_q;
  logic           [     SMO_LAYER_W-1:0]                     send_col_q;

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

  // Engine
  assign chan = tile_seq_chan[buf_q];
  assign eng_last_col = eng_col_q == SMO_LAYER_W'(eng_layers_q - 1'b1);
  assign chan_take = engine_q == ENG_CHAN && chan.valid && !chan.err &&
      !(drop[chan.cmd.slot] && !chan.cmd.job_first) && white_valid[chan.cmd.slot];
  assign chan_skip = engine_q == ENG_CHAN && chan.valid &&
      (chan.err || (drop[chan.cmd.slot] && !chan.cmd.job_first));

  // A pass that accumulates waits while smo_ssor holds the accumulators
  assign acc_go = !ssor_acc_busy;
  assign eng_issue = engine_q == ENG_WHITEN || engine_q == ENG_SCALE ||
      ((engine_q == ENG_GRAM || engine_q == ENG_SIZE || engine_q == ENG_LOAD) && acc_go);

  // From the first whitening of a PRB to the end of its Gram readout, and in
  // the sizing and load passes, smo_ssor may not open a pass of its own.
  assign eng_acc_claim = engine_q == ENG_WHITEN || engine_q == ENG_WHITE_WAIT ||
      engine_q == ENG_GRAM || engine_q == ENG_READOUT || engine_q == ENG_SIZE ||
      engine_q == ENG_LOAD ||
      (engine_q == ENG_READOUT_WAIT && readout_count_q != SMO_LAYER_CNT_W'(ROWS));
  assign eng_handoff = engine_q == ENG_SCALE_WAIT;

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
          if (acc_go) begin
            gram_port_q <= gram_port_q + 1'b1;
            if (gram_port_q == SMO_LAYER_W'(COLS - 1)) begin
              eng_word_q <= eng_word_q + 1'b1;
              engine_q   <= (eng_word_q == 2'(WORDS - 1)) ? ENG_READOUT : ENG_WHITEN;
            end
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
            engine_q <= ENG_WAIT_M;
          end
        end
        ENG_WAIT_M: begin
          if (minv_valid && minv.last) begin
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
        ENG_SIZE: begin
          if (acc_go) begin
            eng_col_q <= eng_col_q + 1'b1;
            if (eng_last_col) begin
              eng_col_q  <= '0;
              eng_word_q <= eng_word_q + 1'b1;
              if (eng_word_q == 2'(WORDS - 1)) begin
                engine_q <= ENG_SIZE_WAIT;
              end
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
          end else if (!apply_active || apply_end) begin
            engine_q <= ENG_LOAD;
          end
        end
        ENG_LOAD: begin
          if (acc_go) begin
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

  // A Gram in smo_ldl or smo_ssor until its last M row is back. Both send the
  // PRB's statistics to smo_sinr before that row, so holding the slot's
  // end-of-job item until then keeps every statistic of a job ahead of it.
  assign eng_gram_open = engine_q == ENG_READOUT_WAIT || engine_q == ENG_WAIT_M;

  // Tile buffer release: skipped tiles, abandoned PRBs, and after the last weight read
  assign eng_release = chan_skip ||
      (engine_q == ENG_READOUT && (eng_drop_q || drop_now[eng_slot_q])) ||
      (engine_q == ENG_WAIT_M && minv_valid && minv.last && (eng_drop_q || drop_now[eng_slot_q])) ||
      (engine_q == ENG_FREE && (eng_drop_q || drop_now[eng_slot_q])) ||
      (engine_q == ENG_LOAD && acc_go && eng_last_col && eng_word_q == 2'(WORDS - 1));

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
      eng_ssor_q <= chan.cmd.ssor;
      eng_layers_q <= chan.cmd.n_layers;
      hdr_prb_q <= chan.cmd.prb;
      hdr_layer_q <= chan.cmd.layer;
      hdr_exponent_q <= (SMO_EXP_W + 1)'(chan.exponent) +
          (SMO_EXP_W + 1)'(white_kmin[chan.cmd.slot]);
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

  // Gram readout, the upper triangle only. Readout results of smo_ssor's
  // passes also pass by here and are ignored, because they never come
  // between ENG_READOUT and the eighth row of the engine's own readout.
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

  // Gram sender, to smo_ssor for a PRB of an SSOR job and to smo_ldl otherwise
  assign send_take = (seq_ldl_gram_valid && seq_ldl_gram_ready) ||
      (seq_ssor_gram_valid && seq_ssor_gram_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_busy_q  <= 1'b0;
      send_ssor_q  <= 1'b0;
      send_index_q <= '0;
      send_row_q   <= '0;
      send_col_q   <= '0;
    end else if (engine_q == ENG_READOUT_WAIT && gram_rows_q == SMO_LAYER_CNT_W'(ROWS)) begin
      send_busy_q  <= 1'b1;
      send_ssor_q  <= eng_ssor_q;
      send_index_q <= '0;
      send_row_q   <= '0;
      send_col_q   <= '0;
    end else if (send_take) begin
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
    gram_entry = '0;
    gram_entry.slot = eng_slot_q;
    gram_entry.prb = hdr_prb_q;
    gram_entry.n_layers = eng_layers_q;
    gram_entry.layer = hdr_layer_q;
    gram_entry.exponent = hdr_exponent_q;
    gram_entry.row = send_row_q;
    gram_entry.col = send_col_q;
    gram_entry.last = send_index_q == GRAM_W'(SMO_GRAM_ENTRIES - 1);
    gram_entry.value = gram_q[send_index_q];
  end

  assign seq_ldl_gram = gram_entry;
  assign seq_ssor_gram = gram_entry;
  assign seq_ldl_gram_valid = send_busy_q && !send_ssor_q;
  assign seq_ssor_gram_valid = send_busy_q && send_ssor_q;

  // Rows of M, from the unit that has the PRB's Gram
  assign minv_valid = eng_ssor_q ? ssor_seq_minv_valid : ldl_seq_minv_valid;
  assign minv = eng_ssor_q ? ssor_seq_minv : ldl_seq_minv;
  assign ldl_seq_minv_ready = engine_q == ENG_WAIT_M && !eng_ssor_q;
  assign ssor_seq_minv_ready = engine_q == ENG_WAIT_M && eng_ssor_q;
  assign minv_take = engine_q == ENG_WAIT_M && minv_valid;

  always_ff @(posedge clk) begin
    if (minv_take) begin
      m_q[minv.row] <= minv.value;
      beta_q[minv.row] <= minv.beta;
      erased_q[minv.row] <= minv.erased;
      if (minv.row == '0) begin
        em_q <= minv.exponent;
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

  // Engine operations
  always_comb begin
    sel = '0;
    sel_tag = '0;
    sel.op.mode = SMO_CMAC_IDLE;
    sel.op.row_shift = row_shift;
    sel_tag.col = eng_col_q;
    sel_tag.word = eng_word_q;
    sel.op.gram_shift = engine_q == ENG_READOUT_WAIT && readout_count_q != SMO_LAYER_CNT_W'(ROWS);
    unique case (engine_q)
      ENG_WHITEN: begin
        sel.op.valid = 1'b1;
        sel.op.mode = SMO_CMAC_WHITEN;
        sel.op.first = 1'b1;
        sel.op.last = 1'b1;
        sel.row_source = SMO_SEQ_SRC_TILE;
        for (int c = 0; c < COLS; c++) begin
          sel.op.col_data[c] = scale_word(white_wp[eng_slot_q][COLS*eng_word_q+c]);
        end
      end
      ENG_GRAM: begin
        sel.op.valid = acc_go;
        sel.op.mode = SMO_CMAC_GRAM;
        sel.op.first = eng_word_q == '0 && gram_port_q == '0;
        sel.op.last = eng_word_q == 2'(WORDS - 1) && gram_port_q == SMO_LAYER_W'(COLS - 1);
        sel.op.row_data = trans_q[gram_port_q];
        sel.op.col_data = trans_q[gram_port_q];
      end
      ENG_SIZE, ENG_LOAD: begin
        sel.op.valid = acc_go;
        sel.op.mode = engine_q == ENG_SIZE ? SMO_CMAC_WSIZE : SMO_CMAC_WLOAD;
        sel.op.first = eng_col_q == '0;
        sel.op.last = eng_last_col;
        sel.op.reg_sel = eng_word_q;
        sel.col_source = SMO_SEQ_SRC_TILE;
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
          sel.op.col_data[c] = scale_word(white_wp[eng_slot_q][COLS*eng_word_q+c]);
        end
      end
      default: ;
    endcase
    sel.op.tag = sel_tag;
  end

  assign eng_sel = sel;

  // Tile reads for whitening and weight passes, data the next cycle
  assign seq_tile_chan_rd_en = engine_q == ENG_WHITEN ||
      ((engine_q == ENG_SIZE || engine_q == ENG_LOAD) && acc_go);
  assign seq_tile_chan_rd_buf = buf_q;
  assign seq_tile_chan_rd_col = eng_col_q;
  assign seq_tile_chan_rd_word = eng_word_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // the size tag is read by the checker only, and the apply results go to the output stage
  logic unused_signals;
  assign unused_signals = ^{size_tag, white_tag, minv.slot, minv.prb, cmac_seq_res.valid,
                            cmac_seq_res.tag, cmac_seq_res.row_sum};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
