// Stand-in for smo_prec in gate-level runs of its unit testbench: the routed netlist, renamed
// smo_prec_netlist, under the RTL name and ports, with checks of unknown outputs
module smo_prec
  import smo_pkg::*;
  import smo_ldl_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            jobq_ldl_cfg_valid,
    input  logic            jobq_ldl_cfg_ready,
    input  smo_job_cfg_t    jobq_ldl_cfg,
    input  logic            seq_prec_norm_valid,
    output logic            seq_prec_norm_ready,
    input  smo_prec_norm_t  seq_prec_norm,
    output logic            prec_seq_scale_valid,
    input  logic            prec_seq_scale_ready,
    output smo_prec_scale_t prec_seq_scale,
    input  logic            seq_prec_out_valid,
    input  smo_prec_out_t   seq_prec_out,
    output logic            prec_seq_credit,
    output logic            prec_seq_eoj_done,
    output logic            prec_ldl_req_valid,
    input  logic            prec_ldl_req_ready,
    output smo_scalar_req_t prec_ldl_req,
    input  logic            ldl_prec_rsp_valid,
    input  smo_scalar_rsp_t ldl_prec_rsp,
    output logic            prec_wr_grid_valid,
    input  logic            prec_wr_grid_ready,
    output smo_grid_beat_t  prec_wr_grid
);

  smo_prec_netlist u_netlist (
      .clk                 (clk),
      .rst_n               (rst_n),
      .jobq_ldl_cfg_valid  (jobq_ldl_cfg_valid),
      .jobq_ldl_cfg_ready  (jobq_ldl_cfg_ready),
      .jobq_ldl_cfg        (jobq_ldl_cfg),
      .seq_prec_norm_valid (seq_prec_norm_valid),
      .seq_prec_norm_ready (seq_prec_norm_ready),
      .seq_prec_norm       (seq_prec_norm),
      .prec_seq_scale_valid(prec_seq_scale_valid),
      .prec_seq_scale_ready(prec_seq_scale_ready),
      .prec_seq_scale      (prec_seq_scale),
      .seq_prec_out_valid  (seq_prec_out_valid),
      .seq_prec_out        (seq_prec_out),
      .prec_seq_credit     (prec_seq_credit),
      .prec_seq_eoj_done   (prec_seq_eoj_done),
      .prec_ldl_req_valid  (prec_ldl_req_valid),
      .prec_ldl_req_ready  (prec_ldl_req_ready),
      .prec_ldl_req        (prec_ldl_req),
      .ldl_prec_rsp_valid  (ldl_prec_rsp_valid),
      .ldl_prec_rsp        (ldl_prec_rsp),
      .prec_wr_grid_valid  (prec_wr_grid_valid),
      .prec_wr_grid_ready  (prec_wr_grid_ready),
      .prec_wr_grid        (prec_wr_grid)
  );

  wire [5:0] controls = {
    seq_prec_norm_ready,
    prec_seq_scale_valid,
    prec_seq_credit,
    prec_seq_eoj_done,
    prec_ldl_req_valid,
    prec_wr_grid_valid
  };

  logic reset_seen = 1'b0;
  longint unsigned cycles_checked = 0;
  longint unsigned reset_cycles = 0;

  // Checks from the edge after the first one in reset
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    if (reset_seen) begin
      cycles_checked <= cycles_checked + 1;
      if (rst_n !== 1'b1) reset_cycles <= reset_cycles + 1;
      if ($isunknown(controls)) begin
        smo_chk_pkg::failed();
        $error("gate: control outputs %b unknown at check cycle %0d (reset %b)", controls,
               cycles_checked, rst_n);
      end
      if (prec_seq_scale_valid && $isunknown({prec_seq_scale.slot, prec_seq_scale.prb})) begin
        smo_chk_pkg::failed();
        $error("gate: unknown slot or PRB on a scale item");
      end
      if (prec_ldl_req_valid && $isunknown({prec_ldl_req.op, prec_ldl_req.tag})) begin
        smo_chk_pkg::failed();
        $error("gate: unknown operation or tag on a service request");
      end
      if (prec_wr_grid_valid && $isunknown(
              {prec_wr_grid.slot, prec_wr_grid.first, prec_wr_grid.last}
          )) begin
        smo_chk_pkg::failed();
        $error("gate: unknown slot, first or last on a grid beat");
      end
      if (prec_wr_grid_valid && prec_wr_grid.first === 1'b1 && $isunknown(
              {prec_wr_grid.addr, prec_wr_grid.len}
          )) begin
        smo_chk_pkg::failed();
        $error("gate: unknown address or length on a first grid beat");
      end
    end
  end

  final begin
    $display("gate: control outputs checked in %0d cycles, %0d of them in reset", cycles_checked,
             reset_cycles);
  end

endmodule
