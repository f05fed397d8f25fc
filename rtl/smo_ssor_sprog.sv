// Scalar program of one SSOR PRB: each entry runs once for every layer
module smo_ssor_sprog
  import smo_pkg::*;
  import smo_ssor_pkg::*;
(
    input  logic         [SSOR_SPC_W-1:0] pc,
    output ssor_sinstr_t                  instr
);

  function automatic ssor_sinstr_t op(input ssor_sop_e code, input ssor_src_e a_kind,
                                      input int unsigned a_index, input ssor_src_e b_kind,
                                      input int unsigned b_index, input int unsigned dst);
    return
    '{
        op: code,
        a: '{kind: a_kind, index: SSOR_SREG_W'(a_index)},
        b: '{kind: b_kind, index: SSOR_SREG_W'(b_index)},
        dst: SSOR_SREG_W'(dst)
    }
    ;
  endfunction

  always_comb begin
    unique case (pc)
      5'd0: instr = op(SSOR_SOP_MUL, SSOR_SRC_CAP, 0, SSOR_SRC_ONE, 0, SSOR_SREG_GAIN);
      5'd1:
      instr = op(SSOR_SOP_RECIP, SSOR_SRC_REG, SSOR_SREG_GAIN, SSOR_SRC_ONE, 0, SSOR_SREG_INV);
      5'd2:
      instr = op(SSOR_SOP_ADD, SSOR_SRC_REG, SSOR_SREG_GAIN, SSOR_SRC_NEG1, 0, SSOR_SREG_SINR);
      5'd3: instr = op(SSOR_SOP_MUL, SSOR_SRC_CQ, 0, SSOR_SRC_SCALE, 0, SSOR_SREG_LAMBDA);
      5'd4:
      instr = op(SSOR_SOP_MUL, SSOR_SRC_REG, SSOR_SREG_LAMBDA, SSOR_SRC_EQ, 0, SSOR_SREG_BETA);
      default: instr = op(SSOR_SOP_DONE, SSOR_SRC_REG, 0, SSOR_SRC_REG, 0, 0);
    endcase
  end

endmodule
