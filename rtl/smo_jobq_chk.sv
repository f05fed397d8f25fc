// Assertions of smo_jobq, bound into every instance
module smo_jobq_chk
  import smo_pkg::*;
  import smo_jobq_pkg::*;
  import smo_tp_sizes_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  s_axil_bvalid,
    input logic                                  s_axil_bready,
    input logic            [                1:0] s_axil_bresp,
    input logic                                  s_axil_rvalid,
    input logic                                  s_axil_rready,
    input logic            [SMO_AXIL_DATA_W-1:0] s_axil_rdata,
    input logic            [                1:0] s_axil_rresp,
    input logic                                  jobq_rd_ctl_req_valid,
    input logic                                  jobq_rd_ctl_req_ready,
    input smo_rd_ctl_req_t                       jobq_rd_ctl_req,
    input logic                                  rd_jobq_ctl_beat_valid,
    input logic                                  rd_jobq_ctl_beat_ready,
    input logic                                  jobq_rd_cmd_valid,
    input logic                                  jobq_rd_cmd_ready,
    input smo_prb_cmd_t                          jobq_rd_cmd,
    input logic                                  jobq_idft_cmd_valid,
    input logic                                  idft_jobq_cmd_ready,
    input smo_tp_cmd_t                           jobq_idft_cmd,
    input logic                                  jobq_ldl_cfg_valid,
    input logic                                  jobq_ldl_cfg_ready,
    input smo_job_cfg_t                          jobq_ldl_cfg,
    input logic                                  jobq_sinr_cfg_valid,
    input logic                                  jobq_sinr_cfg_ready,
    input smo_rpt_cfg_t                          jobq_sinr_cfg,
    input logic                                  jobq_wr_cpl_valid,
    input logic                                  jobq_wr_cpl_ready,
    input smo_cpl_wr_t                           jobq_wr_cpl,
    input logic                                  wr_jobq_cpl_resp_valid,
    input logic                                  wr_jobq_done_valid,
    input smo_job_done_t                         wr_jobq_done,
    input logic                                  regs_enable,
    input logic                                  regs_halted,
    input logic                                  regs_cpl_full,
    input logic                                  val_fetch,
    input smo_slot_t                             val_fetch_slot,
    input logic            [      SMO_SLOTS-1:0] cpl_slot_held,
    input smo_slot_t                             cpl_oldest_slot,
    input logic                                  gen_start,
    input smo_slot_t                             gen_start_slot,
    input logic                                  gen_busy,
    input logic                                  gen_beat_valid,
    input logic            [                5:0] ctl_outstanding_q,
    input logic                                  val_ue_wr_en,
    input logic            [ JOBQ_UE_ADDR_W-1:0] val_ue_wr_addr,
    input logic                                  gen_ue_rd_en,
    input logic            [ JOBQ_UE_ADDR_W-1:0] gen_ue_rd_addr,
    input logic                                  core_idle
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Handshakes: valid held and payload stable until taken
  a_bvalid_held :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_rvalid_held :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_ctl_req_held :
  assert property (jobq_rd_ctl_req_valid && !jobq_rd_ctl_req_ready |=> jobq_rd_ctl_req_valid && $stable(
      jobq_rd_ctl_req
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_cmd_held :
  assert property (jobq_rd_cmd_valid && !jobq_rd_cmd_ready |=> jobq_rd_cmd_valid && $stable(
      jobq_rd_cmd
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_idft_cmd_held :
  assert property (jobq_idft_cmd_valid && !idft_jobq_cmd_ready |=> jobq_idft_cmd_valid && $stable(
      jobq_idft_cmd
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_ldl_cfg_held :
  assert property (jobq_ldl_cfg_valid && !jobq_ldl_cfg_ready |=> jobq_ldl_cfg_valid && $stable(
      jobq_ldl_cfg
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_sinr_cfg_held :
  assert property (jobq_sinr_cfg_valid && !jobq_sinr_cfg_ready |=> jobq_sinr_cfg_valid && $stable(
      jobq_sinr_cfg
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_cpl_held :
  assert property (jobq_wr_cpl_valid && !jobq_wr_cpl_ready |=> jobq_wr_cpl_valid && $stable(
      jobq_wr_cpl
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end

  // Control beats are taken the cycle they arrive, and every one was asked for
  a_ctl_beat_taken :
  assert property (rd_jobq_ctl_beat_valid |-> rd_jobq_ctl_beat_ready)
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_ctl_beat_expected :
  assert property (rd_jobq_ctl_beat_valid |-> ctl_outstanding_q != '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_gen_beat_owner :
  assert property (gen_beat_valid |-> gen_busy)
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end

  // Control reads start on a beat
  a_ctl_req_aligned :
  assert property (jobq_rd_ctl_req_valid |-> jobq_rd_ctl_req.addr[5:0] == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end

  // No descriptor fetch while disabled or halted, and only into a free slot
  a_fetch_allowed :
  assert property (val_fetch |-> regs_enable && !regs_halted && !cpl_slot_held[val_fetch_slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end

  // Completions: never into a full ring, never after the halt
  a_cpl_room :
  assert property ($rose(jobq_wr_cpl_valid) |-> !regs_cpl_full && !regs_halted)
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end

  // The UE records are never read and written at one address in one cycle
  a_ue_ram_port :
  assert property (!(val_ue_wr_en && gen_ue_rd_en && val_ue_wr_addr == gen_ue_rd_addr))
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end

  // STATUS.IDLE means no job held
  a_idle_empty :
  assert property (core_idle |-> cpl_slot_held == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end

  // Job order per slot: configurations before the first PRB command, one job
  // open on the command stream at a time, and no completion of a datapath job
  // before wr_dma has reported it done
  logic [SMO_SLOTS-1:0] dp_q;
  logic [SMO_SLOTS-1:0] done_q;
  logic [SMO_SLOTS-1:0] ldl_q;
  logic [SMO_SLOTS-1:0] sinr_q;
  logic [SMO_SLOTS-1:0] open_q;
  logic [SMO_SLOTS-1:0] ssor_q;
  logic [SMO_SLOTS-1:0] prec_q;
  logic [SMO_SLOTS-1:0] tp_q;
  logic [SMO_SLOTS-1:0] tp_sent_q;
  logic [SMO_SLOTS-1:0] tp_last_q;
  logic [SMO_SLOTS-1:0] tp_pend_q;
  logic [SMO_SLOTS-1:0] job_last_q;
  logic                 cpl_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_q       <= '0;
      done_q     <= '0;
      ldl_q      <= '0;
      sinr_q     <= '0;
      open_q     <= '0;
      ssor_q     <= '0;
      prec_q     <= '0;
      tp_q       <= '0;
      tp_sent_q  <= '0;
      tp_last_q  <= '0;
      tp_pend_q  <= '0;
      job_last_q <= '0;
      cpl_req_q  <= 1'b0;
    end else begin
      if (gen_start) begin
        dp_q[gen_start_slot]   <= 1'b1;
        done_q[gen_start_slot] <= 1'b0;
      end
      if (wr_jobq_done_valid) begin
        done_q[wr_jobq_done.slot] <= 1'b1;
      end
      if (jobq_ldl_cfg_valid && jobq_ldl_cfg_ready) begin
        ldl_q[jobq_ldl_cfg.slot] <= 1'b1;
        ssor_q[jobq_ldl_cfg.slot] <= jobq_ldl_cfg.ssor && jobq_ldl_cfg.job_type != SMO_JOB_PRECODE;
        prec_q[jobq_ldl_cfg.slot] <= jobq_ldl_cfg.job_type == SMO_JOB_PRECODE;
        tp_q[jobq_ldl_cfg.slot] <= jobq_ldl_cfg.job_type == SMO_JOB_TP;
        tp_sent_q[jobq_ldl_cfg.slot] <= 1'b0;
        tp_last_q[jobq_ldl_cfg.slot] <= 1'b0;
        job_last_q[jobq_ldl_cfg.slot] <= 1'b0;
      end
      if (jobq_sinr_cfg_valid && jobq_sinr_cfg_ready) begin
        sinr_q[jobq_sinr_cfg.slot] <= 1'b1;
      end
      if (jobq_rd_cmd_valid && jobq_rd_cmd_ready) begin
        open_q[jobq_rd_cmd.slot] <= !jobq_rd_cmd.eoj;
        if (jobq_rd_cmd.eoj) begin
          ldl_q[jobq_rd_cmd.slot]  <= 1'b0;
          sinr_q[jobq_rd_cmd.slot] <= 1'b0;
        end
        if (!jobq_rd_cmd.eoj && jobq_rd_cmd.job_last) begin
          job_last_q[jobq_rd_cmd.slot] <= 1'b1;
        end
        if (jobq_rd_cmd.phase2 && !tp_last_q[jobq_rd_cmd.slot]) begin
          tp_pend_q[jobq_rd_cmd.slot] <= 1'b1;
        end
      end
      if (jobq_idft_cmd_valid && idft_jobq_cmd_ready) begin
        tp_sent_q[jobq_idft_cmd.slot] <= 1'b1;
        tp_last_q[jobq_idft_cmd.slot] <= jobq_idft_cmd.last;
        if (jobq_idft_cmd.last) begin
          tp_pend_q[jobq_idft_cmd.slot] <= 1'b0;
        end
      end
      if (jobq_wr_cpl_valid && jobq_wr_cpl_ready) begin
        cpl_req_q <= 1'b1;
      end
      if (wr_jobq_cpl_resp_valid) begin
        cpl_req_q <= 1'b0;
        dp_q[cpl_oldest_slot] <= 1'b0;
      end
      if (val_fetch) begin
        dp_q[val_fetch_slot] <= 1'b0;
      end
    end
  end

  a_cfg_first :
  assert property (jobq_rd_cmd_valid |-> ldl_q[jobq_rd_cmd.slot] && sinr_q[jobq_rd_cmd.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_one_job_open :
  assert property (jobq_rd_cmd_valid |-> !open_q[!jobq_rd_cmd.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_cmd_ssor :
  assert property (jobq_rd_cmd_valid && !jobq_rd_cmd.eoj |-> jobq_rd_cmd.ssor == ssor_q[jobq_rd_cmd.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_eoj_no_ssor :
  assert property (jobq_rd_cmd_valid && jobq_rd_cmd.eoj |-> !jobq_rd_cmd.ssor)
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  // The end-of-job command carries its job's type too
  a_cmd_precode :
  assert property (jobq_rd_cmd_valid |-> jobq_rd_cmd.precode == prec_q[jobq_rd_cmd.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end

  // TP commands: only in a TP job with phase 2, after its last PRB command has been
  // taken, and the last one before the next job's configuration. They may follow the
  // end-of-job command, which smo_rd_dma needs before the last PRB's IQ tiles.
  a_phase2_tp_job :
  assert property (jobq_rd_cmd_valid && jobq_rd_cmd.phase2 |-> tp_q[jobq_rd_cmd.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_tp_cmd_tp_job :
  assert property (jobq_idft_cmd_valid |-> tp_q[jobq_idft_cmd.slot] && !tp_last_q[jobq_idft_cmd.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_tp_cmd_after_prbs :
  assert property (jobq_idft_cmd_valid |-> !(jobq_rd_cmd_valid && !jobq_rd_cmd.eoj &&
      jobq_rd_cmd.slot == jobq_idft_cmd.slot))
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_no_prb_after_tp :
  assert property (jobq_rd_cmd_valid && !jobq_rd_cmd.eoj |-> !tp_sent_q[jobq_rd_cmd.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  // A job that ends with an error never sent its last PRB, so smo_seq starts no phase 2 for it
  // and smo_rd_dma passes its end-of-job on at once
  a_failed_eoj_no_last :
  assert property (jobq_rd_cmd_valid && jobq_rd_cmd.eoj && jobq_rd_cmd.eoj_status != SMO_ST_OK
      |-> !job_last_q[jobq_rd_cmd.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: end-of-job with an error after the job's last PRB");
  end
  a_tp_before_next_job :
  assert property (jobq_ldl_cfg_valid |-> tp_pend_q == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end

  // TP records of the sinr configuration: only within the count, with an index
  // of the size table, and UE and size zero elsewhere. ssor and llr_scale are
  // given only to a job with a TP record.
  logic sinr_records_ok;

  always_comb begin
    sinr_records_ok = jobq_sinr_cfg.report_tp != '0 || (!jobq_sinr_cfg.ssor && jobq_sinr_cfg.llr_scale == '0);
    for (int record = 0; record < SMO_MAX_UE_LAYERS; record++) begin
      if (jobq_sinr_cfg.report_tp[record]) begin
        if ((SMO_REPORT_W + 1)'(record) >= jobq_sinr_cfg.report_count ||
            jobq_sinr_cfg.report_size[record] >= SMO_TP_SIZE_IDX_W'(SMO_TP_SIZES)) begin
          sinr_records_ok = 1'b0;
        end
      end else if (jobq_sinr_cfg.report_ue[record] != '0 || jobq_sinr_cfg.report_size[record] != '0) begin
        sinr_records_ok = 1'b0;
      end
    end
  end

  a_sinr_tp_records :
  assert property (jobq_sinr_cfg_valid |-> sinr_records_ok)
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end

  // A precoding job reaches the datapath only with alpha in [1, 2^64)
  a_prec_alpha :
  assert property (jobq_ldl_cfg_valid && jobq_ldl_cfg.job_type == SMO_JOB_PRECODE |-> !jobq_ldl_cfg.alpha[31] &&
      jobq_ldl_cfg.alpha[30:23] >= 8'd127 && jobq_ldl_cfg.alpha[30:23] <= 8'd190)
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end

  // Direction rule: no command of a job while the job in the other slot is of the
  // other type and still in its datapath
  a_direction :
  assert property (jobq_rd_cmd_valid |-> !(dp_q[!jobq_rd_cmd.slot] && !done_q[!jobq_rd_cmd.slot] &&
      prec_q[!jobq_rd_cmd.slot] != prec_q[jobq_rd_cmd.slot]))
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_done_expected :
  assert property (wr_jobq_done_valid |-> dp_q[wr_jobq_done.slot] && !done_q[wr_jobq_done.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_cpl_after_done :
  assert property (jobq_wr_cpl_valid |-> !dp_q[cpl_oldest_slot] || done_q[cpl_oldest_slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end
  a_cpl_one_at_a_time :
  assert property (jobq_wr_cpl_valid |-> !cpl_req_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_jobq: assertion failed");
  end

  logic unused_done;

  assign unused_done = ^{wr_jobq_done.status, wr_jobq_done.llr_bytes};

endmodule

bind smo_jobq smo_jobq_chk u_chk (.*);
