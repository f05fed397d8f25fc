// Random traffic through smo_fifo (or smo_skid) against a queue model
module tb_smo_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 5,
    parameter bit USE_SKID = 1'b0
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int STALL_LIMIT = 2000;

  logic                   clk;
  logic                   rst_n;
  logic                   in_valid;
  logic                   in_ready;
  logic [      WIDTH-1:0] in_data;
  logic                   out_valid;
  logic                   out_ready;
  logic [      WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;

  logic [      WIDTH-1:0] model_q     [$];
  int                     errors;
  int                     popped;
  int                     idle_cycles;
  int                     cycles;
  int                     in_rate;
  int                     out_rate;
  int                     reset_at;

  if (USE_SKID) begin : g_skid
    smo_skid #(
        .WIDTH(WIDTH)
    ) dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
    assign count = '0;
  end else begin : g_fifo
    smo_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Stimulus, applied after each rising edge
  task automatic drive();
    if (!in_valid || in_ready) begin
      in_valid <= ($urandom_range(99) < in_rate);
      in_data  <= random_word();
    end
    out_ready <= ($urandom_range(99) < out_rate);
  endtask

  // Model and checks, sampled at each rising edge
  task automatic check();
    if (out_valid && $isunknown(out_data)) begin
      $error("out_data is unknown while out_valid");
      errors++;
    end
    if (!USE_SKID && 32'(count) != model_q.size()) begin
      $error("count %0d, model holds %0d", count, model_q.size());
      errors++;
    end
    if (out_valid && out_ready) begin
      if (model_q.size() == 0) begin
        $error("word out of an empty FIFO");
        errors++;
      end else begin
        if (out_data !== model_q[0]) begin
          $error("out_data %h, expected %h", out_data, model_q[0]);
          errors++;
        end
        void'(model_q.pop_front());
      end
      popped++;
      idle_cycles = 0;
    end else begin
      idle_cycles++;
    end
    if (in_valid && in_ready) begin
      model_q.push_back(in_data);
    end
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    in_valid <= 1'b0;
    out_ready <= 1'b0;
    repeat (3) @(posedge clk);
    if (in_ready || out_valid) begin
      $error("ready or valid asserted in reset");
      errors++;
    end
    model_q.delete();
    rst_n <= 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("in_rate=%d", in_rate)) in_rate = 70;
    if (!$value$plusargs("out_rate=%d", out_rate)) out_rate = 70;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    errors = 0;
    popped = 0;
    idle_cycles = 0;
    in_data = '0;
    // A fall at time 0 is lost after a random start
    rst_n = 1'b1;
    #1;
    apply_reset();

    // Offer a word in the first cycle after reset
    in_valid  <= 1'b1;
    in_data   <= random_word();
    out_ready <= 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      check();
      if (cycle == reset_at) begin
        apply_reset();
        in_valid <= 1'b1;
        in_data  <= random_word();
      end else begin
        drive();
      end
      if (idle_cycles > STALL_LIMIT) begin
        $fatal(1, "no word left the FIFO for %0d cycles", STALL_LIMIT);
      end
    end

    // Drain, holding a word on offer until it is taken
    out_ready <= 1'b1;
    for (int cycle = 0; cycle < 4 * DEPTH + 10 && (in_valid || model_q.size() != 0); cycle++) begin
      @(posedge clk);
      check();
      if (in_ready) begin
        in_valid <= 1'b0;
      end
    end
    if (model_q.size() != 0) begin
      $error("%0d words never came out", model_q.size());
      errors++;
    end
    if (popped < cycles / 10) begin
      $error("only %0d words passed in %0d cycles", popped, cycles);
      errors++;
    end

    if (smo_chk_pkg::failures != 0) begin
      $display("ERROR: %0d checker assertions failed", smo_chk_pkg::failures);
      errors++;
    end
    $display("%0d words passed, %0d errors", popped, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
