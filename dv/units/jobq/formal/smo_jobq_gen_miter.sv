// Miter of the PRB command generator against a changed copy of itself
module smo_jobq_gen_miter
  import smo_pkg::*;
  import smo_jobq_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic [SMO_SLOTS-1:0] core_gen_ready,
    input smo_slot_t core_oldest_slot,
    input logic [SMO_SLOTS-1:0] core_slot_datapath,
    input smo_jobq_job_t [SMO_SLOTS-1:0] val_job,
    input logic [SMO_SLOTS-1:0][SMO_PORTS-1:0][SMO_VAR_W-1:0] val_noise,
    input smo_mod_e [SMO_SLOTS-1:0][SMO_MAX_UE_LAYERS-1:0] val_report_mod,
    input smo_jobq_ue_rec_t gen_ue_rd_data,
    input logic gen_req_grant,
    input logic gen_beat_valid,
    input smo_rd_ctl_beat_t gen_beat,
    input logic rd_jobq_abort_valid,
    input smo_slot_t rd_jobq_abort,
    input logic jobq_rd_cmd_ready,
    input logic jobq_ldl_cfg_ready,
    input logic jobq_sinr_cfg_ready
);

  // Outputs of both copies
  typedef struct packed {
    logic                      gen_start;
    smo_slot_t                 gen_start_slot;
    logic                      gen_ue_rd_en;
    logic [JOBQ_UE_ADDR_W-1:0] gen_ue_rd_addr;
    logic                      gen_req_valid;
    smo_rd_ctl_req_t           gen_req;
    logic                      jobq_rd_cmd_valid;
    smo_prb_cmd_t              jobq_rd_cmd;
    logic                      jobq_ldl_cfg_valid;
    smo_job_cfg_t              jobq_ldl_cfg;
    logic                      jobq_sinr_cfg_valid;
    smo_rpt_cfg_t              jobq_sinr_cfg;
    logic                      gen_eoj;
    smo_slot_t                 gen_eoj_slot;
    smo_status_e               gen_eoj_status;
    logic                      gen_busy;
  } gen_out_t;

  gen_out_t design_out;
  gen_out_t changed_out;

  smo_jobq_gen #(
      .PRECODER(PRECODER)
  ) u_design (
      .clk(clk),
      .rst_n(rst_n),
      .core_gen_ready(core_gen_ready),
      .core_oldest_slot(core_oldest_slot),
      .core_slot_datapath(core_slot_datapath),
      .gen_start(design_out.gen_start),
      .gen_start_slot(design_out.gen_start_slot),
      .val_job(val_job),
      .val_noise(val_noise),
      .val_report_mod(val_report_mod),
      .gen_ue_rd_en(design_out.gen_ue_rd_en),
      .gen_ue_rd_addr(design_out.gen_ue_rd_addr),
      .gen_ue_rd_data(gen_ue_rd_data),
      .gen_req_valid(design_out.gen_req_valid),
      .gen_req_grant(gen_req_grant),
      .gen_req(design_out.gen_req),
      .gen_beat_valid(gen_beat_valid),
      .gen_beat(gen_beat),
      .rd_jobq_abort_valid(rd_jobq_abort_valid),
      .rd_jobq_abort(rd_jobq_abort),
      .jobq_rd_cmd_valid(design_out.jobq_rd_cmd_valid),
      .jobq_rd_cmd_ready(jobq_rd_cmd_ready),
      .jobq_rd_cmd(design_out.jobq_rd_cmd),
      .jobq_ldl_cfg_valid(design_out.jobq_ldl_cfg_valid),
      .jobq_ldl_cfg_ready(jobq_ldl_cfg_ready),
      .jobq_ldl_cfg(design_out.jobq_ldl_cfg),
      .jobq_sinr_cfg_valid(design_out.jobq_sinr_cfg_valid),
      .jobq_sinr_cfg_ready(jobq_sinr_cfg_ready),
      .jobq_sinr_cfg(design_out.jobq_sinr_cfg),
      .gen_eoj(design_out.gen_eoj),
      .gen_eoj_slot(design_out.gen_eoj_slot),
      .gen_eoj_status(design_out.gen_eoj_status),
      .gen_busy(design_out.gen_busy)
  );

  smo_jobq_gen_changed #(
      .PRECODER(PRECODER)
  ) u_changed (
      .clk(clk),
      .rst_n(rst_n),
      .core_gen_ready(core_gen_ready),
      .core_oldest_slot(core_oldest_slot),
      .core_slot_datapath(core_slot_datapath),
      .gen_start(changed_out.gen_start),
      .gen_start_slot(changed_out.gen_start_slot),
      .val_job(val_job),
      .val_noise(val_noise),
      .val_report_mod(val_report_mod),
      .gen_ue_rd_en(changed_out.gen_ue_rd_en),
      .gen_ue_rd_addr(changed_out.gen_ue_rd_addr),
      .gen_ue_rd_data(gen_ue_rd_data),
      .gen_req_valid(changed_out.gen_req_valid),
      .gen_req_grant(gen_req_grant),
      .gen_req(changed_out.gen_req),
      .gen_beat_valid(gen_beat_valid),
      .gen_beat(gen_beat),
      .rd_jobq_abort_valid(rd_jobq_abort_valid),
      .rd_jobq_abort(rd_jobq_abort),
      .jobq_rd_cmd_valid(changed_out.jobq_rd_cmd_valid),
      .jobq_rd_cmd_ready(jobq_rd_cmd_ready),
      .jobq_rd_cmd(changed_out.jobq_rd_cmd),
      .jobq_ldl_cfg_valid(changed_out.jobq_ldl_cfg_valid),
      .jobq_ldl_cfg_ready(jobq_ldl_cfg_ready),
      .jobq_ldl_cfg(changed_out.jobq_ldl_cfg),
      .jobq_sinr_cfg_valid(changed_out.jobq_sinr_cfg_valid),
      .jobq_sinr_cfg_ready(jobq_sinr_cfg_ready),
      .jobq_sinr_cfg(changed_out.jobq_sinr_cfg),
      .gen_eoj(changed_out.gen_eoj),
      .gen_eoj_slot(changed_out.gen_eoj_slot),
      .gen_eoj_status(changed_out.gen_eoj_status),
      .gen_busy(changed_out.gen_busy)
  );

  // Both copies start in reset; rst_n is free afterwards, so resets in mid-run are covered
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
    assert (design_out == changed_out);
  end

endmodule
