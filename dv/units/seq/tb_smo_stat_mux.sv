// Unit testbench of smo_stat_mux: groups of statistics from both sources, one source at a time
module tb_smo_stat_mux;
  import smo_pkg::*;

  localparam int unsigned GROUPS = 400;

  logic clk;
  logic rst_n;
  logic ldl_sinr_stat_valid;
  logic ldl_sinr_stat_ready;
  smo_layer_stat_t ldl_sinr_stat;
  logic ssor_sinr_stat_valid;
  logic ssor_sinr_stat_ready;
  smo_layer_stat_t ssor_sinr_stat;
  logic mux_sinr_stat_valid;
  logic mux_sinr_stat_ready;
  smo_layer_stat_t mux_sinr_stat;

  smo_stat_mux u_mux (.*);

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  smo_layer_stat_t expect_q[$];
  smo_layer_stat_t group[$];
  bit group_ssor;
  int groups_sent = 0;
  int ssor_groups = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR: %s (cycle %0d)", what, cycle);
  endtask

  // The next group: one PRB's layers from one source, after the previous group has gone
  task automatic new_group();
    int layers = $urandom_range(1, 8);
    smo_layer_stat_t item;
    group_ssor = $urandom_range(0, 1);
    // The first group after reset comes from smo_ldl, on which the pick starts
    if (groups_sent == 0) group_ssor = 1'b0;
    for (int l = 0; l < layers; l++) begin
      item = smo_layer_stat_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      item.layer = SMO_LAYER_W'(l);
      item.last = l == layers - 1;
      group.push_back(item);
    end
    groups_sent++;
    if (group_ssor) ssor_groups++;
  endtask

  // Sources with random gaps, a presented item held until taken
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      ldl_sinr_stat_valid  <= 1'b0;
      ssor_sinr_stat_valid <= 1'b0;
      mux_sinr_stat_ready  <= 1'b0;
    end else begin
      automatic bit ldl_busy = ldl_sinr_stat_valid && !ldl_sinr_stat_ready;
      automatic bit ssor_busy = ssor_sinr_stat_valid && !ssor_sinr_stat_ready;
      mux_sinr_stat_ready <= $urandom_range(0, 3) != 0;
      if (ldl_sinr_stat_valid && ldl_sinr_stat_ready) ldl_sinr_stat_valid <= 1'b0;
      if (ssor_sinr_stat_valid && ssor_sinr_stat_ready) ssor_sinr_stat_valid <= 1'b0;
      if (!ldl_busy && !ssor_busy) begin
        if (group.size() == 0 && expect_q.size() == 0 && groups_sent < GROUPS && $urandom_range(
                0, 3
            ) == 0) begin
          new_group();
        end
        if (group.size() > 0 && $urandom_range(0, 2) != 0) begin
          expect_q.push_back(group[0]);
          if (group_ssor) begin
            ssor_sinr_stat_valid <= 1'b1;
            ssor_sinr_stat <= group.pop_front();
          end else begin
            ldl_sinr_stat_valid <= 1'b1;
            ldl_sinr_stat <= group.pop_front();
          end
        end
      end
    end
  end

  // Sink: every item in order and unchanged
  always @(posedge clk) begin
    if (rst_n && mux_sinr_stat_valid && mux_sinr_stat_ready) begin
      checks++;
      if (expect_q.size() == 0) fail("statistic out of nothing");
      else if (mux_sinr_stat != expect_q.pop_front()) fail("statistic changed or out of order");
    end
  end

  // Pass timing: an item newly offered by the source of the last item out, or by smo_ldl after reset, is
  // out in the same cycle, and one from the other source a cycle later
  bit last_ssor;
  bit ldl_held;
  bit ssor_held;
  bit watching;
  int wait_expect;
  int wait_cycles;
  int timed = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_ssor = 1'b0;
      ldl_held  = 1'b0;
      ssor_held = 1'b0;
      watching  = 1'b0;
    end else begin
      if ((ldl_sinr_stat_valid && !ldl_held) || (ssor_sinr_stat_valid && !ssor_held)) begin
        watching = 1'b1;
        wait_expect = ssor_sinr_stat_valid != last_ssor;
        wait_cycles = 0;
      end
      if (watching && mux_sinr_stat_valid) begin
        timed++;
        if (wait_cycles != wait_expect)
          fail($sformatf(
               "statistic from %s out after %0d idle cycles, expected %0d",
               ssor_sinr_stat_valid ? "smo_ssor" : "smo_ldl",
               wait_cycles,
               wait_expect
               ));
        watching = 1'b0;
      end else if (watching) begin
        wait_cycles++;
      end
      if (mux_sinr_stat_valid && mux_sinr_stat_ready) last_ssor = ssor_sinr_stat_valid;
      ldl_held  = ldl_sinr_stat_valid && !ldl_sinr_stat_ready;
      ssor_held = ssor_sinr_stat_valid && !ssor_sinr_stat_ready;
    end
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (groups_sent < GROUPS || group.size() > 0 || expect_q.size() > 0) begin
      @(posedge clk);
      if (cycle > 200000) begin
        $display("TEST FAILED: watchdog at cycle %0d", cycle);
        $finish;
      end
    end
    repeat (10) @(posedge clk);
    if (ssor_groups == 0 || ssor_groups == GROUPS) fail("groups from one source only");
    if (timed != checks) fail($sformatf("%0d of %0d statistics timed", timed, checks));
    if (smo_chk_pkg::failures != 0)
      fail($sformatf("%0d checker assertions failed", smo_chk_pkg::failures));
    if (errors == 0 && checks > 0) begin
      $display("stat_mux: %0d statistics in %0d groups, %0d from smo_ssor, each on time", checks,
               GROUPS, ssor_groups);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
