// Assertions on the streams and invariants of smo_sinr
module smo_sinr_chk
  import smo_pkg::*;
  import smo_ldl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic jobq_sinr_cfg_valid,
    input logic jobq_sinr_cfg_ready,
    input smo_rpt_cfg_t jobq_sinr_cfg,
    input logic ldl_sinr_stat_valid,
    input logic ldl_sinr_stat_ready,
    input smo_layer_stat_t ldl_sinr_stat,
    input logic demap_sinr_evm_valid,
    input logic demap_sinr_evm_ready,
    input smo_evm_t demap_sinr_evm,
    input logic sinr_ldl_req_valid,
    input logic sinr_ldl_req_ready,
    input smo_scalar_req_t sinr_ldl_req,
    input logic ldl_sinr_rsp_valid,
    input smo_scalar_rsp_t ldl_sinr_rsp,
    input logic sinr_wr_rpt_valid,
    input logic sinr_wr_rpt_ready,
    input smo_rpt_wr_t sinr_wr_rpt,
    input logic [SMO_SLOTS-1:0] slot_report_q,
    input logic [1:0] queue_valid_q,
    input logic queue_push,
    input logic [SMO_SLOTS-1:0] eoj_mark,
    input logic stat_skid_valid_q,
    input smo_layer_stat_t stat_skid_q,
    input logic queue_pop,
    input logic rpt_start,
    input logic slot_adding,
    input logic retire_go,
    input logic [SMO_REPORT_W:0] rpt_retire_q,
    input logic [SMO_REPORT_W:0] rpt_count_q,
    input logic sinr_idft_scal_valid,
    input logic idft_sinr_scal_ready,
    input smo_tp_scal_t sinr_idft_scal
);

  logic cfg_take;
  logic stat_take;
  logic evm_take;
  logic req_take;
  logic rpt_take;

  assign cfg_take  = jobq_sinr_cfg_valid && jobq_sinr_cfg_ready;
  assign stat_take = ldl_sinr_stat_valid && ldl_sinr_stat_ready;
  assign evm_take  = demap_sinr_evm_valid && demap_sinr_evm_ready;
  assign req_take  = sinr_ldl_req_valid && sinr_ldl_req_ready;
  assign rpt_take  = sinr_wr_rpt_valid && sinr_wr_rpt_ready;

  // Inputs hold until taken
  a_cfg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   jobq_sinr_cfg_valid && !jobq_sinr_cfg_ready |=> jobq_sinr_cfg_valid && $stable(
      jobq_sinr_cfg
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end
  a_stat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_sinr_stat_valid && !ldl_sinr_stat_ready |=> ldl_sinr_stat_valid && $stable(
      ldl_sinr_stat
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end
  a_evm_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   demap_sinr_evm_valid && !demap_sinr_evm_ready |=> demap_sinr_evm_valid
                   && $stable(
      demap_sinr_evm
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end

  // Outputs hold until taken
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sinr_ldl_req_valid && !sinr_ldl_req_ready |=> sinr_ldl_req_valid && $stable(
      sinr_ldl_req
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end
  a_rpt_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sinr_wr_rpt_valid && !sinr_wr_rpt_ready |=> sinr_wr_rpt_valid && $stable(
      sinr_wr_rpt
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end

  // Scalar service: one operation per tag in flight, every response answers one
  logic [15:0] tag_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q <= '0;
    end else begin
      if (ldl_sinr_rsp_valid) tag_busy_q[ldl_sinr_rsp.tag] <= 1'b0;
      if (req_take) tag_busy_q[sinr_ldl_req.tag] <= 1'b1;
    end
  end

  a_req_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> !tag_busy_q[sinr_ldl_req.tag])
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end
  a_rsp_tag_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ldl_sinr_rsp_valid |-> tag_busy_q[ldl_sinr_rsp.tag])
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end
  a_req_op :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sinr_ldl_req_valid && sinr_ldl_req.tag[1:0] != 2'd3
                   |-> sinr_ldl_req.op inside {SMO_SCALAR_MUL, SMO_SCALAR_RECIP})
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end

  // Every statistic and sample of a job arrives before its end-of-job item
  logic [SMO_SLOTS-1:0] eoj_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eoj_seen_q <= '0;
    end else begin
      if (evm_take && demap_sinr_evm.eoj) eoj_seen_q[demap_sinr_evm.slot] <= 1'b1;
      if (cfg_take) eoj_seen_q[jobq_sinr_cfg.slot] <= 1'b0;
    end
  end

  a_stat_before_eoj :
  assert property (@(posedge clk) disable iff (!rst_n) stat_take |-> !eoj_seen_q[ldl_sinr_stat.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end
  a_evm_before_eoj :
  assert property (@(posedge clk) disable iff (!rst_n)
                   evm_take |-> !eoj_seen_q[demap_sinr_evm.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end
  a_report_after_stats :
  assert property (@(posedge clk) disable iff (!rst_n) rpt_start |-> !slot_adding)
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end

  // A job's end reaches the report queue and smo_sinr_tp only after its last statistic has left the skid register
  a_eoj_after_skid :
  assert property (@(posedge clk) disable iff (!rst_n) !(stat_skid_valid_q && eoj_mark[stat_skid_q.slot]))
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: end-of-job item passed a statistic of its slot in the skid register");
  end

  // TP scalars hold until taken
  a_scal_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sinr_idft_scal_valid && !idft_sinr_scal_ready |=> sinr_idft_scal_valid && $stable(
      sinr_idft_scal
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end

  a_cfg_not_reporting :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_take |-> !slot_report_q[jobq_sinr_cfg.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end

  // Report queue and engine
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_valid_q[1] || queue_pop)
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end
  a_retire_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) retire_go |-> rpt_retire_q < rpt_count_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end

  // Report beats are aligned and carry strobes; the done item carries none
  a_beat_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sinr_wr_rpt_valid && !sinr_wr_rpt.done |-> sinr_wr_rpt.addr[5:0] == '0
                   && sinr_wr_rpt.strb != '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end
  a_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sinr_wr_rpt_valid && sinr_wr_rpt.done |-> sinr_wr_rpt.strb == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end
  a_strb_records :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sinr_wr_rpt_valid |-> sinr_wr_rpt.strb == {
                     {16{sinr_wr_rpt.strb[48]}},
                     {16{sinr_wr_rpt.strb[32]}},
                     {16{sinr_wr_rpt.strb[16]}},
                     {16{sinr_wr_rpt.strb[0]}}
                   })
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end

  // One done item per end-of-job item
  int unsigned eoj_count_q;
  int unsigned done_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eoj_count_q  <= 0;
      done_count_q <= 0;
    end else begin
      if (evm_take && demap_sinr_evm.eoj) eoj_count_q <= eoj_count_q + 1;
      if (rpt_take && sinr_wr_rpt.done) done_count_q <= done_count_q + 1;
    end
  end

  a_done_after_eoj :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rpt_take && sinr_wr_rpt.done |-> done_count_q < eoj_count_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr: assertion failed");
  end

endmodule

bind smo_sinr smo_sinr_chk u_chk (.*);
