// AXI4-Lite manager that programs the block as the DU driver does

class smo_tb_axil_drv;
  virtual smo_tb_axil_if vif;
  smo_tb_cfg cfg;
  smo_tb_rng rng;
  semaphore write_lock;
  semaphore read_lock;
  bit aborted;

  function new(virtual smo_tb_axil_if vif, smo_tb_cfg cfg, smo_tb_rng rng);
    this.vif   = vif;
    this.cfg   = cfg;
    this.rng   = rng;
    write_lock = new(1);
    read_lock  = new(1);
  endfunction

  task drive_idle();
    vif.awvalid <= 1'b0;
    vif.awaddr  <= '0;
    vif.awprot  <= '0;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr  <= '0;
    vif.arprot  <= '0;
    vif.rready  <= 1'b0;
  endtask

  task wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge vif.clk);
  endtask

  task send_aw(bit [11:0] addr);
    wait_cycles(rng.range(0, cfg.axil_delay_max));
    vif.awvalid <= 1'b1;
    vif.awaddr  <= addr;
    vif.awprot  <= 3'(rng.range(0, 7));
    do @(posedge vif.clk); while (!(vif.awready && vif.rst_n));
    vif.awvalid <= 1'b0;
  endtask

  task send_w(bit [31:0] data);
    wait_cycles(rng.range(0, cfg.axil_delay_max));
    vif.wvalid <= 1'b1;
    vif.wdata  <= data;
    vif.wstrb  <= 4'(rng.range(0, 15));
    do @(posedge vif.clk); while (!(vif.wready && vif.rst_n));
    vif.wvalid <= 1'b0;
  endtask

  // A write with AW and W in random order; WSTRB is random because the block ignores it
  task write(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp);
    write_lock.get();
    fork
      send_aw(addr);
      send_w(data);
    join
    wait_cycles(rng.range(0, cfg.axil_ready_delay_max));
    vif.bready <= 1'b1;
    do @(posedge vif.clk); while (!(vif.bvalid && vif.rst_n));
    resp = vif.bresp;
    vif.bready <= 1'b0;
    if (smo_tb_verbose)
      smo_tb_note($sformatf("register write %03h = %08h resp %0d", addr, data, resp));
    write_lock.put();
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    read_lock.get();
    wait_cycles(rng.range(0, cfg.axil_delay_max));
    vif.arvalid <= 1'b1;
    vif.araddr  <= addr;
    vif.arprot  <= 3'(rng.range(0, 7));
    do @(posedge vif.clk); while (!(vif.arready && vif.rst_n));
    vif.arvalid <= 1'b0;
    wait_cycles(rng.range(0, cfg.axil_ready_delay_max));
    vif.rready <= 1'b1;
    do @(posedge vif.clk); while (!(vif.rvalid && vif.rst_n));
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 1'b0;
    if (smo_tb_verbose)
      smo_tb_note($sformatf("register read %03h = %08h resp %0d", addr, data, resp));
    read_lock.put();
  endtask

  // Register accesses that expect OKAY
  task wr(bit [11:0] addr, bit [31:0] data);
    bit [1:0] resp;
    write(addr, data, resp);
    if (resp != SMO_AXI_RESP_OKAY)
      smo_tb_fail($sformatf("register write %03h got resp %0d", addr, resp));
  endtask

  task rd(bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    read(addr, data, resp);
    if (resp != SMO_AXI_RESP_OKAY)
      smo_tb_fail($sformatf("register read %03h got resp %0d", addr, resp));
  endtask

  task expect_reg(bit [11:0] addr, bit [31:0] value, bit [31:0] mask = '1);
    bit [31:0] data;
    rd(addr, data);
    if ((data & mask) != (value & mask))
      smo_tb_fail($sformatf(
                  "register %03h reads %08h, expected %08h (mask %08h)", addr, data, value, mask));
  endtask
endclass
