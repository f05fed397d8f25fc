// Scalar service for smo_sinr, smo_ssor and, in the precoder build, smo_prec. Each requester has a one-entry
// request buffer. A multiply or add is sent to lane 3 and a reciprocal or reciprocal square root to the
// reciprocal unit, in cycles the program and the whitening leave free, with round robin between the requesters.
// Each requester gets its responses in the order of its requests.
module smo_ldl_service
  import smo_pkg::*;
  import smo_ldl_pkg::*;
#(
    parameter bit PRECODER  = 1'b0,
    parameter int LANE_LAT  = 9,
    parameter int RECIP_LAT = 14
) (
    input logic clk,
    input logic rst_n,
    input logic sinr_ldl_req_valid,
    output logic sinr_ldl_req_ready,
    input smo_scalar_req_t sinr_ldl_req,
    output logic ldl_sinr_rsp_valid,
    output smo_scalar_rsp_t ldl_sinr_rsp,
    input logic ssor_ldl_req_valid,
    output logic ssor_ldl_req_ready,
    input smo_scalar_req_t ssor_ldl_req,
    output logic ldl_ssor_rsp_valid,
    output smo_scalar_rsp_t ldl_ssor_rsp,
    // The smo_prec port is unused without the precoder
    /* verilator lint_off UNUSEDSIGNAL */
    input logic prec_ldl_req_valid,
    input smo_scalar_req_t prec_ldl_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic prec_ldl_req_ready,
    output logic ldl_prec_rsp_valid,
    output smo_scalar_rsp_t ldl_prec_rsp,
    input logic prog_srv_lane_busy,
    output logic srv_lane_issue,
    output ldl_srv_id_t srv_lane_id,
    output logic [31:0] srv_lane_c,
    output logic [31:0] srv_lane_a,
    output logic [31:0] srv_lane_b,
    input logic prog_srv_recip_busy,
    output logic srv_recip_issue,
    output ldl_srv_recip_t srv_recip_info,
    output logic srv_recip_rsqrt,
    output logic [31:0] srv_recip_operand,
    input logic lane_srv_done,
    input ldl_srv_id_t lane_srv_id,
    input logic [31:0] lane_srv_result,
    input logic recip_srv_done,
    input ldl_srv_recip_t recip_srv_info,
    input logic [31:0] recip_srv_result
);

  localparam bit PREC = PRECODER;
  localparam int RSP_SLOTS = 16;
  localparam int REQUESTERS = PREC ? 3 : 2;
  localparam logic [31:0] FP_ONE = 32'h3F80_0000;

  logic            [REQUESTERS-1:0]                srv_valid_q;
  smo_scalar_req_t [REQUESTERS-1:0]                srv_req_q;
  logic            [REQUESTERS-1:0][RSP_SLOTS-1:0] rsp_busy_q;
  logic            [REQUESTERS-1:0]                srv_lane_ok;
  logic            [REQUESTERS-1:0]                srv_recip_ok;
  ldl_requester_t                                  srv_lane_pick;
  ldl_requester_t                                  srv_recip_pick;
  smo_scalar_req_t                                 srv_lane_req;
  // Only op, tag and a of the request picked for the reciprocal unit are used
  /* verilator lint_off UNUSEDSIGNAL */
  smo_scalar_req_t                                 srv_recip_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [           2:0]                srv_recip_op;
  logic            [           3:0]                srv_recip_tag;
  logic            [          31:0]                srv_recip_a;
  logic            [REQUESTERS-1:0]                srv_rsp_valid_q;
  smo_scalar_rsp_t [REQUESTERS-1:0]                srv_rsp_q;
  smo_scalar_req_t [REQUESTERS-1:0]                srv_in_req;
  logic            [REQUESTERS-1:0]                srv_in_valid;
  logic            [REQUESTERS-1:0]                srv_issued;

  assign sinr_ldl_req_ready = !srv_valid_q[LDL_REQ_SINR];
  assign ssor_ldl_req_ready = !srv_valid_q[LDL_REQ_SSOR];
  assign ldl_sinr_rsp_valid = srv_rsp_valid_q[LDL_REQ_SINR];
  assign ldl_sinr_rsp = srv_rsp_q[LDL_REQ_SINR];
  assign ldl_ssor_rsp_valid = srv_rsp_valid_q[LDL_REQ_SSOR];
  assign ldl_ssor_rsp = srv_rsp_q[LDL_REQ_SSOR];
  assign srv_in_valid[LDL_REQ_SINR] = sinr_ldl_req_valid;
  assign srv_in_valid[LDL_REQ_SSOR] = ssor_ldl_req_valid;
  assign srv_in_req[LDL_REQ_SINR] = sinr_ldl_req;
  assign srv_in_req[LDL_REQ_SSOR] = ssor_ldl_req;

  if (PREC) begin : g_prec_port
    assign prec_ldl_req_ready = !srv_valid_q[LDL_REQ_PREC];
    assign ldl_prec_rsp_valid = srv_rsp_valid_q[LDL_REQ_PREC];
    assign ldl_prec_rsp = srv_rsp_q[LDL_REQ_PREC];
    assign srv_in_valid[LDL_REQ_PREC] = prec_ldl_req_valid;
    assign srv_in_req[LDL_REQ_PREC] = prec_ldl_req;
  end else begin : g_no_prec_port
    assign prec_ldl_req_ready = 1'b0;
    assign ldl_prec_rsp_valid = 1'b0;
    assign ldl_prec_rsp = '0;
  end

  // A request may issue only if no earlier response of its requester is due later, so responses keep the
  // request order. A reciprocal is never overtaken, and a multiply or add waits while an earlier reciprocal of
  // its requester is due after it.
  always_comb begin
    for (int req = 0; req < REQUESTERS; req++) begin
      logic to_recip;
      to_recip = srv_req_q[req].op inside {SMO_SCALAR_RECIP, SMO_SCALAR_RSQRT};
      srv_lane_ok[req] = srv_valid_q[req] && !to_recip && (rsp_busy_q[req][RSP_SLOTS-1:LANE_LAT+1] == '0);
      srv_recip_ok[req] = srv_valid_q[req] && to_recip && !rsp_busy_q[req][RECIP_LAT+1];
    end
  end

  // Round robin between the requesters. With two, one pointer names the requester that wins a tie on either
  // unit, and it moves to the other requester whenever only one is served in a cycle. With three, each unit has
  // its own pointer, which moves past the winner on every issue. A shared pointer would not be fair there,
  // because a winner on the other unit could move it past a requester that lost.
  ldl_requester_t srv_lane_first;
  ldl_requester_t srv_recip_first;

  function automatic ldl_requester_t rr_pick(input logic [REQUESTERS-1:0] ok,
                                             input ldl_requester_t first);
    ldl_requester_t pick;
    int candidate;
    pick = first;
    for (int step = REQUESTERS - 1; step >= 0; step--) begin
      candidate = int'(first) + step;
      if (candidate >= REQUESTERS) candidate -= REQUESTERS;
      if (ok[candidate]) pick = ldl_requester_t'(candidate);
    end
    return pick;
  endfunction

  assign srv_lane_pick  = rr_pick(srv_lane_ok, srv_lane_first);
  assign srv_recip_pick = rr_pick(srv_recip_ok, srv_recip_first);

  if (PREC) begin : g_rr_three
    ldl_requester_t lane_first_q;
    ldl_requester_t recip_first_q;

    function automatic ldl_requester_t after(input ldl_requester_t winner);
      return (winner == ldl_requester_t'(REQUESTERS - 1)) ? '0 : winner + 2'd1;
    endfunction

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_first_q  <= '0;
        recip_first_q <= '0;
      end else begin
        if (srv_lane_issue) lane_first_q <= after(srv_lane_pick);
        if (srv_recip_issue) recip_first_q <= after(srv_recip_pick);
      end
    end

    assign srv_lane_first  = lane_first_q;
    assign srv_recip_first = recip_first_q;
  end else begin : g_rr_two
    logic favor_ssor_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        favor_ssor_q <= 1'b0;
      end else begin
        if (srv_issued[LDL_REQ_SINR] && !srv_issued[LDL_REQ_SSOR]) favor_ssor_q <= 1'b1;
        if (srv_issued[LDL_REQ_SSOR] && !srv_issued[LDL_REQ_SINR]) favor_ssor_q <= 1'b0;
      end
    end

    assign srv_lane_first  = {1'b0, favor_ssor_q};
    assign srv_recip_first = {1'b0, favor_ssor_q};
  end

  always_comb begin
    srv_lane_req  = srv_req_q[0];
    srv_recip_req = srv_req_q[0];
    for (int req = 1; req < REQUESTERS; req++) begin
      if (srv_lane_pick == ldl_requester_t'(req)) srv_lane_req = srv_req_q[req];
      if (srv_recip_pick == ldl_requester_t'(req)) srv_recip_req = srv_req_q[req];
    end
  end

  assign srv_recip_op = srv_recip_req.op;
  assign srv_recip_tag = srv_recip_req.tag;
  assign srv_recip_a = srv_recip_req.a;

  assign srv_lane_issue = (|srv_lane_ok) && !prog_srv_lane_busy;
  assign srv_recip_issue = (|srv_recip_ok) && !prog_srv_recip_busy;

  // Lane operands: c + a * b, with a + b sent as a + b * 1
  assign srv_lane_id = '{requester: srv_lane_pick, tag: srv_lane_req.tag};
  assign srv_lane_c = (srv_lane_req.op == SMO_SCALAR_ADD) ? srv_lane_req.a : 32'd0;
  assign srv_lane_a = (srv_lane_req.op == SMO_SCALAR_ADD) ? srv_lane_req.b : srv_lane_req.a;
  assign srv_lane_b = (srv_lane_req.op == SMO_SCALAR_ADD) ? FP_ONE : srv_lane_req.b;

  // Reciprocal square root: x = f * 4^k with f in [1, 4), result rsqrt(f) * 2^-k
  always_comb begin
    srv_recip_rsqrt = (srv_recip_op == SMO_SCALAR_RSQRT);
    srv_recip_info = '{
        id: '{requester: srv_recip_pick, tag: srv_recip_tag},
        rsqrt: srv_recip_rsqrt,
        zero: srv_recip_a[31] || (srv_recip_a[30:23] == 8'd0),
        shift: '0
    };

    // k = floor((e - 127) / 2) = floor((e + 1) / 2) - 64 for the biased exponent e
    srv_recip_info.shift = 8'(({1'b0, srv_recip_a[30:23]} + 9'd1) >> 1) - 8'd64;
    srv_recip_operand = srv_recip_a;
    if (srv_recip_rsqrt) begin
      srv_recip_operand = {1'b0, srv_recip_a[23] ? 8'd127 : 8'd128, srv_recip_a[22:0]};
    end
  end

  // Buffers and responses

  logic [REQUESTERS-1:0] srv_take;
  logic [REQUESTERS-1:0] srv_lane_done;
  logic [REQUESTERS-1:0] srv_recip_done;
  logic [          31:0] srv_rsqrt_result;

  assign srv_take = srv_in_valid & ~srv_valid_q;

  always_comb begin
    logic [7:0] scaled_exp;
    scaled_exp = recip_srv_result[30:23] - recip_srv_info.shift;
    srv_rsqrt_result = recip_srv_info.zero ? 32'd0 : {1'b0, scaled_exp, recip_srv_result[22:0]};
    for (int req = 0; req < REQUESTERS; req++) begin
      srv_issued[req] = (srv_lane_issue && srv_lane_pick == ldl_requester_t'(req)) ||
          (srv_recip_issue && srv_recip_pick == ldl_requester_t'(req));
      srv_lane_done[req] = lane_srv_done && lane_srv_id.requester == ldl_requester_t'(req);
      srv_recip_done[req] = recip_srv_done && recip_srv_info.id.requester == ldl_requester_t'(req);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srv_valid_q <= '0;
      srv_req_q <= '0;
      rsp_busy_q <= '0;
      srv_rsp_valid_q <= '0;
      srv_rsp_q <= '0;
    end else begin
      for (int req = 0; req < REQUESTERS; req++) begin
        if (srv_take[req]) begin
          srv_valid_q[req] <= 1'b1;
          srv_req_q[req]   <= srv_in_req[req];
        end else if (srv_issued[req]) begin
          srv_valid_q[req] <= 1'b0;
        end

        rsp_busy_q[req] <= rsp_busy_q[req] >> 1;
        if (srv_lane_issue && srv_lane_pick == ldl_requester_t'(req))
          rsp_busy_q[req][LANE_LAT] <= 1'b1;
        if (srv_recip_issue && srv_recip_pick == ldl_requester_t'(req))
          rsp_busy_q[req][RECIP_LAT] <= 1'b1;

        srv_rsp_valid_q[req] <= srv_lane_done[req] || srv_recip_done[req];
        if (srv_lane_done[req]) begin
          srv_rsp_q[req] <= '{tag: lane_srv_id.tag, result: lane_srv_result};
        end else if (srv_recip_done[req]) begin
          srv_rsp_q[req] <= '{
              tag: recip_srv_info.id.tag,
              result: recip_srv_info.rsqrt ? srv_rsqrt_result : recip_srv_result
          };
        end
      end
    end
  end

endmodule
