// Top-level testbench of smo_top
module tb_top;
  import smo_pkg::*;
  import smo_tb_pkg::*;
  import smo_model_dpi::smo_prec_model_install;
  import smo_model_dpi::smo_model_set_release;

  parameter bit PRECODER = 1'b0;

  logic clk;
  smo_tb_axil_if axil (.clk(clk));
  smo_tb_axi_if axi (
      .clk  (clk),
      .rst_n(axil.rst_n)
  );

  // The first rising edge waits until time 2 so that rst_n can fall at time 1, after the random start state is
  // set. Keep these processes in number and order, because the simulator seeds each process by its place.
  initial clk = 1'b0;
  always #1 if ($time > 1) clk = ~clk;

  // A random start can leave the synchronizer's output flop at 0, and then the units see no reset edge and keep
  // their random state up to the first clock edge. We set the flop to 1 to give them the edge that the reset
  // level gives in hardware.
  initial begin
    axil.rst_n = 1'b1;
`ifndef SMO_GATE
    #0
    if (u_dut.u_rst_sync.sync_q === 1'b0) begin
      $display("reset: synchronizer output flop started at 0, set to 1 before rst_n falls");
      force u_dut.u_rst_sync.sync_q = 1'b1;
      release u_dut.u_rst_sync.sync_q;
    end
`endif
    #1 axil.rst_n = 1'b0;
  end

  always @(posedge clk) smo_tb_cycle <= smo_tb_cycle + 1;

  smo_top #(
      .PRECODER(PRECODER)
  ) u_dut (
      .clk           (clk),
      .rst_n         (axil.rst_n),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awprot (axil.awprot),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arprot (axil.arprot),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .irq           (axil.irq),
      .m_axi_arvalid (axi.arvalid),
      .m_axi_arready (axi.arready),
      .m_axi_arid    (axi.arid),
      .m_axi_araddr  (axi.araddr),
      .m_axi_arlen   (axi.arlen),
      .m_axi_arsize  (axi.arsize),
      .m_axi_arburst (axi.arburst),
      .m_axi_arlock  (axi.arlock),
      .m_axi_arcache (axi.arcache),
      .m_axi_arprot  (axi.arprot),
      .m_axi_arqos   (axi.arqos),
      .m_axi_rvalid  (axi.rvalid),
      .m_axi_rready  (axi.rready),
      .m_axi_rid     (axi.rid),
      .m_axi_rdata   (axi.rdata),
      .m_axi_rresp   (axi.rresp),
      .m_axi_rlast   (axi.rlast),
      .m_axi_awvalid (axi.awvalid),
      .m_axi_awready (axi.awready),
      .m_axi_awid    (axi.awid),
      .m_axi_awaddr  (axi.awaddr),
      .m_axi_awlen   (axi.awlen),
      .m_axi_awsize  (axi.awsize),
      .m_axi_awburst (axi.awburst),
      .m_axi_awlock  (axi.awlock),
      .m_axi_awcache (axi.awcache),
      .m_axi_awprot  (axi.awprot),
      .m_axi_awqos   (axi.awqos),
      .m_axi_wvalid  (axi.wvalid),
      .m_axi_wready  (axi.wready),
      .m_axi_wdata   (axi.wdata),
      .m_axi_wstrb   (axi.wstrb),
      .m_axi_wlast   (axi.wlast),
      .m_axi_bvalid  (axi.bvalid),
      .m_axi_bready  (axi.bready),
      .m_axi_bid     (axi.bid),
      .m_axi_bresp   (axi.bresp)
  );

  smo_tb_axi_chk u_axi_chk (.axi(axi));
  smo_tb_cover_regs u_cover_regs (.axil(axil));

  // Ports quiet in reset and for three edges after it
  int unsigned edges_after_reset;
  always @(posedge clk or negedge axil.rst_n) begin
    if (!axil.rst_n) edges_after_reset <= 0;
    else if (edges_after_reset < 3) edges_after_reset <= edges_after_reset + 1;
  end

  wire [10:0] quiet_outputs = {
    axil.awready,
    axil.wready,
    axil.arready,
    axil.bvalid,
    axil.rvalid,
    axil.irq,
    axi.arvalid,
    axi.awvalid,
    axi.wvalid,
    axi.rready,
    axi.bready
  };

  always @(posedge clk) begin
    if (!axil.rst_n || edges_after_reset < 3) begin
      a_reset_quiet :
      assert (quiet_outputs == '0)
      else
        smo_tb_assert_fail(
            $sformatf(
            "reset: outputs %b active %0d edges after reset", quiet_outputs, edges_after_reset));
    end
  end

  // SINR monitor on the statistics stream into smo_sinr, which carries both exact and SSOR statistics.
  // The netlist has no such stream, so a gate-level run checks the statistics only as report records.
  smo_tb_env env;
  longint unsigned watchdog_end;

`ifndef SMO_GATE
  always @(posedge clk) begin
    if (env != null && axil.rst_n && u_dut.mux_sinr_stat_valid && u_dut.mux_sinr_stat_ready) begin
      if (smo_tb_verbose)
        smo_tb_note($sformatf(
                    "stat slot %0d prb %0d layer %0d",
                    u_dut.mux_sinr_stat.slot,
                    u_dut.mux_sinr_stat.prb,
                    u_dut.mux_sinr_stat.layer
                    ));
      env.sb.on_stat(u_dut.mux_sinr_stat);
    end
  end
`endif

  initial begin
    smo_tb_cfg cfg;
    smo_tb_test test;
    string name;
    longint unsigned seed;
    int model_minor;
    cfg  = new();
    name = "smoke";
    // The simulator's seed picks the stimulus unless +seed is given
    seed = {$urandom(), $urandom()};
    void'($value$plusargs("test=%s", name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("sinr_dump=%s", cfg.sinr_dump_path));
    smo_tb_verbose = $test$plusargs("verbose");
    cfg.test_name = name;
    cfg.seed = seed;
    test = smo_tb_make_test(name);
    if (test == null) test = smo_tb_make_cover_test(name);
    if (test == null) test = smo_tb_make_tp_test(name);
    if (test == null) test = smo_tb_make_tp_stress_test(name);
    if (test == null) test = smo_tb_make_tp_plan_test(name);
    if (test == null) test = smo_tb_make_recovery_test(name);
    if (test == null) test = smo_tb_make_probe_test(name);
    if (test == null) test = smo_tb_make_reset_test(name);
    if (test == null) begin
      $display("TEST FAILED: no test named %s", name);
      $fatal(1, "unknown test");
    end
    if (PRECODER) smo_prec_model_install(1);

    // Model release: that of the block (1.1) unless a test asks for another
    model_minor = 1;
    void'($value$plusargs("model_minor=%d", model_minor));
    smo_model_set_release(1, model_minor);
    test.configure(cfg);
    void'($value$plusargs("watchdog=%d", cfg.watchdog_cycles));
    env = new(cfg, axi, axil, int'(PRECODER));
`ifdef SMO_GATE
    env.sb.stats_watched = 0;
`endif
    test.env = env;
    $display("test %s seed %0d precoder %0d watchdog %0d cycles", name, seed, PRECODER,
             cfg.watchdog_cycles);
    env.start();
    watchdog_end = smo_tb_cycle + cfg.watchdog_cycles;
    fork
      begin
        test.run();
        env.final_check();
      end
      begin
        wait (smo_tb_cycle >= watchdog_end);
        smo_tb_fail($sformatf("watchdog: test still running at cycle %0d", watchdog_end));
      end
    join_any
    env.sb.close();
    env.report_stats();
    $display("simulated %0d cycles", smo_tb_cycle);
    if (smo_chk_pkg::failures != 0)
      smo_tb_fail($sformatf("%0d checker assertions failed", smo_chk_pkg::failures));
    if (smo_tb_fail_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d mismatches, first: %s", smo_tb_fail_count, smo_tb_first_fail);
      $fatal(1, "test failed");
    end
  end
endmodule
