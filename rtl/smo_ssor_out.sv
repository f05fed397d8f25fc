// Rows of M and per-layer statistics of the finished PRB, from output registers. The statistics go first,
// one a cycle, beside rows 0 to 6. Row 7 carries last and is loaded only after smo_sinr has taken every statistic
// of the PRB, so it is valid at the earliest in the cycle after, and the sequencer knows the statistics are in
// smo_sinr once it has row 7.
module smo_ssor_out
  import smo_pkg::*;
  import smo_ssor_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // finished PRB of the output context
    input  logic                                                  ctl_out_valid,
    input  smo_slot_t                                             ctl_out_slot,
    input  logic            [      SMO_PRB_W-1:0]                 ctl_out_prb,
    input  logic            [SMO_LAYER_CNT_W-1:0]                 ctl_out_layers,
    input  smo_layer_ctx_t  [     SMO_LAYERS-1:0]                 ctl_out_layer_ctx,
    input  ssor_layer_res_t [     SMO_LAYERS-1:0]                 ctl_out_res,
    input  ssor_mat16_t                                           ctl_out_m,
    input  logic signed     [     SMO_LAYERS-1:0][SMO_MEXP_W-1:0] ctl_out_em,
    output logic                                                  out_ctl_done,
    // rows of M to the sequencer
    output logic                                                  ssor_seq_minv_valid,
    input  logic                                                  ssor_seq_minv_ready,
    output smo_minv_row_t                                         ssor_seq_minv,
    // statistics to smo_sinr
    output logic                                                  ssor_sinr_stat_valid,
    input  logic                                                  ssor_sinr_stat_ready,
    output smo_layer_stat_t                                       ssor_sinr_stat
);

  logic            [SMO_LAYER_CNT_W-1:0] stat_next_q;
  logic            [      SMO_LAYER_W:0] row_next_q;
  logic                                  stats_taken_q;
  logic                                  stat_free;
  logic                                  row_free;
  logic                                  stat_load;
  logic                                  row_load;
  logic            [    SMO_LAYER_W-1:0] stat_layer;
  logic            [    SMO_LAYER_W-1:0] row;
  logic                                  row_kept;
  smo_layer_stat_t                       stat;
  smo_minv_row_t                         minv;

  assign stat_layer = stat_next_q[SMO_LAYER_W-1:0];
  assign row = row_next_q[SMO_LAYER_W-1:0];
  assign stat_free = !ssor_sinr_stat_valid || ssor_sinr_stat_ready;
  assign row_free = !ssor_seq_minv_valid || ssor_seq_minv_ready;
  assign stat_load = stat_free && ctl_out_valid && stat_next_q < ctl_out_layers;
  assign row_load = row_free && ctl_out_valid && !row_next_q[SMO_LAYER_W] &&
      (row != 3'(SMO_LAYERS - 1) || stats_taken_q);
  assign out_ctl_done = ssor_seq_minv_valid && ssor_seq_minv_ready && ssor_seq_minv.last;

  // Next statistic
  always_comb begin
    stat = '0;
    stat.slot = ctl_out_slot;
    stat.prb = ctl_out_prb;
    stat.layer = stat_layer;
    stat.report_idx = ctl_out_layer_ctx[stat_layer].report_idx;
    stat.last = stat_next_q == ctl_out_layers - 1'b1;
    stat.erased = ctl_out_res[stat_layer].erased;
    if (!ctl_out_res[stat_layer].erased) begin
      stat.gain = ctl_out_res[stat_layer].gain;
      stat.inv_diag = ctl_out_res[stat_layer].inv_diag;
      stat.noise = ctl_out_res[stat_layer].noise;
      stat.sinr = ctl_out_res[stat_layer].sinr;
    end
  end

  // Next row, zero at and above the layer count and for an erased layer
  assign row_kept = SMO_LAYER_CNT_W'(row) < ctl_out_layers && !ctl_out_res[row].erased;

  always_comb begin
    minv = '0;
    minv.slot = ctl_out_slot;
    minv.prb = ctl_out_prb;
    minv.row = row;
    minv.last = row == 3'(SMO_LAYERS - 1);
    minv.exponent = ctl_out_em[row];
    minv.erased = SMO_LAYER_CNT_W'(row) < ctl_out_layers && ctl_out_res[row].erased;
    if (row_kept) begin
      minv.beta = ctl_out_layer_ctx[row].tp ? '0 : ctl_out_res[row].beta;
      for (int unsigned col = 0; col < SMO_LAYERS; col++) begin
        if (SMO_LAYER_CNT_W'(col) < ctl_out_layers) minv.value[col] = ctl_out_m[row][col];
      end
    end
  end

  // Output registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssor_sinr_stat_valid <= 1'b0;
      ssor_seq_minv_valid  <= 1'b0;
    end else begin
      if (stat_free) ssor_sinr_stat_valid <= stat_load;
      if (row_free) ssor_seq_minv_valid <= row_load;
    end
  end

  always_ff @(posedge clk) begin
    if (stat_load) ssor_sinr_stat <= stat;
    if (row_load) ssor_seq_minv <= minv;
  end

  // Progress through the PRB
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_next_q   <= '0;
      row_next_q    <= '0;
      stats_taken_q <= 1'b0;
    end else if (out_ctl_done) begin
      stat_next_q   <= '0;
      row_next_q    <= '0;
      stats_taken_q <= 1'b0;
    end else begin
      if (stat_load) stat_next_q <= stat_next_q + 1'b1;
      if (row_load) row_next_q <= row_next_q + 1'b1;
      if (ssor_sinr_stat_valid && ssor_sinr_stat_ready && ssor_sinr_stat.last)
        stats_taken_q <= 1'b1;
    end
  end

endmodule
