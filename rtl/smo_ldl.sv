// Per-PRB LDL^H factorization of A = G + I in binary32, the inverse of A, the per-layer scalars and the rows of
// M = diag(lambda) A^-1 for smo_seq, exactly as doc/ldl.rst defines them. A fixed program (smo_ldl_prog) issues
// up to four complex multiply-accumulates and one reciprocal a cycle against a register file with a scoreboard.
// The same units compute the job's whitening factors and, in cycles the program leaves free, the scalar service
// for smo_sinr, smo_ssor and smo_prec. In the precoder build a precoding PRB runs the same program on
// A = G + alpha I with the changes of doc/precoder.rst, and sends its rows only.
module smo_ldl
  import smo_pkg::*;
  import smo_ldl_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic jobq_ldl_cfg_valid,
    output logic jobq_ldl_cfg_ready,
    input smo_job_cfg_t jobq_ldl_cfg,
    output logic ldl_seq_whiten_valid,
    input logic ldl_seq_whiten_ready,
    output smo_whiten_t ldl_seq_whiten,
    input logic seq_ldl_gram_valid,
    output logic seq_ldl_gram_ready,
    input smo_gram_t seq_ldl_gram,
    output logic ldl_seq_minv_valid,
    input logic ldl_seq_minv_ready,
    output smo_minv_row_t ldl_seq_minv,
    output logic ldl_sinr_stat_valid,
    input logic ldl_sinr_stat_ready,
    output smo_layer_stat_t ldl_sinr_stat,
    input logic sinr_ldl_req_valid,
    output logic sinr_ldl_req_ready,
    input smo_ldl_pkg::smo_scalar_req_t sinr_ldl_req,
    output logic ldl_sinr_rsp_valid,
    output smo_ldl_pkg::smo_scalar_rsp_t ldl_sinr_rsp,
    input logic ssor_ldl_req_valid,
    output logic ssor_ldl_req_ready,
    input smo_ldl_pkg::smo_scalar_req_t ssor_ldl_req,
    output logic ldl_ssor_rsp_valid,
    output smo_ldl_pkg::smo_scalar_rsp_t ldl_ssor_rsp,
    input logic prec_ldl_req_valid,
    output logic prec_ldl_req_ready,
    input smo_ldl_pkg::smo_scalar_req_t prec_ldl_req,
    output logic ldl_prec_rsp_valid,
    output smo_ldl_pkg::smo_scalar_rsp_t ldl_prec_rsp
);

  localparam int LANE_LAT = 9;
  localparam int RECIP_LAT = 14;
  localparam int GRAM_LAT = 5;
  localparam logic [31:0] FP_ONE = 32'h3F80_0000;

  // Local reset release. The reset reaches some 27,000 flops here, so it is taken from a register of its own
  // to give the recovery path a full cycle. The unit leaves reset one edge after its neighbours, and its ready
  // outputs stay low for that edge.
  logic rst_local_n;

  smo_rst_stage u_rst_stage (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(rst_local_n)
  );

  logic cfg_ready;
  logic gram_ready;
  logic sinr_req_ready;
  logic ssor_req_ready;
  logic prec_req_ready;

  assign jobq_ldl_cfg_ready = cfg_ready && rst_local_n;
  assign seq_ldl_gram_ready = gram_ready && rst_local_n;
  assign sinr_ldl_req_ready = sinr_req_ready && rst_local_n;
  assign ssor_ldl_req_ready = ssor_req_ready && rst_local_n;
  assign prec_ldl_req_ready = prec_req_ready && rst_local_n;

  // ---------------------------------------------------------------------------------------------------------
  // PRB context, held for the program and the output

  logic                                       ctrl_compute;
  logic                                       ctrl_drain;
  logic                                       ctrl_output;
  logic           [SMO_LAYER_CNT_W-1:0]       load_layers_q;
  smo_slot_t                                  prb_slot_q;
  logic           [      SMO_PRB_W-1:0]       prb_index_q;
  logic           [SMO_LAYER_CNT_W-1:0]       layers_q;
  smo_layer_ctx_t [     SMO_LAYERS-1:0]       layer_ctx_q;
  ldl_col_shift_t                             col_shift_q;

  // Per-slot LLR scale as binary32, and the job type, alpha and recip(alpha) of a precoding job
  logic           [      SMO_SLOTS-1:0][31:0] whiten_prog_scale_q;
  logic           [      SMO_SLOTS-1:0]       whiten_prog_precode_q;
  logic           [      SMO_SLOTS-1:0]       whiten_prog_ceiling_ready_q;
  logic           [      SMO_SLOTS-1:0][31:0] whiten_prog_alpha_q;
  logic           [      SMO_SLOTS-1:0][31:0] whiten_prog_ceiling_q;
  logic                                       prb_precode_q;
  logic           [               31:0]       prb_floor_q;
  logic           [               31:0]       prb_ceiling_q;

  // ---------------------------------------------------------------------------------------------------------
  // Register file and scoreboard

  logic           [               63:0]       bank_s_q                    [    LDL_TRI];
  logic           [               63:0]       bank_n_q                    [    LDL_TRI];
  logic           [               63:0]       bank_p_q                    [    LDL_TRI];
  logic           [               63:0]       bank_b_q                    [    LDL_TRI];
  logic           [               31:0]       bank_layer_q                [LDL_SCALARS];
  logic           [        LDL_TRI-1:0]       pend_s_q;
  logic           [        LDL_TRI-1:0]       pend_n_q;
  logic           [        LDL_TRI-1:0]       pend_p_q;
  logic           [        LDL_TRI-1:0]       pend_b_q;
  logic           [    LDL_SCALARS-1:0]       pend_layer_q;
  logic           [     SMO_LAYERS-1:0]       unreliable_q;
  logic           [     SMO_LAYERS-1:0]       overgain_q;
  logic           [     SMO_LAYERS-1:0]       pivot_erased;
  logic           [     SMO_LAYERS-1:0]       erased;

  // Erasure by an unreliable pivot, or of the whole PRB by the gain of a layer the pivots keep
  always_comb begin
    for (int layer = 0; layer < SMO_LAYERS; layer++) begin
      pivot_erased[layer] = 1'b0;
      for (int pivot = layer; pivot < SMO_LAYERS; pivot++) begin
        if (pivot < int'(layers_q) && unreliable_q[pivot]) pivot_erased[layer] = 1'b1;
      end
    end
    for (int layer = 0; layer < SMO_LAYERS; layer++) begin
      erased[layer] = (layer < int'(layers_q)) && (pivot_erased[layer] || |(overgain_q & ~pivot_erased));
    end
  end

  // Views of the register file. Every port reads, writes or tests only the entries its operations can name:
  // a lane's accumulator comes from its own columns, its varying operand and its destination from its own
  // rows and columns, and the reciprocal unit reads diagonals and scalars only. The program places each
  // operation on the lane of its column, so no entry outside a view is ever addressed through it.
  typedef enum logic [2:0] {
    VIEW_ALL,
    VIEW_ACC,
    VIEW_LANE,
    VIEW_PRIVATE,
    VIEW_RECIP
  } rf_view_e;

  localparam ldl_tri_mask_t TRI_COL_MASK = ldl_lane_col_mask();
  localparam ldl_tri_mask_t TRI_LANE_MASK = ldl_lane_mask();
  localparam logic [LDL_TRI-1:0] TRI_DIAG_MASK = ldl_diag_mask();

  // Entries a port can name, and the pending bits that one access hits
  typedef struct packed {
    logic [LDL_TRI-1:0]     s;
    logic [LDL_TRI-1:0]     n;
    logic [LDL_TRI-1:0]     p;
    logic [LDL_TRI-1:0]     b;
    logic [LDL_SCALARS-1:0] layer;
  } pend_vec_t;

  function automatic logic [LDL_LANES-1:0][LDL_SCALARS-1:0] layer_lane_mask();
    logic [LDL_LANES-1:0][LDL_SCALARS-1:0] mask;
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      for (int index = 0; index < LDL_SCALARS; index++)
      mask[lane][index] = (index % LDL_LANES == lane);
    end
    return mask;
  endfunction

  localparam logic [LDL_LANES-1:0][LDL_SCALARS-1:0] LAYER_LANE_MASK = layer_lane_mask();

  function automatic logic [LDL_TRI-1:0] tri_view(input rf_view_e view, input int lane);
    unique case (view)
      VIEW_ACC: return TRI_COL_MASK[lane];
      VIEW_LANE: return TRI_LANE_MASK[lane];
      VIEW_PRIVATE: return '0;
      VIEW_RECIP: return TRI_DIAG_MASK;
      default: return '1;
    endcase
  endfunction

  function automatic logic [LDL_SCALARS-1:0] layer_view(input rf_view_e view, input int lane);
    unique case (view)
      VIEW_ACC: return '0;
      VIEW_LANE, VIEW_PRIVATE: return LAYER_LANE_MASK[lane];
      default: return '1;
    endcase
  endfunction

  function automatic pend_vec_t pend_hit(input rf_view_e view, input int lane,
                                         input ldl_addr_t addr);
    pend_vec_t hit;
    hit = '0;
    unique case (addr.bank)
      LDL_BANK_S: hit.s = (LDL_TRI'(1) << addr.index) & tri_view(view, lane);
      LDL_BANK_N: hit.n = (LDL_TRI'(1) << addr.index) & tri_view(view, lane);
      LDL_BANK_P: hit.p = (LDL_TRI'(1) << addr.index) & tri_view(view, lane);
      LDL_BANK_B: hit.b = (LDL_TRI'(1) << addr.index) & tri_view(view, lane);
      LDL_BANK_LAYER: hit.layer = (LDL_SCALARS'(1) << addr.index) & layer_view(view, lane);
      default: ;
    endcase
    return hit;
  endfunction

  function automatic logic [63:0] rf_read(input rf_view_e view, input int lane,
                                          input ldl_addr_t addr);
    logic [63:0] value;
    logic [2:0] layer;
    logic [LDL_TRI-1:0] tri_mask;
    logic [LDL_SCALARS-1:0] layer_mask;
    tri_mask = tri_view(view, lane);
    layer_mask = layer_view(view, lane);
    value = '0;
    layer = addr.index[2:0];
    unique case (addr.bank)
      LDL_BANK_S: begin
        for (int entry = 0; entry < LDL_TRI; entry++) begin
          if (tri_mask[entry] && addr.index == 7'(entry)) value = bank_s_q[entry];
        end
      end
      LDL_BANK_N: begin
        for (int entry = 0; entry < LDL_TRI; entry++) begin
          if (tri_mask[entry] && addr.index == 7'(entry)) value = bank_n_q[entry];
        end
      end
      LDL_BANK_P: begin
        for (int entry = 0; entry < LDL_TRI; entry++) begin
          if (tri_mask[entry] && addr.index == 7'(entry)) value = bank_p_q[entry];
        end
      end
      LDL_BANK_B: begin
        for (int entry = 0; entry < LDL_TRI; entry++) begin
          if (tri_mask[entry] && addr.index == 7'(entry)) value = bank_b_q[entry];
        end
      end
      LDL_BANK_LAYER: begin
        for (int entry = 0; entry < LDL_SCALARS; entry++) begin
          if (layer_mask[entry] && addr.index == 7'(entry)) value = {32'd0, bank_layer_q[entry]};
        end
      end
      default: begin
        if (addr.index == 7'(LDL_CONST_ONE)) value = {32'd0, FP_ONE};
        // A precoding PRB reads one for c_Q and the LLR scale, so its lambda is recip(a) exactly
        if (addr.index[6:3] == 4'(LDL_CONST_CQ >> 3)) begin
          value = (erased[layer]) ?
              64'd0 : {32'd0, prb_precode_q ? FP_ONE : ldl_const_cq(layer_ctx_q[layer].mod)};
        end
        if (addr.index[6:3] == 4'(LDL_CONST_EQ >> 3))
          value = {32'd0, ldl_const_eq(layer_ctx_q[layer].mod)};
        if (addr.index == 7'(LDL_CONST_SCALE)) begin
          value = {32'd0, prb_precode_q ? FP_ONE : whiten_prog_scale_q[prb_slot_q]};
        end
      end
    endcase
    return value;
  endfunction

  function automatic logic rf_pending(input rf_view_e view, input int lane, input ldl_addr_t addr);
    pend_vec_t hit;
    hit = pend_hit(view, lane, addr);
    return |{hit.s & pend_s_q, hit.n & pend_n_q, hit.p & pend_p_q, hit.b & pend_b_q, hit.layer & pend_layer_q};
  endfunction

  // ---------------------------------------------------------------------------------------------------------
  // Program and issue

  logic       prog_start;
  ldl_group_t group_q;
  logic       prog_busy_q;
  logic       fire;

  smo_ldl_prog u_prog (
      .clk(clk),
      .rst_n(rst_local_n),
      .start(prog_start),
      .layers(layers_q),
      .advance(fire),
      .group_q(group_q),
      .busy_q(prog_busy_q)
  );

  always_comb begin
    logic ready;
    ready = group_q.valid && ctrl_compute;
    if (rf_pending(VIEW_ALL, 0, group_q.shared)) ready = 1'b0;
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      if (group_q.lane[lane].valid) begin
        if (rf_pending(
                VIEW_ACC, lane, group_q.lane[lane].c
            ) || rf_pending(
                VIEW_PRIVATE, lane, group_q.lane[lane].a
            ) || rf_pending(
                VIEW_LANE, lane, group_q.lane[lane].b
            ) || rf_pending(
                VIEW_LANE, lane, group_q.lane[lane].dst
            )) begin
          ready = 1'b0;
        end
      end
    end
    if (group_q.recip.valid) begin
      if (rf_pending(
              VIEW_RECIP, 0, group_q.recip.src
          ) || rf_pending(
              VIEW_RECIP, 0, group_q.recip.aux
          ) || rf_pending(
              VIEW_RECIP, 0, group_q.recip.dst
          ) || rf_pending(
              VIEW_RECIP, 0, group_q.recip.side
          )) begin
        ready = 1'b0;
      end
    end
    fire = ready;
  end

  // ---------------------------------------------------------------------------------------------------------
  // Whitening and scalar service, which borrow lane 3 and the reciprocal unit

  logic                                  whiten_recip_issue;
  logic                                  whiten_recip_rsqrt;
  logic           [SMO_PORT_W-1:0]       whiten_recip_port;
  logic           [          31:0]       whiten_recip_operand;
  logic                                  recip_whiten_done;

  logic                                  srv_lane_issue;
  ldl_srv_id_t                           srv_lane_id;
  logic           [          31:0]       srv_lane_c;
  logic           [          31:0]       srv_lane_a;
  logic           [          31:0]       srv_lane_b;
  logic                                  srv_recip_issue;
  ldl_srv_recip_t                        srv_recip_info;
  logic                                  srv_recip_rsqrt;
  logic           [          31:0]       srv_recip_operand;

  // ---------------------------------------------------------------------------------------------------------
  // Lanes

  logic           [ LDL_LANES-1:0][63:0] rf_lane_c;
  logic           [ LDL_LANES-1:0][63:0] rf_lane_a;
  logic           [ LDL_LANES-1:0][63:0] rf_lane_b;
  logic           [ LDL_LANES-1:0][63:0] lane_z;
  ldl_lane_tag_t  [ LDL_LANES-1:0]       lane_done;

  logic           [          63:0]       rf_shared;

  always_comb begin
    rf_shared = rf_read(VIEW_ALL, 0, group_q.shared);
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      rf_lane_c[lane] = rf_read(VIEW_ACC, lane, group_q.lane[lane].c);
      rf_lane_a[lane] = group_q.lane[lane].a_shared ? rf_shared :
          rf_read(VIEW_PRIVATE, lane, group_q.lane[lane].a);
      rf_lane_b[lane] = rf_read(VIEW_LANE, lane, group_q.lane[lane].b);
    end
  end

  smo_ldl_lanes #(
      .LANE_LAT(LANE_LAT)
  ) u_lanes (
      .clk(clk),
      .rst_n(rst_local_n),
      .fire(fire),
      .group_lane(group_q.lane),
      .rf_lane_c(rf_lane_c),
      .rf_lane_a(rf_lane_a),
      .rf_lane_b(rf_lane_b),
      .srv_lane_issue(srv_lane_issue),
      .srv_lane_id(srv_lane_id),
      .srv_lane_c(srv_lane_c),
      .srv_lane_a(srv_lane_a),
      .srv_lane_b(srv_lane_b),
      .lane_z(lane_z),
      .lane_done(lane_done)
  );

  // ---------------------------------------------------------------------------------------------------------
  // Reciprocal unit

  typedef enum logic [1:0] {
    RECIP_TO_RF,
    RECIP_TO_WHITEN,
    RECIP_TO_SERVICE
  } recip_kind_e;

  typedef struct packed {
    logic                  valid;
    recip_kind_e           kind;
    ldl_addr_t             dst;
    logic [SMO_PORT_W-1:0] port;
    ldl_srv_recip_t        srv;
  } recip_tag_t;

  logic       [31:0] recip_src_q;
  logic       [31:0] recip_aux_q;
  ldl_pre_e          recip_pre_q;
  logic              recip_rsqrt_q;
  ldl_addr_t         recip_side_q;
  logic       [ 2:0] recip_layer_q;
  recip_tag_t        recip_tag_q      [RECIP_LAT+1];
  logic       [31:0] recip_operand;
  logic              recip_unreliable;
  logic              recip_overgain;
  logic       [31:0] recip_result;

  smo_ldl_clamp u_clamp (
      .recip_pre_q(recip_pre_q),
      .recip_src_q(recip_src_q),
      .recip_aux_q(recip_aux_q),
      .prb_precode_q(prb_precode_q),
      .prb_floor_q(prb_floor_q),
      .prb_ceiling_q(prb_ceiling_q),
      .recip_operand(recip_operand),
      .recip_unreliable(recip_unreliable),
      .recip_overgain(recip_overgain)
  );

  smo_ldl_recip u_recip (
      .clk(clk),
      .operand(recip_operand),
      .rsqrt(recip_rsqrt_q),
      .result_s14(recip_result)
  );

  always_ff @(posedge clk) begin
    if (fire && group_q.recip.valid) begin
      recip_src_q   <= rf_read(VIEW_RECIP, 0, group_q.recip.src) [31:0];
      recip_aux_q   <= rf_read(VIEW_RECIP, 0, group_q.recip.aux) [31:0];
      recip_pre_q   <= group_q.recip.pre;
      recip_rsqrt_q <= 1'b0;
      recip_side_q  <= group_q.recip.side;
      recip_layer_q <= group_q.recip.layer;
    end else begin
      recip_pre_q   <= LDL_PRE_NONE;
      recip_rsqrt_q <= whiten_recip_issue ? whiten_recip_rsqrt : srv_recip_rsqrt;
      recip_src_q   <= whiten_recip_issue ? whiten_recip_operand : srv_recip_operand;
    end
  end

  always_ff @(posedge clk or negedge rst_local_n) begin
    if (!rst_local_n) begin
      for (int stage = 0; stage <= RECIP_LAT; stage++) begin
        recip_tag_q[stage] <= '0;
      end
    end else begin
      recip_tag_q[0] <= '0;
      if (fire && group_q.recip.valid) begin
        recip_tag_q[0] <= '{
            valid: 1'b1,
            kind: RECIP_TO_RF,
            dst: group_q.recip.dst,
            port: '0,
            srv: '0
        };
      end else if (whiten_recip_issue) begin
        recip_tag_q[0] <= '{
            valid: 1'b1,
            kind: RECIP_TO_WHITEN,
            dst: '0,
            port: whiten_recip_port,
            srv: '0
        };
      end else if (srv_recip_issue) begin
        recip_tag_q[0] <= '{
            valid: 1'b1,
            kind: RECIP_TO_SERVICE,
            dst: '0,
            port: '0,
            srv: srv_recip_info
        };
      end
      for (int stage = 1; stage <= RECIP_LAT; stage++) begin
        recip_tag_q[stage] <= recip_tag_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Whitening factors

  assign recip_whiten_done = recip_tag_q[RECIP_LAT].valid && recip_tag_q[RECIP_LAT].kind == RECIP_TO_WHITEN;

  smo_ldl_whiten #(
      .PRECODER(PRECODER)
  ) u_whiten (
      .clk(clk),
      .rst_n(rst_local_n),
      .jobq_ldl_cfg_valid(jobq_ldl_cfg_valid),
      .jobq_ldl_cfg_ready(cfg_ready),
      .jobq_ldl_cfg(jobq_ldl_cfg),
      .ldl_seq_whiten_valid(ldl_seq_whiten_valid),
      .ldl_seq_whiten_ready(ldl_seq_whiten_ready),
      .ldl_seq_whiten(ldl_seq_whiten),
      .prog_whiten_recip_busy(fire && group_q.recip.valid),
      .whiten_recip_issue(whiten_recip_issue),
      .whiten_recip_rsqrt(whiten_recip_rsqrt),
      .whiten_recip_port(whiten_recip_port),
      .whiten_recip_operand(whiten_recip_operand),
      .recip_whiten_done(recip_whiten_done),
      .recip_whiten_port(recip_tag_q[RECIP_LAT].port),
      .recip_whiten_result(recip_result[30:0]),
      .whiten_prog_scale_q(whiten_prog_scale_q),
      .whiten_prog_precode_q(whiten_prog_precode_q),
      .whiten_prog_ceiling_ready_q(whiten_prog_ceiling_ready_q),
      .whiten_prog_alpha_q(whiten_prog_alpha_q),
      .whiten_prog_ceiling_q(whiten_prog_ceiling_q)
  );

  // ---------------------------------------------------------------------------------------------------------
  // Scalar service

  // A service operation takes lane 3 only when the waiting group does not use it, whether the group fires or
  // not. The lane's operand registers then load from the group's sources without waiting for the scoreboard,
  // which keeps the issue decision off the register-file read path.
  smo_ldl_service #(
      .PRECODER (PRECODER),
      .LANE_LAT (LANE_LAT),
      .RECIP_LAT(RECIP_LAT)
  ) u_service (
      .clk(clk),
      .rst_n(rst_local_n),
      .sinr_ldl_req_valid(sinr_ldl_req_valid),
      .sinr_ldl_req_ready(sinr_req_ready),
      .sinr_ldl_req(sinr_ldl_req),
      .ldl_sinr_rsp_valid(ldl_sinr_rsp_valid),
      .ldl_sinr_rsp(ldl_sinr_rsp),
      .ssor_ldl_req_valid(ssor_ldl_req_valid),
      .ssor_ldl_req_ready(ssor_req_ready),
      .ssor_ldl_req(ssor_ldl_req),
      .ldl_ssor_rsp_valid(ldl_ssor_rsp_valid),
      .ldl_ssor_rsp(ldl_ssor_rsp),
      .prec_ldl_req_valid(prec_ldl_req_valid),
      .prec_ldl_req_ready(prec_req_ready),
      .prec_ldl_req(prec_ldl_req),
      .ldl_prec_rsp_valid(ldl_prec_rsp_valid),
      .ldl_prec_rsp(ldl_prec_rsp),
      .prog_srv_lane_busy(group_q.lane[LDL_LANES-1].valid),
      .srv_lane_issue(srv_lane_issue),
      .srv_lane_id(srv_lane_id),
      .srv_lane_c(srv_lane_c),
      .srv_lane_a(srv_lane_a),
      .srv_lane_b(srv_lane_b),
      .prog_srv_recip_busy((fire && group_q.recip.valid) || whiten_recip_issue),
      .srv_recip_issue(srv_recip_issue),
      .srv_recip_info(srv_recip_info),
      .srv_recip_rsqrt(srv_recip_rsqrt),
      .srv_recip_operand(srv_recip_operand),
      .lane_srv_done(lane_done[LDL_LANES-1].valid && lane_done[LDL_LANES-1].service),
      .lane_srv_id(lane_done[LDL_LANES-1].srv),
      .lane_srv_result(lane_z[LDL_LANES-1][31:0]),
      .recip_srv_done(recip_tag_q[RECIP_LAT].valid && recip_tag_q[RECIP_LAT].kind == RECIP_TO_SERVICE),
      .recip_srv_info(recip_tag_q[RECIP_LAT].srv),
      .recip_srv_result(recip_result)
  );

  // ---------------------------------------------------------------------------------------------------------
  // Gram entries: convert, scale by 2^-2E, add one or alpha on the diagonal

  logic [31:0] load_diag_addend;
  logic        gram_accept;
  logic        gram_first;
  logic        gram_rf_valid;
  logic        gram_rf_diag;
  logic [ 2:0] gram_rf_row;
  logic [ 2:0] gram_rf_col;
  logic [63:0] gram_rf_value;

  smo_ldl_gram #(
      .GRAM_LAT(GRAM_LAT)
  ) u_gram (
      .clk(clk),
      .rst_n(rst_local_n),
      .gram_accept(gram_accept),
      .load_layers_q(load_layers_q),
      .load_diag_addend(load_diag_addend),
      .seq_ldl_gram(seq_ldl_gram),
      .gram_rf_valid(gram_rf_valid),
      .gram_rf_diag(gram_rf_diag),
      .gram_rf_row(gram_rf_row),
      .gram_rf_col(gram_rf_col),
      .gram_rf_value(gram_rf_value)
  );

  // ---------------------------------------------------------------------------------------------------------
  // Register file writes and scoreboard

  logic [6:0] in_flight_q;
  logic [2:0] fired_ops;
  logic [2:0] retired_ops;

  always_comb begin
    fired_ops   = '0;
    retired_ops = '0;
    if (fire) begin
      for (int lane = 0; lane < LDL_LANES; lane++) fired_ops += 3'(group_q.lane[lane].valid);
      fired_ops += 3'(group_q.recip.valid);
    end
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      retired_ops += 3'(lane_done[lane].valid && !lane_done[lane].service);
    end
    retired_ops += 3'(recip_tag_q[RECIP_LAT].valid && recip_tag_q[RECIP_LAT].kind == RECIP_TO_RF);
  end

  task automatic rf_write(input rf_view_e view, input int lane, input ldl_addr_t addr,
                          input logic [63:0] value);
    logic [LDL_TRI-1:0] tri_mask;
    logic [LDL_SCALARS-1:0] layer_mask;
    tri_mask   = tri_view(view, lane);
    layer_mask = layer_view(view, lane);
    unique case (addr.bank)
      LDL_BANK_S: begin
        for (int entry = 0; entry < LDL_TRI; entry++) begin
          if (tri_mask[entry] && addr.index == 7'(entry)) bank_s_q[entry] <= value;
        end
      end
      LDL_BANK_N: begin
        for (int entry = 0; entry < LDL_TRI; entry++) begin
          if (tri_mask[entry] && addr.index == 7'(entry)) bank_n_q[entry] <= value;
        end
      end
      LDL_BANK_P: begin
        for (int entry = 0; entry < LDL_TRI; entry++) begin
          if (tri_mask[entry] && addr.index == 7'(entry)) bank_p_q[entry] <= value;
        end
      end
      LDL_BANK_B: begin
        for (int entry = 0; entry < LDL_TRI; entry++) begin
          if (tri_mask[entry] && addr.index == 7'(entry)) bank_b_q[entry] <= value;
        end
      end
      LDL_BANK_LAYER: begin
        for (int entry = 0; entry < LDL_SCALARS; entry++) begin
          if (layer_mask[entry] && addr.index == 7'(entry)) begin
            bank_layer_q[entry] <= value[31:0];
          end
        end
      end
      default: ;
    endcase
  endtask

  // LLR-scale cap of a detection PRB, applied as lambda is written so that beta and M are formed from it.
  // lambda is a positive number or +0, so the compare is on the bit patterns.
  // A transform-precoded layer takes the fixed scale instead, or +0 when erased. Its K is already +0 then, but
  // the scale does not pass through the product, so the erasure is read here. It is settled before K issues.
  logic [LDL_LANES-1:0][63:0] lane_result;

  always_comb begin
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      logic [2:0] layer;
      logic [31:0] lambda_max;
      logic lambda_write;
      layer = lane_done[lane].dst.index[2:0];
      lambda_max = ldl_const_lambda_max(layer_ctx_q[layer].mod);
      lambda_write = !prb_precode_q && lane_done[lane].dst.bank == LDL_BANK_LAYER &&
          lane_done[lane].dst.index[6:3] == LDL_SC_LAM;
      lane_result[lane] = lane_z[lane];
      if (lambda_write && layer_ctx_q[layer].tp) begin
        lane_result[lane] = {32'd0, erased[layer] ? 32'd0 : LDL_TP_SCALE};
      end else if (lambda_write && lane_z[lane][30:0] > lambda_max[30:0]) begin
        lane_result[lane] = {32'd0, lambda_max};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gram_rf_valid) begin
      rf_write(VIEW_ALL, 0, ldl_tri_addr(LDL_BANK_S, {1'b0, gram_rf_row}, {1'b0, gram_rf_col}),
               gram_rf_value);
      if (gram_rf_diag) begin
        rf_write(VIEW_ALL, 0, ldl_scalar_addr(LDL_SC_DIAG, {1'b0, gram_rf_row}), {
                 32'd0, gram_rf_value[31:0]});
      end
    end
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      if (lane_done[lane].valid && !lane_done[lane].service) begin
        rf_write(VIEW_LANE, lane, lane_done[lane].dst, lane_result[lane]);
      end
    end
    if (recip_tag_q[RECIP_LAT].valid && recip_tag_q[RECIP_LAT].kind == RECIP_TO_RF) begin
      rf_write(VIEW_RECIP, 0, recip_tag_q[RECIP_LAT].dst, {32'd0, recip_result});
    end
    if (recip_tag_q[0].valid && recip_tag_q[0].kind == RECIP_TO_RF && recip_pre_q == LDL_PRE_CLAMP) begin
      rf_write(VIEW_RECIP, 0, recip_side_q, {32'd0, recip_operand});
    end
  end


  pend_vec_t pend_clear;
  pend_vec_t pend_set;

  always_comb begin
    pend_clear = '0;
    pend_set   = '0;

    // Clear on write
    if (gram_rf_valid) begin
      pend_clear |= pend_hit(
          VIEW_ALL, 0, ldl_tri_addr(LDL_BANK_S, {1'b0, gram_rf_row}, {1'b0, gram_rf_col})
      );
      if (gram_rf_diag) begin
        pend_clear |= pend_hit(VIEW_ALL, 0, ldl_scalar_addr(LDL_SC_DIAG, {1'b0, gram_rf_row}));
      end
    end
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      if (lane_done[lane].valid && !lane_done[lane].service) begin
        pend_clear |= pend_hit(VIEW_LANE, lane, lane_done[lane].dst);
      end
    end
    if (recip_tag_q[RECIP_LAT].valid && recip_tag_q[RECIP_LAT].kind == RECIP_TO_RF) begin
      pend_clear |= pend_hit(VIEW_RECIP, 0, recip_tag_q[RECIP_LAT].dst);
    end
    if (recip_tag_q[0].valid && recip_tag_q[0].kind == RECIP_TO_RF && recip_pre_q == LDL_PRE_CLAMP) begin
      pend_clear |= pend_hit(VIEW_RECIP, 0, recip_side_q);
    end

    // Set on issue
    if (fire) begin
      for (int lane = 0; lane < LDL_LANES; lane++) begin
        if (group_q.lane[lane].valid) pend_set |= pend_hit(VIEW_LANE, lane, group_q.lane[lane].dst);
      end
      if (group_q.recip.valid) begin
        pend_set |= pend_hit(VIEW_RECIP, 0, group_q.recip.dst);
        if (group_q.recip.pre == LDL_PRE_CLAMP)
          pend_set |= pend_hit(VIEW_RECIP, 0, group_q.recip.side);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_local_n) begin
    if (!rst_local_n) begin
      pend_s_q <= '0;
      pend_n_q <= '0;
      pend_p_q <= '0;
      pend_b_q <= '0;
      pend_layer_q <= '0;
      unreliable_q <= '0;
      overgain_q <= '0;
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 7'(fired_ops) - 7'(retired_ops);

      pend_s_q <= (pend_s_q & ~pend_clear.s) | pend_set.s;
      pend_n_q <= (pend_n_q & ~pend_clear.n) | pend_set.n;
      pend_p_q <= (pend_p_q & ~pend_clear.p) | pend_set.p;
      pend_b_q <= (pend_b_q & ~pend_clear.b) | pend_set.b;
      pend_layer_q <= (pend_layer_q & ~pend_clear.layer) | pend_set.layer;

      // Every entry of the new PRB's A is pending until its conversion is written
      if (gram_first) begin
        pend_s_q <= '1;
        for (int layer = 0; layer < SMO_LAYERS; layer++) begin
          pend_layer_q[int'(LDL_SC_DIAG)*8+layer] <= 1'b1;
        end
      end

      // Reliability of each pivot and gain of each layer
      if (prog_start) begin
        unreliable_q <= '0;
        overgain_q   <= '0;
      end else if (recip_tag_q[0].valid && recip_tag_q[0].kind == RECIP_TO_RF) begin
        if (recip_pre_q == LDL_PRE_FLOOR) unreliable_q[recip_layer_q] <= recip_unreliable;
        if (recip_pre_q == LDL_PRE_CLAMP) overgain_q[recip_layer_q] <= recip_overgain;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Sequencing of one PRB

  logic output_done;

  smo_ldl_ctrl #(
      .PRECODER(PRECODER)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_local_n),
      .seq_ldl_gram_valid(seq_ldl_gram_valid),
      .seq_ldl_gram_ready(gram_ready),
      .seq_ldl_gram(seq_ldl_gram),
      .whiten_prog_precode_q(whiten_prog_precode_q),
      .whiten_prog_ceiling_ready_q(whiten_prog_ceiling_ready_q),
      .whiten_prog_alpha_q(whiten_prog_alpha_q),
      .whiten_prog_ceiling_q(whiten_prog_ceiling_q),
      .prog_busy_q(prog_busy_q),
      .prog_drained(in_flight_q == '0),
      .output_done(output_done),
      .gram_accept(gram_accept),
      .gram_first(gram_first),
      .prog_start(prog_start),
      .ctrl_compute(ctrl_compute),
      .ctrl_drain(ctrl_drain),
      .ctrl_output(ctrl_output),
      .load_layers_q(load_layers_q),
      .load_diag_addend(load_diag_addend),
      .prb_slot_q(prb_slot_q),
      .prb_index_q(prb_index_q),
      .layers_q(layers_q),
      .layer_ctx_q(layer_ctx_q),
      .col_shift_q(col_shift_q),
      .prb_precode_q(prb_precode_q),
      .prb_floor_q(prb_floor_q),
      .prb_ceiling_q(prb_ceiling_q)
  );

  // ---------------------------------------------------------------------------------------------------------
  // Output of the rows of M and of the per-layer statistics

  logic [SMO_LAYER_W-1:0]       out_rf_row;
  logic [ SMO_LAYERS-1:0][63:0] rf_out_row;
  logic [ SMO_LAYERS-1:0][31:0] rf_out_beta;
  logic [ SMO_LAYERS-1:0][31:0] rf_out_gain;
  logic [ SMO_LAYERS-1:0][31:0] rf_out_inv_diag;
  logic [ SMO_LAYERS-1:0][31:0] rf_out_sinr;

  // Row i of M: N above the diagonal, P below it and on the diagonal of the last layer, B on the others
  always_comb begin
    for (int col = 0; col < SMO_LAYERS; col++) begin
      rf_out_row[col] = '0;
      for (int row = 0; row < SMO_LAYERS; row++) begin
        if (out_rf_row == SMO_LAYER_W'(row)) begin
          if (row < col) rf_out_row[col] = bank_n_q[ldl_tri(4'(row), 4'(col))];
          else if (row > col) rf_out_row[col] = bank_p_q[ldl_tri(4'(col), 4'(row))];
          else if (4'(col) == 4'(layers_q) - 4'd1)
            rf_out_row[col] = bank_p_q[ldl_tri(4'(col), 4'(col))];
          else rf_out_row[col] = bank_b_q[ldl_tri(4'(col), 4'(col))];
        end
      end
    end
    for (int layer = 0; layer < SMO_LAYERS; layer++) begin
      rf_out_beta[layer] = layer_ctx_q[layer].tp ? 32'd0 : bank_layer_q[int'(LDL_SC_T2)*8+layer];
      rf_out_gain[layer] = bank_layer_q[int'(LDL_SC_U)*8+layer];
      rf_out_inv_diag[layer] = bank_layer_q[int'(LDL_SC_GAIN)*8+layer];
      rf_out_sinr[layer] = bank_layer_q[int'(LDL_SC_SINR)*8+layer];
    end
  end

  smo_ldl_out u_out (
      .clk(clk),
      .rst_n(rst_local_n),
      .ctrl_out_start(ctrl_output),
      .ctrl_out_clear(ctrl_drain),
      .layers_q(layers_q),
      .prb_slot_q(prb_slot_q),
      .prb_precode_q(prb_precode_q),
      .prb_index_q(prb_index_q),
      .layer_ctx_q(layer_ctx_q),
      .col_shift_q(col_shift_q),
      .erased(erased),
      .out_rf_row(out_rf_row),
      .rf_out_row(rf_out_row),
      .rf_out_beta(rf_out_beta),
      .rf_out_gain(rf_out_gain),
      .rf_out_inv_diag(rf_out_inv_diag),
      .rf_out_sinr(rf_out_sinr),
      .ldl_seq_minv_valid(ldl_seq_minv_valid),
      .ldl_seq_minv_ready(ldl_seq_minv_ready),
      .ldl_seq_minv(ldl_seq_minv),
      .ldl_sinr_stat_valid(ldl_sinr_stat_valid),
      .ldl_sinr_stat_ready(ldl_sinr_stat_ready),
      .ldl_sinr_stat(ldl_sinr_stat),
      .output_done(output_done)
  );

endmodule
