// Output of one PRB: the eight rows of M rounded to 16-bit block floating point for smo_seq, and one statistic
// per layer for smo_sinr. Rows are read from the register file one a cycle, each part's exponent is lowered by
// its column shift and the largest of each half of the row is found (stage A), and the parts are rounded against
// the larger of the two (stage B), so every row has its own exponent and column j leaves scaled by 2^-c_j. Row 7
// is held back until smo_sinr has taken the PRB's last statistic. A precoding PRB sends rows only, with beta 0.
module smo_ldl_out
  import smo_pkg::*;
  import smo_ldl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_out_start,
    input logic ctrl_out_clear,
    input logic [SMO_LAYER_CNT_W-1:0] layers_q,
    input smo_slot_t prb_slot_q,
    input logic prb_precode_q,
    input logic [SMO_PRB_W-1:0] prb_index_q,
    // Only the report index of a layer is sent with its statistic
    /* verilator lint_off UNUSEDSIGNAL */
    input smo_layer_ctx_t [SMO_LAYERS-1:0] layer_ctx_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input ldl_col_shift_t col_shift_q,
    input logic [SMO_LAYERS-1:0] erased,
    output logic [SMO_LAYER_W-1:0] out_rf_row,
    input logic [SMO_LAYERS-1:0][63:0] rf_out_row,
    input logic [SMO_LAYERS-1:0][31:0] rf_out_beta,
    input logic [SMO_LAYERS-1:0][31:0] rf_out_gain,
    input logic [SMO_LAYERS-1:0][31:0] rf_out_inv_diag,
    input logic [SMO_LAYERS-1:0][31:0] rf_out_sinr,
    output logic ldl_seq_minv_valid,
    input logic ldl_seq_minv_ready,
    output smo_minv_row_t ldl_seq_minv,
    output logic ldl_sinr_stat_valid,
    input logic ldl_sinr_stat_ready,
    output smo_layer_stat_t ldl_sinr_stat,
    output logic output_done
);

  logic [SMO_LAYER_W:0] row_index_q;
  logic [SMO_LAYER_W:0] stat_index_q;

  assign out_rf_row = row_index_q[SMO_LAYER_W-1:0];

  // Stage A: the row's parts with their shifted exponents, and the largest of each half
  typedef struct packed {
    ldl_m_part_t im;
    ldl_m_part_t re;
  } m_entry_t;

  logic            row_a_valid_q;
  logic     [ 2:0] row_a_index_q;
  m_entry_t        row_a_value_q  [SMO_LAYERS];
  logic     [ 8:0] row_a_max_exp_q[         2];
  logic     [31:0] row_a_beta_q;
  logic            row_a_erased_q;
  logic            row_a_used_q;
  logic            row_a_load;
  logic            row_b_load;

  logic            stats_sent;

  // The last row waits until smo_sinr has taken every statistic of the PRB. Its receipt then tells smo_seq
  // that the statistics are in, so seq can let the job's end-of-job item follow them.
  assign stats_sent = prb_precode_q || ((stat_index_q == layers_q) && !ldl_sinr_stat_valid);
  assign row_b_load = row_a_valid_q && (!ldl_seq_minv_valid || ldl_seq_minv_ready) &&
      (row_a_index_q != 3'(SMO_LAYERS - 1) || stats_sent);
  assign row_a_load = ctrl_out_start && (row_index_q < 4'(SMO_LAYERS)) && (!row_a_valid_q || row_b_load);

  // Largest shifted exponent of the row's parts, as a tree of pairs
  function automatic logic [8:0] larger(input logic [8:0] a, input logic [8:0] b);
    return (a > b) ? a : b;
  endfunction

  m_entry_t [  SMO_LAYERS-1:0]      row_part;
  logic     [2*SMO_LAYERS-1:0][8:0] exp_level0;
  logic     [  SMO_LAYERS-1:0][8:0] exp_level1;
  logic     [SMO_LAYERS/2-1:0][8:0] exp_level2;
  logic     [SMO_LAYERS/4-1:0][8:0] exp_level3;
  logic     [  SMO_LAYERS-1:0]      col_used;

  always_comb begin
    for (int col = 0; col < SMO_LAYERS; col++) begin
      col_used[col] = row_index_q < layers_q && col < int'(layers_q);
      row_part[col].re = ldl_m_part(rf_out_row[col][31:0], col_shift_q[col], col_used[col]);
      row_part[col].im = ldl_m_part(rf_out_row[col][63:32], col_shift_q[col], col_used[col]);
      exp_level0[2*col] = row_part[col].re.exponent;
      exp_level0[2*col+1] = row_part[col].im.exponent;
    end
    for (int pair = 0; pair < SMO_LAYERS; pair++) begin
      exp_level1[pair] = larger(exp_level0[2*pair], exp_level0[2*pair+1]);
    end
    for (int pair = 0; pair < SMO_LAYERS / 2; pair++) begin
      exp_level2[pair] = larger(exp_level1[2*pair], exp_level1[2*pair+1]);
    end
    for (int pair = 0; pair < SMO_LAYERS / 4; pair++) begin
      exp_level3[pair] = larger(exp_level2[2*pair], exp_level2[2*pair+1]);
    end
  end

  // The last pair of the tree is settled in stage B. Both differences of each part are formed beside the
  // compare, so the pair adds a select to the rounding path and not a compare.
  logic       row_upper_half;
  logic [8:0] row_max_exp;

  assign row_upper_half = row_a_max_exp_q[1] > row_a_max_exp_q[0];
  assign row_max_exp = row_upper_half ? row_a_max_exp_q[1] : row_a_max_exp_q[0];

  function automatic logic [8:0] part_drop(input logic [8:0] exponent, input logic upper,
                                           input logic [8:0] lower_max,
                                           input logic [8:0] upper_max);
    logic [8:0] lower_drop;
    logic [8:0] upper_drop;
    lower_drop = lower_max - exponent;
    upper_drop = upper_max - exponent;
    return upper ? upper_drop : lower_drop;
  endfunction

  logic [SMO_LAYERS-1:0][8:0] drop_re;
  logic [SMO_LAYERS-1:0][8:0] drop_im;

  always_comb begin
    for (int col = 0; col < SMO_LAYERS; col++) begin
      drop_re[col] = part_drop(row_a_value_q[col].re.exponent, row_upper_half, row_a_max_exp_q[0],
                               row_a_max_exp_q[1]);
      drop_im[col] = part_drop(row_a_value_q[col].im.exponent, row_upper_half, row_a_max_exp_q[0],
                               row_a_max_exp_q[1]);
    end
  end

  // em = 14 - max(e - c_j) over the row, or 0 for a row of zeros. The shifted exponents carry a bias of
  // 127 + 15. A row far outside the range of a detection job (-13 to 39) wraps in the 8-bit field.
  logic signed [7:0] row_exponent;
  assign row_exponent = (row_max_exp == 9'd0) ? 8'sd0 : 8'(9'd156 - row_max_exp);

  always_ff @(posedge clk) begin
    if (row_a_load) begin
      row_a_max_exp_q[0] <= exp_level3[0];
      row_a_max_exp_q[1] <= exp_level3[1];
      row_a_index_q <= row_index_q[2:0];
      row_a_used_q <= (row_index_q < layers_q);
      row_a_erased_q <= erased[row_index_q[2:0]] && (row_index_q < layers_q);
      row_a_beta_q <= rf_out_beta[row_index_q[2:0]];
      for (int col = 0; col < SMO_LAYERS; col++) begin
        row_a_value_q[col] <= row_part[col];
      end
    end
  end

  // Stage B: rounded row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldl_seq_minv_valid <= 1'b0;
      ldl_seq_minv <= '0;
      row_a_valid_q <= 1'b0;
      row_index_q <= '0;
    end else begin
      if (row_b_load) begin
        ldl_seq_minv_valid <= 1'b1;
        ldl_seq_minv.slot <= prb_slot_q;
        ldl_seq_minv.prb <= prb_index_q;
        ldl_seq_minv.row <= row_a_index_q;
        ldl_seq_minv.last <= (row_a_index_q == 3'(SMO_LAYERS - 1));
        ldl_seq_minv.exponent <= row_exponent;
        ldl_seq_minv.erased <= row_a_erased_q;
        ldl_seq_minv.beta <= (row_a_used_q && !prb_precode_q) ? ldl_to_beta(row_a_beta_q) : '0;
        for (int col = 0; col < SMO_LAYERS; col++) begin
          ldl_seq_minv.value[col].re <= ldl_m_part_to_m16(row_a_value_q[col].re, drop_re[col]);
          ldl_seq_minv.value[col].im <= ldl_m_part_to_m16(row_a_value_q[col].im, drop_im[col]);
        end
      end else if (ldl_seq_minv_ready) begin
        ldl_seq_minv_valid <= 1'b0;
      end

      if (row_a_load) begin
        row_a_valid_q <= 1'b1;
        row_index_q   <= row_index_q + 1'b1;
      end else if (row_b_load) begin
        row_a_valid_q <= 1'b0;
      end
      if (ctrl_out_clear) row_index_q <= '0;
    end
  end

  // Statistics
  logic stat_load;
  assign stat_load = ctrl_out_start && !prb_precode_q && (stat_index_q < layers_q) &&
      (!ldl_sinr_stat_valid || ldl_sinr_stat_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldl_sinr_stat_valid <= 1'b0;
      ldl_sinr_stat <= '0;
      stat_index_q <= '0;
    end else begin
      if (stat_load) begin
        ldl_sinr_stat_valid <= 1'b1;
        ldl_sinr_stat.slot <= prb_slot_q;
        ldl_sinr_stat.prb <= prb_index_q;
        ldl_sinr_stat.layer <= stat_index_q[2:0];
        ldl_sinr_stat.report_idx <= layer_ctx_q[stat_index_q[2:0]].report_idx;
        ldl_sinr_stat.last <= (stat_index_q + 1'b1 == layers_q);
        ldl_sinr_stat.erased <= erased[stat_index_q[2:0]];
        ldl_sinr_stat.gain <= erased[stat_index_q[2:0]] ? 32'd0 : rf_out_gain[stat_index_q[2:0]];
        ldl_sinr_stat.inv_diag <= erased[stat_index_q[2:0]] ? 32'd0 : rf_out_inv_diag[stat_index_q[2:0]];
        ldl_sinr_stat.noise <= 32'd0;
        ldl_sinr_stat.sinr <= erased[stat_index_q[2:0]] ? 32'd0 : rf_out_sinr[stat_index_q[2:0]];
        stat_index_q <= stat_index_q + 1'b1;
      end else if (ldl_sinr_stat_ready) begin
        ldl_sinr_stat_valid <= 1'b0;
      end
      if (ctrl_out_clear) stat_index_q <= '0;
    end
  end

  assign output_done = (row_index_q == 4'(SMO_LAYERS)) && !row_a_valid_q && !ldl_seq_minv_valid &&
      (prb_precode_q || stat_index_q == layers_q) && !ldl_sinr_stat_valid;

endmodule
