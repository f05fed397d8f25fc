// SSOR inverse of the PRBs of SSOR jobs, in place of the factorization. One PRB is worked on at a time: its
// Gram matrix is scaled into 16-bit block floating point, and a pass program then runs the sweeps, the
// correction and the gain products on the complex-MAC array, with the per-layer scalars from smo_ldl's scalar
// service. The job's factor and sweeps and the fixed factor and squarings are two chains of passes that take
// the array in turn while the other waits for its readout. The next PRB's Gram entries wait in the capture.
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
    smo_layer_ctx_t [SMO_LAYERS-1:0] layer;
    logic [2:0]                      sweeps;
    logic [15:0]                     llr_scale;
  } header_t;

  // Job settings per slot. A slot's next job is configured only after its PRBs are done, so a PRB
  // waiting in the Gram capture still finds the settings of its own job when it gets the context.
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

  // Context and chain state
  ctx_state_e                                        state_q;
  logic            [SSOR_CHAINS-1:0]                 run_q;
  logic            [SSOR_CHAINS-1:0][ SSOR_PC_W-1:0] pc_q;
  logic            [SSOR_CHAINS-1:0]                 busy_q;
  logic            [SSOR_CHAINS-1:0]                 released_q;
  ssor_chain_t                                       last_chain_q;
  header_t                                           header_q;
  ssor_prb_t                                         prb_q;
  ssor_step_t      [SSOR_CHAINS-1:0]                 step;
  ssor_step_t      [SSOR_CHAINS-1:0]                 step_next;

  // Matrix store
  ssor_mat16_t     [  SSOR_MATS-1:0]                 mat;
  ssor_exps_t      [  SSOR_MATS-1:0]                 mat_exp;
  ssor_row16_t     [  SSOR_VECS-1:0]                 vec_q;
  ssor_exps_t      [  SSOR_VECS-1:0]                 vec_exp_q;
  smo_fp32_t       [            1:0][SMO_LAYERS-1:0] cap_q;
  ssor_exps_t      [            1:0]                 cap_exp_q;

  // Unit connections
  logic                                              load_start;
  smo_gram_t                                         load_header;
  logic            [ SMO_LAYERS-1:0][           5:0] load_shift;
  logic                                              load_wr_valid;
  logic            [SMO_LAYER_W-1:0]                 load_wr_row;
  ssor_row16_t                                       load_wr_data;
  logic                                              load_done;
  logic                                              issue_valid;
  logic                                              issue_ready;
  ssor_chain_t                                       issue_chain;
  logic                                              fmt_pass_valid;
  ssor_pass_t                                        fmt_pass;
  logic                                              fmt_row;
  logic                                              fmt_wr_valid;
  ssor_mat_t                                         fmt_wr_mat;
  logic            [SMO_LAYER_W-1:0]                 fmt_wr_row;
  ssor_row16_t                                       fmt_wr_data;
  ssor_exp_t                                         fmt_wr_exp;
  logic                                              cap_valid;
  logic                                              cap_index;
  logic            [SMO_LAYER_W-1:0]                 cap_layer;
  logic signed     [  SMO_ACC_W-1:0]                 cap_value;
  ssor_exp_t                                         cap_exp;
  logic                                              pass_done;
  logic                                              first_written;
  ssor_mat_t                                         first_mat;
  ssor_chain_t                                       pass_done_chain;
  logic                                              row_due;
  logic                                              scalar_start;
  ssor_chain_t                                       scalar_chain;
  logic                                              scalar_busy;
  logic                                              scalar_early;
  logic                                              scalar_late;
  ssor_row16_t                                       scalar_vec;
  ssor_exps_t                                        scalar_vec_exp;
  ssor_exps_t                                        scalar_gvec_exp;
  ssor_layer_res_t [ SMO_LAYERS-1:0]                 scalar_res;
  logic                                              out_done;

  // Gram capture and input scaling
  smo_ssor_load u_load (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_ssor_gram_valid(seq_ssor_gram_valid),
      .seq_ssor_gram_ready(seq_ssor_gram_ready),
      .seq_ssor_gram      (seq_ssor_gram),
      .ctl_load_ready     (state_q == CTX_FREE),
      .load_ctl_start     (load_start),
      .load_ctl_header    (load_header),
      .load_ctl_shift     (load_shift),
      .load_store_wr_valid(load_wr_valid),
      .load_store_wr_row  (load_wr_row),
      .load_store_wr_data (load_wr_data),
      .load_ctl_done      (load_done)
  );

  // Entry into the run of further sweeps: four steps a sweep, none for a job of one sweep
  function automatic logic [SSOR_PC_W-1:0] jump_offset(input logic [2:0] sweeps);
    unique case (sweeps)
      3'd2: return SSOR_PC_W'(8);
      3'd3: return SSOR_PC_W'(4);
      3'd4: return SSOR_PC_W'(0);
      default: return SSOR_PC_W'(12);
    endcase
  endfunction

  // Programs
  for (genvar c = 0; c < SSOR_CHAINS; c++) begin : g_prog
    smo_ssor_prog u_prog (
        .pc  (pc_q[c]),
        .step(step[c])
    );

    smo_ssor_prog u_prog_next (
        .pc  (pc_q[c] + 1'b1),
        .step(step_next[c])
    );
  end

  // A product pass whose new operand is only its Y factor, read without transposing, may start as soon as the
  // first row of that operand is written. Its operation k reads row k, which by then is written too.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic early_start(input ssor_step_t next, input ssor_mat_t written);
    return next.kind == SSOR_STEP_PASS && !(next.x.kind == SSOR_SRC_MAT && next.x.id == written) &&
        !(next.y.kind == SSOR_SRC_MAT && next.y.herm && next.y.id == written);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Array and readout. When both chains have a step ready, the one that did not start the last step goes
  // first, so the chains alternate.
  logic [SSOR_CHAINS-1:0] ready_chain;
  logic [SSOR_CHAINS-1:0] wants_array;
  logic                   wants_scalar;

  always_comb begin
    for (int unsigned c = 0; c < SSOR_CHAINS; c++) begin
      ready_chain[c] = state_q == CTX_RUN && run_q[c] && !busy_q[c];
      wants_array[c] = ready_chain[c] &&
          (step[c].kind == SSOR_STEP_PASS || step[c].kind == SSOR_STEP_ADD);
    end
    wants_scalar = ready_chain[0] && step[0].kind == SSOR_STEP_SCALAR;
    issue_chain  = wants_array[1] && (!wants_array[0] || last_chain_q == '0);
  end

  assign issue_valid = |wants_array;

  smo_ssor_issue u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_issue_valid     (issue_valid),
      .ctl_issue_ready     (issue_ready),
      .ctl_issue_chain     (issue_chain),
      .ctl_issue_step      (step[issue_chain]),
      .ctl_issue_prb       (prb_q),
      .store_mat           (mat),
      .store_mat_exp       (mat_exp),
      .store_vec           (vec_q),
      .store_vec_exp       (vec_exp_q),
      .ssor_seq_op_valid   (ssor_seq_op_valid),
      .seq_ssor_op_ready   (seq_ssor_op_ready),
      .ssor_seq_op         (ssor_seq_op),
      .issue_fmt_pass_valid(fmt_pass_valid),
      .issue_fmt_pass      (fmt_pass),
      .issue_fmt_row       (fmt_row)
  );

  smo_ssor_fmt u_fmt (
      .clk                 (clk),
      .rst_n               (rst_n),
      .issue_fmt_pass_valid(fmt_pass_valid),
      .issue_fmt_pass      (fmt_pass),
      .issue_fmt_row       (fmt_row),
      .cmac_seq_res        (cmac_seq_res),
      .store_mat           (mat),
      .store_mat_exp       (mat_exp),
      .store_vec           (vec_q),
      .store_vec_exp       (vec_exp_q),
      .ctl_fmt_prb         (prb_q),
      .fmt_store_wr_valid  (fmt_wr_valid),
      .fmt_store_wr_mat    (fmt_wr_mat),
      .fmt_store_wr_row    (fmt_wr_row),
      .fmt_store_wr_data   (fmt_wr_data),
      .fmt_store_wr_exp    (fmt_wr_exp),
      .fmt_cap_valid       (cap_valid),
      .fmt_cap_index       (cap_index),
      .fmt_cap_layer       (cap_layer),
      .fmt_cap_value       (cap_value),
      .fmt_cap_exp         (cap_exp),
      .fmt_ctl_done_valid  (pass_done),
      .fmt_ctl_done_chain  (pass_done_chain),
      .fmt_ctl_first_valid (first_written),
      .fmt_ctl_first_mat   (first_mat),
      .fmt_row_due         (row_due)
  );

  // Scalar runs. Only chain 0 has scalar steps.
  ssor_row16_t am_diag;

  always_comb begin
    for (int unsigned l = 0; l < SMO_LAYERS; l++) am_diag[l] = mat[SSOR_MAT_AM][l][l];
  end

  assign scalar_chain = '0;
  assign scalar_start = wants_scalar && !scalar_busy;

  smo_ssor_scalar u_scalar (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_scalar_start    (scalar_start),
      .ctl_scalar_pc       (step[0].target[SSOR_SPC_W-1:0]),
      .ctl_scalar_prb      (prb_q),
      .ctl_scalar_layer_ctx(header_q.layer),
      .ctl_scalar_llr_scale(header_q.llr_scale),
      .ctl_scalar_am_diag  (am_diag),
      .ctl_scalar_r        (vec_q[SSOR_VEC_R[SSOR_VEC_W-1:0]]),
      .ctl_scalar_cap      (cap_q),
      .ctl_scalar_cap_exp  (cap_exp_q),
      .scalar_ctl_busy     (scalar_busy),
      .scalar_ctl_early    (scalar_early),
      .scalar_ctl_late     (scalar_late),
      .scalar_ctl_vec      (scalar_vec),
      .scalar_ctl_vec_exp  (scalar_vec_exp),
      .scalar_ctl_gvec_exp (scalar_gvec_exp),
      .scalar_ctl_res      (scalar_res),
      .ssor_ldl_req_valid  (ssor_ldl_req_valid),
      .ssor_ldl_req_ready  (ssor_ldl_req_ready),
      .ssor_ldl_req        (ssor_ldl_req),
      .ldl_ssor_rsp_valid  (ldl_ssor_rsp_valid),
      .ldl_ssor_rsp        (ldl_ssor_rsp)
  );

  // Context and chain control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= CTX_FREE;
      run_q        <= '0;
      pc_q         <= '0;
      busy_q       <= '0;
      released_q   <= '0;
      last_chain_q <= '0;
    end else begin
      if (load_start) begin
        state_q    <= CTX_LOAD;
        run_q      <= 2'b01;
        pc_q       <= '0;
        busy_q     <= '0;
        released_q <= '0;
      end
      if (load_done) state_q <= CTX_RUN;

      for (int unsigned c = 0; c < SSOR_CHAINS; c++) begin
        if (ready_chain[c]) begin
          unique case (step[c].kind)
            SSOR_STEP_JUMP: pc_q[c] <= step[c].target + jump_offset(header_q.sweeps);
            SSOR_STEP_FORK: begin
              run_q[1] <= 1'b1;
              pc_q[1]  <= step[c].target;
              pc_q[c]  <= pc_q[c] + 1'b1;
            end
            SSOR_STEP_JOIN: if (!run_q[1]) pc_q[c] <= pc_q[c] + 1'b1;
            SSOR_STEP_DONE: begin
              run_q[c] <= 1'b0;
              if (c == 0) state_q <= CTX_OUT;
            end
            default: ;
          endcase
        end
      end

      if (issue_valid && issue_ready) begin
        busy_q[issue_chain] <= 1'b1;
        last_chain_q <= issue_chain;
      end
      if (first_written && !released_q[pass_done_chain] && early_start(
              step_next[pass_done_chain], first_mat
          )) begin
        busy_q[pass_done_chain]     <= 1'b0;
        pc_q[pass_done_chain]       <= pc_q[pass_done_chain] + 1'b1;
        released_q[pass_done_chain] <= 1'b1;
      end
      if (pass_done) begin
        released_q[pass_done_chain] <= 1'b0;
        if (!released_q[pass_done_chain]) begin
          busy_q[pass_done_chain] <= 1'b0;
          pc_q[pass_done_chain]   <= pc_q[pass_done_chain] + 1'b1;
        end
      end
      if (scalar_start) busy_q[0] <= 1'b1;
      if (scalar_early || scalar_late) begin
        busy_q[0] <= 1'b0;
        pc_q[0]   <= pc_q[0] + 1'b1;
      end

      if (out_done) state_q <= CTX_FREE;
    end
  end

  always_ff @(posedge clk) begin
    if (load_start) begin
      header_q <= '{
          slot: load_header.slot,
          prb: load_header.prb,
          layer: load_header.layer,
          sweeps: job_q[load_header.slot].sweeps,
          llr_scale: job_q[load_header.slot].llr_scale
      };
      prb_q <= '{
          layers: load_header.n_layers,
          omega: job_q[load_header.slot].omega,
          exponent: load_header.exponent,
          shift: load_shift,
          col_shift: load_header.col_shift
      };
    end
  end

  // Captured diagonal entries: registered, then the magnitude, then the conversion to binary32
  logic                          cap_mag_valid_q;
  logic                          cap_negative_q;
  logic        [SSOR_WIDE_W-1:0] cap_mag_q;
  logic                          cap_mag_index_q;
  logic        [SMO_LAYER_W-1:0] cap_mag_layer_q;
  ssor_exp_t                     cap_mag_exp_q;
  logic                          cap_valid_q;
  logic                          cap_index_q;
  logic        [SMO_LAYER_W-1:0] cap_layer_q;
  logic signed [  SMO_ACC_W-1:0] cap_value_q;
  ssor_exp_t                     cap_exp_reg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_valid_q     <= 1'b0;
      cap_mag_valid_q <= 1'b0;
    end else begin
      cap_valid_q     <= cap_valid;
      cap_mag_valid_q <= cap_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (cap_valid_q) begin
      cap_negative_q  <= cap_value_q[SMO_ACC_W-1];
      cap_mag_q       <= ssor_magnitude(SSOR_WIDE_W'(cap_value_q));
      cap_mag_index_q <= cap_index_q;
      cap_mag_layer_q <= cap_layer_q;
      cap_mag_exp_q   <= cap_exp_reg_q;
    end
  end

  always_ff @(posedge clk) begin
    if (cap_valid) begin
      cap_index_q   <= cap_index;
      cap_layer_q   <= cap_layer;
      cap_value_q   <= cap_value;
      cap_exp_reg_q <= cap_exp;
    end
  end

  // Matrix store, one array per slot. Am is loaded into its slot, every other write comes from the readout.
  for (genvar m = 0; m < SSOR_MATS; m++) begin : g_slot
    ssor_mat16_t slot_q;
    ssor_exps_t  slot_exp_q;

    always_ff @(posedge clk) begin
      if (m == int'(SSOR_MAT_AM) && load_wr_valid) begin
        slot_q[load_wr_row] <= load_wr_data;
        slot_exp_q[load_wr_row] <= '0;
      end
      if (fmt_wr_valid && fmt_wr_mat == SSOR_MAT_W'(m)) begin
        slot_q[fmt_wr_row] <= fmt_wr_data;
        slot_exp_q[fmt_wr_row] <= fmt_wr_exp;
      end
    end

    assign mat[m] = slot_q;
    assign mat_exp[m] = slot_exp_q;
  end

  // Vectors and captures
  always_ff @(posedge clk) begin
    if (scalar_early) begin
      vec_q[SSOR_VEC_R[SSOR_VEC_W-1:0]] <= scalar_vec;
      vec_exp_q[SSOR_VEC_R[SSOR_VEC_W-1:0]] <= scalar_vec_exp;
      vec_q[SSOR_VEC_G[SSOR_VEC_W-1:0]] <= scalar_vec;
      vec_exp_q[SSOR_VEC_G[SSOR_VEC_W-1:0]] <= scalar_gvec_exp;
    end
    if (scalar_late) begin
      vec_q[SSOR_VEC_C[SSOR_VEC_W-1:0]] <= scalar_vec;
      vec_exp_q[SSOR_VEC_C[SSOR_VEC_W-1:0]] <= scalar_vec_exp;
    end
    if (cap_mag_valid_q) begin
      cap_q[cap_mag_index_q][cap_mag_layer_q] <= ssor_mag_to_fp(cap_negative_q, cap_mag_q);
      cap_exp_q[cap_mag_index_q][cap_mag_layer_q] <= cap_mag_exp_q;
    end
  end

  // Output, with the exponent of every row of M
  logic signed [SMO_LAYERS-1:0][SMO_MEXP_W-1:0] em;

  always_comb begin
    for (int unsigned r = 0; r < SMO_LAYERS; r++) em[r] = mat_exp[SSOR_MAT_M][r][SMO_MEXP_W-1:0];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the Gram header and the job configuration bring more fields than SSOR needs, em fits its 8-bit field (the
  // checker asserts it on every row), and the expected readout rows are for the checker
  logic unused_signals;
  assign unused_signals = ^{load_header, mat_exp[SSOR_MAT_M], row_due, jobq_ldl_cfg, scalar_chain};
  /* verilator lint_on UNUSEDSIGNAL */

  smo_ssor_out u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_out_valid       (state_q == CTX_OUT),
      .ctl_out_slot        (header_q.slot),
      .ctl_out_prb         (header_q.prb),
      .ctl_out_layers      (prb_q.layers),
      .ctl_out_layer_ctx   (header_q.layer),
      .ctl_out_res         (scalar_res),
      .ctl_out_m           (mat[SSOR_MAT_M]),
      .ctl_out_em          (em),
      .out_ctl_done        (out_done),
      .ssor_seq_minv_valid (ssor_seq_minv_valid),
      .ssor_seq_minv_ready (ssor_seq_minv_ready),
      .ssor_seq_minv       (ssor_seq_minv),
      .ssor_sinr_stat_valid(ssor_sinr_stat_valid),
      .ssor_sinr_stat_ready(ssor_sinr_stat_ready),
      .ssor_sinr_stat      (ssor_sinr_stat)
  );

endmodule
