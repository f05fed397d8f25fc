// Front end of the reciprocal unit: the floor and reliability test of a pivot, or the clamp and cap of a gain.
// A precoding PRB floors at alpha, clamps at recip(alpha) and has no gain cap.
module smo_ldl_clamp
  import smo_ldl_pkg::*;
(
    input ldl_pre_e recip_pre_q,
    input logic [31:0] recip_src_q,
    input logic [31:0] recip_aux_q,
    input logic prb_precode_q,
    input logic [31:0] prb_floor_q,
    input logic [31:0] prb_ceiling_q,
    output logic [31:0] recip_operand,
    output logic recip_unreliable,
    output logic recip_overgain
);

  always_comb begin
    logic [8:0] scaled_exp;
    recip_operand = recip_src_q;
    recip_unreliable = 1'b0;
    recip_overgain = 1'b0;
    unique case (recip_pre_q)
      LDL_PRE_FLOOR: begin
        if (ldl_fp_less(recip_src_q, prb_floor_q)) recip_operand = prb_floor_q;
        scaled_exp = {1'b0, recip_src_q[30:23]} + 9'd12;
        recip_unreliable = recip_src_q[31] || (recip_src_q[30:23] == 8'd0) ||
            ({scaled_exp, recip_src_q[22:0]} < {1'b0, recip_aux_q[30:0]});
      end
      LDL_PRE_CLAMP: begin
        scaled_exp = {1'b0, recip_aux_q[30:23]} + 9'd12;
        recip_overgain = !prb_precode_q && !recip_src_q[31] &&
            ({1'b0, recip_src_q[30:0]} > {scaled_exp, recip_aux_q[22:0]});
        if (ldl_fp_less(recip_src_q, recip_aux_q)) recip_operand = recip_aux_q;
        if (ldl_fp_less(prb_ceiling_q, recip_operand)) recip_operand = prb_ceiling_q;
      end
      default: ;
    endcase
  end

endmodule
