// Array operation and result types between smo_seq and smo_cmac
package smo_cmac_pkg;
  import smo_pkg::*;

  // Array shape
  localparam int unsigned SMO_CMAC_ROWS = SMO_LAYERS;
  localparam int unsigned SMO_CMAC_COLS = SMO_SAMPLES_PER_WORD;
  localparam int unsigned SMO_CMAC_REGS = SMO_WORDS_PER_RE;
  localparam int unsigned SMO_CMAC_REG_W = $clog2(SMO_CMAC_REGS);

  // Datapath widths
  localparam int unsigned SMO_CMAC_PROD_W = 2 * SMO_IQ_W;
  localparam int unsigned SMO_CMAC_SUM_W = SMO_CMAC_PROD_W + 1;
  localparam int unsigned SMO_CMAC_SHIFT_W = 5;
  localparam int unsigned SMO_CMAC_MAG_W = SMO_ACC_W;
  localparam int unsigned SMO_CMAC_TAG_W = 48;

  // Rounding shift of the noise weighting and of the whitening
  localparam int unsigned SMO_CMAC_SCALE_SHIFT = 15;

  // Array modes. Operand A is the row bus or local register reg_sel, operand B
  // is always the column bus.
  //   APPLY  : A = reg, B = IQ word, tree sum over columns, accumulate first..last
  //   GRAM   : conj(A) * B, A = row bus, accumulate in every CMAC first..last
  //   WSIZE  : A * conj(B), A = row bus, accumulate, OR of magnitudes per row at last
  //   WLOAD  : as WSIZE, at last write sat16(rnd(acc, row_shift)) into reg_sel
  //   WHITEN : A = row bus, B = column bus (complex), sat16(rnd(A * B, 15)) of the diagonal out
  //   WSCALE : A = reg, B = (scale, 0), sat16(rnd(A * B, 15)) written back into reg_sel
  //   MARK   : no multiply, the tag follows the APPLY path to the sum output
  // Precoder build only. In TLOAD and TSCALE the rounding shift of CMAC (i, c) is row_shift[c].
  //   TLOAD  : conj(A) * B, A = row bus, accumulate, at last write sat16(rnd(acc, row_shift[c])) into reg_sel
  //   NORM   : A * conj(A), A = reg, accumulate in every CMAC first..last, read out by gram_shift
  //   TSCALE : A = reg, B = (scale, 0), write sat16(rnd(A * B, row_shift[c])) back into reg_sel
  typedef enum logic [3:0] {
    SMO_CMAC_IDLE   = 4'd0,
    SMO_CMAC_APPLY  = 4'd1,
    SMO_CMAC_GRAM   = 4'd2,
    SMO_CMAC_WSIZE  = 4'd3,
    SMO_CMAC_WLOAD  = 4'd4,
    SMO_CMAC_WHITEN = 4'd5,
    SMO_CMAC_WSCALE = 4'd6,
    SMO_CMAC_MARK   = 4'd7,
    SMO_CMAC_TLOAD  = 4'd8,
    SMO_CMAC_NORM   = 4'd9,
    SMO_CMAC_TSCALE = 4'd10
  } smo_cmac_mode_e;

  typedef logic [SMO_CMAC_TAG_W-1:0] smo_cmac_tag_t;

  typedef struct packed {
    logic signed [SMO_CMAC_SUM_W-1:0] im;
    logic signed [SMO_CMAC_SUM_W-1:0] re;
  } smo_cmac_sum_t;

  // seq -> cmac, one operation a cycle. gram_shift is independent of valid:
  // it moves the Gram accumulators up one row and may ride on any operation
  // that does not accumulate in the CMACs.
  typedef struct packed {
    logic                                           valid;
    smo_cmac_mode_e                                 mode;
    logic                                           first;
    logic                                           last;
    logic [SMO_CMAC_REG_W-1:0]                      reg_sel;
    logic                                           gram_shift;
    smo_cint16_t [SMO_CMAC_ROWS-1:0]                row_data;
    smo_cint16_t [SMO_CMAC_COLS-1:0]                col_data;
    logic [SMO_CMAC_ROWS-1:0][SMO_CMAC_SHIFT_W-1:0] row_shift;
    smo_cmac_tag_t                                  tag;
  } smo_cmac_op_t;

  // cmac -> seq, each result with the tag of the operation that made it
  typedef struct packed {
    logic                                         valid;
    smo_cmac_tag_t                                tag;
    smo_cacc_t [SMO_CMAC_ROWS-1:0]                row_sum;
    logic                                         white_valid;
    smo_cmac_tag_t                                white_tag;
    smo_cint16_t [SMO_CMAC_COLS-1:0]              white;
    logic                                         size_valid;
    smo_cmac_tag_t                                size_tag;
    logic [SMO_CMAC_ROWS-1:0][SMO_CMAC_MAG_W-1:0] row_mag;
    logic                                         gram_valid;
    smo_cacc_t [SMO_CMAC_COLS-1:0]                gram;
  } smo_cmac_res_t;

  // smo_ssor -> smo_seq: one array operation of an SSOR product pass. A pass is GRAM-mode operations
  // (accumulate set) framed by first and last, followed by eight readout shifts (shift set, no accumulate).
  // The accumulators belong to smo_ssor from the grant of the pass's first operation until the grant of the
  // shift with free set. A shift may ride on an apply operation in the same cycle.
  typedef struct packed {
    logic                            accumulate;
    logic                            first;
    logic                            last;
    logic                            shift;
    logic                            free;
    smo_cint16_t [SMO_CMAC_ROWS-1:0] row_data;
    smo_cint16_t [SMO_CMAC_COLS-1:0] col_data;
  } smo_ssor_op_t;

  // Latencies from the cycle an operation is on seq_cmac_op
  localparam int unsigned SMO_CMAC_WHITE_LAT = 5;
  localparam int unsigned SMO_CMAC_GRAM_LAT = 5;
  localparam int unsigned SMO_CMAC_SIZE_LAT = 7;
  localparam int unsigned SMO_CMAC_SUM_LAT = 8;
  // First cycle an operation may read a register written by WSCALE or WLOAD
  localparam int unsigned SMO_CMAC_WSCALE_WR_LAT = 5;
  localparam int unsigned SMO_CMAC_WLOAD_WR_LAT = 6;
  localparam int unsigned SMO_CMAC_TLOAD_WR_LAT = 6;
  localparam int unsigned SMO_CMAC_TSCALE_WR_LAT = 6;

endpackage
