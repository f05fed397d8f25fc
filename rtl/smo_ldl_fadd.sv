// Binary32 adder, round to nearest even, three register stages. Zero-exponent operands are zero, results below
// the smallest normal flush to zero, and an exact zero sum is +0 unless both operands are -0.
module smo_ldl_fadd (
    input  logic        clk,
    input  logic [31:0] a,
    input  logic [31:0] b,
    output logic [31:0] result_s3
);

  localparam int MANT_W = 24;
  localparam int EXT_W = MANT_W + 3;
  localparam int SUM_W = EXT_W + 1;

  // Stage 1: order by magnitude
  logic a_zero;
  logic b_zero;
  logic a_larger;
  logic [7:0] exp_big;
  logic [7:0] exp_small;
  logic [MANT_W-1:0] mant_big;
  logic [MANT_W-1:0] mant_small;

  assign a_zero   = (a[30:23] == 8'd0);
  assign b_zero   = (b[30:23] == 8'd0);
  assign a_larger = b_zero || (!a_zero && (a[30:0] >= b[30:0]));

  always_comb begin
    if (a_larger) begin
      exp_big = a[30:23];
      exp_small = b[30:23];
      mant_big = a_zero ? '0 : {1'b1, a[22:0]};
      mant_small = b_zero ? '0 : {1'b1, b[22:0]};
    end else begin
      exp_big = b[30:23];
      exp_small = a[30:23];
      mant_big = {1'b1, b[22:0]};
      mant_small = a_zero ? '0 : {1'b1, a[22:0]};
    end
  end

  logic sign_s1;
  logic subtract_s1;
  logic both_zero_s1;
  logic both_negative_s1;
  logic [7:0] exp_s1;
  logic [7:0] shift_s1;
  logic [MANT_W-1:0] mant_big_s1;
  logic [MANT_W-1:0] mant_small_s1;

  always_ff @(posedge clk) begin
    sign_s1 <= a_larger ? a[31] : b[31];
    subtract_s1 <= a[31] ^ b[31];
    both_zero_s1 <= a_zero && b_zero;
    both_negative_s1 <= a[31] && b[31];
    exp_s1 <= exp_big;
    shift_s1 <= exp_big - exp_small;
    mant_big_s1 <= mant_big;
    mant_small_s1 <= mant_small;
  end

  // Stage 2: align and add
  logic [EXT_W-1:0] small_ext;
  logic [EXT_W-1:0] small_aligned;
  logic [EXT_W-1:0] shifted_out;

  always_comb begin
    small_ext   = {mant_small_s1, 3'b000};
    shifted_out = small_ext & ~({EXT_W{1'b1}} << shift_s1);
    if (shift_s1 >= 8'(EXT_W)) begin
      small_aligned = {{(EXT_W - 1) {1'b0}}, |mant_small_s1};
    end else begin
      small_aligned = (small_ext >> shift_s1) | {{(EXT_W - 1) {1'b0}}, |shifted_out};
    end
  end

  logic sign_s2;
  logic both_zero_s2;
  logic both_negative_s2;
  logic [7:0] exp_s2;
  logic [SUM_W-1:0] sum_s2;

  always_ff @(posedge clk) begin
    sign_s2 <= sign_s1;
    both_zero_s2 <= both_zero_s1;
    both_negative_s2 <= both_negative_s1;
    exp_s2 <= exp_s1;
    sum_s2 <= subtract_s1 ? {1'b0, mant_big_s1, 3'b000} - {1'b0, small_aligned}
                          : {1'b0, mant_big_s1, 3'b000} + {1'b0, small_aligned};
  end

  // Stage 3: normalize and round
  logic [4:0] lead_zeros;
  logic [EXT_W-1:0] norm;
  logic signed [9:0] exp_norm;
  logic round_up;
  logic [MANT_W:0] mant_round;
  logic signed [9:0] exp_round;
  logic [31:0] result_d;

  always_comb begin
    lead_zeros = 5'd0;
    for (int bit_index = 0; bit_index < EXT_W; bit_index++) begin
      if (sum_s2[bit_index]) begin
        lead_zeros = 5'(EXT_W - 1 - bit_index);
      end
    end

    if (sum_s2[SUM_W-1]) begin
      norm = {sum_s2[SUM_W-1:2], sum_s2[1] | sum_s2[0]};
      exp_norm = $signed({2'b00, exp_s2}) + 10'sd1;
    end else begin
      norm = sum_s2[EXT_W-1:0] << lead_zeros;
      exp_norm = $signed({2'b00, exp_s2}) - $signed({5'd0, lead_zeros});
    end

    round_up   = norm[2] & (norm[1] | norm[0] | norm[3]);
    mant_round = {1'b0, norm[EXT_W-1:3]} + {{MANT_W{1'b0}}, round_up};
    exp_round  = mant_round[MANT_W] ? exp_norm + 10'sd1 : exp_norm;

    if (both_zero_s2) begin
      result_d = {both_negative_s2, 31'd0};
    end else if (sum_s2 == '0 || exp_norm <= 10'sd0) begin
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
