// Twiddle generator of smo_idft. Each lane turns the start value (x, 0) by its binary angle a, a fraction
// of a turn in 32 bits, and gives the result as 16-bit I and Q, eight lanes a cycle at a fixed latency.
// We split off the nearest quarter turn, turn the rest of at most an eighth of a turn in 16 shift-and-add
// steps (two to a stage), round by 4 bits and then apply the quarter turns exactly. A lane whose lane_valid
// bit is clear gives zero.
module smo_idft_tw
  import smo_pkg::*;
  import smo_idft_tw_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      req_valid,
    input  logic        [SMO_IDFT_TW_LANES-1:0][SMO_IDFT_ANGLE_W-1:0] angle,
    input  logic        [ SMO_IDFT_START_W-1:0]                       start,
    input  logic        [SMO_IDFT_TW_LANES-1:0]                       lane_valid,
    input  logic        [            TAG_W-1:0]                       req_tag,
    output logic                                                      res_valid,
    output smo_cint16_t [SMO_IDFT_TW_LANES-1:0]                       twiddle,
    output logic        [            TAG_W-1:0]                       res_tag
);

  localparam int unsigned LANES = SMO_IDFT_TW_LANES;
  localparam int unsigned STAGES = SMO_IDFT_ROT_STAGES;
  localparam int unsigned PER_STAGE = SMO_IDFT_ROT_STEPS_PER_STAGE;
  localparam int unsigned XY_W = SMO_IDFT_ROT_XY_W;
  localparam int unsigned Z_W = SMO_IDFT_ROT_Z_W;
  localparam int unsigned REST_W = SMO_IDFT_ANGLE_W - SMO_IDFT_QUARTER_W;
  localparam int unsigned IN_SHIFT = SMO_IDFT_ROT_IN_SHIFT;
  localparam logic signed [XY_W-1:0] ROUND_HALF = XY_W'(1 << (IN_SHIFT - 1));

  typedef logic [SMO_IDFT_QUARTER_W-1:0] quarter_t;

  // Stage 0 is the request itself
  logic                      valid_s       [STAGES+1];
  logic          [LANES-1:0] lane_s        [STAGES+1];
  logic          [TAG_W-1:0] tag_s         [STAGES+1];
  quarter_t                  quarter_s     [STAGES+1] [LANES];
  smo_idft_rot_t             rot_s         [STAGES+1] [LANES];

  logic                      out_valid_q;
  smo_cint16_t   [LANES-1:0] out_twiddle_q;
  logic          [TAG_W-1:0] out_tag_q;

  // One shift-and-add step, all from the values before it
  function automatic smo_idft_rot_t rotate(input smo_idft_rot_t v, input int unsigned i);
    smo_idft_rot_t r;
    if (!v.z[Z_W-1]) begin
      r.x = v.x - (v.y >>> i);
      r.y = v.y + (v.x >>> i);
      r.z = v.z - SMO_IDFT_ROT_ANGLE[i];
    end else begin
      r.x = v.x + (v.y >>> i);
      r.y = v.y - (v.x >>> i);
      r.z = v.z + SMO_IDFT_ROT_ANGLE[i];
    end
    return r;
  endfunction

  // rnd(v, 4), which the start value's bound keeps within 16 bits
  function automatic logic signed [SMO_IQ_W-1:0] round_part(input logic signed [XY_W-1:0] v);
    return SMO_IQ_W'((v + ROUND_HALF) >>> IN_SHIFT);
  endfunction

  // Quarter turn and rest of the angle
  assign valid_s[0] = req_valid;
  assign lane_s[0]  = lane_valid;
  assign tag_s[0]   = req_tag;

  for (genvar l = 0; l < LANES; l++) begin : g_split
    // h = floor((a + 2^29) / 2^30) mod 4, and the rest is the low 30 bits of a read as signed
    assign quarter_s[0][l] = angle[l][SMO_IDFT_ANGLE_W-1-:SMO_IDFT_QUARTER_W] + quarter_t'(angle[l][REST_W-1]);
    assign rot_s[0][l].x = XY_W'(start) <<< IN_SHIFT;
    assign rot_s[0][l].y = '0;
    assign rot_s[0][l].z = Z_W'($signed(angle[l][REST_W-1:0]));
  end

  // Rotation stages
  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      smo_idft_rot_t turned;

      always_comb begin
        turned = rot_s[s-1][l];
        for (int unsigned k = 0; k < PER_STAGE; k++) begin
          turned = rotate(turned, (s - 1) * PER_STAGE + k);
        end
      end

      always_ff @(posedge clk) begin
        if (valid_s[s-1] && lane_s[s-1][l]) begin
          rot_s[s][l]     <= turned;
          quarter_s[s][l] <= quarter_s[s-1][l];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_s[s] <= 1'b0;
        lane_s[s]  <= '0;
      end else begin
        valid_s[s] <= valid_s[s-1];
        if (valid_s[s-1]) begin
          lane_s[s] <= lane_s[s-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (valid_s[s-1]) begin
        tag_s[s] <= tag_s[s-1];
      end
    end
  end

  // Rounding and quarter turns
  for (genvar l = 0; l < LANES; l++) begin : g_out
    smo_cint16_t rounded;
    smo_cint16_t turned;

    assign rounded.re = round_part(rot_s[STAGES][l].x);
    assign rounded.im = round_part(rot_s[STAGES][l].y);

    always_comb begin
      case (quarter_s[STAGES][l])
        2'd1: begin
          turned.re = -rounded.im;
          turned.im = rounded.re;
        end
        2'd2: begin
          turned.re = -rounded.re;
          turned.im = -rounded.im;
        end
        2'd3: begin
          turned.re = rounded.im;
          turned.im = -rounded.re;
        end
        default: turned = rounded;
      endcase
    end

    always_ff @(posedge clk) begin
      if (valid_s[STAGES]) begin
        out_twiddle_q[l] <= lane_s[STAGES][l] ? turned : '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid_s[STAGES];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s[STAGES]) begin
      out_tag_q <= tag_s[STAGES];
    end
  end

  assign res_valid = out_valid_q;
  assign twiddle   = out_twiddle_q;
  assign res_tag   = out_tag_q;

endmodule
