// Per-job SINR and EVM report records. We keep one set of accumulators per job slot: a binary32 SINR sum and
// a PRB count fed by the layer statistics of smo_ldl, and an error sum and RE count fed two lanes a cycle by
// the EVM samples of smo_demap. The end-of-job item on the EVM stream starts the slot's report, whose
// divisions run on smo_ldl's scalar service for up to four records at a time; the records leave four to a
// 64-byte beat, followed by a done item. The record of a TP UE takes its SINR from smo_sinr_tp, which also
// sends the UE's scalars to smo_idft.
module smo_sinr
  import smo_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic jobq_sinr_cfg_valid,
    output logic jobq_sinr_cfg_ready,
    input smo_rpt_cfg_t jobq_sinr_cfg,
    input logic ldl_sinr_stat_valid,
    output logic ldl_sinr_stat_ready,
    input smo_layer_stat_t ldl_sinr_stat,
    input logic demap_sinr_evm_valid,
    output logic demap_sinr_evm_ready,
    input smo_evm_t demap_sinr_evm,
    output logic sinr_ldl_req_valid,
    input logic sinr_ldl_req_ready,
    output smo_ldl_pkg::smo_scalar_req_t sinr_ldl_req,
    input logic ldl_sinr_rsp_valid,
    input smo_ldl_pkg::smo_scalar_rsp_t ldl_sinr_rsp,
    output logic sinr_wr_rpt_valid,
    input logic sinr_wr_rpt_ready,
    output smo_rpt_wr_t sinr_wr_rpt,
    output logic sinr_idft_scal_valid,
    input logic idft_sinr_scal_ready,
    output smo_tp_scal_t sinr_idft_scal
);

  import smo_ldl_pkg::*;

  localparam int unsigned RECORDS = SMO_MAX_UE_LAYERS;
  localparam int unsigned REC_W = SMO_REPORT_W;
  localparam int unsigned COUNT_W = SMO_REPORT_W + 1;
  localparam int unsigned NP_W = SMO_PRB_W + 1;
  localparam int unsigned NRE_W = 16;
  localparam int unsigned ESUM_W = 29;
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned RECORDS_PER_BEAT = SMO_BEAT_BYTES / SMO_REPORT_BYTES;
  localparam int unsigned ADD_STAGES = 3;

  // Scalar service tags: entry in bits 3:2, operation in bits 1:0
  localparam logic [1:0] OP_SINR = 2'd0;
  localparam logic [1:0] OP_MSE = 2'd1;
  localparam logic [1:0] OP_RECIP_RE = 2'd2;
  localparam logic [1:0] OP_TP = 2'd3;

  // Operation flags of a report entry
  localparam int unsigned F_RECIP_PRB = 0;
  localparam int unsigned F_SINR = 1;
  localparam int unsigned F_ERR = 2;
  localparam int unsigned F_RECIP_RE = 3;
  localparam int unsigned F_MSE = 4;
  localparam int unsigned FLAGS = 5;

  typedef logic [SMO_FP_W-1:0] fp_t;

  // Binary32 of an unsigned integer, round to nearest even
  function automatic fp_t to_fp(input logic [31:0] value);
    logic [4:0] msb;
    logic [30:0] norm;
    logic round_up;
    logic [23:0] fraction;
    msb = '0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      if (value[bit_index]) msb = 5'(bit_index);
    end
    norm = 31'(value << (5'd31 - msb));
    round_up = norm[7] && ((|norm[6:0]) || norm[8]);
    fraction = {1'b0, norm[30:8]} + 24'(round_up);
    if (value == '0) return '0;
    return {1'b0, 8'd127 + 8'(msb) + 8'(fraction[23]), fraction[22:0]};
  endfunction

  // Nearest binary32 of d_Q^2
  function automatic fp_t dd_of(input smo_mod_e modulation);
    unique case (modulation)
      SMO_MOD_QPSK: return 32'h3F00_0000;
      SMO_MOD_16QAM: return 32'h3DCC_CCCD;
      SMO_MOD_64QAM: return 32'h3CC3_0C31;
      default: return 32'h3BC0_C0C1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------------------
  // Slot configuration and state

  logic         [SMO_SLOTS-1:0] slot_report_q;
  smo_rpt_cfg_t [SMO_SLOTS-1:0] slot_cfg_q;
  logic         [SMO_SLOTS-1:0] slot_clear_q;
  logic                         cfg_take;
  logic         [SMO_SLOTS-1:0] eoj_mark;
  logic         [SMO_SLOTS-1:0] report_release;

  assign jobq_sinr_cfg_ready = !slot_report_q[jobq_sinr_cfg.slot];
  assign cfg_take = jobq_sinr_cfg_valid && jobq_sinr_cfg_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_report_q <= '0;
      slot_cfg_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < SMO_SLOTS; slot++) begin
        if (cfg_take && jobq_sinr_cfg.slot == smo_slot_t'(slot)) begin
          slot_cfg_q[slot] <= jobq_sinr_cfg;
        end
        if (eoj_mark[slot]) begin
          slot_report_q[slot] <= 1'b1;
        end else if (report_release[slot]) begin
          slot_report_q[slot] <= 1'b0;
        end
      end
    end
  end

  // The sums of a slot are cleared in the cycle after its report is released, and all of them after reset,
  // so a configuration finds its slot cleared. The clear is registered because it loads some 5,800 flops, and
  // neither the configuration input nor smo_wr_dma's ready has time for that (see syn/smo.sdc).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_clear_q <= '1;
    end else begin
      slot_clear_q <= report_release;
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // SINR accumulators: sum and PRB count per slot and record

  typedef struct packed {
    logic             valid;
    logic             summed;
    smo_slot_t        slot;
    logic [REC_W-1:0] record;
  } add_tag_t;

  fp_t             [SMO_SLOTS-1:0][RECORDS-1:0]           sinr_sum_q;
  logic            [SMO_SLOTS-1:0][RECORDS-1:0][NP_W-1:0] prb_count_q;
  add_tag_t        [ ADD_STAGES:0]                        add_tag_q;
  fp_t                                                    stat_sinr_s1;
  fp_t                                                    add_sum_s4;
  fp_t                                                    sum_read_s1;
  logic            [     NP_W-1:0]                        count_read_s1;
  logic                                                   stat_hazard;
  logic                                                   stat_take;
  logic                                                   stat_tp;
  logic                                                   tp_stat_valid;
  logic                                                   tp_stat_ready;
  logic                                                   tp_sum_write;
  logic            [    REC_W-1:0]                        tp_sum_write_record;
  fp_t                                                    tp_sum_write_value;
  logic            [    REC_W-1:0]                        tp_sum_record;
  fp_t                                                    tp_sum_value;
  logic            [SMO_SLOTS-1:0]                        tp_busy;
  smo_slot_t                                              tp_own_slot;

  // Statistics skid register. A statistic that cannot go on at once waits here instead of at the input, so the
  // input's ready comes from this register alone and never from the statistic offered. The ready would
  // otherwise run from smo_ldl through smo_stat_mux and back in one cycle (see syn/smo.sdc).
  logic                                                   stat_skid_valid_q;
  logic                                                   stat_valid;
  logic                                                   stat_skid_load;
  logic                                                   stat_skid_free;
  logic                                                   stat_go;
  // The PRB, layer and last fields are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  smo_layer_stat_t                                        stat_skid_q;
  smo_layer_stat_t                                        stat;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ldl_sinr_stat_ready = !stat_skid_valid_q;
  assign stat_valid = stat_skid_valid_q || ldl_sinr_stat_valid;
  assign stat = stat_skid_valid_q ? stat_skid_q : ldl_sinr_stat;
  assign stat_skid_load = !stat_skid_valid_q && ldl_sinr_stat_valid && !stat_go;
  assign stat_skid_free = stat_skid_valid_q && stat_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_skid_valid_q <= 1'b0;
    end else if (stat_skid_load || stat_skid_free) begin
      stat_skid_valid_q <= stat_skid_load;
    end
  end

  always_ff @(posedge clk) begin
    if (stat_skid_load) begin
      stat_skid_q <= ldl_sinr_stat;
    end
  end

  // Hold a statistic while an earlier add of the same record is still in the adder
  always_comb begin
    stat_hazard = 1'b0;
    for (int unsigned stage = 0; stage < ADD_STAGES; stage++) begin
      if (add_tag_q[stage].valid && add_tag_q[stage].slot == stat.slot
          && add_tag_q[stage].record == stat.report_idx) begin
        stat_hazard = 1'b1;
      end
    end
  end

  // A TP record's statistic also goes to smo_sinr_tp, and its SINR is not summed here
  assign stat_tp = slot_cfg_q[stat.slot].report_tp[stat.report_idx];
  assign tp_stat_valid = stat_valid && stat_tp && !stat_hazard;
  assign stat_go = !stat_hazard && (!stat_tp || tp_stat_ready);
  assign stat_take = stat_valid && stat_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_tag_q <= '0;
    end else begin
      add_tag_q[0].valid  <= stat_take && !stat.erased;
      add_tag_q[0].summed <= !stat_tp;
      add_tag_q[0].slot   <= stat.slot;
      add_tag_q[0].record <= stat.report_idx;
      for (int unsigned stage = 1; stage <= ADD_STAGES; stage++) begin
        add_tag_q[stage] <= add_tag_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stat_take) begin
      stat_sinr_s1 <= stat.sinr;
    end
  end

  assign sum_read_s1   = sinr_sum_q[add_tag_q[0].slot][add_tag_q[0].record];
  assign tp_sum_value  = sinr_sum_q[tp_own_slot][tp_sum_record];
  assign count_read_s1 = prb_count_q[add_tag_q[0].slot][add_tag_q[0].record];

  smo_ldl_fadd u_sum_add (
      .clk(clk),
      .a(sum_read_s1),
      .b(stat_sinr_s1),
      .result_s3(add_sum_s4)
  );

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SMO_SLOTS; slot++) begin
      for (int unsigned record = 0; record < RECORDS; record++) begin
        if (slot_clear_q[slot]) begin
          sinr_sum_q[slot][record]  <= '0;
          prb_count_q[slot][record] <= '0;
        end else begin
          if (add_tag_q[0].valid && add_tag_q[0].slot == smo_slot_t'(slot)
              && add_tag_q[0].record == REC_W'(record)) begin
            prb_count_q[slot][record] <= count_read_s1 + 1'b1;
          end
          if (add_tag_q[ADD_STAGES].valid && add_tag_q[ADD_STAGES].summed
              && add_tag_q[ADD_STAGES].slot == smo_slot_t'(slot)
              && add_tag_q[ADD_STAGES].record == REC_W'(record)) begin
            sinr_sum_q[slot][record] <= add_sum_s4;
          end
          if (tp_sum_write && tp_own_slot == smo_slot_t'(slot) && tp_sum_write_record == REC_W'(record)) begin
            sinr_sum_q[slot][record] <= tp_sum_write_value;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // EVM accumulators: error sum and RE count per slot and record, two lanes a cycle

  typedef struct packed {
    logic                  valid;
    logic [REC_W-1:0]      record;
    logic [SMO_EVM_SQ_W:0] err;
    logic [1:0]            count;
  } evm_lane_t;

  typedef struct packed {
    logic            valid;
    logic            eoj;
    smo_status_e     status;
    smo_slot_t       slot;
    evm_lane_t [1:0] lane;
  } evm_item_t;

  logic      [SMO_SLOTS-1:0][RECORDS-1:0][ESUM_W-1:0] err_sum_q;
  logic      [SMO_SLOTS-1:0][RECORDS-1:0][ NRE_W-1:0] re_count_q;
  evm_item_t                                          evm_s1;
  evm_item_t                                          evm_next;
  logic      [          1:0][ ESUM_W-1:0]             err_sum_new_s1;
  logic      [          1:0][  NRE_W-1:0]             re_count_new_s1;
  logic                                               evm_take;
  logic                                               queue_full;
  logic                                               eoj_hold_q;
  logic                                               eoj_held;

  // The input waits while the report queue is full, when both slots hold a job that has ended and no sample
  // can come, and while an end-of-job item is held back (see below). Neither looks at the item offered.
  assign demap_sinr_evm_ready = !queue_full && !eoj_hold_q && !eoj_held;
  assign evm_take = demap_sinr_evm_valid && demap_sinr_evm_ready;

  // Merge both lanes into lane 0 when they hit the same record
  always_comb begin
    evm_next = '0;
    evm_next.valid = evm_take;
    evm_next.eoj = demap_sinr_evm.eoj;
    evm_next.status = demap_sinr_evm.eoj_status;
    evm_next.slot = demap_sinr_evm.slot;
    if (!demap_sinr_evm.eoj) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        evm_next.lane[lane].valid = demap_sinr_evm.lane[lane].valid;
        evm_next.lane[lane].record = demap_sinr_evm.lane[lane].report_idx;
        evm_next.lane[lane].err = {1'b0, demap_sinr_evm.lane[lane].err_sq};
        evm_next.lane[lane].count = 2'd1;
      end
      if (demap_sinr_evm.lane[0].valid && demap_sinr_evm.lane[1].valid
          && demap_sinr_evm.lane[0].report_idx == demap_sinr_evm.lane[1].report_idx) begin
        evm_next.lane[0].err = {1'b0, demap_sinr_evm.lane[0].err_sq} + {1'b0, demap_sinr_evm.lane[1].err_sq};
        evm_next.lane[0].count = 2'd2;
        evm_next.lane[1].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evm_s1 <= '0;
    end else begin
      evm_s1 <= evm_next;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      err_sum_new_s1[lane] = err_sum_q[evm_s1.slot][evm_s1.lane[lane].record]
          + ESUM_W'(evm_s1.lane[lane].err);
      re_count_new_s1[lane] = re_count_q[evm_s1.slot][evm_s1.lane[lane].record]
          + NRE_W'(evm_s1.lane[lane].count);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SMO_SLOTS; slot++) begin
      for (int unsigned record = 0; record < RECORDS; record++) begin
        if (slot_clear_q[slot]) begin
          err_sum_q[slot][record]  <= '0;
          re_count_q[slot][record] <= '0;
        end else if (evm_s1.valid && !evm_s1.eoj && evm_s1.slot == smo_slot_t'(slot)) begin
          if (evm_s1.lane[0].valid && evm_s1.lane[0].record == REC_W'(record)) begin
            err_sum_q[slot][record]  <= err_sum_new_s1[0];
            re_count_q[slot][record] <= re_count_new_s1[0];
          end else if (evm_s1.lane[1].valid && evm_s1.lane[1].record == REC_W'(record)) begin
            err_sum_q[slot][record]  <= err_sum_new_s1[1];
            re_count_q[slot][record] <= re_count_new_s1[1];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Reports waiting to start, in end-of-job order

  typedef struct packed {
    smo_slot_t   slot;
    smo_status_e status;
  } pending_t;

  pending_t [1:0] queue_q;
  logic     [1:0] queue_valid_q;
  logic           queue_pop;
  logic           queue_push;
  pending_t       queue_item;
  pending_t       eoj_hold_item_q;
  logic           eoj_hold_free;

  // An end-of-job item is held back while a statistic of its slot waits in the skid register, because
  // smo_sinr_tp takes no statistic of a job after its end. The statistic was taken at the input before the item.
  assign eoj_held = evm_s1.valid && evm_s1.eoj && stat_skid_valid_q && stat_skid_q.slot == evm_s1.slot;
  assign eoj_hold_free = eoj_hold_q && !(stat_skid_valid_q && stat_skid_q.slot == eoj_hold_item_q.slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eoj_hold_q <= 1'b0;
      eoj_hold_item_q <= '0;
    end else if (eoj_held || eoj_hold_free) begin
      eoj_hold_q <= eoj_held;
      eoj_hold_item_q <= '{slot: evm_s1.slot, status: evm_s1.status};
    end
  end

  assign queue_push = eoj_hold_q ? eoj_hold_free : evm_s1.valid && evm_s1.eoj && !eoj_held;
  assign queue_item = eoj_hold_q ? eoj_hold_item_q : '{slot: evm_s1.slot, status: evm_s1.status};
  assign queue_full = queue_valid_q[1] || (queue_valid_q[0] && queue_push);

  always_comb begin
    eoj_mark = '0;
    if (queue_push) eoj_mark[queue_item.slot] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
      queue_valid_q <= '0;
    end else begin
      if (queue_pop) begin
        queue_q[0] <= queue_q[1];
        queue_valid_q[0] <= queue_valid_q[1];
        queue_valid_q[1] <= 1'b0;
      end
      if (queue_push) begin
        if (queue_pop ? !queue_valid_q[1] : !queue_valid_q[0]) begin
          queue_q[0] <= queue_item;
          queue_valid_q[0] <= 1'b1;
        end else begin
          queue_q[1] <= queue_item;
          queue_valid_q[1] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Report engine: load records into four entries, run their operations, retire them in order into beats

  typedef enum logic [1:0] {
    RPT_IDLE = 2'd0,
    RPT_RUN  = 2'd1,
    RPT_DONE = 2'd2
  } rpt_state_e;

  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] entry;
    logic               tp;
    fp_t                total;
    logic [NP_W-1:0]    prbs;
    logic [ESUM_W-1:0]  err;
    logic [NRE_W-1:0]   res;
    smo_mod_e           modulation;
  } load_t;

  typedef struct packed {
    logic             busy;
    logic             loaded;
    logic [FLAGS-1:0] issued;
    logic [FLAGS-1:0] done;
  } entry_ctl_t;

  typedef struct packed {
    logic [NP_W-1:0]  prbs;
    logic [NRE_W-1:0] res;
    fp_t              total;
    fp_t              prbs_fp;
    fp_t              err_fp;
    fp_t              res_fp;
    fp_t              dd;
    fp_t              recip_prb;
    fp_t              err_scaled;
    fp_t              recip_re;
    fp_t              sinr;
    fp_t              mse;
  } entry_data_t;

  rpt_state_e                rpt_state_q;
  smo_slot_t                 rpt_slot_q;
  logic                      rpt_read_error_q;
  logic                      load_tp;
  logic        [COUNT_W-1:0] rpt_count_q;
  logic        [COUNT_W-1:0] rpt_load_q;
  logic        [COUNT_W-1:0] rpt_retire_q;
  smo_addr_t                 rpt_addr_q;
  load_t                     load_s1;
  entry_ctl_t  [ENTRIES-1:0] entry_q;
  entry_data_t [ENTRIES-1:0] entry_data_q;
  logic                      rpt_start;
  logic                      start_write;
  logic                      slot_adding;
  logic                      load_go;
  logic        [ENTRY_W-1:0] load_entry;
  logic        [ENTRY_W-1:0] retire_entry;
  logic                      retire_go;
  logic                      retire_last;

  // A report starts once the slot has no statistic left in the adder
  always_comb begin
    slot_adding = 1'b0;
    for (int unsigned stage = 0; stage <= ADD_STAGES; stage++) begin
      if (add_tag_q[stage].valid && add_tag_q[stage].slot == queue_q[0].slot) slot_adding = 1'b1;
    end
  end

  // It also waits while smo_sinr_tp still works on the slot
  assign rpt_start = rpt_state_q == RPT_IDLE && queue_valid_q[0] && !slot_adding
      && !tp_busy[queue_q[0].slot];
  assign queue_pop = rpt_start;
  assign start_write = queue_q[0].status inside {SMO_ST_OK, SMO_ST_READ_ERROR, SMO_ST_WRITE_ERROR}
      && slot_cfg_q[queue_q[0].slot].report_count != '0;

  assign load_entry = rpt_load_q[ENTRY_W-1:0];
  assign load_tp = slot_cfg_q[rpt_slot_q].report_tp[rpt_load_q[REC_W-1:0]];
  assign load_go = rpt_state_q == RPT_RUN && rpt_load_q != rpt_count_q && !entry_q[load_entry].busy;
  assign retire_entry = rpt_retire_q[ENTRY_W-1:0];
  assign retire_last = rpt_retire_q + 1'b1 == rpt_count_q;

  // Beat assembly
  logic        asm_full_q;
  smo_beat_t   asm_data_q;
  smo_strb_t   asm_strb_q;
  logic        out_free;
  logic        beat_go;
  logic        done_go;
  smo_report_t retire_record;

  assign out_free = !sinr_wr_rpt_valid || sinr_wr_rpt_ready;
  assign retire_go = rpt_state_q == RPT_RUN && rpt_retire_q != rpt_count_q && !asm_full_q
      && entry_q[retire_entry].loaded && &entry_q[retire_entry].done;
  assign beat_go = asm_full_q && out_free;
  assign done_go = rpt_state_q == RPT_DONE && out_free;

  always_comb begin
    retire_record = '0;
    retire_record.sinr = entry_data_q[retire_entry].sinr;
    retire_record.mse = entry_data_q[retire_entry].mse;
    retire_record.re_count = 32'(entry_data_q[retire_entry].res);
    retire_record.prb_count = 32'(entry_data_q[retire_entry].prbs);
  end

  always_comb begin
    report_release = '0;
    if (done_go) report_release[rpt_slot_q] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_state_q <= RPT_IDLE;
      rpt_slot_q <= '0;
      rpt_read_error_q <= 1'b0;
      rpt_count_q <= '0;
      rpt_load_q <= '0;
      rpt_retire_q <= '0;
      rpt_addr_q <= '0;
      load_s1 <= '0;
      asm_full_q <= 1'b0;
      asm_strb_q <= '0;
    end else begin
      load_s1.valid <= 1'b0;
      if (load_go) begin
        load_s1.valid <= 1'b1;
        load_s1.entry <= load_entry;
        load_s1.tp <= load_tp;
        load_s1.total <= sinr_sum_q[rpt_slot_q][rpt_load_q[REC_W-1:0]];
        load_s1.prbs <= prb_count_q[rpt_slot_q][rpt_load_q[REC_W-1:0]];
        load_s1.err <= err_sum_q[rpt_slot_q][rpt_load_q[REC_W-1:0]];
        load_s1.res <= re_count_q[rpt_slot_q][rpt_load_q[REC_W-1:0]];
        // After a read error a TP record keeps only its PRB count
        if (load_tp && rpt_read_error_q) begin
          load_s1.total <= '0;
          load_s1.res   <= '0;
        end
        load_s1.modulation <= slot_cfg_q[rpt_slot_q].report_mod[rpt_load_q[REC_W-1:0]];
        rpt_load_q <= rpt_load_q + 1'b1;
      end

      unique case (rpt_state_q)
        RPT_IDLE: begin
          if (rpt_start) begin
            rpt_slot_q <= queue_q[0].slot;
            rpt_read_error_q <= queue_q[0].status == SMO_ST_READ_ERROR;
            rpt_count_q <= slot_cfg_q[queue_q[0].slot].report_count;
            rpt_addr_q <= {slot_cfg_q[queue_q[0].slot].report_base[SMO_AXI_ADDR_W-1:6], 6'd0};
            rpt_load_q <= '0;
            rpt_retire_q <= '0;
            rpt_state_q <= start_write ? RPT_RUN : RPT_DONE;
          end
        end
        RPT_RUN: begin
          if (retire_go) begin
            rpt_retire_q <= rpt_retire_q + 1'b1;
            asm_strb_q[{retire_entry, 4'd0}+:SMO_REPORT_BYTES] <= '1;
            if (retire_entry == ENTRY_W'(RECORDS_PER_BEAT - 1) || retire_last) asm_full_q <= 1'b1;
          end
          if (beat_go) begin
            asm_full_q <= 1'b0;
            asm_strb_q <= '0;
            rpt_addr_q <= rpt_addr_q + SMO_AXI_ADDR_W'(SMO_BEAT_BYTES);
            if (rpt_retire_q == rpt_count_q) rpt_state_q <= RPT_DONE;
          end
        end
        RPT_DONE: begin
          if (done_go) rpt_state_q <= RPT_IDLE;
        end
        default: rpt_state_q <= RPT_IDLE;
      endcase
    end
  end

  // Unused records of a beat go out as zeros
  always_ff @(posedge clk) begin
    if (rpt_start || beat_go) begin
      asm_data_q <= '0;
    end else if (retire_go) begin
      asm_data_q[{retire_entry, 7'd0}+:$bits(smo_report_t)] <= retire_record;
    end
  end

  // Operation choice, oldest entry first
  typedef struct packed {
    logic             valid;
    logic [FLAGS-1:0] flag;
    smo_scalar_req_t  req;
  } choice_t;

  // Only the operand fields of an entry are read here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic choice_t entry_choice(input entry_ctl_t entry, input entry_data_t data,
                                           input logic [ENTRY_W-1:0] index);
    choice_t choice;
    choice = '0;
    choice.req.tag[3:2] = index;
    if (entry.loaded) begin
      choice.valid = 1'b1;
      if (!entry.issued[F_RECIP_PRB]) begin
        choice.flag[F_RECIP_PRB] = 1'b1;
        choice.req.op = SMO_SCALAR_RECIP;
        choice.req.tag[1:0] = OP_SINR;
        choice.req.a = data.prbs_fp;
      end else if (!entry.issued[F_RECIP_RE]) begin
        choice.flag[F_RECIP_RE] = 1'b1;
        choice.req.op = SMO_SCALAR_RECIP;
        choice.req.tag[1:0] = OP_RECIP_RE;
        choice.req.a = data.res_fp;
      end else if (!entry.issued[F_ERR]) begin
        choice.flag[F_ERR] = 1'b1;
        choice.req.op = SMO_SCALAR_MUL;
        choice.req.tag[1:0] = OP_MSE;
        choice.req.a = data.err_fp;
        choice.req.b = data.dd;
      end else if (entry.done[F_RECIP_PRB] && !entry.issued[F_SINR]) begin
        choice.flag[F_SINR] = 1'b1;
        choice.req.op = SMO_SCALAR_MUL;
        choice.req.tag[1:0] = OP_SINR;
        choice.req.a = data.total;
        choice.req.b = data.recip_prb;
      end else if (entry.done[F_ERR] && entry.done[F_RECIP_RE] && !entry.issued[F_MSE]) begin
        choice.flag[F_MSE] = 1'b1;
        choice.req.op = SMO_SCALAR_MUL;
        choice.req.tag[1:0] = OP_MSE;
        choice.req.a = data.err_scaled;
        choice.req.b = data.recip_re;
      end else begin
        choice.valid = 1'b0;
      end
    end
    return choice;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  choice_t                       choice;
  logic            [ENTRY_W-1:0] choice_entry;
  logic                          req_load;
  logic                          req_free;
  logic                          tp_req_valid;
  logic                          tp_req_take;
  smo_scalar_req_t               tp_req;
  logic                          rsp_report;
  logic                          tp_rsp_valid;

  always_comb begin
    choice = '0;
    choice_entry = '0;
    for (int offset = ENTRIES - 1; offset >= 0; offset--) begin
      logic [ENTRY_W-1:0] index;
      choice_t candidate;
      index = retire_entry + ENTRY_W'(offset);
      candidate = entry_choice(entry_q[index], entry_data_q[index], index);
      if (candidate.valid) begin
        choice = candidate;
        choice_entry = index;
      end
    end
  end

  // smo_sinr_tp goes first, because smo_idft waits for its scalars
  assign req_free = !sinr_ldl_req_valid || sinr_ldl_req_ready;
  assign tp_req_take = tp_req_valid && req_free;
  assign req_load = choice.valid && req_free && !tp_req_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sinr_ldl_req_valid <= 1'b0;
      sinr_ldl_req <= '0;
    end else if (tp_req_take) begin
      sinr_ldl_req_valid <= 1'b1;
      sinr_ldl_req <= tp_req;
    end else if (req_load) begin
      sinr_ldl_req_valid <= 1'b1;
      sinr_ldl_req <= choice.req;
    end else if (sinr_ldl_req_ready) begin
      sinr_ldl_req_valid <= 1'b0;
    end
  end

  // Service responses are registered on arrival. smo_ldl sends them from a register, and the TP chain behind
  // them is longer than the half period that the input is given.
  logic            rsp_valid_q;
  smo_scalar_rsp_t rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= ldl_sinr_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ldl_sinr_rsp_valid) begin
      rsp_q <= ldl_sinr_rsp;
    end
  end

  // Entry control
  logic [ENTRY_W-1:0] rsp_entry;
  assign rsp_entry = rsp_q.tag[3:2];
  assign rsp_report = rsp_valid_q && rsp_q.tag[1:0] != OP_TP;
  assign tp_rsp_valid = rsp_valid_q && rsp_q.tag[1:0] == OP_TP;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        entry_q[entry].busy   <= 1'b0;
        entry_q[entry].loaded <= 1'b0;
        entry_q[entry].issued <= '0;
        entry_q[entry].done   <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if (load_go && load_entry == ENTRY_W'(entry)) begin
          entry_q[entry].busy <= 1'b1;
        end
        if (load_s1.valid && load_s1.entry == ENTRY_W'(entry)) begin
          entry_q[entry].loaded <= 1'b1;
          entry_q[entry].issued <= '0;
          entry_q[entry].done   <= '0;
          // An empty count gives a zero result without any operation, and a TP record has its SINR
          if (load_s1.prbs == '0 || load_s1.tp) begin
            entry_q[entry].issued[F_RECIP_PRB] <= 1'b1;
            entry_q[entry].issued[F_SINR] <= 1'b1;
            entry_q[entry].done[F_RECIP_PRB] <= 1'b1;
            entry_q[entry].done[F_SINR] <= 1'b1;
          end
          if (load_s1.res == '0) begin
            entry_q[entry].issued[F_ERR] <= 1'b1;
            entry_q[entry].issued[F_RECIP_RE] <= 1'b1;
            entry_q[entry].issued[F_MSE] <= 1'b1;
            entry_q[entry].done[F_ERR] <= 1'b1;
            entry_q[entry].done[F_RECIP_RE] <= 1'b1;
            entry_q[entry].done[F_MSE] <= 1'b1;
          end
        end
        if (req_load && choice_entry == ENTRY_W'(entry)) begin
          entry_q[entry].issued <= entry_q[entry].issued | choice.flag;
        end
        if (rsp_report && rsp_entry == ENTRY_W'(entry)) begin
          unique case (rsp_q.tag[1:0])
            OP_SINR: begin
              if (entry_q[entry].issued[F_SINR]) entry_q[entry].done[F_SINR] <= 1'b1;
              else entry_q[entry].done[F_RECIP_PRB] <= 1'b1;
            end
            OP_MSE: begin
              if (entry_q[entry].issued[F_MSE]) entry_q[entry].done[F_MSE] <= 1'b1;
              else entry_q[entry].done[F_ERR] <= 1'b1;
            end
            default: entry_q[entry].done[F_RECIP_RE] <= 1'b1;
          endcase
        end
        if (retire_go && retire_entry == ENTRY_W'(entry)) begin
          entry_q[entry].busy   <= 1'b0;
          entry_q[entry].loaded <= 1'b0;
        end
      end
    end
  end

  // Entry values
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (load_s1.valid && load_s1.entry == ENTRY_W'(entry)) begin
        entry_data_q[entry].prbs <= load_s1.prbs;
        entry_data_q[entry].res <= load_s1.res;
        entry_data_q[entry].total <= load_s1.total;
        entry_data_q[entry].prbs_fp <= to_fp(32'(load_s1.prbs));
        entry_data_q[entry].err_fp <= to_fp(32'(load_s1.err));
        entry_data_q[entry].res_fp <= (load_s1.res == '0) ? '0 : to_fp(
            32'(load_s1.res)
        ) + {1'b0, 8'd10, 23'd0};
        entry_data_q[entry].dd <= dd_of(load_s1.modulation);
        entry_data_q[entry].sinr <= load_s1.tp ? load_s1.total : '0;
        entry_data_q[entry].mse <= '0;
      end
      if (rsp_report && rsp_entry == ENTRY_W'(entry)) begin
        unique case (rsp_q.tag[1:0])
          OP_SINR: begin
            if (entry_q[entry].issued[F_SINR]) entry_data_q[entry].sinr <= rsp_q.result;
            else entry_data_q[entry].recip_prb <= rsp_q.result;
          end
          OP_MSE: begin
            if (entry_q[entry].issued[F_MSE]) entry_data_q[entry].mse <= rsp_q.result;
            else entry_data_q[entry].err_scaled <= rsp_q.result;
          end
          default: entry_data_q[entry].recip_re <= rsp_q.result;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Scalars of the TP UEs

  smo_sinr_tp u_tp (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_take(cfg_take),
      .cfg(jobq_sinr_cfg),
      .slot_cfg(slot_cfg_q),
      .eoj_push(queue_push),
      .eoj_slot(queue_item.slot),
      .tp_stat_valid(tp_stat_valid),
      .tp_stat_ready(tp_stat_ready),
      .tp_stat(stat),
      .tp_req_valid(tp_req_valid),
      .tp_req_take(tp_req_take),
      .tp_req(tp_req),
      .tp_rsp_valid(tp_rsp_valid),
      .tp_rsp(rsp_q),
      .tp_sum_record(tp_sum_record),
      .tp_sum_value(tp_sum_value),
      .tp_sum_write(tp_sum_write),
      .tp_sum_write_record(tp_sum_write_record),
      .tp_sum_write_value(tp_sum_write_value),
      .tp_busy(tp_busy),
      .tp_own_slot(tp_own_slot),
      .sinr_idft_scal_valid(sinr_idft_scal_valid),
      .idft_sinr_scal_ready(idft_sinr_scal_ready),
      .sinr_idft_scal(sinr_idft_scal)
  );

  // ---------------------------------------------------------------------------------------------------------
  // Report output: beats, then the done item

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sinr_wr_rpt_valid <= 1'b0;
      sinr_wr_rpt <= '0;
    end else if (beat_go) begin
      sinr_wr_rpt_valid <= 1'b1;
      sinr_wr_rpt.done  <= 1'b0;
      sinr_wr_rpt.slot  <= rpt_slot_q;
      sinr_wr_rpt.addr  <= rpt_addr_q;
      sinr_wr_rpt.strb  <= asm_strb_q;
      sinr_wr_rpt.data  <= asm_data_q;
    end else if (done_go) begin
      sinr_wr_rpt_valid <= 1'b1;
      sinr_wr_rpt <= '0;
      sinr_wr_rpt.done <= 1'b1;
      sinr_wr_rpt.slot <= rpt_slot_q;
    end else if (sinr_wr_rpt_ready) begin
      sinr_wr_rpt_valid <= 1'b0;
    end
  end

endmodule
