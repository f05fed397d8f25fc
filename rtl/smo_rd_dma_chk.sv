// Assertions for smo_rd_dma, attached by the bind statement at the end
module smo_rd_dma_chk
  import smo_pkg::*;
  import smo_rd_dma_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    m_axi_arvalid,
    input logic                                    m_axi_arready,
    input logic             [    SMO_AXI_ID_W-1:0] m_axi_arid,
    input smo_addr_t                               m_axi_araddr,
    input logic             [   SMO_AXI_LEN_W-1:0] m_axi_arlen,
    input logic                                    m_axi_rvalid,
    input logic                                    m_axi_rready,
    input logic             [    SMO_AXI_ID_W-1:0] m_axi_rid,
    input logic                                    m_axi_rlast,
    input logic                                    jobq_rd_ctl_req_valid,
    input logic                                    jobq_rd_ctl_req_ready,
    input smo_rd_ctl_req_t                         jobq_rd_ctl_req,
    input logic                                    rd_jobq_ctl_beat_valid,
    input logic                                    rd_jobq_ctl_beat_ready,
    input smo_rd_ctl_beat_t                        rd_jobq_ctl_beat,
    input logic                                    jobq_rd_cmd_valid,
    input logic                                    jobq_rd_cmd_ready,
    input smo_prb_cmd_t                            jobq_rd_cmd,
    input logic                                    rd_jobq_abort_valid,
    input smo_slot_t                               rd_jobq_abort,
    input logic                                    rd_tile_data_valid,
    input logic                                    rd_tile_data_ready,
    input smo_rd_data_t                            rd_tile_data,
    input logic             [      RD_CMD_IDX_W:0] store_count_q,
    input logic                                    plan_store_write,
    input logic                                    store_free,
    input logic             [       SMO_SLOTS-1:0] slot_drop_q,
    input logic                                    issue_rob_meta_valid,
    input logic                                    rob_issue_meta_ready,
    input logic                                    issue_rob_alloc_valid,
    input smo_rd_alloc_t                           issue_rob_alloc,
    input logic             [SMO_AXI_READ_IDS-1:0] rob_issue_id_busy,
    input logic                                    idft_rd_scr_req_valid,
    input logic                                    idft_rd_scr_req_ready,
    input smo_scr_rd_req_t                         idft_rd_scr_req,
    input logic                                    rd_idft_scr_beat_valid,
    input logic                                    rd_idft_scr_beat_ready,
    input smo_scr_rd_beat_t                        rd_idft_scr_beat
);

  localparam int unsigned MAX_LEN = RD_MAX_BURST - 1;
  localparam int unsigned PAGE_BEATS = 64;

  // Beats left per outstanding read ID
  logic [RD_BEATS_W-1:0] beats_left_q[SMO_AXI_READ_IDS];
  logic [SMO_AXI_READ_IDS-1:0] ar_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < SMO_AXI_READ_IDS; id++) begin
        beats_left_q[id] <= '0;
      end
      ar_pending_q <= '0;
    end else begin
      if (m_axi_rvalid && m_axi_rready) begin
        beats_left_q[m_axi_rid] <= beats_left_q[m_axi_rid] - 1'b1;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        beats_left_q[m_axi_arid] <= RD_BEATS_W'(m_axi_arlen) + 1'b1;
        ar_pending_q[m_axi_arid] <= 1'b1;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        ar_pending_q[m_axi_rid] <= 1'b0;
      end
    end
  end

  // Tile stream position
  logic [RD_BEATS_W-1:0] tile_beat_q;
  logic [RD_BEATS_W-1:0] tile_beats;
  logic [SMO_PRB_W:0] chan_last_q;
  logic [SMO_PRB_W:0] chan_prev_q;
  logic [SMO_PRB_W:0] data_tag;

  always_comb begin
    if (rd_tile_data.kind == SMO_RD_CHAN) begin
      tile_beats = RD_BEATS_W'({rd_tile_data.cmd.n_layers, 1'b0});
    end else if (PRECODER && rd_tile_data.cmd.precode) begin
      tile_beats = RD_BEATS_W'(SMO_LSYM_TILE_BEATS);
    end else begin
      tile_beats = RD_BEATS_W'(SMO_IQ_TILE_BEATS);
    end
  end
  assign data_tag = {rd_tile_data.cmd.slot, rd_tile_data.cmd.prb};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_beat_q <= '0;
      chan_last_q <= '1;
      chan_prev_q <= '1;
    end else if (rd_tile_data_valid && rd_tile_data_ready && rd_kind_is_data(
            rd_tile_data.kind
        )) begin
      tile_beat_q <= rd_tile_data.last ? '0 : tile_beat_q + 1'b1;
      if (rd_tile_data.kind == SMO_RD_CHAN && rd_tile_data.first) begin
        chan_last_q <= data_tag;
        chan_prev_q <= chan_last_q;
      end
    end
  end

  // AXI read address channel
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid
      && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 32'(m_axi_arlen) <= MAX_LEN)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr[5:0] == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 32'(m_axi_araddr[11:6]) + 32'(m_axi_arlen) < PAGE_BEATS)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && m_axi_arready |-> !ar_pending_q[m_axi_arid])
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_axi_arvalid && !m_axi_rready
      && !rd_tile_data_valid && !rd_jobq_ctl_beat_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end

  // AXI read data channel: rready stays up, beats belong to an open burst
  a_rready_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rready |=> m_axi_rready)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_r_open_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready |-> ar_pending_q[m_axi_rid] && rob_issue_id_busy[m_axi_rid])
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready |-> m_axi_rlast == (beats_left_q[m_axi_rid] == 1))
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end

  // A burst that was not raised keeps its ID busy, and the ID is not open on
  // the bus, until the last of its bad beats. Only a data burst is held back.
  a_unread_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rob.unread_valid_q |-> rob_issue_id_busy[u_rob.unread_id_q]
      && !ar_pending_q[u_rob.unread_id_q])
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_unread_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_issue.issue_rob_unread_valid |-> u_issue.skid_data_q && !u_rob.unread_valid_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end

  // Input streams from jobq
  a_ctl_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_rd_ctl_req_valid && !jobq_rd_ctl_req_ready |=> jobq_rd_ctl_req_valid
      && $stable(
      jobq_rd_ctl_req
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_rd_cmd_valid && !jobq_rd_cmd_ready |=> jobq_rd_cmd_valid && $stable(
      jobq_rd_cmd
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_cmd_layers :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_rd_cmd_valid && !jobq_rd_cmd.eoj |-> jobq_rd_cmd.n_layers inside {[1 : SMO_LAYERS]})
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_ctl_req_kind :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_rd_ctl_req_valid |-> rd_kind_is_ctl(
      jobq_rd_ctl_req.kind
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end

  // Output streams
  a_ctl_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_jobq_ctl_beat_valid && !rd_jobq_ctl_beat_ready |=> rd_jobq_ctl_beat_valid
      && $stable(
      rd_jobq_ctl_beat
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_tile_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_tile_data_valid && !rd_tile_data_ready |=> rd_tile_data_valid && $stable(
      rd_tile_data
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_tile_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_tile_data_valid |-> rd_tile_data.kind inside {SMO_RD_CHAN, SMO_RD_IQ, SMO_RD_EOJ})
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_tile_first :
  assert property (@(posedge clk) disable iff (!rst_n) rd_tile_data_valid && rd_kind_is_data(
      rd_tile_data.kind
  ) |-> rd_tile_data.first == (tile_beat_q == '0))
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_tile_last :
  assert property (@(posedge clk) disable iff (!rst_n) rd_tile_data_valid && rd_kind_is_data(
      rd_tile_data.kind
  ) |-> rd_tile_data.last == (tile_beat_q == tile_beats - 1'b1))
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_eoj_between_tiles :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_tile_data_valid && rd_tile_data.kind == SMO_RD_EOJ
      |-> tile_beat_q == '0 && rd_tile_data.cmd.eoj)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_data_not_eoj :
  assert property (@(posedge clk) disable iff (!rst_n) rd_tile_data_valid && rd_kind_is_data(
      rd_tile_data.kind
  ) |-> !rd_tile_data.cmd.eoj)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  // The IQ of a PRB follows the channel of that PRB and at most the channel
  // of the next one
  a_iq_after_chan :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_tile_data_valid && rd_tile_data.kind == SMO_RD_IQ && rd_tile_data.first
      |-> data_tag == chan_last_q || data_tag == chan_prev_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end

  // Internal bookkeeping
  a_store_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(store_count_q) <= RD_CMD_ENTRIES)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_store_write :
  assert property (@(posedge clk) disable iff (!rst_n) plan_store_write |-> store_free)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_meta_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_rob_meta_valid |-> rob_issue_meta_ready)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_alloc_free_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_rob_alloc_valid |-> !rob_issue_id_busy[issue_rob_alloc.id])
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_abort_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_jobq_abort_valid |-> slot_drop_q[rd_jobq_abort])
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_abort_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_jobq_abort_valid |=> !(rd_jobq_abort_valid && $stable(
      rd_jobq_abort
  )))
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end

  // Reorder buffer: a beat lands only in an empty reserved slot, reserved
  // slots never exceed the buffer, and the output queue is never pushed full
  a_rob_free :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(u_issue.rob_free_q) <= SMO_ROB_BEATS)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_rob_write_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rob.r_valid_s1 |-> !u_rob.rob_valid_q[u_rob.r_ptr_s1])
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_rob_held :
  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(
      u_rob.rob_valid_q
  )) + 32'(u_issue.rob_free_q) <= SMO_ROB_BEATS)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rob.head_valid_q == u_rob.rob_valid_q[u_rob.rob_head_q])
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) u_rob.item_valid_s1 |-> u_rob.out_in_ready)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end

  // R pipeline: every looked-up beat is written the next cycle, the RAM gets
  // the same write address as the valid bits, and the RAM read address
  // equals the head whenever the RAM is read
  a_rob_lookup_written :
  assert property (@(posedge clk) disable iff (!rst_n) u_rob.r_valid_s0 |=> u_rob.r_valid_s1)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_rob_write_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rob.r_valid_s1 |-> u_rob.r_addr_s1 == u_rob.r_ptr_s1)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_rob_read_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rob.read_s0 |-> u_rob.ram_rd_addr_q == u_rob.rob_head_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end

  // Reorder buffer properties also proved formally (dv/formal/rd_dma). We keep
  // our own owner per slot and check that each beat lands in a slot of its
  // own burst, once, and that slots are released in order, each once.
  localparam int unsigned ROB_ITEM_W = 16;
  localparam int unsigned ROB_PROGRESS_LATENCY = 4;

  logic [SMO_ROB_BEATS-1:0] rob_owned_q;
  logic [SMO_ROB_BEATS-1:0] rob_filled_q;
  logic [ SMO_AXI_ID_W-1:0] rob_owner_q         [   SMO_ROB_BEATS];
  logic [ RD_ROB_IDX_W-1:0] rob_next_slot_q     [SMO_AXI_READ_IDS];
  logic [   RD_BEATS_W-1:0] rob_remain_q        [SMO_AXI_READ_IDS];
  logic [ RD_ROB_IDX_W-1:0] rob_head_q;
  logic                     rob_beat_s0_q;
  logic [ RD_ROB_IDX_W-1:0] rob_beat_slot_s0_q;
  logic                     rob_beat_last_s0_q;
  logic                     rob_beat_s1_q;
  logic [ RD_ROB_IDX_W-1:0] rob_beat_slot_s1_q;
  logic                     rob_beat_last_s1_q;
  logic                     rob_alloc_free;
  logic                     rob_beat;
  logic                     rob_unread_beat;
  logic [ SMO_AXI_ID_W-1:0] rob_beat_id;
  logic                     rob_beat_last;
  logic                     rob_pop;
  logic [   ROB_ITEM_W-1:0] rob_unreserved_q;
  logic [   ROB_ITEM_W-1:0] rob_items_q;
  logic [   ROB_ITEM_W-1:0] rob_unreserved_left;
  logic [   ROB_ITEM_W-1:0] rob_items_left;
  logic [   ROB_ITEM_W-1:0] rob_meta_items;
  logic [   ROB_ITEM_W-1:0] rob_alloc_len;

  function automatic logic [RD_ROB_IDX_W-1:0] rob_step(logic [RD_ROB_IDX_W-1:0] slot,
                                                       int unsigned k);
    int unsigned sum = int'(slot) + k;
    return RD_ROB_IDX_W'(sum >= SMO_ROB_BEATS ? sum - SMO_ROB_BEATS : sum);
  endfunction

  // A beat is one taken on R or one of a burst that was not raised
  assign rob_unread_beat = u_rob.unread_valid_q && !(m_axi_rvalid && m_axi_rready);
  assign rob_beat = m_axi_rvalid && m_axi_rready || rob_unread_beat;
  assign rob_beat_id = rob_unread_beat ? u_rob.unread_id_q : m_axi_rid;
  assign rob_beat_last = rob_unread_beat ? u_rob.unread_left_q == '0 : m_axi_rlast;
  assign rob_pop = u_rob.rob_top_out_valid && u_rob.top_rob_out_ready;
  assign rob_alloc_len = ROB_ITEM_W'(u_issue.burst_len);
  assign rob_unreserved_left = rob_unreserved_q - (issue_rob_alloc_valid ? rob_alloc_len : '0);
  assign rob_items_left = rob_items_q - ROB_ITEM_W'(rob_pop);

  // A request of n beats leaves as n items, a marker as one
  always_comb begin
    rob_meta_items = '0;
    if (issue_rob_meta_valid) begin
      rob_meta_items = u_rob.issue_rob_meta.beats == '0 ? ROB_ITEM_W'(1)
          : ROB_ITEM_W'(u_rob.issue_rob_meta.beats);
    end
  end

  always_comb begin
    rob_alloc_free = 1'b1;
    for (int k = 0; k < int'(RD_MAX_BURST); k++) begin
      if (k < int'(rob_alloc_len) && rob_owned_q[rob_step(issue_rob_alloc.rob_ptr, k)]) begin
        rob_alloc_free = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_owned_q <= '0;
      rob_filled_q <= '0;
      rob_head_q <= '0;
      rob_beat_s0_q <= 1'b0;
      rob_beat_s1_q <= 1'b0;
      rob_unreserved_q <= '0;
      rob_items_q <= '0;
      for (int id = 0; id < SMO_AXI_READ_IDS; id++) begin
        rob_next_slot_q[id] <= '0;
        rob_remain_q[id] <= '0;
      end
    end else begin
      rob_beat_s0_q <= rob_beat;
      rob_beat_s1_q <= rob_beat_s0_q;
      rob_unreserved_q <= rob_unreserved_left
          + (issue_rob_meta_valid ? ROB_ITEM_W'(u_rob.issue_rob_meta.beats) : '0);
      rob_items_q <= rob_items_left + rob_meta_items;
      if (issue_rob_alloc_valid) begin
        rob_next_slot_q[issue_rob_alloc.id] <= issue_rob_alloc.rob_ptr;
        rob_remain_q[issue_rob_alloc.id] <= RD_BEATS_W'(rob_alloc_len);
        for (int k = 0; k < int'(RD_MAX_BURST); k++) begin
          if (k < int'(rob_alloc_len)) begin
            rob_owned_q[rob_step(issue_rob_alloc.rob_ptr, k)] <= 1'b1;
            rob_owner_q[rob_step(issue_rob_alloc.rob_ptr, k)] <= issue_rob_alloc.id;
          end
        end
      end
      if (rob_beat) begin
        rob_next_slot_q[rob_beat_id] <= rob_step(rob_next_slot_q[rob_beat_id], 1);
        rob_remain_q[rob_beat_id] <= rob_remain_q[rob_beat_id] - 1'b1;
      end
      if (rob_beat_s1_q) begin
        rob_filled_q[rob_beat_slot_s1_q] <= 1'b1;
      end
      if (u_rob.rob_issue_release) begin
        rob_head_q <= rob_step(rob_head_q, 1);
        rob_owned_q[rob_head_q] <= 1'b0;
        rob_filled_q[rob_head_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rob_beat) begin
      rob_beat_slot_s0_q <= rob_next_slot_q[rob_beat_id];
      rob_beat_last_s0_q <= rob_beat_last;
    end
    if (rob_beat_s0_q) begin
      rob_beat_slot_s1_q <= rob_beat_slot_s0_q;
      rob_beat_last_s1_q <= rob_beat_last_s0_q;
    end
  end

  a_rob_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) issue_rob_alloc_valid |-> rob_alloc_free)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  // The lookup finds the beat's own slot, from the table or through the
  // bypass, and the bypass only joins two beats of one burst. The write
  // stage writes only a slot reserved for its ID and still empty.
  a_rob_beat_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rob.r_valid_s0 |-> rob_beat_s0_q && u_rob.r_ptr_s0 == rob_beat_slot_s0_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_rob_bypass_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rob.r_valid_s0 && u_rob.r_bypass_s0 |-> rob_beat_s1_q && !rob_beat_last_s1_q
      && u_rob.r_id_s1 == u_rob.r_id_s0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_rob_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rob.r_valid_s1 |-> rob_beat_s1_q && u_rob.r_ptr_s1 == rob_beat_slot_s1_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_rob_slot_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rob.r_valid_s1 |-> rob_owned_q[u_rob.r_ptr_s1]
      && rob_owner_q[u_rob.r_ptr_s1] == u_rob.r_id_s1 && !rob_filled_q[u_rob.r_ptr_s1])
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_rob_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rob.rob_issue_release |-> u_rob.rob_head_q == rob_head_q && rob_filled_q[rob_head_q])
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_rob_no_extra_item :
  assert property (@(posedge clk) disable iff (!rst_n) rob_pop |-> rob_items_q != '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end

  // Tracked beat: one beat of the next request taken while none is tracked,
  // at an offset that moves on with each request. It must leave as the item
  // its request position says, with its own data, error and tags.
  logic                            rob_track_busy_q;
  logic                            rob_track_reserved_q;
  logic                            rob_track_arrived_q;
  logic         [  ROB_ITEM_W-1:0] rob_track_reserve_ahead_q;
  logic         [  ROB_ITEM_W-1:0] rob_track_out_ahead_q;
  logic         [SMO_AXI_ID_W-1:0] rob_track_id_q;
  logic         [  RD_BEATS_W-1:0] rob_track_index_q;
  smo_rd_meta_t                    rob_track_meta_q;
  logic                            rob_track_first_q;
  logic                            rob_track_last_q;
  smo_beat_t                       rob_track_data_q;
  logic                            rob_track_err_q;
  logic         [  RD_BEATS_W-1:0] rob_track_turn_q;
  logic         [  RD_BEATS_W-1:0] rob_id_ahead_q            [SMO_AXI_READ_IDS];
  logic         [  RD_BEATS_W-1:0] rob_track_offset;
  logic                            rob_track_start;
  logic                            rob_track_in_burst;
  logic                            rob_track_beat;
  logic                            rob_track_leaves;
  logic         [  ROB_ITEM_W-1:0] rob_missing;
  logic                            rob_all_there;
  logic         [             2:0] rob_there_age_q;

  assign rob_track_offset = rob_track_turn_q < u_rob.issue_rob_meta.beats
      ? rob_track_turn_q : u_rob.issue_rob_meta.beats - 1'b1;
  assign rob_track_start = !rob_track_busy_q && issue_rob_meta_valid
      && u_rob.issue_rob_meta.beats != '0;
  assign rob_track_in_burst = rob_track_busy_q && !rob_track_reserved_q && issue_rob_alloc_valid
      && rob_track_reserve_ahead_q < rob_alloc_len;
  assign rob_track_beat = rob_track_busy_q && rob_track_reserved_q && !rob_track_arrived_q
      && rob_beat && rob_beat_id == rob_track_id_q && rob_track_index_q == '0;
  assign rob_track_leaves = rob_track_busy_q && rob_pop && rob_track_out_ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_track_busy_q <= 1'b0;
      rob_track_reserved_q <= 1'b0;
      rob_track_arrived_q <= 1'b0;
      rob_track_reserve_ahead_q <= '0;
      rob_track_out_ahead_q <= '0;
      rob_track_id_q <= '0;
      rob_track_index_q <= '0;
      rob_track_turn_q <= '0;
      for (int id = 0; id < SMO_AXI_READ_IDS; id++) begin
        rob_id_ahead_q[id] <= '0;
      end
    end else if (rob_track_start) begin
      rob_track_busy_q <= 1'b1;
      rob_track_reserved_q <= 1'b0;
      rob_track_arrived_q <= 1'b0;
      rob_track_reserve_ahead_q <= rob_unreserved_left + ROB_ITEM_W'(rob_track_offset);
      rob_track_out_ahead_q <= rob_items_left + ROB_ITEM_W'(rob_track_offset);
      rob_track_turn_q <= rob_track_turn_q + 1'b1;
      for (int id = 0; id < SMO_AXI_READ_IDS; id++) begin
        if (issue_rob_alloc_valid && issue_rob_alloc.id == SMO_AXI_ID_W'(id)) begin
          rob_id_ahead_q[id] <= RD_BEATS_W'(rob_alloc_len);
        end else begin
          rob_id_ahead_q[id] <= rob_remain_q[id]
              - RD_BEATS_W'(rob_beat && rob_beat_id == SMO_AXI_ID_W'(id));
        end
      end
    end else if (rob_track_busy_q) begin
      if (!rob_track_reserved_q && issue_rob_alloc_valid) begin
        if (rob_track_in_burst) begin
          rob_track_reserved_q <= 1'b1;
          rob_track_id_q <= issue_rob_alloc.id;
          rob_track_index_q <= RD_BEATS_W'(rob_track_reserve_ahead_q);
        end else begin
          rob_track_reserve_ahead_q <= rob_track_reserve_ahead_q - rob_alloc_len;
        end
      end
      for (int id = 0; id < SMO_AXI_READ_IDS; id++) begin
        if (issue_rob_alloc_valid && issue_rob_alloc.id == SMO_AXI_ID_W'(id)) begin
          if (rob_track_reserved_q) begin
            rob_id_ahead_q[id] <= '0;
          end else if (rob_track_in_burst) begin
            rob_id_ahead_q[id] <= RD_BEATS_W'(rob_track_reserve_ahead_q);
          end else begin
            rob_id_ahead_q[id] <= RD_BEATS_W'(rob_alloc_len);
          end
        end else if (rob_beat && rob_beat_id == SMO_AXI_ID_W'(id) && rob_id_ahead_q[id] != '0) begin
          rob_id_ahead_q[id] <= rob_id_ahead_q[id] - 1'b1;
        end
      end
      if (rob_track_reserved_q && !rob_track_arrived_q && rob_beat
          && rob_beat_id == rob_track_id_q) begin
        if (rob_track_index_q == '0) begin
          rob_track_arrived_q <= 1'b1;
        end else begin
          rob_track_index_q <= rob_track_index_q - 1'b1;
        end
      end
      if (rob_pop) begin
        if (rob_track_out_ahead_q == '0) begin
          rob_track_busy_q <= 1'b0;
        end else begin
          rob_track_out_ahead_q <= rob_track_out_ahead_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rob_track_start) begin
      rob_track_meta_q  <= u_rob.issue_rob_meta;
      rob_track_first_q <= rob_track_offset == '0;
      rob_track_last_q  <= rob_track_offset == u_rob.issue_rob_meta.beats - 1'b1;
    end
    if (rob_track_beat) begin
      rob_track_data_q <= rob_unread_beat ? u_rob.r_data_s0 : u_rob.m_axi_rdata;
      rob_track_err_q  <= rob_unread_beat || u_rob.m_axi_rresp[1];
    end
  end

  always_comb begin
    rob_missing = '0;
    if (!rob_track_reserved_q) begin
      rob_missing = rob_track_reserve_ahead_q + 1'b1;
    end else if (!rob_track_arrived_q) begin
      rob_missing = ROB_ITEM_W'(1);
    end
    for (int id = 0; id < SMO_AXI_READ_IDS; id++) begin
      rob_missing = rob_missing + ROB_ITEM_W'(rob_id_ahead_q[id]);
    end
  end

  assign rob_all_there = rob_track_busy_q && rob_missing == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_there_age_q <= '0;
    end else if (!rob_all_there) begin
      rob_there_age_q <= '0;
    end else if (int'(rob_there_age_q) < ROB_PROGRESS_LATENCY) begin
      rob_there_age_q <= rob_there_age_q + 1'b1;
    end
  end

  a_rob_track_arrived :
  assert property (@(posedge clk) disable iff (!rst_n) rob_track_leaves |-> rob_track_arrived_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_rob_track_item :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_track_leaves |-> u_rob.rob_top_out.data == rob_track_data_q
      && u_rob.rob_top_out.err == rob_track_err_q
      && u_rob.rob_top_out.kind == rob_track_meta_q.kind
      && u_rob.rob_top_out.slot == rob_track_meta_q.slot
      && u_rob.rob_top_out.cmd_idx == rob_track_meta_q.cmd_idx
      && u_rob.rob_top_out.symbol == rob_track_meta_q.symbol
      && u_rob.rob_top_out.data_symbol == rob_track_meta_q.data_symbol
      && u_rob.rob_top_out.silent == rob_track_meta_q.silent
      && u_rob.rob_top_out.first == rob_track_first_q
      && u_rob.rob_top_out.last == rob_track_last_q
      && u_rob.rob_top_out.retire == (rob_track_meta_q.retire && rob_track_last_q))
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end

  // From the fifth cycle after the last beat up to the tracked one is taken,
  // an item is offered every cycle until the tracked one has left
  a_rob_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_all_there && int'(rob_there_age_q) == ROB_PROGRESS_LATENCY |-> u_rob.rob_top_out_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end

  // Every beat taken reaches the lookup and the write stage, and an ID stays
  // busy while its burst has beats due
  a_rob_beat_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rob_beat_s0_q |-> u_rob.r_valid_s0) and (rob_beat_s1_q |-> u_rob.r_valid_s1))
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  for (genvar id = 0; id < SMO_AXI_READ_IDS; id++) begin : g_rob_id
    a_rob_id_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        rob_remain_q[id] != '0 |-> rob_issue_id_busy[id])
    else begin
      smo_chk_pkg::failed();
      $error("smo_rd_dma: assertion failed");
    end
  end

  // Scratch requests and beats hold until taken, an empty request is always the last, and a
  // request belongs to the job whose end-of-job waits
  a_scr_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_rd_scr_req_valid && !idft_rd_scr_req_ready |=> idft_rd_scr_req_valid
      && $stable(
      idft_rd_scr_req
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_scr_empty_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_rd_scr_req_valid && idft_rd_scr_req.empty |-> idft_rd_scr_req.last)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_scr_req_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_rd_scr_req_valid && idft_rd_scr_req_ready |-> idft_rd_scr_req.slot == u_plan.cur_slot_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  // Last end-of-job command taken, which is the one the planner holds
  logic eoj_failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eoj_failed_q <= 1'b0;
    end else if (jobq_rd_cmd_valid && jobq_rd_cmd_ready && jobq_rd_cmd.eoj) begin
      eoj_failed_q <= jobq_rd_cmd.eoj_status != SMO_ST_OK;
    end
  end

  // A failed job's end-of-job is never held for scratch reads, because smo_seq cancels phase 2 only
  // once that end-of-job reaches it. Once it has gone, the closing request must read nothing.
  a_scr_hold_ok :
  assert property (@(posedge clk) disable iff (!rst_n) u_plan.scr_hold |-> !eoj_failed_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: end-of-job with an error held for scratch reads");
  end
  a_scr_close_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_plan.scr_close && idft_rd_scr_req_valid |-> idft_rd_scr_req.empty)
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: scratch read after the end-of-job");
  end
  a_scr_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_idft_scr_beat_valid && !rd_idft_scr_beat_ready |=> rd_idft_scr_beat_valid
      && $stable(
      rd_idft_scr_beat
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end
  a_scr_beat_not_tile :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_idft_scr_beat_valid && rd_tile_data_valid))
  else begin
    smo_chk_pkg::failed();
    $error("smo_rd_dma: assertion failed");
  end

endmodule

bind smo_rd_dma smo_rd_dma_chk #(.PRECODER(PRECODER)) u_chk (.*);
