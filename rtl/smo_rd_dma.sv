// Placeholder body: ports only, outputs held at zero until the unit is written
module smo_rd_dma
  import smo_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic m_axi_arvalid,
    input  logic m_axi_arready,
    output logic [SMO_AXI_ID_W-1:0] m_axi_arid,
    output smo_addr_t m_axi_araddr,
    output logic [SMO_AXI_LEN_W-1:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic [3:0] m_axi_arqos,
    input  logic m_axi_rvalid,
    output logic m_axi_rready,
    input  logic [SMO_AXI_ID_W-1:0] m_axi_rid,
    input  smo_beat_t m_axi_rdata,
    input  logic [1:0] m_axi_rresp,
    input  logic m_axi_rlast,
    input  logic jobq_rd_ctl_req_valid,
    output logic jobq_rd_ctl_req_ready,
    input  smo_rd_ctl_req_t jobq_rd_ctl_req,
    output logic rd_jobq_ctl_beat_valid,
    input  logic rd_jobq_ctl_beat_ready,
    output smo_rd_ctl_beat_t rd_jobq_ctl_beat,
    input  logic jobq_rd_cmd_valid,
    output logic jobq_rd_cmd_ready,
    input  smo_prb_cmd_t jobq_rd_cmd,
    output logic rd_jobq_abort_valid,
    output smo_slot_t rd_jobq_abort,
    output logic rd_tile_data_valid,
    input  logic rd_tile_data_ready,
    output smo_rd_data_t rd_tile_data
);

  assign m_axi_arvalid = '0;
  assign m_axi_arid = '0;
  assign m_axi_araddr = '0;
  assign m_axi_arlen = '0;
  assign m_axi_arsize = '0;
  assign m_axi_arburst = '0;
  assign m_axi_arlock = '0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot = '0;
  assign m_axi_arqos = '0;
  assign m_axi_rready = '0;
  assign jobq_rd_ctl_req_ready = '0;
  assign rd_jobq_ctl_beat_valid = '0;
  assign rd_jobq_ctl_beat = '0;
  assign jobq_rd_cmd_ready = '0;
  assign rd_jobq_abort_valid = '0;
  assign rd_jobq_abort = '0;
  assign rd_tile_data_valid = '0;
  assign rd_tile_data = '0;

endmodule
