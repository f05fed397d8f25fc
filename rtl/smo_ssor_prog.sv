// Pass program of one SSOR PRB (doc/ssor.rst), indexed by a chain's program counter. Chain 0 starts at 0 and
// forks chain 1 once Ah is in. The two chains share the matrix store and write disjoint slots until chain 0
// joins chain 1 before the correction.
module smo_ssor_prog
  import smo_pkg::*;
  import smo_ssor_pkg::*;
(
    input  logic       [SSOR_PC_W-1:0] pc,
    output ssor_step_t                 step
);

  localparam ssor_src_t NONE = '{
      kind: SSOR_SRC_NONE,
      id: '0,
      herm: 1'b0,
      mask: SSOR_MASK_ALL,
      negate: 1'b0
  };
  localparam ssor_src_t EYE = '{
      kind: SSOR_SRC_EYE,
      id: '0,
      herm: 1'b0,
      mask: SSOR_MASK_ALL,
      negate: 1'b0
  };
  localparam ssor_src_t OMEGA = '{
      kind: SSOR_SRC_OMEGA,
      id: '0,
      herm: 1'b0,
      mask: SSOR_MASK_ALL,
      negate: 1'b0
  };

  function automatic ssor_src_t mat(input ssor_mat_t id);
    return '{kind: SSOR_SRC_MAT, id: id, herm: 1'b0, mask: SSOR_MASK_ALL, negate: 1'b0};
  endfunction

  function automatic ssor_src_t herm(input ssor_mat_t id);
    return '{kind: SSOR_SRC_MAT, id: id, herm: 1'b1, mask: SSOR_MASK_ALL, negate: 1'b0};
  endfunction

  function automatic ssor_src_t lower(input ssor_mat_t id);
    return '{kind: SSOR_SRC_MAT, id: id, herm: 1'b0, mask: SSOR_MASK_LOWER, negate: 1'b0};
  endfunction

  function automatic ssor_src_t vec(input ssor_mat_t id);
    return '{kind: SSOR_SRC_VEC, id: id, herm: 1'b0, mask: SSOR_MASK_ALL, negate: 1'b0};
  endfunction

  function automatic ssor_src_t neg(input ssor_src_t source);
    ssor_src_t result;
    result = source;
    result.negate = 1'b1;
    return result;
  endfunction

  function automatic ssor_step_t pass(input ssor_src_t x, input ssor_src_t y, input ssor_src_t term,
                                      input ssor_mat_t dst);
    ssor_step_t result;
    result = '0;
    result.kind = SSOR_STEP_PASS;
    result.x = x;
    result.y = y;
    result.term0 = NONE;
    result.term1 = term;
    result.dst = dst;
    return result;
  endfunction

  // dst = nrm(term - X Y)
  function automatic ssor_step_t residual(input ssor_src_t x, input ssor_src_t y,
                                          input ssor_src_t term, input ssor_mat_t dst);
    ssor_step_t result;
    result = pass(x, y, term, dst);
    result.prod_negate = 1'b1;
    return result;
  endfunction

  function automatic ssor_step_t add(input ssor_src_t first, input ssor_src_t second,
                                     input ssor_mat_t dst);
    ssor_step_t result;
    result = '0;
    result.kind = SSOR_STEP_ADD;
    result.x = NONE;
    result.y = NONE;
    result.term0 = first;
    result.term1 = second;
    result.dst = dst;
    return result;
  endfunction

  function automatic ssor_step_t control(input ssor_step_e kind,
                                         input logic [SSOR_PC_W-1:0] target);
    ssor_step_t result;
    result = '0;
    result.kind = kind;
    result.target = target;
    return result;
  endfunction

  always_comb begin
    step = control(SSOR_STEP_DONE, 7'd0);
    unique case (pc)
      // Unit diagonal, and the operand of the Z pass while Y is at hand
      7'd0: step = control(SSOR_STEP_SCALAR, 7'd0);
      7'd1: step = pass(mat(SSOR_MAT_AM), vec(SSOR_VEC_R), NONE, SSOR_MAT_Y);
      7'd2: begin
        step = pass(vec(SSOR_VEC_R), mat(SSOR_MAT_Y), NONE, SSOR_MAT_AH);
        step.sym = 1'b1;
      end
      7'd3: step = control(SSOR_STEP_FORK, 7'd40);
      7'd4: step = add(herm(SSOR_MAT_Y), neg(vec(SSOR_VEC_G)), SSOR_MAT_RG);

      // Factor of Ah and T0
      7'd5:  step = pass(lower(SSOR_MAT_AH), lower(SSOR_MAT_AH), NONE, SSOR_MAT_N2B);
      7'd6:  step = pass(mat(SSOR_MAT_N2B), mat(SSOR_MAT_N2B), NONE, SSOR_MAT_N4B);
      7'd7:  step = add(EYE, neg(lower(SSOR_MAT_AH)), SSOR_MAT_T1B);
      7'd8:  step = add(EYE, mat(SSOR_MAT_N2B), SSOR_MAT_T2B);
      7'd9:  step = pass(mat(SSOR_MAT_T1B), mat(SSOR_MAT_T2B), NONE, SSOR_MAT_F1);
      7'd10: step = add(EYE, mat(SSOR_MAT_N4B), SSOR_MAT_T4B);
      7'd11: step = pass(mat(SSOR_MAT_F1), mat(SSOR_MAT_T4B), NONE, SSOR_MAT_F1);
      7'd12: step = pass(herm(SSOR_MAT_F1), mat(SSOR_MAT_F1), NONE, SSOR_MAT_C);

      // Six squarings of the fixed operator
      7'd13, 7'd15, 7'd17, 7'd19, 7'd21, 7'd23:
      step = residual(mat(SSOR_MAT_AH), mat(SSOR_MAT_C), EYE, SSOR_MAT_RESB);
      7'd14, 7'd16, 7'd18, 7'd20, 7'd22, 7'd24:
      step = pass(mat(SSOR_MAT_C), mat(SSOR_MAT_RESB), mat(SSOR_MAT_C), SSOR_MAT_C);

      // Correction of T once the sweeps are done
      7'd25: step = control(SSOR_STEP_JOIN, 7'd0);
      7'd26: step = residual(mat(SSOR_MAT_AH), mat(SSOR_MAT_X), EYE, SSOR_MAT_RESB);
      7'd27: step = pass(mat(SSOR_MAT_C), mat(SSOR_MAT_RESB), mat(SSOR_MAT_X), SSOR_MAT_P);

      // Gain, noise and interference
      7'd28: begin
        step = pass(mat(SSOR_MAT_P), mat(SSOR_MAT_RG), NONE, SSOR_MAT_Z);
        step.row_norm = 1'b1;
        step.capture = SSOR_CAP_Z;
      end
      7'd29: step = pass(mat(SSOR_MAT_P), vec(SSOR_VEC_R), NONE, SSOR_MAT_PR);
      7'd30: begin
        step = add(mat(SSOR_MAT_Z), mat(SSOR_MAT_PR), SSOR_MAT_V);
        step.term0.mask = SSOR_MASK_OFFDIAG;
        step.adjust = SSOR_ADJ_COLSHIFT;
        step.row_norm = 1'b1;
      end
      7'd31: begin
        step = pass(mat(SSOR_MAT_Z), herm(SSOR_MAT_V), NONE, SSOR_MAT_VS);
        step.capture = SSOR_CAP_V;
      end

      // Scalars, then the rows of M
      7'd32: step = control(SSOR_STEP_SCALAR, 7'd3);
      7'd33: begin
        step = pass(vec(SSOR_VEC_C), mat(SSOR_MAT_PR), NONE, SSOR_MAT_M);
        step.adjust = SSOR_ADJ_MOUT;
        step.row_norm = 1'b1;
      end
      7'd34: step = control(SSOR_STEP_DONE, 7'd0);

      // Chain 1: Aw and the factor of Aw
      7'd40: step = pass(OMEGA, mat(SSOR_MAT_AH), NONE, SSOR_MAT_AW);
      7'd41: step = pass(lower(SSOR_MAT_AW), lower(SSOR_MAT_AW), NONE, SSOR_MAT_N2A);
      7'd42: step = pass(mat(SSOR_MAT_N2A), mat(SSOR_MAT_N2A), NONE, SSOR_MAT_N4A);
      7'd43: step = add(EYE, neg(lower(SSOR_MAT_AW)), SSOR_MAT_T1A);
      7'd44: step = add(EYE, mat(SSOR_MAT_N2A), SSOR_MAT_T2A);
      7'd45: step = pass(mat(SSOR_MAT_T1A), mat(SSOR_MAT_T2A), NONE, SSOR_MAT_F);
      7'd46: step = add(EYE, mat(SSOR_MAT_N4A), SSOR_MAT_T4A);
      7'd47: step = pass(mat(SSOR_MAT_F), mat(SSOR_MAT_T4A), NONE, SSOR_MAT_F);

      // First sweep, where Aw X is Aw
      7'd48: step = add(OMEGA, neg(mat(SSOR_MAT_AW)), SSOR_MAT_RESA);
      7'd49: step = pass(mat(SSOR_MAT_F), mat(SSOR_MAT_RESA), EYE, SSOR_MAT_X);
      7'd50: step = residual(mat(SSOR_MAT_AW), mat(SSOR_MAT_X), OMEGA, SSOR_MAT_RESA);
      7'd51: step = pass(herm(SSOR_MAT_F), mat(SSOR_MAT_RESA), mat(SSOR_MAT_X), SSOR_MAT_X);
      7'd52: step = control(SSOR_STEP_JUMP, 7'd53);

      // Further sweeps: the jump enters this run of three sweeps at the first one the job needs
      7'd53, 7'd57, 7'd61: step = residual(mat(SSOR_MAT_AW), mat(SSOR_MAT_X), OMEGA, SSOR_MAT_RESA);
      7'd54, 7'd58, 7'd62:
      step = pass(mat(SSOR_MAT_F), mat(SSOR_MAT_RESA), mat(SSOR_MAT_X), SSOR_MAT_X);
      7'd55, 7'd59, 7'd63: step = residual(mat(SSOR_MAT_AW), mat(SSOR_MAT_X), OMEGA, SSOR_MAT_RESA);
      7'd56, 7'd60, 7'd64:
      step = pass(herm(SSOR_MAT_F), mat(SSOR_MAT_RESA), mat(SSOR_MAT_X), SSOR_MAT_X);
      7'd65: step = control(SSOR_STEP_DONE, 7'd0);
      default: ;
    endcase
  end

endmodule
