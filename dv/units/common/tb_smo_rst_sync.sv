// Reset pulses of random length and phase through smo_rst_sync
module tb_smo_rst_sync;

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  int   errors;
  int   pulses;

  smo_rst_sync dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("pulses=%d", pulses)) pulses = 200;
    errors = 0;
    rst_n  = 1'b1;
    #3;

    for (int pulse = 0; pulse < pulses; pulse++) begin
      // Assertion must reach the output without a clock edge
      #($urandom_range(9));
      rst_n = 1'b0;
      #1;
      if (rst_sync_n !== 1'b0) begin
        $error("output still high after rst_n fell");
        errors++;
      end
      repeat ($urandom_range(4, 1)) @(posedge clk);
      #($urandom_range(1, 8));
      rst_n = 1'b1;

      // Release on the second rising edge after rst_n rose
      @(posedge clk);
      #1;
      if (rst_sync_n !== 1'b0) begin
        $error("output released after one edge");
        errors++;
      end
      @(posedge clk);
      #1;
      if (rst_sync_n !== 1'b1) begin
        $error("output not released after two edges");
        errors++;
      end
      repeat ($urandom_range(3)) @(posedge clk);
    end

    if (smo_chk_pkg::failures != 0) begin
      $display("ERROR: %0d checker assertions failed", smo_chk_pkg::failures);
      errors++;
    end
    $display("%0d reset pulses, %0d errors", pulses, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
