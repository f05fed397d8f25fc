// Reciprocal and reciprocal square root by table seed and one binary32 Newton step (doc/ldl.rst). The operand
// register feeds a table stage, then three multiplies and one add, then the exponent correction: fourteen
// register stages in all, one operation accepted every cycle.
module smo_ldl_recip (
    input  logic        clk,
    input  logic [31:0] operand,
    input  logic        rsqrt,
    output logic [31:0] result_s14
);

  localparam logic [31:0] FP_ONE_AND_HALF = 32'h3FC0_0000;
  localparam logic [31:0] FP_TWO = 32'h4000_0000;
  localparam int SEED_DELAY = 9;
  localparam int EXP_DELAY = 12;

  // Stage 1: table seed
  logic [22:0] recip_seed;
  logic [22:0] rsqrt_seed;
  logic [ 7:0] rsqrt_index;

  assign rsqrt_index = {~operand[23], operand[22:16]};

  smo_ldl_table u_table (
      .recip_index(operand[22:15]),
      .rsqrt_index(rsqrt_index),
      .recip_seed (recip_seed),
      .rsqrt_seed (rsqrt_seed)
  );

  logic [31:0] seed_s1;
  logic [31:0] mant_s1;
  logic [31:0] half_s1;
  logic        rsqrt_s1;
  logic        invalid_s1;
  logic [ 7:0] exp_s1;

  always_ff @(posedge clk) begin
    seed_s1 <= {1'b0, 8'd126, rsqrt ? rsqrt_seed : recip_seed};
    mant_s1 <= {1'b0, 8'd127, operand[22:0]};
    half_s1 <= {1'b0, operand[30:23] - 8'd1, operand[22:0]};
    rsqrt_s1 <= rsqrt;
    invalid_s1 <= operand[31] || (operand[30:23] == 8'd0);
    exp_s1 <= operand[30:23];
  end

  // Delay lines
  logic [31:0] seed_delay_q   [SEED_DELAY];
  logic [31:0] mant_delay_q   [         3];
  logic [31:0] half_delay_q   [         3];
  logic        rsqrt_delay_q  [ EXP_DELAY];
  logic        invalid_delay_q[ EXP_DELAY];
  logic [ 7:0] exp_delay_q    [ EXP_DELAY];

  always_ff @(posedge clk) begin
    seed_delay_q[0] <= seed_s1;
    mant_delay_q[0] <= mant_s1;
    half_delay_q[0] <= half_s1;
    rsqrt_delay_q[0] <= rsqrt_s1;
    invalid_delay_q[0] <= invalid_s1;
    exp_delay_q[0] <= exp_s1;
    for (int stage = 1; stage < SEED_DELAY; stage++) begin
      seed_delay_q[stage] <= seed_delay_q[stage-1];
    end
    for (int stage = 1; stage < 3; stage++) begin
      mant_delay_q[stage] <= mant_delay_q[stage-1];
      half_delay_q[stage] <= half_delay_q[stage-1];
    end
    for (int stage = 1; stage < EXP_DELAY; stage++) begin
      rsqrt_delay_q[stage] <= rsqrt_delay_q[stage-1];
      invalid_delay_q[stage] <= invalid_delay_q[stage-1];
      exp_delay_q[stage] <= exp_delay_q[stage-1];
    end
  end

  // Newton step
  logic [31:0] square_s4;
  logic [31:0] mul2_a;
  logic [31:0] mul2_b;
  logic [31:0] prod_s7;
  logic [31:0] corr_s10;
  logic [31:0] newton_s13;
  logic        rsqrt_s4;

  assign rsqrt_s4 = rsqrt_delay_q[2];

  smo_ldl_fmul u_mul_square (
      .clk(clk),
      .a(seed_s1),
      .b(seed_s1),
      .result_s3(square_s4)
  );

  assign mul2_a = rsqrt_s4 ? half_delay_q[2] : mant_delay_q[2];
  assign mul2_b = rsqrt_s4 ? square_s4 : seed_delay_q[2];

  smo_ldl_fmul u_mul_error (
      .clk(clk),
      .a(mul2_a),
      .b(mul2_b),
      .result_s3(prod_s7)
  );

  smo_ldl_fadd u_add_corr (
      .clk(clk),
      .a(rsqrt_delay_q[5] ? FP_ONE_AND_HALF : FP_TWO),
      .b({~prod_s7[31], prod_s7[30:0]}),
      .result_s3(corr_s10)
  );

  smo_ldl_fmul u_mul_newton (
      .clk(clk),
      .a(seed_delay_q[8]),
      .b(corr_s10),
      .result_s3(newton_s13)
  );

  // Stage 14: scale the reciprocal by the operand's exponent
  logic signed [9:0] exp_result;

  assign exp_result = $signed(
      {2'b00, newton_s13[30:23]}
  ) + 10'sd127 - $signed(
      {2'b00, exp_delay_q[EXP_DELAY-1]}
  );

  always_ff @(posedge clk) begin
    if (rsqrt_delay_q[EXP_DELAY-1]) begin
      result_s14 <= newton_s13;
    end else if (invalid_delay_q[EXP_DELAY-1] || exp_result <= 10'sd0) begin
      result_s14 <= 32'd0;
    end else begin
      result_s14 <= {1'b0, exp_result[7:0], newton_s13[22:0]};
    end
  end

endmodule
