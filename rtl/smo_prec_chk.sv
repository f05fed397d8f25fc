// Assertions on the streams, bursts, credits and end-of-job order of smo_prec
module smo_prec_chk
  import smo_pkg::*;
  import smo_ldl_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            jobq_ldl_cfg_valid,
    input logic            jobq_ldl_cfg_ready,
    input smo_job_cfg_t    jobq_ldl_cfg,
    input logic            seq_prec_norm_valid,
    input logic            seq_prec_norm_ready,
    input smo_prec_norm_t  seq_prec_norm,
    input logic            prec_seq_scale_valid,
    input logic            prec_seq_scale_ready,
    input smo_prec_scale_t prec_seq_scale,
    input logic            seq_prec_out_valid,
    input smo_prec_out_t   seq_prec_out,
    input logic            prec_seq_credit,
    input logic            prec_seq_eoj_done,
    input logic            prec_ldl_req_valid,
    input logic            prec_ldl_req_ready,
    input smo_scalar_req_t prec_ldl_req,
    input logic            ldl_prec_rsp_valid,
    input smo_scalar_rsp_t ldl_prec_rsp,
    input logic            prec_wr_grid_valid,
    input logic            prec_wr_grid_ready,
    input smo_grid_beat_t  prec_wr_grid
);

  localparam int unsigned PAGE_BEATS = 4096 / SMO_BEAT_BYTES;
  localparam int unsigned COUNT_W = 8;

  // Outputs hold until taken
  a_scale_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prec_seq_scale_valid && !prec_seq_scale_ready |=> prec_seq_scale_valid && $stable(
      prec_seq_scale
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prec_ldl_req_valid && !prec_ldl_req_ready |=> prec_ldl_req_valid && $stable(
      prec_ldl_req
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end
  a_grid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prec_wr_grid_valid && !prec_wr_grid_ready |=> prec_wr_grid_valid && $stable(
      prec_wr_grid
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end

  // Inputs hold until taken
  a_norm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_prec_norm_valid && !seq_prec_norm_ready |=> seq_prec_norm_valid && $stable(
      seq_prec_norm
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end
  a_norm_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_prec_norm_valid |-> 32'(seq_prec_norm.n_layers) <= SMO_LAYERS)
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end

  // Scalar service requests and tags
  logic [15:0] tag_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_waiting_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < 16; tag++) begin
        if (prec_ldl_req_valid && prec_ldl_req_ready && prec_ldl_req.tag == 4'(tag)) begin
          tag_waiting_q[tag] <= 1'b1;
        end else if (ldl_prec_rsp_valid && ldl_prec_rsp.tag == 4'(tag)) begin
          tag_waiting_q[tag] <= 1'b0;
        end
      end
    end
  end

  a_req_rsqrt :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prec_ldl_req_valid |-> prec_ldl_req.op == SMO_SCALAR_RSQRT && !prec_ldl_req.a[31]
                   && prec_ldl_req.a[30:23] != 8'd0 && prec_ldl_req.a[30:23] != 8'd255)
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end
  a_req_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prec_ldl_req_valid && prec_ldl_req_ready |-> !tag_waiting_q[prec_ldl_req.tag])
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end
  a_rsp_tag_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_prec_rsp_valid |-> tag_waiting_q[ldl_prec_rsp.tag])
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end
  a_rsp_below_one :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_prec_rsp_valid |-> !ldl_prec_rsp.result[31] && ldl_prec_rsp.result[30:23] <= 8'd126
                   && ldl_prec_rsp.result[30:23] >= 8'd127 - 8'(SMO_NORM_W))
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end

  // Burst framing and 4 KiB pages
  logic in_burst_q;
  logic [SMO_AXI_LEN_W-1:0] beats_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_burst_q   <= 1'b0;
      beats_left_q <= '0;
    end else if (prec_wr_grid_valid && prec_wr_grid_ready) begin
      in_burst_q   <= !prec_wr_grid.last;
      beats_left_q <= prec_wr_grid.first ? prec_wr_grid.len : beats_left_q - 1'b1;
    end
  end

  a_burst_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prec_wr_grid_valid |-> prec_wr_grid.first == !in_burst_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end
  a_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prec_wr_grid_valid && prec_wr_grid.first |-> prec_wr_grid.addr[5:0] == '0
                   && 32'(prec_wr_grid.len) < SMO_GRID_BURST_BEATS
                   && 32'(prec_wr_grid.addr[11:6]) + 32'(prec_wr_grid.len) < PAGE_BEATS)
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end
  a_burst_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prec_wr_grid_valid |-> prec_wr_grid.last == (prec_wr_grid.first ? prec_wr_grid.len == '0
                                                               : beats_left_q == 8'd1))
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end

  // Credit accounting
  logic [COUNT_W-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + COUNT_W'(seq_prec_out_valid) - COUNT_W'(prec_seq_credit);
    end
  end

  a_credit_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prec_seq_credit |-> held_q != '0 || seq_prec_out_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end
  a_items_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_q) <= SMO_PREC_CREDITS)
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end

  // End-of-job pulses
  logic [COUNT_W-1:0] eoj_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eoj_open_q <= '0;
    end else begin
      eoj_open_q <= eoj_open_q + COUNT_W'(seq_prec_out_valid && seq_prec_out.eoj)
          - COUNT_W'(prec_seq_eoj_done);
    end
  end

  a_eoj_owed :
  assert property (@(posedge clk) disable iff (!rst_n) prec_seq_eoj_done |-> eoj_open_q != '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end

  // Items of a run arrive in array order, and the staging never overruns
  a_item_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   smo_prec.u_grid.fill_data |-> {smo_prec.u_grid.s1_re_q, smo_prec.u_grid.s1_word_q}
                   == (smo_prec.u_grid.fill_start ? 6'd0 : 6'(smo_prec.u_grid.fill_count_q)))
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end
  a_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   smo_prec.u_grid.fill_complete |-> !smo_prec.u_grid.complete_q[smo_prec.u_grid.fill_buf_q])
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end
  a_runs_pending :
  assert property (@(posedge clk) disable iff (!rst_n) smo_prec.u_grid.runs_pending_q <= 2'd2)
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end
  a_credit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(smo_prec.u_grid.credit_q) <= SMO_PREC_CREDITS)
  else begin
    smo_chk_pkg::failed();
    $error("smo_prec: assertion failed");
  end

  // Configuration and scale fields are watched by the testbench
  logic unused_signals;
  assign unused_signals = ^{jobq_ldl_cfg_valid, jobq_ldl_cfg_ready, jobq_ldl_cfg, prec_seq_scale};

endmodule

bind smo_prec smo_prec_chk u_chk (.*);
