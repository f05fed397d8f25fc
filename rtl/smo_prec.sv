// Downlink unit of the precoder build. smo_prec_norm turns the layer norms of each precoding PRB into
// the factors q and t with the RSQRT of smo_ldl's scalar service, and smo_prec_grid rounds the port
// sums of the transposed apply into the output grid and writes it in bursts through smo_wr_dma. The
// output shift and grid geometry of each job are taken from the job queue's transfer to smo_ldl.
module smo_prec
  import smo_pkg::*;
  import smo_ldl_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    // job configuration, observed on the job queue's transfer to smo_ldl
    input  logic            jobq_ldl_cfg_valid,
    input  logic            jobq_ldl_cfg_ready,
    input  smo_job_cfg_t    jobq_ldl_cfg,
    // norms and normalization factors
    input  logic            seq_prec_norm_valid,
    output logic            seq_prec_norm_ready,
    input  smo_prec_norm_t  seq_prec_norm,
    output logic            prec_seq_scale_valid,
    input  logic            prec_seq_scale_ready,
    output smo_prec_scale_t prec_seq_scale,
    // port sums and markers of the apply, with credits
    input  logic            seq_prec_out_valid,
    input  smo_prec_out_t   seq_prec_out,
    output logic            prec_seq_credit,
    output logic            prec_seq_eoj_done,
    // scalar service of smo_ldl
    output logic            prec_ldl_req_valid,
    input  logic            prec_ldl_req_ready,
    output smo_scalar_req_t prec_ldl_req,
    input  logic            ldl_prec_rsp_valid,
    input  smo_scalar_rsp_t ldl_prec_rsp,
    // grid bursts
    output logic            prec_wr_grid_valid,
    input  logic            prec_wr_grid_ready,
    output smo_grid_beat_t  prec_wr_grid
);

  // Job settings per slot. A slot takes its next job only once the grid writes of the last one are
  // acknowledged, so the settings never change under a run that is still staged.
  logic [SMO_SLOTS-1:0][SMO_OUT_SHIFT_W-1:0] out_shift_q;
  smo_addr_t [SMO_SLOTS-1:0] grid_base_q;
  logic [SMO_SLOTS-1:0][SMO_GRID_STRIDE_W-1:0] grid_stride_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_shift_q   <= '0;
      grid_base_q   <= '0;
      grid_stride_q <= '0;
    end else if (jobq_ldl_cfg_valid && jobq_ldl_cfg_ready) begin
      out_shift_q[jobq_ldl_cfg.slot]   <= jobq_ldl_cfg.out_shift;
      grid_base_q[jobq_ldl_cfg.slot]   <= jobq_ldl_cfg.grid_base;
      grid_stride_q[jobq_ldl_cfg.slot] <= jobq_ldl_cfg.grid_stride;
    end
  end

  smo_prec_norm u_norm (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_prec_norm_valid (seq_prec_norm_valid),
      .seq_prec_norm_ready (seq_prec_norm_ready),
      .seq_prec_norm       (seq_prec_norm),
      .prec_seq_scale_valid(prec_seq_scale_valid),
      .prec_seq_scale_ready(prec_seq_scale_ready),
      .prec_seq_scale      (prec_seq_scale),
      .prec_ldl_req_valid  (prec_ldl_req_valid),
      .prec_ldl_req_ready  (prec_ldl_req_ready),
      .prec_ldl_req        (prec_ldl_req),
      .ldl_prec_rsp_valid  (ldl_prec_rsp_valid),
      .ldl_prec_rsp        (ldl_prec_rsp)
  );

  smo_prec_grid u_grid (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_out_shift     (out_shift_q),
      .cfg_grid_base     (grid_base_q),
      .cfg_grid_stride   (grid_stride_q),
      .seq_prec_out_valid(seq_prec_out_valid),
      .seq_prec_out      (seq_prec_out),
      .prec_seq_credit   (prec_seq_credit),
      .prec_seq_eoj_done (prec_seq_eoj_done),
      .prec_wr_grid_valid(prec_wr_grid_valid),
      .prec_wr_grid_ready(prec_wr_grid_ready),
      .prec_wr_grid      (prec_wr_grid)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // The job configuration brings more fields than the grid needs
  logic unused_cfg;
  assign unused_cfg = ^{jobq_ldl_cfg};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
