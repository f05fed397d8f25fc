// Handshake assertions on the links between the units of smo_top
module smo_top_chk
  import smo_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       idft_seq_op_valid,
    input logic                                       seq_idft_op_ready,
    input smo_cmac_pkg::smo_cmac_op_t                 idft_seq_op,
    input logic                                       seq_idft_go_valid,
    input logic                                       idft_seq_go_ready,
    input smo_tp_go_t                                 seq_idft_go,
    input logic                       [SMO_SLOTS-1:0] idft_job_tag,
    input logic                       [SMO_SLOTS-1:0] sinr_job_tag
);

  // Phase-2 array operations
  // Every other link has its hold assertion in the checker of the unit that drives it. smo_idft offers an
  // operation only under the array grant, so we state the hold rule here as well, apart from that grant rule.
  a_idft_op_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_seq_op_valid && !seq_idft_op_ready |=> idft_seq_op_valid && $stable(
      idft_seq_op
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_top: phase-2 array operation dropped or changed before smo_seq took it");
  end

  // TP scalar job tags
  // smo_sinr_tp flips a slot's tag when it takes a configuration with TP records, and smo_idft flips its own at
  // the go of the same job, which comes later and before the slot can take its next job. The two must agree
  // after every go, or the slot's later scalars would all wait or all be dropped.
  logic go_take;
  assign go_take = seq_idft_go_valid && idft_seq_go_ready;

  a_tp_tags_agree :
  assert property (@(posedge clk) disable iff (!rst_n) go_take |=> idft_job_tag[$past(
      seq_idft_go.slot
  )] == sinr_job_tag[$past(
      seq_idft_go.slot
  )])
  else begin
    smo_chk_pkg::failed();
    $error("smo_top: smo_idft and smo_sinr_tp disagree on the job tag of the slot after a go");
  end

endmodule

bind smo_top smo_top_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .idft_seq_op_valid(idft_seq_op_valid),
    .seq_idft_op_ready(seq_idft_op_ready),
    .idft_seq_op      (idft_seq_op),
    .seq_idft_go_valid(seq_idft_go_valid),
    .idft_seq_go_ready(idft_seq_go_ready),
    .seq_idft_go      (seq_idft_go),
    .idft_job_tag     (u_idft.job_tag_q),
    .sinr_job_tag     (u_sinr.u_tp.job_tag_q)
);
