// Assertions on the streams, the pass framing and the invariants of smo_ssor
module smo_ssor_chk
  import smo_pkg::*;
  import smo_cmac_pkg::*;
  import smo_ldl_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            jobq_ldl_cfg_valid,
    input logic            jobq_ldl_cfg_ready,
    input smo_job_cfg_t    jobq_ldl_cfg,
    input logic            seq_ssor_gram_valid,
    input logic            seq_ssor_gram_ready,
    input smo_gram_t       seq_ssor_gram,
    input logic            ssor_seq_op_valid,
    input logic            seq_ssor_op_ready,
    input smo_ssor_op_t    ssor_seq_op,
    input smo_cmac_res_t   cmac_seq_res,
    input logic            ssor_ldl_req_valid,
    input logic            ssor_ldl_req_ready,
    input smo_scalar_req_t ssor_ldl_req,
    input logic            ldl_ssor_rsp_valid,
    input smo_scalar_rsp_t ldl_ssor_rsp,
    input logic            ssor_seq_minv_valid,
    input logic            ssor_seq_minv_ready,
    input smo_minv_row_t   ssor_seq_minv,
    input logic            ssor_sinr_stat_valid,
    input logic            ssor_sinr_stat_ready,
    input smo_layer_stat_t ssor_sinr_stat,
    input logic            row_due,
    input logic            fmt_pass_valid
);

  // Outputs hold until taken
  a_op_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ssor_seq_op_valid && !seq_ssor_op_ready |=> ssor_seq_op_valid && $stable(
      ssor_seq_op
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ssor_ldl_req_valid && !ssor_ldl_req_ready |=> ssor_ldl_req_valid && $stable(
      ssor_ldl_req
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_minv_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ssor_seq_minv_valid && !ssor_seq_minv_ready |=> ssor_seq_minv_valid && $stable(
      ssor_seq_minv
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_stat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ssor_sinr_stat_valid && !ssor_sinr_stat_ready |=> ssor_sinr_stat_valid && $stable(
      ssor_sinr_stat
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end

  // Inputs hold until taken
  a_gram_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_ssor_gram_valid && !seq_ssor_gram_ready |=> seq_ssor_gram_valid && $stable(
      seq_ssor_gram
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_gram_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_ssor_gram_valid |-> seq_ssor_gram.row <= seq_ssor_gram.col
                   && seq_ssor_gram.n_layers inside {[1 : SMO_LAYERS]})
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end

  // Operations: each either accumulates or shifts, with the flags of its kind and no -32768 operand
  function automatic logic has_min(input smo_ssor_op_t op);
    for (int unsigned k = 0; k < SMO_LAYERS; k++) begin
      if (op.row_data[k].re == -16'sd32768 || op.row_data[k].im == -16'sd32768) return 1'b1;
      if (op.col_data[k].re == -16'sd32768 || op.col_data[k].im == -16'sd32768) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_op_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ssor_seq_op_valid |-> ssor_seq_op.accumulate != ssor_seq_op.shift)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_op_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ssor_seq_op_valid |-> (ssor_seq_op.shift || !ssor_seq_op.free)
                   && (ssor_seq_op.accumulate || (!ssor_seq_op.first && !ssor_seq_op.last)))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_op_no_min :
  assert property (@(posedge clk) disable iff (!rst_n) ssor_seq_op_valid |-> !has_min(ssor_seq_op))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end

  // Pass framing from the grants: first opens a pass, last ends the accumulation, eight shifts follow and the
  // eighth frees the accumulators
  logic       in_pass_q;
  logic       in_shift_q;
  logic [3:0] shifts_q;
  logic       grant;
  assign grant = ssor_seq_op_valid && seq_ssor_op_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pass_q  <= 1'b0;
      in_shift_q <= 1'b0;
      shifts_q   <= '0;
    end else if (grant) begin
      if (ssor_seq_op.first) in_pass_q <= 1'b1;
      if (ssor_seq_op.accumulate && ssor_seq_op.last) begin
        in_shift_q <= 1'b1;
        shifts_q   <= '0;
      end
      if (ssor_seq_op.shift) shifts_q <= shifts_q + 4'd1;
      if (ssor_seq_op.free) begin
        in_pass_q  <= 1'b0;
        in_shift_q <= 1'b0;
      end
    end
  end

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant && !in_pass_q |-> ssor_seq_op.accumulate && ssor_seq_op.first)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_no_first_inside :
  assert property (@(posedge clk) disable iff (!rst_n) grant && in_pass_q |-> !ssor_seq_op.first)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_shifts_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) grant && in_shift_q |-> ssor_seq_op.shift)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_accumulate_before_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant && in_pass_q && !in_shift_q |-> ssor_seq_op.accumulate)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_free_on_eighth :
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant && ssor_seq_op.shift |-> ssor_seq_op.free == (shifts_q == 4'(SMO_LAYERS - 1)))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end

  // Every readout row the unit takes is a row the array sends
  a_row_due :
  assert property (@(posedge clk) disable iff (!rst_n) row_due |-> cmac_seq_res.gram_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end

  // The readout keeps at most three steps (one reading out, an add step strobing, a pass issuing), and every
  // row it takes belongs to a step in its queue
  a_fmt_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fmt_pass_valid |-> smo_ssor.u_fmt.queue_count_q < 2'd3 || smo_ssor.u_fmt.row_last)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_fmt_row_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
                   smo_ssor.u_fmt.row_take |-> smo_ssor.u_fmt.queue_count_q != '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end

  // Scalar service: no response without a request in flight
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_ssor_rsp_valid |-> smo_ssor.u_scalar.pending_q != '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) ldl_ssor_rsp_valid |-> !$isunknown(
      ldl_ssor_rsp
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end

  // Rows of a PRB leave in order, and erased rows are zero
  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ssor_seq_minv_valid && ssor_seq_minv_ready && !ssor_seq_minv.last
                   |=> !ssor_seq_minv_valid || ssor_seq_minv.row == $past(
      ssor_seq_minv.row
  ) + 1'b1)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_erased_row_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ssor_seq_minv_valid && ssor_seq_minv.erased
                   |-> ssor_seq_minv.value == '0 && ssor_seq_minv.beta == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_tp_beta_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ssor_seq_minv_valid && smo_ssor.header_q.layer[ssor_seq_minv.row].tp
                   |-> ssor_seq_minv.beta == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_erased_stat_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ssor_sinr_stat_valid && ssor_sinr_stat.erased
                   |-> ssor_sinr_stat.sinr == '0 && ssor_sinr_stat.gain == '0 && ssor_sinr_stat.inv_diag == '0
                       && ssor_sinr_stat.noise == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end

  // The last row of a PRB leaves only after smo_sinr has taken the PRB's last statistic
  logic                      stats_in_q;
  smo_slot_t                 stats_slot_q;
  logic      [SMO_PRB_W-1:0] stats_prb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_in_q   <= 1'b0;
      stats_slot_q <= '0;
      stats_prb_q  <= '0;
    end else begin
      if (ssor_seq_minv_valid && ssor_seq_minv_ready && ssor_seq_minv.last) stats_in_q <= 1'b0;
      if (ssor_sinr_stat_valid && ssor_sinr_stat_ready && ssor_sinr_stat.last) begin
        stats_in_q   <= 1'b1;
        stats_slot_q <= ssor_sinr_stat.slot;
        stats_prb_q  <= ssor_sinr_stat.prb;
      end
    end
  end

  a_last_row_after_stats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ssor_seq_minv_valid && ssor_seq_minv.last |-> stats_in_q && stats_slot_q == ssor_seq_minv.slot
                   && stats_prb_q == ssor_seq_minv.prb)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end

  // Every row exponent of M fits the signed 8-bit field of the output
  function automatic logic em_fits(input smo_ssor_pkg::ssor_exps_t exps);
    for (int unsigned r = 0; r < SMO_LAYERS; r++) begin
      if (exps[r] < -smo_ssor_pkg::ssor_exp_t'(128) || exps[r] > smo_ssor_pkg::ssor_exp_t'(127))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  a_em_fits :
  assert property (@(posedge clk) disable iff (!rst_n) ssor_seq_minv_valid |-> em_fits(
      smo_ssor.mat_exp[smo_ssor_pkg::SSOR_MAT_M]
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end

  // Configuration holds until taken
  a_cfg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   jobq_ldl_cfg_valid && !jobq_ldl_cfg_ready |=> jobq_ldl_cfg_valid && $stable(
      jobq_ldl_cfg
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end

  // At most one request per tag in flight
  a_tags_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) smo_ssor.u_scalar.pending_q <= 5'd16)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end

  // A pass that starts early reads only rows of its operands that are written. The checker counts the rows of
  // each result as the readout writes them, and checks every operation that the issue unit forms.
  localparam int unsigned MATS = smo_ssor_pkg::SSOR_MATS;
  logic [MATS-1:0]      writing_q;
  logic [MATS-1:0][3:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writing_q <= '0;
      written_q <= '0;
    end else if (smo_ssor.fmt_wr_valid) begin
      writing_q[smo_ssor.fmt_wr_mat] <= smo_ssor.fmt_wr_row != 3'(SMO_LAYERS - 1);
      written_q[smo_ssor.fmt_wr_mat] <= 4'(smo_ssor.fmt_wr_row) + 4'd1;
    end
  end

  logic form_acc;
  smo_ssor_pkg::ssor_step_t form_step;
  logic [2:0] form_k;
  assign form_acc = smo_ssor.u_issue.gen_load && smo_ssor.u_issue.gen_state_q == 3'd1;
  assign form_step = smo_ssor.u_issue.gen_step_q;
  assign form_k = smo_ssor.u_issue.gen_k_q;

  a_x_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   form_acc && form_step.x.kind == smo_ssor_pkg::SSOR_SRC_MAT
                   |-> !writing_q[form_step.x.id])
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end
  a_y_row_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   form_acc && form_step.y.kind == smo_ssor_pkg::SSOR_SRC_MAT
                   |-> !writing_q[form_step.y.id]
                   || (!form_step.y.herm && written_q[form_step.y.id] > 4'(form_k)))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end

  // Every matrix a step reads is in the reach of its read port
  function automatic logic reaches(input smo_ssor_pkg::ssor_src_t source,
                                   input logic [smo_ssor_pkg::SSOR_MATS-1:0] plain,
                                   input logic [smo_ssor_pkg::SSOR_MATS-1:0] herm);
    if (source.kind != smo_ssor_pkg::SSOR_SRC_MAT) return 1'b1;
    return source.herm ? herm[source.id] : plain[source.id];
  endfunction

  smo_ssor_pkg::ssor_step_t start_step;
  assign start_step = smo_ssor.fmt_pass.step;

  a_port_reach :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_pass_valid |-> reaches(
      start_step.x, smo_ssor_pkg::SSOR_X_PLAIN, smo_ssor_pkg::SSOR_X_HERM
  ) && reaches(
      start_step.y, smo_ssor_pkg::SSOR_Y_PLAIN, smo_ssor_pkg::SSOR_Y_HERM
  ) && reaches(
      start_step.term0, smo_ssor_pkg::SSOR_T0_PLAIN, smo_ssor_pkg::SSOR_T0_HERM
  ) && reaches(
      start_step.term1, smo_ssor_pkg::SSOR_T1_PLAIN, smo_ssor_pkg::SSOR_T1_HERM
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end

  // The aligned terms of an exact sum fit in 64 bits. The model's widest sum seen was 57 bits, so a failure here
  // means a case the readout cannot form exactly.
  function automatic logic fits(input logic signed [SMO_ACC_W-1:0] value, input logic [5:0] shift);
    logic [SMO_ACC_W-1:0] magnitude;
    magnitude = value[SMO_ACC_W-1] ? SMO_ACC_W'(-value) : SMO_ACC_W'(value);
    return value == '0 || 32'(smo_ssor_pkg::ssor_bitlen(64'(magnitude))) + 32'(shift) <= 62;
  endfunction

  logic s1_terms_fit;
  always_comb begin
    s1_terms_fit = 1'b1;
    for (int unsigned b = 0; b < SMO_LAYERS; b++) begin
      if (!fits(
              smo_ssor.u_fmt.s1_first_q[b].re, smo_ssor.u_fmt.s1_first_shift_q[b]
          ) || !fits(
              smo_ssor.u_fmt.s1_first_q[b].im, smo_ssor.u_fmt.s1_first_shift_q[b]
          ) || !fits(
              SMO_ACC_W'(smo_ssor.u_fmt.s1_second_q[b].re), smo_ssor.u_fmt.s1_second_shift_q[b]
          ) || !fits(
              SMO_ACC_W'(smo_ssor.u_fmt.s1_second_q[b].im), smo_ssor.u_fmt.s1_second_shift_q[b]
          ))
        s1_terms_fit = 1'b0;
    end
  end

  a_sum_fits :
  assert property (@(posedge clk) disable iff (!rst_n) smo_ssor.u_fmt.s1_q.valid |-> s1_terms_fit)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ssor: assertion failed");
  end

  // Configuration observed only on a transfer
  logic unused_cfg;
  assign unused_cfg = ^{jobq_ldl_cfg_valid, jobq_ldl_cfg_ready, jobq_ldl_cfg};

endmodule

bind smo_ssor smo_ssor_chk u_chk (.*);
