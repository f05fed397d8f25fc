// Assertions on the TP scalars of smo_sinr_tp
module smo_sinr_tp_chk
  import smo_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic order_push,
    // Only the slot of the configuration is read
    /* verilator lint_off UNUSEDSIGNAL */
    input smo_rpt_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic release_go,
    input smo_slot_t [1:0] order_q,
    input logic [1:0] order_valid_q,
    input logic [4:0] chain_step_q,
    input logic [SMO_FP_W-1:0] tmp_q,
    input logic [7:0] lam_m_exponent_q,
    input logic sinr_idft_scal_valid,
    input logic idft_sinr_scal_ready,
    input smo_tp_scal_t sinr_idft_scal
);

  localparam logic [4:0] STEP_SEND = 5'd21;

  // Two jobs at most wait for the unit
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> !order_valid_q[1] || release_go)
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr_tp: assertion failed");
  end

  // eL = 141 - (biased exponent of lam_m) fits its six bits
  a_el_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chain_step_q == STEP_SEND && tmp_q[30:23] != 8'd0
                   |-> lam_m_exponent_q >= 8'd78 && lam_m_exponent_q <= 8'd141)
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr_tp: assertion failed");
  end

  // A nonzero start lies from 9949 to 19897
  a_x0_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sinr_idft_scal_valid |-> sinr_idft_scal.x0 == '0
                   || (sinr_idft_scal.x0 >= 15'd9949 && sinr_idft_scal.x0 <= 15'd19897))
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr_tp: assertion failed");
  end

  // The job tag of an item names the owning job, because no two jobs of one slot are ever in the order
  a_one_job_a_slot :
  assert property (@(posedge clk) disable iff (!rst_n) &order_valid_q |-> order_q[0] != order_q[1])
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr_tp: assertion failed");
  end

  // Every new item carries the tag of the last job with TP records configured in its slot, counted here
  logic [SMO_SLOTS-1:0] cfg_tag_q;
  logic scal_valid_q;
  logic scal_ready_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_tag_q <= '0;
      scal_valid_q <= 1'b0;
      scal_ready_q <= 1'b0;
    end else begin
      if (order_push) cfg_tag_q[cfg.slot] <= !cfg_tag_q[cfg.slot];
      scal_valid_q <= sinr_idft_scal_valid;
      scal_ready_q <= idft_sinr_scal_ready;
    end
  end

  a_item_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sinr_idft_scal_valid && (!scal_valid_q || scal_ready_q)
                   |-> sinr_idft_scal.job_tag == cfg_tag_q[sinr_idft_scal.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr_tp: assertion failed");
  end

  // Items of one job leave in UE order
  logic [SMO_SLOTS-1:0] sent_q;
  logic [SMO_SLOTS-1:0][SMO_UE_W-1:0] last_ue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
      last_ue_q <= '0;
    end else begin
      if (sinr_idft_scal_valid && idft_sinr_scal_ready) begin
        sent_q[sinr_idft_scal.slot] <= 1'b1;
        last_ue_q[sinr_idft_scal.slot] <= sinr_idft_scal.ue;
      end
      if (order_push) sent_q[cfg.slot] <= 1'b0;
    end
  end

  a_ue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sinr_idft_scal_valid && idft_sinr_scal_ready && sent_q[sinr_idft_scal.slot]
                   |-> sinr_idft_scal.ue > last_ue_q[sinr_idft_scal.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_sinr_tp: assertion failed");
  end

endmodule

bind smo_sinr_tp smo_sinr_tp_chk u_chk (
    .*,
    .chain_step_q(5'(chain_step_q))
);
