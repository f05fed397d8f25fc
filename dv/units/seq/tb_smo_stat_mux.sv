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
    if (smo_chk_pkg::failures != 0)
      fail($sformatf("%0d checker assertions failed", smo_chk_pkg::failures));
    if (errors == 0 && checks > 0) begin
      $display("stat_mux: %0d statistics in %0d groups, %0d from smo_ssor", checks, GROUPS,
               ssor_groups);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
