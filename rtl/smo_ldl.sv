// Per-PRB LDL^H factorization of A = G + I in binary32, the inverse of A, the per-layer scalars and the rows of
// M = diag(lambda) A^-1 for smo_seq, exactly as doc/ldl.rst defines them. A fixed program (smo_ldl_prog) issues
// up to four complex multiply-accumulates and one reciprocal a cycle against a register file with a scoreboard.
// The same units compute the job's whitening factors and, in cycles the program leaves free, the scalar service
// for smo_sinr and smo_ssor.
module smo_ldl
  import smo_pkg::*;
  import smo_ldl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic jobq_ldl_cfg_valid,
    output logic jobq_ldl_cfg_ready,
    // Job type, SSOR settings and alpha are not used yet: every job is factorized as a detect job
    /* verilator lint_off UNUSEDSIGNAL */
    input smo_job_cfg_t jobq_ldl_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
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
    output smo_ldl_pkg::smo_scalar_rsp_t ldl_ssor_rsp
);

  localparam int LANE_LAT = 9;
  localparam int RECIP_LAT = 14;
  localparam int GRAM_LAT = 5;
  localparam int RSP_SLOTS = 16;
  localparam int REQUESTERS = 2;
  localparam int REQ_SINR = 0;
  localparam int REQ_SSOR = 1;
  localparam logic [31:0] FP_ONE = 32'h3F80_0000;
  localparam logic [31:0] FP_SIGN = 32'h8000_0000;
  localparam logic [31:0] VAR_MAX = 32'hFFFF_FF00;
  localparam logic [15:0] WP_MAX = 16'd32767;
  localparam logic [17:0] BETA_MAX = 18'h3FFFF;

  // ---------------------------------------------------------------------------------------------------------
  // Binary32 helpers

  // Leading-zero count and left-justified magnitude of a 40-bit value
  function automatic logic [45:0] normalize40(input logic [39:0] magnitude);
    logic [5:0] lead_zeros;
    lead_zeros = 6'd40;
    for (int bit_index = 0; bit_index < 40; bit_index++) begin
      if (magnitude[bit_index]) begin
        lead_zeros = 6'(39 - bit_index);
      end
    end
    return {lead_zeros, magnitude << lead_zeros};
  endfunction

  // Round a left-justified magnitude to binary32; exp_msb is the biased exponent of bit 39
  function automatic logic [31:0] round_fp(input logic sign, input logic [39:0] justified,
                                           input logic [5:0] lead_zeros,
                                           input logic signed [10:0] exp_msb);
    logic        [24:0] mant;
    logic               unused_hidden;
    logic               round_up;
    logic signed [10:0] exponent;
    if (lead_zeros == 6'd40) begin
      return 32'd0;
    end
    round_up = justified[15] & ((|justified[14:0]) | justified[16]);
    mant = {1'b0, justified[39:16]} + 25'(round_up);
    unused_hidden = mant[23];
    exponent = exp_msb - 11'(lead_zeros) + (mant[24] ? 11'sd1 : 11'sd0);
    if (exponent <= 11'sd0) begin
      return 32'd0;
    end
    return {sign, exponent[7:0], mant[24] ? 23'd0 : mant[22:0]};
  endfunction

  function automatic logic fp_less(input logic [31:0] a, input logic [31:0] b);
    logic a_zero;
    logic b_zero;
    a_zero = (a[30:23] == 8'd0);
    b_zero = (b[30:23] == 8'd0);
    if (a_zero && b_zero) return 1'b0;
    if (a_zero) return !b[31];
    if (b_zero) return a[31];
    if (a[31] != b[31]) return a[31];
    return a[31] ? (a[30:0] > b[30:0]) : (a[30:0] < b[30:0]);
  endfunction

  function automatic logic [31:0] const_cq(input smo_mod_e modulation);
    unique case (modulation)
      SMO_MOD_QPSK: return 32'h4035_04F3;
      SMO_MOD_16QAM: return 32'h3FA1_E89B;
      SMO_MOD_64QAM: return 32'h3F1E_01B3;
      default: return 32'h3E9D_130E;
    endcase
  endfunction

  function automatic logic [31:0] const_eq(input smo_mod_e modulation);
    unique case (modulation)
      SMO_MOD_QPSK: return 32'h3FB5_04F3;
      SMO_MOD_16QAM: return 32'h3F21_E89B;
      SMO_MOD_64QAM: return 32'h3E9E_01B3;
      default: return 32'h3E1D_130E;
    endcase
  endfunction

  // Round half away from zero of x * 2^scale, saturated to 16 bits
  function automatic logic [15:0] to_m16(input logic [31:0] value, input logic signed [7:0] scale);
    logic signed [10:0] exponent;
    logic [5:0] shift;
    logic [39:0] mant;
    logic [39:0] magnitude;
    logic [15:0] limited;
    if (value[30:23] == 8'd0) return 16'd0;
    exponent = $signed({3'b000, value[30:23]}) - 11'sd127 + 11'(scale);
    if (exponent < -11'sd2) return 16'd0;
    shift = 6'(11'sd23 - exponent);
    mant = {16'd0, 1'b1, value[22:0]};
    magnitude = (mant + (40'd1 << (shift - 6'd1))) >> shift;
    limited = (magnitude > 40'(WP_MAX)) ? WP_MAX : magnitude[15:0];
    return value[31] ? 16'(-limited) : limited;
  endfunction

  // Round half up of a non-negative value, saturated to 18 bits
  function automatic logic [17:0] to_beta(input logic [31:0] value);
    logic signed [10:0] exponent;
    logic [5:0] shift;
    logic [39:0] mant;
    logic [39:0] magnitude;
    if (value[31] || value[30:23] == 8'd0) return 18'd0;
    exponent = $signed({3'b000, value[30:23]}) - 11'sd127;
    if (exponent < -11'sd1) return 18'd0;
    if (exponent >= 11'sd18) return BETA_MAX;
    shift = 6'(11'sd23 - exponent);
    mant = {16'd0, 1'b1, value[22:0]};
    magnitude = (mant + (40'd1 << (shift - 6'd1))) >> shift;
    return (magnitude > 40'(BETA_MAX)) ? BETA_MAX : magnitude[17:0];
  endfunction

  // ---------------------------------------------------------------------------------------------------------
  // Control state

  typedef enum logic [1:0] {
    CTRL_IDLE,
    CTRL_COMPUTE,
    CTRL_DRAIN,
    CTRL_OUTPUT
  } ctrl_e;

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_ACTIVE,
    LOAD_FULL
  } load_e;

  ctrl_e                                      ctrl_q;
  load_e                                      load_q;

  // PRB context: captured with the first Gram entry, then held for the program and the output
  smo_slot_t                                  load_slot_q;
  logic           [      SMO_PRB_W-1:0]       load_prb_q;
  logic           [SMO_LAYER_CNT_W-1:0]       load_layers_q;
  smo_layer_ctx_t [     SMO_LAYERS-1:0]       load_ctx_q;
  smo_slot_t                                  prb_slot_q;
  logic           [      SMO_PRB_W-1:0]       prb_index_q;
  logic           [SMO_LAYER_CNT_W-1:0]       layers_q;
  smo_layer_ctx_t [     SMO_LAYERS-1:0]       layer_ctx_q;

  // Per-slot LLR scale as binary32
  logic           [      SMO_SLOTS-1:0][31:0] scale_q;

  // ---------------------------------------------------------------------------------------------------------
  // Register file and scoreboard

  logic           [               63:0]       bank_s_q      [    LDL_TRI];
  logic           [               63:0]       bank_n_q      [    LDL_TRI];
  logic           [               63:0]       bank_p_q      [    LDL_TRI];
  logic           [               63:0]       bank_b_q      [    LDL_TRI];
  logic           [               31:0]       bank_layer_q  [LDL_SCALARS];
  logic           [        LDL_TRI-1:0]       pend_s_q;
  logic           [        LDL_TRI-1:0]       pend_n_q;
  logic           [        LDL_TRI-1:0]       pend_p_q;
  logic           [        LDL_TRI-1:0]       pend_b_q;
  logic           [    LDL_SCALARS-1:0]       pend_layer_q;
  logic           [     SMO_LAYERS-1:0]       unreliable_q;
  logic           [     SMO_LAYERS-1:0]       erased;

  always_comb begin
    for (int layer = 0; layer < SMO_LAYERS; layer++) begin
      erased[layer] = 1'b0;
      for (int pivot = layer; pivot < SMO_LAYERS; pivot++) begin
        if (pivot < int'(layers_q) && unreliable_q[pivot]) begin
          erased[layer] = 1'b1;
        end
      end
    end
  end

  function automatic logic [63:0] rf_read(input ldl_addr_t addr);
    logic [5:0] index;
    logic [2:0] layer;
    index = addr.index[5:0];
    layer = addr.index[2:0];
    unique case (addr.bank)
      LDL_BANK_S: return bank_s_q[index];
      LDL_BANK_N: return bank_n_q[index];
      LDL_BANK_P: return bank_p_q[index];
      LDL_BANK_B: return bank_b_q[index];
      LDL_BANK_LAYER: return {32'd0, bank_layer_q[addr.index]};
      default: begin
        if (addr.index == 7'(LDL_CONST_ONE)) return {32'd0, FP_ONE};
        if (addr.index[6:3] == 4'(LDL_CONST_CQ >> 3)) begin
          return {32'd0, erased[layer] ? 32'd0 : const_cq(layer_ctx_q[layer].mod)};
        end
        if (addr.index[6:3] == 4'(LDL_CONST_EQ >> 3))
          return {32'd0, const_eq(layer_ctx_q[layer].mod)};
        if (addr.index == 7'(LDL_CONST_SCALE)) return {32'd0, scale_q[prb_slot_q]};
        return 64'd0;
      end
    endcase
  endfunction

  function automatic logic rf_pending(input ldl_addr_t addr);
    unique case (addr.bank)
      LDL_BANK_S: return pend_s_q[addr.index[5:0]];
      LDL_BANK_N: return pend_n_q[addr.index[5:0]];
      LDL_BANK_P: return pend_p_q[addr.index[5:0]];
      LDL_BANK_B: return pend_b_q[addr.index[5:0]];
      LDL_BANK_LAYER: return pend_layer_q[addr.index];
      default: return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------------------
  // Program and issue

  logic       prog_start;
  ldl_group_t group_q;
  logic       prog_busy_q;
  logic       fire;

  smo_ldl_prog u_prog (
      .clk(clk),
      .rst_n(rst_n),
      .start(prog_start),
      .layers(layers_q),
      .advance(fire),
      .group_q(group_q),
      .busy_q(prog_busy_q)
  );

  always_comb begin
    logic ready;
    ready = group_q.valid && (ctrl_q == CTRL_COMPUTE);
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      if (group_q.lane[lane].valid) begin
        if (rf_pending(
                group_q.lane[lane].c
            ) || rf_pending(
                group_q.lane[lane].a
            ) || rf_pending(
                group_q.lane[lane].b
            ) || rf_pending(
                group_q.lane[lane].dst
            )) begin
          ready = 1'b0;
        end
      end
    end
    if (group_q.recip.valid) begin
      if (rf_pending(
              group_q.recip.src
          ) || rf_pending(
              group_q.recip.aux
          ) || rf_pending(
              group_q.recip.dst
          ) || rf_pending(
              group_q.recip.side
          )) begin
        ready = 1'b0;
      end
    end
    fire = ready;
  end

  // ---------------------------------------------------------------------------------------------------------
  // Scalar service request buffer

  logic            [REQUESTERS-1:0]                srv_valid_q;
  smo_scalar_req_t [REQUESTERS-1:0]                srv_req_q;
  logic            [REQUESTERS-1:0][RSP_SLOTS-1:0] rsp_busy_q;
  logic            [REQUESTERS-1:0]                srv_lane_ok;
  logic            [REQUESTERS-1:0]                srv_recip_ok;
  logic                                            srv_favor_ssor_q;
  logic                                            srv_lane_pick;
  logic                                            srv_recip_pick;
  smo_scalar_req_t                                 srv_lane_req;
  logic            [           2:0]                srv_recip_op;
  logic            [           3:0]                srv_recip_tag;
  logic            [          31:0]                srv_recip_a;
  logic                                            srv_lane_issue;
  logic                                            srv_recip_issue;
  logic                                            srv_recip_rsqrt;
  logic            [          31:0]                srv_recip_operand;
  logic            [           7:0]                srv_recip_shift;
  logic            [REQUESTERS-1:0]                srv_rsp_valid_q;
  smo_scalar_rsp_t [REQUESTERS-1:0]                srv_rsp_q;

  assign sinr_ldl_req_ready = !srv_valid_q[REQ_SINR];
  assign ssor_ldl_req_ready = !srv_valid_q[REQ_SSOR];
  assign ldl_sinr_rsp_valid = srv_rsp_valid_q[REQ_SINR];
  assign ldl_sinr_rsp = srv_rsp_q[REQ_SINR];
  assign ldl_ssor_rsp_valid = srv_rsp_valid_q[REQ_SSOR];
  assign ldl_ssor_rsp = srv_rsp_q[REQ_SSOR];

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

  // Round robin between the requesters: when both can use the same unit, the one not served last wins
  assign srv_lane_pick = srv_lane_ok[REQ_SSOR] && (!srv_lane_ok[REQ_SINR] || srv_favor_ssor_q);
  assign srv_recip_pick = srv_recip_ok[REQ_SSOR] && (!srv_recip_ok[REQ_SINR] || srv_favor_ssor_q);
  assign srv_lane_req = srv_req_q[srv_lane_pick];
  assign srv_recip_op = srv_req_q[srv_recip_pick].op;
  assign srv_recip_tag = srv_req_q[srv_recip_pick].tag;
  assign srv_recip_a = srv_req_q[srv_recip_pick].a;

  // Reciprocal square root: x = f * 4^k with f in [1, 4), result rsqrt(f) * 2^-k
  always_comb begin
    srv_recip_rsqrt   = (srv_recip_op == SMO_SCALAR_RSQRT);

    // k = floor((e - 127) / 2) = floor((e + 1) / 2) - 64 for the biased exponent e
    srv_recip_shift   = 8'(({1'b0, srv_recip_a[30:23]} + 9'd1) >> 1) - 8'd64;
    srv_recip_operand = srv_recip_a;
    if (srv_recip_rsqrt) begin
      srv_recip_operand = {1'b0, srv_recip_a[23] ? 8'd127 : 8'd128, srv_recip_a[22:0]};
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Whitening factors

  typedef enum logic [2:0] {
    WHITEN_IDLE,
    WHITEN_CONVERT,
    WHITEN_ISSUE,
    WHITEN_WAIT,
    WHITEN_SEND
  } whiten_e;

  whiten_e                                     whiten_q;
  smo_slot_t                                   cfg_slot_q;
  logic      [ SMO_PORTS-1:0]                  cfg_mask_q;
  logic      [ SMO_PORTS-1:0][  SMO_VAR_W-1:0] cfg_var_q;
  logic      [  SMO_PORT_W:0]                  whiten_port_q;
  logic      [  SMO_PORT_W:0]                  whiten_done_q;
  logic      [ SMO_PORTS-1:0][            3:0] port_k_q;
  logic      [ SMO_PORTS-1:0][           31:0] port_f_q;
  logic      [           3:0]                  kmin_q;
  logic                                        any_port_q;
  logic      [ SMO_PORTS-1:0][SMO_WHITE_W-1:0] wp_q;
  logic                                        whiten_issue;

  // Current port: clamp, convert, split into f * 4^k
  logic      [          31:0]                  port_var;
  logic      [          45:0]                  port_norm;
  logic      [          30:0]                  port_fp;
  logic      [           3:0]                  port_k;
  logic      [          31:0]                  port_f;

  logic      [          31:0]                  port_var_q;
  logic      [SMO_PORT_W-1:0]                  convert_port_q;

  always_comb begin
    port_var = cfg_var_q[whiten_port_q[SMO_PORT_W-1:0]];
    if (port_var == 32'd0) port_var = 32'd1;
    if (port_var > VAR_MAX) port_var = VAR_MAX;
  end

  logic convert_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_var_q <= '0;
      convert_port_q <= '0;
      convert_valid_q <= 1'b0;
    end else begin
      port_var_q <= port_var;
      convert_port_q <= whiten_port_q[SMO_PORT_W-1:0];
      convert_valid_q <= (whiten_q == WHITEN_CONVERT) && !whiten_port_q[SMO_PORT_W];
    end
  end

  always_comb begin
    port_norm = normalize40({port_var_q, 8'd0});
    port_fp = 31'(round_fp(1'b0, port_norm[39:0], port_norm[45:40], 11'sd158));
    port_k = 4'((port_fp[30:23] - 8'd127) >> 1);
    port_f = {1'b0, port_fp[30:23] - {3'd0, port_k, 1'b0}, port_fp[22:0]};
  end

  assign jobq_ldl_cfg_ready = (whiten_q == WHITEN_IDLE);
  assign whiten_issue = (whiten_q == WHITEN_ISSUE) && !(fire && group_q.recip.valid);

  // LLR scale of the configured job as binary32: llr_scale / 256
  logic [45:0] scale_norm;
  assign scale_norm = normalize40({jobq_ldl_cfg.llr_scale, 24'd0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      whiten_q <= WHITEN_IDLE;
      cfg_slot_q <= '0;
      cfg_mask_q <= '0;
      cfg_var_q <= '0;
      whiten_port_q <= '0;
      kmin_q <= '0;
      any_port_q <= 1'b0;
      scale_q <= '0;
    end else begin
      unique case (whiten_q)
        WHITEN_IDLE: begin
          if (jobq_ldl_cfg_valid) begin
            cfg_slot_q <= jobq_ldl_cfg.slot;
            cfg_mask_q <= jobq_ldl_cfg.port_mask;
            cfg_var_q <= jobq_ldl_cfg.noise_var;
            scale_q[jobq_ldl_cfg.slot] <= round_fp(
                1'b0, scale_norm[39:0], scale_norm[45:40], 11'sd134
            );
            whiten_port_q <= '0;
            kmin_q <= 4'hF;
            any_port_q <= 1'b0;
            whiten_q <= WHITEN_CONVERT;
          end
        end
        WHITEN_CONVERT: begin
          // The selected variance is registered first (port_var_q), so conversion trails selection by a cycle
          if (convert_valid_q) begin
            port_k_q[convert_port_q] <= port_k;
            port_f_q[convert_port_q] <= port_f;
            if (cfg_mask_q[convert_port_q]) begin
              any_port_q <= 1'b1;
              if (port_k < kmin_q) kmin_q <= port_k;
            end
          end
          whiten_port_q <= whiten_port_q + 1'b1;
          if (whiten_port_q == (SMO_PORT_W + 1)'(SMO_PORTS)) begin
            whiten_port_q <= '0;
            whiten_q <= WHITEN_ISSUE;
          end
        end
        WHITEN_ISSUE: begin
          if (!any_port_q) kmin_q <= '0;
          if (whiten_issue) begin
            whiten_port_q <= whiten_port_q + 1'b1;
            if (whiten_port_q == (SMO_PORT_W + 1)'(SMO_PORTS - 1)) begin
              whiten_q <= WHITEN_WAIT;
            end
          end
        end
        WHITEN_WAIT: begin
          if (whiten_done_q == (SMO_PORT_W + 1)'(SMO_PORTS)) whiten_q <= WHITEN_SEND;
        end
        WHITEN_SEND: begin
          if (ldl_seq_whiten_ready) whiten_q <= WHITEN_IDLE;
        end
        default: whiten_q <= WHITEN_IDLE;
      endcase
    end
  end

  assign ldl_seq_whiten_valid = (whiten_q == WHITEN_SEND);
  assign ldl_seq_whiten = '{slot: cfg_slot_q, kmin: kmin_q, wp: wp_q};

  // ---------------------------------------------------------------------------------------------------------
  // Lanes

  typedef struct packed {
    logic       valid;
    logic       service;
    logic       requester;
    logic       m_entry;
    ldl_addr_t  dst;
    logic [3:0] tag;
  } lane_tag_t;

  logic      [63:0] lane_c_q  [LDL_LANES];
  logic      [63:0] lane_a_q  [LDL_LANES];
  logic      [63:0] lane_b_q  [LDL_LANES];
  logic             lane_sub_q[LDL_LANES];
  logic      [63:0] lane_z    [LDL_LANES];
  lane_tag_t        lane_tag_q[LDL_LANES] [LANE_LAT+1];

  for (genvar lane = 0; lane < LDL_LANES; lane++) begin : g_lane
    smo_ldl_cmac u_cmac (
        .clk(clk),
        .c(lane_c_q[lane]),
        .a(lane_a_q[lane]),
        .b(lane_b_q[lane]),
        .subtract(lane_sub_q[lane]),
        .z_s9(lane_z[lane])
    );
  end

  // A service operation takes lane 3 only when the waiting group does not use it, whether the group fires or
  // not. The operand registers then load from the group's sources without waiting for the scoreboard, which
  // keeps the issue decision off the register-file read path. Operands loaded for a group that does not fire
  // are never tagged valid, and the lane captures its operands every cycle, so they are simply dropped.
  assign srv_lane_issue = (|srv_lane_ok) && !group_q.lane[LDL_LANES-1].valid;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      if (group_q.lane[lane].valid) begin
        lane_c_q[lane] <= rf_read(group_q.lane[lane].c);
        lane_a_q[lane] <= rf_read(
            group_q.lane[lane].a
        ) ^ (group_q.lane[lane].conj_a ? {FP_SIGN, 32'd0} : 64'd0);
        lane_b_q[lane] <= rf_read(
            group_q.lane[lane].b
        ) ^ (group_q.lane[lane].conj_b ? {FP_SIGN, 32'd0} : 64'd0);
        lane_sub_q[lane] <= group_q.lane[lane].subtract;
      end else if (lane == LDL_LANES - 1 && srv_lane_issue) begin
        lane_c_q[lane] <= {32'd0, (srv_lane_req.op == SMO_SCALAR_ADD) ? srv_lane_req.a : 32'd0};
        lane_a_q[lane] <= {
          32'd0, (srv_lane_req.op == SMO_SCALAR_ADD) ? srv_lane_req.b : srv_lane_req.a
        };
        lane_b_q[lane] <= {32'd0, (srv_lane_req.op == SMO_SCALAR_ADD) ? FP_ONE : srv_lane_req.b};
        lane_sub_q[lane] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LDL_LANES; lane++) begin
        for (int stage = 0; stage <= LANE_LAT; stage++) begin
          lane_tag_q[lane][stage] <= '0;
        end
      end
    end else begin
      for (int lane = 0; lane < LDL_LANES; lane++) begin
        lane_tag_q[lane][0] <= '0;
        if (fire && group_q.lane[lane].valid) begin
          lane_tag_q[lane][0] <= '{
              valid: 1'b1,
              service: 1'b0,
              requester: 1'b0,
              m_entry: group_q.lane[lane].m_entry,
              dst: group_q.lane[lane].dst,
              tag: 4'd0
          };
        end else if (lane == LDL_LANES - 1 && srv_lane_issue) begin
          lane_tag_q[lane][0] <= '{
              valid: 1'b1,
              service: 1'b1,
              requester: srv_lane_pick,
              m_entry: 1'b0,
              dst: '0,
              tag: srv_lane_req.tag
          };
        end
        for (int stage = 1; stage <= LANE_LAT; stage++) begin
          lane_tag_q[lane][stage] <= lane_tag_q[lane][stage-1];
        end
      end
    end
  end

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
    logic [3:0]            tag;
    logic                  requester;
    logic                  rsqrt;
    logic                  zero;
    logic [7:0]            shift;
  } recip_tag_t;

  logic       [31:0] recip_src_q;
  logic       [31:0] recip_aux_q;
  ldl_pre_e          recip_pre_q;
  logic              recip_rsqrt_q;
  ldl_addr_t         recip_side_q;
  logic       [ 2:0] recip_pivot_q;
  recip_tag_t        recip_tag_q      [RECIP_LAT+1];
  logic       [31:0] recip_operand;
  logic              recip_unreliable;
  logic       [31:0] recip_result;

  assign srv_recip_issue = (|srv_recip_ok) && !(fire && group_q.recip.valid) && !whiten_issue;

  // Pivot floor and reliability test, or the clamp of the gain
  always_comb begin
    logic [8:0] scaled_exp;
    recip_operand = recip_src_q;
    recip_unreliable = 1'b0;
    unique case (recip_pre_q)
      LDL_PRE_FLOOR: begin
        if (fp_less(recip_src_q, FP_ONE)) recip_operand = FP_ONE;
        scaled_exp = {1'b0, recip_src_q[30:23]} + 9'd12;
        recip_unreliable = recip_src_q[31] || (recip_src_q[30:23] == 8'd0) ||
            ({scaled_exp, recip_src_q[22:0]} < {1'b0, recip_aux_q[30:0]});
      end
      LDL_PRE_CLAMP: begin
        if (fp_less(recip_src_q, recip_aux_q)) recip_operand = recip_aux_q;
        if (fp_less(FP_ONE, recip_operand)) recip_operand = FP_ONE;
      end
      default: ;
    endcase
  end

  smo_ldl_recip u_recip (
      .clk(clk),
      .operand(recip_operand),
      .rsqrt(recip_rsqrt_q),
      .result_s14(recip_result)
  );

  always_ff @(posedge clk) begin
    if (fire && group_q.recip.valid) begin
      recip_src_q   <= rf_read(group_q.recip.src) [31:0];
      recip_aux_q   <= rf_read(group_q.recip.aux) [31:0];
      recip_pre_q   <= group_q.recip.pre;
      recip_rsqrt_q <= 1'b0;
      recip_side_q  <= group_q.recip.side;
      recip_pivot_q <= group_q.recip.pivot;
    end else begin
      recip_pre_q   <= LDL_PRE_NONE;
      recip_rsqrt_q <= whiten_issue || srv_recip_rsqrt;
      recip_src_q   <= whiten_issue ? port_f_q[whiten_port_q[SMO_PORT_W-1:0]] : srv_recip_operand;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
            tag: '0,
            requester: 1'b0,
            rsqrt: 1'b0,
            zero: 1'b0,
            shift: '0
        };
      end else if (whiten_issue) begin
        recip_tag_q[0] <= '{
            valid: 1'b1,
            kind: RECIP_TO_WHITEN,
            dst: '0,
            port: whiten_port_q[SMO_PORT_W-1:0],
            tag: '0,
            requester: 1'b0,
            rsqrt: 1'b0,
            zero: 1'b0,
            shift: '0
        };
      end else if (srv_recip_issue) begin
        recip_tag_q[0] <= '{
            valid: 1'b1,
            kind: RECIP_TO_SERVICE,
            dst: '0,
            port: '0,
            tag: srv_recip_tag,
            requester: srv_recip_pick,
            rsqrt: srv_recip_rsqrt,
            zero: srv_recip_a[31] || (srv_recip_a[30:23] == 8'd0),
            shift: srv_recip_shift
        };
      end
      for (int stage = 1; stage <= RECIP_LAT; stage++) begin
        recip_tag_q[stage] <= recip_tag_q[stage-1];
      end
    end
  end

  // Whitening factor from the reciprocal square root: round_half_up(r * 2^(15 - s)), s = k - kmin
  logic [25:0] wp_root;
  logic [ 5:0] wp_shift;
  logic [25:0] wp_value;

  always_comb begin
    wp_root = {3'b001, recip_result[22:0]};
    wp_shift = 6'd8 + 6'(port_k_q[recip_tag_q[RECIP_LAT].port] - kmin_q) + 6'(8'd127 - recip_result[30:23]);
    wp_value = (wp_root + (26'd1 << (wp_shift - 6'd1))) >> wp_shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_q <= '0;
      whiten_done_q <= '0;
    end else begin
      if (whiten_q == WHITEN_CONVERT) whiten_done_q <= '0;
      if (recip_tag_q[RECIP_LAT].valid && recip_tag_q[RECIP_LAT].kind == RECIP_TO_WHITEN) begin
        whiten_done_q <= whiten_done_q + 1'b1;
        if (!cfg_mask_q[recip_tag_q[RECIP_LAT].port]) begin
          wp_q[recip_tag_q[RECIP_LAT].port] <= '0;
        end else begin
          wp_q[recip_tag_q[RECIP_LAT].port] <= (wp_value > 26'(WP_MAX)) ? WP_MAX : wp_value[15:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Scalar service buffers and responses

  logic [REQUESTERS-1:0] srv_take;
  logic [REQUESTERS-1:0] srv_issued;
  logic [REQUESTERS-1:0] srv_lane_done;
  logic [REQUESTERS-1:0] srv_recip_done;
  logic [          31:0] srv_rsqrt_result;

  assign srv_take = {
    ssor_ldl_req_valid && ssor_ldl_req_ready, sinr_ldl_req_valid && sinr_ldl_req_ready
  };

  always_comb begin
    logic [7:0] scaled_exp;
    scaled_exp = recip_result[30:23] - recip_tag_q[RECIP_LAT].shift;
    srv_rsqrt_result = recip_tag_q[RECIP_LAT].zero ? 32'd0 : {1'b0, scaled_exp, recip_result[22:0]};
    for (int req = 0; req < REQUESTERS; req++) begin
      srv_issued[req] = (srv_lane_issue && srv_lane_pick == req[0]) ||
          (srv_recip_issue && srv_recip_pick == req[0]);
      srv_lane_done[req] = lane_tag_q[LDL_LANES-1][LANE_LAT].valid &&
          lane_tag_q[LDL_LANES-1][LANE_LAT].service && lane_tag_q[LDL_LANES-1][LANE_LAT].requester == req[0];
      srv_recip_done[req] = recip_tag_q[RECIP_LAT].valid && recip_tag_q[RECIP_LAT].kind == RECIP_TO_SERVICE &&
          recip_tag_q[RECIP_LAT].requester == req[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srv_valid_q <= '0;
      srv_req_q <= '0;
      srv_favor_ssor_q <= 1'b0;
      rsp_busy_q <= '0;
      srv_rsp_valid_q <= '0;
      srv_rsp_q <= '0;
    end else begin
      if (srv_issued[REQ_SINR] && !srv_issued[REQ_SSOR]) srv_favor_ssor_q <= 1'b1;
      if (srv_issued[REQ_SSOR] && !srv_issued[REQ_SINR]) srv_favor_ssor_q <= 1'b0;

      for (int req = 0; req < REQUESTERS; req++) begin
        if (srv_take[req]) begin
          srv_valid_q[req] <= 1'b1;
          srv_req_q[req]   <= (req == REQ_SSOR) ? ssor_ldl_req : sinr_ldl_req;
        end else if (srv_issued[req]) begin
          srv_valid_q[req] <= 1'b0;
        end

        rsp_busy_q[req] <= rsp_busy_q[req] >> 1;
        if (srv_lane_issue && srv_lane_pick == req[0]) rsp_busy_q[req][LANE_LAT] <= 1'b1;
        if (srv_recip_issue && srv_recip_pick == req[0]) rsp_busy_q[req][RECIP_LAT] <= 1'b1;

        srv_rsp_valid_q[req] <= srv_lane_done[req] || srv_recip_done[req];
        if (srv_lane_done[req]) begin
          srv_rsp_q[req] <= '{
              tag: lane_tag_q[LDL_LANES-1][LANE_LAT].tag,
              result: lane_z[LDL_LANES-1][31:0]
          };
        end else if (srv_recip_done[req]) begin
          srv_rsp_q[req] <= '{
              tag: recip_tag_q[RECIP_LAT].tag,
              result: recip_tag_q[RECIP_LAT].rsqrt ? srv_rsqrt_result : recip_result
          };
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Gram entries: convert, scale by 2^-2E, add one on the diagonal

  typedef struct packed {
    logic       valid;
    logic       diag;
    logic [2:0] row;
    logic [2:0] col;
  } gram_tag_t;

  logic               gram_accept;
  logic               gram_first;
  gram_tag_t          gram_tag_q   [GRAM_LAT+1];
  logic signed [10:0] gram_exp_q   [         2];
  logic        [ 1:0] gram_sign_q  [         2];
  logic        [39:0] gram_mag_q   [         2];
  logic        [45:0] gram_norm_q  [         2];
  logic        [31:0] gram_fp_q    [         2];
  logic        [31:0] gram_im_q    [         3];
  logic        [31:0] gram_sum_re;
  logic               gram_diag_s2;

  assign seq_ldl_gram_ready = (load_q == LOAD_ACTIVE) ||
      (load_q == LOAD_IDLE && ctrl_q != CTRL_COMPUTE && ctrl_q != CTRL_DRAIN);
  assign gram_accept = seq_ldl_gram_valid && seq_ldl_gram_ready;
  assign gram_first = gram_accept && (load_q == LOAD_IDLE);

  always_ff @(posedge clk) begin
    if (gram_accept) begin
      gram_sign_q[0] <= {seq_ldl_gram.value.im[SMO_ACC_W-1], seq_ldl_gram.value.re[SMO_ACC_W-1]};
      gram_mag_q[0]  <= seq_ldl_gram.value.re[SMO_ACC_W-1] ? 40'(-seq_ldl_gram.value.re) : seq_ldl_gram.value.re;
      gram_mag_q[1]  <= seq_ldl_gram.value.im[SMO_ACC_W-1] ? 40'(-seq_ldl_gram.value.im) : seq_ldl_gram.value.im;
      gram_exp_q[0] <= 11'sd166 - 11'sd2 * $signed({6'd0, seq_ldl_gram.exponent});
    end
    for (int part = 0; part < 2; part++) begin
      gram_norm_q[part] <= normalize40(gram_mag_q[part]);
      gram_fp_q[part] <= round_fp(
          gram_sign_q[1][part], gram_norm_q[part][39:0], gram_norm_q[part][45:40], gram_exp_q[1]
      );
    end
    gram_exp_q[1]  <= gram_exp_q[0];
    gram_sign_q[1] <= gram_sign_q[0];
    gram_im_q[0]   <= gram_fp_q[1];
    gram_im_q[1]   <= gram_im_q[0];
    gram_im_q[2]   <= gram_im_q[1];
  end

  assign gram_diag_s2 = gram_tag_q[2].diag;

  smo_ldl_fadd u_gram_add (
      .clk(clk),
      .a(gram_fp_q[0]),
      .b(gram_diag_s2 ? FP_ONE : 32'd0),
      .result_s3(gram_sum_re)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage <= GRAM_LAT; stage++) begin
        gram_tag_q[stage] <= '0;
      end
    end else begin
      gram_tag_q[0] <= '0;
      if (gram_accept) begin
        gram_tag_q[0] <= '{
            valid:
            (
            seq_ldl_gram.row <= seq_ldl_gram.col
            ) && (
            {1'b0, seq_ldl_gram.col} < (gram_first ? seq_ldl_gram.n_layers : load_layers_q)
            ),
            diag: (seq_ldl_gram.row == seq_ldl_gram.col),
            row: seq_ldl_gram.row,
            col: seq_ldl_gram.col
        };
      end
      for (int stage = 1; stage <= GRAM_LAT; stage++) begin
        gram_tag_q[stage] <= gram_tag_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Register file writes and scoreboard

  logic [SMO_LAYER_W:0] stat_index_q;
  logic [SMO_LAYER_W:0] row_index_q;
  logic [          7:0] max_exp_q;
  logic [          6:0] in_flight_q;
  logic [          2:0] fired_ops;
  logic [          2:0] retired_ops;

  always_comb begin
    fired_ops   = '0;
    retired_ops = '0;
    if (fire) begin
      for (int lane = 0; lane < LDL_LANES; lane++) fired_ops += 3'(group_q.lane[lane].valid);
      fired_ops += 3'(group_q.recip.valid);
    end
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      retired_ops += 3'(lane_tag_q[lane][LANE_LAT].valid && !lane_tag_q[lane][LANE_LAT].service);
    end
    retired_ops += 3'(recip_tag_q[RECIP_LAT].valid && recip_tag_q[RECIP_LAT].kind == RECIP_TO_RF);
  end

  // Largest exponent of the entries of M written so far
  logic [7:0] max_exp_d;

  always_comb begin
    max_exp_d = max_exp_q;
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      if (lane_tag_q[lane][LANE_LAT].valid && lane_tag_q[lane][LANE_LAT].m_entry) begin
        if (lane_z[lane][30:23] > max_exp_d) max_exp_d = lane_z[lane][30:23];
        if (lane_z[lane][62:55] > max_exp_d) max_exp_d = lane_z[lane][62:55];
      end
    end
  end

  task automatic rf_write(input ldl_addr_t addr, input logic [63:0] value);
    unique case (addr.bank)
      LDL_BANK_S: bank_s_q[addr.index[5:0]] <= value;
      LDL_BANK_N: bank_n_q[addr.index[5:0]] <= value;
      LDL_BANK_P: bank_p_q[addr.index[5:0]] <= value;
      LDL_BANK_B: bank_b_q[addr.index[5:0]] <= value;
      LDL_BANK_LAYER: bank_layer_q[addr.index] <= value[31:0];
      default: ;
    endcase
  endtask

  always_ff @(posedge clk) begin
    if (gram_tag_q[GRAM_LAT].valid) begin
      rf_write(ldl_tri_addr(
               LDL_BANK_S, {1'b0, gram_tag_q[GRAM_LAT].row}, {1'b0, gram_tag_q[GRAM_LAT].col}), {
               gram_tag_q[GRAM_LAT].diag ? 32'd0 : gram_im_q[2], gram_sum_re});
      if (gram_tag_q[GRAM_LAT].diag) begin
        rf_write(ldl_scalar_addr(LDL_SC_DIAG, {1'b0, gram_tag_q[GRAM_LAT].row}), {32'd0, gram_sum_re
                 });
      end
    end
    for (int lane = 0; lane < LDL_LANES; lane++) begin
      if (lane_tag_q[lane][LANE_LAT].valid && !lane_tag_q[lane][LANE_LAT].service) begin
        rf_write(lane_tag_q[lane][LANE_LAT].dst, lane_z[lane]);
      end
    end
    if (recip_tag_q[RECIP_LAT].valid && recip_tag_q[RECIP_LAT].kind == RECIP_TO_RF) begin
      rf_write(recip_tag_q[RECIP_LAT].dst, {32'd0, recip_result});
    end
    if (recip_tag_q[0].valid && recip_tag_q[0].kind == RECIP_TO_RF && recip_pre_q == LDL_PRE_CLAMP) begin
      rf_write(recip_side_q, {32'd0, recip_operand});
    end
  end

  task automatic pend_update(input ldl_addr_t addr, input logic value);
    unique case (addr.bank)
      LDL_BANK_S: pend_s_q[addr.index[5:0]] <= value;
      LDL_BANK_N: pend_n_q[addr.index[5:0]] <= value;
      LDL_BANK_P: pend_p_q[addr.index[5:0]] <= value;
      LDL_BANK_B: pend_b_q[addr.index[5:0]] <= value;
      LDL_BANK_LAYER: pend_layer_q[addr.index] <= value;
      default: ;
    endcase
  endtask

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_s_q <= '0;
      pend_n_q <= '0;
      pend_p_q <= '0;
      pend_b_q <= '0;
      pend_layer_q <= '0;
      unreliable_q <= '0;
      max_exp_q <= '0;
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 7'(fired_ops) - 7'(retired_ops);

      // Clear on write
      if (gram_tag_q[GRAM_LAT].valid) begin
        pend_update(ldl_tri_addr(
                    LDL_BANK_S, {1'b0, gram_tag_q[GRAM_LAT].row}, {1'b0, gram_tag_q[GRAM_LAT].col}),
                    1'b0);
        if (gram_tag_q[GRAM_LAT].diag) begin
          pend_update(ldl_scalar_addr(LDL_SC_DIAG, {1'b0, gram_tag_q[GRAM_LAT].row}), 1'b0);
        end
      end
      for (int lane = 0; lane < LDL_LANES; lane++) begin
        if (lane_tag_q[lane][LANE_LAT].valid && !lane_tag_q[lane][LANE_LAT].service) begin
          pend_update(lane_tag_q[lane][LANE_LAT].dst, 1'b0);
        end
      end
      if (recip_tag_q[RECIP_LAT].valid && recip_tag_q[RECIP_LAT].kind == RECIP_TO_RF) begin
        pend_update(recip_tag_q[RECIP_LAT].dst, 1'b0);
      end
      if (recip_tag_q[0].valid && recip_tag_q[0].kind == RECIP_TO_RF && recip_pre_q == LDL_PRE_CLAMP) begin
        pend_update(recip_side_q, 1'b0);
      end

      // Set on issue
      if (fire) begin
        for (int lane = 0; lane < LDL_LANES; lane++) begin
          if (group_q.lane[lane].valid) pend_update(group_q.lane[lane].dst, 1'b1);
        end
        if (group_q.recip.valid) begin
          pend_update(group_q.recip.dst, 1'b1);
          if (group_q.recip.pre == LDL_PRE_CLAMP) pend_update(group_q.recip.side, 1'b1);
        end
      end

      // Every entry of the new PRB's A is pending until its conversion is written
      if (gram_first) begin
        pend_s_q <= '1;
        for (int layer = 0; layer < SMO_LAYERS; layer++) begin
          pend_layer_q[int'(LDL_SC_DIAG)*8+layer] <= 1'b1;
        end
      end

      // Reliability of each pivot, and the largest exponent of M
      if (prog_start) begin
        unreliable_q <= '0;
        max_exp_q <= '0;
      end else begin
        if (recip_tag_q[0].valid && recip_tag_q[0].kind == RECIP_TO_RF && recip_pre_q == LDL_PRE_FLOOR) begin
          unreliable_q[recip_pivot_q] <= recip_unreliable;
        end
        max_exp_q <= max_exp_d;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Sequencing of one PRB

  logic output_done;

  assign prog_start = (ctrl_q == CTRL_IDLE) && (load_q != LOAD_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= CTRL_IDLE;
      load_q <= LOAD_IDLE;
      load_slot_q <= '0;
      load_prb_q <= '0;
      load_layers_q <= '0;
      load_ctx_q <= '0;
      prb_slot_q <= '0;
      prb_index_q <= '0;
      layers_q <= '0;
      layer_ctx_q <= '0;
    end else begin
      if (gram_first) begin
        load_slot_q <= seq_ldl_gram.slot;
        load_prb_q <= seq_ldl_gram.prb;
        load_layers_q <= seq_ldl_gram.n_layers;
        load_ctx_q <= seq_ldl_gram.layer;
      end
      if (prog_start) begin
        prb_slot_q <= load_slot_q;
        prb_index_q <= load_prb_q;
        layers_q <= load_layers_q;
        layer_ctx_q <= load_ctx_q;
      end

      unique case (load_q)
        LOAD_IDLE: if (gram_accept) load_q <= seq_ldl_gram.last ? LOAD_FULL : LOAD_ACTIVE;
        LOAD_ACTIVE: if (gram_accept && seq_ldl_gram.last) load_q <= LOAD_FULL;
        default: ;
      endcase

      unique case (ctrl_q)
        CTRL_IDLE: if (prog_start) ctrl_q <= CTRL_COMPUTE;
        CTRL_COMPUTE: if (!prog_busy_q) ctrl_q <= CTRL_DRAIN;
        CTRL_DRAIN: begin
          if (in_flight_q == '0 && load_q == LOAD_FULL) begin
            ctrl_q <= CTRL_OUTPUT;
            load_q <= LOAD_IDLE;
          end
        end
        CTRL_OUTPUT: if (output_done) ctrl_q <= CTRL_IDLE;
        default: ctrl_q <= CTRL_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Output of the rows of M and of the per-layer statistics

  logic signed [7:0] m_exponent;
  assign m_exponent = (max_exp_q == 8'd0) ? 8'sd0 : 8'(9'd141 - {1'b0, max_exp_q});

  // Stage A: raw row
  logic        row_a_valid_q;
  logic [ 2:0] row_a_index_q;
  logic [63:0] row_a_value_q  [SMO_LAYERS];
  logic [31:0] row_a_beta_q;
  logic        row_a_erased_q;
  logic        row_a_used_q;
  logic        row_a_load;
  logic        row_b_load;

  logic        stats_sent;

  // The last row waits until smo_sinr has taken every statistic of the PRB. Its receipt then tells smo_seq
  // that the statistics are in, so seq can let the job's end-of-job item follow them.
  assign stats_sent = (stat_index_q == layers_q) && !ldl_sinr_stat_valid;
  assign row_b_load = row_a_valid_q && (!ldl_seq_minv_valid || ldl_seq_minv_ready) &&
      (row_a_index_q != 3'(SMO_LAYERS - 1) || stats_sent);
  assign row_a_load = (ctrl_q == CTRL_OUTPUT) && (row_index_q < 4'(SMO_LAYERS)) && (!row_a_valid_q || row_b_load);

  function automatic ldl_addr_t m_addr(input logic [3:0] row, input logic [3:0] col);
    if (row < col) return ldl_tri_addr(LDL_BANK_N, row, col);
    if (row > col) return ldl_tri_addr(LDL_BANK_P, col, row);
    return ldl_tri_addr((col == 4'(layers_q) - 4'd1) ? LDL_BANK_P : LDL_BANK_B, row, col);
  endfunction

  always_ff @(posedge clk) begin
    if (row_a_load) begin
      row_a_index_q  <= row_index_q[2:0];
      row_a_used_q   <= (row_index_q < layers_q);
      row_a_erased_q <= erased[row_index_q[2:0]] && (row_index_q < layers_q);
      row_a_beta_q   <= bank_layer_q[int'(LDL_SC_T2)*8+int'(row_index_q[2:0])];
      for (int col = 0; col < SMO_LAYERS; col++) begin
        row_a_value_q[col] <= (row_index_q < layers_q && col < int'(layers_q)) ?
            rf_read(m_addr({1'b0, row_index_q[2:0]}, 4'(col))) : 64'd0;
      end
    end
  end

  // Stage B: rounded row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldl_seq_minv_valid <= 1'b0;
      ldl_seq_minv <= '0;
      row_a_valid_q <= 1'b0;
      row_index_q <= '0;
    end else begin
      if (row_b_load) begin
        ldl_seq_minv_valid <= 1'b1;
        ldl_seq_minv.slot <= prb_slot_q;
        ldl_seq_minv.prb <= prb_index_q;
        ldl_seq_minv.row <= row_a_index_q;
        ldl_seq_minv.last <= (row_a_index_q == 3'(SMO_LAYERS - 1));
        ldl_seq_minv.exponent <= m_exponent;
        ldl_seq_minv.erased <= row_a_erased_q;
        ldl_seq_minv.beta <= row_a_used_q ? to_beta(row_a_beta_q) : '0;
        for (int col = 0; col < SMO_LAYERS; col++) begin
          ldl_seq_minv.value[col].re <= to_m16(row_a_value_q[col][31:0], m_exponent);
          ldl_seq_minv.value[col].im <= to_m16(row_a_value_q[col][63:32], m_exponent);
        end
      end else if (ldl_seq_minv_ready) begin
        ldl_seq_minv_valid <= 1'b0;
      end

      if (row_a_load) begin
        row_a_valid_q <= 1'b1;
        row_index_q   <= row_index_q + 1'b1;
      end else if (row_b_load) begin
        row_a_valid_q <= 1'b0;
      end
      if (ctrl_q == CTRL_DRAIN) row_index_q <= '0;
    end
  end

  // Statistics
  logic stat_load;
  assign stat_load = (ctrl_q == CTRL_OUTPUT) && (stat_index_q < layers_q) &&
      (!ldl_sinr_stat_valid || ldl_sinr_stat_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldl_sinr_stat_valid <= 1'b0;
      ldl_sinr_stat <= '0;
      stat_index_q <= '0;
    end else begin
      if (stat_load) begin
        ldl_sinr_stat_valid <= 1'b1;
        ldl_sinr_stat.slot <= prb_slot_q;
        ldl_sinr_stat.prb <= prb_index_q;
        ldl_sinr_stat.layer <= stat_index_q[2:0];
        ldl_sinr_stat.report_idx <= layer_ctx_q[stat_index_q[2:0]].report_idx;
        ldl_sinr_stat.last <= (stat_index_q + 1'b1 == layers_q);
        ldl_sinr_stat.erased <= erased[stat_index_q[2:0]];
        ldl_sinr_stat.gain <= erased[stat_index_q[2:0]] ? 32'd0 :
            bank_layer_q[int'(LDL_SC_U)*8+int'(stat_index_q[2:0])];
        ldl_sinr_stat.inv_diag <= erased[stat_index_q[2:0]] ? 32'd0 :
            bank_layer_q[int'(LDL_SC_GAIN)*8+int'(stat_index_q[2:0])];
        ldl_sinr_stat.sinr <= erased[stat_index_q[2:0]] ? 32'd0 :
            bank_layer_q[int'(LDL_SC_SINR)*8+int'(stat_index_q[2:0])];
        stat_index_q <= stat_index_q + 1'b1;
      end else if (ldl_sinr_stat_ready) begin
        ldl_sinr_stat_valid <= 1'b0;
      end
      if (ctrl_q == CTRL_DRAIN) stat_index_q <= '0;
    end
  end

  assign output_done = (row_index_q == 4'(SMO_LAYERS)) && !row_a_valid_q && !ldl_seq_minv_valid &&
      (stat_index_q == layers_q) && !ldl_sinr_stat_valid;

endmodule
