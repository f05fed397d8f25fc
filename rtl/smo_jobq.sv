// Placeholder body: ports only, outputs held at zero until the unit is written
module smo_jobq
  import smo_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic s_axil_awvalid,
    output logic s_axil_awready,
    input  logic [SMO_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [2:0] s_axil_awprot,
    input  logic s_axil_wvalid,
    output logic s_axil_wready,
    input  logic [SMO_AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [SMO_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input  logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    input  logic s_axil_arvalid,
    output logic s_axil_arready,
    input  logic [SMO_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [2:0] s_axil_arprot,
    output logic s_axil_rvalid,
    input  logic s_axil_rready,
    output logic [SMO_AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic irq,
    output logic jobq_rd_ctl_req_valid,
    input  logic jobq_rd_ctl_req_ready,
    output smo_rd_ctl_req_t jobq_rd_ctl_req,
    input  logic rd_jobq_ctl_beat_valid,
    output logic rd_jobq_ctl_beat_ready,
    input  smo_rd_ctl_beat_t rd_jobq_ctl_beat,
    output logic jobq_rd_cmd_valid,
    input  logic jobq_rd_cmd_ready,
    output smo_prb_cmd_t jobq_rd_cmd,
    input  logic rd_jobq_abort_valid,
    input  smo_slot_t rd_jobq_abort,
    output logic jobq_ldl_cfg_valid,
    input  logic jobq_ldl_cfg_ready,
    output smo_job_cfg_t jobq_ldl_cfg,
    output logic jobq_sinr_cfg_valid,
    input  logic jobq_sinr_cfg_ready,
    output smo_rpt_cfg_t jobq_sinr_cfg,
    output logic jobq_wr_cpl_valid,
    input  logic jobq_wr_cpl_ready,
    output smo_cpl_wr_t jobq_wr_cpl,
    input  logic wr_jobq_cpl_resp_valid,
    input  logic wr_jobq_cpl_resp,
    input  logic wr_jobq_done_valid,
    input  smo_job_done_t wr_jobq_done,
    input  logic seq_jobq_array_busy
);

  assign s_axil_awready = '0;
  assign s_axil_wready = '0;
  assign s_axil_bvalid = '0;
  assign s_axil_bresp = '0;
  assign s_axil_arready = '0;
  assign s_axil_rvalid = '0;
  assign s_axil_rdata = '0;
  assign s_axil_rresp = '0;
  assign irq = '0;
  assign jobq_rd_ctl_req_valid = '0;
  assign jobq_rd_ctl_req = '0;
  assign rd_jobq_ctl_beat_ready = '0;
  assign jobq_rd_cmd_valid = '0;
  assign jobq_rd_cmd = '0;
  assign jobq_ldl_cfg_valid = '0;
  assign jobq_ldl_cfg = '0;
  assign jobq_sinr_cfg_valid = '0;
  assign jobq_sinr_cfg = '0;
  assign jobq_wr_cpl_valid = '0;
  assign jobq_wr_cpl = '0;

endmodule
