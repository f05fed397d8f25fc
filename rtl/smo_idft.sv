// Phase 2 of a transform-precoded UE: the M-point IDFT of each data symbol in two passes through the
// scratch area, and the hand-over of the time samples to the demapper. Pass 1 takes panels of sixteen
// vectors into the tile buffers and runs each leaf step of its plan over the whole panel, with a twiddle
// step that follows riding along, and pass 2 runs all the steps of each vector of M1 points in the gather
// register. Leaf products are APPLY operations and twiddle steps WHITEN operations on the array, with the
// twiddles from the rotation pipeline.
module smo_idft
  import smo_pkg::*;
  import smo_cmac_pkg::*;
  import smo_tp_sizes_pkg::*;
  import smo_idft_plans_pkg::*;
  import smo_idft_tw_pkg::*;
  import smo_idft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        jobq_idft_cmd_valid,
    output logic        idft_jobq_cmd_ready,
    input  smo_tp_cmd_t jobq_idft_cmd,

    input  logic         sinr_idft_scal_valid,
    output logic         idft_sinr_scal_ready,
    input  smo_tp_scal_t sinr_idft_scal,

    input  logic       seq_idft_go_valid,
    output logic       idft_seq_go_ready,
    input  smo_tp_go_t seq_idft_go,

    output logic          idft_seq_op_valid,
    input  logic          seq_idft_op_ready,
    output smo_cmac_op_t  idft_seq_op,
    input  smo_cmac_res_t cmac_idft_res,
    output logic          idft_seq_busy,

    output logic       idft_seq_sample_valid,
    input  logic       seq_idft_sample_ready,
    output smo_dm_in_t idft_seq_sample,

    output logic      idft_seq_done_valid,
    input  logic      seq_idft_done_ready,
    output smo_slot_t idft_seq_done,

    input logic [SMO_SLOTS-1:0]                   wr_idft_p1_done,
    input logic [SMO_SLOTS-1:0][SMO_TP_ACK_W-1:0] wr_idft_ack_beats,

    output logic           idft_wr_beat_valid,
    input  logic           wr_idft_beat_ready,
    output smo_grid_beat_t idft_wr_beat,

    output logic            idft_rd_req_valid,
    input  logic            rd_idft_req_ready,
    output smo_scr_rd_req_t idft_rd_req,

    input  logic             rd_idft_beat_valid,
    output logic             idft_rd_beat_ready,
    input  smo_scr_rd_beat_t rd_idft_beat,

    output logic                                  idft_tile_own,
    input  logic                                  tile_idft_idle,
    output logic                                  idft_tile_rd_en,
    output logic       [SMO_IDFT_TILE_ADDR_W-1:0] idft_tile_rd_addr,
    input  smo_word8_t                            tile_idft_rd_data,
    output logic                                  idft_tile_wr_en,
    output logic       [SMO_IDFT_TILE_ADDR_W-1:0] idft_tile_wr_addr,
    output smo_word8_t                            idft_tile_wr_data
);

  localparam int unsigned LANES = SMO_SAMPLES_PER_WORD;
  localparam int unsigned BEAT_LANES = SMO_BEAT_BYTES / 4;
  localparam int unsigned OUT_W = 8;
  localparam int unsigned SIG_W = SMO_IDFT_SIGMA_W;
  // Pass-2 rows whose samples go out together, as runs of this many consecutive n
  localparam int unsigned GROUP_ROWS = 8;
  // Sample banks, a ring of one and a half groups, so that the first half of a group can finish its rows while
  // the group before it goes out
  localparam int unsigned X_BANKS = 12;
  localparam int unsigned X_BANK_W = $clog2(X_BANKS);
  // Contexts: both passes run two pairs of vectors in the four, so that one pair loads and stores while the
  // other runs
  localparam int unsigned CTXS = 4;
  localparam int unsigned CTX_W = $clog2(CTXS);

  typedef enum logic [4:0] {
    S_IDLE,
    S_CMD,
    S_FENCE,
    S_SETUP,
    S_WLOAD,
    S_WWAIT,
    S_FILL,
    S_TURN,
    S_STEP_END,
    S_DRAIN,
    S_P2_START,
    S_P2_FILL,
    S_RUN,
    S_FINISH,
    S_DONE
  } state_e;

  typedef enum logic [2:0] {
    SLOT_EMPTY,
    SLOT_BUSY,
    SLOT_RUN,
    SLOT_DONE,
    SLOT_NEXT
  } slot_e;

  typedef enum logic [1:0] {
    CTX_IDLE,
    CTX_READY,
    CTX_ISSUE,
    CTX_WAIT
  } ctx_e;

  typedef enum logic [1:0] {
    EMIT_RUN,
    EMIT_GROUP
  } emit_e;

  state_e state_q;

  // Job and UE
  logic go_held_q;
  logic [SMO_SLOTS-1:0] job_tag_q;
  logic cancel_q;
  logic failed_q;
  smo_slot_t slot_q;
  smo_tp_cmd_t cmd_q;
  smo_tp_scal_t scal_q;
  smo_tp_size_t size_q;
  smo_idft_size_plan_t plan_q;
  logic [3:0] qm_q;
  logic [SMO_TP_ACK_W-1:0] sent_q;
  // Intermediate beats sent by the end of the symbol that the read walk is to read next in pass 2
  logic [SMO_TP_ACK_W-1:0] fence_mark_q;
  logic fence_ok_q;
  logic own_q;
  logic [3:0] burst_left_q;

  // Addresses kept by adds
  logic [SMO_SYM_W:0] setup_count_q;
  smo_addr_t mid_base_q;
  smo_addr_t wr_addr_q;
  smo_addr_t llr_sym_q;
  logic [23:0] llr_m_q;
  logic [23:0] llr_m2_q;

  // Loop counters
  logic pass2_q;
  logic [SMO_SYM_W-1:0] sym_q;
  logic [1:0] group_q;
  logic [4:0] count_q;
  logic [6:0] beat_q;
  logic [3:0] word_q;
  logic [4:0] col_q;
  logic [3:0] turn_grp_q;
  logic [3:0] wload_q;
  logic [2:0] step_q[CTXS];
  logic pre_q[CTXS];

  // Step of each context
  smo_idft_run_e kind_q[CTXS];
  smo_idft_step_t entry_q[CTXS];
  logic exact_q[CTXS];
  logic [4:0] shift_q[CTXS];
  logic signed [SIG_W-1:0] sigma_q[CTXS];
  logic [SMO_IDFT_MAG_W-1:0] or_next_q[CTXS];
  logic [OUT_W-1:0] outstanding_q[CTXS];
  ctx_e ctx_q[CTXS];
  logic [CTX_W-1:0] act_q;
  logic [CTX_W-1:0] tile_bank_q;

  // Pass-1 pair slots and the tile engine that loads and stores them
  slot_e pslot_q[2];
  logic [4:0] pslot_vec_q[2];
  logic pslot_two_q[2];
  logic eng_on_q;
  logic eng_slot_q;
  logic eng_half_q;
  logic eng_next_q;
  logic eng_load_q;
  logic eng_store_q;
  logic [4:0] eng_load_vec_q;
  logic [4:0] eng_store_vec_q;
  logic eng_load_two_q;
  logic eng_store_two_q;
  logic eng_pre_q;
  logic p1_pre_q;
  logic [4:0] next_vec_q;
  logic [4:0] done_vec_q;
  logic pslot_out_q[2];
  logic [11:0] ue_j_q[CTXS];
  logic [31:0] ue_a_q[CTXS];
  logic [11:0] ue_cur_j_q;
  logic [31:0] ue_cur_a_q;
  logic issue_on_q;

  // Step of the current pass-1 panel, which every vector starts from as it loads. On the plan's last step
  // each vector goes straight on to the UE's twiddle in its own bank.
  logic p1_last_q;
  logic p1_fuse_q;
  logic [2:0] p1_step_q;
  smo_idft_step_t p1_entry_q;
  smo_idft_run_e p1_kind_q;
  logic [4:0] p1_shift_q;
  logic [SMO_IDFT_TW_LAT-1:0] tw_history_q;

  // A step's shift is set two cycles after the step begins. A step may begin in the cycle of its last result's
  // write, and that result's magnitude joins a cycle later. The first result of the step comes back from the
  // array long after that.
  logic [SMO_IDFT_MAG_W-1:0] shift_or_q[CTXS];
  logic [2:0] shift_guard_q[CTXS];
  logic shift_load_q[CTXS];
  logic shift_set_q[CTXS];
  logic p1_shift_load_q;

  // Issue of the active context's step
  logic [SMO_IDFT_LIST_W-1:0] list_q;
  logic [1:0] quarter_q;
  logic issue_done_q;

  // Panel scales
  logic signed [SIG_W-1:0] panel_sigma_q[SMO_SYMBOLS][SMO_IDFT_GROUPS];
  logic signed [SIG_W-1:0] sym_min_q[SMO_SYMBOLS];

  // Storage
  smo_cint16_t [SMO_IDFT_VEC-1:0] vec_data[CTXS];

  // Sample and turn banks read out
  smo_idft_x_t x_rd[X_BANKS];
  smo_cint16_t [LANES-1:0] turn_fill_rd[2];
  smo_cint16_t [SMO_IDFT_PANEL-1:0] turn_drain_rd[2];

  // Drain reader and writer
  logic drain_on_q;
  logic drain_held_q;
  logic [3:0] drain_word_q;
  logic [2:0] drain_beat_q;
  logic drain_busy;
  logic drain_rd_on_q;
  logic drain_rd_q;
  logic [3:0] drain_rd_word_q;
  logic [4:0] drain_col_q;
  logic [4:0] drain_count_q;
  logic drain_read;
  logic drain_hand;
  logic drain_next;
  logic [3:0] drain_rd_word;
  logic [4:0] drain_rd_col;

  // Items into the output slices
  smo_dm_in_t sample;
  logic sample_ready;
  smo_grid_beat_t wr_beat;
  logic wr_beat_ready;

  // Tile read pipeline
  logic tile_load_q;
  logic tile_copy_q;
  logic [2:0] tile_word_q;
  logic [3:0] tile_col_q;
  smo_word8_t tile_load_data;

  // Phase walker
  logic walk_on_q;
  logic walk_done_q;
  logic walk_ahead_q;
  logic [OUT_W-1:0] ahead_count_q;
  logic [CTX_W-1:0] walk_act_q;
  logic [SMO_IDFT_LIST_W-1:0] walk_list_q;
  logic [6:0] walk_left_q;
  logic [6:0] walk_nf_q;
  smo_idft_phase_t walk_step_q;
  logic [11:0] vec_j_q;
  logic [31:0] vec_a_q;

  // Pass-2 panel of up to sixteen rows, and the fill of the next one, column group by column group
  logic [6:0] panel_row_q;
  logic [4:0] panel_rows_q;
  logic fill_on_q;
  logic fill_ready_q;
  logic fill_half_q;
  logic [SMO_SYM_W-1:0] fill_sym_q;
  logic [4:0] fill_rows_q;
  logic [4:0] fill_row_q;
  logic [1:0] fill_group_q;

  // Samples
  logic emit_on_q;
  logic [SMO_SYM_W-1:0] emit_sym_q;
  emit_e emit_kind_q;
  logic [6:0] emit_n1_q;
  logic [11:0] emit_n_q;
  smo_addr_t emit_addr_q;
  logic [2:0] emit_i_q;
  logic [3:0] emit_rows_q;
  logic [11:0] emit_run_n_q;
  smo_addr_t emit_run_addr_q;
  logic [X_BANK_W-1:0] emit_bank_q;
  logic [X_BANK_W-1:0] bank_q[CTXS];
  logic ctx_late_q[CTXS];
  // Pass-2 group of rows whose samples are being collected: its first vector of the panel, the rows done, and
  // the n2 and LLR address of its first row
  logic [4:0] coll_vec_q;
  logic [X_BANK_W-1:0] coll_bank_q;
  logic [4:0] coll_done_q;
  logic [11:0] coll_n_q;
  smo_addr_t coll_addr_q;
  smo_addr_t coll_span_q;
  logic [1:0] ctx_group_q[CTXS];

  smo_cmac_op_t op_q;
  smo_cmac_op_t op_d;

  function automatic logic [X_BANK_W-1:0] ring(input logic [X_BANK_W-1:0] base,
                                               input logic [3:0] offset);
    logic [X_BANK_W:0] sum;
    sum = (X_BANK_W + 1)'(base) + (X_BANK_W + 1)'(offset);
    return sum >= (X_BANK_W + 1)'(X_BANKS) ? X_BANK_W'(sum - (X_BANK_W + 1)'(X_BANKS)) : X_BANK_W'(sum);
  endfunction

  logic [6:0] m1;
  logic [6:0] m2;
  logic [6:0] points;
  logic [3:0] vec_words;
  logic [2:0] groups;
  logic [4:0] plan_id;

  assign m1 = size_q.m1;
  assign m2 = size_q.m2;
  assign groups = size_q.groups;
  assign points = pass2_q ? m1 : m2;
  assign vec_words = 4'((points + 7'd7) >> 3);
  assign plan_id = pass2_q ? plan_q.pass2.plan : plan_q.pass1.plan;

  // Storage position of list entry index in the step of a context. The list index of a full vector reaches
  // 64 only as an end mark, so its top bit is dropped.
  function automatic logic [SMO_IDFT_POS_W-1:0] position(input logic [CTX_W-1:0] ctx,
                                                         input logic [SMO_IDFT_POS_W-1:0] index);
    if (kind_q[ctx] == SMO_IDFT_RUN_UE0) begin
      return index;
    end
    return smo_idft_position(plan_id, step_q[ctx], index);
  endfunction

  function automatic smo_idft_run_e kind_at(
      input logic pass2, input logic pre, input logic [2:0] step, input smo_idft_step_e entry_kind);
    if (pass2 && pre) begin
      return SMO_IDFT_RUN_UE0;
    end
    if (!pass2 && step == plan_q.pass1.steps) begin
      return SMO_IDFT_RUN_UE;
    end
    return entry_kind == SMO_IDFT_STEP_TWIDDLE ? SMO_IDFT_RUN_UNIT : SMO_IDFT_RUN_LEAF;
  endfunction

  // Leaf products and twiddle walks issue side by side, each from a context of its own. Each goes round the
  // contexts that are ready for it, and picks the next one in the cycle of the last operation before it.
  logic issuing;
  logic issue_last;
  logic issue_free;
  logic pick_go;
  logic [CTX_W-1:0] pick;
  logic walk_last;
  logic walk_free;
  logic walk_pick_go;
  logic [CTX_W-1:0] walk_pick;
  smo_idft_phase_t pick_step;
  logic start_ok[CTXS];
  logic overlap_ok[CTXS];
  logic end_go;
  logic [CTX_W-1:0] end_ctx;
  logic end_walk[CTXS];
  logic end_idle[CTXS];
  logic ahead_ok[CTXS];
  logic ahead_end;
  smo_idft_step_t fuse_entry;
  smo_idft_run_e fuse_kind;
  smo_idft_run_e walk_kind;
  logic [6:0] walk_rows;
  smo_idft_step_t walk_entry;
  smo_idft_run_e walk_run;
  always_comb begin
    for (int k = 0; k < CTXS; k++) begin
      overlap_ok[k] = !ctx_late_q[k];
    end
  end
  assign issuing = state_q == S_RUN && issue_on_q;
  assign issue_free = state_q == S_RUN && (!issue_on_q || issue_done_q || issue_last);
  // A walk that went ahead of its vector's leaf holds the walker until that leaf ends
  assign walk_free = state_q == S_RUN && (!walk_on_q || walk_done_q || walk_last) && (!walk_ahead_q || ahead_end);

  always_comb begin
    logic found;
    logic walk_found;
    for (int k = 0; k < CTXS; k++) begin
      // The last step of a pass-2 row writes its sample bank, so it waits until its group is the one being
      // collected. While the group before goes out, only the first four rows of a group may run it, because the
      // rest share that group's banks.
      start_ok[k] = ctx_q[k] == CTX_READY &&
          !(exact_q[k] && (ctx_group_q[k] != coll_vec_q[4:3] || (emit_on_q && !overlap_ok[k])));
    end
    found = 1'b0;
    pick  = act_q;
    for (int i = 1; i <= CTXS; i++) begin
      if (!found && start_ok[CTX_W'(act_q+CTX_W'(i))] &&
          kind_q[CTX_W'(act_q+CTX_W'(i))] == SMO_IDFT_RUN_LEAF) begin
        pick  = CTX_W'(act_q + CTX_W'(i));
        found = 1'b1;
      end
    end
    pick_go = issue_free && found;
    walk_found = 1'b0;
    walk_pick = walk_act_q;
    for (int i = 1; i <= CTXS; i++) begin
      if (!walk_found && (end_walk[CTX_W'(walk_act_q+CTX_W'(i))] || ahead_ok[CTX_W'(walk_act_q+CTX_W'(i))] ||
          (start_ok[CTX_W'(walk_act_q+CTX_W'(i))] && kind_q[CTX_W'(walk_act_q+CTX_W'(i))] != SMO_IDFT_RUN_LEAF))) begin
        walk_pick  = CTX_W'(walk_act_q + CTX_W'(i));
        walk_found = 1'b1;
      end
    end
    walk_pick_go = walk_free && walk_found;
    walk_kind = end_walk[walk_pick] || ahead_ok[walk_pick] ? fuse_kind : kind_q[walk_pick];
    walk_rows = end_walk[walk_pick] || ahead_ok[walk_pick] ? fuse_entry.s : entry_q[walk_pick].s;
    pick_step = '0;
    if (walk_kind == SMO_IDFT_RUN_UE) begin
      pick_step.phase = ue_j_q[walk_pick];
      pick_step.angle = ue_a_q[walk_pick];
    end
  end

  // Twiddle walk: each row of a twiddle step loads its phase step into the eight lanes of the phase
  // keeper, which then give eight angles a cycle, striding by eight entries along the row
  logic walk_on;
  logic tw_req;
  logic [3:0] walk_count;
  logic [7:0] walk_mask;
  logic walk_more;
  logic walk_next_row;
  smo_idft_phase_op_e phase_op;
  smo_idft_phase_t phase_step;
  smo_idft_phase_t walk_next_step;
  smo_idft_phase_t [LANES-1:0] phase_lane;
  smo_idft_phase_t phase_stride;
  smo_idft_phase_t phase_unit;
  smo_idft_phase_t phase_modulus;

  assign walk_on = state_q == S_RUN && walk_on_q && !walk_done_q;
  assign tw_req = walk_on;
  assign walk_last = tw_req && walk_next_row && !walk_more;
  assign walk_count = walk_left_q > 7'd8 ? 4'd8 : 4'(walk_left_q);
  assign walk_mask = walk_left_q >= 7'd8 ? 8'hff : 8'((9'd1 << walk_left_q[2:0]) - 9'd1);
  assign walk_more = walk_list_q + SMO_IDFT_LIST_W'(walk_count) < SMO_IDFT_LIST_W'(points);
  assign walk_next_row = walk_left_q <= 7'd8;

  // Until its vector's leaf ends, a walk that went ahead takes its step from the panel's
  assign walk_entry = walk_ahead_q ? fuse_entry : entry_q[walk_act_q];
  assign walk_run = walk_ahead_q ? fuse_kind : kind_q[walk_act_q];

  always_comb begin
    walk_next_step = walk_step_q;
    if (walk_nf_q == walk_entry.f - 7'd1) begin
      walk_next_step = '0;
    end else begin
      walk_next_step.phase = walk_step_q.phase + walk_entry.jstep;
      walk_next_step.angle = walk_step_q.angle + walk_entry.d;
    end
  end

  always_comb begin
    phase_op   = SMO_IDFT_PHASE_HOLD;
    phase_step = walk_step_q;
    if (tw_req && !walk_next_row) begin
      phase_op = SMO_IDFT_PHASE_STRIDE;
    end else if (tw_req && walk_more) begin
      phase_op   = SMO_IDFT_PHASE_LOAD;
      phase_step = walk_next_step;
    end else if (walk_pick_go) begin
      // The first row of a picked twiddle step loads in the cycle of its pick
      phase_op   = SMO_IDFT_PHASE_LOAD;
      phase_step = pick_step;
    end
  end

  // The walk's operations and requests reach the phase keeper and the twiddle generator a cycle late, from
  // registers, because the keeper's load takes most of a cycle behind its step. Both move together, so each
  // request still meets the lanes of its own walk step.
  smo_idft_phase_op_e phase_op_q;
  smo_idft_phase_t phase_step_q;
  logic tw_req_q;
  smo_idft_tag_t tw_tag_q;
  logic [LANES-1:0] tw_mask_q;
  logic [SMO_TP_X0_W-1:0] tw_start_q;

  smo_idft_phase u_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .size_valid(state_q == S_SETUP),
      .size_index(cmd_q.size),
      .op        (phase_op_q),
      .op_step   (phase_step_q),
      .lane      (phase_lane),
      .stride    (phase_stride),
      .unit      (phase_unit),
      .modulus   (phase_modulus)
  );

  smo_cint16_t [LANES-1:0] tw_res;
  logic tw_res_valid;
  logic [SMO_IDFT_TAG_W-1:0] tw_res_tag;
  smo_idft_tag_t tw_tag;
  logic [LANES-1:0][31:0] tw_angle;
  logic [SMO_TP_X0_W-1:0] tw_start;

  assign tw_tag.ctx = walk_act_q;
  assign tw_tag.base = walk_list_q;
  assign tw_tag.mask = walk_mask;
  assign tw_start = walk_run == SMO_IDFT_RUN_UNIT ? SMO_IDFT_UNIT_START : scal_q.x0;
  always_comb begin
    for (int c = 0; c < LANES; c++) begin
      tw_angle[c] = phase_lane[c].angle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_op_q <= SMO_IDFT_PHASE_HOLD;
      phase_step_q <= '0;
      tw_req_q <= 1'b0;
      tw_tag_q <= '0;
      tw_mask_q <= '0;
      tw_start_q <= '0;
    end else begin
      phase_op_q <= phase_op;
      phase_step_q <= phase_step;
      tw_req_q <= tw_req;
      tw_tag_q <= tw_tag;
      tw_mask_q <= walk_mask;
      tw_start_q <= tw_start;
    end
  end

  smo_idft_tw #(
      .TAG_W(SMO_IDFT_TAG_W)
  ) u_tw (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (tw_req_q),
      .angle     (tw_angle),
      .start     (tw_start_q),
      .lane_valid(tw_mask_q),
      .req_tag   (tw_tag_q),
      .res_valid (tw_res_valid),
      .twiddle   (tw_res),
      .res_tag   (tw_res_tag)
  );

  // Leaf issue
  logic leaf_issue;
  logic leaf_big;
  logic [SMO_IDFT_LIST_W-1:0] leaf_next;
  // A twiddle result takes the array first. A leaf above 8 points starts only when no twiddle result can come
  // in its four cycles, because its operations must go out back to back.
  assign leaf_big = entry_q[act_q].q > 5'd8;
  assign leaf_issue = issuing && kind_q[act_q] == SMO_IDFT_RUN_LEAF && !issue_done_q && !tw_res_valid &&
      !(leaf_big && quarter_q == 2'd0 && tw_history_q[SMO_IDFT_TW_LAT-1-:4] != '0);
  assign leaf_next = list_q + SMO_IDFT_LIST_W'(entry_q[act_q].width);
  assign issue_last = leaf_issue && (leaf_big ? quarter_q == 2'd3 : leaf_next >= SMO_IDFT_LIST_W'(points));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_history_q <= '0;
    end else begin
      tw_history_q <= {tw_history_q[SMO_IDFT_TW_LAT-2:0], tw_req_q};
    end
  end

  // Results. The array's results arrive late in the cycle, so we register them with their context's shifts
  // before the rounding and the writes. Every result counts as in at its write, and the magnitudes of the
  // rounded sums follow a cycle later (see the shifts below).
  logic res_valid_q;
  logic res_white_valid_q;
  smo_idft_tag_t res_tag_q;
  smo_idft_tag_t res_white_tag_q;
  smo_idft_tag_t res_tag;
  logic [4:0] res_round_q;
  smo_idft_out_shift_t res_out_q;
  smo_idft_tag_t sum_tag;
  smo_idft_tag_t white_tag;
  smo_cacc_t [LANES-1:0] row_sum_q;
  smo_cint16_t [LANES-1:0] white_q;
  logic sum_in;
  logic white_in;
  smo_idft_out_shift_t out_shift_q[CTXS];
  logic [CTX_W-1:0] sum_ctx;
  logic sum_exact;
  logic [CTX_W-1:0] fold_sum_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
      res_white_valid_q <= 1'b0;
      res_tag_q <= '0;
      res_white_tag_q <= '0;
      res_round_q <= '0;
      res_out_q <= '0;
    end else begin
      res_valid_q <= cmac_idft_res.valid;
      res_white_valid_q <= cmac_idft_res.white_valid;
      res_tag_q <= res_tag;
      res_white_tag_q <= smo_idft_tag_t'(cmac_idft_res.white_tag[SMO_IDFT_TAG_W-1:0]);
      res_round_q <= shift_q[res_tag.ctx] - 5'd1;
      res_out_q <= out_shift_q[res_tag.ctx];
    end
  end

  always_ff @(posedge clk) begin
    row_sum_q <= cmac_idft_res.row_sum;
    white_q   <= cmac_idft_res.white;
  end

  assign res_tag = smo_idft_tag_t'(cmac_idft_res.tag[SMO_IDFT_TAG_W-1:0]);
  assign sum_tag = res_tag_q;
  assign white_tag = res_white_tag_q;
  assign sum_in = res_valid_q && outstanding_q[sum_tag.ctx] != '0;
  assign white_in = res_white_valid_q && outstanding_q[white_tag.ctx] != '0;

  // Gather of an operation's samples. The context and its list entries are picked first, and the positions are
  // then read from that one bank. A twiddle result takes the array ahead of a leaf, so it also takes the gather.
  smo_idft_tag_t gather_tag;
  logic [CTX_W-1:0] gather_ctx;
  logic [SMO_IDFT_LIST_W-1:0] gather_base;
  smo_cint16_t [SMO_IDFT_VEC-1:0] gather_bank;
  logic [LANES-1:0][SMO_IDFT_POS_W-1:0] gather_pos;
  smo_cint16_t [LANES-1:0] gathered;
  assign gather_tag = smo_idft_tag_t'(tw_res_tag);
  assign gather_ctx = tw_res_valid ? gather_tag.ctx : act_q;
  assign gather_base = tw_res_valid ? gather_tag.base :
      leaf_big ? SMO_IDFT_LIST_W'({quarter_q[0], 3'd0}) : list_q;
  assign gather_bank = vec_data[gather_ctx];
  always_comb begin
    for (int c = 0; c < LANES; c++) begin
      gather_pos[c] = position(gather_ctx, 6'(gather_base + SMO_IDFT_LIST_W'(c)));
      gathered[c]   = gather_bank[gather_pos[c]];
    end
  end

  // Positions of each operation's results, kept until they are written, so that the results need no lookup of
  // their own. A WHITEN's results are written SMO_CMAC_WHITE_LAT + 2 cycles after we choose it and an APPLY's
  // sums SMO_CMAC_SUM_LAT + 2. The sums of the second quarter of a leaf above 8 points go to the entries that
  // the first quarter gathered a cycle before.
  localparam int unsigned POS_LINE = SMO_CMAC_SUM_LAT + 2;
  logic [LANES-1:0][SMO_IDFT_POS_W-1:0] op_pos;
  logic [LANES-1:0][SMO_IDFT_POS_W-1:0] pos_line_q[POS_LINE];
  assign op_pos = leaf_issue && leaf_big && quarter_q == 2'd1 ? pos_line_q[0] : gather_pos;

  always_ff @(posedge clk) begin
    pos_line_q[0] <= op_pos;
    for (int i = 1; i < POS_LINE; i++) begin
      pos_line_q[i] <= pos_line_q[i-1];
    end
  end

  // Operation to the array
  always_comb begin
    smo_idft_tag_t tag;
    op_d = '0;
    tag  = '0;
    if (state_q == S_WLOAD) begin
      op_d.valid = (pass2_q ? plan_q.pass2.reg_leaf[quarter_q] : plan_q.pass1.reg_leaf[quarter_q]) != '0;
      op_d.mode = SMO_CMAC_WLOAD;
      op_d.first = wload_q[2:0] == 3'd0;
      op_d.last = wload_q[2:0] == 3'd7;
      op_d.reg_sel = quarter_q;
      op_d.row_data = smo_idft_weight_column(
        pass2_q ? plan_q.pass2.reg_leaf[quarter_q] : plan_q.pass1.reg_leaf[quarter_q],
        (pass2_q ? plan_q.pass2.reg_leaf[quarter_q] : plan_q.pass1.reg_leaf[quarter_q]) >= 4'd7 ?
              quarter_q : 2'd0,
        wload_q[2:0]
      );
      op_d.col_data[wload_q[2:0]].re = 16'sd1;
    end else if (leaf_issue) begin
      op_d.valid = 1'b1;
      op_d.mode  = SMO_CMAC_APPLY;
      if (leaf_big) begin
        op_d.first = !quarter_q[0];
        op_d.last = quarter_q[0];
        op_d.reg_sel = quarter_q;
        for (int c = 0; c < LANES; c++) begin
          if (5'({quarter_q[0], 3'(c)}) < entry_q[act_q].q) begin
            op_d.col_data[c] = gathered[c];
          end
          if (5'({quarter_q[1], 3'(c)}) < entry_q[act_q].q) begin
            tag.mask[c] = quarter_q[0];
          end
        end
        tag.base = SMO_IDFT_LIST_W'({quarter_q[1], 3'd0});
      end else begin
        op_d.first = 1'b1;
        op_d.last = 1'b1;
        op_d.reg_sel = entry_q[act_q].reg_sel;
        for (int c = 0; c < LANES; c++) begin
          if (4'(c) < entry_q[act_q].width && list_q + SMO_IDFT_LIST_W'(c) < SMO_IDFT_LIST_W'(points)) begin
            op_d.col_data[c] = gathered[c];
            tag.mask[c] = 1'b1;
          end
        end
        tag.base = list_q;
      end
      tag.ctx  = act_q;
      op_d.tag = SMO_CMAC_TAG_W'(tag);
    end else if (tw_res_valid) begin
      op_d.valid = 1'b1;
      op_d.mode  = SMO_CMAC_WHITEN;
      op_d.first = 1'b1;
      op_d.last  = 1'b1;
      for (int c = 0; c < LANES; c++) begin
        if (gather_tag.mask[c]) begin
          op_d.row_data[c] = gathered[c];
          op_d.col_data[c] = tw_res[c];
        end
      end
      op_d.tag = SMO_CMAC_TAG_W'(gather_tag);
    end
  end

  // Only the operation's control fields take the reset. The data fields change every cycle and need the
  // faster flops without one, because they leave the unit in the first fifth of the cycle.
  logic op_valid_q;
  smo_cmac_mode_e op_mode_q;
  logic op_first_q;
  logic op_last_q;
  logic [SMO_CMAC_REG_W-1:0] op_reg_sel_q;
  logic op_gram_shift_q;
  smo_cint16_t [SMO_CMAC_ROWS-1:0] op_row_data_q;
  smo_cint16_t [SMO_CMAC_COLS-1:0] op_col_data_q;
  logic [SMO_CMAC_ROWS-1:0][SMO_CMAC_SHIFT_W-1:0] op_row_shift_q;
  smo_cmac_tag_t op_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
      op_mode_q <= smo_cmac_mode_e'('0);
      op_first_q <= 1'b0;
      op_last_q <= 1'b0;
      op_reg_sel_q <= '0;
      op_gram_shift_q <= 1'b0;
    end else begin
      op_valid_q <= op_d.valid;
      op_mode_q <= op_d.mode;
      op_first_q <= op_d.first;
      op_last_q <= op_d.last;
      op_reg_sel_q <= op_d.reg_sel;
      op_gram_shift_q <= op_d.gram_shift;
    end
  end

  always_ff @(posedge clk) begin
    op_row_data_q <= op_d.row_data;
    op_col_data_q <= op_d.col_data;
    op_row_shift_q <= op_d.row_shift;
    op_tag_q <= op_d.tag;
  end

  always_comb begin
    op_q.valid = op_valid_q;
    op_q.mode = op_mode_q;
    op_q.first = op_first_q;
    op_q.last = op_last_q;
    op_q.reg_sel = op_reg_sel_q;
    op_q.gram_shift = op_gram_shift_q;
    op_q.row_data = op_row_data_q;
    op_q.col_data = op_col_data_q;
    op_q.row_shift = op_row_shift_q;
    op_q.tag = op_tag_q;
  end

  assign idft_seq_op_valid = op_q.valid;
  assign idft_seq_op = op_q;

  // Outstanding results
  logic out_inc;
  logic out_dec_sum;
  logic out_dec_white;
  logic [1:0] landing[CTXS];
  assign out_inc = leaf_issue && (!leaf_big || quarter_q[0]);
  assign out_dec_sum = sum_in;
  assign out_dec_white = white_in;

  // Results written in this cycle, by context, so that a step can end with its last write
  always_comb begin
    for (int k = 0; k < CTXS; k++) begin
      landing[k] = 2'(out_dec_sum && sum_ctx == CTX_W'(k)) + 2'(out_dec_white && white_tag.ctx == CTX_W'(k));
    end
  end

  // A step of a context ends once its issue is over, in the cycle its last result is written, one context a
  // cycle.
  //
  // The twiddle walk of a pass-1 vector whose leaf is followed by a twiddle step does not wait for the leaf's
  // results, because the twiddles do not depend on them. It may start in any cycle after the leaf's last
  // operation, and its requests are counted apart until the leaf ends. The leaf then ends ten cycles after its
  // last operation (the array's eight, our result register and the write), and the walk's first twiddle comes
  // eleven cycles after its start (our register stage, the generator's nine and the WHITEN's read). So the
  // vector that the WHITEN reads is complete, and the context already holds the twiddle step, provided the
  // leaf of the walk's context ends first among the contexts that end together.
  always_comb begin
    logic found;
    found   = 1'b0;
    end_ctx = walk_act_q;
    if (walk_ahead_q && ctx_q[walk_act_q] == CTX_WAIT &&
        outstanding_q[walk_act_q] == OUT_W'(landing[walk_act_q])) begin
      found = 1'b1;
    end
    for (int k = 0; k < CTXS; k++) begin
      if (!found && ctx_q[k] == CTX_WAIT && outstanding_q[k] == OUT_W'(landing[k])) begin
        end_ctx = CTX_W'(k);
        found   = 1'b1;
      end
    end
    end_go = state_q == S_RUN && found;
    ahead_end = end_go && walk_ahead_q && end_ctx == walk_act_q;
    for (int k = 0; k < CTXS; k++) begin
      end_walk[k] = end_go && end_ctx == CTX_W'(k) && !pass2_q && p1_fuse_q && step_q[k] == p1_step_q &&
          !(walk_ahead_q && walk_act_q == CTX_W'(k));
      // A context whose step ends to idle counts as idle in that cycle. What reads its banks next (a store,
      // the samples or a load) does so in a later cycle, when the step's last write is in.
      end_idle[k] = ctx_q[k] == CTX_IDLE || (end_go && end_ctx == CTX_W'(k) &&
          (pass2_q ? exact_q[k] : !(p1_fuse_q && step_q[k] == p1_step_q)));
      ahead_ok[k] = state_q == S_RUN && !pass2_q && p1_fuse_q && ctx_q[k] == CTX_WAIT &&
          kind_q[k] == SMO_IDFT_RUN_LEAF && step_q[k] == p1_step_q && !(end_go && end_ctx == CTX_W'(k)) &&
          !(walk_ahead_q && walk_act_q == CTX_W'(k));
    end
  end

  // The step that a pass-1 vector goes straight on to
  always_comb begin
    fuse_entry = step_entry(1'b0, p1_step_q + 3'd1);
    fuse_kind  = kind_at(1'b0, 1'b0, p1_step_q + 3'd1, fuse_entry.kind);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < CTXS; k++) begin
        outstanding_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < CTXS; k++) begin
        outstanding_q[k] <= outstanding_q[k] + OUT_W'(out_inc && act_q == CTX_W'(k)) +
            OUT_W'(tw_req && walk_act_q == CTX_W'(k) && (!walk_ahead_q || ahead_end)) +
            (ahead_end && walk_act_q == CTX_W'(k) ? ahead_count_q : '0) - OUT_W'(landing[k]);
      end
    end
  end

  // Vector register and time samples
  logic beat_take;
  logic fill_take;
  logic fill_ahead;
  logic fill_early;
  logic [4:0] next_count;
  logic beat_hold;
  assign beat_hold = state_q == S_RUN || state_q == S_STEP_END;
  logic load_take;
  logic fill_open;
  logic tile_or;
  logic beat_own;
  assign beat_take = rd_idft_beat_valid && idft_rd_beat_ready;
  assign beat_own = go_held_q && rd_idft_beat.slot == slot_q;
  assign fill_take = beat_take && beat_own && (state_q == S_FILL || fill_ahead || fill_early) && !failed_q &&
      !rd_idft_beat.err;
  assign load_take = beat_take && beat_own && fill_open && !failed_q && !rd_idft_beat.err;
  assign tile_or = tile_load_q && pass2_q;

  // Scale reads by symbol. A four-bit count can pass the last of the fourteen symbols, which no command
  // reaches, and such a read is held to entry 0, so that no read leaves the arrays and gives x.
  logic [SMO_SYM_W-1:0] scale_sym;
  logic [SMO_SYM_W-1:0] fill_scale_sym;
  assign scale_sym = sym_q < SMO_SYM_W'(SMO_SYMBOLS) ? sym_q : '0;
  assign fill_scale_sym = fill_sym_q < SMO_SYM_W'(SMO_SYMBOLS) ? fill_sym_q : '0;

  logic [5:0] align_shift;
  assign align_shift = m2 == 7'd1 ? 6'd0 : 6'(panel_sigma_q[fill_scale_sym][fill_group_q] - sym_min_q[fill_scale_sym]);

  // A pass-2 beat is taken into a register with its alignment shift, and its two tile words go out in the two
  // cycles after. The row and group move on in the first of them, so that the next beat can come in the
  // second, and the second word keeps its address.
  logic [BEAT_LANES-1:0][31:0] fill_beat_q;
  logic [5:0] fill_align_q;
  logic fill_first_q;
  logic [SMO_IDFT_TILE_ADDR_W-1:0] fill_half_addr_q;

  always_ff @(posedge clk) begin
    if (load_take || fill_take) begin
      fill_beat_q <= rd_idft_beat.data;
    end
    if (load_take) begin
      fill_align_q <= align_shift;
    end
  end

  // Pass-2 word aligned to the symbol's smallest scale. The beat register holds until the second word is out,
  // so each half is aligned in its own cycle.
  smo_cint16_t [LANES-1:0] aligned_word;
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [31:0] part;
      part = fill_half_q ? fill_beat_q[LANES+i] : fill_beat_q[i];
      aligned_word[i].re = smo_idft_align(part[15:0], fill_align_q);
      aligned_word[i].im = smo_idft_align(part[31:16], fill_align_q);
    end
  end

  // Results by lane: the storage position each writes and its value. The exact sums of context k go to
  // sample bank k, which holds the even rows n2 in context 0 and the odd ones in context 1.
  logic [SMO_IDFT_POS_W-1:0] sum_pos[LANES];
  logic [SMO_IDFT_POS_W-1:0] white_pos[LANES];
  smo_cint16_t sum_rounded[LANES];
  smo_idft_x_t sum_out[LANES];
  assign sum_ctx   = sum_tag.ctx;
  assign sum_exact = exact_q[sum_ctx];

  // The shift of a context's exact sums follows its scale a cycle later, which is long before the exact step's
  // first result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < CTXS; k++) begin
        out_shift_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < CTXS; k++) begin
        out_shift_q[k] <= smo_idft_out_shift((SIG_W + 1)'(sigma_q[k]) + (SIG_W + 1)'(27));
      end
    end
  end

  always_comb begin
    for (int r = 0; r < LANES; r++) begin
      sum_pos[r] = pos_line_q[SMO_CMAC_SUM_LAT+1][r];
      white_pos[r] = pos_line_q[SMO_CMAC_WHITE_LAT+1][r];
      sum_rounded[r].re = smo_idft_round(row_sum_q[r].re, res_round_q);
      sum_rounded[r].im = smo_idft_round(row_sum_q[r].im, res_round_q);
      sum_out[r].re = smo_idft_out(row_sum_q[r].re, res_out_q);
      sum_out[r].im = smo_idft_out(row_sum_q[r].im, res_out_q);
    end
  end

  // Results by storage position, decoded once for the four banks. The entries of a step's list are distinct
  // positions, so each position is hit by one lane of each kind at most.
  logic [SMO_IDFT_VEC-1:0] sum_hit;
  logic [SMO_IDFT_VEC-1:0] white_hit;
  smo_cint16_t [SMO_IDFT_VEC-1:0] sum_word;
  smo_cint16_t [SMO_IDFT_VEC-1:0] white_word;
  always_comb begin
    sum_hit = '0;
    white_hit = '0;
    sum_word = '0;
    white_word = '0;
    for (int p = 0; p < SMO_IDFT_VEC; p++) begin
      for (int r = 0; r < LANES; r++) begin
        if (sum_tag.mask[r] && sum_pos[r] == SMO_IDFT_POS_W'(p)) begin
          sum_hit[p]  = 1'b1;
          sum_word[p] = sum_word[p] | sum_rounded[r];
        end
        if (white_tag.mask[r] && white_pos[r] == SMO_IDFT_POS_W'(p)) begin
          white_hit[p]  = 1'b1;
          white_word[p] = white_word[p] | white_q[r];
        end
      end
    end
  end

  // Vector banks, one array per context to keep every inferred memory within the synthesis limit of 4,096
  // bits. Each takes the results of its own context and the tile words it loads. The words are read through
  // vec_data.
  for (genvar k = 0; k < CTXS; k++) begin : g_vec
    smo_cint16_t data_q[SMO_IDFT_VEC];
    logic sum_write;
    logic white_write;
    logic tile_write;
    assign sum_write   = sum_in && !sum_exact && sum_ctx == CTX_W'(k);
    assign white_write = white_in && white_tag.ctx == CTX_W'(k);
    assign tile_write  = tile_load_q && tile_bank_q == CTX_W'(k);

    always_ff @(posedge clk) begin
      for (int p = 0; p < SMO_IDFT_VEC; p++) begin
        if (white_write && white_hit[p]) begin
          data_q[p] <= white_word[p];
        end else if (sum_write && sum_hit[p]) begin
          data_q[p] <= sum_word[p];
        end else if (tile_write && tile_word_q == 3'(p >> 3)) begin
          data_q[p] <= tile_load_data[p%LANES];
        end
      end
    end

    for (genvar p = 0; p < SMO_IDFT_VEC; p++) begin : g_word
      assign vec_data[k][p] = data_q[p];
    end
  end

  // Magnitudes of what each step writes, for the shift of the next, by context. The rounded sums are taken a
  // cycle after their writes, and the words of a pass-2 row a cycle after they load.
  logic [SMO_IDFT_MAG_W-1:0] or_in[CTXS];
  logic [SMO_IDFT_MAG_W-1:0] beat_or_q;
  logic [LANES-1:0] fold_mask_q;
  smo_cint16_t [LANES-1:0] fold_rounded_q;
  logic [SMO_IDFT_MAG_W-1:0] tile_or_ctx[CTXS];
  logic [SMO_IDFT_MAG_W-1:0] white_or;
  logic [SMO_IDFT_MAG_W-1:0] tile_or_word;
  logic tile_or_on_q;
  logic [CTX_W-1:0] tile_or_bank_q;
  logic [LANES-1:0] tile_or_lanes_q;
  smo_word8_t tile_or_data_q;

  always_comb begin
    white_or = '0;
    for (int r = 0; r < LANES; r++) begin
      if (white_tag.mask[r]) begin
        white_or = white_or | smo_idft_mag(white_q[r]);
      end
    end
    // A pass-2 vector is a block of its own, so its shift comes from its words as they load
    tile_or_word = '0;
    for (int i = 0; i < LANES; i++) begin
      if (tile_or_lanes_q[i]) begin
        tile_or_word = tile_or_word | smo_idft_mag(tile_or_data_q[i]);
      end
    end
    for (int k = 0; k < CTXS; k++) begin
      tile_or_ctx[k] = tile_or_on_q && tile_or_bank_q == CTX_W'(k) ? tile_or_word : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_sum_ctx_q <= '0;
      fold_mask_q <= '0;
    end else begin
      fold_sum_ctx_q <= sum_ctx;
      // The shift after a pass-1 leaf followed by its twiddle comes from the twiddle's results alone
      fold_mask_q <= sum_in && !sum_exact && (pass2_q || !p1_fuse_q) ? sum_tag.mask : '0;
    end
  end

  // The tile's read data arrive late in the cycle, so a loaded word is registered as it is and its magnitudes
  // are taken in the cycle after, which is when they join the context's OR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_or_on_q <= 1'b0;
    end else begin
      tile_or_on_q <= tile_or;
    end
  end

  always_ff @(posedge clk) begin
    tile_or_bank_q <= tile_bank_q;
    tile_or_data_q <= tile_idft_rd_data;
    for (int i = 0; i < LANES; i++) begin
      tile_or_lanes_q[i] <= 7'({tile_word_q, 3'(i)}) < m1;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < LANES; r++) begin
      fold_rounded_q[r] <= sum_rounded[r];
    end
  end

  always_comb begin
    for (int k = 0; k < CTXS; k++) begin
      or_in[k] = '0;
    end
    for (int r = 0; r < LANES; r++) begin
      if (fold_mask_q[r]) begin
        or_in[fold_sum_ctx_q] = or_in[fold_sum_ctx_q] | smo_idft_mag(fold_rounded_q[r]);
      end
    end
    if (white_in) begin
      or_in[white_tag.ctx] = or_in[white_tag.ctx] | white_or;
    end
    if (!beat_hold) begin
      or_in[0] = or_in[0] | beat_or_q;
    end
  end

  // Magnitudes of a pass-1 beat join the panel's two cycles after the beat, at least fourteen cycles before the
  // panel's first step takes them. The beat's own handshake is applied a cycle late, because the beat's slot
  // comes late in the cycle. Those of the next panel's early beats are held until that panel starts.
  // The beat's magnitudes are taken from the beat register, which holds a pass-1 beat for the cycle after it
  // too, because the beat itself arrives late in the cycle
  logic [SMO_IDFT_MAG_W-1:0] beat_or;
  logic beat_in_q;
  logic [BEAT_LANES-1:0] beat_lanes_q;
  logic [4:0] beat_count;
  assign beat_count = fill_early ? next_count : count_q;
  always_comb begin
    beat_or = '0;
    for (int c = 0; c < BEAT_LANES; c++) begin
      if (beat_lanes_q[c]) begin
        beat_or = beat_or | smo_idft_mag(fill_beat_q[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < BEAT_LANES; c++) begin
      beat_lanes_q[c] <= 5'(c) < beat_count;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_in_q <= 1'b0;
      beat_or_q <= '0;
    end else begin
      beat_in_q <= fill_take;
      beat_or_q <= (beat_hold ? beat_or_q : '0) | (beat_in_q ? beat_or : '0);
    end
  end

  // Turn register: eight rows of a panel in, sixteen vector words out, and back for the drain. The drain
  // alternates its two banks, reading the next sixteen words while the rows before go out, and runs beside
  // the fill of the next panel. The fill alternates its own two banks, taking the next eight rows while the
  // rows before are written to the tile buffers. A fill bank holds whole beats and a drain bank whole tile
  // words, so each bank takes one write a cycle.
  for (genvar b = 0; b < 2; b++) begin : g_turn
    logic [BEAT_LANES-1:0][31:0] fill_q[LANES];
    smo_word8_t drain_q[SMO_IDFT_PANEL];

    always_ff @(posedge clk) begin
      if (fill_take && beat_q[3] == 1'(b)) begin
        fill_q[beat_q[2:0]] <= rd_idft_beat.data;
      end
      if (drain_rd_q && drain_rd_word_q[0] == 1'(b)) begin
        drain_q[tile_col_q] <= 5'(tile_col_q) < drain_count_q ? tile_idft_rd_data : '0;
      end
    end

    always_comb begin
      for (int i = 0; i < LANES; i++) begin
        turn_fill_rd[b][i] = fill_q[i][col_q[3:0]];
      end
      for (int c = 0; c < BEAT_LANES; c++) begin
        turn_drain_rd[b][c] = drain_q[c][drain_beat_q];
      end
    end
  end

  // Tile engine. A swap stores the pair that is done and loads the next into the same banks, one vector after
  // the other and word by word, which is safe because each word is stored before its new value arrives.
  logic eng_stores;
  logic eng_loads;
  logic [CTX_W-1:0] eng_bank;
  logic eng_read;
  logic eng_write;
  assign eng_stores = eng_store_q && (!eng_half_q || eng_store_two_q);
  assign eng_loads  = eng_load_q && (!eng_half_q || eng_load_two_q);
  assign eng_bank   = {eng_slot_q, eng_half_q};
  assign eng_read   = state_q == S_RUN && eng_on_q && eng_loads && !eng_pre_q && word_q < vec_words;
  assign eng_write  = state_q == S_RUN && !pass2_q && eng_on_q && eng_stores && word_q < vec_words;

  // The UE's twiddle gives eight consecutive n2 of a vector a cycle, which is one tile word in output order,
  // so each result goes straight to the tile buffers. No swap stores in that step but the one pair left from
  // the step before, which goes out beside the step's first load, before any twiddle result.
  logic ue_store;
  logic [3:0] ue_store_vec;
  assign ue_store = white_in && !pass2_q && kind_q[white_tag.ctx] == SMO_IDFT_RUN_UE;
  assign ue_store_vec = 4'(pslot_vec_q[white_tag.ctx[1]] + 5'(white_tag.ctx[0]));

  // A word read in full goes out once the rows before it are out. The next word's first read goes with that
  // hand-over, into the bank whose rows have just gone out, so that a word takes sixteen cycles.
  assign drain_hand = ((drain_rd_q && tile_col_q == 4'd15) || drain_held_q) && !drain_on_q;
  assign drain_next = drain_hand && {drain_rd_word_q[2:0], 3'd0} + 7'd8 < m2;
  assign drain_read = drain_rd_on_q && (!drain_col_q[4] || drain_next);
  assign drain_rd_word = drain_next ? drain_rd_word_q + 4'd1 : drain_rd_word_q;
  assign drain_rd_col = drain_next ? 5'd0 : drain_col_q;
  assign drain_busy = drain_rd_on_q || drain_on_q;

  logic turn_go;
  logic turn_copy;
  assign fill_ahead = state_q == S_TURN && beat_q < m2 && beat_q[6:3] == turn_grp_q + 4'd1;

  // The fill banks are free while a pass-1 panel runs, so the first two banks of the next pass-1 panel come in
  // during its last step, and that panel turns as soon as it starts
  logic p1_more;
  assign p1_more = 3'(group_q) + 3'd1 < groups || sym_q != cmd_q.n_symbols - 1'b1;
  assign next_count = panel_count(3'(group_q) + 3'd1 < groups ? group_q + 2'd1 : 2'd0, m1);
  assign fill_early = (state_q == S_RUN || state_q == S_STEP_END) && !pass2_q && p1_last_q && p1_more &&
      beat_q < 7'd16 && beat_q < m2;
  // A word of the next panel is written only once the drain has read the word there, in this cycle at the
  // latest, because the write lands a cycle after it is chosen
  assign turn_go = state_q == S_TURN && (!drain_rd_on_q || drain_rd_word > turn_grp_q ||
      (drain_rd_word == turn_grp_q && {1'b0, col_q[3:0]} < drain_rd_col + 5'(drain_read)));

  // The words of the panel's first four vectors also go into the four vector banks as they are written, so
  // that both pair slots start the first step loaded. The word is taken from the write register.
  assign turn_copy = turn_go && col_q[3:2] == 2'd0;
  assign tile_load_data = tile_copy_q ? idft_tile_wr_data : tile_idft_rd_data;

  // The tile write goes out of a register, so that no path runs from our inputs to the tile's write port. A
  // word then lands a cycle later than we choose it, and the checker asserts that it is not read in that cycle.
  logic tile_wr_en;
  logic [SMO_IDFT_TILE_ADDR_W-1:0] tile_wr_addr;
  smo_word8_t tile_wr_data;

  always_comb begin
    idft_tile_rd_en = 1'b0;
    idft_tile_rd_addr = '0;
    tile_wr_en = 1'b0;
    tile_wr_addr = '0;
    tile_wr_data = '0;
    case (state_q)
      S_RUN: begin
        // Pass 1 loads and stores pairs of vectors here while the other pair runs
        idft_tile_rd_en = eng_read;
        idft_tile_rd_addr = {1'b0, 4'(eng_load_vec_q + 5'(eng_half_q)), word_q[2:0]};
        tile_wr_en = eng_write || ue_store;
        tile_wr_addr = {1'b0, 4'(eng_store_vec_q + 5'(eng_half_q)), word_q[2:0]};
        for (int i = 0; i < LANES; i++) begin
          tile_wr_data[i] = vec_data[eng_bank][{word_q[2:0], 3'(i)}];
        end
        if (ue_store) begin
          tile_wr_addr = {1'b0, ue_store_vec, white_tag.base[5:3]};
          tile_wr_data = white_q;
        end
      end
      S_TURN: begin
        tile_wr_en   = turn_go;
        tile_wr_addr = {1'b0, col_q[3:0], turn_grp_q[2:0]};
        for (int i = 0; i < LANES; i++) begin
          tile_wr_data[i] = turn_fill_rd[turn_grp_q[0]][i];
        end
      end
      default: ;
    endcase

    // The drain of a panel reads while the next panel fills, which writes only
    if (drain_read) begin
      idft_tile_rd_en   = 1'b1;
      idft_tile_rd_addr = {1'b0, drain_rd_col[3:0], drain_rd_word[2:0]};
    end

    // Pass 2 writes no word in its run, so the next panel fills beside it
    if (fill_first_q || fill_half_q) begin
      tile_wr_en   = 1'b1;
      tile_wr_addr = fill_half_q ? fill_half_addr_q : {1'b0, fill_row_q[3:0], fill_group_q, 1'b0};
      for (int i = 0; i < LANES; i++) begin
        tile_wr_data[i] = aligned_word[i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idft_tile_wr_en   <= 1'b0;
      idft_tile_wr_addr <= '0;
    end else begin
      idft_tile_wr_en   <= tile_wr_en;
      idft_tile_wr_addr <= tile_wr_addr;
    end
  end

  always_ff @(posedge clk) begin
    idft_tile_wr_data <= tile_wr_data;
  end

  // Write beats of the intermediate area. The rows of a drain group are consecutive beats, which go out as
  // one burst, or two where they cross 4 KiB.
  logic [6:0] drain_rows;
  logic [6:0] drain_left;
  logic [6:0] drain_room;
  logic [6:0] drain_len;
  logic drain_first;
  assign drain_rows  = m2 - {drain_word_q, 3'd0} > 7'd8 ? 7'd8 : m2 - {drain_word_q, 3'd0};
  assign drain_left  = drain_rows - 7'(drain_beat_q);
  assign drain_room  = 7'd64 - 7'(wr_addr_q[11:6]);
  assign drain_len   = (drain_left > drain_room ? drain_room : drain_left) - 7'd1;
  assign drain_first = burst_left_q == '0;

  always_comb begin
    wr_beat = '0;
    wr_beat.slot = slot_q;
    wr_beat.first = drain_first;
    wr_beat.last = drain_first ? drain_len == '0 : burst_left_q == 4'd1;
    wr_beat.addr = wr_addr_q;
    wr_beat.len = drain_first ? SMO_AXI_LEN_W'(drain_len) : '0;
    for (int c = 0; c < BEAT_LANES; c++) begin
      wr_beat.data[32*c+:32] = turn_drain_rd[drain_word_q[0]][c];
    end
  end

  // Reads
  logic [SMO_TP_ACK_W-1:0] acked;
  assign acked = wr_idft_ack_beats[slot_q];
  logic rd_start;
  logic rd_fence_ok;
  logic rd_sym_next;
  logic rd_close;
  logic rd_busy;
  logic rd_stop;
  smo_addr_t rd_base;
  assign rd_stop = beat_take && beat_own && rd_idft_beat.err;

  smo_idft_rd u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (rd_start),
      .pass2            (pass2_q),
      .base             (rd_base),
      .chain            (plan_q.pass1_used),
      .chain_base       (mid_base_q),
      .fence_ok         (rd_fence_ok),
      .sym_next         (rd_sym_next),
      .symbols          (cmd_q.n_symbols),
      .half_beats       (size_q.half_beats),
      .m2               (size_q.m2),
      .groups           (size_q.groups),
      .slot             (slot_q),
      .beat_taken       (beat_take && beat_own),
      .stop             (rd_stop),
      .close            (rd_close),
      .busy             (rd_busy),
      .idft_rd_req_valid(idft_rd_req_valid),
      .rd_idft_req_ready(rd_idft_req_ready),
      .idft_rd_req      (idft_rd_req)
  );

  // The walk of pass 1 goes on into pass 2, whose reads of a symbol wait for the write responses of that
  // symbol's intermediate beats. A lone pass 2 starts its own walk.
  assign rd_start = (state_q == S_WWAIT && wload_q == 4'(SMO_IDFT_WLOAD_WAIT) && !pass2_q) ||
      (state_q == S_P2_START && !plan_q.pass1_used);
  assign rd_base = cmd_q.area;
  assign rd_fence_ok = fence_ok_q;

  // The fence is a register, taken against the mark of the next cycle, so that no request depends on the
  // response count within a cycle. Each mark the next cycle can bring is compared with the count, and the
  // events only pick the result.
  logic [SMO_TP_ACK_W-1:0] fence_mark_next;
  logic [SMO_TP_ACK_W-1:0] mark_start;
  logic [SMO_TP_ACK_W-1:0] mark_symbol;
  logic fence_start;
  logic fence_ok_next;
  assign fence_start = rd_start && !pass2_q;
  assign mark_start  = sent_q + SMO_TP_ACK_W'(size_q.half_beats);
  assign mark_symbol = fence_mark_q + SMO_TP_ACK_W'(size_q.half_beats);
  function automatic logic reached(input logic [SMO_TP_ACK_W-1:0] count,
                                   input logic [SMO_TP_ACK_W-1:0] mark);
    return $signed(count - mark) >= 0;
  endfunction

  always_comb begin
    fence_mark_next = fence_mark_q;
    fence_ok_next   = reached(acked, fence_mark_q);
    if (fence_start) begin
      fence_mark_next = mark_start;
      fence_ok_next   = reached(acked, mark_start);
    end else if (rd_sym_next) begin
      fence_mark_next = mark_symbol;
      fence_ok_next   = reached(acked, mark_symbol);
    end
  end
  logic quiet;
  assign quiet = outstanding_q[0] == '0 && outstanding_q[1] == '0 && outstanding_q[2] == '0 &&
      outstanding_q[3] == '0 && !op_q.valid && !emit_on_q && !drain_busy && !idft_seq_sample_valid &&
      !idft_wr_beat_valid && !fill_first_q && !fill_half_q;
  assign rd_close = state_q == S_FINISH && cmd_q.last && quiet && !rd_busy;

  // A row of the next panel fills only into words whose row of the running panel has been loaded
  logic [4:0] loaded_rows;
  logic fill_free;
  assign loaded_rows = eng_on_q && eng_load_q ? eng_load_vec_q : next_vec_q;
  assign fill_free = state_q != S_RUN || fill_row_q >= panel_rows_q || fill_row_q < loaded_rows;
  assign fill_open = fill_on_q && !fill_first_q && fill_free && (state_q == S_P2_FILL || (state_q == S_RUN && pass2_q));
  assign idft_rd_beat_ready = state_q == S_FILL || fill_ahead || fill_early || fill_open || failed_q || !beat_own;

  // Samples: a lone pass 2 gives one run a symbol, and otherwise every n1 gives a run over the rows of a group
  logic [SMO_IDFT_POS_W-1:0] emit_entry;
  logic [SMO_IDFT_POS_W-1:0] emit_entry_next;
  logic emit_two;
  assign emit_entry = smo_idft_output_entry(plan_q.pass2.plan, 6'(emit_n1_q));
  assign emit_entry_next = smo_idft_output_entry(plan_q.pass2.plan, 6'(emit_n1_q + 7'd1));

  // A sample bank holds the exact results of a row by list entry of the last step, not by storage position.
  // The lanes of an operation are consecutive entries, so entry e sits in column e mod 8 and each column takes
  // at most one lane, rotated into place and decoded once for all the banks.
  logic [SMO_IDFT_VEC-1:0] x_wr_entry;
  smo_idft_x_t [LANES-1:0] x_wr_data;
  always_comb begin
    for (int c = 0; c < LANES; c++) begin
      logic [2:0] lane;
      logic [2:0] row;
      lane = 3'(c) - sum_tag.base[2:0];
      row = sum_tag.base[5:3] + 3'(3'(c) < sum_tag.base[2:0]);
      x_wr_data[c] = sum_out[lane];
      for (int w = 0; w < LANES; w++) begin
        x_wr_entry[8*w+c] = sum_tag.mask[lane] && row == 3'(w);
      end
    end
  end

  // Emit reads: lane 0 from an even bank at emit_entry, lane 1 from the odd bank beside it. A group starts at a
  // bank that is a multiple of four, so each pair of rows sits in one pair of banks. A lone pass 2 gives one
  // row a group, which is written into both banks of its pair, so that lane 1 can read the next sample there.
  logic [SMO_IDFT_VEC-1:0] emit_even_sel;
  logic [SMO_IDFT_VEC-1:0] emit_odd_sel;
  logic [X_BANK_W-1:0] emit_row_bank;
  assign emit_row_bank = ring(emit_bank_q, 4'(emit_i_q));
  always_comb begin
    for (int p = 0; p < SMO_IDFT_VEC; p++) begin
      emit_even_sel[p] = emit_entry == SMO_IDFT_POS_W'(p);
      emit_odd_sel[p]  = (emit_kind_q == EMIT_RUN ? emit_entry_next : emit_entry) == SMO_IDFT_POS_W'(p);
    end
  end

  // Sample banks, the ring of exact results. Each bank has one write port of an operation's results.
  for (genvar b = 0; b < X_BANKS; b++) begin : g_x
    smo_idft_x_t [SMO_IDFT_VEC-1:0] sample_q;
    logic write;
    logic [SMO_IDFT_VEC-1:0] sel;
    assign write = sum_in && sum_exact && (bank_q[sum_ctx] == X_BANK_W'(b) ||
        (b % 2 == 1 && m2 == 7'd1 && bank_q[sum_ctx] == X_BANK_W'(b - 1)));
    assign sel = b % 2 == 0 ? emit_even_sel : emit_odd_sel;

    always_ff @(posedge clk) begin
      for (int p = 0; p < SMO_IDFT_VEC; p++) begin
        if (write && x_wr_entry[p]) begin
          sample_q[p] <= x_wr_data[p%LANES];
        end
      end
    end

    always_comb begin
      x_rd[b] = '0;
      for (int p = 0; p < SMO_IDFT_VEC; p++) begin
        x_rd[b] = x_rd[b] | (sel[p] ? sample_q[p] : '0);
      end
    end
  end
  assign emit_two = emit_kind_q == EMIT_RUN || 4'(emit_i_q) + 4'd1 < emit_rows_q;

  // Samples and intermediate beats leave through register slices, because their readies come late in the
  // cycle and their data is due early in it. A slice holds copies, so the banks behind it are free once an
  // item is in.
  smo_skid #(
      .WIDTH($bits(smo_dm_in_t))
  ) u_sample_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit_on_q),
      .in_ready (sample_ready),
      .in_data  (sample),
      .out_valid(idft_seq_sample_valid),
      .out_ready(seq_idft_sample_ready),
      .out_data (idft_seq_sample)
  );

  smo_skid #(
      .WIDTH($bits(smo_grid_beat_t))
  ) u_beat_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drain_on_q),
      .in_ready (wr_beat_ready),
      .in_data  (wr_beat),
      .out_valid(idft_wr_beat_valid),
      .out_ready(wr_idft_beat_ready),
      .out_data (idft_wr_beat)
  );

  always_comb begin
    sample = '0;
    sample.tp_sample = 1'b1;
    sample.tp_bpsk = cmd_q.bpsk;
    sample.tp_odd = emit_n_q[0];
    sample.tp_run_first = emit_kind_q == EMIT_RUN ? emit_n1_q == '0 : emit_i_q == '0;
    sample.tp_run_last = emit_kind_q == EMIT_RUN ? emit_n1_q + 7'd2 >= m1 :
        4'(emit_i_q) + 4'd2 >= emit_rows_q;
    sample.tp_addr = emit_addr_q;
    sample.slot = slot_q;
    sample.data_symbol = emit_sym_q;
    for (int l = 0; l < 2; l++) begin
      sample.lane[l].report_idx = cmd_q.report_idx;
      sample.lane[l].mod = cmd_q.mod;
      sample.lane[l].beta = scal_q.beta;
    end
    sample.lane[0].valid = 1'b1;
    sample.lane[1].valid = emit_two;
    for (int b = 0; b < X_BANKS; b += 2) begin
      if (emit_row_bank == X_BANK_W'(b)) begin
        sample.lane[0].x_re = x_rd[b].re;
        sample.lane[0].x_im = x_rd[b].im;
        if (emit_two) begin
          sample.lane[1].x_re = x_rd[b+1].re;
          sample.lane[1].x_im = x_rd[b+1].im;
        end
      end
    end
  end

  // The array is ours from the first cycle that smo_seq gives us its ready, and it stays so until done, so we
  // start on the registered ready
  logic op_ready_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_ready_q <= 1'b0;
    end else begin
      op_ready_q <= seq_idft_op_ready;
    end
  end

  // Handshakes taken by the control
  assign idft_seq_go_ready = state_q == S_IDLE && !go_held_q;
  // Scalars of the running job go with its commands, or are dropped once the job is cancelled. A scalar that
  // carries the tag of the last job of its slot while that job is not running here is a late one, which is
  // dropped at once, because the next job of the slot carries the other tag. Any other scalar belongs to a job
  // that has not started yet and waits for it.
  logic scal_own;
  logic scal_late;
  logic scal_drop;
  // Both are looked up by the scalar's slot and tag in tables made from our registers, because the scalar
  // comes late and the readies are due early
  logic [SMO_SLOTS-1:0][1:0] scal_own_table;
  logic [SMO_SLOTS-1:0][1:0] scal_late_table;
  always_comb begin
    for (int slot = 0; slot < SMO_SLOTS; slot++) begin
      for (int tag = 0; tag < 2; tag++) begin
        scal_own_table[slot][tag] = go_held_q && smo_slot_t'(slot) == slot_q && 1'(tag) == job_tag_q[slot_q];
        scal_late_table[slot][tag] = !scal_own_table[slot][tag] && 1'(tag) == job_tag_q[slot];
      end
    end
  end
  assign scal_own = scal_own_table[sinr_idft_scal.slot][sinr_idft_scal.job_tag];
  assign scal_late = scal_late_table[sinr_idft_scal.slot][sinr_idft_scal.job_tag];
  assign scal_drop = sinr_idft_scal_valid && (scal_late || (scal_own && cancel_q));
  assign idft_jobq_cmd_ready = state_q == S_CMD && (cancel_q || (sinr_idft_scal_valid && scal_own));
  assign idft_sinr_scal_ready = (state_q == S_CMD && !cancel_q && jobq_idft_cmd_valid && scal_own) ||
      scal_drop;
  assign idft_seq_done_valid = state_q == S_DONE && !rd_busy;
  assign idft_seq_done = slot_q;
  // A job cancelled at its go never asks for the array, because smo_seq may still hold one of its PRBs. After a
  // failed read we keep the array until done, because smo_seq takes it back when busy falls and the issued
  // operations of the running panel would then never finish. Busy is due early in the cycle, so it is a
  // register of its own, set from the next values of the three flags as the control below sets them.
  logic go_held_next;
  logic cancel_next;
  logic failed_next;
  logic busy_q;
  always_comb begin
    go_held_next = go_held_q;
    cancel_next  = cancel_q;
    failed_next  = failed_q;
    if (beat_take && beat_own && rd_idft_beat.err) begin
      failed_next = 1'b1;
      cancel_next = 1'b1;
    end
    if (state_q == S_IDLE) begin
      failed_next = 1'b0;
      if (seq_idft_go_valid && idft_seq_go_ready) begin
        go_held_next = 1'b1;
        cancel_next  = seq_idft_go.cancel;
      end
    end
    if (state_q == S_DONE && idft_seq_done_valid && seq_idft_done_ready) begin
      go_held_next = 1'b0;
      cancel_next  = 1'b0;
    end
  end

  // The busy flag is due at smo_seq early in the cycle, so it leaves a flop without an asynchronous clear,
  // which is faster. It is clear from the first edge of the reset on, because the flags it follows are.
  always_ff @(posedge clk) begin
    busy_q <= go_held_next && (!cancel_next || failed_next);
  end

  assign idft_seq_busy = busy_q;
  assign idft_tile_own = own_q;

  // Control

  function automatic smo_idft_step_t step_entry(input logic pass2, input logic [2:0] step);
    return smo_idft_step(cmd_q.size, pass2, step);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      go_held_q <= 1'b0;
      job_tag_q <= '0;
      cancel_q <= 1'b0;
      failed_q <= 1'b0;
      slot_q <= '0;
      cmd_q <= '0;
      scal_q <= '0;
      size_q <= '0;
      plan_q <= '0;
      qm_q <= '0;
      sent_q <= '0;
      fence_mark_q <= '0;
      fence_ok_q <= 1'b0;
      setup_count_q <= '0;
      mid_base_q <= '0;
      wr_addr_q <= '0;
      llr_sym_q <= '0;
      llr_m_q <= '0;
      llr_m2_q <= '0;
      pass2_q <= 1'b0;
      sym_q <= '0;
      group_q <= '0;
      count_q <= '0;
      beat_q <= '0;
      word_q <= '0;
      col_q <= '0;
      turn_grp_q <= '0;
      wload_q <= '0;
      for (int k = 0; k < CTXS; k++) begin
        ue_j_q[k] <= '0;
        ue_a_q[k] <= '0;
        bank_q[k] <= '0;
        ctx_late_q[k] <= 1'b0;
        ctx_group_q[k] <= '0;
        step_q[k] <= '0;
        pre_q[k] <= 1'b0;
        kind_q[k] <= SMO_IDFT_RUN_LEAF;
        entry_q[k] <= '0;
        exact_q[k] <= 1'b0;
        shift_q[k] <= '0;
        shift_or_q[k] <= '0;
        shift_guard_q[k] <= '0;
        shift_load_q[k] <= 1'b0;
        shift_set_q[k] <= 1'b0;
        sigma_q[k] <= '0;
        or_next_q[k] <= '0;
        ctx_q[k] <= CTX_IDLE;
      end
      act_q <= '0;
      tile_bank_q <= '0;
      for (int k = 0; k < 2; k++) begin
        pslot_q[k] <= SLOT_EMPTY;
        pslot_vec_q[k] <= '0;
        pslot_two_q[k] <= 1'b0;
        pslot_out_q[k] <= 1'b0;
      end
      eng_on_q <= 1'b0;
      eng_slot_q <= 1'b0;
      eng_half_q <= 1'b0;
      eng_next_q <= 1'b0;
      eng_load_q <= 1'b0;
      eng_store_q <= 1'b0;
      eng_load_vec_q <= '0;
      eng_store_vec_q <= '0;
      eng_load_two_q <= 1'b0;
      eng_store_two_q <= 1'b0;
      eng_pre_q <= 1'b0;
      p1_pre_q <= 1'b0;
      next_vec_q <= '0;
      done_vec_q <= '0;

      ue_cur_j_q <= '0;
      ue_cur_a_q <= '0;
      issue_on_q <= 1'b0;
      p1_last_q <= 1'b0;
      p1_fuse_q <= 1'b0;
      p1_step_q <= '0;
      p1_entry_q <= '0;
      p1_kind_q <= SMO_IDFT_RUN_LEAF;
      p1_shift_q <= '0;
      p1_shift_load_q <= 1'b0;
      own_q <= 1'b0;
      burst_left_q <= '0;
      drain_on_q <= 1'b0;
      drain_held_q <= 1'b0;
      drain_word_q <= '0;
      drain_beat_q <= '0;
      drain_rd_on_q <= 1'b0;
      drain_rd_q <= 1'b0;
      drain_rd_word_q <= '0;
      drain_col_q <= '0;
      drain_count_q <= '0;
      list_q <= '0;
      quarter_q <= '0;
      issue_done_q <= 1'b0;
      tile_load_q <= 1'b0;
      tile_copy_q <= 1'b0;
      tile_word_q <= '0;
      tile_col_q <= '0;
      walk_on_q <= 1'b0;
      walk_done_q <= 1'b0;
      walk_ahead_q <= 1'b0;
      ahead_count_q <= '0;
      walk_act_q <= '0;
      walk_list_q <= '0;
      walk_left_q <= '0;
      walk_nf_q <= '0;
      walk_step_q <= '0;
      vec_j_q <= '0;
      vec_a_q <= '0;
      panel_row_q <= '0;
      panel_rows_q <= '0;
      fill_on_q <= 1'b0;
      fill_ready_q <= 1'b0;
      fill_half_q <= 1'b0;
      fill_first_q <= 1'b0;
      fill_half_addr_q <= '0;
      fill_sym_q <= '0;
      fill_rows_q <= '0;
      fill_row_q <= '0;
      fill_group_q <= '0;
      emit_on_q <= 1'b0;
      emit_sym_q <= '0;
      emit_kind_q <= EMIT_RUN;
      emit_n1_q <= '0;
      emit_n_q <= '0;
      emit_addr_q <= '0;
      emit_i_q <= '0;
      emit_rows_q <= '0;
      emit_run_n_q <= '0;
      emit_run_addr_q <= '0;

      coll_vec_q <= '0;
      coll_bank_q <= '0;
      emit_bank_q <= '0;
      coll_done_q <= '0;
      coll_n_q <= '0;
      coll_addr_q <= '0;
      coll_span_q <= '0;
      for (int s = 0; s < SMO_SYMBOLS; s++) begin
        sym_min_q[s] <= '0;
        for (int g = 0; g < SMO_IDFT_GROUPS; g++) begin
          panel_sigma_q[s][g] <= '0;
        end
      end
    end else begin
      // In the cycle after a step begins, what joins belongs to the step before (its last rounded sum) or to
      // the row's load (its last word), so it goes to the new step's shift and not to the step's own
      // magnitudes
      for (int k = 0; k < CTXS; k++) begin
        or_next_q[k] <= or_next_q[k] | (shift_load_q[k] ? '0 : or_in[k] | tile_or_ctx[k]);
      end

      // Shifts of the steps begun two cycles ago
      for (int k = 0; k < CTXS; k++) begin
        shift_load_q[k] <= 1'b0;
        shift_set_q[k]  <= shift_load_q[k];
        if (shift_load_q[k]) begin
          shift_or_q[k] <= shift_or_q[k] | or_in[k] | tile_or_ctx[k];
        end
        if (shift_set_q[k]) begin
          shift_q[k] <= smo_idft_bits(shift_or_q[k]) + 5'(shift_guard_q[k]);
        end
      end
      p1_shift_load_q <= 1'b0;
      if (p1_shift_load_q) begin
        p1_shift_q <= smo_idft_bits(shift_or_q[0]) + 5'(shift_guard_q[0]);
      end

      // A failed read stops every later read
      if (beat_take && beat_own && rd_idft_beat.err) begin
        failed_q <= 1'b1;
        cancel_q <= 1'b1;
      end

      // Drain: a word read in full goes out once the rows before it are out, and the next word is read
      // meanwhile
      drain_rd_q <= drain_read;
      if (drain_read) begin
        drain_col_q <= drain_rd_col + 5'd1;
      end
      if ((drain_rd_q && tile_col_q == 4'd15) || drain_held_q) begin
        drain_held_q <= drain_on_q;
      end
      if (drain_hand) begin
        drain_on_q <= 1'b1;
        drain_word_q <= drain_rd_word_q;
        drain_beat_q <= '0;
        drain_rd_word_q <= drain_rd_word_q + 4'd1;
        if (!drain_next) begin
          drain_rd_on_q <= 1'b0;
        end
      end

      fence_mark_q <= fence_mark_next;
      fence_ok_q   <= fence_ok_next;

      // Intermediate beats of the drain
      if (drain_on_q && wr_beat_ready) begin
        burst_left_q <= drain_first ? 4'(drain_len) : burst_left_q - 4'd1;
        sent_q <= sent_q + 1'b1;
        wr_addr_q <= wr_addr_q + smo_addr_t'(SMO_BEAT_BYTES);
        drain_beat_q <= drain_beat_q + 3'd1;
        if (drain_beat_q == 3'd7 || {drain_word_q[2:0], drain_beat_q} == 6'(m2 - 7'd1)) begin
          drain_on_q <= 1'b0;
        end
      end

      if (fill_take) begin
        beat_q <= beat_q + 7'd1;
      end

      // Pass-2 fill, two tile words a beat
      fill_first_q <= load_take;
      fill_half_q  <= fill_first_q;
      if (fill_first_q) begin
        fill_half_addr_q <= {1'b0, fill_row_q[3:0], fill_group_q, 1'b1};
        if (fill_row_q + 5'd1 < fill_rows_q) begin
          fill_row_q <= fill_row_q + 5'd1;
        end else begin
          fill_row_q   <= '0;
          fill_group_q <= fill_group_q + 2'd1;
          if (3'(fill_group_q) + 3'd1 == groups) begin
            fill_on_q <= 1'b0;
            fill_ready_q <= 1'b1;
          end
        end
      end

      // Tile read pipeline
      tile_load_q <= eng_read || turn_copy;
      tile_copy_q <= turn_copy;
      tile_bank_q <= turn_copy ? col_q[CTX_W-1:0] : eng_bank;
      tile_word_q <= turn_copy ? turn_grp_q[2:0] : idft_tile_rd_addr[2:0];
      tile_col_q  <= idft_tile_rd_addr[6:3];

      // Samples
      if (emit_on_q && sample_ready) begin
        if (emit_kind_q == EMIT_RUN) begin
          emit_n1_q <= emit_n1_q + 7'd2;
          emit_n_q <= emit_n_q + 12'd2;
          emit_addr_q <= emit_addr_q + smo_addr_t'({qm_q, 1'b0});
          if (emit_n1_q + 7'd2 >= m1) begin
            emit_on_q <= 1'b0;
          end
        end else if (4'(emit_i_q) + 4'd2 < emit_rows_q) begin
          emit_i_q <= emit_i_q + 3'd2;
          emit_n_q <= emit_n_q + 12'd2;
          emit_addr_q <= emit_addr_q + smo_addr_t'({qm_q, 1'b0});
        end else begin
          emit_i_q <= '0;
          emit_n1_q <= emit_n1_q + 7'd1;
          emit_n_q <= emit_run_n_q + 12'(m2);
          emit_run_n_q <= emit_run_n_q + 12'(m2);
          emit_addr_q <= emit_run_addr_q + smo_addr_t'(llr_m2_q);
          emit_run_addr_q <= emit_run_addr_q + smo_addr_t'(llr_m2_q);
          if (emit_n1_q + 7'd1 == m1) begin
            emit_on_q <= 1'b0;
          end
        end
      end

      // Twiddle walk
      if (tw_req) begin
        walk_list_q <= walk_list_q + SMO_IDFT_LIST_W'(walk_count);
        if (!walk_next_row) begin
          walk_left_q <= walk_left_q - 7'd8;
        end else if (walk_more) begin
          walk_left_q <= walk_entry.s;
          walk_step_q <= walk_next_step;
          walk_nf_q   <= walk_nf_q == walk_entry.f - 7'd1 ? '0 : walk_nf_q + 7'd1;
        end else begin
          walk_done_q <= 1'b1;
        end
      end

      // Leaf issue
      if (leaf_issue) begin
        if (leaf_big) begin
          quarter_q <= quarter_q + 2'd1;
          if (quarter_q == 2'd3) begin
            issue_done_q <= 1'b1;
          end
        end else begin
          list_q <= leaf_next;
          if (leaf_next >= SMO_IDFT_LIST_W'(points)) begin
            issue_done_q <= 1'b1;
          end
        end
      end

      case (state_q)
        S_IDLE: begin
          failed_q <= 1'b0;
          if (seq_idft_go_valid && idft_seq_go_ready) begin
            go_held_q <= 1'b1;
            job_tag_q[seq_idft_go.slot] <= !job_tag_q[seq_idft_go.slot];
            cancel_q <= seq_idft_go.cancel;
            slot_q <= seq_idft_go.slot;
            sent_q <= '0;
            state_q <= S_CMD;
          end
        end

        S_CMD: begin
          if (jobq_idft_cmd_valid && idft_jobq_cmd_ready) begin
            cmd_q  <= jobq_idft_cmd;
            scal_q <= sinr_idft_scal;
            size_q <= smo_tp_size_at(jobq_idft_cmd.size);
            plan_q <= smo_idft_size_plan(jobq_idft_cmd.size);
            qm_q   <= smo_idft_qm(jobq_idft_cmd.mod, jobq_idft_cmd.bpsk);
            if (cancel_q) begin
              state_q <= jobq_idft_cmd.last ? S_FINISH : S_CMD;
            end else begin
              state_q <= S_FENCE;
            end
          end
        end

        S_FENCE: begin
          // The setup values depend on the command alone, so they are set every cycle here and the late
          // tile_idft_idle enables only the state
          own_q <= 1'b1;
          setup_count_q <= '0;
          mid_base_q <= cmd_q.area;
          llr_m_q <= smo_idft_times_qm(24'(size_q.m), qm_q);
          llr_m2_q <= smo_idft_times_qm(24'(size_q.m2), qm_q);
          if (wr_idft_p1_done[slot_q] && tile_idft_idle && op_ready_q) begin
            state_q <= S_SETUP;
          end
        end

        S_SETUP: begin
          if (setup_count_q == {1'b0, cmd_q.n_symbols}) begin
            pass2_q   <= !plan_q.pass1_used;
            quarter_q <= '0;
            wload_q   <= '0;
            state_q   <= S_WLOAD;
          end else begin
            setup_count_q <= setup_count_q + 1'b1;
            mid_base_q <= mid_base_q + smo_addr_t'({size_q.half_beats, 6'd0});
          end
        end

        S_WLOAD: begin
          // Registers without a leaf are skipped a whole column load at a time
          if ((pass2_q ? plan_q.pass2.reg_leaf[quarter_q] : plan_q.pass1.reg_leaf[quarter_q]) == '0) begin
            wload_q   <= '0;
            quarter_q <= quarter_q + 2'd1;
            if (quarter_q == 2'd3) begin
              wload_q <= '0;
              state_q <= S_WWAIT;
            end
          end else begin
            wload_q <= wload_q + 4'd1;
            if (wload_q[2:0] == 3'd7) begin
              quarter_q <= quarter_q + 2'd1;
              wload_q   <= '0;
              if (quarter_q == 2'd3) begin
                state_q <= S_WWAIT;
              end
            end
          end
        end

        S_WWAIT: begin
          wload_q <= wload_q + 4'd1;
          if (wload_q == 4'(SMO_IDFT_WLOAD_WAIT)) begin
            sym_q <= '0;
            group_q <= '0;
            vec_j_q <= '0;
            vec_a_q <= '0;
            wr_addr_q <= mid_base_q;
            llr_sym_q <= cmd_q.llr_base;
            coll_n_q <= '0;
            coll_addr_q <= cmd_q.llr_base;
            beat_q <= '0;
            if (pass2_q) begin
              state_q <= S_P2_START;
            end else begin
              start_panel(2'd0, 1'b0);
            end
          end
        end

        S_FILL: begin
          if (failed_q) begin
            state_q <= S_FINISH;
          end else if (fill_take && (beat_q[2:0] == 3'd7 || beat_q == m2 - 7'd1)) begin
            col_q <= '0;
            turn_grp_q <= 4'(beat_q[6:3]);
            state_q <= S_TURN;
          end
        end

        S_TURN: begin
          logic [6:0] beats_in;
          beats_in = beat_q + 7'(fill_take);
          if (turn_go) begin
            col_q <= col_q + 5'd1;
          end
          if (turn_go && col_q == 5'd15) begin
            if ({turn_grp_q[2:0], 3'd0} + 7'd8 < m2 && (beats_in == m2 || 4'(beats_in[6:3]) > turn_grp_q + 4'd1)) begin
              // The next eight rows came in while these went out
              col_q <= '0;
              turn_grp_q <= turn_grp_q + 4'd1;
            end else if ({turn_grp_q[2:0], 3'd0} + 7'd8 >= m2) begin
              beat_q <= '0;
              sigma_q[0] <= '0;
              for (int k = 0; k < CTXS; k++) begin
                or_next_q[k] <= '0;
                step_q[k] <= '0;
                begin_step(CTX_W'(k), 1'b0, 1'b0, 3'd0);
              end
              start_p1_step(1'b0);
            end else begin
              state_q <= S_FILL;
            end
          end
        end

        S_STEP_END: begin
          // Every result of the panel's step is in, so its magnitudes set the next shift
          logic signed [SIG_W-1:0] step_sigma;
          logic signed [SIG_W-1:0] panel_sigma;
          step_sigma = sigma_q[0];
          if (p1_kind_q == SMO_IDFT_RUN_LEAF) begin
            step_sigma = step_sigma + SIG_W'(14) - SIG_W'(p1_shift_q);
          end
          panel_sigma = step_sigma + SIG_W'(scal_q.el) - SIG_W'(15);
          // The drain of the last panel may still offer a beat from drain bank 0, where the drain of this one
          // reads first, so the end of a panel waits until that drain is out
          if (!(p1_last_q && drain_busy)) begin
            sigma_q[0] <= step_sigma;
            for (int k = 0; k < CTXS; k++) begin
              or_next_q[k] <= '0;
            end
            if (p1_last_q) begin
              vec_j_q <= ue_cur_j_q;
              vec_a_q <= ue_cur_a_q;
              panel_sigma_q[sym_q][group_q] <= panel_sigma;
              if (group_q == 2'd0 || panel_sigma < sym_min_q[scale_sym]) begin
                sym_min_q[sym_q] <= panel_sigma;
              end
              drain_rd_on_q <= 1'b1;
              drain_rd_word_q <= '0;
              drain_col_q <= '0;
              drain_count_q <= count_q;
              next_panel();
            end else begin
              for (int k = 0; k < CTXS; k++) begin
                step_q[k] <= p1_step_q + (p1_fuse_q ? 3'd2 : 3'd1);
                begin_step(CTX_W'(k), 1'b0, 1'b0, p1_step_q + (p1_fuse_q ? 3'd2 : 3'd1));
              end
              start_p1_step(1'b1);
            end
          end
        end

        S_DRAIN: begin
          // Pass 2 reads what the last drain writes, so it starts once the drain is out
          if (!drain_busy) begin
            pass2_q   <= 1'b1;
            quarter_q <= '0;
            wload_q   <= '0;
            state_q   <= S_WLOAD;
          end
        end

        S_P2_START: begin
          panel_row_q  <= '0;
          panel_rows_q <= panel_rows(7'd0);
          start_fill(sym_q, 7'd0);
          state_q <= S_P2_FILL;
        end

        S_P2_FILL: begin
          if (failed_q) begin
            state_q <= S_FINISH;
          end else if (fill_ready_q) begin
            start_p2_run();
          end
        end

        S_RUN: begin
          if (end_go) begin
            ctx_step_end(end_ctx);
          end
          if (walk_ahead_q && !ahead_end) begin
            ahead_count_q <= ahead_count_q + OUT_W'(tw_req);
          end
          if (ahead_end) begin
            walk_ahead_q <= 1'b0;
            ahead_count_q <= '0;
            ctx_q[walk_act_q] <= walk_on_q && !walk_done_q ? CTX_ISSUE : CTX_WAIT;
          end

          if (issue_on_q && (issue_done_q || issue_last)) begin
            ctx_q[act_q] <= CTX_WAIT;
          end
          if (walk_on_q && (walk_done_q || walk_last)) begin
            ctx_q[walk_act_q] <= CTX_WAIT;
          end
          if (pick_go) begin
            act_q <= pick;
            ctx_q[pick] <= CTX_ISSUE;
            issue_on_q <= 1'b1;
            list_q <= '0;
            quarter_q <= '0;
            issue_done_q <= 1'b0;
          end else if (issue_free) begin
            issue_on_q <= 1'b0;
          end
          if (walk_pick_go) begin
            walk_act_q <= walk_pick;
            if (ahead_ok[walk_pick]) begin
              walk_ahead_q <= 1'b1;
            end else begin
              ctx_q[walk_pick] <= CTX_ISSUE;
            end
            walk_on_q <= 1'b1;
            start_walk();
          end else if (walk_free) begin
            walk_on_q <= 1'b0;
          end

          run_slots();
        end

        S_FINISH: begin
          if (quiet && !rd_busy) begin
            state_q <= cmd_q.last ? S_DONE : S_CMD;
          end
        end

        S_DONE: begin
          if (idft_seq_done_valid && seq_idft_done_ready) begin
            go_held_q <= 1'b0;
            own_q <= 1'b0;
            cancel_q <= 1'b0;
            state_q <= S_IDLE;
          end
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // A pass-1 block is the whole panel, over every context
  logic [SMO_IDFT_MAG_W-1:0] panel_or;
  always_comb begin
    panel_or = '0;
    for (int k = 0; k < CTXS; k++) begin
      panel_or = panel_or | or_next_q[k] | or_in[k];
    end
  end

  task automatic begin_step(input logic [CTX_W-1:0] ctx, input logic pass2, input logic pre,
                            input logic [2:0] step);
    smo_idft_step_t entry;
    smo_idft_run_e  kind;
    entry = step_entry(pass2, step);
    kind  = kind_at(pass2, pre, step, entry.kind);
    entry_q[ctx] <= entry;
    kind_q[ctx] <= kind;
    exact_q[ctx] <= pass2 && !pre && step == plan_q.pass2.steps - 3'd1;
    shift_or_q[ctx] <= pass2 ? or_next_q[ctx] | or_in[ctx] | tile_or_ctx[ctx] : panel_or;
    shift_guard_q[ctx] <= entry.guard;
    shift_load_q[ctx] <= 1'b1;
    if (!pass2) begin
      p1_last_q <= step == plan_q.pass1.steps - 3'd1;
      p1_fuse_q <= step == plan_q.pass1.steps - 3'd1 || step_entry(
          1'b0, step + 3'd1
      ).kind == SMO_IDFT_STEP_TWIDDLE;
      p1_step_q <= step;
      p1_entry_q <= entry;
      p1_kind_q <= kind;
      p1_shift_load_q <= 1'b1;
    end
  endtask

  // Scale after a step whose results are all in
  task automatic end_step(input logic [CTX_W-1:0] ctx);
    or_next_q[ctx] <= '0;
    if (kind_q[ctx] == SMO_IDFT_RUN_LEAF) begin
      sigma_q[ctx] <= sigma_q[ctx] + SIG_W'(14) - (exact_q[ctx] ? '0 : SIG_W'(shift_q[ctx]));
    end else if (kind_q[ctx] != SMO_IDFT_RUN_UNIT) begin
      sigma_q[ctx] <= sigma_q[ctx] + SIG_W'(scal_q.el) - SIG_W'(15);
    end
  endtask

  task automatic advance_step(input logic [CTX_W-1:0] ctx);
    logic [2:0] step_next;
    step_next = pre_q[ctx] ? 3'd0 : step_q[ctx] + 3'd1;
    pre_q[ctx]  <= 1'b0;
    step_q[ctx] <= step_next;
    begin_step(ctx, pass2_q, 1'b0, step_next);
  endtask

  // A pass-2 vector goes on to its next step, and a pass-1 vector waits for the rest of its panel. A twiddle
  // step needs no shift, so a pass-1 vector goes straight on to a twiddle step that follows its leaf, the
  // UE's twiddle after the plan's last step included.
  task automatic ctx_step_end(input logic [CTX_W-1:0] ctx);
    if (!pass2_q && p1_fuse_q && step_q[ctx] == p1_step_q) begin
      step_q[ctx]  <= p1_step_q + 3'd1;
      entry_q[ctx] <= fuse_entry;
      kind_q[ctx]  <= fuse_kind;
      ctx_q[ctx]   <= CTX_READY;
    end else if (!pass2_q) begin
      ctx_q[ctx] <= CTX_IDLE;
    end else if (exact_q[ctx]) begin
      end_step(ctx);
      ctx_q[ctx] <= CTX_IDLE;
    end else begin
      end_step(ctx);
      advance_step(ctx);
      ctx_q[ctx] <= CTX_READY;
    end
  endtask

  // Pass 1 starts each step of a panel with the walk at the panel's first vector. The last pairs of the step
  // before may still wait for their stores, which the first loads of the step take with them.
  task automatic start_p1_step(input logic keep_done);
    logic next;
    next = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (keep_done && pslot_q[k] == SLOT_NEXT) begin
        next = 1'b1;
        pslot_q[k]   <= SLOT_RUN;
        ctx_q[2*k]   <= CTX_READY;
        ctx_q[2*k+1] <= CTX_READY;
      end else if (!keep_done || pslot_q[k] != SLOT_DONE) begin
        pslot_q[k] <= SLOT_EMPTY;
      end
    end
    eng_on_q <= 1'b0;
    p1_pre_q <= !keep_done;
    done_vec_q <= '0;
    next_vec_q <= next ? 5'd2 : 5'd0;
    ue_cur_j_q <= vec_j_q + (next ? 12'd2 : 12'd0);
    ue_cur_a_q <= vec_a_q + (next ? size_q.angle_step + size_q.angle_step : '0);
    state_q <= S_RUN;
  endtask

  // Pair slots. In pass 1 a slot whose vectors are done is stored, and loaded with the next pair on the way,
  // except after the UE's twiddle, whose results are in the tile buffers already. Once the last pair of a step
  // has been loaded, the first pair of the next step loads into the first slot that is done, and waits there
  // for the step's shift. In pass 2 a done slot adds its rows to the group being collected and empties, and
  // the panel ends once every row has been loaded and is done. An empty slot is loaded in both.
  task automatic run_slots();
    logic start;
    logic take;
    logic load;
    logic two;
    logic done_seen;
    logic [4:0] done_vec;
    logic step_over;
    logic preload;
    logic [4:0] limit;
    limit = pass2_q ? panel_rows_q : count_q;
    done_seen = 1'b0;
    done_vec = done_vec_q;
    for (int k = 0; k < 2; k++) begin
      if (pslot_q[k] == SLOT_RUN && end_idle[2*k] && (!pslot_two_q[k] || end_idle[2*k+1])) begin
        if (!pass2_q) begin
          pslot_q[k] <= pslot_out_q[k] ? SLOT_EMPTY : SLOT_DONE;
          done_vec = done_vec + (pslot_two_q[k] ? 5'd2 : 5'd1);
        end else if (!done_seen && !(emit_on_q && group_whole(pslot_two_q[k]))) begin
          // A pair that would complete its group waits in its slot until the group before is out
          done_seen = 1'b1;
          pslot_q[k] <= SLOT_EMPTY;
          collect(pslot_two_q[k]);
        end
      end
    end

    done_vec_q <= done_vec;
    // A step before the last ends once every result is in and the engine is idle, with one pair at most still
    // to store. That pair is stored beside the first load of the next step, which never loads it again in a
    // panel of three pairs or more.
    step_over = !pass2_q && !p1_last_q && done_vec_q == count_q && count_q > 5'd4 &&
        pslot_q[0] inside {SLOT_EMPTY, SLOT_DONE, SLOT_NEXT} &&
        pslot_q[1] inside {SLOT_EMPTY, SLOT_DONE, SLOT_NEXT} &&
        !(pslot_q[0] == SLOT_DONE && pslot_q[1] == SLOT_DONE);
    preload = !pass2_q && !p1_last_q && count_q > 5'd4 && next_vec_q == count_q &&
        pslot_q[0] != SLOT_NEXT && pslot_q[1] != SLOT_NEXT;

    if (eng_on_q) begin
      eng_step();
    end else if (step_over) begin
      state_q <= S_STEP_END;
    end else begin
      start = 1'b0;
      take  = 1'b0;
      for (int k = 0; k < 2; k++) begin
        if (!start && pslot_q[k] == SLOT_DONE) begin
          start = 1'b1;
          take  = 1'(k);
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (!start && pslot_q[k] == SLOT_EMPTY && next_vec_q < limit) begin
          start = 1'b1;
          take  = 1'(k);
        end
      end
      load = next_vec_q < limit;
      two  = next_vec_q + 5'd1 < limit;
      if (start && preload && pslot_q[take] == SLOT_DONE) begin
        eng_on_q <= 1'b1;
        eng_slot_q <= take;
        eng_half_q <= 1'b0;
        eng_next_q <= 1'b1;
        eng_pre_q <= 1'b0;
        word_q <= '0;
        eng_store_q <= 1'b1;
        eng_store_vec_q <= pslot_vec_q[take];
        eng_store_two_q <= pslot_two_q[take];
        eng_load_q <= 1'b1;
        eng_load_vec_q <= '0;
        eng_load_two_q <= 1'b1;
        pslot_q[take] <= SLOT_BUSY;
        pslot_vec_q[take] <= '0;
        pslot_two_q[take] <= 1'b1;
        pslot_out_q[take] <= p1_step_q + (p1_fuse_q ? 3'd2 : 3'd1) == plan_q.pass1.steps - 3'd1;
        ue_j_q[{take, 1'b0}] <= vec_j_q;
        ue_a_q[{take, 1'b0}] <= vec_a_q;
        ue_j_q[{take, 1'b1}] <= vec_j_q + 12'd1;
        ue_a_q[{take, 1'b1}] <= vec_a_q + size_q.angle_step;
      end else if (start) begin
        eng_on_q <= 1'b1;
        eng_slot_q <= take;
        eng_half_q <= 1'b0;
        eng_next_q <= 1'b0;
        // The first four vectors of a pass-1 panel came in with its turn
        eng_pre_q <= !pass2_q && p1_pre_q && pslot_q[take] != SLOT_DONE && next_vec_q + (two ? 5'd2 : 5'd1) <= 5'd4;
        word_q <= '0;
        eng_store_q <= pslot_q[take] == SLOT_DONE;
        eng_store_vec_q <= pslot_vec_q[take];
        eng_store_two_q <= pslot_two_q[take];
        eng_load_q <= load;
        eng_load_vec_q <= next_vec_q;
        eng_load_two_q <= two;
        pslot_q[take] <= SLOT_BUSY;
        if (load) begin
          pslot_vec_q[take] <= next_vec_q;
          pslot_two_q[take] <= two;
          pslot_out_q[take] <= !pass2_q && p1_last_q;
          next_vec_q <= next_vec_q + (two ? 5'd2 : 5'd1);
          ue_j_q[{take, 1'b0}] <= ue_cur_j_q;
          ue_a_q[{take, 1'b0}] <= ue_cur_a_q;
          ue_j_q[{take, 1'b1}] <= ue_cur_j_q + 12'd1;
          ue_a_q[{take, 1'b1}] <= ue_cur_a_q + size_q.angle_step;
          ue_cur_j_q <= ue_cur_j_q + (two ? 12'd2 : 12'd1);
          ue_cur_a_q <= ue_cur_a_q + size_q.angle_step + (two ? size_q.angle_step : '0);
          bank_q[{take, 1'b0}] <= row_bank(next_vec_q);
          bank_q[{take, 1'b1}] <= row_bank(next_vec_q + 5'd1);
          ctx_late_q[{take, 1'b0}] <= next_vec_q[2];
          ctx_late_q[{take, 1'b1}] <= 1'((next_vec_q + 5'd1) >> 2);
          ctx_group_q[{take, 1'b0}] <= next_vec_q[4:3];
          ctx_group_q[{take, 1'b1}] <= 2'((next_vec_q + 5'd1) >> 3);
        end
      end else if (pslot_q[0] == SLOT_EMPTY && pslot_q[1] == SLOT_EMPTY && !done_seen) begin
        if (!pass2_q && done_vec_q == count_q) begin
          state_q <= S_STEP_END;
        end else if (pass2_q && next_vec_q == limit) begin
          p2_panel_end();
        end
      end
    end
  endtask

  // A pass-1 vector in its bank starts the panel's step
  task automatic arm_p1(input logic [CTX_W-1:0] ctx);
    ctx_q[ctx]   <= CTX_READY;
    step_q[ctx]  <= p1_step_q;
    entry_q[ctx] <= p1_entry_q;
    kind_q[ctx]  <= p1_kind_q;
    shift_q[ctx] <= p1_shift_q;
  endtask

  // One cycle of the tile engine. A half that loads ends with its last word in, one that only stores with its
  // last word out.
  task automatic eng_step();
    logic half_end;
    logic more;
    if (word_q < vec_words) begin
      word_q <= word_q + 4'd1;
    end
    half_end = eng_loads ? eng_pre_q || (tile_load_q && tile_word_q == 3'(vec_words - 4'd1)) :
        eng_stores && word_q == vec_words - 4'd1;
    more = !eng_half_q && ((eng_load_q && eng_load_two_q) || (eng_store_q && eng_store_two_q));
    if (half_end) begin
      if (eng_loads && !pass2_q && !eng_next_q) begin
        arm_p1(eng_bank);
      end
      // A pass-2 row is a block of its own, which starts at the symbol's smallest scale
      if (eng_loads && pass2_q) begin
        ctx_q[eng_bank] <= CTX_READY;
        or_next_q[eng_bank] <= '0;
        sigma_q[eng_bank] <= m2 == 7'd1 ? '0 : sym_min_q[scale_sym];
        pre_q[eng_bank] <= m2 == 7'd1;
        step_q[eng_bank] <= '0;
        begin_step(eng_bank, 1'b1, m2 == 7'd1, 3'd0);
      end
      if (more) begin
        eng_half_q <= 1'b1;
        word_q <= '0;
      end else begin
        eng_on_q <= 1'b0;
        pslot_q[eng_slot_q] <= eng_next_q ? SLOT_NEXT : eng_load_q ? SLOT_RUN : SLOT_EMPTY;
      end
    end
  endtask

  // The first row's phase step is k1 of the vector for the UE's twiddles and zero otherwise
  task automatic start_walk();
    walk_done_q <= 1'b0;
    walk_list_q <= '0;
    walk_left_q <= walk_kind == SMO_IDFT_RUN_UNIT ? walk_rows : points;
    walk_nf_q   <= '0;
    walk_step_q <= pick_step;
  endtask

  function automatic logic [4:0] panel_count(input logic [1:0] group, input logic [6:0] rows);
    return (rows - {group, 4'd0}) > 7'd16 ? 5'd16 : 5'(rows - {group, 4'd0});
  endfunction

  // A panel whose first eight rows came in early turns at once. The first panel of a UE has none, and the count
  // of a failed UE before it may still stand until the reset beside this call.
  task automatic start_panel(input logic [1:0] group, input logic early);
    logic [6:0] beats_in;
    beats_in = beat_q + 7'(fill_take);
    count_q <= panel_count(group, m1);
    or_next_q[0] <= '0;
    state_q <= S_FILL;
    if (early && (beats_in >= 7'd8 || beats_in == m2) && !failed_q && !rd_stop) begin
      col_q <= '0;
      turn_grp_q <= '0;
      state_q <= S_TURN;
    end
  endtask

  task automatic next_panel();
    if (3'(group_q) + 3'd1 < groups) begin
      group_q <= group_q + 2'd1;
      start_panel(group_q + 2'd1, 1'b1);
    end else if (sym_q != cmd_q.n_symbols - 1'b1) begin
      sym_q   <= sym_q + 1'b1;
      group_q <= '0;
      vec_j_q <= '0;
      vec_a_q <= '0;
      start_panel(2'd0, 1'b1);
    end else begin
      state_q <= S_DRAIN;
    end
  endtask

  // Pass 2 fills the tile buffers with up to sixteen rows and runs them two at a time, while the rows of the
  // next panel fill into the words of rows already loaded
  function automatic logic [4:0] panel_rows(input logic [6:0] row);
    return m2 - row > 7'd16 ? 5'd16 : 5'(m2 - row);
  endfunction

  task automatic start_fill(input logic [SMO_SYM_W-1:0] sym, input logic [6:0] row);
    fill_on_q <= 1'b1;
    fill_sym_q <= sym;
    fill_rows_q <= panel_rows(row);
    fill_row_q <= '0;
    fill_group_q <= '0;
  endtask

  task automatic start_p2_run();
    fill_ready_q <= 1'b0;
    if (panel_row_q + 7'd16 < m2) begin
      start_fill(sym_q, panel_row_q + 7'd16);
    end else if (sym_q != cmd_q.n_symbols - 1'b1) begin
      start_fill(sym_q + 1'b1, 7'd0);
    end
    for (int k = 0; k < 2; k++) begin
      pslot_q[k] <= SLOT_EMPTY;
    end
    eng_on_q <= 1'b0;
    next_vec_q <= '0;
    coll_vec_q <= '0;
    coll_done_q <= '0;
    coll_span_q <= '0;
    state_q <= S_RUN;
  endtask

  // Sample bank of a pass-2 row, in the group being collected or the one after it
  function automatic logic [X_BANK_W-1:0] row_bank(input logic [4:0] row);
    logic [X_BANK_W-1:0] base;
    base = row[4:3] == coll_vec_q[4:3] ? coll_bank_q : ring(coll_bank_q, 4'(GROUP_ROWS));
    return ring(base, 4'(row[2:0]));
  endfunction

  function automatic logic group_whole(input logic two);
    logic [4:0] rows;
    rows = panel_rows_q - coll_vec_q > 5'd8 ? 5'd8 : panel_rows_q - coll_vec_q;
    return coll_done_q + (two ? 5'd2 : 5'd1) >= rows;
  endfunction

  // A done pair of rows joins its group. Once the group is whole its samples go out, as a run for every n1
  // over the group's rows, and the next group is collected.
  task automatic collect(input logic two);
    logic [4:0] rows;
    logic [4:0] done;
    smo_addr_t span;
    rows = panel_rows_q - coll_vec_q > 5'd8 ? 5'd8 : panel_rows_q - coll_vec_q;
    done = coll_done_q + (two ? 5'd2 : 5'd1);
    span = coll_span_q + (two ? smo_addr_t'({qm_q, 1'b0}) : smo_addr_t'(qm_q));
    if (done >= rows) begin
      emit_on_q <= 1'b1;
      emit_n1_q <= '0;
      emit_i_q <= '0;
      emit_sym_q <= sym_q;
      emit_kind_q <= m2 == 7'd1 ? EMIT_RUN : EMIT_GROUP;
      emit_rows_q <= 4'(rows);
      emit_n_q <= m2 == 7'd1 ? '0 : coll_n_q;
      emit_run_n_q <= coll_n_q;
      emit_addr_q <= coll_addr_q;
      emit_run_addr_q <= coll_addr_q;
      coll_vec_q <= coll_vec_q + 5'd8;
      coll_bank_q <= ring(coll_bank_q, 4'(GROUP_ROWS));
      emit_bank_q <= coll_bank_q;
      coll_done_q <= '0;
      coll_span_q <= '0;
      coll_n_q <= coll_n_q + 12'(rows);
      coll_addr_q <= coll_addr_q + span;
    end else begin
      coll_done_q <= done;
      coll_span_q <= span;
    end
  endtask

  // Next panel of pass 2, the next symbol, or the end of the pass
  task automatic p2_panel_end();
    if (panel_row_q + 7'd16 < m2) begin
      panel_row_q <= panel_row_q + 7'd16;
      panel_rows_q <= panel_rows(panel_row_q + 7'd16);
      state_q <= S_P2_FILL;
    end else if (sym_q != cmd_q.n_symbols - 1'b1) begin
      sym_q <= sym_q + 1'b1;
      llr_sym_q <= llr_sym_q + smo_addr_t'(llr_m_q);
      coll_n_q <= '0;
      coll_addr_q <= llr_sym_q + smo_addr_t'(llr_m_q);
      panel_row_q <= '0;
      panel_rows_q <= panel_rows(7'd0);
      state_q <= S_P2_FILL;
    end else begin
      state_q <= S_FINISH;
    end
  endtask

  // Fields that phase 2 does not use
  logic unused_fields;
  assign unused_fields = ^{cmac_idft_res, rd_idft_beat.last, cmd_q.ue, cmd_q.slot, scal_q.slot, scal_q.job_tag, scal_q.ue,
      size_q.prbs, entry_q[0].kind, entry_q[0].copies, entry_q[0].guard, entry_q[1].kind, entry_q[1].copies,
      entry_q[1].guard, phase_stride, phase_unit, phase_modulus, walk_entry.kind, walk_entry.q, walk_entry.copies,
      walk_entry.width, walk_entry.guard, walk_entry.reg_sel, sum_tag.base};

endmodule
