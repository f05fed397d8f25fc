// Types shared by the parts of smo_wr_dma
package smo_wr_dma_pkg;
  import smo_pkg::*;

  // Staging: 64-byte words, each run of a (PRB, data symbol) starts on a word
  localparam int unsigned STAGE_WORDS = 32;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_WORDS);
  localparam int unsigned STAGE_PTR_W = STAGE_ADDR_W + 1;
  localparam int unsigned RUN_BYTES_W = 10;
  localparam int unsigned RUN_WORDS_W = 4;
  localparam int unsigned SYM_WORDS_W = 5;
  localparam int unsigned SYM_OFFSET_W = 22;
  localparam int unsigned TAG_BEATS_W = 4;

  typedef logic [STAGE_PTR_W-1:0] stage_ptr_t;

  // Run geometry of one UE in a PRB
  typedef struct packed {
    logic                   valid;
    smo_addr_t              run_addr;
    logic [17:0]            sym_stride;
    logic [RUN_BYTES_W-1:0] run_bytes;
    logic [RUN_WORDS_W-1:0] words;
    logic [SYM_WORDS_W-1:0] word_base;
  } wr_ue_run_t;

  // PRB context handed from the packer to the writer
  typedef struct packed {
    smo_slot_t                      slot;
    logic [SYM_WORDS_W-1:0]         sym_words;
    wr_ue_run_t [SMO_GROUP_UES-1:0] ue;
  } wr_ctx_t;

  // One staged (PRB, data symbol), or an end-of-job marker
  typedef struct packed {
    logic                     eoj;
    smo_status_e              eoj_status;
    smo_slot_t                slot;
    logic [SMO_GROUP_UES-1:0] run_mask;
    stage_ptr_t               base;
    logic [SYM_WORDS_W-1:0]   words;
    logic                     last_prb;
  } wr_tok_t;

  // One beat written on its own: a phase-1 piece of a TP UE
  typedef struct packed {
    smo_slot_t slot;
    smo_addr_t addr;
    smo_strb_t strb;
    smo_beat_t data;
  } wr_piece_t;

  // One beat of a burst that the writer passes through: a grid burst, an intermediate-area burst,
  // a TP LLR burst or a phase-1 piece. addr and len are read on the first beat, bytes counts LLR
  // bytes, and idft marks the beats that smo_idft waits for.
  typedef struct packed {
    smo_slot_t                slot;
    logic                     last;
    logic                     idft;
    smo_addr_t                addr;
    logic [SMO_AXI_LEN_W-1:0] len;
    logic [6:0]               bytes;
    smo_strb_t                strb;
    smo_beat_t                data;
  } wr_xb_t;

endpackage
