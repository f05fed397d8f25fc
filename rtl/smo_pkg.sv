// Shared widths, memory formats and inter-unit stream types
package smo_pkg;

  // Block dimensions
  localparam int unsigned SMO_PORTS = 32;
  localparam int unsigned SMO_LAYERS = 8;
  localparam int unsigned SMO_RE_PER_PRB = 12;
  localparam int unsigned SMO_MAX_PRB = 273;
  localparam int unsigned SMO_SYMBOLS = 14;
  localparam int unsigned SMO_MAX_GROUPS = 64;
  localparam int unsigned SMO_MAX_UES = 32;
  localparam int unsigned SMO_MAX_UE_LAYERS = 64;
  localparam int unsigned SMO_GROUP_UES = 8;
  localparam int unsigned SMO_SLOTS = 2;
  localparam int unsigned SMO_GRAM_ENTRIES = 36;

  localparam int unsigned SMO_PORT_W = $clog2(SMO_PORTS);
  localparam int unsigned SMO_LAYER_W = $clog2(SMO_LAYERS);
  localparam int unsigned SMO_LAYER_CNT_W = SMO_LAYER_W + 1;
  localparam int unsigned SMO_PRB_W = 9;
  localparam int unsigned SMO_SYM_W = 4;
  localparam int unsigned SMO_RE_W = 4;
  localparam int unsigned SMO_REPORT_W = $clog2(SMO_MAX_UE_LAYERS);
  localparam int unsigned SMO_UE_W = $clog2(SMO_MAX_UES);
  localparam int unsigned SMO_GROUP_W = $clog2(SMO_MAX_GROUPS);

  // AXI4 manager and AXI4-Lite subordinate
  localparam int unsigned SMO_AXI_ADDR_W = 48;
  localparam int unsigned SMO_AXI_DATA_W = 512;
  localparam int unsigned SMO_AXI_STRB_W = SMO_AXI_DATA_W / 8;
  localparam int unsigned SMO_AXI_ID_W = 5;
  localparam int unsigned SMO_AXI_LEN_W = 8;
  localparam int unsigned SMO_AXI_READ_IDS = 32;
  localparam int unsigned SMO_AXI_MAX_WRITES = 128;
  localparam int unsigned SMO_AXIL_ADDR_W = 12;
  localparam int unsigned SMO_AXIL_DATA_W = 32;
  localparam int unsigned SMO_BEAT_BYTES = SMO_AXI_DATA_W / 8;
  localparam logic [2:0] SMO_AXI_SIZE_BEAT = 3'd6;
  localparam logic [1:0] SMO_AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] SMO_AXI_CACHE = 4'b0011;
  localparam logic [1:0] SMO_AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] SMO_AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] SMO_AXI_RESP_DECERR = 2'b11;

  // Rings
  localparam int unsigned SMO_RING_LOG2_MAX = 12;

  // Read reorder buffer
  localparam int unsigned SMO_ROB_BEATS = 320;

  // Memory object sizes in bytes
  localparam int unsigned SMO_DESC_BYTES = 64;
  localparam int unsigned SMO_CPL_BYTES = 64;
  localparam int unsigned SMO_GROUP_BYTES = 16;
  localparam int unsigned SMO_UE_BYTES = 16;
  localparam int unsigned SMO_REPORT_BYTES = 16;
  localparam int unsigned SMO_NOISE_BYTES = 128;
  localparam int unsigned SMO_CHAN_COL_BYTES = 128;
  localparam int unsigned SMO_CHAN_PRB_BYTES = 1024;
  localparam int unsigned SMO_IQ_RE_BYTES = 128;
  localparam int unsigned SMO_IQ_TILE_BYTES = 1536;
  localparam int unsigned SMO_IQ_TILE_BEATS = SMO_IQ_TILE_BYTES / SMO_BEAT_BYTES;
  localparam int unsigned SMO_CHAN_COL_BEATS = SMO_CHAN_COL_BYTES / SMO_BEAT_BYTES;

  // Arithmetic word widths
  localparam int unsigned SMO_IQ_W = 16;
  localparam int unsigned SMO_ACC_W = 40;
  localparam int unsigned SMO_EXP_W = 4;
  localparam int unsigned SMO_MEXP_W = 8;
  localparam int unsigned SMO_X_W = 18;
  localparam int unsigned SMO_BETA_W = 18;
  localparam int unsigned SMO_LLR_W = 8;
  localparam int unsigned SMO_WHITE_W = 16;
  localparam int unsigned SMO_FP_W = 32;
  localparam int unsigned SMO_VAR_W = 32;
  localparam int unsigned SMO_EVM_Q_W = 6;
  localparam int unsigned SMO_EVM_SQ_W = 13;
  localparam int unsigned SMO_SAMPLES_PER_WORD = 8;
  localparam int unsigned SMO_WORDS_PER_RE = SMO_PORTS / SMO_SAMPLES_PER_WORD;

  // Precoding: layer-symbol tiles, grid runs, norms and normalization factors
  localparam int unsigned SMO_LSYM_RE_BYTES = 32;
  localparam int unsigned SMO_LSYM_TILE_BYTES = SMO_LSYM_RE_BYTES * SMO_RE_PER_PRB;
  localparam int unsigned SMO_LSYM_TILE_BEATS = SMO_LSYM_TILE_BYTES / SMO_BEAT_BYTES;
  localparam int unsigned SMO_GRID_RUN_BYTES = SMO_IQ_TILE_BYTES;
  localparam int unsigned SMO_GRID_RUN_BEATS = SMO_GRID_RUN_BYTES / SMO_BEAT_BYTES;
  localparam int unsigned SMO_GRID_BURST_BEATS = 16;
  localparam int unsigned SMO_GRID_STRIDE_W = 16;
  localparam int unsigned SMO_OUT_SHIFT_W = 4;
  localparam int unsigned SMO_NORM_W = 37;
  localparam int unsigned SMO_PREC_Q_W = 15;
  localparam int unsigned SMO_PREC_T_W = 5;
  localparam int unsigned SMO_PREC_CREDITS = 96;

  typedef logic [SMO_AXI_ADDR_W-1:0] smo_addr_t;
  typedef logic [SMO_AXI_DATA_W-1:0] smo_beat_t;
  typedef logic [SMO_AXI_STRB_W-1:0] smo_strb_t;
  typedef logic [SMO_FP_W-1:0] smo_fp32_t;
  typedef logic [$clog2(SMO_SLOTS)-1:0] smo_slot_t;

  // Complex samples and accumulators (real part in the low half)
  typedef struct packed {
    logic signed [SMO_IQ_W-1:0] im;
    logic signed [SMO_IQ_W-1:0] re;
  } smo_cint16_t;

  typedef struct packed {
    logic signed [SMO_ACC_W-1:0] im;
    logic signed [SMO_ACC_W-1:0] re;
  } smo_cacc_t;

  typedef smo_cint16_t [SMO_SAMPLES_PER_WORD-1:0] smo_word8_t;

  // Transform precoding: factors of M are at most 64, x0 at most 19897
  localparam int unsigned SMO_TP_FACTOR_W = 7;
  localparam int unsigned SMO_TP_SIZE_IDX_W = 6;
  localparam int unsigned SMO_TP_X0_W = 15;
  localparam int unsigned SMO_TP_EL_W = 6;
  localparam int unsigned SMO_TP_ACK_W = 20;

  // Modulation, job type and status codes
  typedef enum logic [1:0] {
    SMO_MOD_QPSK   = 2'd0,
    SMO_MOD_16QAM  = 2'd1,
    SMO_MOD_64QAM  = 2'd2,
    SMO_MOD_256QAM = 2'd3
  } smo_mod_e;

  typedef enum logic [1:0] {
    SMO_JOB_DETECT  = 2'd0,
    SMO_JOB_PRECODE = 2'd1,
    SMO_JOB_TP      = 2'd2
  } smo_job_type_e;

  typedef enum logic [7:0] {
    SMO_ST_OK          = 8'd0,
    SMO_ST_DESC_ERROR  = 8'd1,
    SMO_ST_FETCH_ERROR = 8'd2,
    SMO_ST_READ_ERROR  = 8'd3,
    SMO_ST_WRITE_ERROR = 8'd4,
    SMO_ST_UNSUPPORTED = 8'd5
  } smo_status_e;

  // Descriptor error detail: the rule that failed
  typedef enum logic [7:0] {
    SMO_RULE_NONE           = 8'd0,
    SMO_RULE_GROUP_COUNT    = 8'd1,
    SMO_RULE_UE_COUNT       = 8'd2,
    SMO_RULE_GROUP_NO_PRB   = 8'd3,
    SMO_RULE_GROUP_UE_COUNT = 8'd4,
    SMO_RULE_GROUP_ORDER    = 8'd5,
    SMO_RULE_PRB_RANGE      = 8'd6,
    SMO_RULE_UE_INDEX       = 8'd7,
    SMO_RULE_UE_REPEATED    = 8'd8,
    SMO_RULE_GROUP_LAYERS   = 8'd9,
    SMO_RULE_UE_LAYERS      = 8'd10,
    SMO_RULE_MODULATION     = 8'd11,
    SMO_RULE_UE_PRB_TOTAL   = 8'd12,
    SMO_RULE_TOTAL_LAYERS   = 8'd13,
    SMO_RULE_OMEGA          = 8'd14,
    SMO_RULE_SWEEPS         = 8'd15,
    SMO_RULE_NO_SYMBOL      = 8'd16,
    SMO_RULE_JOB_TYPE       = 8'd17,
    SMO_RULE_ALPHA          = 8'd18,
    SMO_RULE_PRECODE_SSOR   = 8'd19,
    SMO_RULE_GRID_STRIDE    = 8'd20,
    SMO_RULE_TP_LAYERS      = 8'd21,
    SMO_RULE_BPSK_NOT_TP    = 8'd22,
    SMO_RULE_TP_SIZE        = 8'd23,
    SMO_RULE_TP_SCRATCH     = 8'd24,
    SMO_RULE_TP_RUN         = 8'd25
  } smo_rule_e;

  // Unsupported-job detail
  localparam logic [7:0] SMO_UNSUP_PRECODE = 8'd1;
  localparam logic [7:0] SMO_UNSUP_SSOR = 8'd2;

  // Memory formats (field order is MSB first, so the last field is byte 0)
  typedef struct packed {
    logic       reserved7;
    logic [2:0] sweeps;
    logic       reserved3;
    logic       ssor;
    logic [1:0] job_type;
  } smo_desc_mode_t;

  typedef struct packed {
    logic [15:0]    llr_scale;
    logic [7:0]     omega;
    smo_desc_mode_t mode;
    logic [7:0]     n_ues;
    logic [7:0]     n_groups;
    logic [15:0]    symbol_mask;
    logic [31:0]    port_mask;
    logic [31:0]    iq_stride;
    logic [63:0]    report_base;
    logic [63:0]    ue_base;
    logic [63:0]    group_base;
    logic [63:0]    noise_base;
    logic [63:0]    chan_base;
    logic [63:0]    iq_base;
  } smo_desc_t;

  typedef struct packed {
    logic [SMO_GROUP_UES-1:0][7:0] ue;
    logic [23:0]                   reserved;
    logic [7:0]                    n_ue;
    logic [15:0]                   prb_count;
    logic [15:0]                   first_prb;
  } smo_group_t;

  typedef struct packed {
    logic [SMO_LAYERS-1:0][3:0] qm;
    logic [7:0]                 tp;
    logic [7:0]                 n_layers;
    logic [15:0]                prb_total;
    logic [63:0]                llr_base;
  } smo_ue_t;

  // Scratch entry of a TP job, entry n_ues of the UE table
  typedef struct packed {
    logic [31:0] reserved;
    logic [31:0] size;
    logic [63:0] base;
  } smo_scratch_t;

  typedef struct packed {
    logic [31:0] prb_count;
    logic [31:0] re_count;
    smo_fp32_t   mse;
    smo_fp32_t   sinr;
  } smo_report_t;

  typedef struct packed {
    logic [383:0] reserved;
    logic [31:0]  report_count;
    logic [31:0]  llr_bytes;
    logic [31:0]  cycles;
    logic [15:0]  desc_index;
    logic [7:0]   detail;
    smo_status_e  status;
  } smo_cpl_t;

  localparam int unsigned SMO_DESC_INDEX_W = SMO_RING_LOG2_MAX + 1;

  // Read kinds carried with every read request and beat
  typedef enum logic [2:0] {
    SMO_RD_DESC      = 3'd0,
    SMO_RD_UE        = 3'd1,
    SMO_RD_GROUP_VAL = 3'd2,
    SMO_RD_NOISE     = 3'd3,
    SMO_RD_GROUP_GEN = 3'd4,
    SMO_RD_CHAN      = 3'd5,
    SMO_RD_IQ        = 3'd6,
    SMO_RD_EOJ       = 3'd7
  } smo_rd_kind_e;

  // smo_jobq -> smo_rd_dma: control read (descriptor, tables, noise)
  typedef struct packed {
    smo_slot_t    slot;
    smo_rd_kind_e kind;
    smo_addr_t    addr;
    logic [4:0]   beats_m1;
  } smo_rd_ctl_req_t;

  // smo_rd_dma -> smo_jobq: control read data, in request order
  typedef struct packed {
    smo_slot_t    slot;
    smo_rd_kind_e kind;
    logic         err;
    logic         last;
    smo_beat_t    data;
  } smo_rd_ctl_beat_t;

  // Per-layer context of one PRB (layer order of the group)
  typedef struct packed {
    logic                    tp;
    logic [2:0]              ue_slot;
    smo_mod_e                mod;
    logic [SMO_REPORT_W-1:0] report_idx;
  } smo_layer_ctx_t;

  // Place of a TP UE's PRB in its scratch layout: k = k1 + M1 k2 of the PRB's first subcarrier
  typedef struct packed {
    logic                       tp;
    logic [SMO_TP_FACTOR_W-2:0] k1;
    logic [SMO_TP_FACTOR_W-2:0] k2;
    logic [SMO_TP_FACTOR_W-1:0] m1;
    logic [SMO_TP_FACTOR_W-1:0] m2;
  } smo_tp_ctx_t;

  // Per-UE LLR run context of one PRB (UE order of the group). For a TP UE run_addr is the start of
  // its scratch area and sym_stride the area's bytes per data symbol (H).
  typedef struct packed {
    logic        valid;
    smo_addr_t   run_addr;
    logic [17:0] sym_stride;
    logic [6:0]  bytes_per_re;
    smo_tp_ctx_t tp;
  } smo_ue_ctx_t;

  // PRB command, also the end-of-job marker when eoj is set
  typedef struct packed {
    logic                            eoj;
    smo_status_e                     eoj_status;
    smo_slot_t                       slot;
    logic                            ssor;
    logic                            precode;
    logic                            phase2;
    logic                            job_first;
    logic                            job_last;
    logic [SMO_PRB_W-1:0]            prb;
    logic [SMO_LAYER_CNT_W-1:0]      n_layers;
    logic [SMO_PORTS-1:0]            port_mask;
    logic [SMO_SYMBOLS-1:0]          symbol_mask;
    smo_addr_t                       chan_addr;
    smo_addr_t                       iq_addr;
    logic [31:0]                     iq_stride;
    smo_layer_ctx_t [SMO_LAYERS-1:0] layer;
    smo_ue_ctx_t [SMO_GROUP_UES-1:0] ue;
  } smo_prb_cmd_t;

  // smo_jobq -> smo_ldl: per-job configuration, sent before the job's first PRB command
  typedef struct packed {
    smo_slot_t                           slot;
    logic [1:0]                          job_type;
    logic                                ssor;
    logic [2:0]                          sweeps;
    logic [7:0]                          omega;
    logic [15:0]                         llr_scale;
    smo_fp32_t                           alpha;
    logic [SMO_OUT_SHIFT_W-1:0]          out_shift;
    smo_addr_t                           grid_base;
    logic [SMO_GRID_STRIDE_W-1:0]        grid_stride;
    logic [SMO_PORTS-1:0]                port_mask;
    logic [SMO_PORTS-1:0][SMO_VAR_W-1:0] noise_var;
  } smo_job_cfg_t;

  // smo_jobq -> smo_sinr: per-job report configuration. The record of a TP UE has report_tp set, with the
  // UE's index and its size index (smo_tp_sizes_pkg) beside it; pi/2-BPSK is given as QPSK in report_mod.
  typedef struct packed {
    smo_slot_t                                           slot;
    smo_addr_t                                           report_base;
    logic [SMO_REPORT_W:0]                               report_count;
    smo_mod_e [SMO_MAX_UE_LAYERS-1:0]                    report_mod;
    logic                                                ssor;
    logic [15:0]                                         llr_scale;
    logic [SMO_MAX_UE_LAYERS-1:0]                        report_tp;
    logic [SMO_MAX_UE_LAYERS-1:0][SMO_UE_W-1:0]          report_ue;
    logic [SMO_MAX_UE_LAYERS-1:0][SMO_TP_SIZE_IDX_W-1:0] report_size;
  } smo_rpt_cfg_t;

  // smo_ldl -> smo_seq: per-job whitening factors, factor of port p = wp * 2^-(15 + kmin)
  typedef struct packed {
    smo_slot_t                             slot;
    logic [SMO_EXP_W-1:0]                  kmin;
    logic [SMO_PORTS-1:0][SMO_WHITE_W-1:0] wp;
  } smo_whiten_t;

  // smo_rd_dma -> smo_tile: data beats in request order, and end-of-job markers
  typedef struct packed {
    smo_rd_kind_e         kind;
    logic                 err;
    logic                 first;
    logic                 last;
    logic [SMO_SYM_W-1:0] symbol;
    logic [SMO_SYM_W-1:0] data_symbol;
    smo_prb_cmd_t         cmd;
    smo_beat_t            data;
  } smo_rd_data_t;

  // smo_tile -> smo_seq: per channel tile buffer status
  typedef struct packed {
    logic                 valid;
    logic                 err;
    logic [SMO_EXP_W-1:0] exponent;
    smo_prb_cmd_t         cmd;
  } smo_chan_tile_t;

  // smo_tile -> smo_seq: IQ words, 4 per RE (word w holds ports 8w..8w+7), or an end-of-job marker
  typedef struct packed {
    logic                 eoj;
    logic                 err;
    smo_slot_t            slot;
    logic [SMO_PRB_W-1:0] prb;
    logic [SMO_SYM_W-1:0] symbol;
    logic [SMO_SYM_W-1:0] data_symbol;
    logic                 last_symbol;
    logic [SMO_RE_W-1:0]  re;
    logic [1:0]           word;
    logic                 last;
    logic [SMO_EXP_W-1:0] exponent;
    smo_prb_cmd_t         cmd;
    smo_word8_t           data;
  } smo_iq_word_t;

  // smo_seq -> smo_ldl: one Gram entry (i <= j, row-major upper triangle, 36 a PRB)
  typedef struct packed {
    smo_slot_t                            slot;
    logic [SMO_PRB_W-1:0]                 prb;
    logic [SMO_LAYER_CNT_W-1:0]           n_layers;
    smo_layer_ctx_t [SMO_LAYERS-1:0]      layer;
    logic [SMO_EXP_W:0]                   exponent;
    logic [SMO_LAYERS-1:0][SMO_EXP_W-1:0] col_shift;
    logic [SMO_LAYER_W-1:0]               row;
    logic [SMO_LAYER_W-1:0]               col;
    logic                                 last;
    smo_cacc_t                            value;
  } smo_gram_t;

  // smo_ldl -> smo_seq: one row of M = diag(lambda) A^-1 as 16-bit block floating point
  typedef struct packed {
    smo_slot_t                    slot;
    logic [SMO_PRB_W-1:0]         prb;
    logic [SMO_LAYER_W-1:0]       row;
    logic                         last;
    logic signed [SMO_MEXP_W-1:0] exponent;
    logic                         erased;
    logic [SMO_BETA_W-1:0]        beta;
    smo_cint16_t [SMO_LAYERS-1:0] value;
  } smo_minv_row_t;

  // smo_ldl -> smo_sinr: per-layer statistics of one PRB. noise is v_i of an SSOR PRB, +0 in exact mode.
  typedef struct packed {
    smo_slot_t               slot;
    logic [SMO_PRB_W-1:0]    prb;
    logic [SMO_LAYER_W-1:0]  layer;
    logic [SMO_REPORT_W-1:0] report_idx;
    logic                    last;
    logic                    erased;
    smo_fp32_t               gain;
    smo_fp32_t               inv_diag;
    smo_fp32_t               noise;
    smo_fp32_t               sinr;
  } smo_layer_stat_t;

  // smo_seq -> smo_demap: two layer values a cycle in the LLR domain, or an end-of-job marker
  typedef struct packed {
    logic                      valid;
    logic                      tp;
    logic [SMO_LAYER_W-1:0]    layer;
    logic [SMO_REPORT_W-1:0]   report_idx;
    smo_mod_e                  mod;
    logic [SMO_BETA_W-1:0]     beta;
    logic signed [SMO_X_W-1:0] x_im;
    logic signed [SMO_X_W-1:0] x_re;
  } smo_dm_lane_t;

  // Items of a TP job beside the PRB-major values: p1_end marks the end of the job's PRB stream, and a
  // tp_sample item carries time samples n (lane 0) and n + 1 (lane 1) of one TP UE, tp_odd giving the
  // parity of n and tp_addr the LLR byte address of lane 0's sample.
  typedef struct packed {
    logic                 eoj;
    smo_status_e          eoj_status;
    logic                 p1_end;
    logic                 tp_sample;
    logic                 tp_bpsk;
    logic                 tp_odd;
    logic                 tp_run_first;
    logic                 tp_run_last;
    smo_addr_t            tp_addr;
    smo_slot_t            slot;
    logic [SMO_PRB_W-1:0] prb;
    logic [SMO_SYM_W-1:0] data_symbol;
    logic [SMO_RE_W-1:0]  re;
    logic                 last_re;
    logic                 last_symbol;
    logic                 last_prb;
    smo_dm_lane_t [1:0]   lane;
  } smo_dm_in_t;

  // smo_demap -> smo_wr_dma: LLRs of up to two layers of one RE
  // A tp lane carries a TP layer's phase-1 word in bytes 0 to 3 (I then Q, as in memory)
  typedef struct packed {
    logic                      valid;
    logic                      tp;
    logic [SMO_LAYER_W-1:0]    layer;
    smo_mod_e                  mod;
    logic [7:0][SMO_LLR_W-1:0] llr;
  } smo_llr_lane_t;

  typedef struct packed {
    logic                 eoj;
    smo_status_e          eoj_status;
    logic                 p1_end;
    logic                 tp_sample;
    logic                 tp_bpsk;
    logic                 tp_run_first;
    logic                 tp_run_last;
    smo_addr_t            tp_addr;
    smo_slot_t            slot;
    logic [SMO_PRB_W-1:0] prb;
    logic [SMO_SYM_W-1:0] data_symbol;
    logic [SMO_RE_W-1:0]  re;
    logic                 last_re;
    logic                 last_symbol;
    logic                 last_prb;
    smo_llr_lane_t [1:0]  lane;
  } smo_llr_t;

  // smo_demap -> smo_sinr: quantized squared error of up to two layers, or an end-of-job marker
  typedef struct packed {
    logic                    valid;
    logic [SMO_REPORT_W-1:0] report_idx;
    logic [SMO_EVM_SQ_W-1:0] err_sq;
  } smo_evm_lane_t;

  typedef struct packed {
    logic                eoj;
    smo_status_e         eoj_status;
    smo_slot_t           slot;
    smo_evm_lane_t [1:0] lane;
  } smo_evm_t;

  // smo_sinr -> smo_wr_dma: report beats of a job, then a done item (done set, no data)
  typedef struct packed {
    logic      done;
    smo_slot_t slot;
    smo_addr_t addr;
    smo_strb_t strb;
    smo_beat_t data;
  } smo_rpt_wr_t;

  // smo_jobq -> smo_wr_dma: completion entry write
  typedef struct packed {
    smo_addr_t addr;
    smo_cpl_t  entry;
  } smo_cpl_wr_t;

  // smo_seq -> smo_prec: per-layer norms of one precoding PRB, sum over the ports of |W16|^2
  typedef struct packed {
    smo_slot_t                             slot;
    logic [SMO_PRB_W-1:0]                  prb;
    logic [SMO_LAYER_CNT_W-1:0]            n_layers;
    logic [SMO_LAYERS-1:0][SMO_NORM_W-1:0] norm;
  } smo_prec_norm_t;

  // smo_prec -> smo_seq: per-layer normalization, Wn = sat16(rnd(W16 * q, t)), in the order of the norms
  typedef struct packed {
    smo_slot_t                               slot;
    logic [SMO_PRB_W-1:0]                    prb;
    logic [SMO_LAYERS-1:0][SMO_PREC_Q_W-1:0] q;
    logic [SMO_LAYERS-1:0][SMO_PREC_T_W-1:0] t;
  } smo_prec_scale_t;

  // smo_seq -> smo_prec: the eight exact port sums of one transposed apply operation (ports 8*word to
  // 8*word+7 of one subcarrier), or a marker. No ready: smo_seq spends one credit on every item.
  typedef struct packed {
    logic                                 eoj;
    logic                                 close;
    smo_slot_t                            slot;
    logic [SMO_PRB_W-1:0]                 prb;
    logic [SMO_SYM_W-1:0]                 symbol;
    logic [SMO_RE_W-1:0]                  re;
    logic [1:0]                           word;
    smo_cacc_t [SMO_SAMPLES_PER_WORD-1:0] sum;
  } smo_prec_out_t;

  // smo_prec -> smo_wr_dma: one beat of a grid burst; addr and len are valid on the first beat
  typedef struct packed {
    smo_slot_t                slot;
    logic                     first;
    logic                     last;
    smo_addr_t                addr;
    logic [SMO_AXI_LEN_W-1:0] len;
    smo_beat_t                data;
  } smo_grid_beat_t;

  // smo_wr_dma -> smo_jobq: a job's datapath writes are all acknowledged
  typedef struct packed {
    smo_slot_t   slot;
    smo_status_e status;
    logic [31:0] llr_bytes;
  } smo_job_done_t;

  // smo_jobq -> smo_idft: one TP UE of a job, in UE order after the job's last PRB command
  typedef struct packed {
    smo_slot_t                    slot;
    logic                         last;
    logic [SMO_UE_W-1:0]          ue;
    logic [SMO_REPORT_W-1:0]      report_idx;
    logic [SMO_TP_SIZE_IDX_W-1:0] size;
    logic [SMO_SYM_W-1:0]         n_symbols;
    smo_mod_e                     mod;
    logic                         bpsk;
    smo_addr_t                    area;
    smo_addr_t                    llr_base;
  } smo_tp_cmd_t;

  // smo_sinr -> smo_idft: the scalars of one TP UE, in UE order, once its last PRB is in. job_tag flips with
  // every TP job of the slot, so a late item of one job never meets the next.
  typedef struct packed {
    smo_slot_t              slot;
    logic                   job_tag;
    logic [SMO_UE_W-1:0]    ue;
    logic [SMO_TP_X0_W-1:0] x0;
    logic [SMO_TP_EL_W-1:0] el;
    logic [SMO_BETA_W-1:0]  beta;
  } smo_tp_scal_t;

  // smo_seq -> smo_idft: the job's PRB stream has left the array; cancel when the job has failed
  typedef struct packed {
    smo_slot_t slot;
    logic      cancel;
  } smo_tp_go_t;

  // smo_idft -> smo_rd_dma: a scratch read of whole beats, or with empty set only the end of the job's
  // phase-2 reads. last marks the job's last phase-2 request.
  typedef struct packed {
    smo_slot_t  slot;
    logic       last;
    logic       empty;
    smo_addr_t  addr;
    logic [5:0] beats_m1;
  } smo_scr_rd_req_t;

  // smo_rd_dma -> smo_idft: scratch beats in request order
  typedef struct packed {
    smo_slot_t slot;
    logic      err;
    logic      last;
    smo_beat_t data;
  } smo_scr_rd_beat_t;

  // Register map (byte offsets)
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_ID = 12'h000;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_BUILD = 12'h004;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_CTRL = 12'h008;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_STATUS = 12'h00C;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_DESC_BASE_LO = 12'h010;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_DESC_BASE_HI = 12'h014;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_DESC_SIZE = 12'h018;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_DESC_TAIL = 12'h01C;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_DESC_HEAD = 12'h020;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_CPL_BASE_LO = 12'h030;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_CPL_BASE_HI = 12'h034;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_CPL_SIZE = 12'h038;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_CPL_TAIL = 12'h03C;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_CPL_HEAD = 12'h040;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_IRQ_STATUS = 12'h050;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_IRQ_ENABLE = 12'h054;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_IRQ_CLEAR = 12'h058;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_ERR_LOG = 12'h060;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_PERF_BUSY = 12'h070;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_PERF_ARRAY = 12'h074;
  localparam logic [SMO_AXIL_ADDR_W-1:0] SMO_REG_PERF_CTRL = 12'h078;

  localparam logic [31:0] SMO_ID_VALUE = 32'h534D_4F01;

  // Interrupt causes
  localparam int unsigned SMO_IRQ_DONE = 0;
  localparam int unsigned SMO_IRQ_JOB_ERROR = 1;
  localparam int unsigned SMO_IRQ_RING_ERROR = 2;
  localparam int unsigned SMO_IRQ_FATAL = 3;
  localparam int unsigned SMO_IRQ_W = 4;

endpackage
