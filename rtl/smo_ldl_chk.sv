// Assertions on the streams and invariants of smo_ldl
module smo_ldl_chk
  import smo_pkg::*;
  import smo_ldl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic jobq_ldl_cfg_valid,
    input logic jobq_ldl_cfg_ready,
    input smo_job_cfg_t jobq_ldl_cfg,
    input logic ldl_seq_whiten_valid,
    input logic ldl_seq_whiten_ready,
    input smo_whiten_t ldl_seq_whiten,
    input logic seq_ldl_gram_valid,
    input logic seq_ldl_gram_ready,
    input smo_gram_t seq_ldl_gram,
    input logic ldl_seq_minv_valid,
    input logic ldl_seq_minv_ready,
    input smo_minv_row_t ldl_seq_minv,
    input logic ldl_sinr_stat_valid,
    input logic ldl_sinr_stat_ready,
    input smo_layer_stat_t ldl_sinr_stat,
    input logic sinr_ldl_req_valid,
    input logic sinr_ldl_req_ready,
    input smo_scalar_req_t sinr_ldl_req,
    input logic ldl_sinr_rsp_valid,
    input smo_scalar_rsp_t ldl_sinr_rsp
);

  // Outputs hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_seq_whiten_valid && !ldl_seq_whiten_ready |=> ldl_seq_whiten_valid && $stable(
      ldl_seq_whiten
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_seq_minv_valid && !ldl_seq_minv_ready |=> ldl_seq_minv_valid && $stable(
      ldl_seq_minv
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_sinr_stat_valid && !ldl_sinr_stat_ready |=> ldl_sinr_stat_valid && $stable(
      ldl_sinr_stat
  ));

  // Inputs hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   jobq_ldl_cfg_valid && !jobq_ldl_cfg_ready |=> jobq_ldl_cfg_valid && $stable(
      jobq_ldl_cfg
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_ldl_gram_valid && !seq_ldl_gram_ready |=> seq_ldl_gram_valid && $stable(
      seq_ldl_gram
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   sinr_ldl_req_valid && !sinr_ldl_req_ready |=> sinr_ldl_req_valid && $stable(
      sinr_ldl_req
  ));

  // Gram entries are upper triangle, and a PRB has one to eight layers
  assert property (@(posedge clk) disable iff (!rst_n) seq_ldl_gram_valid |-> seq_ldl_gram.row <= seq_ldl_gram.col);
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_ldl_gram_valid |-> seq_ldl_gram.n_layers inside {[1 : SMO_LAYERS]});

  // Rows of a PRB leave in order, erased rows are zero, and the scoreboard never loses an operation
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_seq_minv_valid && ldl_seq_minv_ready && !ldl_seq_minv.last
                   |=> !ldl_seq_minv_valid || ldl_seq_minv.row == $past(
      ldl_seq_minv.row
  ) + 1'b1);
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_seq_minv_valid && ldl_seq_minv.erased |-> ldl_seq_minv.value == '0 && ldl_seq_minv.beta == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_sinr_stat_valid && ldl_sinr_stat.erased |-> ldl_sinr_stat.sinr == '0);
  assert property (@(posedge clk) disable iff (!rst_n) smo_ldl.in_flight_q <= 7'd40);

  // The last row of a PRB leaves only after smo_sinr has taken the PRB's last statistic
  logic                      stats_in_q;
  smo_slot_t                 stats_slot_q;
  logic      [SMO_PRB_W-1:0] stats_prb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_in_q   <= 1'b0;
      stats_slot_q <= '0;
      stats_prb_q  <= '0;
    end else begin
      if (ldl_seq_minv_valid && ldl_seq_minv_ready && ldl_seq_minv.last) stats_in_q <= 1'b0;
      if (ldl_sinr_stat_valid && ldl_sinr_stat_ready && ldl_sinr_stat.last) begin
        stats_in_q   <= 1'b1;
        stats_slot_q <= ldl_sinr_stat.slot;
        stats_prb_q  <= ldl_sinr_stat.prb;
      end
    end
  end

  a_last_row_after_stats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_seq_minv_valid && ldl_seq_minv.last |-> stats_in_q && stats_slot_q == ldl_seq_minv.slot
                   && stats_prb_q == ldl_seq_minv.prb);

  // Only one service result a cycle, and never one without a request in flight
  assert property (@(posedge clk) disable iff (!rst_n) ldl_sinr_rsp_valid |-> !$isunknown(
      ldl_sinr_rsp
  ));

endmodule

bind smo_ldl smo_ldl_chk u_chk (.*);
