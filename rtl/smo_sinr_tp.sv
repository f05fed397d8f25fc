// Scalars of the TP UEs of a job. We sum each TP record's per-PRB statistics on smo_ldl's scalar service as they
// arrive, and once a record has all N of them we run its chain of binary32 operations (mean, SINR, lambda,
// beta, then x0 and eL of the twiddle start) and hand the result to smo_idft. Chains run one at a time in record
// order, which is the UE order. One job owns the unit at a time, in configuration order, and lets go when its
// last TP record has been sent or, after a read error, when its end-of-job item arrives first.
module smo_sinr_tp
  import smo_pkg::*;
  import smo_ldl_pkg::*;
  import smo_tp_sizes_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cfg_take,
    // Of the configurations only the slot, the mode, the scale and the record fields are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input smo_rpt_cfg_t cfg,
    input smo_rpt_cfg_t [SMO_SLOTS-1:0] slot_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic eoj_push,
    input smo_slot_t eoj_slot,
    input logic tp_stat_valid,
    output logic tp_stat_ready,
    // The PRB, layer, last and SINR fields are not used for a TP record, nor the noise in exact mode or the
    // inverse diagonal in SSOR mode
    /* verilator lint_off UNUSEDSIGNAL */
    input smo_layer_stat_t tp_stat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic tp_req_valid,
    input logic tp_req_take,
    output smo_scalar_req_t tp_req,
    input logic tp_rsp_valid,
    input smo_scalar_rsp_t tp_rsp,
    output logic [SMO_REPORT_W-1:0] tp_sum_record,
    input smo_fp32_t tp_sum_value,
    output logic tp_sum_write,
    output logic [SMO_REPORT_W-1:0] tp_sum_write_record,
    output smo_fp32_t tp_sum_write_value,
    output logic [SMO_SLOTS-1:0] tp_busy,
    output smo_slot_t tp_own_slot,
    output logic sinr_idft_scal_valid,
    input logic idft_sinr_scal_ready,
    output smo_tp_scal_t sinr_idft_scal
);

  localparam int unsigned RECORDS = SMO_MAX_UE_LAYERS;
  localparam int unsigned REC_W = SMO_REPORT_W;
  localparam int unsigned SEEN_W = SMO_PRB_W;
  localparam int unsigned STAT_DEPTH = SMO_LAYERS;
  localparam int unsigned STAT_COUNT_W = $clog2(STAT_DEPTH + 1);

  // Service tags: bits 1:0 are 3 for this unit, bits 3:2 tell the chain and the statistic's operations apart
  localparam logic [1:0] OP_TP = 2'd3;
  localparam logic [1:0] SEQ_ACC = 2'd0;
  localparam logic [1:0] SEQ_CHAIN = 2'd1;
  localparam logic [1:0] SEQ_ACC_G = 2'd2;
  localparam logic [1:0] SEQ_ACC_V = 2'd3;

  localparam smo_fp32_t FP_ONE = 32'h3F80_0000;
  localparam smo_fp32_t FP_KINV = 32'h3F1B_74EE;
  localparam logic [SMO_TP_X0_W-1:0] X0_MAX = 15'd19897;
  localparam logic [SMO_BETA_W-1:0] BETA_MAX = '1;

  typedef logic [SMO_FP_W-1:0] fp_t;

  // Binary32 of a small unsigned integer (exact below 2^24)
  function automatic fp_t int_to_fp(input logic [15:0] value);
    logic [ 3:0] msb;
    logic [22:0] fraction;
    msb = '0;
    for (int unsigned bit_index = 0; bit_index < 16; bit_index++) begin
      if (value[bit_index]) msb = 4'(bit_index);
    end
    fraction = 23'(39'(value) << (5'd23 - 5'(msb)));
    if (value == '0) return '0;
    return {1'b0, 8'd127 + 8'(msb), fraction};
  endfunction

  // Zero results of either sign become +0
  function automatic fp_t clean(input fp_t value);
    return (value[30:23] == 8'd0) ? '0 : value;
  endfunction

  function automatic fp_t negate(input fp_t value);
    return {~value[31], value[30:0]};
  endfunction

  function automatic fp_t c_of(input smo_mod_e modulation);
    unique case (modulation)
      SMO_MOD_QPSK: return 32'h4035_04F3;
      SMO_MOD_16QAM: return 32'h3FA1_E89B;
      SMO_MOD_64QAM: return 32'h3F1E_01B3;
      default: return 32'h3E9D_130E;
    endcase
  endfunction

  function automatic fp_t e_of(input smo_mod_e modulation);
    unique case (modulation)
      SMO_MOD_QPSK: return 32'h3FB5_04F3;
      SMO_MOD_16QAM: return 32'h3F21_E89B;
      SMO_MOD_64QAM: return 32'h3E9E_01B3;
      default: return 32'h3E1D_130E;
    endcase
  endfunction

  function automatic fp_t lmax_of(input smo_mod_e modulation);
    unique case (modulation)
      SMO_MOD_QPSK: return 32'h47B5_04F3;
      SMO_MOD_16QAM: return 32'h4786_EC81;
      SMO_MOD_64QAM: return 32'h476D_028C;
      default: return 32'h475E_85A9;
    endcase
  endfunction

  // round_half_up of a non-negative binary32 value, capped at 2^18 - 1
  function automatic logic [SMO_BETA_W-1:0] beta_of(input logic [30:0] value);
    logic [ 7:0] exponent;
    logic [ 4:0] shift;
    logic [24:0] rounded;
    exponent = value[30:23];
    if (exponent < 8'd126) return '0;
    if (exponent >= 8'd145) return BETA_MAX;
    shift   = 5'(8'd150 - exponent);
    rounded = ({1'b0, 1'b1, value[22:0]} + (25'd1 << (shift - 5'd1))) >> shift;
    return (rounded > 25'(BETA_MAX)) ? BETA_MAX : SMO_BETA_W'(rounded);
  endfunction

  // floor(lam_c * 2^eL + 1/2) with eL = 141 - (biased exponent of lam_m), capped at 19897
  function automatic logic [SMO_TP_X0_W-1:0] x0_of(input logic [30:0] lam_c,
                                                   input logic [7:0] lam_m_exponent);
    logic signed [9:0] shift;
    logic [24:0] rounded;
    shift = 10'sd9 + signed'({2'b00, lam_m_exponent}) - signed'({2'b00, lam_c[30:23]});
    if (lam_c[30:23] == 8'd0 || shift > 10'sd24) return '0;
    if (shift < 10'sd1) return X0_MAX;
    rounded = ({1'b0, 1'b1, lam_c[22:0]} + (25'd1 << (shift[4:0] - 5'd1))) >> shift[4:0];
    return (rounded > 25'(X0_MAX)) ? X0_MAX : SMO_TP_X0_W'(rounded);
  endfunction

  // ---------------------------------------------------------------------------------------------------------
  // Owning job: slots of jobs with TP records, in configuration order

  smo_slot_t    [          1:0] order_q;
  logic         [          1:0] order_valid_q;
  logic         [SMO_SLOTS-1:0] job_tag_q;
  logic         [SMO_SLOTS-1:0] ended_q;
  logic                         own_live_q;
  logic                         own_ended;
  logic                         release_go;
  logic                         order_push;
  logic                         chain_offer;
  /* verilator lint_off UNUSEDSIGNAL */
  smo_rpt_cfg_t                 own_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign order_push = cfg_take && (cfg.report_tp != '0);
  // A job's report waits until the job has left the unit, also when it still waits behind another one
  always_comb begin
    tp_busy = '0;
    for (int unsigned entry = 0; entry < 2; entry++) begin
      if (order_valid_q[entry]) tp_busy[order_q[entry]] = 1'b1;
    end
  end
  assign tp_own_slot = order_q[0];
  assign own_cfg = slot_cfg[order_q[0]];
  assign own_ended = ended_q[order_q[0]];

  // A job that ends before its TP records are all in gives up the rest of them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SMO_SLOTS; slot++) begin
        if (cfg_take && cfg.slot == smo_slot_t'(slot)) ended_q[slot] <= 1'b0;
        else if (eoj_push && eoj_slot == smo_slot_t'(slot)) ended_q[slot] <= 1'b1;
      end
    end
  end

  // Job tag of each slot, flipped by every job with TP records as smo_idft flips its own at each go
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_tag_q <= '0;
    end else if (order_push) begin
      job_tag_q[cfg.slot] <= !job_tag_q[cfg.slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q <= '0;
      order_valid_q <= '0;
      own_live_q <= 1'b0;
    end else begin
      if (release_go) begin
        order_q[0] <= order_q[1];
        order_valid_q[0] <= order_valid_q[1];
        order_valid_q[1] <= 1'b0;
        own_live_q <= 1'b0;
      end else if (order_valid_q[0]) begin
        own_live_q <= 1'b1;
      end
      if (order_push) begin
        if (release_go ? !order_valid_q[1] : !order_valid_q[0]) begin
          order_q[0] <= cfg.slot;
          order_valid_q[0] <= 1'b1;
        end else begin
          order_q[1] <= cfg.slot;
          order_valid_q[1] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Per-record sums of the owning job. asum or gsum lives in smo_sinr's SINR sum of the record.

  // Operations of one statistic: the exact-mode add, or in SSOR mode the square of g, its add, and the adds of
  // g and v, which go out back to back while the square is on its way
  localparam int unsigned ACC_A = 0;
  localparam int unsigned ACC_SQUARE = 1;
  localparam int unsigned ACC_Q = 2;
  localparam int unsigned ACC_G = 3;
  localparam int unsigned ACC_V = 4;
  localparam int unsigned ACC_OPS = 5;

  // A statistic as queued: other is a(p) in exact mode (1.0 when erased) and v(p) in SSOR mode
  typedef struct packed {
    logic [REC_W-1:0] record;
    logic             erased;
    fp_t              gain;
    fp_t              other;
  } stat_entry_t;

  logic            [     RECORDS-1:0][SEEN_W-1:0] seen_q;
  logic            [     RECORDS-1:0]             kept_q;
  fp_t             [     RECORDS-1:0]             qsum_q;
  fp_t             [     RECORDS-1:0]             vsum_q;
  logic            [     ACC_OPS-1:0]             acc_need_q;
  logic            [     ACC_OPS-1:0]             acc_issued_q;
  logic            [     ACC_OPS-1:0]             acc_done_q;
  logic            [     ACC_OPS-1:0]             acc_pick;
  logic            [     ACC_OPS-1:0]             acc_answer;
  logic            [       REC_W-1:0]             acc_record_q;
  fp_t                                            acc_gain_q;
  fp_t                                            acc_other_q;
  fp_t                                            acc_square_q;
  logic                                           acc_idle;
  logic                                           stat_accept;
  logic                                           queue_in_ready;
  stat_entry_t                                    queue_in;
  logic                                           queue_out_valid;
  stat_entry_t                                    queue_out;
  logic            [STAT_COUNT_W-1:0]             queue_count;
  logic                                           entry_take;
  logic                                           acc_rsp;
  logic                                           acc_done;
  logic                                           acc_offer;
  smo_scalar_req_t                                acc_req;

  // Statistics queue ahead of the service, so smo_ldl's PRB never waits for the sums of its TP layers
  assign stat_accept   = own_live_q && !own_ended && tp_stat.slot == order_q[0];
  assign tp_stat_ready = stat_accept && queue_in_ready;

  always_comb begin
    queue_in.record = tp_stat.report_idx;
    queue_in.erased = tp_stat.erased;
    queue_in.gain   = tp_stat.gain;
    if (own_cfg.ssor) queue_in.other = tp_stat.noise;
    else queue_in.other = tp_stat.erased ? FP_ONE : tp_stat.inv_diag;
  end

  smo_fifo #(
      .WIDTH($bits(stat_entry_t)),
      .DEPTH(STAT_DEPTH)
  ) u_stat_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tp_stat_valid && stat_accept),
      .in_ready(queue_in_ready),
      .in_data(queue_in),
      .out_valid(queue_out_valid),
      .out_ready(acc_idle),
      .out_data(queue_out),
      .count(queue_count)
  );

  // After an end-of-job item the queue drains without operations
  assign acc_idle = acc_need_q == '0;
  assign entry_take = queue_out_valid && acc_idle;
  assign acc_rsp = tp_rsp_valid && tp_rsp.tag[3:2] != SEQ_CHAIN;

  // The response's operation follows from its tag, and tag 0 from what is still open
  always_comb begin
    acc_answer = '0;
    if (acc_rsp) begin
      unique case (tp_rsp.tag[3:2])
        SEQ_ACC_G: acc_answer[ACC_G] = 1'b1;
        SEQ_ACC_V: acc_answer[ACC_V] = 1'b1;
        default: begin
          if (acc_need_q[ACC_A]) acc_answer[ACC_A] = 1'b1;
          else if (acc_done_q[ACC_SQUARE]) acc_answer[ACC_Q] = 1'b1;
          else acc_answer[ACC_SQUARE] = 1'b1;
        end
      endcase
    end
  end

  // The sum of g * g waits for its square
  always_comb begin
    acc_pick = '0;
    for (int op = ACC_OPS - 1; op >= 0; op--) begin
      if (acc_need_q[op] && !acc_issued_q[op] && (op != ACC_Q || acc_done_q[ACC_SQUARE])) begin
        acc_pick = '0;
        acc_pick[op] = 1'b1;
      end
    end
  end

  assign acc_offer = acc_pick != '0 && !own_ended;

  // A statistic finishes with its last response, or at once for an erased one in SSOR mode
  assign acc_done = (entry_take && queue_out.erased && own_cfg.ssor)
      || (acc_rsp && (acc_done_q | acc_answer) == acc_need_q);

  always_comb begin
    acc_req = '0;
    acc_req.tag = {SEQ_ACC, OP_TP};
    acc_req.op = SMO_SCALAR_ADD;
    unique case (1'b1)
      acc_pick[ACC_A]: begin
        acc_req.a = tp_sum_value;
        acc_req.b = acc_other_q;
      end
      acc_pick[ACC_SQUARE]: begin
        acc_req.op = SMO_SCALAR_MUL;
        acc_req.a  = acc_gain_q;
        acc_req.b  = acc_gain_q;
      end
      acc_pick[ACC_Q]: begin
        acc_req.a = qsum_q[acc_record_q];
        acc_req.b = acc_square_q;
      end
      acc_pick[ACC_G]: begin
        acc_req.tag = {SEQ_ACC_G, OP_TP};
        acc_req.a   = tp_sum_value;
        acc_req.b   = acc_gain_q;
      end
      acc_pick[ACC_V]: begin
        acc_req.tag = {SEQ_ACC_V, OP_TP};
        acc_req.a   = vsum_q[acc_record_q];
        acc_req.b   = acc_other_q;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_need_q   <= '0;
      acc_issued_q <= '0;
      acc_done_q   <= '0;
    end else begin
      if (entry_take && !own_ended) begin
        acc_issued_q <= '0;
        acc_done_q   <= '0;
        if (!own_cfg.ssor) acc_need_q <= ACC_OPS'(1) << ACC_A;
        else if (!queue_out.erased) acc_need_q <= ~(ACC_OPS'(1) << ACC_A);
      end
      if (acc_offer && tp_req_take && !chain_offer) acc_issued_q <= acc_issued_q | acc_pick;
      if (acc_rsp) acc_done_q <= acc_done_q | acc_answer;
      if (acc_done) acc_need_q <= '0;

      // After an end-of-job item, nothing new goes out and the unit waits for what is in flight
      if (own_ended && (acc_issued_q & ~acc_done_q & ~acc_answer) == '0) acc_need_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_take) begin
      acc_record_q <= queue_out.record;
      acc_gain_q   <= queue_out.gain;
      acc_other_q  <= queue_out.other;
    end
    if (acc_answer[ACC_SQUARE]) acc_square_q <= clean(tp_rsp.result);
  end

  // Counts are cleared when a job takes the unit; the sums of a record when its first statistic arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
      kept_q <= '0;
    end else if (!own_live_q) begin
      seen_q <= '0;
      kept_q <= '0;
    end else begin
      if (entry_take && !queue_out.erased) kept_q[queue_out.record] <= 1'b1;
      if (acc_done) begin
        if (entry_take) seen_q[queue_out.record] <= seen_q[queue_out.record] + 1'b1;
        else seen_q[acc_record_q] <= seen_q[acc_record_q] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_take && seen_q[queue_out.record] == '0) begin
      qsum_q[queue_out.record] <= '0;
      vsum_q[queue_out.record] <= '0;
    end
    if (acc_answer[ACC_Q]) qsum_q[acc_record_q] <= clean(tp_rsp.result);
    if (acc_answer[ACC_V]) vsum_q[acc_record_q] <= clean(tp_rsp.result);
  end

  // ---------------------------------------------------------------------------------------------------------
  // Chain of one TP record

  typedef enum logic [4:0] {
    CH_SCAN   = 5'd0,
    CH_RN     = 5'd1,
    CH_ABAR   = 5'd2,
    CH_MU_E   = 5'd3,
    CH_RA     = 5'd4,
    CH_MU_S   = 5'd5,
    CH_QN     = 5'd6,
    CH_MU2    = 5'd7,
    CH_SPREAD = 5'd8,
    CH_VN     = 5'd9,
    CH_NPI    = 5'd10,
    CH_RV     = 5'd11,
    CH_GR     = 5'd12,
    CH_SINR   = 5'd13,
    CH_K      = 5'd14,
    CH_LAM    = 5'd15,
    CH_LMU    = 5'd16,
    CH_BETA   = 5'd17,
    CH_RSQ    = 5'd18,
    CH_LAM_M  = 5'd19,
    CH_LAM_C  = 5'd20,
    CH_SEND   = 5'd21
  } chain_step_e;

  chain_step_e                      chain_step_q;
  logic                             chain_wait_q;
  logic            [       REC_W:0] chain_ptr_q;
  logic            [     REC_W-1:0] chain_record;
  fp_t                              rn_q;
  fp_t                              mu_q;
  fp_t                              ratio_q;
  fp_t                              tmp_q;
  fp_t                              tmp2_q;
  fp_t                              lam_q;
  logic            [           7:0] lam_m_exponent_q;
  logic            [SMO_BETA_W-1:0] beta_q;
  logic                             chain_rsp;
  logic                             chain_start;
  logic                             chain_skip;
  logic                             chain_end;
  smo_scalar_req_t                  chain_req;
  /* verilator lint_off UNUSEDSIGNAL */
  smo_tp_size_t                     size;
  /* verilator lint_on UNUSEDSIGNAL */
  smo_mod_e                         modulation;
  fp_t                              result;
  fp_t                              scale_fp;
  smo_tp_scal_t                     scal_next;

  assign chain_record = chain_ptr_q[REC_W-1:0];
  assign size = smo_tp_size_at(own_cfg.report_size[chain_record]);
  assign modulation = own_cfg.report_mod[chain_record];
  assign result = clean(tp_rsp.result);
  assign chain_rsp = tp_rsp_valid && tp_rsp.tag[3:2] == SEQ_CHAIN;
  assign chain_end = chain_ptr_q == own_cfg.report_count;
  assign chain_skip = chain_step_q == CH_SCAN && own_live_q && !own_ended && !chain_end
      && !own_cfg.report_tp[chain_record];
  assign chain_start = chain_step_q == CH_SCAN && own_live_q && !own_ended && !chain_end
      && own_cfg.report_tp[chain_record] && seen_q[chain_record] == size.prbs;
  assign chain_offer = !(chain_step_q inside {CH_SCAN, CH_SEND}) && !chain_wait_q && !own_ended;

  // s = llr_scale / 256, exact
  always_comb begin
    scale_fp = int_to_fp(own_cfg.llr_scale);
    if (scale_fp != '0) scale_fp[30:23] = scale_fp[30:23] - 8'd8;
  end

  always_comb begin
    chain_req = '0;
    chain_req.tag = {SEQ_CHAIN, OP_TP};
    chain_req.op = SMO_SCALAR_MUL;
    unique case (chain_step_q)
      CH_RN: begin
        chain_req.op = SMO_SCALAR_RECIP;
        chain_req.a  = int_to_fp(16'(size.prbs));
      end
      CH_ABAR, CH_MU_S: begin
        chain_req.a = tp_sum_value;
        chain_req.b = rn_q;
      end
      CH_MU_E: begin
        chain_req.op = SMO_SCALAR_ADD;
        chain_req.a  = FP_ONE;
        chain_req.b  = negate(tmp_q);
      end
      CH_RA, CH_RV: begin
        chain_req.op = SMO_SCALAR_RECIP;
        chain_req.a  = tmp_q;
      end
      CH_QN: begin
        chain_req.a = qsum_q[chain_record];
        chain_req.b = rn_q;
      end
      CH_MU2: begin
        chain_req.a = mu_q;
        chain_req.b = mu_q;
      end
      CH_SPREAD: begin
        chain_req.op = SMO_SCALAR_ADD;
        chain_req.a  = tmp_q;
        chain_req.b  = negate(tmp2_q);
      end
      CH_VN: begin
        chain_req.a = vsum_q[chain_record];
        chain_req.b = rn_q;
      end
      CH_NPI: begin
        chain_req.op = SMO_SCALAR_ADD;
        chain_req.a  = tmp2_q;
        chain_req.b  = tmp_q;
      end
      CH_GR: begin
        chain_req.a = mu_q;
        chain_req.b = tmp_q;
      end
      CH_SINR: begin
        chain_req.a = mu_q;
        chain_req.b = ratio_q;
      end
      CH_K: begin
        chain_req.a = c_of(modulation);
        chain_req.b = scale_fp;
      end
      CH_LAM: begin
        chain_req.a = tmp_q;
        chain_req.b = ratio_q;
      end
      CH_LMU: begin
        chain_req.a = lam_q;
        chain_req.b = mu_q;
      end
      CH_BETA: begin
        chain_req.a = tmp_q;
        chain_req.b = e_of(modulation);
      end
      CH_RSQ: begin
        chain_req.op = SMO_SCALAR_RSQRT;
        chain_req.a  = int_to_fp(16'(size.m));
      end
      CH_LAM_M: begin
        chain_req.a = lam_q;
        chain_req.b = tmp_q;
      end
      CH_LAM_C: begin
        chain_req.a = tmp_q;
        chain_req.b = FP_KINV;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_step_q <= CH_SCAN;
      chain_wait_q <= 1'b0;
      chain_ptr_q  <= '0;
    end else if (!own_live_q) begin
      chain_step_q <= CH_SCAN;
      chain_wait_q <= 1'b0;
      chain_ptr_q  <= '0;
    end else begin
      if (chain_skip) chain_ptr_q <= chain_ptr_q + 1'b1;
      if (chain_start) chain_step_q <= CH_RN;
      if (chain_offer && tp_req_take) chain_wait_q <= 1'b1;
      if (chain_rsp) begin
        chain_wait_q <= 1'b0;
        unique case (chain_step_q)
          CH_RN: chain_step_q <= own_cfg.ssor ? CH_MU_S : CH_ABAR;
          CH_ABAR: chain_step_q <= CH_MU_E;
          CH_MU_E: chain_step_q <= CH_RA;
          CH_RA: chain_step_q <= CH_SINR;
          CH_MU_S: chain_step_q <= CH_QN;
          CH_QN: chain_step_q <= CH_MU2;
          CH_MU2: chain_step_q <= CH_SPREAD;
          CH_SPREAD: chain_step_q <= CH_VN;
          CH_VN: chain_step_q <= CH_NPI;
          CH_NPI: chain_step_q <= CH_RV;
          CH_RV: chain_step_q <= CH_GR;
          CH_GR: chain_step_q <= CH_SINR;
          CH_SINR: chain_step_q <= CH_K;
          CH_K: chain_step_q <= CH_LAM;
          CH_LAM: chain_step_q <= CH_LMU;
          CH_LMU: chain_step_q <= CH_BETA;
          CH_BETA: chain_step_q <= CH_RSQ;
          CH_RSQ: chain_step_q <= CH_LAM_M;
          CH_LAM_M: chain_step_q <= CH_LAM_C;
          default: chain_step_q <= CH_SEND;
        endcase
        if (own_ended) chain_step_q <= CH_SCAN;
      end
      if (own_ended && !chain_wait_q) chain_step_q <= CH_SCAN;
      if (chain_step_q == CH_SEND && !own_ended && (!sinr_idft_scal_valid || idft_sinr_scal_ready)) begin
        chain_step_q <= CH_SCAN;
        chain_ptr_q  <= chain_ptr_q + 1'b1;
      end
    end
  end

  // Results of the chain; abar is 1 for a record with every PRB erased, and the spread is at least +0
  always_ff @(posedge clk) begin
    if (chain_rsp) begin
      unique case (chain_step_q)
        CH_RN: rn_q <= result;
        CH_ABAR: tmp_q <= (!kept_q[chain_record] || result > FP_ONE) ? FP_ONE : result;
        CH_MU_E, CH_MU_S: mu_q <= result;
        CH_RA, CH_GR: ratio_q <= result;
        CH_QN, CH_RV, CH_NPI, CH_K, CH_LMU, CH_RSQ: tmp_q <= result;
        CH_MU2, CH_VN: tmp2_q <= result;
        CH_SPREAD: tmp_q <= result[31] ? '0 : result;
        CH_LAM: lam_q <= (result > lmax_of(modulation)) ? lmax_of(modulation) : result;
        CH_BETA: beta_q <= beta_of(result[30:0]);
        CH_LAM_M: begin
          tmp_q <= result;
          lam_m_exponent_q <= result[30:23];
        end
        CH_LAM_C: tmp_q <= result;
        default: ;
      endcase
    end
  end

  // SINR_TP goes to the record, the sums of the statistics go back to theirs
  assign tp_sum_write = acc_answer[ACC_A] || acc_answer[ACC_G]
      || (chain_rsp && chain_step_q == CH_SINR);
  assign tp_sum_write_record = (chain_rsp && chain_step_q == CH_SINR) ? chain_record : acc_record_q;
  assign tp_sum_write_value = result;

  // Request to smo_sinr, the chain first; the SINR sum is read for the one that is offered
  assign tp_req_valid = chain_offer || acc_offer;
  assign tp_req = chain_offer ? chain_req : acc_req;
  assign tp_sum_record = chain_offer ? chain_record : acc_record_q;

  // The unit lets go once nothing is in flight
  assign release_go = own_live_q && acc_idle && queue_count == '0 && chain_step_q == CH_SCAN
      && !chain_wait_q && (own_ended || chain_end);

  // ---------------------------------------------------------------------------------------------------------
  // Output to smo_idft

  always_comb begin
    scal_next = '0;
    scal_next.slot = order_q[0];
    scal_next.job_tag = job_tag_q[order_q[0]];
    scal_next.ue = own_cfg.report_ue[chain_record];
    scal_next.beta = beta_q;
    if (tmp_q[30:23] != 8'd0) begin
      scal_next.x0 = x0_of(tmp_q[30:0], lam_m_exponent_q);
      scal_next.el = SMO_TP_EL_W'(8'd141 - lam_m_exponent_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sinr_idft_scal_valid <= 1'b0;
      sinr_idft_scal <= '0;
    end else if (chain_step_q == CH_SEND && own_live_q && !own_ended
                 && (!sinr_idft_scal_valid || idft_sinr_scal_ready)) begin
      sinr_idft_scal_valid <= 1'b1;
      sinr_idft_scal <= scal_next;
    end else if (idft_sinr_scal_ready) begin
      sinr_idft_scal_valid <= 1'b0;
    end
  end

endmodule
