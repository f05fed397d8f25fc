// Proof harness for the job accounting of smo_wr_dma at a reduced size.
// The packer and the writer are cut out, so the bursts they queue (LLR runs,
// reports, completion entries and grid bursts alike), their slots, byte
// counts and the end-of-job and report-done items come from the solver. We
// keep our own queue of the bursts in flight, in AW order, and an AXI
// subordinate answers them in order once both address and last data beat
// are in. The unit's per-slot counts must match ours, and a job must be
// reported done, with the right status and byte count, exactly when it
// may be. A slot's next job may start in the cycle in which the unit decides
// that the previous one is done, so items of that cycle count for the next
// job.
module smo_wr_dma_formal
  import smo_pkg::*;
  import smo_wr_dma_pkg::*;
#(
    parameter int DONE_LATENCY = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 m_axi_awready,
    input logic                 m_axi_wready,
    input logic                 m_axi_bvalid,
    input logic           [1:0] m_axi_bresp,
    input logic                 seq_wr_cmd_valid,
    input smo_prb_cmd_t         seq_wr_cmd,
    input logic                 demap_wr_llr_valid,
    input smo_llr_t             demap_wr_llr,
    input logic                 sinr_wr_rpt_valid,
    input smo_rpt_wr_t          sinr_wr_rpt,
    input logic                 jobq_wr_cpl_valid,
    input smo_cpl_wr_t          jobq_wr_cpl,
    input logic                 prec_wr_grid_valid,
    input smo_grid_beat_t       prec_wr_grid
);

  localparam int SLOTS = SMO_SLOTS;
  localparam int WRITES = SMO_AXI_MAX_WRITES;
  localparam int COUNT_W = $clog2(WRITES + 1);
  localparam int INDEX_W = $clog2(WRITES);

  typedef struct packed {
    logic      cpl;
    smo_slot_t slot;
  } burst_t;

  // Unit under proof
  logic                                                m_axi_awvalid;
  logic          [ SMO_AXI_ID_W-1:0]                   m_axi_awid;
  smo_addr_t                                           m_axi_awaddr;
  logic          [SMO_AXI_LEN_W-1:0]                   m_axi_awlen;
  logic          [              2:0]                   m_axi_awsize;
  logic          [              1:0]                   m_axi_awburst;
  logic                                                m_axi_awlock;
  logic          [              3:0]                   m_axi_awcache;
  logic          [              2:0]                   m_axi_awprot;
  logic          [              3:0]                   m_axi_awqos;
  logic                                                m_axi_wvalid;
  smo_beat_t                                           m_axi_wdata;
  smo_strb_t                                           m_axi_wstrb;
  logic                                                m_axi_wlast;
  logic                                                m_axi_bready;
  logic                                                seq_wr_cmd_ready;
  logic                                                demap_wr_llr_ready;
  logic                                                sinr_wr_rpt_ready;
  logic                                                jobq_wr_cpl_ready;
  logic                                                prec_wr_grid_ready;
  logic                                                wr_jobq_cpl_resp_valid;
  logic                                                wr_jobq_cpl_resp;
  logic                                                wr_jobq_done_valid;
  smo_job_done_t                                       wr_jobq_done;
  // Phase-1 and acknowledge levels are outside this proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                idft_wr_grid_ready;
  logic          [    SMO_SLOTS-1:0]                   wr_idft_p1_done;
  logic          [    SMO_SLOTS-1:0][SMO_TP_ACK_W-1:0] wr_idft_ack_beats;
  /* verilator lint_on UNUSEDSIGNAL */

  // The precoder build: grid bursts reach the accounting through the same cut, and so do the
  // bursts of transform-precoded jobs, which the cut TP writer hands to the cut writer. A tag's
  // fields beyond the burst's slot and kind only feed the intermediate-beat count, which this
  // proof leaves out.
  smo_wr_dma #(
      .PRECODER(1'b1)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awlock          (m_axi_awlock),
      .m_axi_awcache         (m_axi_awcache),
      .m_axi_awprot          (m_axi_awprot),
      .m_axi_awqos           (m_axi_awqos),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_bid             ('0),
      .m_axi_bresp           (m_axi_bresp),
      .seq_wr_cmd_valid      (seq_wr_cmd_valid),
      .seq_wr_cmd_ready      (seq_wr_cmd_ready),
      .seq_wr_cmd            (seq_wr_cmd),
      .demap_wr_llr_valid    (demap_wr_llr_valid),
      .demap_wr_llr_ready    (demap_wr_llr_ready),
      .demap_wr_llr          (demap_wr_llr),
      .sinr_wr_rpt_valid     (sinr_wr_rpt_valid),
      .sinr_wr_rpt_ready     (sinr_wr_rpt_ready),
      .sinr_wr_rpt           (sinr_wr_rpt),
      .jobq_wr_cpl_valid     (jobq_wr_cpl_valid),
      .jobq_wr_cpl_ready     (jobq_wr_cpl_ready),
      .jobq_wr_cpl           (jobq_wr_cpl),
      .prec_wr_grid_valid    (prec_wr_grid_valid),
      .prec_wr_grid_ready    (prec_wr_grid_ready),
      .prec_wr_grid          (prec_wr_grid),
      .idft_wr_grid_valid    (1'b0),
      .idft_wr_grid_ready    (idft_wr_grid_ready),
      .idft_wr_grid          ('0),
      .wr_idft_p1_done       (wr_idft_p1_done),
      .wr_idft_ack_beats     (wr_idft_ack_beats),
      .wr_jobq_cpl_resp_valid(wr_jobq_cpl_resp_valid),
      .wr_jobq_cpl_resp      (wr_jobq_cpl_resp),
      .wr_jobq_done_valid    (wr_jobq_done_valid),
      .wr_jobq_done          (wr_jobq_done)
  );

  // The writer's side of the cut
  logic                          burst_push;
  burst_t                        burst_in;
  logic                          eoj_valid;
  smo_slot_t                     eoj_slot;
  smo_status_e                   eoj_status;
  logic                          rpt_valid;
  smo_slot_t                     rpt_slot;
  logic                          bytes_valid;
  smo_slot_t                     bytes_slot;
  logic        [RUN_BYTES_W-1:0] bytes;

  assign burst_push = u_dut.tag_push;
  assign burst_in.cpl = u_dut.tag_in.cpl;
  assign burst_in.slot = u_dut.tag_in.slot;
  assign eoj_valid = u_dut.llr_eoj_valid;
  assign eoj_slot = u_dut.llr_eoj_slot;
  assign eoj_status = u_dut.llr_eoj_status;
  assign rpt_valid = u_dut.rpt_done_valid;
  assign rpt_slot = u_dut.rpt_done_slot;
  assign bytes_valid = u_dut.llr_bytes_valid;
  assign bytes_slot = u_dut.llr_bytes_slot;
  assign bytes = u_dut.llr_bytes;

  // Harness state
  logic                      started_q = 1'b0;
  burst_t                    queue_q          [WRITES];
  logic        [INDEX_W-1:0] queue_head_q;
  logic        [COUNT_W-1:0] queue_count_q;
  logic                      up_q;
  logic        [COUNT_W-1:0] aw_done_q;
  logic                      aw_fire;
  logic                      b_fire;
  burst_t                    b_burst;
  logic        [COUNT_W-1:0] expected         [ SLOTS];
  logic        [  SLOTS-1:0] eoj_seen_q;
  logic        [  SLOTS-1:0] rpt_seen_q;
  logic        [  SLOTS-1:0] err_seen_q;
  smo_status_e               status_q         [ SLOTS];
  logic        [       31:0] bytes_q          [ SLOTS];
  logic        [  SLOTS-1:0] ready_to_finish;
  logic        [  SLOTS-1:0] closing;
  logic        [  SLOTS-1:0] early_q;
  logic                      fin_q;
  smo_slot_t                 fin_slot_q;
  logic                      fin_items_q;
  logic                      fin_drained_q;
  smo_status_e               fin_status_q;
  logic        [       31:0] fin_bytes_q;
  logic        [        1:0] wait_q           [ SLOTS];
  logic                      cpl_resp_due_q;
  logic                      cpl_resp_err_q;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;
  assign b_burst = queue_q[queue_head_q];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      expected[s] = '0;
      for (int k = 0; k < WRITES; k++) begin
        if (k < 32'(queue_count_q) && !queue_q[INDEX_W'((32'(queue_head_q) + k) % WRITES)].cpl
            && queue_q[INDEX_W'((32'(queue_head_q) + k) % WRITES)].slot == smo_slot_t'(s)) begin
          expected[s] = expected[s] + 1'b1;
        end
      end
      ready_to_finish[s] = eoj_seen_q[s] && rpt_seen_q[s] && expected[s] == '0;
      closing[s] = u_dut.done_go && u_dut.done_slot == smo_slot_t'(s);
    end
  end

  // Reset in the first cycle, then at any time
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // What the writer and the AXI subordinate may do
  always_comb begin
    if (!started_q) begin
      m_reset_first : assume (!rst_n);
    end
    if (rst_n) begin
      m_burst_tagged : assume (u_dut.aw_push == u_dut.tag_push);
      m_burst_room : assume (!u_dut.tag_push || (u_dut.aw_room && u_dut.tag_room));
      m_w_room : assume (!u_dut.w_push || u_dut.w_room);
      m_b_after_burst : assume (!m_axi_bvalid || (m_axi_bready && aw_done_q != '0));
      // The writer passes one item a cycle, so the two end items never
      // come together
      m_end_items_apart : assume (!(eoj_valid && rpt_valid));
      // A job's LLR runs come before its end-of-job item and its report
      // writes before its report-done item. The slot's next job may start
      // in the cycle in which the previous one is decided done.
      m_eoj_once : assume (!eoj_valid || !eoj_seen_q[eoj_slot] || closing[eoj_slot]);
      m_rpt_once : assume (!rpt_valid || !rpt_seen_q[rpt_slot] || closing[rpt_slot]);
      m_bytes_before_eoj : assume (!bytes_valid || !eoj_seen_q[bytes_slot] || closing[bytes_slot]);
      m_burst_before_end :
      assume (!burst_push || burst_in.cpl
          || !(eoj_seen_q[burst_in.slot] && rpt_seen_q[burst_in.slot]) || closing[burst_in.slot]);
    end
  end

  // Bursts in flight in AW order, and those whose address is out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= 1'b0;
      queue_head_q <= '0;
      queue_count_q <= '0;
      aw_done_q <= '0;
    end else begin
      up_q <= 1'b1;
      if (burst_push) begin
        queue_q[INDEX_W'((32'(queue_head_q)+32'(queue_count_q))%WRITES)] <= burst_in;
      end
      if (b_fire) begin
        queue_head_q <= INDEX_W'((32'(queue_head_q) + 1) % WRITES);
      end
      queue_count_q <= queue_count_q + COUNT_W'(burst_push) - COUNT_W'(b_fire);
      aw_done_q <= aw_done_q + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
    end
  end

  // Job state per slot from the writer's items and the responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eoj_seen_q <= '0;
      rpt_seen_q <= '0;
      err_seen_q <= '0;
      early_q <= '0;
      fin_q <= 1'b0;
      cpl_resp_due_q <= 1'b0;
      cpl_resp_err_q <= 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        status_q[s] <= SMO_ST_OK;
        bytes_q[s]  <= '0;
        wait_q[s]   <= '0;
      end
    end else begin
      cpl_resp_due_q <= b_fire && b_burst.cpl;
      cpl_resp_err_q <= m_axi_bresp[1];

      // The job decided done this cycle, for its done pulse in the next
      fin_q <= u_dut.done_go;
      if (u_dut.done_go) begin
        fin_slot_q <= u_dut.done_slot;
        fin_items_q <= eoj_seen_q[u_dut.done_slot] && rpt_seen_q[u_dut.done_slot];
        fin_drained_q <= expected[u_dut.done_slot] == '0;
        fin_status_q <= (status_q[u_dut.done_slot] == SMO_ST_OK && err_seen_q[u_dut.done_slot])
            ? SMO_ST_WRITE_ERROR : status_q[u_dut.done_slot];
        fin_bytes_q <= bytes_q[u_dut.done_slot];
      end

      for (int s = 0; s < SLOTS; s++) begin
        logic eoj_in;
        logic rpt_in;
        logic err_in;
        logic bytes_in;
        eoj_in   = eoj_valid && eoj_slot == smo_slot_t'(s);
        rpt_in   = rpt_valid && rpt_slot == smo_slot_t'(s);
        err_in   = b_fire && !b_burst.cpl && b_burst.slot == smo_slot_t'(s) && m_axi_bresp[1];
        bytes_in = bytes_valid && bytes_slot == smo_slot_t'(s);
        wait_q[s] <= (ready_to_finish[s] && !closing[s]) ? wait_q[s] + 1'b1 : '0;
        if (closing[s]) begin
          eoj_seen_q[s] <= eoj_in;
          rpt_seen_q[s] <= rpt_in;
          err_seen_q[s] <= err_in;
          bytes_q[s] <= bytes_in ? 32'(bytes) : '0;
          early_q[s] <= eoj_in || rpt_in || bytes_in;
        end else begin
          if (eoj_in) begin
            eoj_seen_q[s] <= 1'b1;
          end
          if (rpt_in) begin
            rpt_seen_q[s] <= 1'b1;
          end
          if (err_in) begin
            err_seen_q[s] <= 1'b1;
          end
          if (bytes_in) begin
            bytes_q[s] <= bytes_q[s] + 32'(bytes);
          end
        end
        if (eoj_in) begin
          status_q[s] <= eoj_status;
        end
      end
    end
  end

  // Properties
  smo_slot_t done_slot;

  assign done_slot = wr_jobq_done.slot;

  always_comb begin
    if (rst_n) begin
      // Every burst pushes a tag and every response pops the one it answers
      a_response_tagged : assert (!b_fire || u_dut.tag_valid);
      a_response_pops_own :
      assert (!b_fire || (u_dut.tag_out.cpl == b_burst.cpl
          && (b_burst.cpl || u_dut.tag_out.slot == b_burst.slot)));
      a_cpl_resp : assert (wr_jobq_cpl_resp_valid == cpl_resp_due_q);
      a_cpl_resp_error : assert (!wr_jobq_cpl_resp_valid || wr_jobq_cpl_resp == cpl_resp_err_q);

      // Done a cycle after the decision, only with both end items in, the
      // slot drained, and the status and byte count of what was seen up to
      // the decision since the slot's last one
      a_done_decided :
      assert (wr_jobq_done_valid == fin_q && (!wr_jobq_done_valid || done_slot == fin_slot_q));
      a_done_items : assert (!wr_jobq_done_valid || fin_items_q);
      a_done_drained : assert (!wr_jobq_done_valid || fin_drained_q);
      a_done_status : assert (!wr_jobq_done_valid || wr_jobq_done.status == fin_status_q);
      a_done_bytes : assert (!wr_jobq_done_valid || wr_jobq_done.llr_bytes == fin_bytes_q);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_comb begin
      if (rst_n) begin
        // Each issue and each response is counted once, in its own slot
        a_count : assert (u_dut.outstanding_q[s] == expected[s]);
        // A job that may finish is decided within DONE_LATENCY - 1 cycles,
        // so it is reported within DONE_LATENCY
        a_done_soon : assert (32'(wait_q[s]) < DONE_LATENCY);
      end
    end
  end

  // Reachability
  always_comb begin
    if (rst_n) begin
      c_done_after_wait :
      cover (wr_jobq_done_valid && expected[~done_slot] != '0
          && wr_jobq_done.status == SMO_ST_WRITE_ERROR);
      c_full : cover (queue_count_q == COUNT_W'(WRITES) && u_dut.outstanding_q[1] == COUNT_W'(2));
      c_both_done : cover (wr_jobq_done_valid && wait_q[~done_slot] != '0);
      c_done_late : cover (u_dut.done_go && 32'(wait_q[u_dut.done_slot]) == DONE_LATENCY - 1);
      // Each kind of item arrives in the cycle its slot's previous job is
      // decided done, and a job started that way is reported in turn
      c_eoj_at_close : cover (eoj_valid && closing[eoj_slot]);
      c_rpt_at_close : cover (rpt_valid && closing[rpt_slot]);
      c_bytes_at_close : cover (bytes_valid && closing[bytes_slot]);
      c_burst_at_close : cover (burst_push && !burst_in.cpl && closing[burst_in.slot]);
      c_early_done : cover (wr_jobq_done_valid && early_q[done_slot] && fin_bytes_q != '0);
    end
  end

  // Invariants of the unit's state, proved along with the rest
  always_comb begin
    if (rst_n) begin
      a_queue_max : assert (32'(queue_count_q) <= WRITES);
      a_tag_count : assert (u_dut.tag_count == queue_count_q);
      a_tag_head : assert (u_dut.u_tag_fifo.g_flops.rd_ptr_q == queue_head_q);
      a_aw_done :
      assert (aw_done_q <= queue_count_q && u_dut.aw_count == queue_count_q - aw_done_q);
      a_aw_valid : assert (m_axi_awvalid == (u_dut.aw_count != '0));
      a_aw_ready : assert (u_dut.aw_fifo_ready == (up_q && 32'(u_dut.aw_count) != 4));
      a_tag_valid : assert (u_dut.tag_valid == (queue_count_q != '0));
      a_tag_ready : assert (u_dut.tag_fifo_ready == (up_q && 32'(queue_count_q) != WRITES));
      a_tag_pointers :
      assert (32'(u_dut.u_tag_fifo.g_flops.wr_ptr_q)
          == (32'(queue_head_q) + 32'(queue_count_q)) % WRITES);
      a_run : assert (m_axi_bready == up_q);
    end
  end

  for (genvar k = 0; k < WRITES; k++) begin : g_entry
    always_comb begin
      if (rst_n && k < 32'(queue_count_q)) begin
        a_tag_entry :
        assert (u_dut.u_tag_fifo.g_flops.mem_q[INDEX_W'((32'(queue_head_q)+k)%WRITES)][$bits(
            burst_t
        )-1:0] == queue_q[INDEX_W'((32'(queue_head_q)+k)%WRITES)]);
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_inv
    always_comb begin
      if (rst_n) begin
        a_slot_flags :
        assert (u_dut.llr_eoj_q[s] == eoj_seen_q[s]
            && u_dut.rpt_done_q[s] == rpt_seen_q[s] && u_dut.wr_error_q[s] == err_seen_q[s]
            && u_dut.llr_bytes_q[s] == bytes_q[s]);
        a_slot_status : assert (!eoj_seen_q[s] || u_dut.eoj_status_q[s] == status_q[s]);
        // The unit decides only for a slot whose job may finish
        a_close_ready : assert (!closing[s] || ready_to_finish[s]);
      end
    end
  end

endmodule
