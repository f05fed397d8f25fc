// Descriptor fetch and validation pass of the job queue.
// One job at a time, we read the descriptor, the UE table, the group table and,
// for a detection job, the noise table, checking every beat the cycle it
// arrives, so the control beats never wait at the head of the reorder buffer.
// The first beat that fails (a read error or a broken rule) decides the job's
// status and nothing more is read. A walk over the UE table then derives each
// UE's LLR stride with a shift-add sequence and fills the slot's record of
// per-UE contexts.
module smo_jobq_val
  import smo_pkg::*;
  import smo_jobq_pkg::*;
  import smo_tp_sizes_pkg::*;
#(
    parameter bit PRECODER = 1'b0,
    parameter logic [7:0] RELEASE_MINOR = JOBQ_RELEASE_MINOR
) (
    input logic clk,
    input logic rst_n,
    input logic regs_enable,
    input logic regs_halted,
    input logic regs_desc_pending,
    input smo_addr_t regs_desc_base,
    input logic [JOBQ_PTR_W-1:0] regs_desc_head,
    output logic val_desc_advance,
    input logic [SMO_SLOTS-1:0] core_slot_held,
    output logic val_fetch,
    output smo_slot_t val_fetch_slot,
    output logic val_req_valid,
    input logic val_req_grant,
    output smo_rd_ctl_req_t val_req,
    input logic val_beat_valid,
    input smo_rd_ctl_beat_t val_beat,
    output logic val_done,
    output smo_slot_t val_done_slot,
    output logic val_done_datapath,
    output smo_status_e val_done_status,
    output logic [7:0] val_done_detail,
    output smo_jobq_job_t [SMO_SLOTS-1:0] val_job,
    output logic [SMO_SLOTS-1:0][SMO_PORTS-1:0][SMO_VAR_W-1:0] val_noise,
    output smo_mod_e [SMO_SLOTS-1:0][SMO_MAX_UE_LAYERS-1:0] val_report_mod,
    output logic val_ue_wr_en,
    output logic [JOBQ_UE_ADDR_W-1:0] val_ue_wr_addr,
    output smo_jobq_ue_rec_t val_ue_wr_data,
    output logic val_busy
);

  localparam int unsigned LANES = SMO_BEAT_BYTES / SMO_UE_BYTES;
  localparam int unsigned TOTAL_W = 14;
  localparam bit TP = RELEASE_MINOR != 8'd0;

  typedef enum logic [3:0] {
    VAL_IDLE,
    VAL_DESC,
    VAL_UE_REQ,
    VAL_UE,
    VAL_SCRATCH,
    VAL_GROUP_REQ,
    VAL_GROUP,
    VAL_TOTALS,
    VAL_NOISE_REQ,
    VAL_NOISE,
    VAL_WALK,
    VAL_FINISH
  } val_state_e;

  val_state_e                                          state_q;
  smo_slot_t                                           next_slot_q;
  smo_slot_t                                           slot_q;
  logic             [JOBQ_BASE_W-1:0]                  ue_base_q;
  logic             [JOBQ_BASE_W-1:0]                  noise_base_q;
  logic             [            7:0]                  n_ues_q;
  logic             [            7:0]                  n_groups_q;
  logic                                                job_fail;
  smo_status_e                                         fail_status;
  logic             [            7:0]                  fail_detail_q;
  logic                                                datapath_q;
  logic                                                noise_read_q;
  logic                                                precode_q;
  logic                                                tp_q;
  logic             [  SMO_SYM_W-1:0]                  tp_symbols_q;
  logic                                                multi_symbol_q;
  logic             [            4:0]                  beat_count_q;
  logic             [            4:0]                  beats_m1_q;

  // Input beat register
  logic                                                beat_valid_q;
  smo_rd_ctl_beat_t                                    beat_q;
  logic             [            4:0]                  beat_index_q;
  logic                                                beat_last_q;
  logic             [      LANES-1:0]                  beat_ue_present_q;
  logic             [      LANES-1:0]                  beat_scratch_q;
  logic             [      LANES-1:0][SMO_TP_SIZE_W:0] beat_size_q;

  // The UE lanes in use are found here, a cycle ahead, to keep the compare off the
  // path through the layer sums of the UE checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q      <= 1'b0;
      beat_q            <= '0;
      beat_index_q      <= '0;
      beat_last_q       <= 1'b0;
      beat_ue_present_q <= '0;
      beat_scratch_q    <= '0;
      beat_size_q       <= '0;
      beat_count_q      <= '0;
    end else begin
      beat_valid_q <= val_beat_valid;
      if (val_beat_valid) begin
        beat_q       <= val_beat;
        beat_index_q <= beat_count_q;
        beat_last_q  <= beat_count_q == beats_m1_q;
        for (int lane = 0; lane < LANES; lane++) begin
          beat_ue_present_q[lane] <= {beat_count_q, 2'(lane)} < 7'(n_ues_q);
          beat_scratch_q[lane] <= tp_q && {beat_count_q, 2'(lane)} == 7'(n_ues_q);
          beat_size_q[lane] <= TP ? smo_tp_size_find(val_beat.data[lane*128+64+:16]) : '0;
        end
        beat_count_q <= (beat_count_q == beats_m1_q) ? '0 : beat_count_q + 1'b1;
      end
    end
  end

  // Descriptor checks
  smo_desc_t       desc;
  logic            desc_rule_fail;
  logic      [7:0] desc_rule;
  logic            desc_unsupported;
  logic            desc_precode;
  logic            desc_tp;
  logic            desc_multi_symbol;

  assign desc = smo_desc_t'(beat_q.data);

  // Data symbols of the job
  logic [SMO_SYM_W-1:0] desc_symbols;

  always_comb begin
    desc_symbols = '0;
    for (int symbol = 0; symbol < SMO_SYMBOLS; symbol++) begin
      desc_symbols = desc_symbols + SMO_SYM_W'(desc.symbol_mask[symbol]);
    end
  end

  smo_jobq_val_desc #(
      .PRECODER(PRECODER),
      .TP(TP)
  ) u_desc (
      .desc_val_desc(desc),
      .desc_val_rule_fail(desc_rule_fail),
      .desc_val_rule(desc_rule),
      .desc_val_unsupported(desc_unsupported),
      .desc_val_precode(desc_precode),
      .desc_val_tp(desc_tp),
      .desc_val_multi_symbol(desc_multi_symbol)
  );

  // UE table checks, four UEs a beat
  logic     [    SMO_MAX_UES-1:0][SMO_LAYER_CNT_W-1:0] ue_layers_q;
  logic     [    SMO_MAX_UES-1:0][        SMO_PRB_W:0] ue_prb_total_q;
  logic     [    SMO_MAX_UES-1:0][     JOBQ_BPR_W-1:0] ue_bpr_q;
  logic     [    SMO_MAX_UES-1:0][   SMO_REPORT_W-1:0] ue_report_base_q;
  logic     [    SMO_MAX_UES-1:0][    JOBQ_BASE_W-1:0] ue_llr_base_q;
  smo_mod_e [    SMO_MAX_UES-1:0][     SMO_LAYERS-1:0] ue_mod_q;
  logic     [        TOTAL_W-1:0]                      ue_total_q;

  smo_ue_t  [          LANES-1:0]                      ue_lane;
  logic     [          LANES-1:0]                      ue_present;
  logic     [          LANES-1:0]                      ue_bad_layers;
  logic     [          LANES-1:0]                      ue_bad_mod;
  logic     [          LANES-1:0]                      ue_tp;
  logic     [          LANES-1:0]                      ue_bpsk;
  logic     [          LANES-1:0]                      ue_bpsk_not_tp;
  logic     [          LANES-1:0]                      ue_bad_tp_layers;
  logic     [          LANES-1:0]                      ue_bad_tp_size;
  logic     [          LANES-1:0][                8:0] ue_half_beats;
  logic     [JOBQ_HALF_SUM_W-1:0]                      half_sum_q;
  logic     [JOBQ_HALF_SUM_W-1:0]                      half_sum_next;
  logic     [          LANES-1:0][     JOBQ_BPR_W-1:0] ue_bpr;
  logic     [          LANES-1:0][        TOTAL_W-1:0] ue_base;
  smo_mod_e [          LANES-1:0][     SMO_LAYERS-1:0] ue_mod;
  logic     [        TOTAL_W-1:0]                      ue_total_next;
  logic                                                ue_bad_total;

  always_comb begin
    ue_total_next = ue_total_q;
    half_sum_next = half_sum_q;
    for (int lane = 0; lane < LANES; lane++) begin
      ue_lane[lane] = smo_ue_t'(beat_q.data[lane*128+:128]);
      ue_present[lane] = beat_ue_present_q[lane];
      ue_bad_layers[lane] = ue_lane[lane].n_layers == 8'd0 || ue_lane[lane].n_layers > 8'(SMO_LAYERS);
      ue_tp[lane] = tp_q && ue_lane[lane].tp[0];
      ue_bpsk[lane] = ue_tp[lane] && ue_lane[lane].qm[0] == 4'd1;
      ue_bad_mod[lane] = 1'b0;
      ue_bpsk_not_tp[lane] = 1'b0;
      ue_bpr[lane] = '0;
      for (int layer = 0; layer < SMO_LAYERS; layer++) begin
        logic [3:0] qm;
        qm = ue_lane[lane].qm[layer];
        // pi/2-BPSK takes the QPSK constants downstream
        ue_mod[lane][layer] = (tp_q && qm == 4'd1) ? SMO_MOD_QPSK : smo_mod_e'(qm[2:1] - 2'd1);
        if (8'(layer) < ue_lane[lane].n_layers) begin
          if (tp_q && qm == 4'd1 && !ue_tp[lane]) begin
            ue_bpsk_not_tp[lane] = 1'b1;
          end else if (!(layer == 0 && ue_bpsk[lane]) && qm != 4'd2 && qm != 4'd4 && qm != 4'd6 &&
                       qm != 4'd8) begin
            ue_bad_mod[lane] = 1'b1;
          end
          ue_bpr[lane] = ue_bpr[lane] + JOBQ_BPR_W'(qm);
        end
      end
      ue_bad_tp_layers[lane] = ue_tp[lane] && ue_lane[lane].n_layers != 8'd1;
      ue_bad_tp_size[lane] = ue_tp[lane] && !beat_size_q[lane][SMO_TP_SIZE_W];
      ue_half_beats[lane] = (ue_tp[lane] && beat_size_q[lane][SMO_TP_SIZE_W]) ?
          smo_tp_size_at(beat_size_q[lane][SMO_TP_SIZE_W-1:0]).half_beats : '0;
      ue_base[lane] = ue_total_next;
      if (ue_present[lane]) begin
        ue_total_next = ue_total_next + TOTAL_W'(ue_lane[lane].n_layers);
        half_sum_next = half_sum_next + JOBQ_HALF_SUM_W'(ue_half_beats[lane]);
      end
    end
    ue_bad_total = ue_total_next > TOTAL_W'(SMO_MAX_UE_LAYERS);
  end

  logic ue_beat;
  logic ue_lane_fail;
  logic [7:0] ue_lane_rule;

  assign ue_beat = beat_valid_q && beat_q.kind == SMO_RD_UE;

  always_comb begin
    ue_lane_fail = 1'b1;
    ue_lane_rule = SMO_RULE_NONE;
    if (|(ue_present & ue_bad_layers)) begin
      ue_lane_rule = SMO_RULE_UE_LAYERS;
    end else if (!precode_q && |(ue_present & ue_bad_mod)) begin
      ue_lane_rule = SMO_RULE_MODULATION;
    end else if (|(ue_present & ue_bpsk_not_tp)) begin
      ue_lane_rule = SMO_RULE_BPSK_NOT_TP;
    end else if (|(ue_present & ue_bad_tp_layers)) begin
      ue_lane_rule = SMO_RULE_TP_LAYERS;
    end else if (|(ue_present & ue_bad_tp_size)) begin
      ue_lane_rule = SMO_RULE_TP_SIZE;
    end else if (ue_bad_total) begin
      ue_lane_rule = SMO_RULE_TOTAL_LAYERS;
    end else begin
      ue_lane_fail = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_layers_q      <= '0;
      ue_prb_total_q   <= '0;
      ue_bpr_q         <= '0;
      ue_report_base_q <= '0;
      ue_llr_base_q    <= '0;
      ue_mod_q         <= '0;
    end else if (ue_beat) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [SMO_UE_W-1:0] ue;
        ue = {beat_index_q[2:0], 2'(lane)};
        if (ue_present[lane]) begin
          ue_layers_q[ue] <= ue_lane[lane].n_layers[SMO_LAYER_CNT_W-1:0];
          ue_prb_total_q[ue] <= {
            |ue_lane[lane].prb_total[15:SMO_PRB_W], ue_lane[lane].prb_total[SMO_PRB_W-1:0]
          };
          ue_bpr_q[ue] <= ue_bpr[lane];
          ue_report_base_q[ue] <= ue_base[lane][SMO_REPORT_W-1:0];
          ue_llr_base_q[ue] <= ue_lane[lane].llr_base[SMO_AXI_ADDR_W-1:6];
          ue_mod_q[ue] <= ue_mod[lane];
        end
      end
    end
  end

  // TP fields of each UE and the job's scratch entry
  logic         [SMO_MAX_UES-1:0]                        ue_tp_q;
  logic         [SMO_MAX_UES-1:0]                        ue_bpsk_q;
  logic         [SMO_MAX_UES-1:0][SMO_TP_SIZE_IDX_W-1:0] ue_size_q;
  logic         [           31:0]                        scratch_size_q;
  logic         [JOBQ_BASE_W-1:0]                        scratch_base_q;

  smo_scratch_t [      LANES-1:0]                        scratch_lane;

  assign scratch_lane = beat_q.data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_tp_q        <= '0;
      ue_bpsk_q      <= '0;
      ue_size_q      <= '0;
      scratch_size_q <= '0;
      scratch_base_q <= '0;
    end else if (state_q == VAL_DESC) begin
      ue_tp_q <= '0;
    end else if (ue_beat && !beat_q.err) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [SMO_UE_W-1:0] ue;
        ue = {beat_index_q[2:0], 2'(lane)};
        if (ue_present[lane]) begin
          ue_tp_q[ue]   <= ue_tp[lane];
          ue_bpsk_q[ue] <= ue_bpsk[lane];
          ue_size_q[ue] <= beat_size_q[lane][SMO_TP_SIZE_W-1:0];
        end
        if (beat_scratch_q[lane]) begin
          scratch_size_q <= scratch_lane[lane].size;
          scratch_base_q <= scratch_lane[lane].base[SMO_AXI_ADDR_W-1:6];
        end
      end
    end
  end

  // Rule 24: the areas end at 128 * L * (sum of half_beats), formed one bit of L a step
  logic [            2:0] scratch_step_q;
  logic [JOBQ_AREA_W-1:0] scratch_acc_q;
  logic [JOBQ_AREA_W-1:0] scratch_addend_q;
  logic [  SMO_SYM_W-1:0] scratch_mult_q;
  logic                   scratch_check;
  logic                   scratch_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scratch_step_q   <= '0;
      scratch_acc_q    <= '0;
      scratch_addend_q <= '0;
      scratch_mult_q   <= '0;
    end else if (state_q != VAL_SCRATCH) begin
      scratch_step_q <= '0;
    end else begin
      scratch_step_q <= scratch_step_q + 1'b1;
      if (scratch_step_q == '0) begin
        scratch_acc_q    <= '0;
        scratch_addend_q <= JOBQ_AREA_W'(half_sum_q);
        scratch_mult_q   <= tp_symbols_q;
      end else begin
        if (scratch_mult_q[0]) begin
          scratch_acc_q <= scratch_acc_q + scratch_addend_q;
        end
        scratch_addend_q <= scratch_addend_q << 1;
        scratch_mult_q   <= scratch_mult_q >> 1;
      end
    end
  end

  assign scratch_check = state_q == VAL_SCRATCH && scratch_step_q == 3'(SMO_SYM_W + 1);
  assign scratch_fail  = {8'd0, scratch_acc_q, 7'd0} > scratch_size_q;

  // Group table checks
  logic        g1_valid_q;
  logic        g1_last_q;
  logic        g1_err_q;
  logic        g2_fail;
  logic [ 7:0] g2_rule;
  logic        totals_fail;
  logic [16:0] groups_end;
  logic        grp_beat;

  assign grp_beat = beat_valid_q && beat_q.kind == SMO_RD_GROUP_VAL;

  smo_jobq_val_group u_group (
      .clk(clk),
      .rst_n(rst_n),
      .val_group_clear(state_q == VAL_GROUP_REQ),
      .val_group_beat(grp_beat),
      .val_group_data(beat_q),
      .val_group_index(beat_index_q),
      .val_group_last(beat_last_q),
      .val_group_n_groups(n_groups_q[6:0]),
      .val_group_n_ues(n_ues_q),
      .val_group_ue_layers(ue_layers_q),
      .val_group_ue_tp(ue_tp_q),
      .val_group_ue_prb_total(ue_prb_total_q),
      .group_val_valid(g1_valid_q),
      .group_val_last(g1_last_q),
      .group_val_err(g1_err_q),
      .group_val_fail(g2_fail),
      .group_val_rule(g2_rule),
      .group_val_totals_fail(totals_fail),
      .group_val_end(groups_end)
  );

  // UE walk
  logic walk_active_q;
  logic walk_start;
  smo_mod_e [SMO_SLOTS-1:0][SMO_MAX_UE_LAYERS-1:0] report_mod_q;

  smo_jobq_val_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .val_walk_start(walk_start),
      .val_walk_slot(slot_q),
      .val_walk_n_ues(n_ues_q),
      .val_walk_prb_total(ue_prb_total_q),
      .val_walk_bpr(ue_bpr_q),
      .val_walk_mod(ue_mod_q),
      .val_walk_layers(ue_layers_q),
      .val_walk_report_base(ue_report_base_q),
      .val_walk_llr_base(ue_llr_base_q),
      .val_walk_tp(ue_tp_q),
      .val_walk_bpsk(ue_bpsk_q),
      .val_walk_size(ue_size_q),
      .val_walk_symbols(tp_symbols_q),
      .walk_val_active(walk_active_q),
      .walk_val_report_mod(report_mod_q),
      .walk_ue_wr_en(val_ue_wr_en),
      .walk_ue_wr_addr(val_ue_wr_addr),
      .walk_ue_wr_data(val_ue_wr_data)
  );

  // Noise table of the slot
  logic [SMO_SLOTS-1:0][SMO_PORTS-1:0][SMO_VAR_W-1:0] noise_q;
  logic noise_beat;

  assign noise_beat = beat_valid_q && beat_q.kind == SMO_RD_NOISE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_q <= '0;
    end else if (noise_beat) begin
      for (int port = 0; port < SMO_PORTS / 2; port++) begin
        noise_q[slot_q][{beat_index_q[0], 4'(port)}] <= beat_q.data[port*SMO_VAR_W+:SMO_VAR_W];
      end
    end
  end

  // Job fields of the slot
  smo_jobq_job_t [SMO_SLOTS-1:0] job_q;
  logic desc_beat;

  assign desc_beat = beat_valid_q && beat_q.kind == SMO_RD_DESC && state_q == VAL_DESC;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q <= '0;
    end else if (desc_beat) begin
      job_q[slot_q].chan_base <= desc.chan_base[SMO_AXI_ADDR_W-1:6];
      job_q[slot_q].iq_base <= desc.iq_base[SMO_AXI_ADDR_W-1:6];
      job_q[slot_q].group_base <= desc.group_base[SMO_AXI_ADDR_W-1:6];
      job_q[slot_q].report_base <= desc.report_base[SMO_AXI_ADDR_W-1:6];
      job_q[slot_q].iq_stride <= {desc.iq_stride[31:6], 6'd0};
      job_q[slot_q].port_mask <= desc.port_mask;
      job_q[slot_q].symbol_mask <= desc.symbol_mask[SMO_SYMBOLS-1:0];
      job_q[slot_q].n_groups <= desc.n_groups[6:0];
      job_q[slot_q].job_type <= desc.mode.job_type;
      job_q[slot_q].ssor <= desc.mode.ssor;
      job_q[slot_q].sweeps <= desc.mode.sweeps;
      job_q[slot_q].omega <= desc.omega;
      job_q[slot_q].llr_scale <= desc.llr_scale;
      job_q[slot_q].alpha <= desc_precode ? desc.noise_base[SMO_FP_W-1:0] : '0;
      job_q[slot_q].out_shift <= desc_precode ? desc.noise_base[SMO_FP_W+:SMO_OUT_SHIFT_W] : '0;
    end else if (state_q == VAL_TOTALS) begin
      // A precoding job writes no report records
      job_q[slot_q].report_count <= precode_q ? '0 : ue_total_q[SMO_REPORT_W:0];
      job_q[slot_q].tp_mask <= ue_tp_q;
      job_q[slot_q].scratch_base <= scratch_base_q;
    end
  end

  // Pass control
  logic pass_end;
  logic finish;
  smo_status_e finish_status;
  logic [7:0] finish_detail;

  assign pass_end = (state_q == VAL_UE && ue_beat && beat_last_q) ||
      (state_q == VAL_GROUP && g1_valid_q && g1_last_q) ||
      (state_q == VAL_NOISE && noise_beat && beat_last_q);

  // A broken rule outranks a read error in the same pass, so checking goes on
  // past a bad beat, which itself is left out of the checks
  logic rule_fail_q;
  logic read_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_fail_q   <= 1'b0;
      read_error_q  <= 1'b0;
      fail_detail_q <= '0;
      ue_total_q    <= '0;
      half_sum_q    <= '0;
    end else if (state_q == VAL_DESC) begin
      rule_fail_q   <= 1'b0;
      read_error_q  <= 1'b0;
      fail_detail_q <= '0;
      ue_total_q    <= '0;
      half_sum_q    <= '0;
    end else if (scratch_check) begin
      // A beat lost to a read error leaves the sum short, so the rule is left to the clean table
      if (!job_fail && scratch_fail) begin
        rule_fail_q   <= 1'b1;
        fail_detail_q <= SMO_RULE_TP_SCRATCH;
      end
    end else if (ue_beat) begin
      if (beat_q.err) begin
        read_error_q <= 1'b1;
      end else begin
        ue_total_q <= ue_total_next;
        half_sum_q <= half_sum_next;
        if (ue_lane_fail && !rule_fail_q) begin
          rule_fail_q   <= 1'b1;
          fail_detail_q <= ue_lane_rule;
        end
      end
    end else if (g1_valid_q) begin
      if (g1_err_q) begin
        read_error_q <= 1'b1;
      end else if (g2_fail && !rule_fail_q) begin
        rule_fail_q   <= 1'b1;
        fail_detail_q <= g2_rule;
      end
    end else if (noise_beat && beat_q.err) begin
      read_error_q <= 1'b1;
    end
  end

  assign job_fail = rule_fail_q || read_error_q;

  always_comb begin
    fail_status = SMO_ST_OK;
    if (rule_fail_q) begin
      fail_status = SMO_ST_DESC_ERROR;
    end else if (read_error_q) begin
      fail_status = noise_read_q ? SMO_ST_READ_ERROR : SMO_ST_FETCH_ERROR;
    end
  end

  // The last rule: PRB totals of a detection job, grid stride of a precoding job.
  // 64 * grid_stride < 1536 * end is compared as grid_stride < 24 * end.
  logic       stride_fail;
  logic       last_rule_fail;
  logic [7:0] last_rule;
  logic       last_fail_q;
  logic [7:0] last_detail_q;

  assign stride_fail = multi_symbol_q &&
      {6'd0, job_q[slot_q].llr_scale} < ({5'd0, groups_end} << 4) + ({5'd0, groups_end} << 3);
  assign last_rule_fail = precode_q ? stride_fail : totals_fail;
  assign last_rule = precode_q ? SMO_RULE_GRID_STRIDE : SMO_RULE_UE_PRB_TOTAL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fail_q   <= 1'b0;
      last_detail_q <= '0;
    end else if (state_q == VAL_DESC) begin
      last_fail_q   <= 1'b0;
      last_detail_q <= '0;
    end else if (state_q == VAL_TOTALS && !job_fail && last_rule_fail) begin
      last_fail_q   <= 1'b1;
      last_detail_q <= last_rule;
    end
  end

  // Requests
  logic [4:0] req_beats_m1;

  always_comb begin
    val_req_valid = 1'b0;
    val_req = '0;
    val_req.slot = slot_q;
    req_beats_m1 = '0;
    unique case (state_q)
      VAL_IDLE: begin
        val_req_valid = regs_enable && !regs_halted && regs_desc_pending && !core_slot_held[next_slot_q];
        val_req.slot = next_slot_q;
        val_req.kind = SMO_RD_DESC;
        val_req.addr = regs_desc_base + (SMO_AXI_ADDR_W'(regs_desc_head[JOBQ_RING_W-1:0]) << 6);
      end
      VAL_UE_REQ: begin
        val_req_valid = 1'b1;
        val_req.kind  = SMO_RD_UE;
        val_req.addr  = {ue_base_q, 6'd0};
        // A TP job's scratch entry follows the last UE entry
        req_beats_m1  = tp_q ? 5'(n_ues_q >> 2) : 5'((n_ues_q - 8'd1) >> 2);
      end
      VAL_GROUP_REQ: begin
        val_req_valid = !job_fail;
        val_req.kind  = SMO_RD_GROUP_VAL;
        val_req.addr  = {job_q[slot_q].group_base, 6'd0};
        req_beats_m1  = 5'((n_groups_q - 8'd1) >> 2);
      end
      VAL_NOISE_REQ: begin
        val_req_valid = 1'b1;
        val_req.kind  = SMO_RD_NOISE;
        val_req.addr  = {noise_base_q, 6'd0};
        req_beats_m1  = 5'd1;
      end
      default: val_req_valid = 1'b0;
    endcase
    val_req.beats_m1 = req_beats_m1;
  end

  assign val_fetch      = state_q == VAL_IDLE && val_req_valid && val_req_grant;
  assign val_fetch_slot = next_slot_q;

  // Sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= VAL_IDLE;
      next_slot_q    <= '0;
      slot_q         <= '0;
      ue_base_q      <= '0;
      noise_base_q   <= '0;
      n_ues_q        <= '0;
      n_groups_q     <= '0;
      beats_m1_q     <= '0;
      datapath_q     <= 1'b0;
      noise_read_q   <= 1'b0;
      precode_q      <= 1'b0;
      tp_q           <= 1'b0;
      tp_symbols_q   <= '0;
      multi_symbol_q <= 1'b0;
    end else begin
      if (val_req_valid && val_req_grant) begin
        beats_m1_q <= val_req.beats_m1;
      end
      unique case (state_q)
        VAL_IDLE: begin
          if (val_fetch) begin
            slot_q      <= next_slot_q;
            next_slot_q <= next_slot_q + 1'b1;
            state_q     <= VAL_DESC;
          end
        end
        VAL_DESC: begin
          if (desc_beat) begin
            ue_base_q      <= desc.ue_base[SMO_AXI_ADDR_W-1:6];
            noise_base_q   <= desc.noise_base[SMO_AXI_ADDR_W-1:6];
            n_ues_q        <= desc.n_ues;
            n_groups_q     <= desc.n_groups;
            datapath_q     <= 1'b0;
            noise_read_q   <= 1'b0;
            precode_q      <= desc_precode;
            tp_q           <= desc_tp;
            tp_symbols_q   <= desc_symbols;
            multi_symbol_q <= desc_multi_symbol;
            if (beat_q.err || desc_rule_fail || desc_unsupported) begin
              state_q <= VAL_FINISH;
            end else begin
              state_q <= VAL_UE_REQ;
            end
          end
        end
        VAL_UE_REQ: begin
          if (val_req_grant) begin
            state_q <= VAL_UE;
          end
        end
        VAL_UE: begin
          if (pass_end) begin
            state_q <= tp_q ? VAL_SCRATCH : VAL_GROUP_REQ;
          end
        end
        VAL_SCRATCH: begin
          if (scratch_check) begin
            state_q <= VAL_GROUP_REQ;
          end
        end
        VAL_GROUP_REQ: begin
          if (job_fail) begin
            state_q <= VAL_FINISH;
          end else if (val_req_grant) begin
            state_q <= VAL_GROUP;
          end
        end
        VAL_GROUP: begin
          if (pass_end) begin
            state_q <= VAL_TOTALS;
          end
        end
        VAL_TOTALS: begin
          if (job_fail || last_rule_fail) begin
            state_q <= VAL_FINISH;
          end else if (precode_q) begin
            state_q <= VAL_WALK;
          end else begin
            state_q <= VAL_NOISE_REQ;
          end
        end
        VAL_NOISE_REQ: begin
          if (val_req_grant) begin
            noise_read_q <= 1'b1;
            state_q <= VAL_NOISE;
          end
        end
        VAL_NOISE: begin
          if (pass_end) begin
            state_q <= VAL_WALK;
          end
        end
        VAL_WALK: begin
          if (!walk_active_q) begin
            datapath_q <= !job_fail;
            state_q    <= VAL_FINISH;
          end
        end
        VAL_FINISH: begin
          if (!walk_active_q) begin
            state_q <= VAL_IDLE;
          end
        end
        default: state_q <= VAL_IDLE;
      endcase
    end
  end

  // The walk starts once the UE table has passed and overlaps the group pass
  assign walk_start = state_q == VAL_GROUP_REQ && !job_fail && val_req_grant;

  // Result of the job, decided in VAL_FINISH from the state that led there
  logic              desc_fail_q;
  smo_status_e       desc_status_q;
  logic        [7:0] desc_detail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_fail_q   <= 1'b0;
      desc_status_q <= SMO_ST_OK;
      desc_detail_q <= '0;
    end else if (desc_beat) begin
      desc_fail_q <= beat_q.err || desc_rule_fail || desc_unsupported;
      if (beat_q.err) begin
        desc_status_q <= SMO_ST_FETCH_ERROR;
        desc_detail_q <= '0;
      end else if (desc_rule_fail) begin
        desc_status_q <= SMO_ST_DESC_ERROR;
        desc_detail_q <= desc_rule;
      end else begin
        desc_status_q <= SMO_ST_UNSUPPORTED;
        desc_detail_q <= SMO_UNSUP_PRECODE;
      end
    end
  end

  // A failing job waits for a walk in progress, which writes the slot's records
  assign finish = state_q == VAL_FINISH && !walk_active_q;

  always_comb begin
    finish_status = SMO_ST_OK;
    finish_detail = '0;
    if (desc_fail_q) begin
      finish_status = desc_status_q;
      finish_detail = desc_detail_q;
    end else if (job_fail) begin
      finish_status = fail_status;
      finish_detail = fail_detail_q;
    end else if (last_fail_q) begin
      finish_status = SMO_ST_DESC_ERROR;
      finish_detail = last_detail_q;
    end
  end

  assign val_done          = finish;
  assign val_done_slot     = slot_q;
  assign val_done_datapath = datapath_q;
  assign val_done_status   = finish_status;
  assign val_done_detail   = finish_detail;
  assign val_job           = job_q;
  assign val_noise         = noise_q;
  assign val_report_mod    = report_mod_q;
  assign val_desc_advance  = desc_beat;
  assign val_busy          = state_q != VAL_IDLE || walk_active_q;

  // Beats are counted here, and the slot of a beat is always the job's own
  logic unused_val;

  assign unused_val = ^{regs_desc_head[JOBQ_RING_W], beat_q.slot, beat_q.last, scratch_lane[0].reserved,
                        scratch_lane[1].reserved, scratch_lane[2].reserved, scratch_lane[3].reserved,
                        scratch_lane[0].base[63:SMO_AXI_ADDR_W], scratch_lane[1].base[63:SMO_AXI_ADDR_W],
                        scratch_lane[2].base[63:SMO_AXI_ADDR_W], scratch_lane[3].base[63:SMO_AXI_ADDR_W],
                        scratch_lane[0].base[5:0], scratch_lane[1].base[5:0], scratch_lane[2].base[5:0],
                        scratch_lane[3].base[5:0]};

endmodule
