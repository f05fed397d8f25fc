// Assertions of smo_cmac, bound into every instance
module smo_cmac_chk
  import smo_pkg::*;
  import smo_cmac_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input smo_cmac_op_t  seq_cmac_op,
    input smo_cmac_res_t cmac_seq_res
);

  logic op_scale;
  logic op_load_last;
  logic op_accumulates;
  logic op_reads_reg;

  assign op_scale = seq_cmac_op.valid && seq_cmac_op.mode == SMO_CMAC_WSCALE;
  assign op_load_last = seq_cmac_op.valid && seq_cmac_op.mode == SMO_CMAC_WLOAD && seq_cmac_op.last;
  assign op_reads_reg = seq_cmac_op.valid && (seq_cmac_op.mode == SMO_CMAC_APPLY ||
      seq_cmac_op.mode == SMO_CMAC_WSCALE);
  assign op_accumulates = seq_cmac_op.valid && (seq_cmac_op.mode == SMO_CMAC_GRAM ||
      seq_cmac_op.mode == SMO_CMAC_WSIZE || seq_cmac_op.mode == SMO_CMAC_WLOAD);

  // A scale write and a load write land one stage apart, so they must not meet in one register
  a_no_write_clash :
  assert property (@(posedge clk) disable iff (!rst_n) op_scale |-> !($past(
      op_load_last
  ) && $past(
      seq_cmac_op.reg_sel
  ) == seq_cmac_op.reg_sel))
  else $error("smo_cmac: WSCALE one cycle after the last WLOAD of the same register");

  // An operation that reads a weight register comes after the register's last load write
  for (genvar k = 0; k < SMO_CMAC_REGS; k++) begin : g_load_age
    logic [2:0] age_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q <= '1;
      end else if (op_load_last && seq_cmac_op.reg_sel == k) begin
        age_q <= '0;
      end else if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end

    a_read_after_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        op_reads_reg && seq_cmac_op.reg_sel == k |-> 32'(age_q) + 1 >= SMO_CMAC_WLOAD_WR_LAT)
    else $error("smo_cmac: weight register %0d read before its load write landed", k);
  end

  // The readout chain and the accumulators share the CMAC accumulator
  a_no_shift_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cmac_op.gram_shift |-> !op_accumulates)
  else $error("smo_cmac: Gram readout shift beside an accumulating operation");

  a_mode_known :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cmac_op.valid |-> !$isunknown(
      seq_cmac_op.mode
  ))
  else $error("smo_cmac: operation with an unknown mode");

endmodule

bind smo_cmac smo_cmac_chk u_chk (.*);
