// Single-port RAM: one read or one write a cycle.
// Arrays of up to 4,096 bits are flops. Larger ones are tiled from the ASAP7
// fakeram7 macros, or from the fakeregfile macros with both ports on one
// address, whichever candidate gives the least capacity (fewest macros on a
// tie). For example 512 x 48 maps to 2 fakeram7_64x256.
module smo_ram_1rw #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  // Read data is valid in the cycle after a read and holds until the next read.

  localparam int FLOP_LIMIT_BITS = 4096;

  // Macro candidates, fakeram7 first and then fakeregfile
  localparam int NUM_MACROS = 12;
  localparam int MACRO_DEPTH[NUM_MACROS] = '{64, 256, 128, 256, 256, 2048, 64, 64, 64, 64, 128, 32};
  localparam int MACRO_WIDTH[NUM_MACROS] = '{256, 256, 64, 32, 34, 39, 21, 25, 28, 64, 64, 46};

  function automatic int pick_macro();
    int best = 0;
    longint best_bits = 0;
    int best_count = 0;
    for (int i = 0; i < NUM_MACROS; i++) begin
      int cols = (WIDTH + MACRO_WIDTH[i] - 1) / MACRO_WIDTH[i];
      int rows = (DEPTH + MACRO_DEPTH[i] - 1) / MACRO_DEPTH[i];
      longint bits = longint'(cols * rows) * MACRO_WIDTH[i] * MACRO_DEPTH[i];
      if (i == 0 || bits < best_bits || (bits == best_bits && cols * rows < best_count)) begin
        best = i;
        best_bits = bits;
        best_count = cols * rows;
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem_q[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata_q <= mem_q[addr];
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macros
    localparam int MACRO = pick_macro();
    localparam int TILE_DEPTH = MACRO_DEPTH[MACRO];
    localparam int TILE_WIDTH = MACRO_WIDTH[MACRO];
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int ENTRY_BITS = $clog2(TILE_DEPTH);
    localparam int ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int FULL_ADDR_WIDTH = ROW_BITS + ENTRY_BITS;
    localparam int PADDED_WIDTH = COLS * TILE_WIDTH;

    logic [FULL_ADDR_WIDTH-1:0] addr_full;
    logic [     ENTRY_BITS-1:0] entry_addr;
    logic [   PADDED_WIDTH-1:0] wdata_padded;
    logic [   PADDED_WIDTH-1:0] row_rdata       [ROWS];
    logic [   PADDED_WIDTH-1:0] rdata_padded;
    logic [           ROWS-1:0] row_select;
    logic [           ROWS-1:0] rd_row_select_q;

    assign addr_full    = FULL_ADDR_WIDTH'(addr);
    assign entry_addr   = addr_full[ENTRY_BITS-1:0];
    assign wdata_padded = PADDED_WIDTH'(wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_select[row] = addr_full[FULL_ADDR_WIDTH-1:ENTRY_BITS] == ROW_BITS'(row);
      assign row_en = en && row_select[row];

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[col*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        if (MACRO == 0) begin : g_ram7_64x256
          fakeram7_64x256 u_macro (
              .clk   (clk),
              .ce_in (row_en),
              .we_in (we),
              .addr_in(entry_addr),
              .wd_in (tile_wdata),
              .rd_out(tile_rdata)
          );
        end else if (MACRO == 1) begin : g_ram7_256x256
          fakeram7_256x256 u_macro (
              .clk   (clk),
              .ce_in (row_en),
              .we_in (we),
              .addr_in(entry_addr),
              .wd_in (tile_wdata),
              .rd_out(tile_rdata)
          );
        end else if (MACRO == 2) begin : g_ram7_128x64
          fakeram7_128x64 u_macro (
              .clk   (clk),
              .ce_in (row_en),
              .we_in (we),
              .addr_in(entry_addr),
              .wd_in (tile_wdata),
              .rd_out(tile_rdata)
          );
        end else if (MACRO == 3) begin : g_ram7_256x32
          fakeram7_256x32 u_macro (
              .clk   (clk),
              .ce_in (row_en),
              .we_in (we),
              .addr_in(entry_addr),
              .wd_in (tile_wdata),
              .rd_out(tile_rdata)
          );
        end else if (MACRO == 4) begin : g_ram7_256x34
          fakeram7_256x34 u_macro (
              .clk   (clk),
              .ce_in (row_en),
              .we_in (we),
              .addr_in(entry_addr),
              .wd_in (tile_wdata),
              .rd_out(tile_rdata)
          );
        end else if (MACRO == 5) begin : g_ram7_2048x39
          fakeram7_2048x39 u_macro (
              .clk   (clk),
              .ce_in (row_en),
              .we_in (we),
              .addr_in(entry_addr),
              .wd_in (tile_wdata),
              .rd_out(tile_rdata)
          );
        end else if (MACRO == 6) begin : g_ram7_64x21
          fakeram7_64x21 u_macro (
              .clk   (clk),
              .ce_in (row_en),
              .we_in (we),
              .addr_in(entry_addr),
              .wd_in (tile_wdata),
              .rd_out(tile_rdata)
          );
        end else if (MACRO == 7) begin : g_ram7_64x25
          fakeram7_64x25 u_macro (
              .clk   (clk),
              .ce_in (row_en),
              .we_in (we),
              .addr_in(entry_addr),
              .wd_in (tile_wdata),
              .rd_out(tile_rdata)
          );
        end else if (MACRO == 8) begin : g_ram7_64x28
          fakeram7_64x28 u_macro (
              .clk   (clk),
              .ce_in (row_en),
              .we_in (we),
              .addr_in(entry_addr),
              .wd_in (tile_wdata),
              .rd_out(tile_rdata)
          );
        end else if (MACRO == 9) begin : g_regfile_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_en && !we),
              .wen_in   (row_en && we),
              .raddr_in (entry_addr),
              .waddr_in (entry_addr),
              .wdata_in (tile_wdata),
              .wmask_in ('1),
              .rdata_out(tile_rdata)
          );
        end else if (MACRO == 10) begin : g_regfile_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_en && !we),
              .wen_in   (row_en && we),
              .raddr_in (entry_addr),
              .waddr_in (entry_addr),
              .wdata_in (tile_wdata),
              .wmask_in ('1),
              .rdata_out(tile_rdata)
          );
        end else begin : g_regfile_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_en && !we),
              .wen_in   (row_en && we),
              .raddr_in (entry_addr),
              .waddr_in (entry_addr),
              .wdata_in (tile_wdata),
              .wmask_in ('1),
              .rdata_out(tile_rdata)
          );
        end
      end
    end

    // Read row select
    always_ff @(posedge clk) begin
      if (en && !we) begin
        rd_row_select_q <= row_select;
      end
    end

    // Only the row that was read drives the output. The fakeram7 models keep
    // rd_out through writes, and we rely on the macros doing the same.
    always_comb begin
      rdata_padded = '0;
      for (int row = 0; row < ROWS; row++) begin
        rdata_padded |= row_rdata[row] & {PADDED_WIDTH{rd_row_select_q[row]}};
      end
    end

    assign rdata = rdata_padded[WIDTH-1:0];
  end

endmodule
