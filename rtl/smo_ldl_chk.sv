// Assertions on the streams and invariants of smo_ldl
module smo_ldl_chk
  import smo_pkg::*;
  import smo_ldl_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic jobq_ldl_cfg_valid,
    input logic jobq_ldl_cfg_ready,
    input smo_job_cfg_t jobq_ldl_cfg,
    input logic ldl_seq_whiten_valid,
    input logic ldl_seq_whiten_ready,
    input smo_whiten_t ldl_seq_whiten,
    input logic seq_ldl_gram_valid,
    input logic seq_ldl_gram_ready,
    input smo_gram_t seq_ldl_gram,
    input logic ldl_seq_minv_valid,
    input logic ldl_seq_minv_ready,
    input smo_minv_row_t ldl_seq_minv,
    input logic ldl_sinr_stat_valid,
    input logic ldl_sinr_stat_ready,
    input smo_layer_stat_t ldl_sinr_stat,
    input logic sinr_ldl_req_valid,
    input logic sinr_ldl_req_ready,
    input smo_scalar_req_t sinr_ldl_req,
    input logic ldl_sinr_rsp_valid,
    input smo_scalar_rsp_t ldl_sinr_rsp,
    input logic ssor_ldl_req_valid,
    input logic ssor_ldl_req_ready,
    input smo_scalar_req_t ssor_ldl_req,
    input logic ldl_ssor_rsp_valid,
    input smo_scalar_rsp_t ldl_ssor_rsp,
    input logic prec_ldl_req_valid,
    input logic prec_ldl_req_ready,
    input smo_scalar_req_t prec_ldl_req,
    input logic ldl_prec_rsp_valid,
    input smo_scalar_rsp_t ldl_prec_rsp
);

  localparam bit PREC = PRECODER;

  // Outputs hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_seq_whiten_valid && !ldl_seq_whiten_ready |=> ldl_seq_whiten_valid && $stable(
      ldl_seq_whiten
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_seq_minv_valid && !ldl_seq_minv_ready |=> ldl_seq_minv_valid && $stable(
      ldl_seq_minv
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_sinr_stat_valid && !ldl_sinr_stat_ready |=> ldl_sinr_stat_valid && $stable(
      ldl_sinr_stat
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end

  // Inputs hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   jobq_ldl_cfg_valid && !jobq_ldl_cfg_ready |=> jobq_ldl_cfg_valid && $stable(
      jobq_ldl_cfg
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_ldl_gram_valid && !seq_ldl_gram_ready |=> seq_ldl_gram_valid && $stable(
      seq_ldl_gram
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
                   sinr_ldl_req_valid && !sinr_ldl_req_ready |=> sinr_ldl_req_valid && $stable(
      sinr_ldl_req
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
                   ssor_ldl_req_valid && !ssor_ldl_req_ready |=> ssor_ldl_req_valid && $stable(
      ssor_ldl_req
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end
  if (PREC) begin : g_prec_hold
    assert property (@(posedge clk) disable iff (!rst_n)
                     prec_ldl_req_valid && !prec_ldl_req_ready |=> prec_ldl_req_valid && $stable(
        prec_ldl_req
    ))
    else begin
      smo_chk_pkg::failed();
      $error("smo_ldl: assertion failed");
    end
  end else begin : g_prec_absent
    a_prec_port_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !prec_ldl_req_ready && !ldl_prec_rsp_valid)
    else begin
      smo_chk_pkg::failed();
      $error("smo_ldl: assertion failed");
    end
  end

  // Gram entries are upper triangle, and a PRB has one to eight layers
  assert property (@(posedge clk) disable iff (!rst_n) seq_ldl_gram_valid |-> seq_ldl_gram.row <= seq_ldl_gram.col)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_ldl_gram_valid |-> seq_ldl_gram.n_layers inside {[1 : SMO_LAYERS]})
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end

  // Rows of a PRB leave in order, erased rows are zero, and the scoreboard never loses an operation
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_seq_minv_valid && ldl_seq_minv_ready && !ldl_seq_minv.last
                   |=> !ldl_seq_minv_valid || ldl_seq_minv.row == $past(
      ldl_seq_minv.row
  ) + 1'b1)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_seq_minv_valid && ldl_seq_minv.erased |-> ldl_seq_minv.value == '0 && ldl_seq_minv.beta == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_sinr_stat_valid && ldl_sinr_stat.erased |-> ldl_sinr_stat.sinr == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end
  assert property (@(posedge clk) disable iff (!rst_n) smo_ldl.in_flight_q <= 7'd40)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end

  // Every row of M has its own exponent: a row that is not zero peaks in [2^14, 2^15) against it, and a row of
  // zeros has exponent 0
  logic minv_row_peak;

  always_comb begin
    minv_row_peak = 1'b0;
    for (int col = 0; col < SMO_LAYERS; col++) begin
      minv_row_peak |= $signed(ldl_seq_minv.value[col].re) >= 16'sd16384 || $signed(
          ldl_seq_minv.value[col].re) <= -16'sd16384 || $signed(ldl_seq_minv.value[col].im) >=
          16'sd16384 || $signed(ldl_seq_minv.value[col].im) <= -16'sd16384;
    end
  end

  a_row_exponent :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_seq_minv_valid |-> (ldl_seq_minv.value == '0) ? ldl_seq_minv.exponent == '0 : minv_row_peak)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end

  // A kept row of a detection PRB has em_i in [-13, 39], whatever its column shifts. The bounds are compared
  // one by one, because in a concurrent assertion Verilator 5.052 finds a signed 8-bit 22 outside
  // {[-13 : 39]}.
  logic signed [SMO_MEXP_W-1:0] minv_exponent;
  logic                         minv_kept_row;
  logic                         minv_exponent_in_range;

  assign minv_exponent = ldl_seq_minv.exponent;
  assign minv_kept_row = !smo_ldl.prb_precode_q && !ldl_seq_minv.erased && ldl_seq_minv.value != '0;
  assign minv_exponent_in_range = minv_exponent >= -8'sd13 && minv_exponent <= 8'sd39;

  a_row_exponent_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_seq_minv_valid && minv_kept_row |-> minv_exponent_in_range)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end

  // Column shifts: the same on every Gram entry of a PRB, and zero at and above the layer count
  logic           gram_open_q;
  ldl_col_shift_t gram_shift_q;
  logic           gram_shift_unused_zero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_open_q  <= 1'b0;
      gram_shift_q <= '0;
    end else if (seq_ldl_gram_valid && seq_ldl_gram_ready) begin
      gram_open_q  <= !seq_ldl_gram.last;
      gram_shift_q <= seq_ldl_gram.col_shift;
    end
  end

  always_comb begin
    gram_shift_unused_zero = 1'b1;
    for (int col = 0; col < SMO_LAYERS; col++) begin
      if (col >= int'(seq_ldl_gram.n_layers) && seq_ldl_gram.col_shift[col] != '0)
        gram_shift_unused_zero = 1'b0;
    end
  end

  a_gram_shift_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seq_ldl_gram_valid && gram_open_q |-> seq_ldl_gram.col_shift == gram_shift_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end
  a_gram_shift_unused_zero :
  assert property (@(posedge clk) disable iff (!rst_n) seq_ldl_gram_valid |-> gram_shift_unused_zero)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end

  // Whitening: when a detection job's factors leave, no port lies below the floor, and kmin is at or above it
  // when a port is enabled
  logic whiten_floored;

  always_comb begin
    whiten_floored = !smo_ldl.u_whiten.any_port_q ||
        smo_ldl.u_whiten.kmin_q >= smo_ldl.u_whiten.floor_k;
    for (int port = 0; port < SMO_PORTS; port++) begin
      whiten_floored &= smo_ldl.u_whiten.port_k_q[port] >= smo_ldl.u_whiten.floor_k;
    end
  end

  a_whiten_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_seq_whiten_valid && !smo_ldl.u_whiten.whiten_prog_precode_q[ldl_seq_whiten.slot] |-> whiten_floored)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end

  // Pivots: after the floor every pivot is at least one (alpha in a precoding PRB), and the raw pivot p is
  // unreliable when it is zero, negative or subnormal, or when p * 2^12 < A_jj
  logic        pivot_test;
  logic [ 8:0] pivot_exp_scaled;
  logic [31:0] pivot_raw;
  logic [31:0] pivot_diag;
  logic        pivot_low;

  assign pivot_test = (smo_ldl.recip_pre_q == LDL_PRE_FLOOR);
  assign pivot_raw = smo_ldl.recip_src_q;
  assign pivot_diag = smo_ldl.recip_aux_q;
  assign pivot_exp_scaled = {1'b0, pivot_raw[30:23]} + 9'd12;
  assign pivot_low = pivot_raw[31] || pivot_raw[30:23] == 8'd0 ||
      pivot_exp_scaled < {1'b0, pivot_diag[30:23]} ||
      (pivot_exp_scaled == {1'b0, pivot_diag[30:23]} && pivot_raw[22:0] < pivot_diag[22:0]);

  logic [31:0] pivot_floor;
  assign pivot_floor = smo_ldl.prb_precode_q ? smo_ldl.prb_floor_q : 32'h3F80_0000;

  a_pivot_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pivot_test |-> !smo_ldl.recip_operand[31] && smo_ldl.recip_operand[30:0] >= pivot_floor[30:0])
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end
  a_pivot_reliability :
  assert property (@(posedge clk) disable iff (!rst_n) pivot_test |-> smo_ldl.recip_unreliable == pivot_low)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end

  // Gain cap: a' above recip(A_ii) * 2^12, taken here as an exponent difference of more than 12 or of 12 with
  // a larger fraction
  logic               gain_test;
  logic        [31:0] gain_raw;
  logic        [31:0] gain_floor;
  logic signed [ 9:0] gain_exp_diff;
  logic               gain_high;

  assign gain_test = (smo_ldl.recip_pre_q == LDL_PRE_CLAMP);
  assign gain_raw = smo_ldl.recip_src_q;
  assign gain_floor = smo_ldl.recip_aux_q;
  assign gain_exp_diff = $signed({2'b0, gain_raw[30:23]}) - $signed({2'b0, gain_floor[30:23]});
  assign gain_high = !gain_raw[31] &&
      (gain_exp_diff > 10'sd12 || (gain_exp_diff == 10'sd12 && gain_raw[22:0] > gain_floor[22:0]));

  a_gain_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gain_test |-> smo_ldl.recip_overgain == (gain_high && !smo_ldl.prb_precode_q))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end

  // A precoding PRB sends no statistic, and its rows carry beta 0
  a_prec_no_stat :
  assert property (@(posedge clk) disable iff (!rst_n) smo_ldl.prb_precode_q |-> !ldl_sinr_stat_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end
  a_prec_beta_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_seq_minv_valid && smo_ldl.prb_precode_q |-> ldl_seq_minv.beta == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end

  // Every operand and destination of a lane lies in that lane's bank, because the register file gives a lane
  // no path to other entries and such an access would read zero or write nowhere
  function automatic logic in_lane_view(input int lane, input ldl_addr_t addr,
                                        input logic column_only);
    unique case (addr.bank)
      LDL_BANK_S, LDL_BANK_N, LDL_BANK_P, LDL_BANK_B: begin
        if (addr.index >= 7'(LDL_TRI)) return 1'b0;
        return column_only ? ldl_lane_col_entry(
            lane, int'(addr.index)
        ) : ldl_lane_entry(
            lane, int'(addr.index)
        );
      end
      LDL_BANK_LAYER: return !column_only && int'(addr.index[2:0]) % LDL_LANES == lane;
      default: return 1'b1;
    endcase
  endfunction

  logic lane_view_ok;

  always_comb begin
    lane_view_ok = 1'b1;
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      if (smo_ldl.group_q.lane[lane].valid) begin
        if (!in_lane_view(
                lane, smo_ldl.group_q.lane[lane].c, 1'b1
            ) || !in_lane_view(
                lane, smo_ldl.group_q.lane[lane].b, 1'b0
            ) || !in_lane_view(
                lane, smo_ldl.group_q.lane[lane].dst, 1'b0
            )) begin
          lane_view_ok = 1'b0;
        end
        if (!smo_ldl.group_q.lane[lane].a_shared &&
            smo_ldl.group_q.lane[lane].a.bank inside {LDL_BANK_S, LDL_BANK_N, LDL_BANK_P, LDL_BANK_B}) begin
          lane_view_ok = 1'b0;
        end
        if (!smo_ldl.group_q.lane[lane].a_shared && !in_lane_view(
                lane, smo_ldl.group_q.lane[lane].a, 1'b0
            )) begin
          lane_view_ok = 1'b0;
        end
      end
    end
  end

  a_lane_view :
  assert property (@(posedge clk) disable iff (!rst_n) smo_ldl.group_q.valid |-> lane_view_ok);

  // The reciprocal unit reads and writes only diagonal entries and scalars
  function automatic logic in_recip_view(input ldl_addr_t addr);
    if (addr.bank inside {LDL_BANK_S, LDL_BANK_N, LDL_BANK_P, LDL_BANK_B}) begin
      return addr.index < 7'(LDL_TRI) && ldl_diag_entry(int'(addr.index));
    end
    return 1'b1;
  endfunction

  a_recip_view :
  assert property (@(posedge clk) disable iff (!rst_n)
                   smo_ldl.group_q.recip.valid |-> in_recip_view(
      smo_ldl.group_q.recip.src
  ) && in_recip_view(
      smo_ldl.group_q.recip.aux
  ) && in_recip_view(
      smo_ldl.group_q.recip.dst
  ) && in_recip_view(
      smo_ldl.group_q.recip.side
  ));

  // A c_Q constant is read only once the gain test of every layer has landed
  logic cq_read;

  always_comb begin
    cq_read = 1'b0;
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      if (smo_ldl.group_q.lane[lane].valid && smo_ldl.group_q.lane[lane].b.bank == LDL_BANK_CONST &&
          smo_ldl.group_q.lane[lane].b.index[6:3] == 4'(LDL_CONST_CQ >> 3)) begin
        cq_read = 1'b1;
      end
    end
  end

  a_erasure_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   smo_ldl.fire && cq_read |-> (smo_ldl.pend_layer_q[int'(LDL_SC_GAIN)*8+:8] == '0))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end

  // The lambda of a transform-precoded layer is written only once every cap test has landed, because it reads
  // the erased flags directly, and its row leaves with beta 0
  logic [LDL_LANES-1:0] tp_lambda_write;

  always_comb begin
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      tp_lambda_write[lane] = smo_ldl.lane_done[lane].valid && !smo_ldl.lane_done[lane].service &&
          !smo_ldl.prb_precode_q && smo_ldl.lane_done[lane].dst.bank == LDL_BANK_LAYER &&
          smo_ldl.lane_done[lane].dst.index[6:3] == LDL_SC_LAM &&
          smo_ldl.layer_ctx_q[smo_ldl.lane_done[lane].dst.index[2:0]].tp;
    end
  end

  a_tp_lambda_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   |tp_lambda_write |-> (smo_ldl.pend_layer_q[int'(LDL_SC_GAIN)*8+:8] == '0))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end
  a_tp_beta_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_seq_minv_valid && smo_ldl.layer_ctx_q[ldl_seq_minv.row].tp |-> ldl_seq_minv.beta == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end

  // The last row of a detection PRB leaves only after smo_sinr has taken the PRB's last statistic
  logic                      stats_in_q;
  smo_slot_t                 stats_slot_q;
  logic      [SMO_PRB_W-1:0] stats_prb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_in_q   <= 1'b0;
      stats_slot_q <= '0;
      stats_prb_q  <= '0;
    end else begin
      if (ldl_seq_minv_valid && ldl_seq_minv_ready && ldl_seq_minv.last) stats_in_q <= 1'b0;
      if (ldl_sinr_stat_valid && ldl_sinr_stat_ready && ldl_sinr_stat.last) begin
        stats_in_q   <= 1'b1;
        stats_slot_q <= ldl_sinr_stat.slot;
        stats_prb_q  <= ldl_sinr_stat.prb;
      end
    end
  end

  a_last_row_after_stats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ldl_seq_minv_valid && ldl_seq_minv.last && !smo_ldl.prb_precode_q
                   |-> stats_in_q && stats_slot_q == ldl_seq_minv.slot
                   && stats_prb_q == ldl_seq_minv.prb)
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end

  // Service responses are known and come back in request order for each requester
  assert property (@(posedge clk) disable iff (!rst_n) ldl_sinr_rsp_valid |-> !$isunknown(
      ldl_sinr_rsp
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end
  assert property (@(posedge clk) disable iff (!rst_n) ldl_ssor_rsp_valid |-> !$isunknown(
      ldl_ssor_rsp
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_ldl: assertion failed");
  end

  localparam int REQUESTERS = PREC ? 3 : 2;
  localparam int ORDER_DEPTH = 16;
  localparam int WAIT_LIMIT = 16;

  logic [REQUESTERS-1:0] req_take;
  logic [REQUESTERS-1:0][3:0] req_tag;
  logic [REQUESTERS-1:0] rsp_valid;
  logic [REQUESTERS-1:0][3:0] rsp_tag;
  logic [REQUESTERS-1:0][ORDER_DEPTH-1:0][3:0] order_tag_q;
  logic [REQUESTERS-1:0][4:0] order_count_q;

  assign req_take[LDL_REQ_SINR]  = sinr_ldl_req_valid && sinr_ldl_req_ready;
  assign req_take[LDL_REQ_SSOR]  = ssor_ldl_req_valid && ssor_ldl_req_ready;
  assign req_tag[LDL_REQ_SINR]   = sinr_ldl_req.tag;
  assign req_tag[LDL_REQ_SSOR]   = ssor_ldl_req.tag;
  assign rsp_valid[LDL_REQ_SINR] = ldl_sinr_rsp_valid;
  assign rsp_valid[LDL_REQ_SSOR] = ldl_ssor_rsp_valid;
  assign rsp_tag[LDL_REQ_SINR]   = ldl_sinr_rsp.tag;
  assign rsp_tag[LDL_REQ_SSOR]   = ldl_ssor_rsp.tag;

  if (PREC) begin : g_prec_order
    assign req_take[LDL_REQ_PREC]  = prec_ldl_req_valid && prec_ldl_req_ready;
    assign req_tag[LDL_REQ_PREC]   = prec_ldl_req.tag;
    assign rsp_valid[LDL_REQ_PREC] = ldl_prec_rsp_valid;
    assign rsp_tag[LDL_REQ_PREC]   = ldl_prec_rsp.tag;

    assert property (@(posedge clk) disable iff (!rst_n) ldl_prec_rsp_valid |-> !$isunknown(
        ldl_prec_rsp
    ))
    else begin
      smo_chk_pkg::failed();
      $error("smo_ldl: assertion failed");
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_tag_q   <= '0;
      order_count_q <= '0;
    end else begin
      for (int req = 0; req < REQUESTERS; req++) begin
        logic [4:0] count;
        count = order_count_q[req];
        if (rsp_valid[req] && count != 5'd0) begin
          for (int entry = 0; entry < ORDER_DEPTH - 1; entry++) begin
            order_tag_q[req][entry] <= order_tag_q[req][entry+1];
          end
          count = count - 5'd1;
        end
        if (req_take[req] && count < 5'(ORDER_DEPTH)) begin
          order_tag_q[req][count[3:0]] <= req_tag[req];
          count = count + 5'd1;
        end
        order_count_q[req] <= count;
      end
    end
  end

  for (genvar req = 0; req < REQUESTERS; req++) begin : g_order
    a_rsp_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rsp_valid[req] |-> order_count_q[req] != 5'd0 && rsp_tag[req] == order_tag_q[req][0])
    else begin
      smo_chk_pkg::failed();
      $error("smo_ldl: assertion failed");
    end
    a_order_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
                     req_take[req] && !rsp_valid[req] |-> order_count_q[req] < 5'(ORDER_DEPTH))
    else begin
      smo_chk_pkg::failed();
      $error("smo_ldl: assertion failed");
    end
  end

  // A buffered request waits only for the program, the whitening and its own earlier responses. Cycles in
  // which the unit it needs is taken do not count, so the limit holds whatever the program does.
  logic [REQUESTERS-1:0][4:0] srv_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srv_wait_q <= '0;
    end else begin
      for (int req = 0; req < REQUESTERS; req++) begin
        logic to_recip;
        logic unit_taken;
        to_recip = smo_ldl.u_service.srv_req_q[req].op inside {SMO_SCALAR_RECIP, SMO_SCALAR_RSQRT};
        unit_taken = to_recip ? (smo_ldl.fire && smo_ldl.group_q.recip.valid) || smo_ldl.whiten_recip_issue :
            smo_ldl.group_q.lane[LDL_LANES-1].valid;
        if (!smo_ldl.u_service.srv_valid_q[req] || smo_ldl.u_service.srv_issued[req]) begin
          srv_wait_q[req] <= '0;
        end else if (!unit_taken && srv_wait_q[req] != 5'h1F) begin
          srv_wait_q[req] <= srv_wait_q[req] + 5'd1;
        end
      end
    end
  end

  for (genvar req = 0; req < REQUESTERS; req++) begin : g_wait
    a_service_no_starve :
    assert property (@(posedge clk) disable iff (!rst_n) srv_wait_q[req] < 5'(WAIT_LIMIT))
    else begin
      smo_chk_pkg::failed();
      $error("smo_ldl: assertion failed");
    end
  end

endmodule

bind smo_ldl smo_ldl_chk #(.PRECODER(PRECODER)) u_chk (.*);
