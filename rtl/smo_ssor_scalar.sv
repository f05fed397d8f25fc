// Per-layer binary32 scalars of one SSOR PRB at a time. A short program runs each of its operations for every
// layer of the PRB, sending multiplies, adds, reciprocals and square-root reciprocals to the scalar service of
// smo_ldl and doing compares locally. An operation waits until every result of the one before it is back, which
// keeps the bookkeeping to one counter while the layers still overlap in the service's pipeline.
module smo_ssor_scalar
  import smo_pkg::*;
  import smo_ssor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // PRB to work on
    input logic ctl_scalar_start,
    input logic [SSOR_SPC_W-1:0] ctl_scalar_pc,
    input logic [SMO_LAYER_CNT_W-1:0] ctl_scalar_layers,
    input smo_layer_ctx_t [SMO_LAYERS-1:0] ctl_scalar_layer_ctx,
    input logic [15:0] ctl_scalar_llr_scale,
    input smo_fp32_t [SSOR_CAPS-1:0][SMO_LAYERS-1:0] ctl_scalar_cap,
    output logic scalar_ctl_busy,
    output logic scalar_ctl_done,
    output ssor_layer_res_t [SMO_LAYERS-1:0] scalar_ctl_res,
    output ssor_row16_t scalar_ctl_lambda,
    output ssor_exp_t scalar_ctl_lambda_exp,
    // scalar service
    output logic ssor_ldl_req_valid,
    input logic ssor_ldl_req_ready,
    output smo_ldl_pkg::smo_scalar_req_t ssor_ldl_req,
    input logic ldl_ssor_rsp_valid,
    input smo_ldl_pkg::smo_scalar_rsp_t ldl_ssor_rsp
);

  import smo_ldl_pkg::*;

  localparam smo_fp32_t FP_ONE = 32'h3F80_0000;
  localparam smo_fp32_t FP_NEG_ONE = 32'hBF80_0000;

  typedef enum logic [1:0] {
    SC_IDLE   = 2'd0,
    SC_RUN    = 2'd1,
    SC_FINISH = 2'd2
  } sc_state_e;

  sc_state_e                                          state_q;
  logic         [     SSOR_SPC_W-1:0]                 pc_q;
  logic         [SMO_LAYER_CNT_W-1:0]                 layer_q;
  logic         [                4:0]                 pending_q;
  smo_fp32_t    [     SMO_LAYERS-1:0][SSOR_SREGS-1:0] sreg_q;
  ssor_sinstr_t                                       instr;
  logic                                               instr_remote;
  logic                                               layers_done;
  logic                                               issue;
  logic                                               req_load;
  smo_fp32_t                                          operand_a;
  smo_fp32_t                                          operand_b;
  logic         [    SMO_LAYER_W-1:0]                 layer;
  logic         [    SMO_LAYER_W-1:0]                 rsp_layer;

  function automatic smo_fp32_t fetch(
      input ssor_operand_t operand, input logic [SMO_LAYER_W-1:0] lane,
      input smo_fp32_t [SMO_LAYERS-1:0][SSOR_SREGS-1:0] regs,
      input smo_fp32_t [SSOR_CAPS-1:0][SMO_LAYERS-1:0] caps,
      input smo_layer_ctx_t [SMO_LAYERS-1:0] ctx, input logic [15:0] llr_scale);
    unique case (operand.kind)
      SSOR_SRC_REG: return regs[lane][operand.index];
      SSOR_SRC_CAP: return caps[operand.index[SSOR_CAP_W-1:0]][lane];
      SSOR_SRC_ONE: return FP_ONE;
      SSOR_SRC_NEG1: return FP_NEG_ONE;
      SSOR_SRC_CQ: return ssor_cq(ctx[lane].mod);
      SSOR_SRC_EQ: return ssor_eq(ctx[lane].mod);
      SSOR_SRC_SCALE: return ssor_scale_fp(llr_scale);
      default: return '0;
    endcase
  endfunction

  // Program
  smo_ssor_sprog u_sprog (
      .pc   (pc_q),
      .instr(instr)
  );

  assign layer = layer_q[SMO_LAYER_W-1:0];
  assign instr_remote = instr.op inside {SSOR_SOP_MUL, SSOR_SOP_ADD, SSOR_SOP_RECIP, SSOR_SOP_RSQRT};
  assign layers_done = layer_q == ctl_scalar_layers;
  assign operand_a = fetch(
      instr.a, layer, sreg_q, ctl_scalar_cap, ctl_scalar_layer_ctx, ctl_scalar_llr_scale
  );
  assign operand_b = fetch(
      instr.b, layer, sreg_q, ctl_scalar_cap, ctl_scalar_layer_ctx, ctl_scalar_llr_scale
  );

  // Issue: one layer a cycle, remote operations when the request register is free
  assign req_load = !ssor_ldl_req_valid || ssor_ldl_req_ready;
  assign issue = state_q == SC_RUN && instr.op != SSOR_SOP_DONE && !layers_done &&
      (!instr_remote || req_load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssor_ldl_req_valid <= 1'b0;
    end else if (issue && instr_remote) begin
      ssor_ldl_req_valid <= 1'b1;
    end else if (ssor_ldl_req_ready) begin
      ssor_ldl_req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue && instr_remote) begin
      ssor_ldl_req.op  <= instr.op;
      ssor_ldl_req.tag <= {1'b0, layer};
      ssor_ldl_req.a   <= operand_a;
      ssor_ldl_req.b   <= operand_b;
    end
  end

  // Sequence
  assign rsp_layer = ldl_ssor_rsp.tag[SMO_LAYER_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= SC_IDLE;
      pc_q      <= '0;
      layer_q   <= '0;
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + 5'(issue && instr_remote) - 5'(ldl_ssor_rsp_valid);
      unique case (state_q)
        SC_IDLE: begin
          if (ctl_scalar_start) begin
            state_q <= SC_RUN;
            pc_q    <= ctl_scalar_pc;
            layer_q <= '0;
          end
        end
        SC_RUN: begin
          if (issue) begin
            layer_q <= layer_q + 1'b1;
          end else if (instr.op == SSOR_SOP_DONE) begin
            state_q <= SC_FINISH;
          end else if (layers_done && pending_q == '0 && !ssor_ldl_req_valid) begin
            pc_q    <= pc_q + 1'b1;
            layer_q <= '0;
          end
        end
        default: state_q <= SC_IDLE;
      endcase
    end
  end

  // Registers: service results and local operations
  always_ff @(posedge clk) begin
    if (ctl_scalar_start && state_q == SC_IDLE) begin
      sreg_q <= '0;
    end else begin
      if (ldl_ssor_rsp_valid) begin
        sreg_q[rsp_layer][instr.dst] <= ldl_ssor_rsp.result;
      end
      if (issue && instr.op == SSOR_SOP_CLAMP) begin
        sreg_q[layer][instr.dst] <= ssor_fp_min(ssor_fp_max(operand_a, operand_b), FP_ONE);
      end
    end
  end

  assign scalar_ctl_busy = state_q != SC_IDLE;
  assign scalar_ctl_done = state_q == SC_FINISH;

  // Results of the PRB
  logic [7:0] lambda_emax;
  always_comb begin
    lambda_emax = '0;
    for (int unsigned l = 0; l < SMO_LAYERS; l++) begin
      if (SMO_LAYER_CNT_W'(l) < ctl_scalar_layers && sreg_q[l][SSOR_SREG_LAMBDA][30:23] > lambda_emax) begin
        lambda_emax = sreg_q[l][SSOR_SREG_LAMBDA][30:23];
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < SMO_LAYERS; l++) begin
      scalar_ctl_res[l].erased = 1'b0;
      scalar_ctl_res[l].gain = sreg_q[l][SSOR_SREG_GAIN];
      scalar_ctl_res[l].inv_diag = sreg_q[l][SSOR_SREG_INV];
      scalar_ctl_res[l].sinr = sreg_q[l][SSOR_SREG_SINR];
      scalar_ctl_res[l].beta = ssor_fp_to_beta(sreg_q[l][SSOR_SREG_BETA]);
      scalar_ctl_lambda[l] = '{
          re: ssor_fp_to_q14(sreg_q[l][SSOR_SREG_LAMBDA], lambda_emax),
          im: '0
      };
    end
    scalar_ctl_lambda_exp = ssor_exp_t'(8'sd14) -
        ssor_exp_t'($signed({1'b0, lambda_emax}) - 9'sd127);
  end

endmodule
