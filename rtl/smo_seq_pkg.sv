// Types shared by smo_seq, its engine, issue and output stages
package smo_seq_pkg;
  import smo_pkg::*;
  import smo_cmac_pkg::*;

  localparam int unsigned SMO_SEQ_SHIFT_W = 10;
  localparam int unsigned SMO_SEQ_OUT_DEPTH = 20;
  localparam int unsigned SMO_SEQ_ITEMS_PER_RE = SMO_LAYERS / 2;

  typedef enum logic [1:0] {
    SMO_SEQ_TAG_RE     = 2'd0,
    SMO_SEQ_TAG_CLOSE  = 2'd1,
    SMO_SEQ_TAG_EOJ    = 2'd2,
    SMO_SEQ_TAG_P1_END = 2'd3
  } smo_seq_tag_kind_e;

  // Operation tag as seq packs it; col and word name a whitened or sized word.
  // A precoding result carries its OFDM symbol in symbol, and a phase-1 end marker
  // carries the cancel bit of its job's go item.
  typedef struct packed {
    logic [1:0]             spare;
    logic                   cancel;
    logic                   prec;
    logic [SMO_SYM_W-1:0]   symbol;
    smo_seq_tag_kind_e      kind;
    logic                   ctx;
    smo_slot_t              slot;
    logic [SMO_PRB_W-1:0]   prb;
    logic [SMO_SYM_W-1:0]   data_symbol;
    logic [SMO_RE_W-1:0]    re;
    logic                   last_symbol;
    logic                   first_seg;
    logic [SMO_EXP_W-1:0]   ey;
    smo_status_e            eoj_status;
    logic [SMO_LAYER_W-1:0] col;
    logic [1:0]             word;
  } smo_seq_tag_t;

  // What the output stage needs of a PRB whose weights are in the array
  typedef struct packed {
    smo_slot_t                                  slot;
    logic [SMO_PRB_W-1:0]                       prb;
    logic [SMO_LAYER_CNT_W-1:0]                 n_layers;
    smo_layer_ctx_t [SMO_LAYERS-1:0]            layer;
    logic [SMO_LAYERS-1:0][SMO_SEQ_SHIFT_W-1:0] shift_base;
    logic [SMO_LAYERS-1:0][SMO_BETA_W-1:0]      beta;
    logic [SMO_LAYERS-1:0]                      erased;
  } smo_seq_out_ctx_t;

  // A PRB between the engine taking its channel tile and its weights loading
  typedef struct packed {
    logic                                 ssor;
    logic                                 precode;
    smo_slot_t                            slot;
    logic [SMO_LAYER_CNT_W-1:0]           n_layers;
    logic [SMO_PRB_W-1:0]                 prb;
    smo_layer_ctx_t [SMO_LAYERS-1:0]      layer;
    logic [SMO_EXP_W:0]                   exponent;
    logic [SMO_LAYERS-1:0][SMO_EXP_W-1:0] col_shift;
  } smo_seq_prb_t;

  // Where the row or column operand of an operation comes from
  typedef enum logic [1:0] {
    SMO_SEQ_SRC_NONE,
    SMO_SEQ_SRC_TILE
  } smo_seq_source_e;

  // An operation at the select stage; tile operands are filled in one cycle later
  // and reach the array shifted left by tile_shift
  typedef struct packed {
    smo_cmac_op_t         op;
    smo_seq_source_e      row_source;
    smo_seq_source_e      col_source;
    logic [SMO_EXP_W-1:0] tile_shift;
  } smo_seq_issue_t;

endpackage
