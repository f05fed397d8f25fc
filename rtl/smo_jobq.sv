// Job queue: registers, descriptor ring, validation, PRB command generation
// and completion entries. Descriptors are fetched and validated one at a time
// into two job slots used alternately; the generator expands one validated
// job at a time into PRB commands; completions are written in ring order.
// Every control read beat is taken the cycle it arrives.
module smo_jobq
  import smo_pkg::*;
#(
    parameter bit PRECODER = 1'b0,
    parameter logic [7:0] RELEASE_MINOR = smo_jobq_pkg::JOBQ_RELEASE_MINOR,
    parameter logic [7:0] RELEASE_PATCH = smo_jobq_pkg::JOBQ_RELEASE_PATCH
) (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [SMO_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [SMO_AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [SMO_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [SMO_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [SMO_AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic irq,
    output logic jobq_rd_ctl_req_valid,
    input logic jobq_rd_ctl_req_ready,
    output smo_rd_ctl_req_t jobq_rd_ctl_req,
    input logic rd_jobq_ctl_beat_valid,
    output logic rd_jobq_ctl_beat_ready,
    input smo_rd_ctl_beat_t rd_jobq_ctl_beat,
    output logic jobq_rd_cmd_valid,
    input logic jobq_rd_cmd_ready,
    output smo_prb_cmd_t jobq_rd_cmd,
    output logic jobq_idft_cmd_valid,
    input logic idft_jobq_cmd_ready,
    output smo_tp_cmd_t jobq_idft_cmd,
    input logic rd_jobq_abort_valid,
    input smo_slot_t rd_jobq_abort,
    output logic jobq_ldl_cfg_valid,
    input logic jobq_ldl_cfg_ready,
    output smo_job_cfg_t jobq_ldl_cfg,
    output logic jobq_sinr_cfg_valid,
    input logic jobq_sinr_cfg_ready,
    output smo_rpt_cfg_t jobq_sinr_cfg,
    output logic jobq_wr_cpl_valid,
    input logic jobq_wr_cpl_ready,
    output smo_cpl_wr_t jobq_wr_cpl,
    input logic wr_jobq_cpl_resp_valid,
    input logic wr_jobq_cpl_resp,
    input logic wr_jobq_done_valid,
    input smo_job_done_t wr_jobq_done,
    input logic seq_jobq_array_busy
);

  import smo_jobq_pkg::*;

  // Register file
  logic                               regs_enable;
  logic                               regs_halted;
  smo_addr_t                          regs_desc_base;
  logic        [      JOBQ_PTR_W-1:0] regs_desc_head;
  logic                               regs_desc_pending;
  smo_addr_t                          regs_cpl_base;
  logic        [      JOBQ_PTR_W-1:0] regs_cpl_tail;
  logic                               regs_cpl_full;
  logic                               val_desc_advance;
  logic                               cpl_advance;
  smo_status_e                        cpl_status;
  logic        [                 7:0] cpl_detail;
  logic        [SMO_DESC_INDEX_W-1:0] cpl_desc_index;
  logic                               cpl_fatal;
  logic                               core_idle;
  logic        [                 1:0] cpl_jobs_held;

  smo_jobq_regs #(
      .PRECODER(PRECODER),
      .RELEASE_MINOR(RELEASE_MINOR),
      .RELEASE_PATCH(RELEASE_PATCH)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .regs_enable(regs_enable),
      .regs_halted(regs_halted),
      .regs_desc_base(regs_desc_base),
      .regs_desc_head(regs_desc_head),
      .regs_desc_pending(regs_desc_pending),
      .regs_cpl_base(regs_cpl_base),
      .regs_cpl_tail(regs_cpl_tail),
      .regs_cpl_full(regs_cpl_full),
      .core_desc_advance(val_desc_advance),
      .core_cpl_advance(cpl_advance),
      .core_cpl_status(cpl_status),
      .core_cpl_detail(cpl_detail),
      .core_cpl_desc_index(cpl_desc_index),
      .core_fatal(cpl_fatal),
      .core_idle(core_idle),
      .core_jobs_held(cpl_jobs_held),
      .seq_jobq_array_busy(seq_jobq_array_busy)
  );

  // Control read beats go to the generator (GROUP_GEN) or the validation pass
  logic gen_beat_valid;
  logic val_beat_valid;

  assign rd_jobq_ctl_beat_ready = 1'b1;
  assign gen_beat_valid = rd_jobq_ctl_beat_valid && rd_jobq_ctl_beat.kind == SMO_RD_GROUP_GEN;
  assign val_beat_valid = rd_jobq_ctl_beat_valid && rd_jobq_ctl_beat.kind != SMO_RD_GROUP_GEN;

  // Validation pass
  logic             [     SMO_SLOTS-1:0]                                       cpl_slot_held;
  logic                                                                        val_fetch;
  smo_slot_t                                                                   val_fetch_slot;
  logic                                                                        val_req_valid;
  logic                                                                        val_req_grant;
  smo_rd_ctl_req_t                                                             val_req;
  logic                                                                        val_done;
  smo_slot_t                                                                   val_done_slot;
  logic                                                                        val_done_datapath;
  smo_status_e                                                                 val_done_status;
  logic             [               7:0]                                       val_done_detail;
  smo_jobq_job_t    [     SMO_SLOTS-1:0]                                       val_job;
  logic             [     SMO_SLOTS-1:0][        SMO_PORTS-1:0][SMO_VAR_W-1:0] val_noise;
  smo_mod_e         [     SMO_SLOTS-1:0][SMO_MAX_UE_LAYERS-1:0]                val_report_mod;
  logic                                                                        val_ue_wr_en;
  logic             [JOBQ_UE_ADDR_W-1:0]                                       val_ue_wr_addr;
  smo_jobq_ue_rec_t                                                            val_ue_wr_data;
  logic                                                                        val_busy;

  smo_jobq_val #(
      .PRECODER(PRECODER),
      .RELEASE_MINOR(RELEASE_MINOR)
  ) u_val (
      .clk(clk),
      .rst_n(rst_n),
      .regs_enable(regs_enable),
      .regs_halted(regs_halted),
      .regs_desc_pending(regs_desc_pending),
      .regs_desc_base(regs_desc_base),
      .regs_desc_head(regs_desc_head),
      .val_desc_advance(val_desc_advance),
      .core_slot_held(cpl_slot_held),
      .val_fetch(val_fetch),
      .val_fetch_slot(val_fetch_slot),
      .val_req_valid(val_req_valid),
      .val_req_grant(val_req_grant),
      .val_req(val_req),
      .val_beat_valid(val_beat_valid),
      .val_beat(rd_jobq_ctl_beat),
      .val_done(val_done),
      .val_done_slot(val_done_slot),
      .val_done_datapath(val_done_datapath),
      .val_done_status(val_done_status),
      .val_done_detail(val_done_detail),
      .val_job(val_job),
      .val_noise(val_noise),
      .val_report_mod(val_report_mod),
      .val_ue_wr_en(val_ue_wr_en),
      .val_ue_wr_addr(val_ue_wr_addr),
      .val_ue_wr_data(val_ue_wr_data),
      .val_busy(val_busy)
  );

  // Per-UE records of both slots
  logic                                  gen_ue_rd_en;
  logic             [JOBQ_UE_ADDR_W-1:0] gen_ue_rd_addr;
  smo_jobq_ue_rec_t                      gen_ue_rd_data;

  smo_ram_1r1w #(
      .WIDTH($bits(smo_jobq_ue_rec_t)),
      .DEPTH(SMO_SLOTS * SMO_MAX_UES)
  ) u_ue_ram (
      .clk(clk),
      .wr_en(val_ue_wr_en),
      .wr_addr(val_ue_wr_addr),
      .wr_data(val_ue_wr_data),
      .rd_en(gen_ue_rd_en),
      .rd_addr(gen_ue_rd_addr),
      .rd_data(gen_ue_rd_data)
  );

  // PRB command generator
  logic            [SMO_SLOTS-1:0] cpl_gen_ready;
  logic            [SMO_SLOTS-1:0] cpl_slot_datapath;
  smo_slot_t                       cpl_oldest_slot;
  logic                            gen_start;
  smo_slot_t                       gen_start_slot;
  logic                            gen_req_valid;
  logic                            gen_req_grant;
  smo_rd_ctl_req_t                 gen_req;
  logic                            gen_eoj;
  smo_slot_t                       gen_eoj_slot;
  smo_status_e                     gen_eoj_status;
  logic                            gen_busy;

  smo_jobq_gen #(
      .PRECODER(PRECODER)
  ) u_gen (
      .clk(clk),
      .rst_n(rst_n),
      .core_gen_ready(cpl_gen_ready),
      .core_oldest_slot(cpl_oldest_slot),
      .core_slot_datapath(cpl_slot_datapath),
      .gen_start(gen_start),
      .gen_start_slot(gen_start_slot),
      .val_job(val_job),
      .val_noise(val_noise),
      .val_report_mod(val_report_mod),
      .gen_ue_rd_en(gen_ue_rd_en),
      .gen_ue_rd_addr(gen_ue_rd_addr),
      .gen_ue_rd_data(gen_ue_rd_data),
      .gen_req_valid(gen_req_valid),
      .gen_req_grant(gen_req_grant),
      .gen_req(gen_req),
      .gen_beat_valid(gen_beat_valid),
      .gen_beat(rd_jobq_ctl_beat),
      .rd_jobq_abort_valid(rd_jobq_abort_valid),
      .rd_jobq_abort(rd_jobq_abort),
      .jobq_rd_cmd_valid(jobq_rd_cmd_valid),
      .jobq_rd_cmd_ready(jobq_rd_cmd_ready),
      .jobq_rd_cmd(jobq_rd_cmd),
      .jobq_idft_cmd_valid(jobq_idft_cmd_valid),
      .idft_jobq_cmd_ready(idft_jobq_cmd_ready),
      .jobq_idft_cmd(jobq_idft_cmd),
      .jobq_ldl_cfg_valid(jobq_ldl_cfg_valid),
      .jobq_ldl_cfg_ready(jobq_ldl_cfg_ready),
      .jobq_ldl_cfg(jobq_ldl_cfg),
      .jobq_sinr_cfg_valid(jobq_sinr_cfg_valid),
      .jobq_sinr_cfg_ready(jobq_sinr_cfg_ready),
      .jobq_sinr_cfg(jobq_sinr_cfg),
      .gen_eoj(gen_eoj),
      .gen_eoj_slot(gen_eoj_slot),
      .gen_eoj_status(gen_eoj_status),
      .gen_busy(gen_busy)
  );

  // Control read requests: one output register, validation first
  logic                  req_valid_q;
  smo_rd_ctl_req_t       req_q;
  logic                  req_load;
  logic            [5:0] ctl_outstanding_q;
  logic                  desc_issue;

  assign req_load      = !req_valid_q || jobq_rd_ctl_req_ready;
  assign val_req_grant = req_load && val_req_valid;
  assign gen_req_grant = req_load && !val_req_valid && gen_req_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (req_load) begin
      req_valid_q <= val_req_valid || gen_req_valid;
      req_q       <= val_req_valid ? val_req : gen_req;
    end
  end

  assign jobq_rd_ctl_req_valid = req_valid_q;
  assign jobq_rd_ctl_req       = req_q;
  assign desc_issue            = req_valid_q && jobq_rd_ctl_req_ready && req_q.kind == SMO_RD_DESC;

  // Control beats still to come, for STATUS.IDLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_outstanding_q <= '0;
    end else begin
      ctl_outstanding_q <= ctl_outstanding_q +
          ((req_valid_q && jobq_rd_ctl_req_ready) ? 6'(req_q.beats_m1) + 6'd1 : 6'd0) -
          6'(rd_jobq_ctl_beat_valid);
    end
  end

  // Slots and completions
  logic cpl_busy;

  smo_jobq_cpl u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .regs_halted(regs_halted),
      .regs_cpl_full(regs_cpl_full),
      .regs_cpl_base(regs_cpl_base),
      .regs_cpl_tail(regs_cpl_tail),
      .regs_desc_head(regs_desc_head),
      .val_fetch(val_fetch),
      .val_fetch_slot(val_fetch_slot),
      .desc_issue(desc_issue),
      .desc_issue_slot(req_q.slot),
      .val_done(val_done),
      .val_done_slot(val_done_slot),
      .val_done_datapath(val_done_datapath),
      .val_done_status(val_done_status),
      .val_done_detail(val_done_detail),
      .val_job(val_job),
      .gen_start(gen_start),
      .gen_start_slot(gen_start_slot),
      .gen_eoj(gen_eoj),
      .gen_eoj_slot(gen_eoj_slot),
      .gen_eoj_status(gen_eoj_status),
      .wr_jobq_done_valid(wr_jobq_done_valid),
      .wr_jobq_done(wr_jobq_done),
      .jobq_wr_cpl_valid(jobq_wr_cpl_valid),
      .jobq_wr_cpl_ready(jobq_wr_cpl_ready),
      .jobq_wr_cpl(jobq_wr_cpl),
      .wr_jobq_cpl_resp_valid(wr_jobq_cpl_resp_valid),
      .wr_jobq_cpl_resp(wr_jobq_cpl_resp),
      .cpl_slot_held(cpl_slot_held),
      .cpl_gen_ready(cpl_gen_ready),
      .cpl_slot_datapath(cpl_slot_datapath),
      .cpl_oldest_slot(cpl_oldest_slot),
      .cpl_advance(cpl_advance),
      .cpl_status(cpl_status),
      .cpl_detail(cpl_detail),
      .cpl_desc_index(cpl_desc_index),
      .cpl_fatal(cpl_fatal),
      .cpl_jobs_held(cpl_jobs_held),
      .cpl_busy(cpl_busy)
  );

  assign core_idle = cpl_jobs_held == 2'd0 && ctl_outstanding_q == '0 && !req_valid_q && !val_busy && !gen_busy &&
      !cpl_busy;

  // AXI4-Lite protection and strobes carry no meaning here
  logic unused_axil;

  assign unused_axil = ^{s_axil_awprot, s_axil_arprot, s_axil_wstrb, rd_jobq_ctl_beat.last};

endmodule
