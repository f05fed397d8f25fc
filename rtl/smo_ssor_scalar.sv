// Per-layer binary32 scalars of one SSOR PRB at a time. A short program runs each of its operations for every
// layer of the PRB: multiplies, reciprocals and square-root reciprocals go to the scalar service of smo_ldl,
// and the scalings by powers of two, the erase test and the conversions to integers are done here. A layer's
// operation waits on a scoreboard bit per layer and register, so the layers overlap in the service's pipeline.
// Requests carry the index of a table entry that holds the layer and register the result belongs to.
module smo_ssor_scalar
  import smo_pkg::*;
  import smo_ssor_pkg::*;
(
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    // PRB to work on, with the values the program reads
    input  logic                                                          ctl_scalar_start,
    input  logic                         [SSOR_SPC_W-1:0]                 ctl_scalar_pc,
    input  ssor_prb_t                                                     ctl_scalar_prb,
    input  smo_layer_ctx_t               [SMO_LAYERS-1:0]                 ctl_scalar_layer_ctx,
    input  logic                         [          15:0]                 ctl_scalar_llr_scale,
    input  ssor_row16_t                                                   ctl_scalar_am_diag,
    input  ssor_row16_t                                                   ctl_scalar_r,
    input  smo_fp32_t                    [           1:0][SMO_LAYERS-1:0] ctl_scalar_cap,
    input  ssor_exps_t                   [           1:0]                 ctl_scalar_cap_exp,
    output logic                                                          scalar_ctl_busy,
    // results: the vectors at the end of the first run, the layer results and Cd at the end of the second
    output logic                                                          scalar_ctl_early,
    output logic                                                          scalar_ctl_late,
    output ssor_row16_t                                                   scalar_ctl_vec,
    output ssor_exps_t                                                    scalar_ctl_vec_exp,
    output ssor_exps_t                                                    scalar_ctl_gvec_exp,
    output ssor_layer_res_t              [SMO_LAYERS-1:0]                 scalar_ctl_res,
    // scalar service
    output logic                                                          ssor_ldl_req_valid,
    input  logic                                                          ssor_ldl_req_ready,
    output smo_ldl_pkg::smo_scalar_req_t                                  ssor_ldl_req,
    input  logic                                                          ldl_ssor_rsp_valid,
    input  smo_ldl_pkg::smo_scalar_rsp_t                                  ldl_ssor_rsp
);

  import smo_ldl_pkg::*;

  localparam smo_fp32_t FP_ONE = 32'h3F80_0000;
  localparam smo_fp32_t GAIN_FLOOR = 32'h3A80_0000;
  localparam int unsigned TAGS = 16;

  typedef enum logic [1:0] {
    SC_IDLE = 2'd0,
    SC_PREP = 2'd1,
    SC_RUN  = 2'd2
  } sc_state_e;

  typedef struct packed {
    logic [SMO_LAYER_W-1:0] layer;
    logic [SSOR_SREG_W-1:0] dst;
  } pending_t;

  sc_state_e                                          state_q;
  logic         [     SSOR_SPC_W-1:0]                 pc_q;
  logic         [SMO_LAYER_CNT_W-1:0]                 layer_q;
  logic         [                4:0]                 pending_q;
  logic         [                3:0]                 tag_q;
  pending_t     [           TAGS-1:0]                 table_q;
  smo_fp32_t    [     SMO_LAYERS-1:0][SSOR_SREGS-1:0] sreg_q;
  logic         [     SMO_LAYERS-1:0]                 erased_q;
  ssor_sinstr_t                                       instr;
  logic                                               remote;
  logic                                               finish;
  logic                                               layers_done;
  logic                                               skip;
  logic                                               can_issue;
  logic                                               issue;
  logic                                               req_free;
  smo_fp32_t                                          operand_a;
  smo_fp32_t                                          operand_b;
  logic         [    SMO_LAYER_W-1:0]                 layer;
  pending_t                                           rsp_entry;
  logic         [     SMO_LAYERS-1:0][SSOR_SREGS-1:0] busy_q;

  function automatic smo_fp32_t fetch(
      input ssor_operand_t operand, input logic [SMO_LAYER_W-1:0] lane,
      input smo_fp32_t [SMO_LAYERS-1:0][SSOR_SREGS-1:0] regs,
      input smo_fp32_t [SMO_LAYERS-1:0] am_diag, input smo_fp32_t [SMO_LAYERS-1:0] r,
      input smo_fp32_t [1:0][SMO_LAYERS-1:0] caps, input smo_layer_ctx_t [SMO_LAYERS-1:0] ctx,
      input smo_fp32_t llr_scale, input smo_fp32_t lambda);
    unique case (operand.kind)
      SSOR_OPD_REG: return regs[lane][operand.index];
      SSOR_OPD_AMDG: return am_diag[lane];
      SSOR_OPD_RF: return r[lane];
      SSOR_OPD_CAPZ: return caps[0][lane];
      SSOR_OPD_CAPV: return caps[1][lane];
      SSOR_OPD_CQ: return ssor_cq(ctx[lane].mod);
      SSOR_OPD_EQ: return ssor_eq(ctx[lane].mod);
      SSOR_OPD_SCALE: return llr_scale;
      SSOR_OPD_LAMBDA: return lambda;
      default: return FP_ONE;
    endcase
  endfunction

  // Operands converted once a run, in the cycle after the start, when the context's values are selected
  smo_fp32_t [SMO_LAYERS-1:0] am_fp_q;
  smo_fp32_t [SMO_LAYERS-1:0] rf_fp_q;
  smo_fp32_t                  scale_fp_q;

  always_ff @(posedge clk) begin
    if (state_q == SC_PREP) begin
      for (int unsigned l = 0; l < SMO_LAYERS; l++) begin
        am_fp_q[l] <= ssor_int_to_fp(SMO_ACC_W'(ctl_scalar_am_diag[l].re));
        rf_fp_q[l] <= ssor_int_to_fp(SMO_ACC_W'(ctl_scalar_r[l].re));
      end
      scale_fp_q <= ssor_scale2(ssor_int_to_fp(SMO_ACC_W'(ctl_scalar_llr_scale)), -ssor_exp_t'(8));
    end
  end

  // Program
  smo_ssor_sprog u_sprog (
      .pc   (pc_q),
      .instr(instr)
  );

  assign layer = layer_q[SMO_LAYER_W-1:0];

  // Lambda's register keeps the service's product, and the cap is applied where lambda is read, by the
  // products of beta and c. Both values are non-negative, so the bit patterns compare as integers.
  // A transform-precoded layer reads the fixed scale instead. An erased layer skips both products, so the
  // scale needs no erasure test here.
  smo_fp32_t lambda_product;
  smo_fp32_t lambda_limit;
  smo_fp32_t lambda_capped;

  assign lambda_product = sreg_q[layer][SSOR_SR_LAM];
  assign lambda_limit = ssor_lambda_limit(ctl_scalar_layer_ctx[layer].mod);
  assign lambda_capped = ctl_scalar_layer_ctx[layer].tp ? SSOR_TP_SCALE :
      lambda_product > lambda_limit ? lambda_limit : lambda_product;

  assign remote = instr.op inside {SSOR_SOP_MUL, SSOR_SOP_ADD, SSOR_SOP_RECIP, SSOR_SOP_RSQRT};
  assign finish = instr.op inside {SSOR_SOP_EARLY, SSOR_SOP_LATE};
  assign layers_done = layer_q == ctl_scalar_prb.layers;
  assign skip = instr.live && erased_q[layer];
  assign operand_a = fetch(
      instr.a,
      layer,
      sreg_q,
      am_fp_q,
      rf_fp_q,
      ctl_scalar_cap,
      ctl_scalar_layer_ctx,
      scale_fp_q,
      lambda_capped
  );
  assign operand_b = fetch(
      instr.b,
      layer,
      sreg_q,
      am_fp_q,
      rf_fp_q,
      ctl_scalar_cap,
      ctl_scalar_layer_ctx,
      scale_fp_q,
      lambda_capped
  );

  // Issue: one layer a cycle, remote operations when the request register and a tag are free
  assign req_free = !ssor_ldl_req_valid || ssor_ldl_req_ready;
  assign can_issue = state_q == SC_RUN && !finish && !layers_done &&
      !(instr.a.kind inside {SSOR_OPD_REG, SSOR_OPD_LAMBDA} && busy_q[layer][instr.a.index]) &&
      !(instr.b.kind inside {SSOR_OPD_REG, SSOR_OPD_LAMBDA} && busy_q[layer][instr.b.index]);
  assign issue = can_issue && (skip || !remote || (req_free && pending_q < 5'(TAGS)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssor_ldl_req_valid <= 1'b0;
    end else if (issue && remote && !skip) begin
      ssor_ldl_req_valid <= 1'b1;
    end else if (ssor_ldl_req_ready) begin
      ssor_ldl_req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && remote && !skip) begin
      ssor_ldl_req.op  <= instr.op[2:0];
      ssor_ldl_req.tag <= tag_q;
      ssor_ldl_req.a   <= operand_a;
      ssor_ldl_req.b   <= operand_b;
      table_q[tag_q]   <= '{layer: layer, dst: instr.dst};
    end
  end

  // Sequence
  assign rsp_entry = table_q[ldl_ssor_rsp.tag];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= SC_IDLE;
      pc_q      <= '0;
      layer_q   <= '0;
      pending_q <= '0;
      tag_q     <= '0;
    end else begin
      pending_q <= pending_q + 5'(issue && remote && !skip) - 5'(ldl_ssor_rsp_valid);
      if (issue && remote && !skip) tag_q <= tag_q + 4'd1;
      unique case (state_q)
        SC_IDLE: begin
          if (ctl_scalar_start) begin
            state_q <= SC_PREP;
            pc_q    <= ctl_scalar_pc;
            layer_q <= '0;
          end
        end
        SC_PREP: state_q <= SC_RUN;
        default: begin
          if (issue) begin
            layer_q <= layer_q + 1'b1;
          end else if (finish && pending_q == '0 && !ssor_ldl_req_valid) begin
            state_q <= SC_IDLE;
          end else if (layers_done) begin
            pc_q    <= pc_q + 1'b1;
            layer_q <= '0;
          end
        end
      endcase
    end
  end

  assign scalar_ctl_busy = state_q != SC_IDLE;
  assign scalar_ctl_early = state_q == SC_RUN && instr.op == SSOR_SOP_EARLY && pending_q == '0 &&
      !ssor_ldl_req_valid;
  assign scalar_ctl_late = state_q == SC_RUN && instr.op == SSOR_SOP_LATE && pending_q == '0 &&
      !ssor_ldl_req_valid;

  // Gain and noise of a layer, and its erase test
  smo_fp32_t gain;
  smo_fp32_t noise;
  ssor_exp_t gain_shift;
  ssor_exp_t noise_shift;

  assign gain_shift = -ssor_exp_t'(21) - ctl_scalar_cap_exp[0][layer];
  assign noise_shift = ssor_exp_t'(2 * ctl_scalar_prb.exponent) - ssor_exp_t'(42) -
      ssor_exp_t'(2 * $signed(
      ctl_scalar_prb.shift[layer]
  )) - ctl_scalar_cap_exp[1][layer];
  assign gain = ssor_scale2(sreg_q[layer][SSOR_SR_TG], gain_shift);
  assign noise = ssor_scale2(sreg_q[layer][SSOR_SR_TV], noise_shift);

  // Scoreboard: a register of a layer is busy from its request until its result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      if (ldl_ssor_rsp_valid) busy_q[rsp_entry.layer][rsp_entry.dst] <= 1'b0;
      if (issue && remote && !skip) busy_q[layer][instr.dst] <= 1'b1;
    end
  end

  // Registers: service results and local operations
  always_ff @(posedge clk) begin
    if (ldl_ssor_rsp_valid) begin
      sreg_q[rsp_entry.layer][rsp_entry.dst] <= ldl_ssor_rsp.result;
    end
    if (issue && instr.op == SSOR_SOP_GAIN) begin
      sreg_q[layer][SSOR_SR_G] <= gain;
      sreg_q[layer][SSOR_SR_V] <= noise;
    end
    if (issue && !skip && instr.op == SSOR_SOP_BETA) begin
      sreg_q[layer][SSOR_SR_T4] <= 32'(ssor_fp_to_beta(sreg_q[layer][SSOR_SR_T4]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erased_q <= '0;
    end else if (ctl_scalar_start && state_q == SC_IDLE) begin
      erased_q <= '0;
    end else if (issue && instr.op == SSOR_SOP_GAIN) begin
      // g >= 2^-10 and v > 0, both false for a NaN
      erased_q[layer] <= !ssor_fp_at_least(gain, GAIN_FLOOR) || !ssor_fp_above_zero(noise);
    end
  end

  // Vectors: Rd and its Gm scaling after the first run, Cd after the second
  logic [SMO_LAYERS-1:0][7:0] c_exp;
  always_comb begin
    for (int unsigned l = 0; l < SMO_LAYERS; l++) begin
      scalar_ctl_vec[l] = '0;
      scalar_ctl_vec_exp[l] = '0;
      scalar_ctl_gvec_exp[l] = ssor_exp_t'(21) + ssor_exp_t'(2 * $signed(ctl_scalar_prb.shift[l])) -
          ssor_exp_t'(2 * ctl_scalar_prb.exponent);
      c_exp[l] = '0;
      if (SMO_LAYER_CNT_W'(l) < ctl_scalar_prb.layers) begin
        if (instr.op == SSOR_SOP_EARLY) begin
          scalar_ctl_vec[l].re  = ssor_fp_to_r(sreg_q[l][SSOR_SR_Y]);
          scalar_ctl_vec_exp[l] = ssor_exp_t'(21);
        end else if (!erased_q[l] && ssor_fp_above_zero(sreg_q[l][SSOR_SR_C])) begin
          {c_exp[l], scalar_ctl_vec[l].re} = ssor_fp_to_mantissa(sreg_q[l][SSOR_SR_C]);
          scalar_ctl_vec_exp[l] = ssor_exp_t'(14) - ssor_exp_t'($signed(c_exp[l]));
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // omega and the column shifts are read by the passes only
  logic unused_prb;
  assign unused_prb = ^{ctl_scalar_prb.omega, ctl_scalar_prb.col_shift};
  /* verilator lint_on UNUSEDSIGNAL */

  // Layer results
  always_comb begin
    for (int unsigned l = 0; l < SMO_LAYERS; l++) begin
      scalar_ctl_res[l] = '0;
      scalar_ctl_res[l].erased = erased_q[l];
      if (!erased_q[l]) begin
        scalar_ctl_res[l].beta = sreg_q[l][SSOR_SR_T4][SMO_BETA_W-1:0];
        scalar_ctl_res[l].gain = sreg_q[l][SSOR_SR_G];
        scalar_ctl_res[l].inv_diag = sreg_q[l][SSOR_SR_IA];
        scalar_ctl_res[l].noise = sreg_q[l][SSOR_SR_V];
        scalar_ctl_res[l].sinr = sreg_q[l][SSOR_SR_SINR];
      end
    end
  end

endmodule
