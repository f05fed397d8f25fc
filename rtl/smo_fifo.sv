// Valid/ready FIFO holding up to DEPTH words.
// Up to 4,096 bits the words sit in flops and the head is read straight out
// of them. Above that they go through smo_ram_1r1w, whose read takes a cycle,
// so a two-word output buffer is kept filled ahead of the consumer and words
// that arrive at an empty FIFO go straight into it.
module smo_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic [      WIDTH-1:0] in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [      WIDTH-1:0] out_data,
    output logic [COUNT_WIDTH-1:0] count
);

  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [ADDR_WIDTH-1:0] LAST_ADDR = ADDR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic                   push;
  logic                   pop;
  logic [COUNT_WIDTH-1:0] count_q;
  logic [COUNT_WIDTH-1:0] count_next;
  logic                   in_ready_q;

  assign push = in_valid && in_ready_q;
  assign pop  = out_valid && out_ready;

  // Occupancy
  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push || pop) begin
      count_q <= count_next;
    end
  end

  // Ready stays low through reset and rises one cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= count_next != FULL_COUNT;
    end
  end

  assign in_ready = in_ready_q;
  assign count    = count_q;

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops
    logic [     WIDTH-1:0] mem_q       [DEPTH];
    logic [ADDR_WIDTH-1:0] wr_ptr_q;
    logic [ADDR_WIDTH-1:0] rd_ptr_q;
    logic                  out_valid_q;

    always_ff @(posedge clk) begin
      if (push) begin
        mem_q[wr_ptr_q] <= in_data;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
      end else if (push) begin
        wr_ptr_q <= (wr_ptr_q == LAST_ADDR) ? '0 : wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q <= '0;
      end else if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST_ADDR) ? '0 : rd_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q <= 1'b0;
      end else if (push || pop) begin
        out_valid_q <= count_next != '0;
      end
    end

    assign out_valid = out_valid_q;
    assign out_data  = mem_q[rd_ptr_q];

  end else begin : g_ram
    logic [COUNT_WIDTH-1:0] ram_count_q;
    logic [ ADDR_WIDTH-1:0] wr_ptr_q;
    logic [ ADDR_WIDTH-1:0] rd_ptr_q;
    logic                   rd_pending_q;
    logic [      WIDTH-1:0] ram_rd_data;
    logic [            1:0] buf_count_q;
    logic [            1:0] buf_kept;
    logic [      WIDTH-1:0] buf_data_q    [2];
    logic                   bypass;
    logic                   ram_wr_en;
    logic                   ram_rd_en;
    logic                   buf_load;
    logic [      WIDTH-1:0] buf_load_data;
    logic                   buf_shift;

    // Buffer slots left after this cycle's pop, less the read in flight,
    // decide whether a new read or a bypass fits.
    assign buf_kept = buf_count_q - 2'(pop);
    assign bypass = push && ram_count_q == '0 && !rd_pending_q && buf_kept != 2'd2;
    assign ram_wr_en = push && !bypass;
    assign ram_rd_en = ram_count_q != '0 && (buf_kept + 2'(rd_pending_q)) < 2'd2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
      end else if (ram_wr_en) begin
        wr_ptr_q <= (wr_ptr_q == LAST_ADDR) ? '0 : wr_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q <= '0;
      end else if (ram_rd_en) begin
        rd_ptr_q <= (rd_ptr_q == LAST_ADDR) ? '0 : rd_ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count_q <= '0;
      end else if (ram_wr_en != ram_rd_en) begin
        ram_count_q <= ram_wr_en ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_pending_q <= 1'b0;
      end else begin
        rd_pending_q <= ram_rd_en;
      end
    end

    // A read never meets a write to its own address: it only reads words
    // that were written in an earlier cycle, and the FIFO cannot wrap onto
    // them while they are still counted.
    smo_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_wr_en),
        .wr_addr(wr_ptr_q),
        .wr_data(in_data),
        .rd_en  (ram_rd_en),
        .rd_addr(rd_ptr_q),
        .rd_data(ram_rd_data)
    );

    // Output buffer, slot 0 is the head
    assign buf_load = rd_pending_q || bypass;
    assign buf_load_data = rd_pending_q ? ram_rd_data : in_data;
    assign buf_shift = pop && buf_count_q == 2'd2;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_count_q <= '0;
      end else if (buf_load || pop) begin
        buf_count_q <= buf_kept + 2'(buf_load);
      end
    end

    always_ff @(posedge clk) begin
      if (buf_shift || (buf_load && buf_kept == 2'd0)) begin
        buf_data_q[0] <= buf_shift ? buf_data_q[1] : buf_load_data;
      end
    end

    always_ff @(posedge clk) begin
      if (buf_load && buf_kept == 2'd1) begin
        buf_data_q[1] <= buf_load_data;
      end
    end

    assign out_valid = buf_count_q != '0;
    assign out_data  = buf_data_q[0];
  end

endmodule
