// Read DMA internal records
package smo_rd_dma_pkg;
  import smo_pkg::*;

  localparam int unsigned RD_CMD_ENTRIES = 4;
  localparam int unsigned RD_CMD_IDX_W = $clog2(RD_CMD_ENTRIES);
  localparam int unsigned RD_ROB_IDX_W = $clog2(SMO_ROB_BEATS);
  localparam int unsigned RD_ROB_CNT_W = $clog2(SMO_ROB_BEATS + 1);
  localparam int unsigned RD_BEATS_W = 7;
  localparam int unsigned RD_MAX_BURST = SMO_IQ_TILE_BEATS;
  localparam int unsigned RD_META_DEPTH = 32;
  localparam int unsigned RD_OUT_DEPTH = 4;
  localparam int unsigned RD_BEAT_ADDR_W = SMO_AXI_ADDR_W - 6;
  localparam int unsigned RD_PAGE_BEATS_W = 6;
  localparam int unsigned RD_GEN_W = 2;

  // Job generation of a slot, counted at each planned end-of-job of the slot
  typedef logic [RD_GEN_W-1:0] smo_rd_gen_t;

  // One request in release order: a control read, a channel read, an IQ
  // tile, a scratch read (an IQ read with scr set), an end-of-job marker, or
  // a silent marker that only frees a command entry.
  typedef struct packed {
    smo_rd_kind_e            kind;
    logic                    scr;
    logic                    silent;
    logic                    retire;
    smo_slot_t               slot;
    logic [SMO_SYM_W-1:0]    symbol;
    logic [SMO_SYM_W-1:0]    data_symbol;
    logic [RD_CMD_IDX_W-1:0] cmd_idx;
    logic [RD_BEATS_W-1:0]   beats;
  } smo_rd_meta_t;

  typedef struct packed {
    smo_rd_meta_t              meta;
    logic [RD_BEAT_ADDR_W-1:0] addr;
  } smo_rd_req_t;

  // Read ID taken by a burst
  typedef struct packed {
    logic [SMO_AXI_ID_W-1:0] id;
    logic [RD_ROB_IDX_W-1:0] rob_ptr;
    smo_slot_t               slot;
    smo_rd_gen_t             generation;
    logic                    data;
  } smo_rd_alloc_t;

  // Item leaving the reorder buffer
  typedef struct packed {
    smo_rd_kind_e            kind;
    logic                    scr;
    logic                    silent;
    logic                    retire;
    logic                    err;
    logic                    first;
    logic                    last;
    logic                    read_error;
    smo_slot_t               slot;
    logic [SMO_SYM_W-1:0]    symbol;
    logic [SMO_SYM_W-1:0]    data_symbol;
    logic [RD_CMD_IDX_W-1:0] cmd_idx;
    smo_beat_t               data;
  } smo_rd_out_t;

  function automatic logic rd_kind_is_ctl(smo_rd_kind_e kind);
    return kind inside {SMO_RD_DESC, SMO_RD_UE, SMO_RD_GROUP_VAL, SMO_RD_NOISE, SMO_RD_GROUP_GEN};
  endfunction

  function automatic logic rd_kind_is_data(smo_rd_kind_e kind);
    return kind inside {SMO_RD_CHAN, SMO_RD_IQ};
  endfunction

endpackage
