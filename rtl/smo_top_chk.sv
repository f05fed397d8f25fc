// Handshake assertions on the links between the units of smo_top
module smo_top_chk
  import smo_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       idft_seq_op_valid,
    input logic                       seq_idft_op_ready,
    input smo_cmac_pkg::smo_cmac_op_t idft_seq_op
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

endmodule

bind smo_top smo_top_chk u_chk (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .idft_seq_op_valid(idft_seq_op_valid),
    .seq_idft_op_ready(seq_idft_op_ready),
    .idft_seq_op      (idft_seq_op)
);
