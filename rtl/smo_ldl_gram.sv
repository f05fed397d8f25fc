// Gram entry load path: each 40-bit entry is registered as it is taken, then converted to binary32, scaled by
// 2^-2E and, on the diagonal, has one (alpha in a precoding job) added. GRAM_LAT counts the stages behind the
// input register, so an entry is written six cycles after it was taken.
module smo_ldl_gram
  import smo_pkg::*;
  import smo_ldl_pkg::*;
#(
    parameter int GRAM_LAT = 5
) (
    input logic clk,
    input logic rst_n,
    input logic gram_accept,
    input logic [SMO_LAYER_CNT_W-1:0] load_layers_q,
    input logic [31:0] load_diag_addend,
    // The PRB context of an entry is captured by smo_ldl
    /* verilator lint_off UNUSEDSIGNAL */
    input smo_gram_t seq_ldl_gram,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic gram_rf_valid,
    output logic gram_rf_diag,
    output logic [2:0] gram_rf_row,
    output logic [2:0] gram_rf_col,
    output logic [63:0] gram_rf_value
);

  typedef struct packed {
    logic       valid;
    logic       diag;
    logic [2:0] row;
    logic [2:0] col;
  } gram_tag_t;

  typedef struct packed {
    logic [SMO_EXP_W:0]     exponent;
    logic [SMO_LAYER_W-1:0] row;
    logic [SMO_LAYER_W-1:0] col;
    smo_cacc_t              value;
  } gram_in_t;

  logic               gram_in_valid_q;
  gram_in_t           gram_in_q;
  gram_tag_t          gram_tag_q      [GRAM_LAT+1];
  logic signed [10:0] gram_exp_q      [         2];
  logic        [ 1:0] gram_sign_q     [         2];
  logic        [39:0] gram_mag_q      [         2];
  logic        [45:0] gram_norm_q     [         2];
  logic        [31:0] gram_fp_q       [         2];
  logic        [31:0] gram_im_q       [         3];
  logic        [31:0] gram_sum_re;
  logic               gram_diag_s2;

  // Input register. The entry's layer count is in load_layers_q from the cycle after the PRB's first entry.
  always_ff @(posedge clk) begin
    if (gram_accept) begin
      gram_in_q <= '{
          exponent: seq_ldl_gram.exponent,
          row: seq_ldl_gram.row,
          col: seq_ldl_gram.col,
          value: seq_ldl_gram.value
      };
    end
  end

  always_ff @(posedge clk) begin
    if (gram_in_valid_q) begin
      gram_sign_q[0] <= {gram_in_q.value.im[SMO_ACC_W-1], gram_in_q.value.re[SMO_ACC_W-1]};
      gram_mag_q[0]  <= gram_in_q.value.re[SMO_ACC_W-1] ? 40'(-gram_in_q.value.re) : gram_in_q.value.re;
      gram_mag_q[1]  <= gram_in_q.value.im[SMO_ACC_W-1] ? 40'(-gram_in_q.value.im) : gram_in_q.value.im;
      gram_exp_q[0] <= 11'sd166 - 11'sd2 * $signed({6'd0, gram_in_q.exponent});
    end
    for (int part = 0; part < 2; part++) begin
      gram_norm_q[part] <= ldl_normalize40(gram_mag_q[part]);
      gram_fp_q[part] <= ldl_round_fp(
          gram_sign_q[1][part], gram_norm_q[part][39:0], gram_norm_q[part][45:40], gram_exp_q[1]
      );
    end
    gram_exp_q[1]  <= gram_exp_q[0];
    gram_sign_q[1] <= gram_sign_q[0];
    gram_im_q[0]   <= gram_fp_q[1];
    gram_im_q[1]   <= gram_im_q[0];
    gram_im_q[2]   <= gram_im_q[1];
  end

  assign gram_diag_s2 = gram_tag_q[2].diag;

  smo_ldl_fadd u_gram_add (
      .clk(clk),
      .a(gram_fp_q[0]),
      .b(gram_diag_s2 ? load_diag_addend : 32'd0),
      .result_s3(gram_sum_re)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_in_valid_q <= 1'b0;
      for (int stage = 0; stage <= GRAM_LAT; stage++) begin
        gram_tag_q[stage] <= '0;
      end
    end else begin
      gram_in_valid_q <= gram_accept;
      gram_tag_q[0]   <= '0;
      if (gram_in_valid_q) begin
        gram_tag_q[0] <= '{
            valid: (gram_in_q.row <= gram_in_q.col) && ({1'b0, gram_in_q.col} < load_layers_q),
            diag: (gram_in_q.row == gram_in_q.col),
            row: gram_in_q.row,
            col: gram_in_q.col
        };
      end
      for (int stage = 1; stage <= GRAM_LAT; stage++) begin
        gram_tag_q[stage] <= gram_tag_q[stage-1];
      end
    end
  end

  // The imaginary part of a diagonal entry is dropped
  assign gram_rf_valid = gram_tag_q[GRAM_LAT].valid;
  assign gram_rf_diag  = gram_tag_q[GRAM_LAT].diag;
  assign gram_rf_row   = gram_tag_q[GRAM_LAT].row;
  assign gram_rf_col   = gram_tag_q[GRAM_LAT].col;
  assign gram_rf_value = {gram_tag_q[GRAM_LAT].diag ? 32'd0 : gram_im_q[2], gram_sum_re};

endmodule
