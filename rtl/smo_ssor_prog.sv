// Pass program of one SSOR PRB (doc/ssor.rst), indexed by the context's program counter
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
    step = control(SSOR_STEP_DONE, 6'd0);
    unique case (pc)
      // Unit diagonal
      6'd0: step = control(SSOR_STEP_SCALAR, 6'd0);
      6'd1: step = pass(mat(SSOR_MAT_AM), vec(SSOR_VEC_R), NONE, SSOR_MAT_Y);
      6'd2: begin
        step = pass(vec(SSOR_VEC_R), mat(SSOR_MAT_Y), NONE, SSOR_MAT_AH);
        step.sym = 1'b1;
      end
      6'd3: step = pass(OMEGA, mat(SSOR_MAT_AH), NONE, SSOR_MAT_AW);

      // Factor of Ah and T0
      6'd4:  step = pass(lower(SSOR_MAT_AH), lower(SSOR_MAT_AH), NONE, SSOR_MAT_N2);
      6'd5:  step = pass(mat(SSOR_MAT_N2), mat(SSOR_MAT_N2), NONE, SSOR_MAT_N4);
      6'd6:  step = add(EYE, neg(lower(SSOR_MAT_AH)), SSOR_MAT_T1);
      6'd7:  step = add(EYE, mat(SSOR_MAT_N2), SSOR_MAT_T2);
      6'd8:  step = pass(mat(SSOR_MAT_T1), mat(SSOR_MAT_T2), NONE, SSOR_MAT_F1);
      6'd9:  step = add(EYE, mat(SSOR_MAT_N4), SSOR_MAT_T2);
      6'd10: step = pass(mat(SSOR_MAT_F1), mat(SSOR_MAT_T2), NONE, SSOR_MAT_F1);
      6'd11: step = pass(herm(SSOR_MAT_F1), mat(SSOR_MAT_F1), NONE, SSOR_MAT_C);

      // Factor of Aw
      6'd12: step = pass(lower(SSOR_MAT_AW), lower(SSOR_MAT_AW), NONE, SSOR_MAT_N2);
      6'd13: step = pass(mat(SSOR_MAT_N2), mat(SSOR_MAT_N2), NONE, SSOR_MAT_N4);
      6'd14: step = add(EYE, neg(lower(SSOR_MAT_AW)), SSOR_MAT_T1);
      6'd15: step = add(EYE, mat(SSOR_MAT_N2), SSOR_MAT_T2);
      6'd16: step = pass(mat(SSOR_MAT_T1), mat(SSOR_MAT_T2), NONE, SSOR_MAT_F);
      6'd17: step = add(EYE, mat(SSOR_MAT_N4), SSOR_MAT_T2);
      6'd18: step = pass(mat(SSOR_MAT_F), mat(SSOR_MAT_T2), NONE, SSOR_MAT_F);

      // First sweep, where Aw X is Aw
      6'd19: step = add(OMEGA, neg(mat(SSOR_MAT_AW)), SSOR_MAT_RES);
      6'd20: step = pass(mat(SSOR_MAT_F), mat(SSOR_MAT_RES), EYE, SSOR_MAT_X);
      6'd21: step = residual(mat(SSOR_MAT_AW), mat(SSOR_MAT_X), OMEGA, SSOR_MAT_RES);
      6'd22: step = pass(herm(SSOR_MAT_F), mat(SSOR_MAT_RES), mat(SSOR_MAT_X), SSOR_MAT_X);
      6'd23: step = control(SSOR_STEP_JUMP, 6'd24);

      // Further sweeps: the jump enters this run of three sweeps at the first one the job needs
      6'd24, 6'd28, 6'd32: step = residual(mat(SSOR_MAT_AW), mat(SSOR_MAT_X), OMEGA, SSOR_MAT_RES);
      6'd25, 6'd29, 6'd33:
      step = pass(mat(SSOR_MAT_F), mat(SSOR_MAT_RES), mat(SSOR_MAT_X), SSOR_MAT_X);
      6'd26, 6'd30, 6'd34: step = residual(mat(SSOR_MAT_AW), mat(SSOR_MAT_X), OMEGA, SSOR_MAT_RES);
      6'd27, 6'd31, 6'd35:
      step = pass(herm(SSOR_MAT_F), mat(SSOR_MAT_RES), mat(SSOR_MAT_X), SSOR_MAT_X);

      // Six squarings of the fixed operator, then the correction of T
      6'd36, 6'd38, 6'd40, 6'd42, 6'd44, 6'd46:
      step = residual(mat(SSOR_MAT_AH), mat(SSOR_MAT_C), EYE, SSOR_MAT_RES);
      6'd37, 6'd39, 6'd41, 6'd43, 6'd45, 6'd47:
      step = pass(mat(SSOR_MAT_C), mat(SSOR_MAT_RES), mat(SSOR_MAT_C), SSOR_MAT_C);
      6'd48: step = residual(mat(SSOR_MAT_AH), mat(SSOR_MAT_X), EYE, SSOR_MAT_RES);
      6'd49: step = pass(mat(SSOR_MAT_C), mat(SSOR_MAT_RES), mat(SSOR_MAT_X), SSOR_MAT_P);

      // Gain, noise and interference
      6'd50: step = add(herm(SSOR_MAT_Y), neg(vec(SSOR_VEC_G)), SSOR_MAT_RG);
      6'd51: begin
        step = pass(mat(SSOR_MAT_P), mat(SSOR_MAT_RG), NONE, SSOR_MAT_Z);
        step.row_norm = 1'b1;
        step.capture = SSOR_CAP_Z;
      end
      6'd52: step = pass(mat(SSOR_MAT_P), vec(SSOR_VEC_R), NONE, SSOR_MAT_PR);
      6'd53: begin
        step = add(mat(SSOR_MAT_Z), mat(SSOR_MAT_PR), SSOR_MAT_V);
        step.term0.mask = SSOR_MASK_OFFDIAG;
        step.adjust = SSOR_ADJ_COLSHIFT;
        step.row_norm = 1'b1;
      end
      6'd54: begin
        step = pass(mat(SSOR_MAT_Z), herm(SSOR_MAT_V), NONE, SSOR_MAT_VS);
        step.capture = SSOR_CAP_V;
      end

      // Scalars, then the rows of M
      6'd55:   step = control(SSOR_STEP_SCALAR, 6'd3);
      6'd56: begin
        step = pass(vec(SSOR_VEC_C), mat(SSOR_MAT_PR), NONE, SSOR_MAT_M);
        step.adjust = SSOR_ADJ_MOUT;
      end
      default: ;
    endcase
  end

endmodule
