// One complex multiply-accumulate lane of smo_ldl: z = c + (a * b) or z = c - (a * b) in binary32, with the
// product parts rounded before they are combined (doc/ldl.rst). Nine register stages from the operands.
module smo_ldl_cmac (
    input  logic        clk,
    input  logic [63:0] c,
    input  logic [63:0] a,
    input  logic [63:0] b,
    input  logic        subtract,
    output logic [63:0] z_s9
);

  localparam int C_DELAY = 6;

  // Products
  logic [31:0] prod_rr_s3;
  logic [31:0] prod_ii_s3;
  logic [31:0] prod_ri_s3;
  logic [31:0] prod_ir_s3;

  smo_ldl_fmul u_mul_rr (
      .clk(clk),
      .a(a[31:0]),
      .b(b[31:0]),
      .result_s3(prod_rr_s3)
  );

  smo_ldl_fmul u_mul_ii (
      .clk(clk),
      .a(a[63:32]),
      .b(b[63:32]),
      .result_s3(prod_ii_s3)
  );

  smo_ldl_fmul u_mul_ri (
      .clk(clk),
      .a(a[31:0]),
      .b(b[63:32]),
      .result_s3(prod_ri_s3)
  );

  smo_ldl_fmul u_mul_ir (
      .clk(clk),
      .a(a[63:32]),
      .b(b[31:0]),
      .result_s3(prod_ir_s3)
  );

  // Complex product
  logic [31:0] prod_re_s6;
  logic [31:0] prod_im_s6;

  smo_ldl_fadd u_add_re (
      .clk(clk),
      .a(prod_rr_s3),
      .b({~prod_ii_s3[31], prod_ii_s3[30:0]}),
      .result_s3(prod_re_s6)
  );

  smo_ldl_fadd u_add_im (
      .clk(clk),
      .a(prod_ri_s3),
      .b(prod_ir_s3),
      .result_s3(prod_im_s6)
  );

  // Accumulate operand delay
  logic [63:0] c_delay_q       [C_DELAY];
  logic        subtract_delay_q[C_DELAY];

  always_ff @(posedge clk) begin
    c_delay_q[0] <= c;
    subtract_delay_q[0] <= subtract;
    for (int stage = 1; stage < C_DELAY; stage++) begin
      c_delay_q[stage] <= c_delay_q[stage-1];
      subtract_delay_q[stage] <= subtract_delay_q[stage-1];
    end
  end

  // Accumulate
  logic subtract_s6;
  assign subtract_s6 = subtract_delay_q[C_DELAY-1];

  smo_ldl_fadd u_acc_re (
      .clk(clk),
      .a(c_delay_q[C_DELAY-1][31:0]),
      .b({prod_re_s6[31] ^ subtract_s6, prod_re_s6[30:0]}),
      .result_s3(z_s9[31:0])
  );

  smo_ldl_fadd u_acc_im (
      .clk(clk),
      .a(c_delay_q[C_DELAY-1][63:32]),
      .b({prod_im_s6[31] ^ subtract_s6, prod_im_s6[30:0]}),
      .result_s3(z_s9[63:32])
  );

endmodule
