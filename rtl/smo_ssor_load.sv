// Gram capture of SSOR PRBs. The 36 entries of a PRB are kept at full width while they arrive, together with the
// bit lengths of the diagonal. Once a context is free the matrix is scaled into 16-bit block floating point and
// written into the context's store one row a cycle, as A (with the identity) and G.
module smo_ssor_load
  import smo_pkg::*;
  import smo_ssor_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    // Gram entries
    input  logic                          seq_ssor_gram_valid,
    output logic                          seq_ssor_gram_ready,
    input  smo_gram_t                     seq_ssor_gram,
    // a free context to fill
    input  logic                          ctl_load_ready,
    output logic                          load_ctl_start,
    output smo_gram_t                     load_ctl_header,
    // rows to the store
    output logic                          load_store_wr_valid,
    output ssor_mat_t                     load_store_wr_mat,
    output logic        [SMO_LAYER_W-1:0] load_store_wr_row,
    output ssor_row16_t                   load_store_wr_data,
    output ssor_exp_t                     load_store_wr_exp,
    output logic                          load_ctl_done
);

  typedef enum logic [1:0] {
    LOAD_CAPTURE = 2'd0,
    LOAD_WAIT    = 2'd1,
    LOAD_WRITE   = 2'd2
  } load_state_e;

  load_state_e                                     state_q;
  smo_cacc_t   [   SMO_LAYERS-1:0][SMO_LAYERS-1:0] gram_q;
  smo_gram_t                                       header_q;
  logic        [    SMO_ACC_W-1:0]                 mag_q;
  logic        [SSOR_BITLEN_W-1:0]                 shift_q;
  logic        [    SMO_LAYER_W:0]                 write_q;
  logic                                            write_g_q;
  logic                                            gram_take;
  logic        [    SMO_ACC_W-1:0]                 entry_mag;
  ssor_row40_t                                     row_full;
  logic        [  SMO_LAYER_W-1:0]                 row;
  logic        [SSOR_BITLEN_W-1:0]                 length;

  assign seq_ssor_gram_ready = state_q == LOAD_CAPTURE;
  assign gram_take = seq_ssor_gram_valid && seq_ssor_gram_ready;
  assign entry_mag = ssor_magnitude(
      seq_ssor_gram.value.re
  ) | ssor_magnitude(
      seq_ssor_gram.value.im
  );

  // Capture
  always_ff @(posedge clk) begin
    if (gram_take) begin
      gram_q[seq_ssor_gram.row][seq_ssor_gram.col] <= seq_ssor_gram.value;
      if (seq_ssor_gram.last) header_q <= seq_ssor_gram;
      mag_q <= (seq_ssor_gram.row == '0 && seq_ssor_gram.col == '0) ? entry_mag : (mag_q | entry_mag);
    end
  end

  assign length = ssor_bitlen(mag_q);

  always_ff @(posedge clk) begin
    if (state_q == LOAD_WAIT && ctl_load_ready) begin
      shift_q <= (length > 6'd14) ? length - 6'd14 : '0;
    end
  end

  // Scaling and write, one row a cycle: first A, then G
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= LOAD_CAPTURE;
      write_q   <= '0;
      write_g_q <= 1'b0;
    end else begin
      unique case (state_q)
        LOAD_CAPTURE: if (gram_take && seq_ssor_gram.last) state_q <= LOAD_WAIT;
        LOAD_WAIT: begin
          if (ctl_load_ready) begin
            state_q   <= LOAD_WRITE;
            write_q   <= '0;
            write_g_q <= 1'b0;
          end
        end
        default: begin
          write_q <= write_q + 1'b1;
          if (write_q == 4'(SMO_LAYERS - 1)) begin
            write_q   <= '0;
            write_g_q <= 1'b1;
            if (write_g_q) state_q <= LOAD_CAPTURE;
          end
        end
      endcase
    end
  end

  assign load_ctl_start = state_q == LOAD_WAIT && ctl_load_ready;
  assign load_ctl_header = header_q;
  assign load_ctl_done = state_q == LOAD_WRITE && write_g_q && write_q == 4'(SMO_LAYERS - 1);

  // Row of the Hermitian matrix from the upper triangle, zero outside the PRB's layers
  assign row = write_q[SMO_LAYER_W-1:0];
  always_comb begin
    for (int unsigned col = 0; col < SMO_LAYERS; col++) begin
      row_full[col] = '0;
      if (SMO_LAYER_CNT_W'(row) < header_q.n_layers && SMO_LAYER_CNT_W'(col) < header_q.n_layers) begin
        if (3'(col) >= row) begin
          row_full[col] = gram_q[row][col];
        end else begin
          row_full[col].re = gram_q[col][row].re;
          row_full[col].im = -gram_q[col][row].im;
        end
        if (3'(col) == row) row_full[col].im = '0;
      end
    end
  end

  assign load_store_wr_valid = state_q == LOAD_WRITE;
  assign load_store_wr_mat   = write_g_q ? SSOR_MAT_G : SSOR_MAT_A;
  assign load_store_wr_row   = row;
  assign load_store_wr_exp   = ssor_exp_t'(2 * header_q.exponent) - ssor_exp_t'(shift_q);
  always_comb begin
    for (int unsigned col = 0; col < SMO_LAYERS; col++) begin
      load_store_wr_data[col].re = ssor_round(row_full[col].re, shift_q);
      load_store_wr_data[col].im = ssor_round(row_full[col].im, shift_q);
      if (!write_g_q && 3'(col) == row) begin
        load_store_wr_data[col].re = load_store_wr_data[col].re;
      end
    end
  end

endmodule
