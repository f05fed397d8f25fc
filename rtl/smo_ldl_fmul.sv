// Binary32 multiplier, round to nearest even, three register stages. Operands with a zero exponent field are
// zero and results below the smallest normal flush to zero; there is no infinity or NaN handling because the
// factorization never leaves the normal range.
module smo_ldl_fmul (
    input  logic        clk,
    input  logic [31:0] a,
    input  logic [31:0] b,
    output logic [31:0] result_s3
);

  localparam int MANT_W = 24;
  localparam int HALF_W = 12;
  localparam int PROD_W = 2 * MANT_W;

  // Stage 1: partial products
  logic sign_s1;
  logic zero_s1;
  logic signed [9:0] exp_s1;
  logic [MANT_W+HALF_W-1:0] prod_low_s1;
  logic [MANT_W+HALF_W-1:0] prod_high_s1;

  logic [MANT_W-1:0] mant_a;
  logic [MANT_W-1:0] mant_b;

  assign mant_a = {1'b1, a[22:0]};
  assign mant_b = {1'b1, b[22:0]};

  always_ff @(posedge clk) begin
    sign_s1 <= a[31] ^ b[31];
    zero_s1 <= (a[30:23] == 8'd0) || (b[30:23] == 8'd0);
    exp_s1 <= $signed({2'b00, a[30:23]}) + $signed({2'b00, b[30:23]}) - 10'sd127;
    prod_low_s1 <= mant_a * mant_b[HALF_W-1:0];
    prod_high_s1 <= mant_a * mant_b[MANT_W-1:HALF_W];
  end

  // Stage 2: product
  logic sign_s2;
  logic zero_s2;
  logic signed [9:0] exp_s2;
  logic [PROD_W-1:0] prod_s2;

  always_ff @(posedge clk) begin
    sign_s2 <= sign_s1;
    zero_s2 <= zero_s1;
    exp_s2  <= exp_s1;
    prod_s2 <= {{HALF_W{1'b0}}, prod_low_s1} + {prod_high_s1, {HALF_W{1'b0}}};
  end

  // Stage 3: normalize and round
  logic [MANT_W-1:0] mant_norm;
  logic guard;
  logic sticky;
  logic signed [9:0] exp_norm;
  logic [MANT_W:0] mant_round;
  logic signed [9:0] exp_round;
  logic [31:0] result_d;

  always_comb begin
    if (prod_s2[PROD_W-1]) begin
      mant_norm = prod_s2[PROD_W-1-:MANT_W];
      guard = prod_s2[MANT_W-1];
      sticky = |prod_s2[MANT_W-2:0];
      exp_norm = exp_s2 + 10'sd1;
    end else begin
      mant_norm = prod_s2[PROD_W-2-:MANT_W];
      guard = prod_s2[MANT_W-2];
      sticky = |prod_s2[MANT_W-3:0];
      exp_norm = exp_s2;
    end

    mant_round = {1'b0, mant_norm} + {{MANT_W{1'b0}}, guard & (sticky | mant_norm[0])};
    exp_round  = mant_round[MANT_W] ? exp_norm + 10'sd1 : exp_norm;

    if (zero_s2) begin
      result_d = {sign_s2, 31'd0};
    end else if (exp_norm <= 10'sd0) begin
      result_d = 32'd0;
    end else if (exp_round >= 10'sd255) begin
      result_d = {sign_s2, 8'hFF, 23'd0};
    end else begin
      result_d = {sign_s2, exp_round[7:0], mant_round[MANT_W] ? 23'd0 : mant_round[22:0]};
    end
  end

  always_ff @(posedge clk) begin
    result_s3 <= result_d;
  end

endmodule
