// Assertions bound into smo_wr_dma
module smo_wr_dma_chk
  import smo_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input smo_addr_t m_axi_awaddr,
    input logic [SMO_AXI_LEN_W-1:0] m_axi_awlen,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input smo_beat_t m_axi_wdata,
    input smo_strb_t m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic seq_wr_cmd_valid,
    input logic seq_wr_cmd_ready,
    input smo_prb_cmd_t seq_wr_cmd,
    input logic demap_wr_llr_valid,
    input logic demap_wr_llr_ready,
    input smo_llr_t demap_wr_llr,
    input logic sinr_wr_rpt_valid,
    input logic sinr_wr_rpt_ready,
    input smo_rpt_wr_t sinr_wr_rpt,
    input logic jobq_wr_cpl_valid,
    input logic jobq_wr_cpl_ready,
    input smo_cpl_wr_t jobq_wr_cpl,
    input logic prec_wr_grid_valid,
    input logic prec_wr_grid_ready,
    input smo_grid_beat_t prec_wr_grid,
    input logic idft_wr_grid_valid,
    input logic idft_wr_grid_ready,
    input smo_grid_beat_t idft_wr_grid,
    input logic wr_jobq_done_valid,
    input smo_job_done_t wr_jobq_done,
    input logic aw_push,
    input logic aw_fifo_ready,
    input logic w_push,
    input logic w_fifo_ready,
    input logic tag_push,
    input logic tag_fifo_ready,
    input logic tag_valid,
    input logic [7:0] tag_count,
    input logic [SMO_SLOTS-1:0][7:0] outstanding_q,
    input logic [SMO_SLOTS-1:0] llr_eoj_q,
    input logic [SMO_SLOTS-1:0] rpt_done_q,
    input logic done_go,
    input smo_slot_t done_slot,
    input logic [3:0] aw_ahead_q,
    input logic in_burst_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Input handshakes
  a_cmd_held :
  assert property (seq_wr_cmd_valid && !seq_wr_cmd_ready |=> seq_wr_cmd_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_cmd_stable :
  assert property (seq_wr_cmd_valid && !seq_wr_cmd_ready |=> $stable(seq_wr_cmd))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_llr_held :
  assert property (demap_wr_llr_valid && !demap_wr_llr_ready |=> demap_wr_llr_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_llr_stable :
  assert property (demap_wr_llr_valid && !demap_wr_llr_ready |=> $stable(demap_wr_llr))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_rpt_held :
  assert property (sinr_wr_rpt_valid && !sinr_wr_rpt_ready |=> sinr_wr_rpt_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_rpt_stable :
  assert property (sinr_wr_rpt_valid && !sinr_wr_rpt_ready |=> $stable(sinr_wr_rpt))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_cpl_held :
  assert property (jobq_wr_cpl_valid && !jobq_wr_cpl_ready |=> jobq_wr_cpl_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_cpl_stable :
  assert property (jobq_wr_cpl_valid && !jobq_wr_cpl_ready |=> $stable(jobq_wr_cpl))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end

  // Grid bursts from smo_prec: whole bursts of at most 16 beats, 64-byte
  // aligned, never across 4 KiB, one slot, last on beat len
  logic grid_fire;
  logic grid_in_burst_q;
  logic [SMO_AXI_LEN_W-1:0] grid_beat_q;
  logic [SMO_AXI_LEN_W-1:0] grid_len_q;
  smo_slot_t grid_slot_q;

  assign grid_fire = prec_wr_grid_valid && prec_wr_grid_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_in_burst_q <= 1'b0;
      grid_beat_q <= '0;
      grid_len_q <= '0;
      grid_slot_q <= '0;
    end else if (grid_fire) begin
      grid_in_burst_q <= !prec_wr_grid.last;
      grid_beat_q <= prec_wr_grid.first ? SMO_AXI_LEN_W'(1) : grid_beat_q + 1'b1;
      if (prec_wr_grid.first) begin
        grid_len_q  <= prec_wr_grid.len;
        grid_slot_q <= prec_wr_grid.slot;
      end
    end
  end

  a_grid_off :
  assert property (PRECODER || !prec_wr_grid_ready)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_grid_held :
  assert property (prec_wr_grid_valid && !prec_wr_grid_ready |=> prec_wr_grid_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_grid_stable :
  assert property (prec_wr_grid_valid && !prec_wr_grid_ready |=> $stable(prec_wr_grid))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  // The writer takes the first beat offered in its idle state as a burst's start
  // without reading first, so this framing check stands in for it
  a_grid_first :
  assert property (prec_wr_grid_valid |-> prec_wr_grid.first == !grid_in_burst_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: grid beat with first %0b while a burst open is %0b", prec_wr_grid.first,
           grid_in_burst_q);
  end
  a_grid_len :
  assert property (prec_wr_grid_valid && prec_wr_grid.first |-> prec_wr_grid.len <= 8'd15)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_grid_aligned :
  assert property (prec_wr_grid_valid && prec_wr_grid.first |-> prec_wr_grid.addr[5:0] == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_grid_4k :
  assert property (prec_wr_grid_valid && prec_wr_grid.first
                   |-> ({1'b0, prec_wr_grid.addr[11:6]} + {3'b0, prec_wr_grid.len[3:0]}) < 7'd64)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_grid_last_first :
  assert property (prec_wr_grid_valid && prec_wr_grid.first
                   |-> prec_wr_grid.last == (prec_wr_grid.len == '0))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_grid_last :
  assert property (prec_wr_grid_valid && grid_in_burst_q
                   |-> prec_wr_grid.last == (grid_beat_q == grid_len_q))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_grid_slot :
  assert property (prec_wr_grid_valid && grid_in_burst_q |-> prec_wr_grid.slot == grid_slot_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  // A grid beat goes straight into the W queue, so no staged beat may be in flight
  a_grid_alone :
  assert property (u_out.grid_fire |-> !u_out.inflight_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_grid_count_alone :
  assert property (!(u_out.grid_count && u_out.run_count))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end

  // AXI handshakes
  a_aw_held :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> $stable({m_axi_awaddr, m_axi_awlen}))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_w_held :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end

  // Bursts: at most 16 beats, never across 4 KiB, first W beat after its AW
  a_aw_len :
  assert property (m_axi_awvalid |-> m_axi_awlen <= 8'd15)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_aw_4k :
  assert property (m_axi_awvalid
                   |-> ({1'b0, m_axi_awaddr[11:6]} + {3'b0, m_axi_awlen[3:0]}) < 7'd64)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_w_after_aw :
  assert property (m_axi_wvalid && !in_burst_q |-> aw_ahead_q != '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_w_strobe :
  assert property (m_axi_wvalid |-> m_axi_wstrb != '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end

  // Queues are pushed only with room, and every response has its tag
  a_aw_room :
  assert property (aw_push |-> aw_fifo_ready)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_w_room :
  assert property (w_push |-> w_fifo_ready)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_tag_room :
  assert property (tag_push |-> tag_fifo_ready)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_b_tagged :
  assert property (m_axi_bvalid |-> tag_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_outstanding_max :
  assert property (tag_count <= 8'(SMO_AXI_MAX_WRITES))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_slot_counts :
  assert property (9'(outstanding_q[0]) + 9'(outstanding_q[1]) <= 9'(tag_count))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end

  // End-of-job ordering: after a slot's LLR end item no LLR item of that slot enters until the
  // job is done, and done needs both end items and no outstanding response
  logic [SMO_SLOTS-1:0] eoj_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eoj_in_q <= '0;
    end else begin
      for (int s = 0; s < SMO_SLOTS; s++) begin
        if (wr_jobq_done_valid && wr_jobq_done.slot == smo_slot_t'(s)) begin
          eoj_in_q[s] <= 1'b0;
        end else if (demap_wr_llr_valid && demap_wr_llr_ready && demap_wr_llr.eoj
                     && demap_wr_llr.slot == smo_slot_t'(s)) begin
          eoj_in_q[s] <= 1'b1;
        end
      end
    end
  end

  a_no_llr_after_eoj :
  assert property (demap_wr_llr_valid && demap_wr_llr_ready |-> !eoj_in_q[demap_wr_llr.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_done_after_eoj :
  assert property (wr_jobq_done_valid |-> eoj_in_q[wr_jobq_done.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_done_drained :
  assert property (done_go |-> llr_eoj_q[done_slot] && rpt_done_q[done_slot]
                   && outstanding_q[done_slot] == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end

  // Job accounting, also proved formally (dv/formal/wr_dma). We keep our own
  // queue of the bursts in flight in AW order and our own job state per slot,
  // and compare the unit's counts, responses and done pulses with them. A job
  // ends in the cycle the unit decides it is done; the writer's items of that
  // cycle belong to the slot's next job, and the done pulse a cycle later must
  // carry what we saw up to the decision. The slot of a completion entry's
  // burst is not used and may be unknown.
  localparam int unsigned ACC_DONE_LATENCY = 2;

  typedef struct packed {
    logic      cpl;
    smo_slot_t slot;
  } acc_burst_t;

  acc_burst_t                        acc_queue          [        $];
  logic        [SMO_SLOTS-1:0][ 7:0] acc_expected_q;
  logic        [SMO_SLOTS-1:0]       acc_eoj_q;
  logic        [SMO_SLOTS-1:0]       acc_rpt_q;
  logic        [SMO_SLOTS-1:0]       acc_err_q;
  smo_status_e                       acc_status_q       [SMO_SLOTS];
  logic        [SMO_SLOTS-1:0][31:0] acc_bytes_q;
  logic        [SMO_SLOTS-1:0][ 1:0] acc_wait_q;
  logic                              acc_fin_q;
  smo_slot_t                         acc_fin_slot_q;
  logic                              acc_fin_items_q;
  logic                              acc_fin_drained_q;
  smo_status_e                       acc_fin_status_q;
  logic        [         31:0]       acc_fin_bytes_q;
  logic        [SMO_SLOTS-1:0]       acc_finish;
  logic                              acc_cpl_due_q;
  logic                              acc_cpl_err_q;
  logic                              acc_b_fire;
  acc_burst_t                        acc_head;
  acc_burst_t                        acc_tag_out;
  logic                              acc_b_error;
  logic                              acc_cpl_resp_valid;
  logic                              acc_cpl_resp;
  smo_slot_t                         acc_done_slot;

  assign acc_b_fire = m_axi_bvalid && m_axi_bready;
  assign acc_tag_out = acc_burst_t'(u_tag_fifo.out_data[$bits(acc_burst_t)-1:0]);
  // BRESP and the completion response are not ports of this checker, so we
  // reach them through the unit's module name
  assign acc_b_error = smo_wr_dma.m_axi_bresp[1];
  assign acc_cpl_resp_valid = smo_wr_dma.wr_jobq_cpl_resp_valid;
  assign acc_cpl_resp = smo_wr_dma.wr_jobq_cpl_resp;
  assign acc_done_slot = wr_jobq_done.slot;

  always_comb begin
    for (int s = 0; s < SMO_SLOTS; s++) begin
      acc_finish[s] = done_go && done_slot == smo_slot_t'(s);
    end
  end

  always_comb begin
    acc_head = '0;
    if (acc_queue.size() != 0) begin
      acc_head = acc_queue[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_queue.delete();
      acc_expected_q <= '0;
      acc_eoj_q <= '0;
      acc_rpt_q <= '0;
      acc_err_q <= '0;
      acc_bytes_q <= '0;
      acc_wait_q <= '0;
      acc_fin_q <= 1'b0;
      acc_cpl_due_q <= 1'b0;
      acc_cpl_err_q <= 1'b0;
      for (int s = 0; s < SMO_SLOTS; s++) begin
        acc_status_q[s] <= SMO_ST_OK;
      end
    end else begin
      if (acc_b_fire && acc_queue.size() != 0) begin
        void'(acc_queue.pop_front());
      end
      if (u_out.tag_push) begin
        acc_queue.push_back('{cpl: u_out.tag_cpl, slot: u_out.tag_slot});
      end
      acc_cpl_due_q <= acc_b_fire && acc_head.cpl;
      acc_cpl_err_q <= acc_b_error;
      acc_fin_q <= done_go;
      if (done_go) begin
        acc_fin_slot_q <= done_slot;
        acc_fin_items_q <= acc_eoj_q[done_slot] && acc_rpt_q[done_slot];
        acc_fin_drained_q <= acc_expected_q[done_slot] == '0;
        acc_fin_status_q <= (acc_status_q[done_slot] == SMO_ST_OK && acc_err_q[done_slot])
            ? SMO_ST_WRITE_ERROR : acc_status_q[done_slot];
        acc_fin_bytes_q <= acc_bytes_q[done_slot];
      end
      for (int s = 0; s < SMO_SLOTS; s++) begin
        logic issue;
        logic retire;
        logic ready;
        logic eoj_in;
        logic rpt_in;
        logic bytes_in;
        issue = u_out.tag_push && !u_out.tag_cpl && u_out.tag_slot == smo_slot_t'(s);
        retire = acc_b_fire && !acc_head.cpl && acc_head.slot == smo_slot_t'(s);
        ready = acc_eoj_q[s] && acc_rpt_q[s] && acc_expected_q[s] == '0;
        eoj_in = u_out.llr_eoj_valid && u_out.llr_eoj_slot == smo_slot_t'(s);
        rpt_in = u_out.rpt_done_valid && u_out.rpt_done_slot == smo_slot_t'(s);
        bytes_in = u_out.llr_bytes_valid && u_out.llr_bytes_slot == smo_slot_t'(s);
        acc_expected_q[s] <= acc_expected_q[s] + 8'(issue) - 8'(retire);
        acc_wait_q[s] <= (ready && !acc_finish[s] && acc_wait_q[s] != '1) ? acc_wait_q[s] + 1'b1
            : '0;
        if (acc_finish[s]) begin
          acc_eoj_q[s]   <= eoj_in;
          acc_rpt_q[s]   <= rpt_in;
          acc_err_q[s]   <= retire && acc_b_error;
          acc_bytes_q[s] <= bytes_in ? 32'(u_out.llr_bytes) : '0;
        end else begin
          if (eoj_in) begin
            acc_eoj_q[s] <= 1'b1;
          end
          if (rpt_in) begin
            acc_rpt_q[s] <= 1'b1;
          end
          if (retire && acc_b_error) begin
            acc_err_q[s] <= 1'b1;
          end
          if (bytes_in) begin
            acc_bytes_q[s] <= acc_bytes_q[s] + 32'(u_out.llr_bytes);
          end
        end
        if (eoj_in) begin
          acc_status_q[s] <= u_out.llr_eoj_status;
        end
      end
    end
  end

  a_acc_burst_tagged :
  assert property (u_out.aw_push == u_out.tag_push)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_response_own :
  assert property (acc_b_fire |-> acc_queue.size() != 0 && acc_tag_out.cpl == acc_head.cpl
                   && (acc_head.cpl || acc_tag_out.slot == acc_head.slot))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_count_0 :
  assert property (outstanding_q[0] == acc_expected_q[0])
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_count_1 :
  assert property (outstanding_q[1] == acc_expected_q[1])
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_cpl_resp :
  assert property (acc_cpl_resp_valid == acc_cpl_due_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_cpl_error :
  assert property (acc_cpl_resp_valid |-> acc_cpl_resp == acc_cpl_err_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_done_decided :
  assert property (wr_jobq_done_valid == acc_fin_q
                   && (!wr_jobq_done_valid || acc_done_slot == acc_fin_slot_q))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_done_items :
  assert property (wr_jobq_done_valid |-> acc_fin_items_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_done_drained :
  assert property (wr_jobq_done_valid |-> acc_fin_drained_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_done_status :
  assert property (wr_jobq_done_valid |-> wr_jobq_done.status == acc_fin_status_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_done_bytes :
  assert property (wr_jobq_done_valid |-> wr_jobq_done.llr_bytes == acc_fin_bytes_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_done_soon_0 :
  assert property (int'(acc_wait_q[0]) < ACC_DONE_LATENCY)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_done_soon_1 :
  assert property (int'(acc_wait_q[1]) < ACC_DONE_LATENCY)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end

  // The writer's order that the proof assumes: a job's byte counts come before
  // its end-of-job item and its bursts before both end items, each end item
  // comes once, and the slot's next job starts no earlier than the cycle in
  // which the previous one is decided done
  a_acc_end_items_apart :
  assert property (!(u_out.llr_eoj_valid && u_out.rpt_done_valid))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_eoj_once :
  assert property (u_out.llr_eoj_valid
                   |-> !acc_eoj_q[u_out.llr_eoj_slot] || acc_finish[u_out.llr_eoj_slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_rpt_once :
  assert property (u_out.rpt_done_valid
                   |-> !acc_rpt_q[u_out.rpt_done_slot] || acc_finish[u_out.rpt_done_slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_bytes_before_eoj :
  assert property (u_out.llr_bytes_valid
                   |-> !acc_eoj_q[u_out.llr_bytes_slot] || acc_finish[u_out.llr_bytes_slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_acc_burst_before_end :
  assert property (u_out.tag_push && !u_out.tag_cpl
                   |-> !(acc_eoj_q[u_out.tag_slot] && acc_rpt_q[u_out.tag_slot])
                   || acc_finish[u_out.tag_slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end

  // Intermediate-area bursts: held until taken, whole aligned bursts of at most 16 beats inside
  // 4 KiB, each beat of a burst in one piece
  logic idft_in_burst_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idft_in_burst_q <= 1'b0;
    end else if (idft_wr_grid_valid && idft_wr_grid_ready) begin
      idft_in_burst_q <= !idft_wr_grid.last;
    end
  end

  a_idft_held :
  assert property (idft_wr_grid_valid && !idft_wr_grid_ready |=> idft_wr_grid_valid && $stable(
      idft_wr_grid
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_idft_first :
  assert property (idft_wr_grid_valid |-> idft_wr_grid.first == !idft_in_burst_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  a_idft_burst :
  assert property (idft_wr_grid_valid && idft_wr_grid.first |-> idft_wr_grid.len <= 8'd15
                   && idft_wr_grid.addr[5:0] == '0
                   && ({1'b0, idft_wr_grid.addr[11:6]} + {3'b0, idft_wr_grid.len[3:0]}) < 7'd64)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end

  // TP items: a time sample item carries lane 0, and phase-2 items come between PRBs
  a_tp_sample_lane :
  assert property (demap_wr_llr_valid && demap_wr_llr.tp_sample |-> demap_wr_llr.lane[0].valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end
  // A token on offer to the token FIFO is neither withdrawn nor changed until taken
  a_tok_held :
  assert property (u_pack.tok_valid && !u_pack.tok_ready |=> u_pack.tok_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: token withdrawn before it was taken");
  end
  a_tok_stable :
  assert property (u_pack.tok_valid && !u_pack.tok_ready |=> $stable(u_pack.tok))
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: token changed while on offer");
  end

  a_tp_item_idle :
  assert property (u_pack.llr_valid && (u_pack.llr.tp_sample || u_pack.llr.p1_end)
                   |-> u_pack.state_q == u_pack.PACK_IDLE)
  else begin
    smo_chk_pkg::failed();
    $error("smo_wr_dma: assertion failed");
  end

endmodule

bind smo_wr_dma smo_wr_dma_chk #(.PRECODER(PRECODER)) u_chk (.*);
