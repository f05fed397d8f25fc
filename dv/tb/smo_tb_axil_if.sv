// AXI4-Lite register port, interrupt and reset of the block
interface smo_tb_axil_if (
    input logic clk
);
  import smo_pkg::*;

  logic                       rst_n;
  logic                       irq;

  logic                       awvalid;
  logic                       awready;
  logic [SMO_AXIL_ADDR_W-1:0] awaddr;
  logic [                2:0] awprot;
  logic                       wvalid;
  logic                       wready;
  logic [SMO_AXIL_DATA_W-1:0] wdata;
  logic [                3:0] wstrb;
  logic                       bvalid;
  logic                       bready;
  logic [                1:0] bresp;
  logic                       arvalid;
  logic                       arready;
  logic [SMO_AXIL_ADDR_W-1:0] araddr;
  logic [                2:0] arprot;
  logic                       rvalid;
  logic                       rready;
  logic [SMO_AXIL_DATA_W-1:0] rdata;
  logic [                1:0] rresp;
endinterface
