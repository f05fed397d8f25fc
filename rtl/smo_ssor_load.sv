// Gram capture and input scaling of SSOR PRBs. The 36 entries of a PRB are kept at full width while they arrive.
// Then each layer gets its shift t_i from the bit length of A'_ii = Re G'_ii + 2^2E, and once the context is
// free the matrix Am = sat16(rnd(A', t_i + t_j)) is written into the store one row a cycle.
module smo_ssor_load
  import smo_pkg::*;
  import smo_ssor_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // Gram entries
    input  logic                               seq_ssor_gram_valid,
    output logic                               seq_ssor_gram_ready,
    input  smo_gram_t                          seq_ssor_gram,
    // the context is free
    input  logic                               ctl_load_ready,
    output logic                               load_ctl_start,
    output smo_gram_t                          load_ctl_header,
    output logic        [ SMO_LAYERS-1:0][5:0] load_ctl_shift,
    // rows of Am to the store
    output logic                               load_store_wr_valid,
    output logic        [SMO_LAYER_W-1:0]      load_store_wr_row,
    output ssor_row16_t                        load_store_wr_data,
    output logic                               load_ctl_done
);

  typedef enum logic [2:0] {
    LOAD_CAPTURE = 3'd0,
    LOAD_DIAG    = 3'd1,
    LOAD_SHIFT   = 3'd2,
    LOAD_WAIT    = 3'd3,
    LOAD_ROWS    = 3'd4
  } load_state_e;

  load_state_e                                           state_q;
  smo_cacc_t   [SSOR_GRAM_ENTRIES-1:0]                   gram_q;
  smo_gram_t                                             header_q;
  ssor_wide_t  [       SMO_LAYERS-1:0]                   diag;
  logic        [       SMO_LAYERS-1:0][             5:0] shift_q;
  logic        [      SMO_LAYER_W-1:0]                   row_q;
  logic                                                  wr_valid_q;
  logic                                                  sel_valid_q;
  logic        [      SMO_LAYER_W-1:0]                   sel_row_q;
  ssor_wide_t  [       SMO_LAYERS-1:0]                   sel_re_q;
  ssor_wide_t  [       SMO_LAYERS-1:0]                   sel_im_q;
  logic        [       SMO_LAYERS-1:0][SSOR_SHIFT_W-1:0] sel_shift_q;
  logic        [       SMO_LAYERS-1:0]                   sel_mirror_q;
  logic        [      SMO_LAYER_W-1:0]                   wr_row_q;
  ssor_pre_t   [       SMO_LAYERS-1:0]                   wr_re_q;
  ssor_pre_t   [       SMO_LAYERS-1:0]                   wr_im_q;
  logic        [       SMO_LAYERS-1:0]                   mirror_q;
  logic                                                  gram_take;

  assign seq_ssor_gram_ready = state_q == LOAD_CAPTURE;
  assign gram_take = seq_ssor_gram_valid && seq_ssor_gram_ready;

  // Position of entry (row, col), row <= col, in the packed upper triangle
  function automatic int unsigned upper_index(input int unsigned row, input int unsigned col);
    return row * SMO_LAYERS - ((row * (row - 1)) >> 1) + col - row;
  endfunction

  // Capture
  always_ff @(posedge clk) begin
    if (gram_take) begin
      gram_q[upper_index(32'(seq_ssor_gram.row), 32'(seq_ssor_gram.col))] <= seq_ssor_gram.value;
      if (seq_ssor_gram.last) header_q <= seq_ssor_gram;
    end
  end

  // A'_ii, then the layer shifts t_i = floor((b_i - 14) / 2), zero above the layer count. A'_ii is not
  // registered: the capture and its header hold still from the last entry until the last row of Am is selected.
  always_comb begin
    for (int unsigned i = 0; i < SMO_LAYERS; i++) begin
      diag[i] = ssor_wide_t'(gram_q[upper_index(i, i)].re) +
          (ssor_wide_t'(1) << (2 * header_q.exponent));
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == LOAD_SHIFT) begin
      for (int unsigned i = 0; i < SMO_LAYERS; i++) begin
        shift_q[i] <= '0;
        if (SMO_LAYER_CNT_W'(i) < header_q.n_layers) begin
          shift_q[i] <= 6'(($signed(32'(ssor_bitlen(SSOR_WIDE_W'(diag[i])))) - 32'sd14) >>> 1);
        end
      end
    end
  end

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= LOAD_CAPTURE;
      row_q       <= '0;
      sel_valid_q <= 1'b0;
      wr_valid_q  <= 1'b0;
    end else begin
      sel_valid_q <= state_q == LOAD_ROWS;
      wr_valid_q  <= sel_valid_q;
      unique case (state_q)
        LOAD_CAPTURE: if (gram_take && seq_ssor_gram.last) state_q <= LOAD_DIAG;
        LOAD_DIAG: state_q <= LOAD_SHIFT;
        LOAD_SHIFT: state_q <= LOAD_WAIT;
        LOAD_WAIT: begin
          if (ctl_load_ready) begin
            state_q <= LOAD_ROWS;
            row_q   <= '0;
          end
        end
        default: begin
          row_q <= row_q + 1'b1;
          if (row_q == 3'(SMO_LAYERS - 1)) state_q <= LOAD_CAPTURE;
        end
      endcase
    end
  end

  assign load_ctl_start  = state_q == LOAD_WAIT && ctl_load_ready;
  assign load_ctl_header = header_q;
  assign load_ctl_shift  = shift_q;
  assign load_ctl_done   = wr_valid_q && wr_row_q == 3'(SMO_LAYERS - 1);

  // Row of Am: the upper triangle is rounded and the lower one mirrored from it. The entries and their shifts
  // are selected first, then shifted, then rounded.
  always_ff @(posedge clk) begin
    if (state_q == LOAD_ROWS) begin
      sel_row_q <= row_q;
      for (int unsigned col = 0; col < SMO_LAYERS; col++) begin
        automatic int unsigned upper_row = (3'(col) >= row_q) ? 32'(row_q) : col;
        automatic int unsigned upper_col = (3'(col) >= row_q) ? col : 32'(row_q);
        automatic smo_cacc_t   entry = gram_q[upper_index(upper_row, upper_col)];
        automatic ssor_wide_t  value_re = ssor_wide_t'(entry.re);
        automatic ssor_wide_t  value_im = ssor_wide_t'(entry.im);
        if (upper_row == upper_col) begin
          value_re = diag[upper_row];
          value_im = '0;
        end
        if (SMO_LAYER_CNT_W'(row_q) >= header_q.n_layers || SMO_LAYER_CNT_W'(col) >= header_q.n_layers) begin
          value_re = '0;
          value_im = '0;
        end
        sel_re_q[col] <= value_re;
        sel_im_q[col] <= value_im;
        sel_shift_q[col] <= ssor_shift_t'($signed(
            shift_q[upper_row]
        )) + ssor_shift_t'($signed(
            shift_q[upper_col]
        ));
        sel_mirror_q[col] <= 3'(col) < row_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sel_valid_q) begin
      wr_row_q <= sel_row_q;
      mirror_q <= sel_mirror_q;
      for (int unsigned col = 0; col < SMO_LAYERS; col++) begin
        wr_re_q[col] <= ssor_round_shift(sel_re_q[col], sel_shift_q[col]);
        wr_im_q[col] <= ssor_round_shift(sel_im_q[col], sel_shift_q[col]);
      end
    end
  end

  always_comb begin
    for (int unsigned col = 0; col < SMO_LAYERS; col++) begin
      load_store_wr_data[col].re = ssor_round_finish(wr_re_q[col]);
      load_store_wr_data[col].im = ssor_round_finish(wr_im_q[col]);
      if (mirror_q[col]) load_store_wr_data[col].im = -load_store_wr_data[col].im;
    end
  end

  assign load_store_wr_valid = wr_valid_q;
  assign load_store_wr_row   = wr_row_q;

endmodule
