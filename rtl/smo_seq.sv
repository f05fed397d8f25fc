// Array sequencer. A background engine (smo_seq_eng) prepares the next PRB
// while the current one is applied, with the Gram sent to smo_ldl or smo_ssor
// by the job's mode. Here we keep the per-slot whitening factors and drop
// state, feed IQ words to the array once a PRB's weights are loaded, and
// choose each cycle's array operation: the engine first, then a slot left
// for smo_ssor, then the apply. No IQ word reaches the array before its PRB's
// W is complete. In the precoder build a precoding PRB's apply sends its port
// sums to smo_prec, paced by credits, instead of to smo_demap. After the
// last PRB of a transform-precoded job we mark the end of phase 1 and hand
// the drained array to smo_idft until it reports the job done, and its time
// samples join the stream to smo_demap ahead of the job's end-of-job item.
module smo_seq
  import smo_pkg::*;
#(
    parameter int unsigned SSOR_PRBS = 2,
    parameter bit PRECODER = 1'b0
) (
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
    output logic seq_ssor_gram_valid,
    input logic seq_ssor_gram_ready,
    output smo_gram_t seq_ssor_gram,
    input logic ssor_seq_minv_valid,
    output logic ssor_seq_minv_ready,
    input smo_minv_row_t ssor_seq_minv,
    input logic ssor_seq_op_valid,
    output logic seq_ssor_op_ready,
    input smo_cmac_pkg::smo_ssor_op_t ssor_seq_op,
    output smo_cmac_pkg::smo_cmac_op_t seq_cmac_op,
    input smo_cmac_pkg::smo_cmac_res_t cmac_seq_res,
    output logic seq_demap_valid,
    input logic seq_demap_ready,
    output smo_dm_in_t seq_demap,
    output logic seq_wr_cmd_valid,
    input logic seq_wr_cmd_ready,
    output smo_prb_cmd_t seq_wr_cmd,
    output logic seq_prec_norm_valid,
    input logic seq_prec_norm_ready,
    output smo_prec_norm_t seq_prec_norm,
    input logic prec_seq_scale_valid,
    output logic prec_seq_scale_ready,
    input smo_prec_scale_t prec_seq_scale,
    output logic seq_prec_out_valid,
    output smo_prec_out_t seq_prec_out,
    input logic prec_seq_credit,
    input logic prec_seq_eoj_done,
    output logic seq_jobq_array_busy,
    // smo_idft; unconnected inputs read as an idle unit
    output logic seq_idft_go_valid,
    input logic idft_seq_go_ready = 1'b0,
    output smo_tp_go_t seq_idft_go,
    input logic idft_seq_busy = 1'b0,
    output logic seq_idft_op_ready,
    input smo_cmac_pkg::smo_cmac_op_t idft_seq_op = '0,
    input logic idft_seq_sample_valid = 1'b0,
    output logic seq_idft_sample_ready,
    input smo_dm_in_t idft_seq_sample = '0,
    input logic idft_seq_done_valid = 1'b0,
    output logic seq_idft_done_ready,
    input smo_slot_t idft_seq_done = '0
);

  import smo_cmac_pkg::*;
  import smo_seq_pkg::*;

  localparam int unsigned ROWS = SMO_LAYERS;
  localparam int unsigned WORDS = SMO_WORDS_PER_RE;
  localparam int unsigned FREE_W = $clog2(SMO_SEQ_OUT_DEPTH + 1);
  localparam int unsigned WAIT_W = 3;
  localparam int unsigned LAST_RE = SMO_RE_PER_PRB - 1;
  localparam bit PREC = PRECODER;
  localparam int unsigned CREDIT_W = $clog2(SMO_PREC_CREDITS + 1);
  // Cycles between the last select of a column scaling and the first apply that reads it
  localparam logic [WAIT_W-1:0] SCALE_WAIT = WAIT_W'(SMO_CMAC_WSCALE_WR_LAT);
  // A precoding PRB reads register k with word k, and register k was scaled at
  // least 3 - k selects before the last TSCALE, so word k of the first
  // subcarrier comes at least five selects plus this wait after its scaling.
  localparam logic [WAIT_W-1:0] TSCALE_WAIT = WAIT_W'(SMO_CMAC_TSCALE_WR_LAT - 5);

  // Whitening factors per job slot
  logic             [      SMO_SLOTS-1:0]                                        white_valid_q;
  logic             [      SMO_SLOTS-1:0][       SMO_PORTS-1:0][SMO_WHITE_W-1:0] wp_q;
  logic             [      SMO_SLOTS-1:0][       SMO_EXP_W-1:0]                  kmin_q;
  logic             [      SMO_SLOTS-1:0]                                        drop_q;
  logic             [      SMO_SLOTS-1:0]                                        drop_set;
  logic             [      SMO_SLOTS-1:0]                                        drop_clear;
  logic             [      SMO_SLOTS-1:0]                                        drop_now;
  logic             [      SMO_SLOTS-1:0]                                        iq_drop_q;
  logic             [      SMO_SLOTS-1:0]                                        iq_drop_set;
  logic             [      SMO_SLOTS-1:0]                                        iq_drop_clear;
  logic             [      SMO_SLOTS-1:0]                                        white_clear;

  // Engine
  smo_chan_tile_t                                                                chan;
  logic                                                                          chan_take;
  logic                                                                          chan_skip;
  logic                                                                          eng_issue;
  logic                                                                          eng_acc_claim;
  logic             [      SMO_SLOTS-1:0]                                        eng_gram_open;
  logic                                                                          eng_handoff;
  logic                                                                          eng_drop_q;
  logic                                                                          eng_prec_q;
  smo_seq_issue_t                                                                eng_sel;
  smo_slot_t                                                                     eng_slot_q;
  logic             [SMO_LAYER_CNT_W-1:0]                                        eng_layers_q;
  logic             [      SMO_PRB_W-1:0]                                        hdr_prb_q;
  smo_layer_ctx_t   [     SMO_LAYERS-1:0]                                        hdr_layer_q;
  logic             [        SMO_EXP_W:0]                                        hdr_exponent_q;
  logic             [           ROWS-1:0][      SMO_BETA_W-1:0]                  beta_q;
  logic             [           ROWS-1:0]                                        erased_q;
  logic             [           ROWS-1:0][      SMO_MEXP_W-1:0]                  em_q;
  logic             [           ROWS-1:0][SMO_CMAC_SHIFT_W-1:0]                  row_shift;
  logic             [           ROWS-1:0][        SMO_IQ_W-2:0]                  gram_changes;

  // Apply context
  logic                                                                          apply_active_q;
  logic                                                                          apply_started_q;
  smo_slot_t                                                                     apply_slot_q;
  logic             [      SMO_PRB_W-1:0]                                        apply_prb_q;
  logic                                                                          apply_ctx_q;
  logic                                                                          apply_prec_q;
  logic             [         WAIT_W-1:0]                                        apply_wait_q;
  smo_seq_out_ctx_t [                1:0]                                        out_ctx_q;
  logic             [                1:0]                                        result_gap_q;

  // Select
  smo_seq_issue_t                                                                sel;
  smo_seq_tag_t                                                                  sel_tag;
  logic                                                                          ssor_reserve;
  logic                                                                          ssor_acc_busy;
  logic                                                                          iq_take;
  logic                                                                          iq_apply;
  logic                                                                          iq_mark;
  logic                                                                          close_mark;
  logic                                                                          apply_end;
  logic             [                2:0]                                        reserve_items;
  logic             [         FREE_W-1:0]                                        free_items;
  logic                                                                          wr_cmd_load;
  logic                                                                          wr_cmd_free;
  logic                                                                          out_idle;
  logic                                                                          out_res_valid;

  // Precoding
  logic             [      SMO_SLOTS-1:0]                                        slot_prec_q;
  logic                                                                          eoj_prec;
  logic             [       CREDIT_W-1:0]                                        credits_q;
  logic                                                                          credit_ok;
  logic                                                                          credit_spend;
  smo_seq_tag_t                                                                  res_fields;

  // Phase 2
  smo_chan_tile_t   [                1:0]                                        eng_chan_tiles;
  smo_cmac_res_t                                                                 own_res;
  logic                                                                          eng_idle;
  logic                                                                          issue_idle;
  logic                                                                          idft_grant_q;
  logic                                                                          idft_grant;
  logic                                                                          seq_quiet;
  logic             [ SMO_CMAC_SUM_LAT:1]                                        own_op_line_q;
  logic             [ SMO_CMAC_SUM_LAT:1]                                        idft_op_line_q;
  logic             [      SMO_SLOTS-1:0]                                        p1_pend_q;
  logic             [      SMO_SLOTS-1:0]                                        p1_sent_q;
  logic             [      SMO_SLOTS-1:0]                                        p1_start;
  logic             [      SMO_SLOTS-1:0]                                        p1_fail;
  logic             [      SMO_SLOTS-1:0]                                        p1_cancel_q;
  logic             [      SMO_SLOTS-1:0]                                        idft_done_q;
  logic                                                                          p1_mark;
  smo_slot_t                                                                     p1_slot;
  logic                                                                          p1_flight_q;
  logic                                                                          p1_res;
  logic                                                                          eoj_phase2;
  logic                                                                          out_demap_valid;
  logic                                                                          out_demap_ready;
  smo_dm_in_t                                                                    out_demap;
  logic                                                                          sample_pick;
  logic                                                                          sample_hold_q;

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

  // While phase 2 holds or asks for the array the engine takes no new channel tile
  always_comb begin
    eng_chan_tiles = tile_seq_chan;
    for (int b = 0; b < 2; b++) begin
      eng_chan_tiles[b].valid = tile_seq_chan[b].valid && !idft_seq_busy;
    end
  end

  // Weight-formation engine
  smo_seq_eng #(
      .SSOR_PRBS(SSOR_PRBS),
      .PRECODER (PRECODER)
  ) u_eng (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tile_seq_chan            (eng_chan_tiles),
      .seq_tile_chan_rd_en      (seq_tile_chan_rd_en),
      .seq_tile_chan_rd_buf     (seq_tile_chan_rd_buf),
      .seq_tile_chan_rd_col     (seq_tile_chan_rd_col),
      .seq_tile_chan_rd_word    (seq_tile_chan_rd_word),
      .tile_seq_chan_rd_data    (tile_seq_chan_rd_data),
      .seq_tile_chan_wr_en      (seq_tile_chan_wr_en),
      .seq_tile_chan_wr_buf     (seq_tile_chan_wr_buf),
      .seq_tile_chan_wr_col     (seq_tile_chan_wr_col),
      .seq_tile_chan_wr_word    (seq_tile_chan_wr_word),
      .seq_tile_chan_wr_data    (seq_tile_chan_wr_data),
      .seq_tile_chan_release    (seq_tile_chan_release),
      .seq_tile_chan_release_buf(seq_tile_chan_release_buf),
      .seq_ldl_gram_valid       (seq_ldl_gram_valid),
      .seq_ldl_gram_ready       (seq_ldl_gram_ready),
      .seq_ldl_gram             (seq_ldl_gram),
      .ldl_seq_minv_valid       (ldl_seq_minv_valid),
      .ldl_seq_minv_ready       (ldl_seq_minv_ready),
      .ldl_seq_minv             (ldl_seq_minv),
      .seq_ssor_gram_valid      (seq_ssor_gram_valid),
      .seq_ssor_gram_ready      (seq_ssor_gram_ready),
      .seq_ssor_gram            (seq_ssor_gram),
      .ssor_seq_minv_valid      (ssor_seq_minv_valid),
      .ssor_seq_minv_ready      (ssor_seq_minv_ready),
      .ssor_seq_minv            (ssor_seq_minv),
      .seq_prec_norm_valid      (seq_prec_norm_valid),
      .seq_prec_norm_ready      (seq_prec_norm_ready),
      .seq_prec_norm            (seq_prec_norm),
      .prec_seq_scale_valid     (prec_seq_scale_valid),
      .prec_seq_scale_ready     (prec_seq_scale_ready),
      .prec_seq_scale           (prec_seq_scale),
      .cmac_seq_res             (own_res),
      .gram_changes             (gram_changes),
      .white_valid              (white_valid_q),
      .white_wp                 (wp_q),
      .white_kmin               (kmin_q),
      .drop                     (drop_q),
      .drop_now                 (drop_now),
      .apply_active             (apply_active_q),
      .apply_end                (apply_end),
      .ssor_acc_busy            (ssor_acc_busy),
      .chan                     (chan),
      .chan_take                (chan_take),
      .chan_skip                (chan_skip),
      .eng_issue                (eng_issue),
      .eng_acc_claim            (eng_acc_claim),
      .eng_gram_open            (eng_gram_open),
      .eng_handoff              (eng_handoff),
      .eng_drop_q               (eng_drop_q),
      .eng_prec_q               (eng_prec_q),
      .eng_idle                 (eng_idle),
      .eng_sel                  (eng_sel),
      .eng_slot_q               (eng_slot_q),
      .eng_layers_q             (eng_layers_q),
      .hdr_prb_q                (hdr_prb_q),
      .hdr_layer_q              (hdr_layer_q),
      .hdr_exponent_q           (hdr_exponent_q),
      .beta_q                   (beta_q),
      .erased_q                 (erased_q),
      .em_q                     (em_q),
      .row_shift                (row_shift)
  );

  // Apply context and output context of each PRB whose weights are loaded
  assign apply_end = iq_apply && tile_seq_iq.last_symbol && tile_seq_iq.last &&
      tile_seq_iq.re == SMO_RE_W'(LAST_RE) && tile_seq_iq.word == 2'(WORDS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_active_q <= 1'b0;
      apply_started_q <= 1'b0;
      apply_ctx_q <= 1'b1;
      apply_prec_q <= 1'b0;
      apply_wait_q <= '0;
    end else begin
      if (apply_wait_q != '0) begin
        apply_wait_q <= apply_wait_q - 1'b1;
      end
      if (eng_handoff && !eng_drop_q && !drop_now[eng_slot_q]) begin
        apply_active_q <= 1'b1;
        apply_started_q <= 1'b0;
        apply_ctx_q <= !apply_ctx_q;
        apply_prec_q <= eng_prec_q;
        apply_wait_q <= eng_prec_q ? TSCALE_WAIT : SCALE_WAIT;
      end else if (apply_end || close_mark ||
                   (apply_active_q && !apply_started_q && drop_now[apply_slot_q])) begin
        apply_active_q <= 1'b0;
      end else if (iq_apply) begin
        apply_started_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (eng_handoff) begin
      apply_slot_q <= eng_slot_q;
      apply_prb_q <= hdr_prb_q;
      out_ctx_q[!apply_ctx_q].slot <= eng_slot_q;
      out_ctx_q[!apply_ctx_q].prb <= hdr_prb_q;
      out_ctx_q[!apply_ctx_q].n_layers <= eng_layers_q;
      out_ctx_q[!apply_ctx_q].layer <= hdr_layer_q;
      out_ctx_q[!apply_ctx_q].beta <= beta_q;
      out_ctx_q[!apply_ctx_q].erased <= erased_q;
      for (int i = 0; i < ROWS; i++) begin
        out_ctx_q[!apply_ctx_q].shift_base[i] <= SMO_SEQ_SHIFT_W'($signed(em_q[i])) +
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
      close_mark = !eng_issue && !ssor_reserve && result_gap_q == '0 &&
          (apply_prec_q ? credit_ok : free_items >= FREE_W'(1));
    end else if (tile_seq_iq_valid) begin
      if (tile_seq_iq.eoj) begin
        drop_set[tile_seq_iq.slot] = 1'b1;
        // The item waits for its job's whitening factors. A job stopped before
        // its first PRB ends at once, and factors that came after the clear
        // would be left to the slot's next job.
        if (!(apply_active_q && apply_slot_q == tile_seq_iq.slot) && white_valid_q[tile_seq_iq.slot] &&
            !eng_gram_open[tile_seq_iq.slot] && !eng_issue && !ssor_reserve &&
            result_gap_q == '0 && free_items >= FREE_W'(1) && (!eoj_prec || credit_ok) &&
            !idft_grant_q && (!eoj_phase2 || idft_done_q[tile_seq_iq.slot])) begin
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
                   apply_prb_q == tile_seq_iq.prb && !eng_issue && !ssor_reserve &&
                   (apply_prec_q ? credit_ok :
                    (tile_seq_iq.word != '0 || free_items >= FREE_W'(SMO_SEQ_ITEMS_PER_RE)) &&
                    (apply_started_q || wr_cmd_free))) begin
        iq_take = 1'b1;
        iq_apply = 1'b1;
        wr_cmd_load = !apply_started_q && !apply_prec_q;
      end
    end
  end

  assign tile_seq_iq_ready = iq_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_gap_q <= '0;
    end else if (iq_mark || close_mark || p1_mark ||
                 (iq_apply && !apply_prec_q && tile_seq_iq.word == 2'(WORDS - 1))) begin
      result_gap_q <= 2'(SMO_SEQ_ITEMS_PER_RE - 1);
    end else if (result_gap_q != '0) begin
      result_gap_q <= result_gap_q - 1'b1;
    end
  end

  assign reserve_items = iq_mark || p1_mark || (close_mark && !apply_prec_q) ? 3'd1 :
      (iq_apply && !apply_prec_q && tile_seq_iq.word == '0) ? 3'(SMO_SEQ_ITEMS_PER_RE) : 3'd0;

  // Precoding: job type per slot, credits and the output to smo_prec. The
  // end-of-job command carries its job's type. The type is also kept per slot
  // from the first channel tile of each job, and a job's end-of-job item
  // clears it unless the next job of the slot has shown its first tile
  // already.
  assign res_fields = smo_seq_tag_t'(own_res.tag);

  if (PREC) begin : g_prec
    logic [SMO_SLOTS-1:0][1:0] slot_jobs_q;

    for (genvar s = 0; s < SMO_SLOTS; s++) begin : g_slot_type
      logic job_seen;
      logic job_ended;

      assign job_seen  = (chan_take || chan_skip) && chan.cmd.job_first && chan.cmd.slot == s;
      assign job_ended = iq_mark && tile_seq_iq.slot == s;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_prec_q[s] <= 1'b0;
          slot_jobs_q[s] <= '0;
        end else begin
          if (job_seen) begin
            slot_prec_q[s] <= chan.cmd.precode;
          end else if (job_ended && slot_jobs_q[s] < 2'd2) begin
            slot_prec_q[s] <= 1'b0;
          end
          if (job_seen && !(job_ended && slot_jobs_q[s] != '0)) begin
            slot_jobs_q[s] <= slot_jobs_q[s] + 1'b1;
          end else if (!job_seen && job_ended && slot_jobs_q[s] != '0) begin
            slot_jobs_q[s] <= slot_jobs_q[s] - 1'b1;
          end
        end
      end
    end

    assign eoj_prec = slot_prec_q[tile_seq_iq.slot] || tile_seq_iq.cmd.precode;

    // Every operation that makes an item for smo_prec spends a credit when it is selected
    assign credit_ok = credits_q != '0;
    assign credit_spend = ((iq_apply || close_mark) && apply_prec_q) || (iq_mark && eoj_prec);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credits_q <= CREDIT_W'(SMO_PREC_CREDITS);
      end else if (credit_spend != prec_seq_credit) begin
        credits_q <= credit_spend ? credits_q - 1'b1 : credits_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seq_prec_out_valid <= 1'b0;
      end else begin
        seq_prec_out_valid <= own_res.valid && res_fields.prec;
      end
    end

    always_ff @(posedge clk) begin
      // The fields in order, eoj first and the port sums last
      if (own_res.valid && res_fields.prec) begin
        seq_prec_out <= {
          res_fields.kind == SMO_SEQ_TAG_EOJ,
          res_fields.kind == SMO_SEQ_TAG_CLOSE,
          res_fields.slot,
          res_fields.prb,
          res_fields.symbol,
          res_fields.re,
          res_fields.word,
          cmac_seq_res.row_sum
        };
      end
    end

    // Port sums and closing markers leave on the precoding path only
    assign out_res_valid = own_res.valid &&
        !(res_fields.prec && res_fields.kind != SMO_SEQ_TAG_EOJ);

    /* verilator lint_off UNUSEDSIGNAL */
    // the other tag fields belong to the demap path
    logic unused_tag;
    assign unused_tag = ^res_fields;
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_no_prec
    assign slot_prec_q = '0;
    assign eoj_prec = 1'b0;
    assign credit_ok = 1'b0;
    assign credit_spend = 1'b0;
    assign credits_q = '0;
    assign seq_prec_out_valid = 1'b0;
    assign seq_prec_out = '0;
    assign out_res_valid = own_res.valid;

    /* verilator lint_off UNUSEDSIGNAL */
    // the uplink build leaves the precoding inputs unread
    logic unused_prec;
    assign unused_prec = ^{prec_seq_credit, res_fields, slot_prec_q, credit_spend, credits_q};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Operation select: the engine first, then a slot left for smo_ssor, then the apply
  always_comb begin
    sel = eng_sel;
    sel_tag = smo_seq_tag_t'(eng_sel.op.tag);
    sel_tag.ctx = apply_ctx_q;
    sel_tag.slot = apply_slot_q;
    sel_tag.prb = apply_prb_q;
    if (!eng_sel.op.valid) begin
      // A stalled engine pass still names the tile as its operand source
      sel.row_source = SMO_SEQ_SRC_NONE;
      sel.col_source = SMO_SEQ_SRC_NONE;
      if (iq_apply) begin
        sel.op.valid = 1'b1;
        sel.op.mode = SMO_CMAC_APPLY;
        sel.op.first = apply_prec_q || tile_seq_iq.word == '0;
        sel.op.last = apply_prec_q || tile_seq_iq.word == 2'(WORDS - 1);
        sel.op.reg_sel = tile_seq_iq.word;
        sel.op.col_data = tile_seq_iq.data;
        sel_tag.kind = SMO_SEQ_TAG_RE;
        sel_tag.prec = apply_prec_q;
        sel_tag.symbol = tile_seq_iq.symbol;
        sel_tag.word = tile_seq_iq.word;
        sel_tag.data_symbol = tile_seq_iq.data_symbol;
        sel_tag.re = tile_seq_iq.re;
        sel_tag.last_symbol = tile_seq_iq.last_symbol;
        sel_tag.first_seg = !apply_started_q;
        sel_tag.ey = tile_seq_iq.exponent;
      end else if (close_mark) begin
        sel.op.valid = 1'b1;
        sel.op.mode  = SMO_CMAC_MARK;
        sel_tag.kind = SMO_SEQ_TAG_CLOSE;
        sel_tag.prec = apply_prec_q;
      end else if (iq_mark) begin
        sel.op.valid = 1'b1;
        sel.op.mode = SMO_CMAC_MARK;
        sel_tag.kind = SMO_SEQ_TAG_EOJ;
        sel_tag.prec = eoj_prec;
        sel_tag.slot = tile_seq_iq.slot;
        sel_tag.eoj_status = tile_seq_iq.cmd.eoj_status;
      end else if (p1_mark) begin
        sel.op.valid = 1'b1;
        sel.op.mode = SMO_CMAC_MARK;
        sel_tag.kind = SMO_SEQ_TAG_P1_END;
        sel_tag.prec = 1'b0;
        sel_tag.slot = p1_slot;
        sel_tag.cancel = p1_cancel_q[p1_slot];
      end
    end
    sel.op.tag = sel_tag;
  end

  // Issue stage and array arbitration
  smo_seq_issue #(
      .PRECODER(PRECODER)
  ) u_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sel                  (sel),
      .eng_sel_valid        (eng_sel.op.valid),
      .eng_acc_claim        (eng_acc_claim),
      .ssor_reserve         (ssor_reserve),
      .ssor_acc_busy        (ssor_acc_busy),
      .tile_seq_chan_rd_data(tile_seq_chan_rd_data),
      .gram_changes_q       (gram_changes),
      .idft_grant           (idft_grant),
      .idft_op              (idft_seq_op),
      .issue_idle           (issue_idle),
      .ssor_seq_op_valid    (ssor_seq_op_valid),
      .seq_ssor_op_ready    (seq_ssor_op_ready),
      .ssor_seq_op          (ssor_seq_op),
      .seq_cmac_op          (seq_cmac_op),
      .seq_jobq_array_busy  (seq_jobq_array_busy)
  );

  // Output stage
  smo_seq_out #(
      .PRECODER(PRECODER)
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .res_valid       (out_res_valid),
      .res_tag         (own_res.tag),
      .res_row_sum     (own_res.row_sum),
      .out_ctx         (out_ctx_q),
      .reserve_items   (reserve_items),
      .free_items      (free_items),
      .wr_cmd_load     (wr_cmd_load),
      .wr_cmd_data     (tile_seq_iq.cmd),
      .wr_cmd_free     (wr_cmd_free),
      .seq_demap_valid (out_demap_valid),
      .seq_demap_ready (out_demap_ready),
      .seq_demap       (out_demap),
      .seq_wr_cmd_valid(seq_wr_cmd_valid),
      .seq_wr_cmd_ready(seq_wr_cmd_ready),
      .seq_wr_cmd      (seq_wr_cmd),
      .eoj_done        (prec_seq_eoj_done),
      .out_idle        (out_idle)
  );

  // End of phase 1. A job with phase 2 ends its PRB stream with the apply of
  // its last PRB. A failed job may never bring that PRB, so its first dropped
  // tile or its end-of-job item starts the marker instead, with cancel set.
  assign eoj_phase2 = tile_seq_iq.eoj && tile_seq_iq.cmd.phase2;

  always_comb begin
    p1_start = '0;
    p1_fail  = '0;
    if (apply_end && tile_seq_iq.cmd.phase2 && tile_seq_iq.cmd.job_last) begin
      p1_start[tile_seq_iq.slot] = 1'b1;
    end
    if ((chan_take || chan_skip) && chan.err && chan.cmd.phase2) begin
      p1_fail[chan.cmd.slot] = 1'b1;
    end
    if (tile_seq_iq_valid && tile_seq_iq.cmd.phase2 &&
        (tile_seq_iq.eoj || tile_seq_iq.err || iq_drop_q[tile_seq_iq.slot])) begin
      p1_fail[tile_seq_iq.slot] = 1'b1;
    end
  end

  for (genvar s = 0; s < SMO_SLOTS; s++) begin : g_phase1
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        p1_pend_q[s]   <= 1'b0;
        p1_sent_q[s]   <= 1'b0;
        p1_cancel_q[s] <= 1'b0;
        idft_done_q[s] <= 1'b0;
      end else if (iq_mark && tile_seq_iq.slot == s) begin
        p1_pend_q[s]   <= 1'b0;
        p1_sent_q[s]   <= 1'b0;
        p1_cancel_q[s] <= 1'b0;
        idft_done_q[s] <= 1'b0;
      end else begin
        if ((p1_start[s] || p1_fail[s]) && !p1_sent_q[s]) begin
          p1_pend_q[s] <= 1'b1;
        end
        if (p1_fail[s] && !p1_sent_q[s] && !p1_pend_q[s]) begin
          p1_cancel_q[s] <= 1'b1;
        end
        if (p1_mark && p1_slot == s) begin
          p1_pend_q[s] <= 1'b0;
          p1_sent_q[s] <= 1'b1;
        end
        if (idft_seq_done_valid && seq_idft_done_ready && idft_seq_done == s) begin
          idft_done_q[s] <= 1'b1;
        end
      end
    end
  end

  // The marker goes through the array behind the last apply word of its
  // slot, and the go item leaves once it comes out
  assign p1_slot = p1_pend_q[0] ? 1'b0 : 1'b1;
  assign p1_mark = p1_pend_q[p1_slot] && !idft_grant_q && !idft_seq_busy && !p1_flight_q &&
      !seq_idft_go_valid && !(apply_active_q && apply_slot_q == p1_slot) && !eng_issue &&
      !ssor_reserve && result_gap_q == '0 && free_items >= FREE_W'(1) && !iq_apply && !close_mark &&
      !iq_mark;
  assign p1_res = own_res.valid && res_fields.kind == SMO_SEQ_TAG_P1_END;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_flight_q <= 1'b0;
      seq_idft_go_valid <= 1'b0;
    end else begin
      if (p1_mark || p1_res) begin
        p1_flight_q <= p1_mark;
      end
      if (p1_res || (seq_idft_go_valid && idft_seq_go_ready)) begin
        seq_idft_go_valid <= p1_res;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p1_res) begin
      seq_idft_go.slot   <= res_fields.slot;
      seq_idft_go.cancel <= res_fields.cancel;
    end
  end

  assign seq_idft_done_ready = !idft_done_q[idft_seq_done];

  // Array grant. Phase 2 gets the array once none of our own operations is
  // in the pipeline or the array and none can start, and keeps it while busy.
  assign seq_quiet = eng_idle && issue_idle && !apply_active_q && !sel.op.valid &&
      !sel.op.gram_shift && !ssor_seq_op_valid && own_op_line_q == '0 && p1_pend_q == '0 &&
      !p1_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idft_grant_q   <= 1'b0;
      own_op_line_q  <= '0;
      idft_op_line_q <= '0;
    end else begin
      idft_grant_q <= idft_seq_busy && (idft_grant_q || seq_quiet);
      own_op_line_q <= {
        own_op_line_q[SMO_CMAC_SUM_LAT-1:1],
        !idft_grant && (seq_cmac_op.valid || seq_cmac_op.gram_shift)
      };
      idft_op_line_q <= {
        idft_op_line_q[SMO_CMAC_SUM_LAT-1:1],
        idft_grant && (seq_cmac_op.valid || seq_cmac_op.gram_shift)
      };
    end
  end

  // Our own operations stay blocked for one cycle after busy falls
  assign idft_grant = idft_grant_q && idft_seq_busy;
  assign seq_idft_op_ready = idft_grant;

  // Results of phase 2's operations go to smo_idft only, each result port
  // masked at its own latency
  always_comb begin
    own_res = cmac_seq_res;
    own_res.valid = cmac_seq_res.valid && !idft_op_line_q[SMO_CMAC_SUM_LAT];
    own_res.white_valid = cmac_seq_res.white_valid && !idft_op_line_q[SMO_CMAC_WHITE_LAT];
    own_res.size_valid = cmac_seq_res.size_valid && !idft_op_line_q[SMO_CMAC_SIZE_LAT];
    own_res.gram_valid = cmac_seq_res.gram_valid && !idft_op_line_q[SMO_CMAC_GRAM_LAT];
  end

  // Phase-2 samples join the stream to smo_demap only when none of our own
  // items is on its way, and a sample once offered stays until taken
  assign sample_pick = idft_seq_sample_valid && (out_idle || sample_hold_q);
  assign seq_demap_valid = sample_pick || out_demap_valid;
  assign seq_demap = sample_pick ? idft_seq_sample : out_demap;
  assign out_demap_ready = seq_demap_ready && !sample_pick;
  assign seq_idft_sample_ready = seq_demap_ready && sample_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_hold_q <= 1'b0;
    end else begin
      sample_hold_q <= sample_pick && !seq_demap_ready;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the phase-2 results stay with smo_idft
  logic unused_signals;
  assign unused_signals = ^{tile_seq_iq, chan, own_res};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
