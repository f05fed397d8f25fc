// Scratch reads of smo_idft. Pass 1 reads the phase-1 area as one run, and pass 2 reads, for each symbol and
// panel of sixteen rows, one run of the panel's rows in every column group. With chain set the pass-2 walk
// follows the pass-1 walk at once, and reads a symbol only while fence_ok says that its intermediate beats
// have their write responses. Requests run ahead of
// the beats that smo_idft has taken by up to AHEAD beats, which the read DMA's reorder buffer holds. A request
// that does not fit in what is left of AHEAD is cut to it once at least MIN_PIECE beats are free, so that
// the walk keeps its lead at long latencies.
module smo_idft_rd
  import smo_pkg::*;
#(
    parameter int unsigned AHEAD = 192,
    parameter int unsigned MIN_PIECE = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic                      start,
    input  logic                      pass2,
    input  smo_addr_t                 base,
    input  logic                      chain,
    input  smo_addr_t                 chain_base,
    input  logic                      fence_ok,
    output logic                      sym_next,
    input  logic      [SMO_SYM_W-1:0] symbols,
    input  logic      [          8:0] half_beats,
    input  logic      [          6:0] m2,
    input  logic      [          2:0] groups,
    input  smo_slot_t                 slot,
    input  logic                      beat_taken,
    input  logic                      stop,
    input  logic                      close,
    output logic                      busy,

    output logic            idft_rd_req_valid,
    input  logic            rd_idft_req_ready,
    output smo_scr_rd_req_t idft_rd_req
);

  localparam int unsigned RUN_W = 14;
  localparam int unsigned CREDIT_W = $clog2(AHEAD) + 2;
  localparam int unsigned PANEL_ROWS = 16;

  logic active_q;
  logic chain_q;
  logic fenced_q;
  smo_addr_t chain_base_q;
  logic close_q;
  logic stopping_q;
  logic pass2_q;
  smo_slot_t slot_q;
  smo_addr_t addr_q;
  smo_addr_t sym_base_q;
  smo_addr_t panel_base_q;
  smo_addr_t run_base_q;
  logic [RUN_W-1:0] left_q;
  logic [6:0] panel_rows_q;
  logic [SMO_SYM_W-1:0] sym_q;
  logic [6:0] row_q;
  logic [2:0] group_q;
  logic [SMO_SYM_W-1:0] symbols_q;
  logic [8:0] half_beats_q;
  logic [6:0] m2_q;
  logic [2:0] groups_q;
  logic [CREDIT_W-1:0] credit_q;

  logic [6:0] room;
  logic [CREDIT_W-1:0] space;
  logic [6:0] piece;
  logic [6:0] fit;
  logic [6:0] beats;
  logic [6:0] rows;
  logic [6:0] next_row;
  logic want;
  logic load;
  logic take;
  logic taken_q;
  logic run_end;
  smo_addr_t stride;

  assign room = 7'd64 - 7'(addr_q[11:6]);
  assign piece = left_q > RUN_W'(room) ? room : 7'(left_q);
  assign space = CREDIT_W'(AHEAD) - credit_q;
  assign fit = CREDIT_W'(piece) > space ? 7'(space) : piece;
  assign stride = smo_addr_t'({m2_q, 6'd0});
  assign next_row = row_q + 7'(PANEL_ROWS);
  assign rows = m2_q - next_row > 7'(PANEL_ROWS) ? 7'(PANEL_ROWS) : m2_q - next_row;

  // The request goes out of a register, and the walk moves on a cycle after the port takes it, so that the
  // ready reaches no more than the request's valid. The next request is chosen a cycle after that, on the
  // moved walk and a fence that has seen the move, and nothing is chosen in a cycle that stops the walk.
  smo_scr_rd_req_t req_q;
  logic req_valid_q;
  logic req_close_q;

  assign want = (!fenced_q || fence_ok) && fit != '0 && (fit == piece || fit >= 7'(MIN_PIECE));
  assign load = !req_valid_q && !taken_q && !stop && (close_q || (active_q && !stopping_q && want));
  assign take = req_valid_q && rd_idft_req_ready;
  assign beats = 7'(req_q.beats_m1) + 7'd1;
  assign run_end = taken_q && !req_close_q && RUN_W'(beats) == left_q;

  assign idft_rd_req_valid = req_valid_q;
  assign idft_rd_req = req_q;
  assign sym_next = run_end && pass2_q && 3'(group_q + 3'd1) == groups_q && next_row >= m2_q;
  assign busy = active_q || close_q || req_valid_q || taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_close_q <= 1'b0;
      req_q <= '0;
      taken_q <= 1'b0;
    end else begin
      taken_q <= take;
      if (take) begin
        req_valid_q <= 1'b0;
      end else if (load) begin
        req_valid_q <= 1'b1;
        req_close_q <= close_q;
        req_q <= '0;
        req_q.slot <= slot_q;
        req_q.last <= close_q;
        req_q.empty <= close_q;
        if (!close_q) begin
          req_q.addr <= addr_q;
          req_q.beats_m1 <= 6'(fit - 7'd1);
        end
      end
    end
  end

  // Beats requested and not yet taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (start) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + (taken_q && !req_close_q ? CREDIT_W'(beats) : '0) - CREDIT_W'(beat_taken);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      chain_q <= 1'b0;
      fenced_q <= 1'b0;
      chain_base_q <= '0;
      close_q <= 1'b0;
      stopping_q <= 1'b0;
      pass2_q <= 1'b0;
      slot_q <= '0;
      addr_q <= '0;
      sym_base_q <= '0;
      panel_base_q <= '0;
      run_base_q <= '0;
      left_q <= '0;
      panel_rows_q <= '0;
      sym_q <= '0;
      row_q <= '0;
      group_q <= '0;
      symbols_q <= '0;
      half_beats_q <= '0;
      m2_q <= '0;
      groups_q <= '0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        chain_q <= chain;
        fenced_q <= 1'b0;
        chain_base_q <= chain_base;
        pass2_q <= pass2;
        slot_q <= slot;
        addr_q <= base;
        sym_base_q <= base;
        panel_base_q <= base;
        run_base_q <= base;
        sym_q <= '0;
        row_q <= '0;
        group_q <= '0;
        symbols_q <= symbols;
        half_beats_q <= half_beats;
        m2_q <= m2;
        groups_q <= groups;
        // Pass 1 reads each symbol's half as one run, pass 2 a panel's rows in each group
        left_q <= pass2 ? RUN_W'(m2 > 7'(PANEL_ROWS) ? 7'(PANEL_ROWS) : m2) : RUN_W'(half_beats);
        panel_rows_q <= m2 > 7'(PANEL_ROWS) ? 7'(PANEL_ROWS) : m2;
      end

      if (close) begin
        close_q <= 1'b1;
        slot_q  <= slot;
      end

      if (load && close_q) begin
        close_q <= 1'b0;
      end

      if (taken_q && !req_close_q && !run_end) begin
        left_q <= left_q - RUN_W'(beats);
        addr_q <= addr_q + smo_addr_t'({beats, 6'd0});
      end else if (run_end && !pass2_q) begin
        addr_q <= addr_q + smo_addr_t'({beats, 6'd0});
        left_q <= RUN_W'(half_beats_q);
        sym_q  <= sym_q + 1'b1;
        if (sym_q + 1'b1 == symbols_q && chain_q) begin
          // The pass-2 walk starts at the intermediate area
          pass2_q <= 1'b1;
          fenced_q <= 1'b1;
          sym_q <= '0;
          addr_q <= chain_base_q;
          sym_base_q <= chain_base_q;
          panel_base_q <= chain_base_q;
          run_base_q <= chain_base_q;
          left_q <= RUN_W'(m2_q > 7'(PANEL_ROWS) ? 7'(PANEL_ROWS) : m2_q);
          panel_rows_q <= m2_q > 7'(PANEL_ROWS) ? 7'(PANEL_ROWS) : m2_q;
        end else if (sym_q + 1'b1 == symbols_q) begin
          active_q <= 1'b0;
        end
      end else if (run_end) begin
        if (3'(group_q + 3'd1) != groups_q) begin
          group_q <= group_q + 3'd1;
          left_q <= RUN_W'(panel_rows_q);
          run_base_q <= run_base_q + stride;
          addr_q <= run_base_q + stride;
        end else if (next_row < m2_q) begin
          group_q <= '0;
          row_q <= next_row;
          left_q <= RUN_W'(rows);
          panel_rows_q <= rows;
          panel_base_q <= panel_base_q + smo_addr_t'(PANEL_ROWS * SMO_BEAT_BYTES);
          run_base_q <= panel_base_q + smo_addr_t'(PANEL_ROWS * SMO_BEAT_BYTES);
          addr_q <= panel_base_q + smo_addr_t'(PANEL_ROWS * SMO_BEAT_BYTES);
        end else begin
          group_q <= '0;
          row_q <= '0;
          sym_q <= sym_q + 1'b1;
          left_q <= RUN_W'(m2_q > 7'(PANEL_ROWS) ? 7'(PANEL_ROWS) : m2_q);
          panel_rows_q <= m2_q > 7'(PANEL_ROWS) ? 7'(PANEL_ROWS) : m2_q;
          sym_base_q <= sym_base_q + smo_addr_t'({half_beats_q, 6'd0});
          panel_base_q <= sym_base_q + smo_addr_t'({half_beats_q, 6'd0});
          run_base_q <= sym_base_q + smo_addr_t'({half_beats_q, 6'd0});
          addr_q <= sym_base_q + smo_addr_t'({half_beats_q, 6'd0});
          if (sym_q + 1'b1 == symbols_q) begin
            active_q <= 1'b0;
          end
        end
      end

      // A request already offered stays until it is taken, and then the walk ends
      if (stop && req_valid_q && !req_close_q && !rd_idft_req_ready) begin
        stopping_q <= 1'b1;
      end else if (stop || (stopping_q && take)) begin
        active_q   <= 1'b0;
        stopping_q <= 1'b0;
      end
    end
  end

endmodule
