// Random reads and writes of smo_ram_1r1w or smo_ram_1rw against an array model
module tb_smo_ram #(
    parameter int WIDTH = 16,
    parameter int DEPTH = 40,
    parameter bit ONE_PORT = 1'b0,
    // Expected tiling, worked out by hand from the macro list (0: flops)
    parameter int EXPECT_MACRO = -1,
    parameter int EXPECT_COLS = 0,
    parameter int EXPECT_ROWS = 0
);

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                  clk;
  logic                  wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [     WIDTH-1:0] wr_data;
  logic                  rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [     WIDTH-1:0] rd_data;

  logic [     WIDTH-1:0] model         [DEPTH];
  bit                    written       [DEPTH];
  logic [     WIDTH-1:0] expect_data;
  bit                    expect_known;
  bit                    read_done;
  int                    errors;
  int                    reads_checked;
  int                    cycles;

  if (ONE_PORT) begin : g_1rw
    logic [ADDR_WIDTH-1:0] addr;

    assign addr = wr_en ? wr_addr : rd_addr;

    smo_ram_1rw #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk  (clk),
        .en   (wr_en || rd_en),
        .we   (wr_en),
        .addr (addr),
        .wdata(wr_data),
        .rdata(rd_data)
    );
  end else begin : g_1r1w
    smo_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end

  // Tiling check
  if (EXPECT_MACRO >= 0 && ONE_PORT) begin : g_tiling_1rw
    initial begin
      if (g_1rw.dut.g_macros.MACRO != EXPECT_MACRO || g_1rw.dut.g_macros.COLS != EXPECT_COLS ||
          g_1rw.dut.g_macros.ROWS != EXPECT_ROWS) begin
        $error("tiling is macro %0d, %0d x %0d; expected macro %0d, %0d x %0d",
               g_1rw.dut.g_macros.MACRO, g_1rw.dut.g_macros.COLS, g_1rw.dut.g_macros.ROWS,
               EXPECT_MACRO, EXPECT_COLS, EXPECT_ROWS);
        errors++;
      end
    end
  end else if (EXPECT_MACRO >= 0) begin : g_tiling_1r1w
    initial begin
      if (g_1r1w.dut.g_macros.MACRO != EXPECT_MACRO || g_1r1w.dut.g_macros.COLS != EXPECT_COLS ||
          g_1r1w.dut.g_macros.ROWS != EXPECT_ROWS) begin
        $error("tiling is macro %0d, %0d x %0d; expected macro %0d, %0d x %0d",
               g_1r1w.dut.g_macros.MACRO, g_1r1w.dut.g_macros.COLS, g_1r1w.dut.g_macros.ROWS,
               EXPECT_MACRO, EXPECT_COLS, EXPECT_ROWS);
        errors++;
      end
    end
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

  // Addresses crowd onto a few entries half the time so that reads meet
  // recent writes, including writes in the same cycle.
  function automatic logic [ADDR_WIDTH-1:0] random_addr();
    if ($urandom_range(1) != 0) return ADDR_WIDTH'($urandom_range(DEPTH - 1));
    return ADDR_WIDTH'($urandom_range(DEPTH - 1, (DEPTH > 4) ? DEPTH - 4 : 0));
  endfunction

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    errors = 0;
    reads_checked = 0;
    read_done = 1'b0;
    expect_known = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    foreach (written[entry]) written[entry] = 1'b0;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      bit do_write;
      bit do_read;

      // Drive, one access a cycle on the single-port RAM
      do_write = $urandom_range(2) == 0;
      do_read  = $urandom_range(2) == 0;
      if (ONE_PORT && do_write) begin
        do_read = 1'b0;
      end
      wr_en   = do_write;
      wr_addr = random_addr();
      wr_data = random_word();
      rd_en   = do_read;
      rd_addr = random_addr();
      @(posedge clk);
      #1;

      // Model, old data on a collision
      if (rd_en) begin
        read_done = 1'b1;
        expect_known = written[rd_addr];
        expect_data = model[rd_addr];
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end

      // Read data holds from one read to the next
      if (read_done && expect_known) begin
        if (rd_data !== expect_data) begin
          $error("rd_data %h, expected %h", rd_data, expect_data);
          errors++;
        end
        reads_checked++;
      end
    end

    if (reads_checked < cycles / 10) begin
      $error("only %0d reads checked", reads_checked);
      errors++;
    end
    if (smo_chk_pkg::failures != 0) begin
      $display("ERROR: %0d checker assertions failed", smo_chk_pkg::failures);
      errors++;
    end
    $display("%0d reads checked, %0d errors", reads_checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
