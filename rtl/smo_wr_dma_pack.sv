// LLR packer of smo_wr_dma: pairs each PRB command with its LLR items and turns them into runs.
// The bytes of one UE arrive in run order (RE by RE, its layers in order), so each UE has one
// 64-byte accumulator that fills at its own pointer and is written to staging whenever a word
// completes. A finished run leaves its last partial word pending, flushed when the write port is
// free. Each (PRB, data symbol) becomes one token once all its runs are staged. A TP UE has no
// run: its phase-1 samples gather in its accumulator and leave as pieces of one beat, and the items
// of phase 2 pass on to smo_wr_dma_tp.
module smo_wr_dma_pack
  import smo_pkg::*;
  import smo_wr_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic seq_wr_cmd_valid,
    output logic seq_wr_cmd_ready,
    // Only the run fields of the command and the slot and PRB-end tags of an item matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input smo_prb_cmd_t seq_wr_cmd,
    input logic llr_valid,
    output logic llr_ready,
    input smo_llr_t llr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic ctx_valid,
    input logic ctx_ready,
    output wr_ctx_t ctx,
    output logic tok_valid,
    input logic tok_ready,
    output wr_tok_t tok,
    output logic stage_wr_en,
    output logic [STAGE_ADDR_W-1:0] stage_wr_addr,
    output smo_beat_t stage_wr_data,
    input stage_ptr_t free_ptr,
    output logic piece_valid,
    input logic piece_ready,
    output wr_piece_t piece,
    output logic tp_item_valid,
    input logic tp_item_ready,
    input logic tp_idle
);

  localparam int unsigned UES = SMO_GROUP_UES;
  localparam int unsigned LANES = 2;
  localparam int unsigned BYTES = SMO_BEAT_BYTES;
  localparam int unsigned BYTE_W = 6;
  localparam int unsigned COL_W = 4;
  localparam int unsigned ROW_W = 9;
  localparam logic [SMO_RE_W-1:0] LAST_RE = SMO_RE_W'(SMO_RE_PER_PRB - 1);

  typedef logic [BYTES-1:0][7:0] word_bytes_t;

  // Fields of a PRB command that the packer and the writer use
  typedef struct packed {
    smo_slot_t                  slot;
    logic [SMO_LAYERS-1:0][2:0] layer_ue;
    smo_ue_ctx_t [UES-1:0]      ue;
  } pack_cmd_t;

  typedef enum logic {
    PACK_IDLE,
    PACK_ACTIVE
  } pack_state_e;

  // A staging slot may be written once the writer has released it
  function automatic logic slot_free(input stage_ptr_t slot, input stage_ptr_t released);
    stage_ptr_t ahead;
    ahead = slot - released;
    return !ahead[STAGE_PTR_W-1];
  endfunction

  pack_state_e state_q;
  smo_slot_t slot_q;
  logic [SMO_LAYERS-1:0][2:0] layer_ue_q;
  logic [UES-1:0] ue_valid_q;
  logic [UES-1:0][RUN_BYTES_W-1:0] run_bytes_q;
  logic [UES-1:0][SYM_WORDS_W-1:0] word_base_q;
  logic [SYM_WORDS_W-1:0] sym_words_q;

  // Command register. The next command waits here while the current PRB is
  // packed, so the PRB setup starts from a register and not from the port.
  logic cmd_valid_q;
  pack_cmd_t cmd_q;
  logic start_prb;

  assign seq_wr_cmd_ready = !cmd_valid_q || start_prb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (seq_wr_cmd_valid && seq_wr_cmd_ready) begin
      cmd_valid_q <= 1'b1;
    end else if (start_prb) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_wr_cmd_valid && seq_wr_cmd_ready) begin
      cmd_q.slot <= seq_wr_cmd.slot;
      cmd_q.ue   <= seq_wr_cmd.ue;
      for (int l = 0; l < SMO_LAYERS; l++) begin
        cmd_q.layer_ue[l] <= seq_wr_cmd.layer[l].ue_slot;
      end
    end
  end

  // PRB setup: run lengths, words and word offsets of the command's UEs
  wr_ctx_t ctx_next;

  always_comb begin
    logic [SYM_WORDS_W-1:0] running;
    running = '0;
    ctx_next = '0;
    ctx_next.slot = cmd_q.slot;
    for (int u = 0; u < UES; u++) begin
      logic [RUN_BYTES_W-1:0] bytes;
      logic run;
      run = cmd_q.ue[u].valid && !cmd_q.ue[u].tp.tp;
      // A TP UE has no run, so its byte count is zero
      bytes = run ? (RUN_BYTES_W'(cmd_q.ue[u].bytes_per_re) << 3)
          + (RUN_BYTES_W'(cmd_q.ue[u].bytes_per_re) << 2) : '0;
      ctx_next.ue[u].valid = run;
      ctx_next.ue[u].run_addr = cmd_q.ue[u].run_addr;
      ctx_next.ue[u].sym_stride = cmd_q.ue[u].sym_stride;
      ctx_next.ue[u].run_bytes = bytes;
      ctx_next.ue[u].words = cmd_q.ue[u].valid ? RUN_WORDS_W'((bytes + 10'd63) >> 6) : '0;
      ctx_next.ue[u].word_base = running;
      running = running + SYM_WORDS_W'(ctx_next.ue[u].words);
    end
    ctx_next.sym_words = running;
  end

  assign start_prb = state_q == PACK_IDLE && llr_valid && !llr.eoj && !llr.p1_end && !llr.tp_sample
      && cmd_valid_q && ctx_ready;
  assign ctx_valid = start_prb;
  assign ctx = ctx_next;

  always_ff @(posedge clk) begin
    if (start_prb) begin
      slot_q <= cmd_q.slot;
      sym_words_q <= ctx_next.sym_words;
      layer_ue_q <= cmd_q.layer_ue;
      for (int u = 0; u < UES; u++) begin
        ue_valid_q[u]  <= ctx_next.ue[u].valid;
        run_bytes_q[u] <= ctx_next.ue[u].run_bytes;
        word_base_q[u] <= ctx_next.ue[u].word_base;
      end
    end
  end

  // Per-UE run state
  logic [UES-1:0][RUN_BYTES_W-1:0] pos_q;
  logic [UES-1:0] done_q;
  logic [UES-1:0] pend_q;
  stage_ptr_t [UES-1:0] pend_slot_q;
  word_bytes_t acc_q[UES];

  // Symbol and token state
  logic sym_active_q;
  stage_ptr_t sym_base_q;
  stage_ptr_t alloc_ptr_q;
  logic tok_wait_q;
  logic tok_offer_q;
  logic tok_this_prb_q;
  wr_tok_t tok_q;
  logic [LANES-1:0] lane_done_q;

  // Phase-1 place of each TP UE: the scratch beat base of the current data symbol, H, the PRB's
  // first (k1, k2) with M1 and M2, and the first column of the open piece
  smo_tp_ctx_t [UES-1:0] tp_ctx_q;
  smo_addr_t [UES-1:0] tp_base_q;
  logic [UES-1:0][17:0] tp_stride_q;
  logic [UES-1:0][COL_W-1:0] tp_first_q;

  // Lane decode
  logic [LANES-1:0] lane_act;
  logic [LANES-1:0] tp_lane;
  logic [LANES-1:0] lane_use;
  logic [LANES-1:0][2:0] lane_ue;
  logic [LANES-1:0][3:0] lane_qm;
  logic [LANES-1:0][BYTE_W-1:0] lane_ptr;
  logic same_ue;
  logic split;

  always_comb begin
    logic [BYTE_W:0] end0;
    logic [BYTE_W:0] end1_alone;
    for (int l = 0; l < LANES; l++) begin
      lane_act[l] = !llr.eoj && llr.lane[l].valid && !llr.lane[l].tp && !lane_done_q[l];
      tp_lane[l]  = !llr.eoj && llr.lane[l].valid && llr.lane[l].tp && !lane_done_q[l];
      lane_ue[l]  = layer_ue_q[llr.lane[l].layer];
      lane_qm[l]  = {1'b0, 2'(llr.lane[l].mod), 1'b0} + 4'd2;
    end
    same_ue = lane_ue[0] == lane_ue[1];
    lane_ptr[0] = pos_q[lane_ue[0]][BYTE_W-1:0];
    lane_ptr[1] = pos_q[lane_ue[1]][BYTE_W-1:0]
        + ((same_ue && lane_act[0]) ? BYTE_W'(lane_qm[0]) : '0);
    // Two different UEs completing a word at once take two cycles, lane 0 first
    end0 = {1'b0, lane_ptr[0]} + (BYTE_W + 1)'(lane_qm[0]);
    end1_alone = {1'b0, pos_q[lane_ue[1]][BYTE_W-1:0]} + (BYTE_W + 1)'(lane_qm[1]);
    split = (lane_act[0] && lane_act[1] && !same_ue && end0[BYTE_W] && end1_alone[BYTE_W])
        || (tp_lane[0] && tp_lane[1]);
    lane_use[0] = lane_act[0];
    lane_use[1] = lane_act[1] && !split;
  end

  // Lane bytes rotated to their place in a 64-byte word
  word_bytes_t [LANES-1:0] lane_image;
  logic [LANES-1:0][BYTES-1:0] lane_mask;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      word_bytes_t bytes;
      logic [BYTES-1:0] mask;
      bytes = '0;
      mask  = '0;
      for (int b = 0; b < 8; b++) begin
        bytes[b] = llr.lane[l].llr[b];
        mask[b]  = 4'(b) < lane_qm[l];
      end
      lane_image[l] = word_bytes_t'({bytes, bytes} >> (8 * (BYTES - int'(lane_ptr[l]))));
      lane_mask[l]  = BYTES'({mask, mask} >> (BYTES - int'(lane_ptr[l])));
      if (lane_ptr[l] == '0) begin
        lane_image[l] = bytes;
        lane_mask[l]  = mask;
      end
    end
  end

  // Per-UE totals for this item
  logic [UES-1:0][LANES-1:0] hit;
  logic [UES-1:0][RUN_BYTES_W-1:0] new_pos;
  logic [UES-1:0] wraps;
  logic [UES-1:0] completes;
  logic [UES-1:0] touched;

  always_comb begin
    for (int u = 0; u < UES; u++) begin
      logic [4:0] total;
      total = '0;
      for (int l = 0; l < LANES; l++) begin
        hit[u][l] = lane_use[l] && lane_ue[l] == 3'(u);
        if (hit[u][l]) begin
          total = total + 5'(lane_qm[l]);
        end
      end
      touched[u] = hit[u] != '0;
      new_pos[u] = pos_q[u] + RUN_BYTES_W'(total);
      wraps[u] = touched[u] && new_pos[u][RUN_BYTES_W-1:BYTE_W] != pos_q[u][RUN_BYTES_W-1:BYTE_W];
      completes[u] = touched[u] && new_pos[u] == run_bytes_q[u];
    end
  end

  // The one UE completing a word this cycle, and its staging slot
  logic wrap_any;
  logic [2:0] wrap_ue;
  logic [STAGE_ADDR_W-1:0] wrap_slot;

  always_comb begin
    wrap_any = 1'b0;
    wrap_ue  = '0;
    for (int u = UES - 1; u >= 0; u--) begin
      if (wraps[u]) begin
        wrap_any = 1'b1;
        wrap_ue  = 3'(u);
      end
    end
    wrap_slot = STAGE_ADDR_W'(sym_base_q + stage_ptr_t'(word_base_q[wrap_ue])
        + stage_ptr_t'(pos_q[wrap_ue][RUN_BYTES_W-1:BYTE_W]));
  end

  // Phase-1 sample: sample k = 12 j + re of the UE's allocation sits at (k1, k2), and a piece
  // ends at the PRB's last RE, at the end of a row and at the end of a column group
  logic tp_go;
  logic tp_sel;
  logic [2:0] tp_ue;
  logic [SMO_TP_FACTOR_W-2:0] tp_k1;
  logic tp_piece_first;
  logic tp_piece_last;
  logic [COL_W-1:0] tp_col;
  logic [COL_W-1:0] tp_first_col;
  smo_addr_t tp_beat_addr;
  logic [3:0][7:0] tp_word;

  always_comb begin
    // The lane's tp flag already names a TP UE
    /* verilator lint_off UNUSEDSIGNAL */
    smo_tp_ctx_t place;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [SMO_TP_FACTOR_W-1:0] sum;
    logic wrap;
    logic [SMO_TP_FACTOR_W-2:0] k2;
    logic [ROW_W-1:0] row;
    tp_sel = !tp_lane[0];
    tp_go = tp_lane[0] || (tp_lane[1] && !split);
    tp_ue = lane_ue[tp_sel];
    place = tp_ctx_q[tp_ue];
    sum = SMO_TP_FACTOR_W'(place.k1) + SMO_TP_FACTOR_W'(llr.re);
    wrap = sum >= place.m1;
    tp_k1 = (SMO_TP_FACTOR_W - 1)'(wrap ? sum - place.m1 : sum);
    k2 = place.k2 + (SMO_TP_FACTOR_W - 1)'(wrap);
    unique case (tp_k1[5:4])
      2'd0: row = '0;
      2'd1: row = ROW_W'(place.m2);
      2'd2: row = ROW_W'(place.m2) << 1;
      default: row = (ROW_W'(place.m2) << 1) + ROW_W'(place.m2);
    endcase
    row = row + ROW_W'(k2);
    tp_beat_addr = tp_base_q[tp_ue] + (smo_addr_t'(row) << 6);
    tp_col = tp_k1[COL_W-1:0];
    tp_piece_first = llr.re == '0 || tp_col == '0;
    tp_piece_last = llr.re == LAST_RE || SMO_TP_FACTOR_W'(tp_k1) + 1'b1 == place.m1 || tp_col == '1;
    tp_first_col = tp_piece_first ? tp_col : tp_first_q[tp_ue];
    for (int b = 0; b < 4; b++) begin
      tp_word[b] = llr.lane[tp_sel].llr[b];
    end
  end

  // Item flow
  logic any_act;
  logic pend_block;
  logic item_valid;
  logic sym_start;
  logic proceed;
  logic consume;
  logic all_done;
  logic prb_last;
  logic tok_push;
  logic sym_close;
  logic tok_merge;
  logic tok_empty;
  logic eoj_take;
  logic [UES-1:0] done_next;

  assign any_act = lane_act != '0;
  assign pend_block = (touched & pend_q) != '0;
  assign item_valid = llr_valid && state_q == PACK_ACTIVE && !llr.eoj;
  // A token goes out once its last pending word is staged. Words of the next
  // symbol may become pending after that, so a token on offer stays on offer.
  assign tok_push = tok_wait_q && (tok_offer_q || pend_q == '0);
  assign tok_valid = tok_push || (eoj_take && !tok_wait_q);
  assign tok = tok_wait_q ? tok_q : '{
          eoj: 1'b1,
          eoj_status: llr.eoj_status,
          slot: llr.slot,
          run_mask: '0,
          base: alloc_ptr_q,
          words: '0,
          last_prb: 1'b0
      };
  assign done_next = done_q | completes;
  assign all_done = (done_next & ue_valid_q) == ue_valid_q;
  assign prb_last = llr.last_prb && !split;

  // A symbol opens on its first lane; closing one while an older token still waits must stall
  assign sym_start = item_valid && !sym_active_q && any_act;

  // Staging room for a completed word. Instead of the slot of the word that
  // completes now, we check the last slot of the current symbol, a cycle
  // ahead, so that the slot sum and compare stay off the item decision. The
  // writer only releases slots, so a flag a cycle old errs on the safe side,
  // and a symbol of at most 19 words always finds room once the older ones
  // have been read.
  logic sym_room_q;
  stage_ptr_t sym_last_next;

  assign sym_last_next = (sym_start ? alloc_ptr_q : sym_base_q) + stage_ptr_t'(sym_words_q) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_room_q <= 1'b0;
    end else begin
      sym_room_q <= slot_free(sym_last_next, free_ptr);
    end
  end

  always_comb begin
    proceed = item_valid && !sym_start && !pend_block;
    if (wrap_any && !sym_room_q) begin
      proceed = 1'b0;
    end
    if (tp_go && tp_piece_last && !piece_ready) begin
      proceed = 1'b0;
    end
    if (sym_active_q && (all_done || prb_last) && tok_wait_q) begin
      proceed = 1'b0;
    end
    // An empty PRB end may only mark a waiting token of its own PRB, and only
    // before that token is offered. Otherwise it waits and makes a token of its own.
    if (!sym_active_q && prb_last && tok_wait_q && (!tok_this_prb_q || tok_push)) begin
      proceed = 1'b0;
    end
  end

  assign consume = proceed && !split;
  assign sym_close = proceed && sym_active_q && (all_done || prb_last);
  assign tok_merge = consume && prb_last && !sym_active_q && tok_wait_q;
  assign tok_empty = consume && prb_last && !sym_active_q && !tok_wait_q;
  // The end-of-job waits until the TP writer has handed on every burst of the job
  assign eoj_take = llr_valid && llr.eoj && state_q == PACK_IDLE && !tok_wait_q && tok_ready
      && tp_idle;
  assign tp_item_valid = llr_valid && (llr.p1_end || llr.tp_sample) && state_q == PACK_IDLE;
  assign llr_ready = consume || eoj_take || (tp_item_valid && tp_item_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PACK_IDLE;
    end else if (start_prb) begin
      state_q <= PACK_ACTIVE;
    end else if (consume && prb_last) begin
      state_q <= PACK_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_done_q <= '0;
    end else if (consume) begin
      lane_done_q <= '0;
    end else if (proceed && split) begin
      lane_done_q[0] <= 1'b1;
    end
  end

  // Symbol bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_active_q <= 1'b0;
      sym_base_q   <= '0;
      alloc_ptr_q  <= '0;
    end else if (sym_start) begin
      sym_active_q <= 1'b1;
      sym_base_q   <= alloc_ptr_q;
      alloc_ptr_q  <= alloc_ptr_q + stage_ptr_t'(sym_words_q);
    end else if (sym_close) begin
      sym_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_wait_q <= 1'b0;
    end else if (sym_close || tok_empty) begin
      tok_wait_q <= 1'b1;
    end else if (tok_push && tok_ready) begin
      tok_wait_q <= 1'b0;
    end
  end

  // Token on offer and not taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_offer_q <= 1'b0;
    end else begin
      tok_offer_q <= tok_push && !tok_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_this_prb_q <= 1'b0;
    end else if (start_prb) begin
      tok_this_prb_q <= 1'b0;
    end else if (sym_close) begin
      tok_this_prb_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sym_close) begin
      tok_q.eoj <= 1'b0;
      tok_q.eoj_status <= SMO_ST_OK;
      tok_q.slot <= slot_q;
      tok_q.run_mask <= done_next & ue_valid_q;
      tok_q.base <= sym_base_q;
      tok_q.words <= sym_words_q;
      tok_q.last_prb <= prb_last;
    end else if (tok_empty) begin
      tok_q.eoj <= 1'b0;
      tok_q.eoj_status <= SMO_ST_OK;
      tok_q.slot <= slot_q;
      tok_q.run_mask <= '0;
      tok_q.base <= alloc_ptr_q;
      tok_q.words <= '0;
      tok_q.last_prb <= 1'b1;
    end else if (tok_merge) begin
      tok_q.last_prb <= 1'b1;
    end
  end

  // Pending final word of a finished run: the lowest UE whose slot is free goes next
  logic pend_go;
  logic [2:0] pend_ue;

  always_comb begin
    pend_go = 1'b0;
    pend_ue = '0;
    for (int u = UES - 1; u >= 0; u--) begin
      if (pend_q[u] && slot_free(pend_slot_q[u], free_ptr)) begin
        pend_go = 1'b1;
        pend_ue = 3'(u);
      end
    end
    if (proceed && wrap_any) begin
      pend_go = 1'b0;
    end
  end

  // Run state and accumulators
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= '0;
      done_q <= '0;
      pend_q <= '0;
      pend_slot_q <= '0;
    end else begin
      for (int u = 0; u < UES; u++) begin
        if (sym_start) begin
          pos_q[u]  <= '0;
          done_q[u] <= 1'b0;
        end else if (proceed && touched[u]) begin
          pos_q[u]  <= new_pos[u];
          done_q[u] <= done_next[u];
        end
        if (proceed && completes[u] && new_pos[u][BYTE_W-1:0] != '0) begin
          pend_q[u] <= 1'b1;
          pend_slot_q[u] <= sym_base_q + stage_ptr_t'(word_base_q[u])
              + stage_ptr_t'(new_pos[u][RUN_BYTES_W-1:BYTE_W]);
        end else if (pend_go && pend_ue == 3'(u)) begin
          pend_q[u] <= 1'b0;
        end
      end
    end
  end

  for (genvar u = 0; u < UES; u++) begin : g_acc
    always_ff @(posedge clk) begin
      if (proceed && touched[u]) begin
        for (int p = 0; p < BYTES; p++) begin
          if (hit[u][0] && lane_mask[0][p]) begin
            acc_q[u][p] <= lane_image[0][p];
          end else if (hit[u][1] && lane_mask[1][p]) begin
            acc_q[u][p] <= lane_image[1][p];
          end
        end
      end else if (proceed && tp_go && tp_ue == 3'(u)) begin
        for (int b = 0; b < 4; b++) begin
          acc_q[u][4*tp_col+b] <= tp_word[b];
        end
      end
    end
  end

  // TP places: loaded with the PRB, and the base moves on by H after each symbol's last RE
  always_ff @(posedge clk) begin
    if (start_prb) begin
      for (int u = 0; u < UES; u++) begin
        tp_ctx_q[u] <= cmd_q.ue[u].tp;
        tp_base_q[u] <= cmd_q.ue[u].run_addr;
        tp_stride_q[u] <= cmd_q.ue[u].sym_stride;
      end
    end else if (proceed && tp_go) begin
      tp_first_q[tp_ue] <= tp_first_col;
      if (llr.re == LAST_RE) begin
        tp_base_q[tp_ue] <= tp_base_q[tp_ue] + smo_addr_t'(tp_stride_q[tp_ue]);
      end
    end
  end

  // A piece carries the columns from its first to this sample's
  always_comb begin
    word_bytes_t bytes;
    logic [BYTES-1:0] upto;
    bytes = acc_q[tp_ue];
    for (int b = 0; b < 4; b++) begin
      bytes[4*tp_col+b] = tp_word[b];
    end
    upto = {BYTES{1'b1}} >> (BYTES - 4 - 4 * int'(tp_col));
    piece_valid = proceed && tp_go && tp_piece_last;
    piece.slot = slot_q;
    piece.addr = tp_beat_addr | smo_addr_t'({tp_first_col, 2'b00});
    piece.strb = upto & ({BYTES{1'b1}} << (4 * tp_first_col));
    piece.data = smo_beat_t'(bytes);
  end

  // Staging write: a completed word takes the port, else a pending final word
  logic stage_wr_go;
  logic [STAGE_ADDR_W-1:0] stage_wr_slot;
  smo_beat_t stage_wr_word;

  always_comb begin
    word_bytes_t acc_sel;
    logic [BYTE_W-1:0] start;
    acc_sel = acc_q[(proceed&&wrap_any)?wrap_ue : pend_ue];
    start = pos_q[wrap_ue][BYTE_W-1:0];
    stage_wr_go = (proceed && wrap_any) || pend_go;
    stage_wr_slot = STAGE_ADDR_W'(pend_slot_q[pend_ue]);
    stage_wr_word = acc_sel;
    if (proceed && wrap_any) begin
      stage_wr_slot = wrap_slot;
      for (int p = 0; p < BYTES; p++) begin
        if (BYTE_W'(p) >= start) begin
          if (hit[wrap_ue][0] && lane_mask[0][p]) begin
            stage_wr_word[8*p+:8] = lane_image[0][p];
          end else if (hit[wrap_ue][1] && lane_mask[1][p]) begin
            stage_wr_word[8*p+:8] = lane_image[1][p];
          end
        end
      end
    end
  end

  // The write reaches staging a cycle later, from registers. A token is
  // pushed at the earliest in the cycle after its last word's write is
  // decided, and the writer takes it a cycle later still, so no staged word
  // is read before it is written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_wr_en <= 1'b0;
    end else begin
      stage_wr_en <= stage_wr_go;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_wr_go) begin
      stage_wr_addr <= stage_wr_slot;
      stage_wr_data <= stage_wr_word;
    end
  end

endmodule
