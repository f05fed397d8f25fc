// Twiddle generator and phase keeper of smo_idft: widths, latency and rotation constants
package smo_idft_tw_pkg;
  import smo_pkg::*;

  // Lanes, one per sample of a word
  localparam int unsigned SMO_IDFT_TW_LANES = SMO_SAMPLES_PER_WORD;

  // Phase index, binary angle and start value
  localparam int unsigned SMO_IDFT_PHASE_W = 12;
  localparam int unsigned SMO_IDFT_ANGLE_W = 32;

  // Bits that hold M R_M mod 2^32 of every size, read as signed
  localparam int unsigned SMO_IDFT_WRAP_W = 12;
  localparam int unsigned SMO_IDFT_START_W = SMO_TP_X0_W;
  localparam logic [SMO_IDFT_START_W-1:0] SMO_IDFT_UNIT_START = 15'd19897;

  // Rotation: 16 shift-and-add steps over eight stages and the output stage
  localparam int unsigned SMO_IDFT_ROT_STEPS = 16;
  localparam int unsigned SMO_IDFT_ROT_STAGES = SMO_IDFT_ROT_STEPS / 2;
  localparam int unsigned SMO_IDFT_ROT_XY_W = 20;
  localparam int unsigned SMO_IDFT_ROT_Z_W = 31;
  localparam int unsigned SMO_IDFT_ROT_IN_SHIFT = 4;
  localparam int unsigned SMO_IDFT_QUARTER_W = 2;

  // Cycles from a request to its result: the rotation stages and the output stage, which takes the last
  // two steps, rounds and applies the quarter turns
  localparam int unsigned SMO_IDFT_TW_LAT = SMO_IDFT_ROT_STAGES + 1;

  // Step angles round(2^32 atan(2^-i) / (2 pi))
  localparam logic [SMO_IDFT_ROT_STEPS-1:0][SMO_IDFT_ROT_Z_W-1:0] SMO_IDFT_ROT_ANGLE = {
    31'd20861,
    31'd41722,
    31'd83443,
    31'd166886,
    31'd333772,
    31'd667544,
    31'd1335087,
    31'd2670163,
    31'd5340245,
    31'd10679838,
    31'd21354465,
    31'd42667331,
    31'd85004756,
    31'd167458907,
    31'd316933406,
    31'd536870912
  };

  // X and Y of one lane between rotation stages
  typedef struct packed {
    logic signed [SMO_IDFT_ROT_XY_W-1:0] x;
    logic signed [SMO_IDFT_ROT_XY_W-1:0] y;
  } smo_idft_xy_t;

  // Phase index and binary angle a = j R_M mod 2^32 of one lane
  typedef struct packed {
    logic [SMO_IDFT_PHASE_W-1:0] phase;
    logic [SMO_IDFT_ANGLE_W-1:0] angle;
  } smo_idft_phase_t;

  // Phase keeper operations
  typedef enum logic [1:0] {
    SMO_IDFT_PHASE_HOLD   = 2'd0,
    SMO_IDFT_PHASE_LOAD   = 2'd1,
    SMO_IDFT_PHASE_STEP   = 2'd2,
    SMO_IDFT_PHASE_STRIDE = 2'd3
  } smo_idft_phase_op_e;

endpackage
