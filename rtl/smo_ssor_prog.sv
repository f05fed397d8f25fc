// Pass program of one SSOR PRB, indexed by the context's program counter
module smo_ssor_prog
  import smo_pkg::*;
  import smo_ssor_pkg::*;
(
    input  logic       [SSOR_PC_W-1:0] pc,
    output ssor_step_t                 step
);

  function automatic ssor_seg_t seg(input int unsigned count, input ssor_x_form_e x_form,
                                    input ssor_mat_t x_mat, input ssor_y_form_e y_form,
                                    input ssor_mat_t y_mat);
    return '{count: 4'(count), x_form: x_form, x_mat: x_mat, y_form: y_form, y_mat: y_mat};
  endfunction

  function automatic ssor_step_t pass(input ssor_seg_t first, input ssor_mat_t dst);
    ssor_step_t result;
    result = '0;
    result.kind = SSOR_STEP_PASS;
    result.seg[0] = first;
    result.dst = dst;
    result.shift_mode = SSOR_SHIFT_BLOCK;
    return result;
  endfunction

  always_comb begin
    step = '0;
    step.kind = SSOR_STEP_DONE;
    unique case (pc)
      6'd0: step = pass(seg(8, SSOR_X_IDENT, SSOR_MAT_A, SSOR_Y_MAT, SSOR_MAT_A), SSOR_MAT_P);
      6'd1: begin
        step = pass(seg(8, SSOR_X_MAT, SSOR_MAT_P, SSOR_Y_MAT, SSOR_MAT_G), SSOR_MAT_Q);
        step.capture_diag = 1'b1;
        step.capture = '0;
      end
      6'd2: begin
        step.kind   = SSOR_STEP_SCALAR;
        step.target = '0;
      end
      6'd3:
      step = pass(seg(8, SSOR_X_DIAG, 3'(SSOR_VEC_LAMBDA), SSOR_Y_MAT, SSOR_MAT_P), SSOR_MAT_R);
      default: ;
    endcase
  end

endmodule
