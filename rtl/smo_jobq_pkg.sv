// Job queue internal records
package smo_jobq_pkg;
  import smo_pkg::*;

  localparam int unsigned JOBQ_BASE_W = SMO_AXI_ADDR_W - 6;
  localparam int unsigned JOBQ_STRIDE_W = 18;
  localparam int unsigned JOBQ_BPR_W = 7;
  localparam int unsigned JOBQ_OFFSET_W = 18;
  localparam int unsigned JOBQ_IQ_OFFSET_W = 20;
  localparam int unsigned JOBQ_RING_W = SMO_RING_LOG2_MAX;
  localparam int unsigned JOBQ_PTR_W = SMO_RING_LOG2_MAX + 1;
  localparam int unsigned JOBQ_UE_ADDR_W = $clog2(SMO_SLOTS * SMO_MAX_UES);

  // Scratch areas of TP UEs in 128-byte units, at most 32 x 2 x 14 x 15,360 bytes
  localparam int unsigned JOBQ_AREA_W = 17;
  localparam int unsigned JOBQ_HALF_SUM_W = 13;

  // Release in BUILD
  localparam logic [7:0] JOBQ_RELEASE_MAJOR = 8'd1;
  localparam logic [7:0] JOBQ_RELEASE_MINOR = 8'd1;
  localparam logic [7:0] JOBQ_RELEASE_PATCH = 8'd0;

  // Per-UE context kept for the PRB command generator
  typedef struct packed {
    logic                         tp;
    logic                         bpsk;
    logic [SMO_TP_SIZE_IDX_W-1:0] tp_size;
    logic [JOBQ_AREA_W-1:0]       area;
    logic [JOBQ_BASE_W-1:0]       llr_base;
    logic [JOBQ_STRIDE_W-1:0]     sym_stride;
    logic [JOBQ_BPR_W-1:0]        bytes_per_re;
    logic [SMO_REPORT_W-1:0]      report_base;
    logic [SMO_LAYER_CNT_W-1:0]   n_layers;
    smo_mod_e [SMO_LAYERS-1:0]    mod;
  } smo_jobq_ue_rec_t;

  // Descriptor fields a job slot keeps after validation
  typedef struct packed {
    logic [JOBQ_BASE_W-1:0]     chan_base;
    logic [JOBQ_BASE_W-1:0]     iq_base;
    logic [JOBQ_BASE_W-1:0]     group_base;
    logic [JOBQ_BASE_W-1:0]     report_base;
    logic [31:0]                iq_stride;
    logic [SMO_PORTS-1:0]       port_mask;
    logic [SMO_SYMBOLS-1:0]     symbol_mask;
    logic [6:0]                 n_groups;
    logic [1:0]                 job_type;
    logic                       ssor;
    logic [2:0]                 sweeps;
    logic [7:0]                 omega;
    logic [15:0]                llr_scale;
    smo_fp32_t                  alpha;
    logic [SMO_OUT_SHIFT_W-1:0] out_shift;
    logic [SMO_REPORT_W:0]      report_count;
    logic [JOBQ_BASE_W-1:0]     scratch_base;
    logic [SMO_MAX_UES-1:0]     tp_mask;
  } smo_jobq_job_t;

  // Group entry as the generator keeps it
  typedef struct packed {
    logic [SMO_GROUP_UES-1:0][SMO_UE_W-1:0] ue;
    logic [SMO_LAYER_CNT_W-1:0]             n_ue;
    logic [SMO_PRB_W-1:0]                   prb_count;
    logic [SMO_PRB_W-1:0]                   first_prb;
  } smo_jobq_group_t;

endpackage
