// AXI4 manager port of the block as seen by the memory model
interface smo_tb_axi_if (
    input logic clk,
    input logic rst_n
);
  import smo_pkg::*;

  logic                          arvalid;
  logic                          arready;
  logic      [ SMO_AXI_ID_W-1:0] arid;
  smo_addr_t                     araddr;
  logic      [SMO_AXI_LEN_W-1:0] arlen;
  logic      [              2:0] arsize;
  logic      [              1:0] arburst;
  logic                          arlock;
  logic      [              3:0] arcache;
  logic      [              2:0] arprot;
  logic      [              3:0] arqos;

  logic                          rvalid;
  logic                          rready;
  logic      [ SMO_AXI_ID_W-1:0] rid;
  smo_beat_t                     rdata;
  logic      [              1:0] rresp;
  logic                          rlast;

  logic                          awvalid;
  logic                          awready;
  logic      [ SMO_AXI_ID_W-1:0] awid;
  smo_addr_t                     awaddr;
  logic      [SMO_AXI_LEN_W-1:0] awlen;
  logic      [              2:0] awsize;
  logic      [              1:0] awburst;
  logic                          awlock;
  logic      [              3:0] awcache;
  logic      [              2:0] awprot;
  logic      [              3:0] awqos;

  logic                          wvalid;
  logic                          wready;
  smo_beat_t                     wdata;
  smo_strb_t                     wstrb;
  logic                          wlast;

  logic                          bvalid;
  logic                          bready;
  logic      [ SMO_AXI_ID_W-1:0] bid;
  logic      [              1:0] bresp;
endinterface
