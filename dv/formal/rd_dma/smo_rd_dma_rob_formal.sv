// Proof harness for smo_rd_dma_rob at a reduced size.
// The harness plays the burst issue side and an AXI memory that returns the
// beats of open bursts in any interleaving across IDs. The issue side may
// also hand an open burst to the unit to be filled with bad beats, after
// which the memory sends no beat of it. It keeps its own slot
// owners and picks one data beat of one request to track from the request
// list to the output, so order, loss, duplication, slot ownership and the
// wait after the last missing beat are all checked against it. The
// invariants at the end tie the unit's state to the harness so that
// induction closes.
module smo_rd_dma_rob_formal
  import smo_pkg::*;
  import smo_rd_dma_pkg::*;
#(
    parameter int MAX_ITEM_BEATS   = 12,
    parameter int PROGRESS_LATENCY = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            m_axi_rvalid,
    input logic         [SMO_AXI_ID_W-1:0] m_axi_rid,
    input smo_beat_t                       m_axi_rdata,
    input logic         [             1:0] m_axi_rresp,
    input logic                            issue_rob_meta_valid,
    input smo_rd_meta_t                    issue_rob_meta,
    input logic                            issue_rob_alloc_valid,
    input logic         [SMO_AXI_ID_W-1:0] alloc_id,
    input logic         [RD_ROB_CNT_W-1:0] alloc_len,
    input smo_slot_t                       alloc_slot,
    input smo_rd_gen_t                     alloc_generation,
    input logic                            alloc_data,
    input logic                            top_rob_out_ready,
    input logic                            track_pick,
    input logic         [  RD_BEATS_W-1:0] track_offset,
    input logic                            unread_pick,
    input logic         [SMO_AXI_ID_W-1:0] unread_pick_id
);

  localparam int ROB_BEATS = SMO_ROB_BEATS;
  localparam int IDS = SMO_AXI_READ_IDS;
  localparam int META_DEPTH = RD_META_DEPTH;
  localparam int OUT_DEPTH = RD_OUT_DEPTH;
  localparam int PEND_W = 8;
  localparam int ENTRY_W = $clog2(META_DEPTH + 1);

  // Unit under proof
  logic                              m_axi_rready;
  logic                              m_axi_rlast;
  logic                              rob_issue_meta_ready;
  smo_rd_alloc_t                     issue_rob_alloc;
  logic          [          IDS-1:0] rob_issue_id_busy;
  logic                              rob_issue_release;
  logic                              rob_top_err_valid;
  smo_slot_t                         rob_top_err_slot;
  smo_rd_gen_t                       rob_top_err_generation;
  logic                              rob_top_out_valid;
  smo_rd_out_t                       rob_top_out;
  logic                              rob_issue_unread_ready;
  logic          [SMO_AXI_LEN_W-1:0] unread_len;
  // The bad beat flags go to the issue side, which is not part of the proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              rob_issue_bad_valid;
  smo_slot_t                         rob_issue_bad_slot;
  smo_rd_gen_t                       rob_issue_bad_generation;
  /* verilator lint_on UNUSEDSIGNAL */

  smo_rd_dma_rob u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .m_axi_rvalid            (m_axi_rvalid),
      .m_axi_rready            (m_axi_rready),
      .m_axi_rid               (m_axi_rid),
      .m_axi_rdata             (m_axi_rdata),
      .m_axi_rresp             (m_axi_rresp),
      .m_axi_rlast             (m_axi_rlast),
      .issue_rob_meta_valid    (issue_rob_meta_valid),
      .rob_issue_meta_ready    (rob_issue_meta_ready),
      .issue_rob_meta          (issue_rob_meta),
      .issue_rob_alloc_valid   (issue_rob_alloc_valid),
      .issue_rob_alloc         (issue_rob_alloc),
      .rob_issue_id_busy       (rob_issue_id_busy),
      .rob_issue_release       (rob_issue_release),
      .rob_issue_bad_valid     (rob_issue_bad_valid),
      .rob_issue_bad_slot      (rob_issue_bad_slot),
      .rob_issue_bad_generation(rob_issue_bad_generation),
      .issue_rob_unread_valid  (unread_pick),
      .rob_issue_unread_ready  (rob_issue_unread_ready),
      .issue_rob_unread_id     (unread_pick_id),
      .issue_rob_unread_len    (unread_len),
      .rob_top_err_valid       (rob_top_err_valid),
      .rob_top_err_slot        (rob_top_err_slot),
      .rob_top_err_generation  (rob_top_err_generation),
      .rob_top_out_valid       (rob_top_out_valid),
      .top_rob_out_ready       (top_rob_out_ready),
      .rob_top_out             (rob_top_out)
  );

  // Environment state
  logic                    started_q = 1'b0;
  logic                    up_q;
  logic [      PEND_W-1:0] unreserved_q;
  logic [      PEND_W-1:0] items_q;
  logic [RD_ROB_IDX_W-1:0] tail_q;
  logic [RD_ROB_IDX_W-1:0] head_q;
  logic [RD_ROB_CNT_W-1:0] reserved_q;
  logic [RD_ROB_CNT_W-1:0] remain_q         [      IDS];
  logic [RD_ROB_IDX_W-1:0] next_slot_q      [      IDS];
  logic [   ROB_BEATS-1:0] owned_q;
  logic [   ROB_BEATS-1:0] filled_q;
  logic [SMO_AXI_ID_W-1:0] owner_q          [ROB_BEATS];
  logic                    beat_s0_q;
  logic [SMO_AXI_ID_W-1:0] beat_id_s0_q;
  logic [RD_ROB_IDX_W-1:0] beat_slot_s0_q;
  logic                    beat_last_s0_q;
  logic                    beat_s1_q;
  logic [SMO_AXI_ID_W-1:0] beat_id_s1_q;
  logic [RD_ROB_IDX_W-1:0] beat_slot_s1_q;
  logic                    beat_last_s1_q;
  logic                    lap_q;
  logic                    unread_q;
  logic [SMO_AXI_ID_W-1:0] unread_id_q;

  logic                    meta_push;
  logic                    r_beat;
  logic                    unread_beat;
  logic                    beat;
  logic [SMO_AXI_ID_W-1:0] beat_id;
  logic                    beat_last;
  logic                    pop;
  logic [      PEND_W-1:0] item_count;
  logic [      PEND_W-1:0] unreserved_left;
  logic [      PEND_W-1:0] items_left;

  assign meta_push = issue_rob_meta_valid;
  // A beat from the memory, or else one of the burst handed over
  assign r_beat = m_axi_rvalid && m_axi_rready;
  assign unread_beat = unread_q && !r_beat;
  assign beat = r_beat || unread_beat;
  assign beat_id = r_beat ? m_axi_rid : unread_id_q;
  assign beat_last = remain_q[beat_id] == RD_ROB_CNT_W'(1);
  assign unread_len = SMO_AXI_LEN_W'(remain_q[unread_pick_id] - 1'b1);
  assign pop = rob_top_out_valid && top_rob_out_ready;
  assign item_count = issue_rob_meta.beats == '0 ? PEND_W'(1) : PEND_W'(issue_rob_meta.beats);
  assign unreserved_left = unreserved_q - (issue_rob_alloc_valid ? PEND_W'(alloc_len) : '0);
  assign items_left = items_q - PEND_W'(pop);
  assign m_axi_rlast = remain_q[m_axi_rid] == RD_ROB_CNT_W'(1);

  assign issue_rob_alloc.id = alloc_id;
  assign issue_rob_alloc.rob_ptr = tail_q;
  assign issue_rob_alloc.slot = alloc_slot;
  assign issue_rob_alloc.generation = alloc_generation;
  assign issue_rob_alloc.data = alloc_data;

  // Reset in the first cycle, then at any time
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // What the issue side and the memory may do
  always_comb begin
    if (!started_q) begin
      m_reset_first : assume (!rst_n);
    end
    if (rst_n) begin
      m_meta_room : assume (!issue_rob_meta_valid || rob_issue_meta_ready);
      m_meta_size : assume (32'(issue_rob_meta.beats) <= MAX_ITEM_BEATS);
      m_alloc_len :
      assume (!issue_rob_alloc_valid || (alloc_len != '0 && 32'(alloc_len) <= 32'(unreserved_q)
          && 32'(alloc_len) + 32'(reserved_q) <= ROB_BEATS));
      m_alloc_id :
      assume (!issue_rob_alloc_valid || (!rob_issue_id_busy[alloc_id] && remain_q[alloc_id] == '0));
      m_beat_open :
      assume (!m_axi_rvalid || (m_axi_rready && remain_q[m_axi_rid] != '0
          && !(unread_q && unread_id_q == m_axi_rid)
          && !(unread_pick && unread_pick_id == m_axi_rid)));
      m_unread_pick :
      assume (!unread_pick || (rob_issue_unread_ready && remain_q[unread_pick_id] != '0));
    end
  end

  // Requests, reservations and bursts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
      unreserved_q <= '0;
      items_q <= '0;
      tail_q <= '0;
      head_q <= '0;
      reserved_q <= '0;
      owned_q <= '0;
      filled_q <= '0;
      beat_s0_q <= 1'b0;
      beat_s1_q <= 1'b0;
      lap_q <= 1'b0;
      unread_q <= 1'b0;
      unread_id_q <= '0;
      for (int id = 0; id < IDS; id++) begin
        remain_q[id] <= '0;
        next_slot_q[id] <= '0;
      end
    end else begin
      up_q <= 1'b1;
      unreserved_q <= unreserved_left + (meta_push ? PEND_W'(issue_rob_meta.beats) : '0);
      items_q <= items_left + (meta_push ? item_count : '0);
      reserved_q <= reserved_q + (issue_rob_alloc_valid ? alloc_len : '0)
          - RD_ROB_CNT_W'(rob_issue_release);
      beat_s0_q <= beat;
      beat_s1_q <= beat_s0_q;

      if (issue_rob_alloc_valid) begin
        tail_q <= RD_ROB_IDX_W'((32'(tail_q) + 32'(alloc_len)) % ROB_BEATS);
        remain_q[alloc_id] <= alloc_len;
        next_slot_q[alloc_id] <= tail_q;
        for (int k = 0; k < ROB_BEATS; k++) begin
          if (k < 32'(alloc_len)) begin
            owned_q[(32'(tail_q)+k)%ROB_BEATS] <= 1'b1;
            owner_q[(32'(tail_q)+k)%ROB_BEATS] <= alloc_id;
          end
        end
      end

      if (beat) begin
        remain_q[beat_id] <= remain_q[beat_id] - 1'b1;
        next_slot_q[beat_id] <= RD_ROB_IDX_W'((32'(next_slot_q[beat_id]) + 1) % ROB_BEATS);
      end

      if (unread_pick) begin
        unread_q <= 1'b1;
        unread_id_q <= unread_pick_id;
      end else if (unread_beat && beat_last) begin
        unread_q <= 1'b0;
      end

      if (beat_s1_q) begin
        filled_q[beat_slot_s1_q] <= 1'b1;
      end

      if (rob_issue_release) begin
        head_q <= RD_ROB_IDX_W'((32'(head_q) + 1) % ROB_BEATS);
        lap_q <= lap_q || 32'(head_q) == ROB_BEATS - 1;
        owned_q[head_q] <= 1'b0;
        filled_q[head_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      beat_id_s0_q   <= beat_id;
      beat_slot_s0_q <= next_slot_q[beat_id];
      beat_last_s0_q <= beat_last;
    end
    if (beat_s0_q) begin
      beat_id_s1_q   <= beat_id_s0_q;
      beat_slot_s1_q <= beat_slot_s0_q;
      beat_last_s1_q <= beat_last_s0_q;
    end
  end

  // Tracked beat. It is reserved, arrives, is released from its slot and
  // leaves the output queue. The ahead counts say how many beats reserve
  // before it, how many items leave before it and how many request list
  // entries are ahead of its own.
  logic                            track_busy_q;
  logic                            track_reserved_q;
  logic                            track_arrived_q;
  logic                            track_released_q;
  logic                            track_s0_q;
  logic                            track_s1_q;
  logic         [      PEND_W-1:0] track_reserve_ahead_q;
  logic         [      PEND_W-1:0] track_out_ahead_q;
  logic         [     ENTRY_W-1:0] track_entry_q;
  logic         [  RD_BEATS_W-1:0] track_offset_q;
  logic         [SMO_AXI_ID_W-1:0] track_id_q;
  logic         [RD_ROB_CNT_W-1:0] track_index_q;
  logic         [RD_ROB_IDX_W-1:0] track_slot_q;
  smo_rd_meta_t                    track_meta_q;
  logic                            track_first_q;
  logic                            track_last_q;
  smo_beat_t                       track_data_q;
  logic                            track_err_q;
  logic                            track_unread_q;
  logic         [RD_ROB_CNT_W-1:0] id_ahead_q            [IDS];
  logic                            track_start;
  logic                            track_in_burst;
  logic                            track_beat;
  logic                            track_leaves;

  assign track_start = !track_busy_q && meta_push && track_pick
      && track_offset < issue_rob_meta.beats;
  assign track_in_burst = track_busy_q && !track_reserved_q && issue_rob_alloc_valid
      && 32'(track_reserve_ahead_q) < 32'(alloc_len);
  assign track_beat = track_busy_q && track_reserved_q && !track_arrived_q && beat
      && beat_id == track_id_q && track_index_q == '0;
  assign track_leaves = track_busy_q && pop && track_out_ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_busy_q <= 1'b0;
      track_reserved_q <= 1'b0;
      track_arrived_q <= 1'b0;
      track_released_q <= 1'b0;
      track_s0_q <= 1'b0;
      track_s1_q <= 1'b0;
      track_reserve_ahead_q <= '0;
      track_out_ahead_q <= '0;
      track_entry_q <= '0;
      track_offset_q <= '0;
      track_id_q <= '0;
      track_index_q <= '0;
      track_slot_q <= '0;
      for (int id = 0; id < IDS; id++) begin
        id_ahead_q[id] <= '0;
      end
    end else if (track_start) begin
      track_busy_q <= 1'b1;
      track_reserved_q <= 1'b0;
      track_arrived_q <= 1'b0;
      track_released_q <= 1'b0;
      track_s0_q <= 1'b0;
      track_s1_q <= 1'b0;
      track_reserve_ahead_q <= unreserved_left + PEND_W'(track_offset);
      track_out_ahead_q <= items_left + PEND_W'(track_offset);
      track_entry_q <= u_dut.meta_count - ENTRY_W'(u_dut.meta_pop);
      track_offset_q <= track_offset;
      // Every burst already out belongs to an earlier request
      for (int id = 0; id < IDS; id++) begin
        if (issue_rob_alloc_valid && alloc_id == SMO_AXI_ID_W'(id)) begin
          id_ahead_q[id] <= alloc_len;
        end else begin
          id_ahead_q[id] <= remain_q[id] - RD_ROB_CNT_W'(beat && beat_id == SMO_AXI_ID_W'(id));
        end
      end
    end else if (track_busy_q) begin
      // Reservation
      if (!track_reserved_q && issue_rob_alloc_valid) begin
        if (track_in_burst) begin
          track_reserved_q <= 1'b1;
          track_id_q <= alloc_id;
          track_index_q <= RD_ROB_CNT_W'(track_reserve_ahead_q);
          track_slot_q <= RD_ROB_IDX_W'((32'(tail_q) + 32'(track_reserve_ahead_q)) % ROB_BEATS);
        end else begin
          track_reserve_ahead_q <= track_reserve_ahead_q - PEND_W'(alloc_len);
        end
      end

      // Beats ahead of it, per ID
      for (int id = 0; id < IDS; id++) begin
        if (issue_rob_alloc_valid && alloc_id == SMO_AXI_ID_W'(id)) begin
          if (track_reserved_q) begin
            id_ahead_q[id] <= '0;
          end else if (track_in_burst) begin
            id_ahead_q[id] <= RD_ROB_CNT_W'(track_reserve_ahead_q);
          end else begin
            id_ahead_q[id] <= alloc_len;
          end
        end else if (beat && beat_id == SMO_AXI_ID_W'(id) && id_ahead_q[id] != '0) begin
          id_ahead_q[id] <= id_ahead_q[id] - 1'b1;
        end
      end

      // Arrival, and the cycles it spends in the unit's input and write stages
      track_s0_q <= track_beat;
      track_s1_q <= track_s0_q;
      if (track_reserved_q && !track_arrived_q && beat && beat_id == track_id_q) begin
        if (track_index_q == '0) begin
          track_arrived_q <= 1'b1;
        end else begin
          track_index_q <= track_index_q - 1'b1;
        end
      end

      // Release from its slot and the request list
      if (rob_issue_release && track_reserved_q && head_q == track_slot_q) begin
        track_released_q <= 1'b1;
      end
      if (u_dut.meta_pop && track_entry_q != '0) begin
        track_entry_q <= track_entry_q - 1'b1;
      end

      // Departure
      if (pop) begin
        if (track_out_ahead_q == '0) begin
          track_busy_q <= 1'b0;
        end else begin
          track_out_ahead_q <= track_out_ahead_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      track_meta_q  <= issue_rob_meta;
      track_first_q <= track_offset == '0;
      track_last_q  <= track_offset == issue_rob_meta.beats - 1'b1;
    end
    // A beat handed over keeps the data of the last beat taken and is bad
    if (track_beat) begin
      track_data_q   <= r_beat ? m_axi_rdata : u_dut.r_data_s0;
      track_err_q    <= r_beat ? m_axi_rresp[1] : 1'b1;
      track_unread_q <= !r_beat;
    end
  end

  // Beats still missing up to and including the tracked one, and the cycles
  // since the last of them arrived
  logic [PEND_W-1:0] missing;
  logic              all_there;
  logic [       2:0] there_age_q;

  always_comb begin
    missing = '0;
    if (!track_reserved_q) begin
      missing = track_reserve_ahead_q + 1'b1;
    end else if (!track_arrived_q) begin
      missing = 1'b1;
    end
    for (int id = 0; id < IDS; id++) begin
      missing = missing + PEND_W'(id_ahead_q[id]);
    end
  end

  assign all_there = track_busy_q && missing == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      there_age_q <= '0;
    end else if (!all_there) begin
      there_age_q <= '0;
    end else if (32'(there_age_q) < PROGRESS_LATENCY) begin
      there_age_q <= there_age_q + 1'b1;
    end
  end

  // Properties
  function automatic logic item_is_tracked(smo_rd_out_t item);
    return item.data == track_data_q && item.err == track_err_q
        && item.kind == track_meta_q.kind && item.slot == track_meta_q.slot
        && item.cmd_idx == track_meta_q.cmd_idx && item.symbol == track_meta_q.symbol
        && item.data_symbol == track_meta_q.data_symbol && item.silent == track_meta_q.silent
        && item.first == track_first_q && item.last == track_last_q
        && item.retire == (track_meta_q.retire && track_last_q);
  endfunction

  always_comb begin
    if (rst_n) begin
      // Beats land only in their own burst's slots, each slot once per
      // reservation. The lookup stage finds the beat's slot, through the
      // bypass or the ID table, and the write stage writes it there.
      a_beat_in_step : assert (u_dut.r_valid_s0 == beat_s0_q && u_dut.r_valid_s1 == beat_s1_q);
      a_beat_own_slot : assert (!beat_s0_q || u_dut.r_ptr_s0 == beat_slot_s0_q);
      a_bypass_one_burst :
      assert (!(u_dut.r_bypass_s0 && beat_s0_q) || (beat_s1_q && beat_id_s1_q == beat_id_s0_q
          && !beat_last_s1_q));
      a_write_own_slot :
      assert (!beat_s1_q || (u_dut.r_ptr_s1 == beat_slot_s1_q
          && u_dut.r_addr_s1 == beat_slot_s1_q));
      a_slot_owner :
      assert (!u_dut.r_valid_s1 || (owned_q[u_dut.r_ptr_s1]
          && owner_q[u_dut.r_ptr_s1] == u_dut.r_id_s1));
      a_slot_once : assert (!u_dut.r_valid_s1 || !filled_q[u_dut.r_ptr_s1]);

      // Slots are released in reservation order, each once and only when filled
      a_release_head :
      assert (!rob_issue_release || (u_dut.rob_head_q == head_q && u_dut.ram_rd_addr_q == head_q));
      a_release_filled : assert (!rob_issue_release || filled_q[head_q]);

      // Items leave in request order with their own data and tags
      a_no_extra_item : assert (!pop || items_q != '0);
      a_out_room : assert (!u_dut.item_valid_s1 || u_dut.out_in_ready);
      a_track_leaves_arrived : assert (!track_leaves || track_arrived_q);
      a_track_item : assert (!track_leaves || item_is_tracked(rob_top_out));

      // From PROGRESS_LATENCY cycles after every beat up to the tracked one
      // has arrived, an item is offered in every cycle until the tracked one
      // has left
      a_progress :
      assert (!(all_there && 32'(there_age_q) == PROGRESS_LATENCY) || rob_top_out_valid);
    end
  end

  for (genvar id = 0; id < IDS; id++) begin : g_id
    always_comb begin
      if (rst_n) begin
        a_id_busy_open : assert (remain_q[id] == '0 || rob_issue_id_busy[id]);
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      c_track_out : cover (track_leaves && !track_first_q);
      c_rob_full : cover (reserved_q == RD_ROB_CNT_W'(ROB_BEATS) && filled_q == '1);
      c_interleaved :
      cover (track_busy_q && track_arrived_q && id_ahead_q[0] != '0 && id_ahead_q[1] != '0);
      c_wrapped : cover (track_leaves && lap_q);
      c_unread_out : cover (track_leaves && track_unread_q && !track_first_q);
      c_progress_wait :
      cover (all_there && 32'(there_age_q) == PROGRESS_LATENCY - 1 && !rob_top_out_valid);
    end
  end

  // Invariants of the unit's state, proved along with the rest. The request
  // list sums count the beats and items of its entries from the head.
  localparam int MEMO_W = $clog2(META_DEPTH);

  smo_rd_meta_t                    meta_entry     [  META_DEPTH];
  logic         [      PEND_W-1:0] meta_beats     [META_DEPTH+1];
  logic         [      PEND_W-1:0] meta_items     [META_DEPTH+1];
  logic         [      PEND_W-1:0] beats_before;
  logic         [      PEND_W-1:0] reserved_sum;
  logic         [      PEND_W-1:0] filled_count;
  logic         [      PEND_W-1:0] out_count;
  logic         [RD_ROB_IDX_W-1:0] track_relative;
  smo_rd_out_t                     out_entry;

  assign out_count = PEND_W'(u_dut.out_count);

  always_comb begin
    meta_beats[0] = '0;
    meta_items[0] = '0;
    for (int entry = 0; entry < META_DEPTH; entry++) begin
      meta_entry[entry] = u_dut.u_meta_fifo.g_flops.mem_q[MEMO_W'(
          (32'(u_dut.u_meta_fifo.g_flops.rd_ptr_q) + entry) % META_DEPTH)];
      meta_beats[entry+1] = meta_beats[entry] + PEND_W'(meta_entry[entry].beats);
      meta_items[entry+1] = meta_items[entry]
          + (meta_entry[entry].beats == '0 ? PEND_W'(1) : PEND_W'(meta_entry[entry].beats));
    end
    beats_before = meta_beats[track_entry_q] + PEND_W'(track_offset_q) - PEND_W'(u_dut.beat_cnt_q);
    reserved_sum = PEND_W'(beat_s0_q) + PEND_W'(beat_s1_q);
    for (int id = 0; id < IDS; id++) begin
      reserved_sum = reserved_sum + PEND_W'(remain_q[id]);
    end
    filled_count = '0;
    for (int slot = 0; slot < ROB_BEATS; slot++) begin
      filled_count = filled_count + PEND_W'(filled_q[slot]);
    end
    track_relative = RD_ROB_IDX_W'((32'(track_slot_q) + ROB_BEATS - 32'(head_q)) % ROB_BEATS);
    out_entry = u_dut.u_out_fifo.g_flops.mem_q[2'((32'(u_dut.u_out_fifo.g_flops.rd_ptr_q)
        + 32'(track_out_ahead_q)) % OUT_DEPTH)];
  end

  always_comb begin
    if (rst_n) begin
      a_fresh :
      assert (up_q || (items_q == '0 && unreserved_q == '0 && reserved_q == '0
          && !beat_s0_q && !beat_s1_q && !track_busy_q && u_dut.meta_count == '0 && out_count == '0
          && !u_dut.item_valid_s1));
      a_rready : assert (m_axi_rready == up_q);

      // The burst handed over, with the beats it has left
      a_unread :
      assert (u_dut.unread_valid_q == unread_q && rob_issue_unread_ready == !unread_q
          && (!unread_q || (u_dut.unread_id_q == unread_id_q && remain_q[unread_id_q] != '0
          && 32'(u_dut.unread_left_q) + 1 == 32'(remain_q[unread_id_q]))));

      // Input register and write stage
      a_s0_beat :
      assert (!beat_s0_q || (u_dut.r_id_s0 == beat_id_s0_q
          && u_dut.r_last_s0 == beat_last_s0_q
          && beat_last_s0_q == (remain_q[beat_id_s0_q] == '0)
          && owned_q[beat_slot_s0_q] && owner_q[beat_slot_s0_q] == beat_id_s0_q
          && !filled_q[beat_slot_s0_q]));
      a_s1_beat :
      assert (!beat_s1_q || (u_dut.r_id_s1 == beat_id_s1_q
          && owned_q[beat_slot_s1_q] && owner_q[beat_slot_s1_q] == beat_id_s1_q
          && !filled_q[beat_slot_s1_q]));
      a_s0_s1_apart : assert (!(beat_s0_q && beat_s1_q) || beat_slot_s0_q != beat_slot_s1_q);
      a_head_copy : assert (!u_dut.head_valid_q || u_dut.ram_rd_addr_q == u_dut.rob_head_q);

      // Slots: owned from the head, filled ones are owned and valid, and
      // the empty ones are exactly the beats still due
      a_valid_filled : assert (u_dut.rob_valid_q == filled_q);
      a_filled_owned : assert ((filled_q & ~owned_q) == '0);
      a_reserved_max : assert (32'(reserved_q) <= ROB_BEATS);
      a_tail : assert (32'(tail_q) == (32'(head_q) + 32'(reserved_q)) % ROB_BEATS);
      a_head : assert (u_dut.rob_head_q == head_q);
      a_head_valid : assert (u_dut.head_valid_q == u_dut.rob_valid_q[u_dut.rob_head_q]);
      a_due : assert (32'(reserved_q) == 32'(filled_count) + 32'(reserved_sum));

      // Request list and output queue
      a_meta_max : assert (32'(u_dut.meta_count) <= META_DEPTH);
      a_meta_pointers :
      assert (32'(u_dut.u_meta_fifo.g_flops.wr_ptr_q)
          == (32'(u_dut.u_meta_fifo.g_flops.rd_ptr_q) + 32'(u_dut.meta_count)) % META_DEPTH);
      a_meta_valid : assert (u_dut.meta_valid == (u_dut.meta_count != '0));
      a_meta_ready : assert (rob_issue_meta_ready == (up_q && 32'(u_dut.meta_count) != META_DEPTH));
      a_out_max : assert (32'(out_count) + 32'(u_dut.item_valid_s1) <= OUT_DEPTH);
      a_out_pointers :
      assert (32'(u_dut.u_out_fifo.g_flops.wr_ptr_q)
          == (32'(u_dut.u_out_fifo.g_flops.rd_ptr_q) + 32'(out_count)) % OUT_DEPTH);
      a_out_valid : assert (rob_top_out_valid == (out_count != '0));
      a_out_ready : assert (u_dut.out_in_ready == (up_q && 32'(out_count) != OUT_DEPTH));
      a_beat_count :
      assert ((u_dut.meta_valid && !u_dut.zero_item)
          ? u_dut.beat_cnt_q < u_dut.meta_head.beats : u_dut.beat_cnt_q == '0);
      a_unreserved :
      assert (32'(unreserved_q) + 32'(reserved_q) + 32'(u_dut.beat_cnt_q)
          == 32'(meta_beats[u_dut.meta_count]));
      a_items :
      assert (32'(items_q) + 32'(u_dut.beat_cnt_q) == 32'(meta_items[u_dut.meta_count])
          + 32'(u_dut.item_valid_s1) + 32'(out_count));
    end
  end

  for (genvar entry = 0; entry < META_DEPTH; entry++) begin : g_entry
    always_comb begin
      if (rst_n && entry < 32'(u_dut.meta_count)) begin
        a_entry_size : assert (32'(meta_entry[entry].beats) <= MAX_ITEM_BEATS);
      end
    end
  end

  for (genvar id = 0; id < IDS; id++) begin : g_id_inv
    logic s0_mine;
    logic s1_mine;
    logic [RD_ROB_IDX_W-1:0] start;

    assign s0_mine = beat_s0_q && beat_id_s0_q == SMO_AXI_ID_W'(id);
    assign s1_mine = beat_s1_q && beat_id_s1_q == SMO_AXI_ID_W'(id);
    assign start   = RD_ROB_IDX_W'((32'(next_slot_q[id]) + ROB_BEATS - 32'(head_q)) % ROB_BEATS);

    always_comb begin
      if (rst_n) begin
        a_id_busy : assert (rob_issue_id_busy[id] == (remain_q[id] != '0 || s0_mine));
        // The table holds the slot of the oldest beat not yet written
        a_id_pointer :
        assert (!(remain_q[id] != '0 || s0_mine || s1_mine)
            || u_dut.id_ptr_q[id] == (s1_mine ? beat_slot_s1_q
            : (s0_mine ? beat_slot_s0_q : next_slot_q[id])));
        a_id_next :
        assert (!(s0_mine && remain_q[id] != '0)
            || 32'(next_slot_q[id]) == (32'(beat_slot_s0_q) + 1) % ROB_BEATS);
        a_id_next_s1 :
        assert (!s1_mine || (s0_mine ? 32'(beat_slot_s0_q) == (32'(beat_slot_s1_q) + 1) % ROB_BEATS
            && !beat_last_s1_q : (remain_q[id] == '0 || 32'(next_slot_q[id])
            == (32'(beat_slot_s1_q) + 1) % ROB_BEATS)));
        a_id_last_s1 : assert (!(s1_mine && beat_last_s1_q) || (remain_q[id] == '0 && !s0_mine));
        a_id_range :
        assert (remain_q[id] == '0 || 32'(start) + 32'(remain_q[id]) <= 32'(reserved_q));

        // Beats of this ID ahead of the tracked one
        if (track_busy_q && !track_reserved_q) begin
          a_ahead_all : assert (id_ahead_q[id] == remain_q[id]);
        end
        if (track_busy_q && track_reserved_q && !track_released_q) begin
          a_ahead_some :
          assert (32'(id_ahead_q[id]) == ((start >= track_relative) ? 0
              : ((32'(track_relative) - 32'(start) < 32'(remain_q[id]))
              ? 32'(track_relative) - 32'(start) : 32'(remain_q[id]))));
        end
        if (track_busy_q && track_released_q) begin
          a_ahead_none : assert (id_ahead_q[id] == '0);
        end
      end
    end
  end

  // Each beat still due of an ID has its slot, owned and empty
  for (genvar id = 0; id < IDS; id++) begin : g_due
    for (genvar k = 0; k < ROB_BEATS; k++) begin : g_beat
      logic [RD_ROB_IDX_W-1:0] slot;

      assign slot = RD_ROB_IDX_W'((32'(next_slot_q[id]) + k) % ROB_BEATS);

      always_comb begin
        if (rst_n && k < 32'(remain_q[id])) begin
          a_id_slot :
          assert (owned_q[slot] && owner_q[slot] == SMO_AXI_ID_W'(id) && !filled_q[slot]);
        end
      end
    end
  end

  for (genvar slot = 0; slot < ROB_BEATS; slot++) begin : g_slot_inv
    logic [RD_ROB_IDX_W-1:0] relative;

    assign relative = RD_ROB_IDX_W'((32'(slot) + ROB_BEATS - 32'(head_q)) % ROB_BEATS);

    always_comb begin
      if (rst_n) begin
        a_owned_from_head : assert (owned_q[slot] == (32'(relative) < 32'(reserved_q)));
      end
      // The last missing beats can still be in the input register and the
      // write stage for two cycles
      if (rst_n && all_there && !track_released_q && relative <= track_relative) begin
        a_there_filled :
        assert (filled_q[slot] || (there_age_q == '0 && beat_s0_q
            && beat_slot_s0_q == RD_ROB_IDX_W'(slot)) || (32'(there_age_q) <= 1 && beat_s1_q
            && beat_slot_s1_q == RD_ROB_IDX_W'(slot)));
      end
    end
  end

  // Once all is there the head is valid from the second cycle and the
  // release runs at a beat a cycle unless the output queue is full
  always_comb begin
    if (rst_n && all_there && !track_released_q) begin
      if (32'(there_age_q) >= 2) begin
        a_there_head : assert (u_dut.head_valid_q);
      end
      if (32'(there_age_q) >= 3) begin
        a_there_flow : assert (u_dut.item_valid_s1 || 32'(out_count) >= 2);
      end
    end
  end

  // Where the tracked beat is
  always_comb begin
    if (rst_n && track_busy_q) begin
      a_track_first_last :
      assert (track_first_q == (track_offset_q == '0)
          && track_last_q == (track_offset_q == track_meta_q.beats - 1'b1));
      a_track_offset : assert (track_offset_q < track_meta_q.beats);
      a_track_s0 :
      assert (!track_s0_q || (track_arrived_q && beat_s0_q
          && beat_slot_s0_q == track_slot_q && u_dut.r_data_s0 == track_data_q
          && u_dut.r_err_s0 == track_err_q));
      a_track_write :
      assert (!track_s1_q || (track_arrived_q && !track_s0_q && beat_s1_q
          && beat_slot_s1_q == track_slot_q && u_dut.r_data_s1 == track_data_q
          && u_dut.r_err_s1 == track_err_q));
      a_track_order_phase :
      assert ((!track_arrived_q || track_reserved_q)
          && (!track_released_q || (track_arrived_q && !track_s0_q && !track_s1_q)));
      if (!track_released_q) begin
        a_track_entry :
        assert (32'(track_entry_q) < 32'(u_dut.meta_count)
            && meta_entry[track_entry_q] == track_meta_q
            && (track_entry_q != '0 || u_dut.beat_cnt_q <= track_offset_q));
        a_track_out_ahead :
        assert (32'(track_out_ahead_q) + 32'(u_dut.beat_cnt_q)
            == 32'(out_count) + 32'(u_dut.item_valid_s1) + 32'(meta_items[track_entry_q])
            + 32'(track_offset_q));
        if (!track_reserved_q) begin
          a_track_unreserved :
          assert (32'(track_reserve_ahead_q) + 32'(reserved_q)
              + 32'(u_dut.beat_cnt_q) == 32'(meta_beats[track_entry_q]) + 32'(track_offset_q));
        end else begin
          a_track_reserved :
          assert (32'(meta_beats[track_entry_q]) + 32'(track_offset_q)
              < 32'(reserved_q) + 32'(u_dut.beat_cnt_q)
              && track_relative == RD_ROB_IDX_W'(beats_before) && owned_q[track_slot_q]);
        end
        if (track_reserved_q && !track_arrived_q) begin
          a_track_due :
          assert (owner_q[track_slot_q] == track_id_q
              && track_index_q < remain_q[track_id_q] && !filled_q[track_slot_q]
              && 32'(track_slot_q) == (32'(next_slot_q[track_id_q]) + 32'(track_index_q))
              % ROB_BEATS);
        end
        if (track_arrived_q && !track_s0_q && !track_s1_q) begin
          a_track_stored :
          assert (filled_q[track_slot_q]
              && u_dut.u_ram.g_flops.mem_q[track_slot_q] == track_data_q
              && u_dut.rob_err_q[track_slot_q] == track_err_q);
        end
      end else begin
        a_track_queued :
        assert (32'(track_out_ahead_q) < 32'(out_count) + 32'(u_dut.item_valid_s1));
        if (track_out_ahead_q == out_count) begin
          a_track_s1 : assert (u_dut.item_valid_s1 && item_is_tracked(u_dut.out_push_item));
        end else begin
          a_track_out : assert (item_is_tracked(out_entry));
        end
      end
    end
  end

endmodule
