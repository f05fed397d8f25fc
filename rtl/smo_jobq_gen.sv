// PRB command generator of the job queue.
// For one validated job at a time we send the ldl and sinr configurations,
// then re-read the group table one beat at a time into a small set of entry
// registers (a read is issued only for a free entry, so its beat is taken on
// arrival). A loader builds the next group's context from the UE records while
// the current group issues one command per PRB, and the end-of-job command
// closes the job. LLR run addresses come from per-UE running offsets. A TP job
// first fills the TP records of its sinr configuration from the UE records, and
// sends one command per TP UE to smo_idft between its last PRB command and its
// end-of-job command.
module smo_jobq_gen
  import smo_pkg::*;
  import smo_jobq_pkg::*;
  import smo_tp_sizes_pkg::*;
#(
    parameter bit PRECODER = 1'b0,
    parameter int unsigned GROUP_BEATS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [SMO_SLOTS-1:0] core_gen_ready,
    input smo_slot_t core_oldest_slot,
    input logic [SMO_SLOTS-1:0] core_slot_datapath,
    output logic gen_start,
    output smo_slot_t gen_start_slot,
    input smo_jobq_job_t [SMO_SLOTS-1:0] val_job,
    input logic [SMO_SLOTS-1:0][SMO_PORTS-1:0][SMO_VAR_W-1:0] val_noise,
    input smo_mod_e [SMO_SLOTS-1:0][SMO_MAX_UE_LAYERS-1:0] val_report_mod,
    output logic gen_ue_rd_en,
    output logic [JOBQ_UE_ADDR_W-1:0] gen_ue_rd_addr,
    input smo_jobq_ue_rec_t gen_ue_rd_data,
    output logic gen_req_valid,
    input logic gen_req_grant,
    output smo_rd_ctl_req_t gen_req,
    input logic gen_beat_valid,
    input smo_rd_ctl_beat_t gen_beat,
    input logic rd_jobq_abort_valid,
    input smo_slot_t rd_jobq_abort,
    output logic jobq_rd_cmd_valid,
    input logic jobq_rd_cmd_ready,
    output smo_prb_cmd_t jobq_rd_cmd,
    output logic jobq_idft_cmd_valid,
    input logic idft_jobq_cmd_ready,
    output smo_tp_cmd_t jobq_idft_cmd,
    output logic jobq_ldl_cfg_valid,
    input logic jobq_ldl_cfg_ready,
    output smo_job_cfg_t jobq_ldl_cfg,
    output logic jobq_sinr_cfg_valid,
    input logic jobq_sinr_cfg_ready,
    output smo_rpt_cfg_t jobq_sinr_cfg,
    output logic gen_eoj,
    output smo_slot_t gen_eoj_slot,
    output smo_status_e gen_eoj_status,
    output logic gen_busy
);

  localparam int unsigned LANES = SMO_BEAT_BYTES / SMO_GROUP_BYTES;
  localparam int unsigned PTR_W = (GROUP_BEATS > 1) ? $clog2(GROUP_BEATS) : 1;
  localparam int unsigned COUNT_W = $clog2(GROUP_BEATS + 1);
  localparam int unsigned STEP_W = JOBQ_BPR_W + 4;
  localparam logic [JOBQ_IQ_OFFSET_W-1:0] IQ_PRB_STEP = JOBQ_IQ_OFFSET_W'(SMO_IQ_TILE_BYTES);
  localparam logic [JOBQ_IQ_OFFSET_W-1:0] LSYM_PRB_STEP = JOBQ_IQ_OFFSET_W'(SMO_LSYM_TILE_BYTES);
  localparam bit PREC = PRECODER;
  localparam int unsigned TP_PLACE_W = 2 * (SMO_TP_FACTOR_W - 1);

  // Context of one group: static part built by the loader
  typedef struct packed {
    logic [SMO_PRB_W-1:0]                          first_prb;
    logic [SMO_PRB_W-1:0]                          prb_count;
    logic [JOBQ_IQ_OFFSET_W-1:0]                   iq_offset;
    logic [JOBQ_IQ_OFFSET_W-1:0]                   lsym_offset;
    logic                                          last_group;
    logic [SMO_LAYER_CNT_W-1:0]                    n_layers;
    smo_layer_ctx_t [SMO_LAYERS-1:0]               layer;
    logic [SMO_GROUP_UES-1:0]                      ue_valid;
    logic [SMO_GROUP_UES-1:0][SMO_UE_W-1:0]        ue_index;
    logic [SMO_GROUP_UES-1:0][JOBQ_BASE_W-1:0]     llr_base;
    logic [SMO_GROUP_UES-1:0][JOBQ_STRIDE_W-1:0]   sym_stride;
    logic [SMO_GROUP_UES-1:0][JOBQ_BPR_W-1:0]      bytes_per_re;
    logic [SMO_GROUP_UES-1:0]                      tp;
    logic [SMO_GROUP_UES-1:0][SMO_TP_FACTOR_W-1:0] m1;
    logic [SMO_GROUP_UES-1:0][SMO_TP_FACTOR_W-1:0] m2;
  } group_ctx_t;

  // Job state
  logic                          active_q;
  smo_slot_t                     slot_q;
  logic        [JOBQ_BASE_W-1:0] job_chan_base;
  logic        [JOBQ_BASE_W-1:0] job_iq_base;
  logic        [JOBQ_BASE_W-1:0] job_group_base;
  logic        [           31:0] job_iq_stride;
  logic        [  SMO_PORTS-1:0] job_port_mask;
  logic        [SMO_SYMBOLS-1:0] job_symbol_mask;
  logic        [            6:0] job_n_groups;
  logic                          stop_q;
  smo_status_e                   stop_status_q;
  logic                          all_issued_q;
  logic                          eoj_loaded_q;
  logic                          eoj_done_q;
  logic                          first_cmd_q;
  logic        [            4:0] beats_issued_q;
  logic        [            4:0] beats_total;
  logic        [            4:0] outstanding_q;
  logic        [            6:0] groups_loaded_q;
  logic                          cfg_done;
  logic                          start;
  smo_slot_t                     start_slot;
  logic                          prec_job;
  logic                          phase2_job;
  logic        [  SMO_SYM_W-1:0] job_symbols;
  logic                          direction_hold;

  assign job_chan_base = val_job[slot_q].chan_base;
  assign job_iq_base = val_job[slot_q].iq_base;
  assign job_group_base = val_job[slot_q].group_base;
  assign job_iq_stride = val_job[slot_q].iq_stride;
  assign job_port_mask = val_job[slot_q].port_mask;
  assign job_symbol_mask = val_job[slot_q].symbol_mask;
  assign job_n_groups = val_job[slot_q].n_groups;
  assign beats_total = 5'((job_n_groups + 7'd3) >> 2);
  assign prec_job = PREC && val_job[slot_q].job_type == SMO_JOB_PRECODE;
  assign phase2_job = val_job[slot_q].tp_mask != '0;

  always_comb begin
    job_symbols = '0;
    for (int symbol = 0; symbol < SMO_SYMBOLS; symbol++) begin
      job_symbols = job_symbols + SMO_SYM_W'(job_symbol_mask[symbol]);
    end
  end

  // At a change of direction the job's commands wait until the job before it, in
  // the other slot, has been reported done, so the datapath never mixes the two.
  // TP jobs are detection jobs here.
  assign direction_hold = PREC && core_slot_datapath[!slot_q] &&
      (val_job[!slot_q].job_type == SMO_JOB_PRECODE) != (val_job[slot_q].job_type == SMO_JOB_PRECODE);

  // Job selection, the older one first
  always_comb begin
    start = !active_q && |core_gen_ready;
    start_slot = core_gen_ready[core_oldest_slot] ? core_oldest_slot : !core_oldest_slot;
  end

  assign gen_start      = start;
  assign gen_start_slot = start_slot;
  assign gen_busy       = active_q;

  // Configuration outputs
  logic                        ldl_valid_q;
  smo_job_cfg_t                ldl_q;
  logic                        sinr_valid_q;
  smo_rpt_cfg_t                sinr_q;
  smo_job_cfg_t                ldl_next;
  smo_rpt_cfg_t                sinr_next;
  logic                        start_phase2;
  logic                        report_scan;
  logic                        report_write;
  logic                        report_done;
  logic         [SMO_UE_W-1:0] tp_ue_q;

  always_comb begin
    ldl_next = '0;
    ldl_next.slot = start_slot;
    ldl_next.job_type = val_job[start_slot].job_type;
    ldl_next.port_mask = val_job[start_slot].port_mask;
    if (PREC && val_job[start_slot].job_type == SMO_JOB_PRECODE) begin
      ldl_next.alpha = val_job[start_slot].alpha;
      ldl_next.out_shift = val_job[start_slot].out_shift;
      ldl_next.grid_base = {val_job[start_slot].report_base, 6'd0};
      ldl_next.grid_stride = val_job[start_slot].llr_scale;
    end else begin
      ldl_next.ssor = val_job[start_slot].ssor;
      ldl_next.sweeps = val_job[start_slot].sweeps;
      ldl_next.omega = val_job[start_slot].omega;
      ldl_next.llr_scale = val_job[start_slot].llr_scale;
      ldl_next.noise_var = val_noise[start_slot];
    end
    sinr_next = '0;
    sinr_next.slot = start_slot;
    sinr_next.report_base = {val_job[start_slot].report_base, 6'd0};
    sinr_next.report_count = val_job[start_slot].report_count;
    for (int record = 0; record < SMO_MAX_UE_LAYERS; record++) begin
      sinr_next.report_mod[record] = ((SMO_REPORT_W + 1)'(record) < val_job[start_slot].report_count) ?
          val_report_mod[start_slot][record] : SMO_MOD_QPSK;
    end
    if (start_phase2) begin
      sinr_next.ssor      = val_job[start_slot].ssor;
      sinr_next.llr_scale = val_job[start_slot].llr_scale;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldl_valid_q <= 1'b0;
      ldl_q       <= '0;
    end else if (start) begin
      ldl_valid_q <= 1'b1;
      ldl_q       <= ldl_next;
    end else if (jobq_ldl_cfg_ready) begin
      ldl_valid_q <= 1'b0;
    end
  end

  // A TP job holds its sinr configuration back until the report scan has
  // written the record of every TP UE into it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sinr_valid_q <= 1'b0;
      sinr_q       <= '0;
    end else if (start) begin
      sinr_valid_q <= !start_phase2;
      sinr_q       <= sinr_next;
    end else if (report_write) begin
      sinr_valid_q                                   <= report_done;
      sinr_q.report_tp[gen_ue_rd_data.report_base]   <= 1'b1;
      sinr_q.report_ue[gen_ue_rd_data.report_base]   <= tp_ue_q;
      sinr_q.report_size[gen_ue_rd_data.report_base] <= gen_ue_rd_data.tp_size;
    end else if (jobq_sinr_cfg_ready) begin
      sinr_valid_q <= 1'b0;
    end
  end

  assign jobq_ldl_cfg_valid  = ldl_valid_q;
  assign jobq_ldl_cfg        = ldl_q;
  assign jobq_sinr_cfg_valid = sinr_valid_q;
  assign jobq_sinr_cfg       = sinr_q;
  assign cfg_done            = !ldl_valid_q && !sinr_valid_q && !report_scan;

  // Group table re-read into entry registers
  smo_jobq_group_t [GROUP_BEATS-1:0][LANES-1:0] entry_q;
  logic            [      PTR_W-1:0]            entry_wr_q;
  logic            [      PTR_W-1:0]            entry_rd_q;
  logic            [    COUNT_W-1:0]            entry_count_q;
  logic            [            1:0]            entry_lane_q;
  logic                                         beat_take;
  logic                                         entry_pop;
  logic                                         load_start;

  assign gen_req_valid = active_q && !stop_q && beats_issued_q < beats_total &&
      (5'(entry_count_q) + outstanding_q) < 5'(GROUP_BEATS);
  always_comb begin
    gen_req = '0;
    gen_req.slot = slot_q;
    gen_req.kind = SMO_RD_GROUP_GEN;
    gen_req.addr = {job_group_base + JOBQ_BASE_W'(beats_issued_q), 6'd0};
    gen_req.beats_m1 = '0;
  end

  assign beat_take = gen_beat_valid && active_q && !stop_q && !gen_beat.err;

  // Group entries of an arriving beat, reserved bytes unchecked
  smo_group_t [LANES-1:0] beat_groups;
  logic [LANES-1:0] unused_reserved;

  assign beat_groups = gen_beat.data;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      unused_reserved[lane] = ^beat_groups[lane].reserved;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (beat_take) begin
      for (int lane = 0; lane < LANES; lane++) begin
        entry_q[entry_wr_q][lane].first_prb <= beat_groups[lane].first_prb[SMO_PRB_W-1:0];
        entry_q[entry_wr_q][lane].prb_count <= beat_groups[lane].prb_count[SMO_PRB_W-1:0];
        // A table changed under the job must not hang the loader
        entry_q[entry_wr_q][lane].n_ue <= (beat_groups[lane].n_ue == 8'd0) ? 4'd1 :
            (beat_groups[lane].n_ue > 8'(SMO_GROUP_UES)) ? 4'(SMO_GROUP_UES) : beat_groups[lane].n_ue[3:0];
        for (int entry = 0; entry < SMO_GROUP_UES; entry++) begin
          entry_q[entry_wr_q][lane].ue[entry] <= beat_groups[lane].ue[entry][SMO_UE_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_wr_q    <= '0;
      entry_rd_q    <= '0;
      entry_count_q <= '0;
    end else if (start) begin
      entry_wr_q    <= '0;
      entry_rd_q    <= '0;
      entry_count_q <= '0;
    end else begin
      if (beat_take) begin
        entry_wr_q <= (entry_wr_q == PTR_W'(GROUP_BEATS - 1)) ? '0 : entry_wr_q + 1'b1;
      end
      if (entry_pop) begin
        entry_rd_q <= (entry_rd_q == PTR_W'(GROUP_BEATS - 1)) ? '0 : entry_rd_q + 1'b1;
      end
      entry_count_q <= entry_count_q + COUNT_W'(beat_take) - COUNT_W'(entry_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_issued_q <= '0;
      outstanding_q  <= '0;
    end else begin
      if (start) begin
        beats_issued_q <= '0;
      end else if (gen_req_valid && gen_req_grant) begin
        beats_issued_q <= beats_issued_q + 1'b1;
      end
      outstanding_q <= outstanding_q + 5'(gen_req_valid && gen_req_grant) - 5'(gen_beat_valid);
    end
  end

  // Loader: one UE record read a cycle, layers appended in group order
  logic                                  load_active_q;
  smo_jobq_group_t                       load_group_q;
  logic            [SMO_LAYER_CNT_W-1:0] load_issue_q;
  logic                                  load_ret_valid_q;
  logic            [SMO_LAYER_CNT_W-1:0] load_ret_index_q;
  logic            [SMO_LAYER_CNT_W-1:0] load_layers_q;
  logic                                  next_valid_q;
  group_ctx_t                            next_q;
  smo_jobq_group_t                       head_group;
  logic                                  load_last_group;
  logic                                  activate;

  assign head_group = entry_q[entry_rd_q][entry_lane_q];
  assign load_last_group = groups_loaded_q == job_n_groups - 7'd1;
  assign load_start = active_q && !stop_q && !load_active_q && !next_valid_q && entry_count_q != '0 &&
      groups_loaded_q < job_n_groups && !report_scan;
  assign entry_pop = load_start && (entry_lane_q == 2'(LANES - 1) || load_last_group);

  typedef enum logic [2:0] {
    TP_IDLE,
    TP_SCAN,
    TP_READ,
    TP_SEND,
    TP_REPORT_SCAN,
    TP_REPORT_WRITE
  } tp_state_e;

  tp_state_e                      tp_state_q;
  logic                           tp_done_q;
  logic         [SMO_MAX_UES-1:0] tp_left_q;
  logic                           tp_cmd_valid_q;
  smo_tp_cmd_t                    tp_cmd_q;
  smo_tp_cmd_t                    tp_next;
  logic                           tp_go;
  logic                           tp_last;

  logic                           load_rd_en;
  logic                           tp_rd_en;
  smo_tp_size_t                   load_size;
  logic         [JOBQ_BASE_W-1:0] load_area;

  // The report scan holds the loader off the record port, and the TP command
  // reads take it only once the loader is done
  assign load_rd_en = load_active_q && load_issue_q < load_group_q.n_ue;
  assign gen_ue_rd_en = load_rd_en || tp_rd_en;
  assign gen_ue_rd_addr = tp_rd_en ? {slot_q, tp_ue_q} :
      {slot_q, load_group_q.ue[load_issue_q[SMO_LAYER_W-1:0]]};
  assign load_size = smo_tp_size_at(gen_ue_rd_data.tp_size);
  assign load_area = val_job[slot_q].scratch_base + (JOBQ_BASE_W'(gen_ue_rd_data.area) << 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_active_q    <= 1'b0;
      load_group_q     <= '0;
      load_issue_q     <= '0;
      load_ret_valid_q <= 1'b0;
      load_ret_index_q <= '0;
      load_layers_q    <= '0;
      entry_lane_q     <= '0;
      groups_loaded_q  <= '0;
      next_valid_q     <= 1'b0;
      next_q           <= '0;
    end else if (start) begin
      load_active_q    <= 1'b0;
      load_ret_valid_q <= 1'b0;
      entry_lane_q     <= '0;
      groups_loaded_q  <= '0;
      next_valid_q     <= 1'b0;
    end else begin
      load_ret_valid_q <= load_rd_en;
      load_ret_index_q <= load_issue_q;
      if (load_rd_en) begin
        load_issue_q <= load_issue_q + 1'b1;
      end
      if (activate) begin
        next_valid_q <= 1'b0;
      end
      if (load_start) begin
        load_active_q <= 1'b1;
        load_group_q <= head_group;
        load_issue_q <= '0;
        load_layers_q <= '0;
        entry_lane_q <= entry_pop ? '0 : entry_lane_q + 1'b1;
        groups_loaded_q <= groups_loaded_q + 1'b1;
        next_q <= '0;
        next_q.first_prb <= head_group.first_prb;
        next_q.prb_count <= head_group.prb_count;
        next_q.iq_offset <= (JOBQ_IQ_OFFSET_W'(head_group.first_prb) << 10) +
            (JOBQ_IQ_OFFSET_W'(head_group.first_prb) << 9);
        next_q.lsym_offset <= PREC ? (JOBQ_IQ_OFFSET_W'(head_group.first_prb) << 8) +
            (JOBQ_IQ_OFFSET_W'(head_group.first_prb) << 7) : '0;
        next_q.last_group <= load_last_group;
      end else if (load_ret_valid_q && load_active_q) begin
        logic [  SMO_LAYER_W-1:0] ue_pos;
        logic [SMO_LAYER_CNT_W:0] layers_end;
        ue_pos = load_ret_index_q[SMO_LAYER_W-1:0];
        layers_end = (SMO_LAYER_CNT_W + 1)'(load_layers_q) + (SMO_LAYER_CNT_W + 1)'(gen_ue_rd_data.n_layers);
        next_q.ue_valid[ue_pos]     <= 1'b1;
        next_q.ue_index[ue_pos]     <= load_group_q.ue[ue_pos];
        next_q.llr_base[ue_pos]     <= gen_ue_rd_data.tp ? load_area : gen_ue_rd_data.llr_base;
        next_q.sym_stride[ue_pos]   <= gen_ue_rd_data.sym_stride;
        next_q.bytes_per_re[ue_pos] <= gen_ue_rd_data.bytes_per_re;
        next_q.tp[ue_pos]           <= gen_ue_rd_data.tp;
        next_q.m1[ue_pos]           <= gen_ue_rd_data.tp ? load_size.m1 : '0;
        next_q.m2[ue_pos]           <= gen_ue_rd_data.tp ? load_size.m2 : '0;
        for (int layer = 0; layer < SMO_LAYERS; layer++) begin
          logic [SMO_LAYER_CNT_W-1:0] ue_layer;
          ue_layer = SMO_LAYER_CNT_W'(layer) - load_layers_q;
          if (SMO_LAYER_CNT_W'(layer) >= load_layers_q && ue_layer < gen_ue_rd_data.n_layers) begin
            next_q.layer[layer].tp <= gen_ue_rd_data.tp;
            next_q.layer[layer].ue_slot <= ue_pos;
            next_q.layer[layer].mod <= gen_ue_rd_data.mod[ue_layer[SMO_LAYER_W-1:0]];
            next_q.layer[layer].report_idx <= gen_ue_rd_data.report_base + SMO_REPORT_W'(ue_layer);
          end
        end
        load_layers_q <= (layers_end > (SMO_LAYER_CNT_W + 1)'(SMO_LAYERS)) ?
            SMO_LAYER_CNT_W'(SMO_LAYERS) : layers_end[SMO_LAYER_CNT_W-1:0];
        next_q.n_layers <= (layers_end > (SMO_LAYER_CNT_W + 1)'(SMO_LAYERS)) ?
            SMO_LAYER_CNT_W'(SMO_LAYERS) : layers_end[SMO_LAYER_CNT_W-1:0];
        if (load_ret_index_q == load_group_q.n_ue - 1'b1) begin
          load_active_q <= 1'b0;
          next_valid_q  <= 1'b1;
        end
      end
    end
  end

  // Current group and per-UE running offsets
  logic                                                   cur_valid_q;
  group_ctx_t                                             cur_q;
  logic         [       SMO_PRB_W-1:0]                    cur_prb_q;
  logic         [       SMO_PRB_W-1:0]                    cur_left_q;
  logic         [JOBQ_IQ_OFFSET_W-1:0]                    cur_iq_offset_q;
  logic         [   SMO_GROUP_UES-1:0][JOBQ_OFFSET_W-1:0] cur_offset_q;
  logic         [   SMO_GROUP_UES-1:0][       STEP_W-1:0] cur_step_q;
  logic         [     SMO_MAX_UES-1:0][JOBQ_OFFSET_W-1:0] run_offset_q;
  logic         [   SMO_GROUP_UES-1:0][JOBQ_OFFSET_W-1:0] cur_offset_next;
  logic                                                   issue;
  logic                                                   issue_last;
  logic                                                   cmd_free;
  logic                                                   cmd_valid_q;
  smo_prb_cmd_t                                           cmd_q;
  logic                                                   load_eoj;

  assign cmd_free = !cmd_valid_q || jobq_rd_cmd_ready;
  assign activate = active_q && !stop_q && !cur_valid_q && next_valid_q;
  assign issue = active_q && !stop_q && cur_valid_q && cfg_done && cmd_free && !direction_hold;
  assign issue_last = cur_left_q == SMO_PRB_W'(1);
  assign load_eoj   = active_q && (all_issued_q || stop_q) && !eoj_loaded_q && cfg_done && cmd_free &&
      !direction_hold;

  // The offset of a TP UE holds its place {k2, k1} instead, and k grows by 12 a PRB.
  // M1 is at least 9, so k1 + 12 wraps at most twice.
  function automatic logic [JOBQ_OFFSET_W-1:0] tp_place_next(input logic [TP_PLACE_W-1:0] place,
                                                             input logic [SMO_TP_FACTOR_W-1:0] m1);
    logic [  SMO_TP_FACTOR_W:0] k1;
    logic [SMO_TP_FACTOR_W-2:0] k2;
    k1 = (SMO_TP_FACTOR_W + 1)'(place[SMO_TP_FACTOR_W-2:0]) + (SMO_TP_FACTOR_W + 1)'(SMO_RE_PER_PRB);
    k2 = place[2*(SMO_TP_FACTOR_W-1)-1:SMO_TP_FACTOR_W-1];
    if (k1 >= {m1, 1'b0}) begin
      k1 = k1 - {m1, 1'b0};
      k2 = k2 + (SMO_TP_FACTOR_W - 1)'(2);
    end else if (k1 >= {1'b0, m1}) begin
      k1 = k1 - {1'b0, m1};
      k2 = k2 + 1'b1;
    end
    return JOBQ_OFFSET_W'({k2, k1[SMO_TP_FACTOR_W-2:0]});
  endfunction

  always_comb begin
    for (int ue = 0; ue < SMO_GROUP_UES; ue++) begin
      cur_offset_next[ue] = cur_q.tp[ue] ?
          tp_place_next(cur_offset_q[ue][TP_PLACE_W-1:0], cur_q.m1[ue]) :
          cur_offset_q[ue] + JOBQ_OFFSET_W'(cur_step_q[ue]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q     <= 1'b0;
      cur_q           <= '0;
      cur_prb_q       <= '0;
      cur_left_q      <= '0;
      cur_iq_offset_q <= '0;
      cur_offset_q    <= '0;
      cur_step_q      <= '0;
    end else if (start) begin
      cur_valid_q <= 1'b0;
    end else if (activate) begin
      cur_valid_q     <= 1'b1;
      cur_q           <= next_q;
      cur_prb_q       <= next_q.first_prb;
      cur_left_q      <= next_q.prb_count;
      cur_iq_offset_q <= prec_job ? next_q.lsym_offset : next_q.iq_offset;
      for (int ue = 0; ue < SMO_GROUP_UES; ue++) begin
        cur_offset_q[ue] <= run_offset_q[next_q.ue_index[ue]];
        // 12 subcarriers of LLRs per PRB: 8 B + 4 B
        cur_step_q[ue] <= (STEP_W'(next_q.bytes_per_re[ue]) << 3) + (STEP_W'(next_q.bytes_per_re[ue]) << 2);
      end
    end else if (issue) begin
      cur_prb_q       <= cur_prb_q + 1'b1;
      cur_left_q      <= cur_left_q - 1'b1;
      cur_iq_offset_q <= cur_iq_offset_q + (prec_job ? LSYM_PRB_STEP : IQ_PRB_STEP);
      cur_offset_q    <= cur_offset_next;
      if (issue_last) begin
        cur_valid_q <= 1'b0;
      end
    end
  end

  // A group's last PRB hands its UEs' offsets on to later groups
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_offset_q <= '0;
    end else if (start) begin
      run_offset_q <= '0;
    end else if (issue && issue_last) begin
      for (int ue = 0; ue < SMO_GROUP_UES; ue++) begin
        if (cur_q.ue_valid[ue]) begin
          run_offset_q[cur_q.ue_index[ue]] <= cur_offset_next[ue];
        end
      end
    end
  end

  // PRB and end-of-job commands
  smo_prb_cmd_t prb_cmd;
  smo_prb_cmd_t eoj_cmd;

  always_comb begin
    prb_cmd = '0;
    prb_cmd.slot = slot_q;
    prb_cmd.ssor = val_job[slot_q].ssor && val_job[slot_q].job_type != SMO_JOB_PRECODE;
    prb_cmd.precode = prec_job;
    prb_cmd.phase2 = phase2_job;
    prb_cmd.eoj_status = SMO_ST_OK;
    prb_cmd.job_first = first_cmd_q;
    prb_cmd.job_last = issue_last && cur_q.last_group;
    prb_cmd.prb = cur_prb_q;
    prb_cmd.n_layers = cur_q.n_layers;
    prb_cmd.port_mask = job_port_mask;
    prb_cmd.symbol_mask = job_symbol_mask;
    prb_cmd.chan_addr = {job_chan_base, 6'd0} + (SMO_AXI_ADDR_W'(cur_prb_q) << 10);
    prb_cmd.iq_addr = {job_iq_base, 6'd0} + SMO_AXI_ADDR_W'(cur_iq_offset_q);
    prb_cmd.iq_stride = job_iq_stride;
    for (int layer = 0; layer < SMO_LAYERS; layer++) begin
      if (SMO_LAYER_CNT_W'(layer) < cur_q.n_layers) begin
        prb_cmd.layer[layer] = cur_q.layer[layer];
      end
    end
    for (int ue = 0; ue < SMO_GROUP_UES; ue++) begin
      if (cur_q.ue_valid[ue] && !prec_job) begin
        prb_cmd.ue[ue].valid = 1'b1;
        prb_cmd.ue[ue].run_addr = {cur_q.llr_base[ue], 6'd0} + SMO_AXI_ADDR_W'(cur_offset_q[ue]);
        prb_cmd.ue[ue].sym_stride = cur_q.sym_stride[ue];
        prb_cmd.ue[ue].bytes_per_re = cur_q.bytes_per_re[ue];
        if (cur_q.tp[ue]) begin
          prb_cmd.ue[ue].run_addr = {cur_q.llr_base[ue], 6'd0};
          prb_cmd.ue[ue].tp.tp = 1'b1;
          prb_cmd.ue[ue].tp.k1 = cur_offset_q[ue][SMO_TP_FACTOR_W-2:0];
          prb_cmd.ue[ue].tp.k2 = cur_offset_q[ue][2*(SMO_TP_FACTOR_W-1)-1:SMO_TP_FACTOR_W-1];
          prb_cmd.ue[ue].tp.m1 = cur_q.m1[ue];
          prb_cmd.ue[ue].tp.m2 = cur_q.m2[ue];
        end
      end
    end
    eoj_cmd = '0;
    eoj_cmd.eoj = 1'b1;
    eoj_cmd.eoj_status = stop_status_q;
    eoj_cmd.slot = slot_q;
    eoj_cmd.precode = prec_job;
    eoj_cmd.phase2 = phase2_job;
    eoj_cmd.port_mask = job_port_mask;
    eoj_cmd.symbol_mask = job_symbol_mask;
    eoj_cmd.iq_stride = job_iq_stride;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_q       <= '0;
    end else if (issue) begin
      cmd_valid_q <= 1'b1;
      cmd_q       <= prb_cmd;
    end else if (load_eoj) begin
      cmd_valid_q <= 1'b1;
      cmd_q       <= eoj_cmd;
    end else if (jobq_rd_cmd_ready) begin
      cmd_valid_q <= 1'b0;
    end
  end

  assign jobq_rd_cmd_valid = cmd_valid_q;
  assign jobq_rd_cmd = cmd_q;
  assign gen_eoj = cmd_valid_q && jobq_rd_cmd_ready && cmd_q.eoj;
  assign gen_eoj_slot = cmd_q.slot;
  assign gen_eoj_status = cmd_q.eoj_status;

  // TP commands, one per TP UE in UE order once the end-of-job command is loaded.
  // They must not hold that command back: smo_idft takes the first one only after
  // the last PRB is applied, whose IQ tiles smo_rd_dma reads once the end-of-job
  // command is in. A job that stops early sends them too, so smo_idft sees every
  // TP UE of a job whose end-of-job command has phase2 set.

  assign tp_go = active_q && phase2_job && eoj_loaded_q && !tp_done_q && tp_state_q == TP_IDLE &&
      !load_active_q && cfg_done && !direction_hold;
  assign tp_rd_en = (tp_state_q == TP_SCAN || tp_state_q == TP_REPORT_SCAN) && tp_left_q[tp_ue_q];
  assign tp_last = (tp_left_q & ~(SMO_MAX_UES'(1) << tp_ue_q)) == '0;

  // Report scan at the job start, one read per TP UE
  assign start_phase2 = val_job[start_slot].tp_mask != '0;
  assign report_scan = tp_state_q == TP_REPORT_SCAN || tp_state_q == TP_REPORT_WRITE;
  assign report_write = tp_state_q == TP_REPORT_WRITE;
  assign report_done = report_write && tp_last;

  always_comb begin
    tp_next            = '0;
    tp_next.slot       = slot_q;
    tp_next.last       = tp_last;
    tp_next.ue         = tp_ue_q;
    tp_next.report_idx = gen_ue_rd_data.report_base;
    tp_next.size       = gen_ue_rd_data.tp_size;
    tp_next.n_symbols  = job_symbols;
    tp_next.mod        = gen_ue_rd_data.mod[0];
    tp_next.bpsk       = gen_ue_rd_data.bpsk;
    tp_next.area       = {load_area, 6'd0};
    tp_next.llr_base   = {gen_ue_rd_data.llr_base, 6'd0};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tp_state_q     <= TP_IDLE;
      tp_done_q      <= 1'b0;
      tp_left_q      <= '0;
      tp_ue_q        <= '0;
      tp_cmd_valid_q <= 1'b0;
      tp_cmd_q       <= '0;
    end else if (start) begin
      tp_state_q <= start_phase2 ? TP_REPORT_SCAN : TP_IDLE;
      tp_done_q  <= 1'b0;
      tp_left_q  <= val_job[start_slot].tp_mask;
      tp_ue_q    <= '0;
    end else begin
      unique case (tp_state_q)
        TP_REPORT_SCAN: begin
          if (tp_left_q[tp_ue_q]) begin
            tp_state_q <= TP_REPORT_WRITE;
          end else begin
            tp_ue_q <= tp_ue_q + 1'b1;
          end
        end
        TP_REPORT_WRITE: begin
          if (tp_last) begin
            tp_state_q <= TP_IDLE;
            tp_left_q  <= val_job[slot_q].tp_mask;
            tp_ue_q    <= '0;
          end else begin
            tp_state_q         <= TP_REPORT_SCAN;
            tp_left_q[tp_ue_q] <= 1'b0;
            tp_ue_q            <= tp_ue_q + 1'b1;
          end
        end
        TP_IDLE: begin
          if (tp_go) begin
            tp_state_q <= TP_SCAN;
          end
        end
        TP_SCAN: begin
          if (tp_left_q[tp_ue_q]) begin
            tp_state_q <= TP_READ;
          end else begin
            tp_ue_q <= tp_ue_q + 1'b1;
          end
        end
        TP_READ: begin
          tp_cmd_valid_q <= 1'b1;
          tp_cmd_q       <= tp_next;
          tp_state_q     <= TP_SEND;
        end
        TP_SEND: begin
          if (idft_jobq_cmd_ready) begin
            tp_cmd_valid_q     <= 1'b0;
            tp_left_q[tp_ue_q] <= 1'b0;
            tp_ue_q            <= tp_ue_q + 1'b1;
            if (tp_cmd_q.last) begin
              tp_done_q  <= 1'b1;
              tp_state_q <= TP_IDLE;
            end else begin
              tp_state_q <= TP_SCAN;
            end
          end
        end
        default: tp_state_q <= TP_IDLE;
      endcase
    end
  end

  assign jobq_idft_cmd_valid = tp_cmd_valid_q;
  assign jobq_idft_cmd       = tp_cmd_q;

  // Group positions come from the current-group counters, beat tags are known
  logic unused_gen;

  assign unused_gen = ^{gen_beat.slot, gen_beat.kind, gen_beat.last, load_group_q.first_prb, load_group_q.prb_count,
                        cur_q.first_prb, cur_q.prb_count, cur_q.iq_offset, cur_q.lsym_offset, load_size.prbs,
                        load_size.m, load_size.groups, load_size.half_beats, load_size.angle_step};

  // Job control
  logic abort_hit;

  assign abort_hit = rd_jobq_abort_valid && active_q && rd_jobq_abort == slot_q && !eoj_loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      slot_q        <= '0;
      stop_q        <= 1'b0;
      stop_status_q <= SMO_ST_OK;
      all_issued_q  <= 1'b0;
      eoj_loaded_q  <= 1'b0;
      eoj_done_q    <= 1'b0;
      first_cmd_q   <= 1'b0;
    end else if (start) begin
      active_q      <= 1'b1;
      slot_q        <= start_slot;
      stop_q        <= 1'b0;
      stop_status_q <= SMO_ST_OK;
      all_issued_q  <= 1'b0;
      eoj_loaded_q  <= 1'b0;
      eoj_done_q    <= 1'b0;
      first_cmd_q   <= 1'b1;
    end else if (active_q) begin
      if (gen_beat_valid && !stop_q && gen_beat.err) begin
        stop_q        <= 1'b1;
        stop_status_q <= SMO_ST_FETCH_ERROR;
      end else if (abort_hit) begin
        stop_q <= 1'b1;
      end
      if (issue) begin
        first_cmd_q <= 1'b0;
        if (issue_last && cur_q.last_group) begin
          all_issued_q <= 1'b1;
        end
      end
      if (load_eoj) begin
        eoj_loaded_q <= 1'b1;
      end
      if (gen_eoj) begin
        eoj_done_q <= 1'b1;
      end
      // Table beats still in flight are drained before the next job starts
      if ((eoj_done_q || gen_eoj) && outstanding_q == '0 && !gen_beat_valid && (!phase2_job || tp_done_q)) begin
        active_q <= 1'b0;
      end
    end
  end

endmodule
