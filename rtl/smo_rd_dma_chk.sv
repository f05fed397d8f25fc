// Assertions for smo_rd_dma, attached by the bind statement at the end
module smo_rd_dma_chk
  import smo_pkg::*;
  import smo_rd_dma_pkg::*;
(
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
    input logic             [SMO_AXI_READ_IDS-1:0] rob_issue_id_busy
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

  assign tile_beats = rd_tile_data.kind == SMO_RD_CHAN ?
      RD_BEATS_W'({rd_tile_data.cmd.n_layers, 1'b0}) : RD_BEATS_W'(SMO_IQ_TILE_BEATS);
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
  ));
  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 32'(m_axi_arlen) <= MAX_LEN);
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr[5:0] == '0);
  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 32'(m_axi_araddr[11:6]) + 32'(m_axi_arlen) < PAGE_BEATS);
  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && m_axi_arready |-> !ar_pending_q[m_axi_arid]);
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_axi_arvalid && !m_axi_rready
      && !rd_tile_data_valid && !rd_jobq_ctl_beat_valid);

  // AXI read data channel: rready stays up, beats belong to an open burst
  a_rready_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rready |=> m_axi_rready);
  a_r_open_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready |-> ar_pending_q[m_axi_rid] && rob_issue_id_busy[m_axi_rid]);
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready |-> m_axi_rlast == (beats_left_q[m_axi_rid] == 1));

  // Input streams from jobq
  a_ctl_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_rd_ctl_req_valid && !jobq_rd_ctl_req_ready |=> jobq_rd_ctl_req_valid
      && $stable(
      jobq_rd_ctl_req
  ));
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_rd_cmd_valid && !jobq_rd_cmd_ready |=> jobq_rd_cmd_valid && $stable(
      jobq_rd_cmd
  ));
  a_cmd_layers :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_rd_cmd_valid && !jobq_rd_cmd.eoj |-> jobq_rd_cmd.n_layers inside {[1 : SMO_LAYERS]});
  a_ctl_req_kind :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_rd_ctl_req_valid |-> rd_kind_is_ctl(
      jobq_rd_ctl_req.kind
  ));

  // Output streams
  a_ctl_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_jobq_ctl_beat_valid && !rd_jobq_ctl_beat_ready |=> rd_jobq_ctl_beat_valid
      && $stable(
      rd_jobq_ctl_beat
  ));
  a_tile_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_tile_data_valid && !rd_tile_data_ready |=> rd_tile_data_valid && $stable(
      rd_tile_data
  ));
  a_tile_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_tile_data_valid |-> rd_tile_data.kind inside {SMO_RD_CHAN, SMO_RD_IQ, SMO_RD_EOJ});
  a_tile_first :
  assert property (@(posedge clk) disable iff (!rst_n) rd_tile_data_valid && rd_kind_is_data(
      rd_tile_data.kind
  ) |-> rd_tile_data.first == (tile_beat_q == '0));
  a_tile_last :
  assert property (@(posedge clk) disable iff (!rst_n) rd_tile_data_valid && rd_kind_is_data(
      rd_tile_data.kind
  ) |-> rd_tile_data.last == (tile_beat_q == tile_beats - 1'b1));
  a_eoj_between_tiles :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_tile_data_valid && rd_tile_data.kind == SMO_RD_EOJ
      |-> tile_beat_q == '0 && rd_tile_data.cmd.eoj);
  a_data_not_eoj :
  assert property (@(posedge clk) disable iff (!rst_n) rd_tile_data_valid && rd_kind_is_data(
      rd_tile_data.kind
  ) |-> !rd_tile_data.cmd.eoj);
  // The IQ of a PRB follows the channel of that PRB and at most the channel
  // of the next one
  a_iq_after_chan :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_tile_data_valid && rd_tile_data.kind == SMO_RD_IQ && rd_tile_data.first
      |-> data_tag == chan_last_q || data_tag == chan_prev_q);

  // Internal bookkeeping
  a_store_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(store_count_q) <= RD_CMD_ENTRIES);
  a_store_write :
  assert property (@(posedge clk) disable iff (!rst_n) plan_store_write |-> store_free);
  a_meta_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_rob_meta_valid |-> rob_issue_meta_ready);
  a_alloc_free_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_rob_alloc_valid |-> !rob_issue_id_busy[issue_rob_alloc.id]);
  a_abort_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_jobq_abort_valid |-> slot_drop_q[rd_jobq_abort]);
  a_abort_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_jobq_abort_valid |=> !(rd_jobq_abort_valid && $stable(
      rd_jobq_abort
  )));

  // Reorder buffer: a beat lands only in an empty reserved slot, reserved
  // slots never exceed the buffer, and the output queue is never pushed full
  a_rob_free :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(u_issue.rob_free_q) <= SMO_ROB_BEATS);
  a_rob_write_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rob.r_valid_s0 |-> !u_rob.rob_valid_q[u_rob.r_ptr_s0]);
  a_rob_held :
  assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(
      u_rob.rob_valid_q
  )) + 32'(u_issue.rob_free_q) <= SMO_ROB_BEATS);
  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rob.head_valid_q == u_rob.rob_valid_q[u_rob.rob_head_q]);
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) u_rob.item_valid_s1 |-> u_rob.out_in_ready);

endmodule

bind smo_rd_dma smo_rd_dma_chk u_chk (.*);
