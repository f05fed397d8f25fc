// Functional cover points of the test plan, sampled from the scoreboard, the memory model and bound samplers

typedef class smo_tb_sb_job;

// Units whose busy state a reset can hit
typedef enum int {
  SMO_TB_UNIT_JOBQ,
  SMO_TB_UNIT_RD_DMA,
  SMO_TB_UNIT_TILE,
  SMO_TB_UNIT_SEQ,
  SMO_TB_UNIT_CMAC,
  SMO_TB_UNIT_LDL,
  SMO_TB_UNIT_SSOR,
  SMO_TB_UNIT_DEMAP,
  SMO_TB_UNIT_SINR,
  SMO_TB_UNIT_WR_DMA,
  SMO_TB_UNIT_PREC
} smo_tb_unit_e;

// Phases of a job a read error can hit
typedef enum int {
  SMO_TB_PHASE_DESC,
  SMO_TB_PHASE_UE,
  SMO_TB_PHASE_GROUP_VALIDATION,
  SMO_TB_PHASE_GROUP_GENERATION,
  SMO_TB_PHASE_NOISE,
  SMO_TB_PHASE_CHANNEL,
  SMO_TB_PHASE_IQ,
  SMO_TB_PHASE_PRECODE_CHANNEL,
  SMO_TB_PHASE_PRECODE_SYMBOLS
} smo_tb_phase_e;

// Faults a TP job can meet
typedef enum int {
  SMO_TB_TP_FAULT_BEFORE_LAST_PRB,
  SMO_TB_TP_FAULT_AFTER_LAST_PRB,
  SMO_TB_TP_FAULT_READ_PASS1,
  SMO_TB_TP_FAULT_READ_PASS2,
  SMO_TB_TP_FAULT_WRITE_PHASE1,
  SMO_TB_TP_FAULT_WRITE_PASS1,
  SMO_TB_TP_FAULT_RESET_PHASE2
} smo_tb_tp_fault_e;

// Bursts that end on a 4 KiB boundary, and 16-beat grid bursts
typedef enum int {
  SMO_TB_CUT_NONE,
  SMO_TB_CUT_READ_CHANNEL_PAGE,
  SMO_TB_CUT_READ_IQ_PAGE,
  SMO_TB_CUT_READ_SYMBOLS_PAGE,
  SMO_TB_CUT_WRITE_LLR_PAGE,
  SMO_TB_CUT_WRITE_GRID_PAGE,
  SMO_TB_CUT_WRITE_GRID_16
} smo_tb_cut_e;

class smo_tb_cover;

  // Job type and solve mode x layer count x modulation mix of the PRBs of a group. The key is
  // {ssor, layer class, mix}: layer classes 1, 2, 3-4, 5-7, 8 and mixes QPSK, 16-, 64-, 256-QAM, mixed.
  covergroup cg_prb_detect with function sample (bit [6:0] key);
    cp_mode_layers_mix: coverpoint key {
      bins exact_l1_qpsk = {0};
      bins exact_l1_qam16 = {1};
      bins exact_l1_qam64 = {2};
      bins exact_l1_qam256 = {3};
      bins exact_l2_qpsk = {8};
      bins exact_l2_qam16 = {9};
      bins exact_l2_qam64 = {10};
      bins exact_l2_qam256 = {11};
      bins exact_l2_mixed = {12};
      bins exact_l3_4_qpsk = {16};
      bins exact_l3_4_qam16 = {17};
      bins exact_l3_4_qam64 = {18};
      bins exact_l3_4_qam256 = {19};
      bins exact_l3_4_mixed = {20};
      bins exact_l5_7_qpsk = {24};
      bins exact_l5_7_qam16 = {25};
      bins exact_l5_7_qam64 = {26};
      bins exact_l5_7_qam256 = {27};
      bins exact_l5_7_mixed = {28};
      bins exact_l8_qpsk = {32};
      bins exact_l8_qam16 = {33};
      bins exact_l8_qam64 = {34};
      bins exact_l8_qam256 = {35};
      bins exact_l8_mixed = {36};
      bins ssor_l1_qpsk = {64};
      bins ssor_l1_qam16 = {65};
      bins ssor_l1_qam64 = {66};
      bins ssor_l1_qam256 = {67};
      bins ssor_l2_qpsk = {72};
      bins ssor_l2_qam16 = {73};
      bins ssor_l2_qam64 = {74};
      bins ssor_l2_qam256 = {75};
      bins ssor_l2_mixed = {76};
      bins ssor_l3_4_qpsk = {80};
      bins ssor_l3_4_qam16 = {81};
      bins ssor_l3_4_qam64 = {82};
      bins ssor_l3_4_qam256 = {83};
      bins ssor_l3_4_mixed = {84};
      bins ssor_l5_7_qpsk = {88};
      bins ssor_l5_7_qam16 = {89};
      bins ssor_l5_7_qam64 = {90};
      bins ssor_l5_7_qam256 = {91};
      bins ssor_l5_7_mixed = {92};
      bins ssor_l8_qpsk = {96};
      bins ssor_l8_qam16 = {97};
      bins ssor_l8_qam64 = {98};
      bins ssor_l8_qam256 = {99};
      bins ssor_l8_mixed = {100};
    }
  endgroup

  // A precoding job ignores the modulation, so only its layer class counts
  covergroup cg_prb_precode with function sample (int layer_class);
    cp_layers: coverpoint layer_class {
      bins l1 = {0}; bins l2 = {1}; bins l3_4 = {2}; bins l5_7 = {3}; bins l8 = {4};
    }
  endgroup

  // SSOR sweeps x omega (value / 128)
  covergroup cg_ssor with function sample (int sweeps, int omega);
    cp_sweeps: coverpoint sweeps {bins s1 = {1}; bins s2 = {2}; bins s3 = {3}; bins s4 = {4};}
    cp_omega: coverpoint omega {
      bins below_half = {[1 : 63]};
      bins half_to_one = {[64 : 127]};
      bins one = {128};
      bins one_to_1_5 = {[129 : 192]};
      bins above_1_5 = {[193 : 255]};
    }
    x_sweeps_omega: cross cp_sweeps, cp_omega;
  endgroup

  // Mode of a job after a job of the given mode that still held the other slot (0 exact, 1 SSOR, 2 precoding)
  covergroup cg_mode_change with function sample (int key);
    cp_change: coverpoint key {
      bins exact_to_exact = {0};
      bins exact_to_ssor = {1};
      bins exact_to_precode = {2};
      bins ssor_to_exact = {4};
      bins ssor_to_ssor = {5};
      bins ssor_to_precode = {6};
      bins precode_to_exact = {8};
      bins precode_to_ssor = {9};
      bins precode_to_precode = {10};
    }
  endgroup

  // Completion status x detail of rejected jobs
  // The key is 32 x status + detail
  covergroup cg_desc_rule with function sample (int key);
    cp_rule: coverpoint key {
      bins rule_01 = {33};
      bins rule_02 = {34};
      bins rule_03 = {35};
      bins rule_04 = {36};
      bins rule_05 = {37};
      bins rule_06 = {38};
      bins rule_07 = {39};
      bins rule_08 = {40};
      bins rule_09 = {41};
      bins rule_10 = {42};
      bins rule_11 = {43};
      bins rule_12 = {44};
      bins rule_13 = {45};
      bins rule_14 = {46};
      bins rule_15 = {47};
      bins rule_16 = {48};
      bins rule_17 = {49};
      bins rule_18 = {50};
      bins rule_19 = {51};
      bins rule_20 = {52};
      bins rule_21 = {53};
      bins rule_22 = {54};
      bins rule_23 = {55};
      bins rule_24 = {56};
      bins rule_25 = {57};
      bins unsupported_precode = {161};
    }
  endgroup

  covergroup cg_read_error with function sample (int phase);
    cp_phase: coverpoint phase {
      bins descriptor = {SMO_TB_PHASE_DESC};
      bins ue_table = {SMO_TB_PHASE_UE};
      bins group_validation = {SMO_TB_PHASE_GROUP_VALIDATION};
      bins group_generation = {SMO_TB_PHASE_GROUP_GENERATION};
      bins noise = {SMO_TB_PHASE_NOISE};
      bins channel = {SMO_TB_PHASE_CHANNEL};
      bins iq = {SMO_TB_PHASE_IQ};
      bins precode_channel = {SMO_TB_PHASE_PRECODE_CHANNEL};
      bins precode_symbols = {SMO_TB_PHASE_PRECODE_SYMBOLS};
    }
  endgroup

  covergroup cg_write_error with function sample (int region);
    cp_region: coverpoint region {
      bins llr = {SMO_TB_REGION_LLR};
      bins report = {SMO_TB_REGION_REPORT};
      bins grid = {SMO_TB_REGION_GRID};
      bins completion = {SMO_TB_REGION_CPL};
    }
  endgroup

  // Completion entry that fills or wraps the ring, for a job rung before the job ahead of it completed
  covergroup cg_cpl_ring with function sample (bit full, bit wrap, bit back_to_back);
    cp_full: coverpoint full {bins full = {1};}
    cp_wrap: coverpoint wrap {bins wrap = {1};}
    cp_doorbell: coverpoint back_to_back {bins alone = {0}; bins back_to_back = {1};}
    x_full_doorbell: cross cp_full, cp_doorbell;
    x_wrap_doorbell: cross cp_wrap, cp_doorbell;
  endgroup

  covergroup cg_burst_cut with function sample (int cut);
    cp_cut: coverpoint cut {
      bins read_channel_page_end = {SMO_TB_CUT_READ_CHANNEL_PAGE};
      bins read_iq_page_end = {SMO_TB_CUT_READ_IQ_PAGE};
      bins read_symbols_page_end = {SMO_TB_CUT_READ_SYMBOLS_PAGE};
      bins write_llr_page_end = {SMO_TB_CUT_WRITE_LLR_PAGE};
      bins write_grid_page_end = {SMO_TB_CUT_WRITE_GRID_PAGE};
      bins write_grid_16_beats = {SMO_TB_CUT_WRITE_GRID_16};
    }
  endgroup

  // Per-layer statistics into smo_sinr
  covergroup cg_layer_stat with function sample (bit ssor, bit erased);
    cp_mode: coverpoint ssor {bins exact = {0}; bins ssor = {1};}
    cp_erased: coverpoint erased {bins kept = {0}; bins erased = {1};}
    x_mode_erased: cross cp_mode, cp_erased;
  endgroup

  // Pivot floor, unreliable pivots and the gain cap inside smo_ldl
  covergroup cg_ldl_limits with function sample (int event_id);
    cp_event: coverpoint event_id {
      bins pivot_floor_detect = {0};
      bins pivot_floor_precode = {1};
      bins pivot_unreliable = {2};
      bins gain_cap = {3};
    }
  endgroup

  // An LLR at +-127 per modulation, at the demapper's output
  covergroup cg_llr_saturation with function sample (int modulation);
    cp_modulation: coverpoint modulation {
      bins qpsk = {SMO_MOD_QPSK};
      bins qam16 = {SMO_MOD_16QAM};
      bins qam64 = {SMO_MOD_64QAM};
      bins qam256 = {SMO_MOD_256QAM};
    }
  endgroup

  // Reorder-buffer beats held or reserved, and read IDs in use, every cycle
  covergroup cg_read_buffer with function sample (int beats, int ids);
    cp_beats: coverpoint beats {
      bins empty = {0};
      bins quarter = {[1 : 79]};
      bins half = {[80 : 159]};
      bins three_quarters = {[160 : 239]};
      bins almost_full = {[240 : 319]};
      bins full = {320};
    }
    cp_ids: coverpoint ids {
      bins none = {0}; bins some = {[1 : 15]}; bins many = {[16 : 31]}; bins all_32 = {32};
    }
  endgroup

  // Writes outstanding against the limit of 128, and the precoding credits of smo_seq
  covergroup cg_write_credit with function sample (int outstanding);
    cp_outstanding: coverpoint outstanding {
      bins none = {0}; bins some = {[1 : 63]}; bins many = {[64 : 127]}; bins limit = {128};
    }
  endgroup

  covergroup cg_precode_credit with function sample (int credits);
    cp_credits: coverpoint credits {bins exhausted = {0}; bins some = {[1 : 95]}; bins all = {96};}
  endgroup

  covergroup cg_reset_busy with function sample (int unit);
    cp_unit: coverpoint unit {
      bins jobq = {SMO_TB_UNIT_JOBQ};
      bins rd_dma = {SMO_TB_UNIT_RD_DMA};
      bins tile = {SMO_TB_UNIT_TILE};
      bins seq = {SMO_TB_UNIT_SEQ};
      bins cmac = {SMO_TB_UNIT_CMAC};
      bins ldl = {SMO_TB_UNIT_LDL};
      bins ssor = {SMO_TB_UNIT_SSOR};
      bins demap = {SMO_TB_UNIT_DEMAP};
      bins sinr = {SMO_TB_UNIT_SINR};
      bins wr_dma = {SMO_TB_UNIT_WR_DMA};
      bins prec = {SMO_TB_UNIT_PREC};
    }
  endgroup

  // First register access after a reset: read or write, in the first cycle or later
  covergroup cg_first_access with function sample (int key);
    cp_access: coverpoint key {
      bins read_first_cycle = {1};
      bins read_later = {0};
      bins write_first_cycle = {3};
      bins write_later = {2};
    }
  endgroup

  // TP UE of a job that completed OK: size in PRBs, modulation (1 is pi/2-BPSK), solve mode and erased PRBs
  covergroup cg_tp_ue with function sample (int prbs, int qm, bit ssor, int erased);
    cp_prbs: coverpoint prbs {
      bins n001 = {1};
      bins n002 = {2};
      bins n003 = {3};
      bins n005 = {5};
      bins n025 = {25};
      bins n027 = {27};
      bins n064 = {64};
      bins n075 = {75};
      bins n128 = {128};
      bins n243 = {243};
      bins n270 = {270};
      bins other = {
        4, 6, 8, 9, 10, 12, 15, 16, 18, 20, 24, 30, 32, 36, 40, 45, 48, 50, 54, 60, 72, 80, 81, 90, 96, 100,
        108, 120, 125, 135, 144, 150, 160, 162, 180, 192, 200, 216, 225, 240, 250, 256
      };
    }
    cp_modulation: coverpoint qm {
      bins pi2_bpsk = {1}; bins qpsk = {2}; bins qam16 = {4}; bins qam64 = {6}; bins qam256 = {8};
    }
    cp_mode: coverpoint ssor {bins exact = {0}; bins ssor = {1};}
    cp_erased: coverpoint erased {bins none = {0}; bins some = {1}; bins all = {2};}
  endgroup

  // TP UEs of a job that completed OK, and whether CP-OFDM UEs ran beside them
  covergroup cg_tp_job with function sample (int tp_ues, bit beside);
    cp_tp_ues: coverpoint tp_ues {bins one = {1}; bins two_or_more = {[2 : SMO_MAX_UES]};}
    cp_neighbours: coverpoint beside {bins tp_only = {0}; bins beside_cp_ofdm = {1};}
  endgroup

  covergroup cg_tp_fault with function sample (int fault);
    cp_fault: coverpoint fault {
      bins read_before_last_tp_prb = {SMO_TB_TP_FAULT_BEFORE_LAST_PRB};
      bins read_after_last_tp_prb = {SMO_TB_TP_FAULT_AFTER_LAST_PRB};
      bins scratch_read_pass1 = {SMO_TB_TP_FAULT_READ_PASS1};
      bins scratch_read_pass2 = {SMO_TB_TP_FAULT_READ_PASS2};
      bins scratch_write_phase1 = {SMO_TB_TP_FAULT_WRITE_PHASE1};
      bins scratch_write_pass1 = {SMO_TB_TP_FAULT_WRITE_PASS1};
      bins reset_in_phase2 = {SMO_TB_TP_FAULT_RESET_PHASE2};
    }
  endgroup

  function new();
    cg_prb_detect = new();
    cg_prb_precode = new();
    cg_ssor = new();
    cg_mode_change = new();
    cg_desc_rule = new();
    cg_read_error = new();
    cg_write_error = new();
    cg_cpl_ring = new();
    cg_burst_cut = new();
    cg_layer_stat = new();
    cg_ldl_limits = new();
    cg_llr_saturation = new();
    cg_read_buffer = new();
    cg_write_credit = new();
    cg_precode_credit = new();
    cg_reset_busy = new();
    cg_first_access = new();
    cg_tp_ue = new();
    cg_tp_job = new();
    cg_tp_fault = new();
  endfunction

  function int layer_class(int layers);
    if (layers <= 2) return layers - 1;
    if (layers <= 4) return 2;
    if (layers <= 7) return 3;
    return 4;
  endfunction

  // 0 exact, 1 SSOR, 2 precoding
  function int job_mode(smo_tb_job plan);
    if (plan.is_precode()) return 2;
    return plan.is_ssor() ? 1 : 0;
  endfunction

  // PRBs of every group of a job that ran them
  function void sample_groups(smo_tb_job plan);
    foreach (plan.groups[g]) begin
      int layers = 0;
      int first_qm = -1;
      bit mixed = 0;
      int mix;
      for (int i = 0; i < plan.groups[g].n_ue && i < SMO_GROUP_UES; i++) begin
        smo_tb_ue ue = plan.ues[plan.groups[g].ue[i]];
        for (int v = 0; v < ue.n_layers; v++) begin
          if (first_qm < 0) first_qm = ue.qm[v];
          else if (ue.qm[v] != first_qm) mixed = 1;
        end
        layers += ue.n_layers;
      end
      if (layers < 1 || layers > SMO_LAYERS) continue;
      if (plan.is_precode()) begin
        cg_prb_precode.sample(layer_class(layers));
        continue;
      end
      mix = mixed ? 4 : first_qm / 2 - 1;
      cg_prb_detect.sample({plan.is_ssor(), 3'(layer_class(layers)), 3'(mix)});
    end
  endfunction

  // A completion entry as the scoreboard checked it; previous is the job before it, if any
  function void completed(smo_tb_sb_job job, smo_tb_sb_job previous, int status, int detail,
                          bit full, bit wrap);
    bit back_to_back = previous != null && job.doorbell_cycle <= previous.entry_cycle;
    if (status inside {SMO_ST_DESC_ERROR, SMO_ST_UNSUPPORTED})
      cg_desc_rule.sample(32 * status + detail);
    if (status inside {SMO_ST_OK, SMO_ST_WRITE_ERROR}) sample_groups(job.plan);
    if (status == SMO_ST_OK && !job.plan.is_precode() && job.plan.is_ssor())
      cg_ssor.sample(int'(job.plan.mode[6:4]), int'(job.plan.omega));
    if (status == SMO_ST_OK && job.plan.is_tp_job()) sample_tp(job);
    cg_cpl_ring.sample(full, wrap, back_to_back);

    // Both slots held: the later job's descriptor was read before the earlier job's completion entry
    if (previous != null && status == SMO_ST_OK && int'(previous.entry[7:0]) == SMO_ST_OK &&
        job.desc_read_cycle != 0 && job.desc_read_cycle < previous.entry_cycle)
      cg_mode_change.sample(4 * job_mode(previous.plan) + job_mode(job.plan));
  endfunction

  // Report index of each UE's first layer
  function int record_of(smo_tb_job plan, int u);
    int index = 0;
    for (int i = 0; i < u; i++) index += plan.ues[i].n_layers;
    return index;
  endfunction

  // PRB count and erased class (0 none, 1 some, 2 all) of a TP UE, from the SINR stats the scoreboard saw
  function void tp_prbs(smo_tb_sb_job job, int u, output int prbs, output int erased);
    int record = record_of(job.plan, u);
    int seen = 0;
    int lost = 0;
    prbs = 0;
    foreach (job.plan.groups[g])
    for (int i = 0; i < job.plan.groups[g].n_ue; i++)
    if (job.plan.groups[g].ue[i] == u) prbs += job.plan.groups[g].prb_count;
    foreach (job.stat_seen[key]) begin
      int g = job.prb_group[key / 8];
      int slot = 8 * g + key % 8;
      if (slot >= job.group_report.size() || job.group_report[slot] != record) continue;
      seen++;
      lost += int'(job.stat_erased[key]);
    end
    erased = (lost == 0) ? 0 : (lost == seen ? 2 : 1);
  endfunction

  function void sample_tp(smo_tb_sb_job job);
    int tp_ues = 0;
    bit beside = 0;
    foreach (job.plan.ues[u]) begin
      int prbs;
      int erased;
      if (!job.plan.is_tp_ue(u)) begin
        beside = 1;
        continue;
      end
      tp_ues++;
      tp_prbs(job, u, prbs, erased);
      cg_tp_ue.sample(prbs, job.plan.ues[u].qm[0], job.plan.is_ssor(), erased);
    end
    cg_tp_job.sample(tp_ues, beside);
  endfunction

  // Work-order position of the last PRB of any TP UE of the job
  function int last_tp_seq(smo_tb_sb_job job);
    int last = -1;
    foreach (job.plan.groups[g]) begin
      bit tp = 0;
      int prb = job.plan.groups[g].first_prb + job.plan.groups[g].prb_count - 1;
      for (int i = 0; i < job.plan.groups[g].n_ue; i++) tp |= job.plan.is_tp_ue(job.plan.groups[g].ue[i]);
      if (tp && job.prb_seq.exists(prb) && job.prb_seq[prb] > last) last = job.prb_seq[prb];
    end
    return last;
  endfunction

  // A failed read burst of a TP job. A channel or IQ burst counts as before the TP UE's last PRB when the PRB
  // it starts at comes no later in the work order.
  function void tp_read_error(smo_tb_sb_job job, smo_tb_region_e kind, longint unsigned addr);
    longint unsigned offset;
    int prb;
    case (kind)
      SMO_TB_REGION_SCRATCH:
      cg_tp_fault.sample(job.scratch_second_half(addr) ? SMO_TB_TP_FAULT_READ_PASS2 :
                                                         SMO_TB_TP_FAULT_READ_PASS1);
      SMO_TB_REGION_CHAN, SMO_TB_REGION_IQ: begin
        offset = addr - job.plan.base(kind == SMO_TB_REGION_CHAN ? job.plan.chan_base : job.plan.iq_base);
        prb = (kind == SMO_TB_REGION_CHAN) ? int'(offset / SMO_CHAN_PRB_BYTES) :
            int'((offset % (64'(job.plan.iq_stride) & ~64'h3F)) / SMO_IQ_TILE_BYTES);
        if (!job.prb_seq.exists(prb)) return;
        cg_tp_fault.sample(job.prb_seq[prb] <= last_tp_seq(job) ? SMO_TB_TP_FAULT_BEFORE_LAST_PRB :
                                                                  SMO_TB_TP_FAULT_AFTER_LAST_PRB);
      end
      default: ;
    endcase
  endfunction

  function void tp_write_error(smo_tb_sb_job job, longint unsigned addr);
    cg_tp_fault.sample(job.scratch_second_half(addr) ? SMO_TB_TP_FAULT_WRITE_PASS1 :
                                                       SMO_TB_TP_FAULT_WRITE_PHASE1);
  endfunction

  // A reset while a TP job that has read scratch is still without its completion entry
  function void tp_reset(smo_tb_sb_job job);
    if (job.tp_job() && job.scratch_reads > 0 && !job.entry_seen)
      cg_tp_fault.sample(SMO_TB_TP_FAULT_RESET_PHASE2);
  endfunction

  // Read burst of a job: errors by phase, bursts that end on a page boundary
  function void read_burst(smo_tb_region_e kind, bit precode, bit group_validation,
                           longint unsigned addr, int len, bit err);
    bit page_end = ((addr + 64 * (64'(len) + 1)) & 64'hFFF) == 0;
    if (err) begin
      case (kind)
        SMO_TB_REGION_DESC: cg_read_error.sample(SMO_TB_PHASE_DESC);
        SMO_TB_REGION_UE: cg_read_error.sample(SMO_TB_PHASE_UE);
        SMO_TB_REGION_GROUP:
        cg_read_error.sample(
            group_validation ? SMO_TB_PHASE_GROUP_VALIDATION : SMO_TB_PHASE_GROUP_GENERATION);
        SMO_TB_REGION_NOISE: cg_read_error.sample(SMO_TB_PHASE_NOISE);
        SMO_TB_REGION_CHAN:
        cg_read_error.sample(precode ? SMO_TB_PHASE_PRECODE_CHANNEL : SMO_TB_PHASE_CHANNEL);
        SMO_TB_REGION_IQ:
        cg_read_error.sample(precode ? SMO_TB_PHASE_PRECODE_SYMBOLS : SMO_TB_PHASE_IQ);
        default: ;
      endcase
    end
    if (!page_end) return;
    if (kind == SMO_TB_REGION_CHAN) cg_burst_cut.sample(SMO_TB_CUT_READ_CHANNEL_PAGE);
    if (kind == SMO_TB_REGION_IQ)
      cg_burst_cut.sample(precode ? SMO_TB_CUT_READ_SYMBOLS_PAGE : SMO_TB_CUT_READ_IQ_PAGE);
  endfunction

  function void write_burst(smo_tb_region_e kind, longint unsigned addr, int len, bit err);
    bit page_end = ((addr + 64 * (64'(len) + 1)) & 64'hFFF) == 0;
    if (err) cg_write_error.sample(kind);
    if (kind == SMO_TB_REGION_LLR && page_end) cg_burst_cut.sample(SMO_TB_CUT_WRITE_LLR_PAGE);
    if (kind == SMO_TB_REGION_GRID && page_end) cg_burst_cut.sample(SMO_TB_CUT_WRITE_GRID_PAGE);
    if (kind == SMO_TB_REGION_GRID && len == SMO_GRID_BURST_BEATS - 1)
      cg_burst_cut.sample(SMO_TB_CUT_WRITE_GRID_16);
  endfunction

  function void layer_stat(bit ssor, bit erased);
    cg_layer_stat.sample(ssor, erased);
  endfunction

  function void ldl_limit(int event_id);
    cg_ldl_limits.sample(event_id);
  endfunction

  function void llr_saturated(int modulation);
    cg_llr_saturation.sample(modulation);
  endfunction

  function void read_buffer(int beats, int ids);
    cg_read_buffer.sample(beats, ids);
  endfunction

  function void write_credit(int outstanding);
    cg_write_credit.sample(outstanding);
  endfunction

  function void precode_credit(int credits);
    cg_precode_credit.sample(credits);
  endfunction

  function void reset_busy(smo_tb_unit_e unit);
    cg_reset_busy.sample(unit);
  endfunction

  function void first_access(bit write, bit first_cycle);
    cg_first_access.sample(2 * int'(write) + int'(first_cycle));
  endfunction
endclass

smo_tb_cover smo_tb_cover_handle;

function automatic smo_tb_cover smo_tb_cov();
  if (smo_tb_cover_handle == null) smo_tb_cover_handle = new();
  return smo_tb_cover_handle;
endfunction
