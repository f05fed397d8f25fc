// Placeholder body: ports only, outputs held at zero until the unit is written
module smo_wr_dma
  import smo_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic m_axi_awvalid,
    input  logic m_axi_awready,
    output logic [SMO_AXI_ID_W-1:0] m_axi_awid,
    output smo_addr_t m_axi_awaddr,
    output logic [SMO_AXI_LEN_W-1:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic [3:0] m_axi_awqos,
    output logic m_axi_wvalid,
    input  logic m_axi_wready,
    output smo_beat_t m_axi_wdata,
    output smo_strb_t m_axi_wstrb,
    output logic m_axi_wlast,
    input  logic m_axi_bvalid,
    output logic m_axi_bready,
    input  logic [SMO_AXI_ID_W-1:0] m_axi_bid,
    input  logic [1:0] m_axi_bresp,
    input  logic seq_wr_cmd_valid,
    output logic seq_wr_cmd_ready,
    input  smo_prb_cmd_t seq_wr_cmd,
    input  logic demap_wr_llr_valid,
    output logic demap_wr_llr_ready,
    input  smo_llr_t demap_wr_llr,
    input  logic sinr_wr_rpt_valid,
    output logic sinr_wr_rpt_ready,
    input  smo_rpt_wr_t sinr_wr_rpt,
    input  logic jobq_wr_cpl_valid,
    output logic jobq_wr_cpl_ready,
    input  smo_cpl_wr_t jobq_wr_cpl,
    output logic wr_jobq_cpl_resp_valid,
    output logic wr_jobq_cpl_resp,
    output logic wr_jobq_done_valid,
    output smo_job_done_t wr_jobq_done
);

  assign m_axi_awvalid = '0;
  assign m_axi_awid = '0;
  assign m_axi_awaddr = '0;
  assign m_axi_awlen = '0;
  assign m_axi_awsize = '0;
  assign m_axi_awburst = '0;
  assign m_axi_awlock = '0;
  assign m_axi_awcache = '0;
  assign m_axi_awprot = '0;
  assign m_axi_awqos = '0;
  assign m_axi_wvalid = '0;
  assign m_axi_wdata = '0;
  assign m_axi_wstrb = '0;
  assign m_axi_wlast = '0;
  assign m_axi_bready = '0;
  assign seq_wr_cmd_ready = '0;
  assign demap_wr_llr_ready = '0;
  assign sinr_wr_rpt_ready = '0;
  assign jobq_wr_cpl_ready = '0;
  assign wr_jobq_cpl_resp_valid = '0;
  assign wr_jobq_cpl_resp = '0;
  assign wr_jobq_done_valid = '0;
  assign wr_jobq_done = '0;

endmodule
