// TP writer of smo_wr_dma: gathers the LLR bytes of a TP UE's sample runs into beats and bursts,
// and merges them with the phase-1 pieces, smo_idft's intermediate-area bursts and smo_prec's grid
// bursts into the one stream of bursts that the writer passes through. A burst keeps the stream
// until its last beat. The end of phase 1 is marked once every earlier piece has left.
module smo_wr_dma_tp
  import smo_pkg::*;
  import smo_wr_dma_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic item_valid,
    output logic item_ready,
    // Only the TP fields and the lanes' LLR bytes and modulation are used
    /* verilator lint_off UNUSEDSIGNAL */
    input smo_llr_t item,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic piece_valid,
    output logic piece_ready,
    input wr_piece_t piece,
    input logic idft_wr_grid_valid,
    output logic idft_wr_grid_ready,
    // The first flag is known from the lock state
    /* verilator lint_off UNUSEDSIGNAL */
    input smo_grid_beat_t idft_wr_grid,
    input logic prec_wr_grid_valid,
    output logic prec_wr_grid_ready,
    input smo_grid_beat_t prec_wr_grid,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic xb_valid,
    input logic xb_ready,
    output wr_xb_t xb,
    output logic p1_mark_valid,
    output smo_slot_t p1_mark_slot,
    output logic idle
);

  localparam int unsigned BYTES = SMO_BEAT_BYTES;
  localparam int unsigned ITEM_BYTES = 16;
  localparam int unsigned BEAT_ADDR_W = SMO_AXI_ADDR_W - 6;
  localparam int unsigned PIECE_DEPTH = 2;
  localparam int unsigned RUN_DEPTH = 4;
  localparam int unsigned BURST_MAX = RUN_DEPTH;
  localparam int unsigned COUNT_W = 3;

  typedef logic [2*BYTES-1:0][7:0] window_t;

  typedef struct packed {
    smo_beat_t  data;
    smo_strb_t  strb;
    logic [6:0] bytes;
  } run_beat_t;

  // A burst's address is that of its first byte, as for any LLR run
  typedef struct packed {
    smo_slot_t                slot;
    logic [BEAT_ADDR_W-1:0]   beat;
    logic [5:0]               first;
    logic [SMO_AXI_LEN_W-1:0] len;
  } run_burst_t;

  typedef enum logic [1:0] {
    SRC_PIECE,
    SRC_PREC,
    SRC_IDFT,
    SRC_LLR
  } src_e;

  // Phase-1 pieces
  logic piece_out_valid;
  logic piece_pop;
  wr_piece_t piece_out;
  logic [$clog2(PIECE_DEPTH+1)-1:0] piece_count;

  smo_fifo #(
      .WIDTH($bits(wr_piece_t)),
      .DEPTH(PIECE_DEPTH)
  ) u_piece_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(piece_valid),
      .in_ready(piece_ready),
      .in_data(piece),
      .out_valid(piece_out_valid),
      .out_ready(piece_pop),
      .out_data(piece_out),
      .count(piece_count)
  );

  // End of phase 1: taken once the pieces before it have all gone to the writer
  logic p1_take;

  assign p1_take = item_valid && item.p1_end && piece_count == '0;
  assign p1_mark_valid = p1_take;
  assign p1_mark_slot = item.slot;

  // Run beats and bursts
  logic beat_push;
  logic beat_room;
  run_beat_t beat_in;
  logic beat_out_valid;
  logic beat_pop;
  run_beat_t beat_out;
  logic burst_push;
  logic burst_room;
  run_burst_t burst_in;
  logic burst_out_valid;
  logic burst_pop;
  run_burst_t burst_out;
  logic [$clog2(RUN_DEPTH+1)-1:0] beat_count;
  logic [$clog2(RUN_DEPTH+1)-1:0] burst_count;

  smo_fifo #(
      .WIDTH($bits(run_beat_t)),
      .DEPTH(RUN_DEPTH)
  ) u_beat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_push),
      .in_ready(beat_room),
      .in_data(beat_in),
      .out_valid(beat_out_valid),
      .out_ready(beat_pop),
      .out_data(beat_out),
      .count(beat_count)
  );

  smo_fifo #(
      .WIDTH($bits(run_burst_t)),
      .DEPTH(RUN_DEPTH)
  ) u_burst_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(burst_push),
      .in_ready(burst_room),
      .in_data(burst_in),
      .out_valid(burst_out_valid),
      .out_ready(burst_pop),
      .out_data(burst_out),
      .count(burst_count)
  );

  // Run state: the open beat, the next byte address and the open burst
  logic cur_valid_q;
  logic flush_q;
  logic [BEAT_ADDR_W-1:0] cur_beat_q;
  logic [BYTES-1:0][7:0] cur_data_q;
  logic [BYTES-1:0] cur_strb_q;
  logic [6:0] cur_bytes_q;
  smo_addr_t next_q;
  smo_slot_t run_slot_q;
  logic [COUNT_W-1:0] open_count_q;
  logic [BEAT_ADDR_W-1:0] open_beat_q;
  logic [5:0] open_first_q;
  logic [5:0] push_first;
  // Item bytes: lane 0's Qm bytes, then lane 1's
  logic sample_take;
  logic [3:0] qm;
  logic [4:0] item_bytes;
  logic [ITEM_BYTES-1:0][7:0] item_data;
  logic [ITEM_BYTES-1:0] item_mask;
  smo_addr_t start;
  logic [5:0] offset;
  logic [6:0] item_end;
  logic crosses;
  window_t placed;
  logic [2*BYTES-1:0] placed_mask;
  window_t merged;
  logic [2*BYTES-1:0] merged_strb;
  logic [6:0] low_bytes;

  assign sample_take = item_valid && item.tp_sample && item_ready;
  assign item_ready  = item.p1_end ? piece_count == '0 : (!flush_q && beat_room && burst_room);

  always_comb begin
    logic [3:0] first_bytes;
    logic [3:0] second_bytes;
    logic [ITEM_BYTES-1:0][7:0] second;
    logic [ITEM_BYTES-1:0] second_mask;
    qm = item.tp_bpsk ? 4'd1 : {1'b0, 2'(item.lane[0].mod), 1'b0} + 4'd2;
    first_bytes = item.lane[0].valid ? qm : '0;
    second_bytes = item.lane[1].valid ? qm : '0;
    item_data = '0;
    item_mask = '0;
    second = '0;
    second_mask = '0;
    for (int b = 0; b < 8; b++) begin
      item_data[b] = item.lane[0].llr[b];
      item_mask[b] = 4'(b) < first_bytes;
      second[b] = item.lane[1].llr[b];
      second_mask[b] = 4'(b) < second_bytes;
    end
    second = second << (8 * first_bytes);
    second_mask = second_mask << first_bytes;
    for (int b = 0; b < ITEM_BYTES; b++) begin
      if (!item_mask[b]) begin
        item_data[b] = second[b];
      end
    end
    item_mask  = item_mask | second_mask;
    item_bytes = 5'(first_bytes) + 5'(second_bytes);
  end

  // The item's bytes land in the open beat and may run into the next one
  assign start = item.tp_run_first ? item.tp_addr : next_q;
  assign offset = start[5:0];
  assign item_end = 7'(offset) + 7'(item_bytes);
  assign crosses = item_end[6];
  assign low_bytes = (item.tp_run_first ? 7'd0 : cur_bytes_q)
      + (crosses ? 7'd64 - 7'(offset) : 7'(item_bytes));

  always_comb begin
    window_t item_window;
    logic [2*BYTES-1:0] item_window_mask;
    item_window = '0;
    item_window_mask = '0;
    for (int b = 0; b < ITEM_BYTES; b++) begin
      item_window[b] = item_data[b];
      item_window_mask[b] = item_mask[b];
    end
    placed = item_window << (8 * offset);
    placed_mask = item_window_mask << offset;
    merged = item.tp_run_first ? '0 : window_t'({{BYTES{8'h00}}, cur_data_q});
    merged_strb = item.tp_run_first ? '0 : {{BYTES{1'b0}}, cur_strb_q};
    for (int b = 0; b < 2 * BYTES; b++) begin
      if (placed_mask[b]) begin
        merged[b] = placed[b];
      end
    end
    merged_strb = merged_strb | placed_mask;
  end

  // A beat is pushed when the item fills it or ends the run. When the run's last item also
  // starts a new beat, that beat follows in the next cycle and the port waits.
  logic push_final;
  logic [BEAT_ADDR_W-1:0] push_beat;
  logic push_close;

  always_comb begin
    beat_push = 1'b0;
    beat_in.data = smo_beat_t'(merged[BYTES-1:0]);
    beat_in.strb = merged_strb[BYTES-1:0];
    beat_in.bytes = low_bytes;
    push_beat = start[SMO_AXI_ADDR_W-1:6];
    push_final = item.tp_run_last && !(crosses && item_end != 7'd64);
    if (flush_q) begin
      beat_push = beat_room && burst_room;
      beat_in.data = smo_beat_t'(cur_data_q);
      beat_in.strb = cur_strb_q;
      beat_in.bytes = cur_bytes_q;
      push_beat = cur_beat_q;
      push_final = 1'b1;
    end else if (sample_take && (crosses || item.tp_run_last)) begin
      beat_push = 1'b1;
    end
  end

  // A burst closes at the run's end, at its beat limit, and before a 4 KiB boundary
  assign push_close = push_final || open_count_q == COUNT_W'(BURST_MAX - 1) || push_beat[5:0] == '1;
  assign burst_push = beat_push && push_close;
  assign burst_in.slot = flush_q ? run_slot_q : item.slot;
  assign burst_in.beat = open_count_q == '0 ? push_beat : open_beat_q;
  assign burst_in.first = open_count_q == '0 ? push_first : open_first_q;

  always_comb begin
    push_first = '0;
    for (int b = BYTES - 1; b >= 0; b--) begin
      if (beat_in.strb[b]) begin
        push_first = 6'(b);
      end
    end
  end
  assign burst_in.len = SMO_AXI_LEN_W'(open_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count_q <= '0;
      open_beat_q  <= '0;
      open_first_q <= '0;
    end else if (beat_push) begin
      open_count_q <= push_close ? '0 : open_count_q + 1'b1;
      if (open_count_q == '0) begin
        open_beat_q  <= push_beat;
        open_first_q <= push_first;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      flush_q <= 1'b0;
      next_q <= '0;
      run_slot_q <= '0;
    end else if (flush_q) begin
      cur_valid_q <= !beat_push;
      flush_q <= !beat_push;
    end else if (sample_take) begin
      cur_valid_q <= !item.tp_run_last || (crosses && item_end != 7'd64);
      flush_q <= item.tp_run_last && crosses && item_end != 7'd64;
      next_q <= start + smo_addr_t'(item_bytes);
      if (item.tp_run_first) begin
        run_slot_q <= item.slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sample_take) begin
      if (crosses) begin
        cur_beat_q  <= start[SMO_AXI_ADDR_W-1:6] + 1'b1;
        cur_data_q  <= merged[2*BYTES-1:BYTES];
        cur_strb_q  <= merged_strb[2*BYTES-1:BYTES];
        cur_bytes_q <= item_end - 7'd64;
      end else begin
        cur_beat_q  <= start[SMO_AXI_ADDR_W-1:6];
        cur_data_q  <= merged[BYTES-1:0];
        cur_strb_q  <= merged_strb[BYTES-1:0];
        cur_bytes_q <= low_bytes;
      end
    end
  end

  assign idle = piece_count == '0 && !cur_valid_q && !flush_q && beat_count == '0
      && burst_count == '0;

  // Stream of bursts: a burst keeps the stream until its last beat, and a new one is chosen
  // in the order pieces, grid, intermediate area, LLR runs
  logic lock_q;
  src_e lock_src_q;
  src_e sel;
  logic [SMO_AXI_LEN_W-1:0] run_beat_q;
  logic prec_valid;
  logic llr_valid;
  logic fire;

  assign prec_valid = PRECODER && prec_wr_grid_valid;
  assign llr_valid  = burst_out_valid && beat_out_valid;

  always_comb begin
    if (lock_q) begin
      sel = lock_src_q;
    end else if (piece_out_valid) begin
      sel = SRC_PIECE;
    end else if (prec_valid) begin
      sel = SRC_PREC;
    end else if (idft_wr_grid_valid) begin
      sel = SRC_IDFT;
    end else begin
      sel = SRC_LLR;
    end
  end

  always_comb begin
    xb = '0;
    xb_valid = 1'b0;
    unique case (sel)
      SRC_PIECE: begin
        xb_valid = piece_out_valid;
        xb.slot  = piece_out.slot;
        xb.last  = 1'b1;
        xb.addr  = piece_out.addr;
        xb.strb  = piece_out.strb;
        xb.data  = piece_out.data;
      end
      SRC_PREC: begin
        xb_valid = prec_valid;
        xb.slot  = prec_wr_grid.slot;
        xb.last  = prec_wr_grid.last;
        xb.addr  = prec_wr_grid.addr;
        xb.len   = prec_wr_grid.len;
        xb.bytes = 7'(BYTES);
        xb.strb  = '1;
        xb.data  = prec_wr_grid.data;
      end
      SRC_IDFT: begin
        xb_valid = idft_wr_grid_valid;
        xb.slot  = idft_wr_grid.slot;
        xb.last  = idft_wr_grid.last;
        xb.idft  = 1'b1;
        xb.addr  = idft_wr_grid.addr;
        xb.len   = idft_wr_grid.len;
        xb.strb  = '1;
        xb.data  = idft_wr_grid.data;
      end
      default: begin
        xb_valid = llr_valid;
        xb.slot  = burst_out.slot;
        xb.last  = run_beat_q == burst_out.len;
        xb.addr  = {burst_out.beat, burst_out.first};
        xb.len   = burst_out.len;
        xb.bytes = beat_out.bytes;
        xb.strb  = beat_out.strb;
        xb.data  = beat_out.data;
      end
    endcase
  end

  assign fire = xb_valid && xb_ready;
  assign piece_pop = fire && sel == SRC_PIECE;
  assign prec_wr_grid_ready = PRECODER && xb_ready && sel == SRC_PREC;
  assign idft_wr_grid_ready = xb_ready && sel == SRC_IDFT;
  assign beat_pop = fire && sel == SRC_LLR;
  assign burst_pop = beat_pop && xb.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      lock_src_q <= SRC_PIECE;
      run_beat_q <= '0;
    end else begin
      if (fire) begin
        lock_q <= !xb.last;
        lock_src_q <= sel;
      end
      if (beat_pop) begin
        run_beat_q <= xb.last ? '0 : run_beat_q + 1'b1;
      end
    end
  end

endmodule
