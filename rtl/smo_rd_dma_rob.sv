// Reorder buffer: R beats are written at the slot their burst reserved, in
// any order and interleaved across IDs, and leave strictly in request order.
// Every beat has its place before its burst is issued, so rready stays high.
// A beat looks up its ID's slot pointer in a stage of its own and is written
// one cycle later. A request list in issue order tells the release side how
// many beats each item has and which tags go with them. A burst that the
// issue side did not raise after a bad beat of its job gets its beats here,
// as bad beats, in cycles with no beat on R.
module smo_rd_dma_rob
  import smo_pkg::*;
  import smo_rd_dma_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 m_axi_rvalid,
    output logic                                 m_axi_rready,
    input  logic          [    SMO_AXI_ID_W-1:0] m_axi_rid,
    input  smo_beat_t                            m_axi_rdata,
    // Only bit 1 tells SLVERR and DECERR from OKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [                 1:0] m_axi_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 m_axi_rlast,
    input  logic                                 issue_rob_meta_valid,
    output logic                                 rob_issue_meta_ready,
    input  smo_rd_meta_t                         issue_rob_meta,
    input  logic                                 issue_rob_alloc_valid,
    input  smo_rd_alloc_t                        issue_rob_alloc,
    output logic          [SMO_AXI_READ_IDS-1:0] rob_issue_id_busy,
    output logic                                 rob_issue_release,
    output logic                                 rob_issue_bad_valid,
    output smo_slot_t                            rob_issue_bad_slot,
    output smo_rd_gen_t                          rob_issue_bad_generation,
    input  logic                                 issue_rob_unread_valid,
    output logic                                 rob_issue_unread_ready,
    input  logic          [    SMO_AXI_ID_W-1:0] issue_rob_unread_id,
    input  logic          [   SMO_AXI_LEN_W-1:0] issue_rob_unread_len,
    output logic                                 rob_top_err_valid,
    output smo_slot_t                            rob_top_err_slot,
    output smo_rd_gen_t                          rob_top_err_generation,
    output logic                                 rob_top_out_valid,
    input  logic                                 top_rob_out_ready,
    output smo_rd_out_t                          rob_top_out
);

  localparam int unsigned OUT_CNT_W = $clog2(RD_OUT_DEPTH + 1);
  localparam logic [RD_ROB_IDX_W-1:0] ROB_LAST = RD_ROB_IDX_W'(SMO_ROB_BEATS - 1);

  // Read ID table
  logic         [           RD_ROB_IDX_W-1:0] id_ptr_q        [SMO_AXI_READ_IDS];
  smo_slot_t                                  id_slot_q       [SMO_AXI_READ_IDS];
  logic         [       SMO_AXI_READ_IDS-1:0] id_data_q;
  smo_rd_gen_t  [       SMO_AXI_READ_IDS-1:0] id_generation_q;
  logic         [       SMO_AXI_READ_IDS-1:0] id_busy_q;

  // Beats of a burst that was not raised
  logic                                       unread_valid_q;
  logic         [           SMO_AXI_ID_W-1:0] unread_id_q;
  logic         [          SMO_AXI_LEN_W-1:0] unread_left_q;
  logic                                       r_beat;
  logic                                       unread_beat;

  // R intake, stage 0: input register and pointer lookup
  logic                                       r_valid_s0;
  logic         [           SMO_AXI_ID_W-1:0] r_id_s0;
  smo_beat_t                                  r_data_s0;
  logic                                       r_err_s0;
  logic                                       r_last_s0;
  logic                                       r_bypass_s0;
  logic         [           RD_ROB_IDX_W-1:0] r_ptr_s0;

  // R write, stage 1
  logic                                       r_valid_s1;
  logic         [           SMO_AXI_ID_W-1:0] r_id_s1;
  smo_beat_t                                  r_data_s1;
  logic                                       r_err_s1;
  logic         [           RD_ROB_IDX_W-1:0] r_ptr_s1;
  logic         [           RD_ROB_IDX_W-1:0] r_addr_s1;
  logic         [           RD_ROB_IDX_W-1:0] r_step_s1;

  // Beat state
  logic         [          SMO_ROB_BEATS-1:0] rob_valid_q;
  logic         [          SMO_ROB_BEATS-1:0] rob_err_q;

  // Release side
  logic                                       meta_valid;
  logic                                       meta_pop;
  smo_rd_meta_t                               meta_head;
  logic         [           RD_ROB_IDX_W-1:0] rob_head_q;
  logic         [             RD_BEATS_W-1:0] beat_cnt_q;
  logic                                       zero_item;
  logic                                       last_beat;
  logic                                       credit;
  logic                                       fire_s0;
  logic                                       read_s0;
  logic         [              SMO_SLOTS-1:0] rel_err_q;
  logic                                       head_err;
  logic                                       head_valid_q;
  logic         [           RD_ROB_IDX_W-1:0] rob_head_inc;
  logic         [           RD_ROB_IDX_W-1:0] rob_head_next;
  logic                                       head_valid_next;
  logic         [           RD_ROB_IDX_W-1:0] ram_rd_addr_q;

  logic                                       item_valid_s1;
  logic                                       item_data_s1;
  smo_rd_out_t                                item_s1;
  smo_rd_out_t                                out_push_item;
  smo_beat_t                                  ram_rd_data;
  logic         [              OUT_CNT_W-1:0] out_count;
  // The output queue is never pushed full because of the credit check; its
  // ready is only looked at by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       out_in_ready;
  logic         [$clog2(RD_META_DEPTH+1)-1:0] meta_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // rready rises after reset and stays high
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_rready <= 1'b0;
    end else begin
      m_axi_rready <= 1'b1;
    end
  end

  assign r_beat = m_axi_rvalid && m_axi_rready;

  // A bad data beat on R, with its job's slot and generation, stops the
  // issue side from raising further bursts of that job in the same cycle
  assign rob_issue_bad_valid = r_beat && m_axi_rresp[1] && id_data_q[m_axi_rid];
  assign rob_issue_bad_slot = id_slot_q[m_axi_rid];
  assign rob_issue_bad_generation = id_generation_q[m_axi_rid];

  // Bursts not raised, one at a time. Their beats take the cycles that R
  // leaves free and keep the data of the last beat taken.
  assign rob_issue_unread_ready = !unread_valid_q;
  assign unread_beat = unread_valid_q && !r_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unread_valid_q <= 1'b0;
      unread_id_q <= '0;
      unread_left_q <= '0;
    end else if (issue_rob_unread_valid) begin
      unread_valid_q <= 1'b1;
      unread_id_q <= issue_rob_unread_id;
      unread_left_q <= issue_rob_unread_len;
    end else if (unread_beat) begin
      unread_valid_q <= unread_left_q != '0;
      unread_left_q  <= unread_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s0 <= 1'b0;
    end else begin
      r_valid_s0 <= r_beat || unread_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_id_s0   <= '0;
      r_err_s0  <= 1'b0;
      r_last_s0 <= 1'b0;
    end else if (r_beat) begin
      r_id_s0   <= m_axi_rid;
      r_err_s0  <= m_axi_rresp[1];
      r_last_s0 <= m_axi_rlast;
    end else if (unread_beat) begin
      r_id_s0   <= unread_id_q;
      r_err_s0  <= 1'b1;
      r_last_s0 <= unread_left_q == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (r_beat) begin
      r_data_s0 <= m_axi_rdata;
    end
  end

  // Pointer lookup. The table is stepped from stage 1, so a beat that
  // follows one of its own ID straight on takes the stepped pointer from
  // stage 1 instead of the table.
  assign r_bypass_s0 = r_valid_s1 && r_id_s1 == r_id_s0;
  assign r_ptr_s0 = r_bypass_s0 ? r_step_s1 : id_ptr_q[r_id_s0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s1 <= 1'b0;
    end else begin
      r_valid_s1 <= r_valid_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_id_s1  <= '0;
      r_err_s1 <= 1'b0;
      r_ptr_s1 <= '0;
    end else if (r_valid_s0) begin
      r_id_s1  <= r_id_s0;
      r_err_s1 <= r_err_s0;
      r_ptr_s1 <= r_ptr_s0;
    end
  end

  // The RAM write address has a register of its own, loaded every cycle,
  // so that the 40 macro address pins load a net apart from the pointer
  // step, the valid bits and the head compare. The different enable keeps
  // synthesis from merging it with r_ptr_s1.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_addr_s1 <= '0;
    end else begin
      r_addr_s1 <= r_ptr_s0;
    end
  end

  always_ff @(posedge clk) begin
    r_data_s1 <= r_data_s0;
  end

  assign r_step_s1 = r_ptr_s1 == ROB_LAST ? '0 : r_ptr_s1 + 1'b1;

  // ID table: set by the issue side, stepped by each beat in stage 1, freed
  // by rlast in stage 0. An ID is handed out again at the earliest while its
  // last beat is in stage 1, and then the new pointer wins over that step.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < SMO_AXI_READ_IDS; id++) begin
        id_ptr_q[id]  <= '0;
        id_slot_q[id] <= '0;
      end
      id_data_q <= '0;
      id_generation_q <= '0;
    end else begin
      if (r_valid_s1) begin
        id_ptr_q[r_id_s1] <= r_step_s1;
      end
      if (issue_rob_alloc_valid) begin
        id_ptr_q[issue_rob_alloc.id] <= issue_rob_alloc.rob_ptr;
        id_slot_q[issue_rob_alloc.id] <= issue_rob_alloc.slot;
        id_data_q[issue_rob_alloc.id] <= issue_rob_alloc.data;
        id_generation_q[issue_rob_alloc.id] <= issue_rob_alloc.generation;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy_q <= '0;
    end else begin
      for (int id = 0; id < SMO_AXI_READ_IDS; id++) begin
        if (issue_rob_alloc_valid && issue_rob_alloc.id == SMO_AXI_ID_W'(id)) begin
          id_busy_q[id] <= 1'b1;
        end else if (r_valid_s0 && r_last_s0 && r_id_s0 == SMO_AXI_ID_W'(id)) begin
          id_busy_q[id] <= 1'b0;
        end
      end
    end
  end

  assign rob_issue_id_busy = id_busy_q;

  // Data read error, for the drop window of its slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_top_err_valid <= 1'b0;
      rob_top_err_slot <= '0;
      rob_top_err_generation <= '0;
    end else begin
      rob_top_err_valid <= r_valid_s0 && r_err_s0 && id_data_q[r_id_s0];
      rob_top_err_slot <= id_slot_q[r_id_s0];
      rob_top_err_generation <= id_generation_q[r_id_s0];
    end
  end

  // Beat storage
  smo_ram_1r1w #(
      .WIDTH(SMO_AXI_DATA_W),
      .DEPTH(SMO_ROB_BEATS)
  ) u_ram (
      .clk(clk),
      .wr_en(r_valid_s1),
      .wr_addr(r_addr_s1),
      .wr_data(r_data_s1),
      .rd_en(read_s0),
      .rd_addr(ram_rd_addr_q),
      .rd_data(ram_rd_data)
  );

  // A slot is written only while reserved and empty, and read only once
  // written, so set and clear never hit the same slot in one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_valid_q <= '0;
      rob_err_q   <= '0;
    end else begin
      if (read_s0) begin
        rob_valid_q[rob_head_q] <= 1'b0;
      end
      if (r_valid_s1) begin
        rob_valid_q[r_ptr_s1] <= 1'b1;
        rob_err_q[r_ptr_s1]   <= r_err_s1;
      end
    end
  end

  // Request list
  smo_fifo #(
      .WIDTH($bits(smo_rd_meta_t)),
      .DEPTH(RD_META_DEPTH)
  ) u_meta_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_rob_meta_valid),
      .in_ready(rob_issue_meta_ready),
      .in_data(issue_rob_meta),
      .out_valid(meta_valid),
      .out_ready(meta_pop),
      .out_data(meta_head),
      .count(meta_count)
  );

  // Release, stage 0: one beat or one marker a cycle while the output has room
  assign zero_item = meta_head.beats == '0;
  assign last_beat = beat_cnt_q == meta_head.beats - 1'b1;
  assign credit = 32'(out_count) + 32'(item_valid_s1) < RD_OUT_DEPTH;
  assign fire_s0 = meta_valid && credit && (zero_item || head_valid_q);
  assign read_s0 = fire_s0 && !zero_item;
  assign meta_pop = fire_s0 && (zero_item || last_beat);
  assign head_err = rob_err_q[rob_head_q];
  assign rob_issue_release = read_s0;

  // The head's valid bit is kept in a flop of its own, looked up one cycle
  // ahead for both possible next heads, so the 320-way lookup stays out of
  // the release decision
  assign rob_head_inc = rob_head_q == ROB_LAST ? '0 : rob_head_q + 1'b1;
  assign rob_head_next = read_s0 ? rob_head_inc : rob_head_q;
  assign head_valid_next = read_s0
      ? rob_valid_q[rob_head_inc] || (r_valid_s1 && r_ptr_s1 == rob_head_inc)
      : rob_valid_q[rob_head_q] || (r_valid_s1 && r_ptr_s1 == rob_head_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= head_valid_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_head_q <= '0;
    end else if (read_s0) begin
      rob_head_q <= rob_head_inc;
    end
  end

  // The RAM read address has a register of its own, so that the 40 macro
  // address pins do not load the head's net. It follows the head only while
  // the head's beat is there, which is the only time the RAM is read. A plain
  // copy of the head would be merged with it by synthesis.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_rd_addr_q <= '0;
    end else begin
      ram_rd_addr_q <= head_valid_next ? rob_head_next : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_cnt_q <= '0;
    end else if (meta_pop) begin
      beat_cnt_q <= '0;
    end else if (read_s0) begin
      beat_cnt_q <= beat_cnt_q + 1'b1;
    end
  end

  // Sticky per-slot error of released data beats, handed to the job's
  // end-of-job marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_err_q <= '0;
    end else if (fire_s0) begin
      if (meta_head.kind == SMO_RD_EOJ) begin
        rel_err_q[meta_head.slot] <= 1'b0;
      end else if (read_s0 && head_err && rd_kind_is_data(meta_head.kind)) begin
        rel_err_q[meta_head.slot] <= 1'b1;
      end
    end
  end

  // Release, stage 1: RAM data joins its tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_s1 <= 1'b0;
    end else begin
      item_valid_s1 <= fire_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (fire_s0) begin
      item_data_s1 <= !zero_item;
      item_s1.kind <= meta_head.kind;
      item_s1.scr <= meta_head.scr;
      item_s1.silent <= meta_head.silent;
      item_s1.retire <= meta_head.retire && (zero_item || last_beat);
      item_s1.err <= !zero_item && head_err;
      item_s1.first <= beat_cnt_q == '0;
      item_s1.last <= zero_item || last_beat;
      item_s1.read_error <= meta_head.kind == SMO_RD_EOJ && rel_err_q[meta_head.slot];
      item_s1.slot <= meta_head.slot;
      item_s1.symbol <= meta_head.symbol;
      item_s1.data_symbol <= meta_head.data_symbol;
      item_s1.cmd_idx <= meta_head.cmd_idx;
      item_s1.data <= '0;
    end
  end

  always_comb begin
    out_push_item = item_s1;
    out_push_item.data = item_data_s1 ? ram_rd_data : '0;
  end

  // Output queue, sized so that stage 0 runs at one beat a cycle
  smo_fifo #(
      .WIDTH($bits(smo_rd_out_t)),
      .DEPTH(RD_OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(item_valid_s1),
      .in_ready(out_in_ready),
      .in_data(out_push_item),
      .out_valid(rob_top_out_valid),
      .out_ready(top_rob_out_ready),
      .out_data(rob_top_out),
      .count(out_count)
  );

endmodule
