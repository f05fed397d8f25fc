// Gram readout buffer and sender of the engine of smo_seq: keeps the upper
// triangle of the readout rows and sends the 36 entries to smo_ldl, or to
// smo_ssor for a PRB of an SSOR job.
module smo_seq_gram
  import smo_pkg::*;
  import smo_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // readout
    input logic readout_start,
    input logic gram_valid,
    input smo_cacc_t [SMO_SAMPLES_PER_WORD-1:0] gram,
    output logic [SMO_LAYER_CNT_W-1:0] gram_rows_q,
    // sender
    input logic send_start,
    input logic send_buf,
    input smo_seq_prb_t [1:0] prb,
    output logic send_busy_q,
    output logic seq_ldl_gram_valid,
    input logic seq_ldl_gram_ready,
    output smo_gram_t seq_ldl_gram,
    output logic seq_ssor_gram_valid,
    input logic seq_ssor_gram_ready,
    output smo_gram_t seq_ssor_gram
);

  localparam int unsigned ROWS = SMO_LAYERS;
  localparam int unsigned COLS = SMO_SAMPLES_PER_WORD;
  localparam int unsigned GRAM_W = $clog2(SMO_GRAM_ENTRIES);

  smo_cacc_t    [SMO_GRAM_ENTRIES-1:0] gram_q;
  smo_gram_t                           gram_entry;
  smo_seq_prb_t                        send_prb;
  logic                                send_buf_q;
  logic                                send_take;
  logic         [          GRAM_W-1:0] send_index_q;
  logic         [     SMO_LAYER_W-1:0] send_row_q;
  logic         [     SMO_LAYER_W-1:0] send_col_q;

  // Gram entry index of row r, column c (c >= r), row-major upper triangle
  function automatic int unsigned gram_index(input int unsigned r, input int unsigned c);
    return r * ROWS - (r * (r - 1)) / 2 + (c - r);
  endfunction

  // Gram readout, the upper triangle only. Readout results of smo_ssor's
  // passes and of a precoding norm pass also pass by here and are ignored,
  // because they never come between the readout start and the eighth row of
  // the engine's own readout.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_rows_q <= '0;
    end else if (readout_start) begin
      gram_rows_q <= '0;
    end else if (gram_valid && gram_rows_q != SMO_LAYER_CNT_W'(ROWS)) begin
      gram_rows_q <= gram_rows_q + 1'b1;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_gram_row
    for (genvar c = r; c < COLS; c++) begin : g_gram_col
      always_ff @(posedge clk) begin
        if (gram_valid && gram_rows_q == r) begin
          gram_q[gram_index(r, c)] <= gram[c];
        end
      end
    end
  end

  // Sender. The PRB stays held until its M is back, so its buffer's context
  // is still there when the last entry goes.
  assign send_take = (seq_ldl_gram_valid && seq_ldl_gram_ready) ||
      (seq_ssor_gram_valid && seq_ssor_gram_ready);
  assign send_prb = prb[send_buf_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_busy_q  <= 1'b0;
      send_buf_q   <= 1'b0;
      send_index_q <= '0;
      send_row_q   <= '0;
      send_col_q   <= '0;
    end else if (send_start) begin
      send_busy_q  <= 1'b1;
      send_buf_q   <= send_buf;
      send_index_q <= '0;
      send_row_q   <= '0;
      send_col_q   <= '0;
    end else if (send_take) begin
      send_index_q <= send_index_q + 1'b1;
      if (send_col_q == SMO_LAYER_W'(COLS - 1)) begin
        send_row_q <= send_row_q + 1'b1;
        send_col_q <= send_row_q + 1'b1;
      end else begin
        send_col_q <= send_col_q + 1'b1;
      end
      if (send_index_q == GRAM_W'(SMO_GRAM_ENTRIES - 1)) begin
        send_busy_q <= 1'b0;
      end
    end
  end

  always_comb begin
    gram_entry = '0;
    gram_entry.slot = send_prb.slot;
    gram_entry.prb = send_prb.prb;
    gram_entry.n_layers = send_prb.n_layers;
    gram_entry.layer = send_prb.layer;
    gram_entry.exponent = send_prb.exponent;
    gram_entry.col_shift = send_prb.col_shift;
    gram_entry.row = send_row_q;
    gram_entry.col = send_col_q;
    gram_entry.last = send_index_q == GRAM_W'(SMO_GRAM_ENTRIES - 1);
    gram_entry.value = gram_q[send_index_q];
  end

  assign seq_ldl_gram = gram_entry;
  assign seq_ssor_gram = gram_entry;
  assign seq_ldl_gram_valid = send_busy_q && !send_prb.ssor;
  assign seq_ssor_gram_valid = send_busy_q && send_prb.ssor;

  /* verilator lint_off UNUSEDSIGNAL */
  // the job type of a PRB is the engine's business
  logic unused_prb;
  assign unused_prb = send_prb.precode;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
