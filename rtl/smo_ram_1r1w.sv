// Simple dual-port RAM with one read and one write port on one clock.
// Arrays of up to 4,096 bits are flops. Larger ones are tiled from the ASAP7
// register-file macros, picking whichever of fakeregfile_64x64,
// fakeregfile_128x64 and fakeregfile_32x46 gives the least capacity (fewest
// macros on a tie). For example 512 x 320 maps to 8 x 5 fakeregfile_64x64.
module smo_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 16,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  wr_en,
    input  logic [ADDR_WIDTH-1:0] wr_addr,
    input  logic [     WIDTH-1:0] wr_data,
    input  logic                  rd_en,
    input  logic [ADDR_WIDTH-1:0] rd_addr,
    output logic [     WIDTH-1:0] rd_data
);

  // A read and a write of the same address in one cycle return the old data.

  localparam int FLOP_LIMIT_BITS = 4096;

  // Macro candidates
  localparam int NUM_MACROS = 3;
  localparam int MACRO_DEPTH[NUM_MACROS] = '{64, 128, 32};
  localparam int MACRO_WIDTH[NUM_MACROS] = '{64, 64, 46};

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
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data_q <= mem_q[rd_addr];
      end
    end

    assign rd_data = rd_data_q;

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

    logic [FULL_ADDR_WIDTH-1:0] wr_addr_full;
    logic [FULL_ADDR_WIDTH-1:0] rd_addr_full;
    logic [   PADDED_WIDTH-1:0] wr_data_padded;
    logic [   PADDED_WIDTH-1:0] row_rd_data     [ROWS];
    logic [   PADDED_WIDTH-1:0] rd_data_padded;
    logic [           ROWS-1:0] rd_row_select;
    logic [           ROWS-1:0] rd_row_select_q;

    assign wr_addr_full   = FULL_ADDR_WIDTH'(wr_addr);
    assign rd_addr_full   = FULL_ADDR_WIDTH'(rd_addr);
    assign wr_data_padded = PADDED_WIDTH'(wr_data);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign rd_row_select[row] = rd_addr_full[FULL_ADDR_WIDTH-1:ENTRY_BITS] == ROW_BITS'(row);
      assign row_wr_en = wr_en && wr_addr_full[FULL_ADDR_WIDTH-1:ENTRY_BITS] == ROW_BITS'(row);
      assign row_rd_en = rd_en && rd_row_select[row];

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wr_data;
        logic [TILE_WIDTH-1:0] tile_rd_data;

        assign tile_wr_data = wr_data_padded[col*TILE_WIDTH+:TILE_WIDTH];
        assign row_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH] = tile_rd_data;

        if (MACRO == 0) begin : g_regfile_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .wen_in   (row_wr_en),
              .raddr_in (rd_addr_full[ENTRY_BITS-1:0]),
              .waddr_in (wr_addr_full[ENTRY_BITS-1:0]),
              .wdata_in (tile_wr_data),
              .wmask_in ('1),
              .rdata_out(tile_rd_data)
          );
        end else if (MACRO == 1) begin : g_regfile_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .wen_in   (row_wr_en),
              .raddr_in (rd_addr_full[ENTRY_BITS-1:0]),
              .waddr_in (wr_addr_full[ENTRY_BITS-1:0]),
              .wdata_in (tile_wr_data),
              .wmask_in ('1),
              .rdata_out(tile_rd_data)
          );
        end else begin : g_regfile_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd_en),
              .wen_in   (row_wr_en),
              .raddr_in (rd_addr_full[ENTRY_BITS-1:0]),
              .waddr_in (wr_addr_full[ENTRY_BITS-1:0]),
              .wdata_in (tile_wr_data),
              .wmask_in ('1),
              .rdata_out(tile_rd_data)
          );
        end
      end
    end

    // Read row select
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_select_q <= rd_row_select;
      end
    end

    // Only the row that was read drives the output, so the data holds until
    // the next read as the macros hold theirs.
    always_comb begin
      rd_data_padded = '0;
      for (int row = 0; row < ROWS; row++) begin
        rd_data_padded |= row_rd_data[row] & {PADDED_WIDTH{rd_row_select_q[row]}};
      end
    end

    assign rd_data = rd_data_padded[WIDTH-1:0];
  end

endmodule
