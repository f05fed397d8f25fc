// SSOR inverse of the PRBs of SSOR jobs, in place of the factorization. Each PRB gets a context: its Gram matrix
// is scaled into 16-bit block floating point, and a pass program then runs the sweeps, the correction steps and
// the gain products on the complex-MAC array, with the per-layer scalars from smo_ldl's scalar service. The rows
// of M and the statistics leave in the formats of smo_ldl, oldest PRB first, while the next PRBs run.
module smo_ssor
  import smo_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // job configuration, observed on the job queue's transfer to smo_ldl
    input  logic                         jobq_ldl_cfg_valid,
    input  logic                         jobq_ldl_cfg_ready,
    input  smo_job_cfg_t                 jobq_ldl_cfg,
    // Gram entries of SSOR PRBs
    input  logic                         seq_ssor_gram_valid,
    output logic                         seq_ssor_gram_ready,
    input  smo_gram_t                    seq_ssor_gram,
    // array operations and results
    output logic                         ssor_seq_op_valid,
    input  logic                         seq_ssor_op_ready,
    output smo_cmac_pkg::smo_ssor_op_t   ssor_seq_op,
    input  smo_cmac_pkg::smo_cmac_res_t  cmac_seq_res,
    // scalar service of smo_ldl
    output logic                         ssor_ldl_req_valid,
    input  logic                         ssor_ldl_req_ready,
    output smo_ldl_pkg::smo_scalar_req_t ssor_ldl_req,
    input  logic                         ldl_ssor_rsp_valid,
    input  smo_ldl_pkg::smo_scalar_rsp_t ldl_ssor_rsp,
    // rows of M = diag(lambda) P
    output logic                         ssor_seq_minv_valid,
    input  logic                         ssor_seq_minv_ready,
    output smo_minv_row_t                ssor_seq_minv,
    // per-layer statistics
    output logic                         ssor_sinr_stat_valid,
    input  logic                         ssor_sinr_stat_ready,
    output smo_layer_stat_t              ssor_sinr_stat
);

  import smo_ssor_pkg::*;

  localparam int unsigned CORRECTIONS = 8;

  typedef enum logic [1:0] {
    CTX_FREE = 2'd0,
    CTX_LOAD = 2'd1,
    CTX_RUN  = 2'd2,
    CTX_OUT  = 2'd3
  } ctx_state_e;

  typedef struct packed {
    logic [2:0]  sweeps;
    logic [7:0]  omega;
    logic [15:0] llr_scale;
  } job_t;

  typedef struct packed {
    smo_slot_t                       slot;
    logic [SMO_PRB_W-1:0]            prb;
    logic [SMO_LAYER_CNT_W-1:0]      layers;
    smo_layer_ctx_t [SMO_LAYERS-1:0] layer;
    logic [SMO_EXP_W:0]              exponent;
    job_t                            job;
  } header_t;

  // Job settings per slot
  job_t [SMO_SLOTS-1:0] job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
    end else if (jobq_ldl_cfg_valid && jobq_ldl_cfg_ready) begin
      job_q[jobq_ldl_cfg.slot] <= '{
          sweeps: jobq_ldl_cfg.sweeps,
          omega: jobq_ldl_cfg.omega,
          llr_scale: jobq_ldl_cfg.llr_scale
      };
    end
  end

  // Context state
  ctx_state_e      [   SSOR_CTX-1:0]                                 state_q;
  logic            [   SSOR_CTX-1:0][ SSOR_PC_W-1:0]                 pc_q;
  logic            [   SSOR_CTX-1:0][           2:0]                 loop_q;
  logic            [   SSOR_CTX-1:0]                                 busy_q;
  header_t         [   SSOR_CTX-1:0]                                 header_q;
  ssor_ctx_t                                                         load_ptr_q;
  ssor_ctx_t                                                         out_ptr_q;
  ssor_step_t      [   SSOR_CTX-1:0]                                 step;

  // Matrix store
  ssor_mat16_t     [   SSOR_CTX-1:0][ SSOR_MATS-1:0]                 mat_q;
  ssor_exp_t       [   SSOR_CTX-1:0][ SSOR_MATS-1:0]                 mat_exp_q;
  ssor_row16_t     [   SSOR_CTX-1:0][ SSOR_VECS-1:0]                 vec_q;
  ssor_exp_t       [   SSOR_CTX-1:0][ SSOR_VECS-1:0]                 vec_exp_q;
  smo_fp32_t       [   SSOR_CTX-1:0][ SSOR_CAPS-1:0][SMO_LAYERS-1:0] cap_q;
  ssor_layer_res_t [   SSOR_CTX-1:0][SMO_LAYERS-1:0]                 res_q;

  // Unit connections
  logic                                                              load_start;
  smo_gram_t                                                         load_header;
  logic                                                              load_wr_valid;
  ssor_mat_t                                                         load_wr_mat;
  logic            [SMO_LAYER_W-1:0]                                 load_wr_row;
  ssor_row16_t                                                       load_wr_data;
  ssor_exp_t                                                         load_wr_exp;
  logic                                                              load_done;
  logic                                                              issue_valid;
  logic                                                              issue_ready;
  ssor_pass_t                                                        issue_pass;
  logic                                                              fmt_pass_valid;
  ssor_pass_t                                                        fmt_pass;
  ssor_exp_t                                                         fmt_exp;
  logic                                                              fmt_shift;
  logic                                                              fmt_wr_valid;
  ssor_ctx_t                                                         fmt_wr_ctx;
  ssor_mat_t                                                         fmt_wr_mat;
  logic            [SMO_LAYER_W-1:0]                                 fmt_wr_row;
  ssor_row16_t                                                       fmt_wr_data;
  logic                                                              fmt_wr_exp_valid;
  ssor_exp_t                                                         fmt_wr_exp;
  logic                                                              cap_valid;
  ssor_ctx_t                                                         cap_ctx;
  logic            [ SSOR_CAP_W-1:0]                                 cap_index;
  logic            [SMO_LAYER_W-1:0]                                 cap_layer;
  smo_cacc_t                                                         cap_value;
  ssor_exp_t                                                         cap_exp;
  logic                                                              pass_done;
  ssor_ctx_t                                                         pass_done_ctx;
  logic                                                              row_due;
  logic                                                              scalar_start;
  ssor_ctx_t                                                         scalar_ctx_q;
  logic                                                              scalar_busy;
  logic                                                              scalar_done;
  ssor_layer_res_t [ SMO_LAYERS-1:0]                                 scalar_res;
  ssor_row16_t                                                       scalar_lambda;
  ssor_exp_t                                                         scalar_lambda_exp;
  logic                                                              out_done;

  // Gram capture and scaling
  smo_ssor_load u_load (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_ssor_gram_valid(seq_ssor_gram_valid),
      .seq_ssor_gram_ready(seq_ssor_gram_ready),
      .seq_ssor_gram      (seq_ssor_gram),
      .ctl_load_ready     (state_q[load_ptr_q] == CTX_FREE),
      .load_ctl_start     (load_start),
      .load_ctl_header    (load_header),
      .load_store_wr_valid(load_wr_valid),
      .load_store_wr_mat  (load_wr_mat),
      .load_store_wr_row  (load_wr_row),
      .load_store_wr_data (load_wr_data),
      .load_store_wr_exp  (load_wr_exp),
      .load_ctl_done      (load_done)
  );

  // Programs
  for (genvar c = 0; c < SSOR_CTX; c++) begin : g_prog
    smo_ssor_prog u_prog (
        .pc  (pc_q[c]),
        .step(step[c])
    );
  end

  // Array arbitration: the older PRB first
  logic      [SSOR_CTX-1:0] wants_array;
  ssor_ctx_t                issue_ctx;

  always_comb begin
    for (int unsigned c = 0; c < SSOR_CTX; c++) begin
      wants_array[c] = state_q[c] == CTX_RUN && !busy_q[c] && step[c].kind == SSOR_STEP_PASS;
    end
    issue_ctx = wants_array[out_ptr_q] ? out_ptr_q : out_ptr_q + 1'b1;
  end

  assign issue_valid = |wants_array;
  assign issue_pass  = '{ctx: issue_ctx, step: step[issue_ctx]};

  smo_ssor_issue u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_issue_valid     (issue_valid),
      .ctl_issue_ready     (issue_ready),
      .ctl_issue_pass      (issue_pass),
      .store_mat           (mat_q),
      .store_mat_exp       (mat_exp_q),
      .store_vec           (vec_q),
      .store_vec_exp       (vec_exp_q),
      .ssor_seq_op_valid   (ssor_seq_op_valid),
      .seq_ssor_op_ready   (seq_ssor_op_ready),
      .ssor_seq_op         (ssor_seq_op),
      .issue_fmt_pass_valid(fmt_pass_valid),
      .issue_fmt_pass      (fmt_pass),
      .issue_fmt_exp       (fmt_exp),
      .issue_fmt_shift     (fmt_shift)
  );

  smo_ssor_fmt u_fmt (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .issue_fmt_pass_valid  (fmt_pass_valid),
      .issue_fmt_pass        (fmt_pass),
      .issue_fmt_exp         (fmt_exp),
      .issue_fmt_shift       (fmt_shift),
      .cmac_seq_res          (cmac_seq_res),
      .fmt_store_wr_valid    (fmt_wr_valid),
      .fmt_store_wr_ctx      (fmt_wr_ctx),
      .fmt_store_wr_mat      (fmt_wr_mat),
      .fmt_store_wr_row      (fmt_wr_row),
      .fmt_store_wr_data     (fmt_wr_data),
      .fmt_store_wr_exp_valid(fmt_wr_exp_valid),
      .fmt_store_wr_exp      (fmt_wr_exp),
      .fmt_cap_valid         (cap_valid),
      .fmt_cap_ctx           (cap_ctx),
      .fmt_cap_index         (cap_index),
      .fmt_cap_layer         (cap_layer),
      .fmt_cap_value         (cap_value),
      .fmt_cap_exp           (cap_exp),
      .fmt_ctl_done_valid    (pass_done),
      .fmt_ctl_done_ctx      (pass_done_ctx),
      .fmt_row_due           (row_due)
  );

  // Scalar phase, one PRB at a time
  logic      [SSOR_CTX-1:0] wants_scalar;
  ssor_ctx_t                scalar_pick;

  always_comb begin
    for (int unsigned c = 0; c < SSOR_CTX; c++) begin
      wants_scalar[c] = state_q[c] == CTX_RUN && !busy_q[c] && step[c].kind == SSOR_STEP_SCALAR;
    end
    scalar_pick = wants_scalar[out_ptr_q] ? out_ptr_q : out_ptr_q + 1'b1;
  end

  assign scalar_start = |wants_scalar && !scalar_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scalar_ctx_q <= '0;
    end else if (scalar_start) begin
      scalar_ctx_q <= scalar_pick;
    end
  end

  smo_ssor_scalar u_scalar (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_scalar_start     (scalar_start),
      .ctl_scalar_pc        (step[scalar_pick].target[SSOR_SPC_W-1:0]),
      .ctl_scalar_layers    (header_q[scalar_ctx_q].layers),
      .ctl_scalar_layer_ctx (header_q[scalar_ctx_q].layer),
      .ctl_scalar_llr_scale (header_q[scalar_ctx_q].job.llr_scale),
      .ctl_scalar_cap       (cap_q[scalar_ctx_q]),
      .scalar_ctl_busy      (scalar_busy),
      .scalar_ctl_done      (scalar_done),
      .scalar_ctl_res       (scalar_res),
      .scalar_ctl_lambda    (scalar_lambda),
      .scalar_ctl_lambda_exp(scalar_lambda_exp),
      .ssor_ldl_req_valid   (ssor_ldl_req_valid),
      .ssor_ldl_req_ready   (ssor_ldl_req_ready),
      .ssor_ldl_req         (ssor_ldl_req),
      .ldl_ssor_rsp_valid   (ldl_ssor_rsp_valid),
      .ldl_ssor_rsp         (ldl_ssor_rsp)
  );

  // Context control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= '{default: CTX_FREE};
      pc_q       <= '0;
      loop_q     <= '0;
      busy_q     <= '0;
      load_ptr_q <= '0;
      out_ptr_q  <= '0;
    end else begin
      if (load_start) begin
        state_q[load_ptr_q] <= CTX_LOAD;
        pc_q[load_ptr_q]    <= '0;
        loop_q[load_ptr_q]  <= '0;
        busy_q[load_ptr_q]  <= 1'b0;
      end
      if (load_done) begin
        state_q[load_ptr_q] <= CTX_RUN;
        load_ptr_q <= load_ptr_q + 1'b1;
      end

      for (int unsigned c = 0; c < SSOR_CTX; c++) begin
        if (state_q[c] == CTX_RUN && !busy_q[c]) begin
          unique case (step[c].kind)
            SSOR_STEP_LOOP: begin
              if (32'(loop_q[c]) + 1 < ((step[c].loop == SSOR_LOOP_SWEEP) ?
                                        32'(header_q[c].job.sweeps) : CORRECTIONS)) begin
                loop_q[c] <= loop_q[c] + 3'd1;
                pc_q[c]   <= step[c].target;
              end else begin
                loop_q[c] <= '0;
                pc_q[c]   <= pc_q[c] + 1'b1;
              end
            end
            SSOR_STEP_DONE: state_q[c] <= CTX_OUT;
            default: ;
          endcase
        end
      end

      if (issue_valid && issue_ready) busy_q[issue_ctx] <= 1'b1;
      if (pass_done) begin
        busy_q[pass_done_ctx] <= 1'b0;
        pc_q[pass_done_ctx]   <= pc_q[pass_done_ctx] + 1'b1;
      end
      if (scalar_start) busy_q[scalar_pick] <= 1'b1;
      if (scalar_done) begin
        busy_q[scalar_ctx_q] <= 1'b0;
        pc_q[scalar_ctx_q]   <= pc_q[scalar_ctx_q] + 1'b1;
      end

      if (out_done) begin
        state_q[out_ptr_q] <= CTX_FREE;
        out_ptr_q <= out_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_start) begin
      header_q[load_ptr_q] <= '{
          slot: load_header.slot,
          prb: load_header.prb,
          layers: load_header.n_layers,
          layer: load_header.layer,
          exponent: load_header.exponent,
          job: job_q[load_header.slot]
      };
    end
  end

  // Store writes
  always_ff @(posedge clk) begin
    if (load_wr_valid) begin
      mat_q[load_ptr_q][load_wr_mat][load_wr_row] <= load_wr_data;
      mat_exp_q[load_ptr_q][load_wr_mat] <= load_wr_exp;
    end
    if (fmt_wr_valid) begin
      mat_q[fmt_wr_ctx][fmt_wr_mat][fmt_wr_row] <= fmt_wr_data;
    end
    if (fmt_wr_exp_valid) begin
      mat_exp_q[fmt_wr_ctx][fmt_wr_mat] <= fmt_wr_exp;
    end
    if (scalar_done) begin
      vec_q[scalar_ctx_q][SSOR_VEC_LAMBDA] <= scalar_lambda;
      vec_exp_q[scalar_ctx_q][SSOR_VEC_LAMBDA] <= scalar_lambda_exp;
      res_q[scalar_ctx_q] <= scalar_res;
    end
    if (cap_valid) begin
      cap_q[cap_ctx][cap_index][cap_layer] <= ssor_int_to_fp(cap_value.re, cap_exp);
    end
  end

  // Output of the oldest PRB
  smo_ssor_out u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_out_valid       (state_q[out_ptr_q] == CTX_OUT),
      .ctl_out_slot        (header_q[out_ptr_q].slot),
      .ctl_out_prb         (header_q[out_ptr_q].prb),
      .ctl_out_layers      (header_q[out_ptr_q].layers),
      .ctl_out_layer_ctx   (header_q[out_ptr_q].layer),
      .ctl_out_res         (res_q[out_ptr_q]),
      .ctl_out_m           (mat_q[out_ptr_q][SSOR_MAT_R]),
      .ctl_out_em          (mat_exp_q[out_ptr_q][SSOR_MAT_R]),
      .out_ctl_done        (out_done),
      .ssor_seq_minv_valid (ssor_seq_minv_valid),
      .ssor_seq_minv_ready (ssor_seq_minv_ready),
      .ssor_seq_minv       (ssor_seq_minv),
      .ssor_sinr_stat_valid(ssor_sinr_stat_valid),
      .ssor_sinr_stat_ready(ssor_sinr_stat_ready),
      .ssor_sinr_stat      (ssor_sinr_stat)
  );

endmodule
