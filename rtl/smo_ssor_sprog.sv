// Scalar program of one SSOR PRB (doc/ssor.rst): each entry runs for every layer of the PRB. Entry 0 starts the
// unit-diagonal scalars and entry 3 the per-layer scalars after the V pass. EARLY and LATE end a run. BETA
// turns the binary32 beta into its integer in place, one layer a cycle, so that the output reads a register.
module smo_ssor_sprog
  import smo_pkg::*;
  import smo_ssor_pkg::*;
(
    input  logic         [SSOR_SPC_W-1:0] pc,
    output ssor_sinstr_t                  instr
);

  localparam ssor_operand_t NOTHING = '{kind: SSOR_OPD_ONE, index: '0};

  function automatic ssor_operand_t reg_of(input logic [SSOR_SREG_W-1:0] index);
    return '{kind: SSOR_OPD_REG, index: index};
  endfunction

  // Lambda capped at the modulation's limit, read from its register once the product is back
  localparam ssor_operand_t LAMBDA = '{kind: SSOR_OPD_LAMBDA, index: SSOR_SR_LAM};

  function automatic ssor_operand_t opd(input ssor_opd_e kind);
    return '{kind: kind, index: '0};
  endfunction

  function automatic ssor_sinstr_t op(input ssor_sop_e code, input logic live,
                                      input ssor_operand_t a, input ssor_operand_t b,
                                      input logic [SSOR_SREG_W-1:0] dst);
    return '{op: code, live: live, a: a, b: b, dst: dst};
  endfunction

  always_comb begin
    unique case (pc)
      // Unit diagonal: y = rsqrt(fp(Am_ii)), then r and the vectors
      5'd0: instr = op(SSOR_SOP_RSQRT, 1'b0, opd(SSOR_OPD_AMDG), NOTHING, SSOR_SR_Y);
      5'd1: instr = op(SSOR_SOP_EARLY, 1'b0, NOTHING, NOTHING, '0);

      // Gain and noise
      5'd3: instr = op(SSOR_SOP_MUL, 1'b0, opd(SSOR_OPD_RF), opd(SSOR_OPD_RF), SSOR_SR_Q);
      5'd4: instr = op(SSOR_SOP_MUL, 1'b0, opd(SSOR_OPD_RF), opd(SSOR_OPD_CAPZ), SSOR_SR_TG);
      5'd5: instr = op(SSOR_SOP_MUL, 1'b0, reg_of(SSOR_SR_Q), opd(SSOR_OPD_CAPV), SSOR_SR_TV);
      5'd6: instr = op(SSOR_SOP_GAIN, 1'b0, reg_of(SSOR_SR_TG), reg_of(SSOR_SR_TV), '0);

      // Per-layer scalars of the layers that are kept
      5'd7: instr = op(SSOR_SOP_RECIP, 1'b1, reg_of(SSOR_SR_V), NOTHING, SSOR_SR_RV);
      5'd8: instr = op(SSOR_SOP_MUL, 1'b1, opd(SSOR_OPD_CQ), opd(SSOR_OPD_SCALE), SSOR_SR_K);
      5'd9: instr = op(SSOR_SOP_MUL, 1'b1, reg_of(SSOR_SR_G), reg_of(SSOR_SR_RV), SSOR_SR_GR);
      5'd10: instr = op(SSOR_SOP_MUL, 1'b1, reg_of(SSOR_SR_K), reg_of(SSOR_SR_GR), SSOR_SR_LAM);
      5'd11: instr = op(SSOR_SOP_MUL, 1'b1, reg_of(SSOR_SR_G), reg_of(SSOR_SR_GR), SSOR_SR_SINR);
      5'd12: instr = op(SSOR_SOP_RECIP, 1'b1, reg_of(SSOR_SR_GR), NOTHING, SSOR_SR_IA);
      5'd13: instr = op(SSOR_SOP_MUL, 1'b1, LAMBDA, reg_of(SSOR_SR_G), SSOR_SR_T3);
      5'd14: instr = op(SSOR_SOP_MUL, 1'b1, LAMBDA, opd(SSOR_OPD_RF), SSOR_SR_C);
      5'd15: instr = op(SSOR_SOP_MUL, 1'b1, reg_of(SSOR_SR_T3), opd(SSOR_OPD_EQ), SSOR_SR_T4);
      5'd16: instr = op(SSOR_SOP_BETA, 1'b1, reg_of(SSOR_SR_T4), NOTHING, SSOR_SR_T4);
      5'd17: instr = op(SSOR_SOP_LATE, 1'b0, NOTHING, NOTHING, '0);
      default: instr = op(SSOR_SOP_LATE, 1'b0, NOTHING, NOTHING, '0);
    endcase
  end

endmodule
