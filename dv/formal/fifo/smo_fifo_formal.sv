// Proof harness for smo_fifo and smo_skid.
// The solver drives both sides freely and picks one pushed word to track. We
// count the words ahead of it and check that it is the word popped when that
// count runs out, which rules out loss, duplication and reordering of any
// word. The invariants on the internal state at the end let induction close.
module smo_fifo_formal #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter bit SKID = 1'b0,
    parameter int HEAD_LATENCY = 0,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             track_pick
);

  localparam logic [COUNT_WIDTH-1:0] FULL = COUNT_WIDTH'(DEPTH);
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int COVER_AHEAD = DEPTH > 5 ? 4 : DEPTH - 1;

  logic                   in_ready;
  logic                   out_valid;
  logic [      WIDTH-1:0] out_data;
  logic                   push;
  logic                   pop;

  logic                   started_q = 1'b0;
  logic                   up_q;
  logic [COUNT_WIDTH-1:0] held_q;
  logic                   stall;
  logic [            2:0] wait_q;
  logic                   out_stall_q;
  logic [      WIDTH-1:0] out_data_q;
  logic                   track_busy_q;
  logic [COUNT_WIDTH-1:0] track_ahead_q;
  logic [      WIDTH-1:0] track_data_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Unit under proof
  if (SKID) begin : g_skid
    smo_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
  end else begin : g_fifo
    logic [COUNT_WIDTH-1:0] count;

    smo_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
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

    always_comb begin
      if (rst_n) begin
        a_count : assert (count == held_q);
      end
    end
  end

  // Reset in the first cycle, then at any time
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      m_reset_first : assume (!rst_n);
    end
  end

  // Words inside, and cycles a held word has waited to be offered
  assign stall = held_q != '0 && !out_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q   <= 1'b0;
      held_q <= '0;
      wait_q <= '0;
    end else begin
      up_q <= 1'b1;
      if (push != pop) begin
        held_q <= push ? held_q + 1'b1 : held_q - 1'b1;
      end
      wait_q <= stall ? wait_q + 1'b1 : '0;
    end
  end

  // Output held while stalled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_stall_q <= 1'b0;
    end else begin
      out_stall_q <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    out_data_q <= out_data;
  end

  // Tracked word: its data and the words still ahead of it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_busy_q  <= 1'b0;
      track_ahead_q <= '0;
    end else if (track_busy_q && pop) begin
      if (track_ahead_q == '0) begin
        track_busy_q <= 1'b0;
      end else begin
        track_ahead_q <= track_ahead_q - 1'b1;
      end
    end else if (!track_busy_q && push && track_pick) begin
      track_busy_q  <= 1'b1;
      track_ahead_q <= held_q - COUNT_WIDTH'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!track_busy_q && push && track_pick) begin
      track_data_q <= in_data;
    end
  end

  // Properties at the ports
  always_comb begin
    if (rst_n) begin
      a_held_max : assert (held_q <= FULL);
      a_no_overflow : assert (!push || held_q != FULL);
      a_no_underflow : assert (!out_valid || held_q != '0);
      a_ready_when_room : assert (!up_q || in_ready == (held_q != FULL));
      a_head_offered : assert (!stall || 32'(wait_q) < HEAD_LATENCY);
      a_out_hold : assert (!out_stall_q || (out_valid && out_data == out_data_q));
      a_track_inside : assert (!track_busy_q || track_ahead_q < held_q);
      a_track_order :
      assert (!(track_busy_q && pop && track_ahead_q == '0) || out_data == track_data_q);
    end
  end

  // Reachability of the interesting cases, for the cover tasks
  always_comb begin
    if (rst_n) begin
      c_fill : cover (32'(held_q) == COVER_AHEAD + 1);
      c_track_deep : cover (track_busy_q && 32'(track_ahead_q) == COVER_AHEAD);
      c_track_out : cover (track_busy_q && pop && track_ahead_q == '0);
      if (HEAD_LATENCY > 0) begin
        c_head_wait : cover (stall && 32'(wait_q) == HEAD_LATENCY - 1);
      end
    end
  end

  // Invariants of the internal state, proved along with the rest
  always_comb begin
    if (rst_n && !up_q) begin
      a_fresh_empty : assert (held_q == '0 && !in_ready && !out_valid);
    end
  end

  if (SKID) begin : g_skid_inv
    always_comb begin
      if (rst_n) begin
        a_skid_held :
        assert (32'(held_q) == 32'(g_skid.u_dut.main_valid_q) + 32'(g_skid.u_dut.skid_valid_q));
        a_skid_behind_main : assert (!g_skid.u_dut.skid_valid_q || g_skid.u_dut.main_valid_q);
        a_skid_main_word :
        assert (!(track_busy_q && track_ahead_q == '0) || g_skid.u_dut.main_data_q == track_data_q);
        a_skid_skid_word :
        assert (!(track_busy_q && track_ahead_q == 1) || g_skid.u_dut.skid_data_q == track_data_q);
      end
    end
  end else if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops_inv
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic [ADDR_WIDTH-1:0] rd_ptr;
    logic [ADDR_WIDTH-1:0] wr_ptr;
    logic [ADDR_WIDTH-1:0] track_slot;

    function automatic int wrap(int unsigned position);
      return int'(position % DEPTH);
    endfunction

    assign rd_ptr = g_fifo.u_dut.g_flops.rd_ptr_q;
    assign wr_ptr = g_fifo.u_dut.g_flops.wr_ptr_q;
    assign track_slot = ADDR_WIDTH'(wrap(32'(rd_ptr) + 32'(track_ahead_q)));

    always_comb begin
      if (rst_n) begin
        a_flops_rd_range : assert (32'(rd_ptr) < DEPTH);
        a_flops_wr_range : assert (32'(wr_ptr) < DEPTH);
        a_flops_pointers : assert (32'(wr_ptr) == wrap(32'(rd_ptr) + 32'(held_q)));
        a_flops_word :
        assert (!track_busy_q || g_fifo.u_dut.g_flops.mem_q[track_slot] == track_data_q);
      end
    end
  end else begin : g_ram_inv
    // Words sit in this order: the output buffer, the RAM read in flight,
    // then the RAM from its read pointer on
    localparam int ADDR_WIDTH = $clog2(DEPTH);
    localparam int ENTRIES = 32;
    localparam int ROWS = (DEPTH + ENTRIES - 1) / ENTRIES;

    logic [ADDR_WIDTH-1:0] rd_ptr;
    logic [ADDR_WIDTH-1:0] wr_ptr;
    logic [COUNT_WIDTH-1:0] ram_count;
    logic [1:0] buf_count;
    logic rd_pending;
    int unsigned front;
    int unsigned ram_position;
    logic [WIDTH-1:0] row_word[ROWS];

    assign rd_ptr = g_fifo.u_dut.g_ram.rd_ptr_q;
    assign wr_ptr = g_fifo.u_dut.g_ram.wr_ptr_q;
    assign ram_count = g_fifo.u_dut.g_ram.ram_count_q;
    assign buf_count = g_fifo.u_dut.g_ram.buf_count_q;
    assign rd_pending = g_fifo.u_dut.g_ram.rd_pending_q;
    assign front = 32'(buf_count) + 32'(rd_pending);
    assign ram_position = (32'(rd_ptr) + 32'(track_ahead_q) - front) % DEPTH;

    // The proof sizes map to one 32 x 46 macro per row, so WIDTH is at most 46
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign row_word[row] = g_fifo.u_dut.g_ram.u_ram.g_macros.g_row[row].g_col[0]
          .g_regfile_32x46.u_macro.mem[ram_position%ENTRIES];
    end

    always_comb begin
      if (rst_n) begin
        a_ram_rd_range : assert (32'(rd_ptr) < DEPTH);
        a_ram_wr_range : assert (32'(wr_ptr) < DEPTH);
        a_ram_pointers : assert (32'(wr_ptr) == (32'(rd_ptr) + 32'(ram_count)) % DEPTH);
        a_ram_split : assert (32'(held_q) == 32'(ram_count) + front);
        a_ram_front : assert (front <= 2);
        a_ram_buffer_word :
        assert (!(track_busy_q && 32'(track_ahead_q) < 32'(buf_count))
            || g_fifo.u_dut.g_ram.buf_data_q[track_ahead_q[0]] == track_data_q);
        a_ram_read_word :
        assert (!(track_busy_q && rd_pending && 32'(track_ahead_q) == 32'(buf_count))
            || g_fifo.u_dut.g_ram.ram_rd_data == track_data_q);
        a_ram_stored_word :
        assert (!(track_busy_q && 32'(track_ahead_q) >= front)
            || row_word[ram_position/ENTRIES] == track_data_q);
      end
    end

    always_comb begin
      if (rst_n) begin
        c_ram_stored : cover (track_busy_q && 32'(track_ahead_q) >= front);
        c_ram_read : cover (track_busy_q && rd_pending && 32'(track_ahead_q) == 32'(buf_count));
      end
    end
  end

endmodule
