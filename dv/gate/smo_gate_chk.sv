// Gate-level check: from the first reset on, no control output of the netlist is unknown, and no
// address, length, strobe or response is unknown while its valid is asserted
module smo_gate_chk
  import smo_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic [1:0] s_axil_rresp,
    input logic irq,
    input logic m_axi_arvalid,
    input logic [SMO_AXI_ID_W-1:0] m_axi_arid,
    input smo_addr_t m_axi_araddr,
    input logic [SMO_AXI_LEN_W-1:0] m_axi_arlen,
    input logic m_axi_rready,
    input logic m_axi_awvalid,
    input logic [SMO_AXI_ID_W-1:0] m_axi_awid,
    input smo_addr_t m_axi_awaddr,
    input logic [SMO_AXI_LEN_W-1:0] m_axi_awlen,
    input logic m_axi_wvalid,
    input smo_strb_t m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_bready
);

  logic reset_seen;
  longint unsigned cycles_checked;
  longint unsigned reset_cycles;
  wire [10:0] controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready
  };

  initial begin
    reset_seen = 1'b0;
    cycles_checked = 0;
    reset_cycles = 0;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    if (reset_seen) begin
      cycles_checked <= cycles_checked + 1;
      if (!rst_n) reset_cycles <= reset_cycles + 1;
      if ($isunknown(controls)) begin
        smo_chk_pkg::failed();
        $error("gate: control outputs %b unknown at check cycle %0d (reset %b)", controls,
               cycles_checked, rst_n);
      end
      if (s_axil_bvalid && $isunknown(s_axil_bresp)) begin
        smo_chk_pkg::failed();
        $error("gate: unknown bresp");
      end
      if (s_axil_rvalid && $isunknown(s_axil_rresp)) begin
        smo_chk_pkg::failed();
        $error("gate: unknown rresp");
      end
      if (m_axi_arvalid && $isunknown({m_axi_arid, m_axi_araddr, m_axi_arlen})) begin
        smo_chk_pkg::failed();
        $error("gate: unknown read address %h", m_axi_araddr);
      end
      if (m_axi_awvalid && $isunknown({m_axi_awid, m_axi_awaddr, m_axi_awlen})) begin
        smo_chk_pkg::failed();
        $error("gate: unknown write address %h", m_axi_awaddr);
      end
      if (m_axi_wvalid && $isunknown({m_axi_wstrb, m_axi_wlast})) begin
        smo_chk_pkg::failed();
        $error("gate: unknown write strobes %h", m_axi_wstrb);
      end
    end
  end

  final begin
    $display("gate: control outputs known in %0d cycles checked, %0d of them in reset",
             cycles_checked, reset_cycles);
  end

endmodule
