// Rows of M and per-layer statistics of the oldest finished PRB. The statistics go first, one a cycle, beside
// rows 0 to 6. Row 7 carries last and is held until smo_sinr has taken every statistic of the PRB, so that the
// sequencer knows the statistics are in smo_sinr once it has row 7.
module smo_ssor_out
  import smo_pkg::*;
  import smo_ssor_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    // finished PRB of the output context
    input  logic                                  ctl_out_valid,
    input  smo_slot_t                             ctl_out_slot,
    input  logic            [      SMO_PRB_W-1:0] ctl_out_prb,
    input  logic            [SMO_LAYER_CNT_W-1:0] ctl_out_layers,
    input  smo_layer_ctx_t  [     SMO_LAYERS-1:0] ctl_out_layer_ctx,
    input  ssor_layer_res_t [     SMO_LAYERS-1:0] ctl_out_res,
    input  ssor_mat16_t                           ctl_out_m,
    input  logic signed     [     SMO_MEXP_W-1:0] ctl_out_em,
    output logic                                  out_ctl_done,
    // rows of M to the sequencer
    output logic                                  ssor_seq_minv_valid,
    input  logic                                  ssor_seq_minv_ready,
    output smo_minv_row_t                         ssor_seq_minv,
    // statistics to smo_sinr
    output logic                                  ssor_sinr_stat_valid,
    input  logic                                  ssor_sinr_stat_ready,
    output smo_layer_stat_t                       ssor_sinr_stat
);

  logic [SMO_LAYER_CNT_W-1:0] stat_index_q;
  logic [      SMO_LAYER_W:0] row_index_q;
  logic                       stats_taken_q;
  logic                       stat_take;
  logic                       row_take;
  logic [    SMO_LAYER_W-1:0] stat_layer;
  logic [    SMO_LAYER_W-1:0] row;
  logic                       row_kept;

  assign stat_layer = stat_index_q[SMO_LAYER_W-1:0];
  assign row = row_index_q[SMO_LAYER_W-1:0];

  // Statistics
  assign ssor_sinr_stat_valid = ctl_out_valid && stat_index_q < ctl_out_layers;
  assign stat_take = ssor_sinr_stat_valid && ssor_sinr_stat_ready;

  always_comb begin
    ssor_sinr_stat = '0;
    ssor_sinr_stat.slot = ctl_out_slot;
    ssor_sinr_stat.prb = ctl_out_prb;
    ssor_sinr_stat.layer = stat_layer;
    ssor_sinr_stat.report_idx = ctl_out_layer_ctx[stat_layer].report_idx;
    ssor_sinr_stat.last = stat_index_q == ctl_out_layers - 1'b1;
    ssor_sinr_stat.erased = ctl_out_res[stat_layer].erased;
    if (!ctl_out_res[stat_layer].erased) begin
      ssor_sinr_stat.gain = ctl_out_res[stat_layer].gain;
      ssor_sinr_stat.inv_diag = ctl_out_res[stat_layer].inv_diag;
      ssor_sinr_stat.sinr = ctl_out_res[stat_layer].sinr;
    end
  end

  // Rows, with row 7 held back until the last statistic is taken
  assign ssor_seq_minv_valid = ctl_out_valid && !row_index_q[SMO_LAYER_W] &&
      (row != 3'(SMO_LAYERS - 1) || stats_taken_q);
  assign row_take = ssor_seq_minv_valid && ssor_seq_minv_ready;
  assign row_kept = SMO_LAYER_CNT_W'(row) < ctl_out_layers && !ctl_out_res[row].erased;

  always_comb begin
    ssor_seq_minv = '0;
    ssor_seq_minv.slot = ctl_out_slot;
    ssor_seq_minv.prb = ctl_out_prb;
    ssor_seq_minv.row = row;
    ssor_seq_minv.last = row == 3'(SMO_LAYERS - 1);
    ssor_seq_minv.exponent = ctl_out_em;
    ssor_seq_minv.erased = SMO_LAYER_CNT_W'(row) < ctl_out_layers && ctl_out_res[row].erased;
    if (row_kept) begin
      ssor_seq_minv.beta = ctl_out_res[row].beta;
      for (int unsigned col = 0; col < SMO_LAYERS; col++) begin
        if (SMO_LAYER_CNT_W'(col) < ctl_out_layers) ssor_seq_minv.value[col] = ctl_out_m[row][col];
      end
    end
  end

  // Progress through the PRB
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_index_q  <= '0;
      row_index_q   <= '0;
      stats_taken_q <= 1'b0;
    end else if (out_ctl_done) begin
      stat_index_q  <= '0;
      row_index_q   <= '0;
      stats_taken_q <= 1'b0;
    end else begin
      if (stat_take) stat_index_q <= stat_index_q + 1'b1;
      if (stat_take && ssor_sinr_stat.last) stats_taken_q <= 1'b1;
      if (row_take) row_index_q <= row_index_q + 1'b1;
    end
  end

  assign out_ctl_done = row_take && ssor_seq_minv.last;

endmodule
