// Readout of SSOR product passes. The eight rows of a pass arrive a fixed latency after their shifts are
// granted. Each row is optionally negated and given the identity, kept at full width, and its diagonal entry
// can be captured for the scalar phase. After row 7 the rounding shift is fixed (from the largest bit length
// of the pass or from the program) and the rows are rounded to 16 bits, one a cycle, into the matrix store.
module smo_ssor_fmt
  import smo_pkg::*;
  import smo_ssor_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    // passes as they start, and every granted shift
    input  logic                                          issue_fmt_pass_valid,
    input  ssor_pass_t                                    issue_fmt_pass,
    input  ssor_exp_t                                     issue_fmt_exp,
    input  logic                                          issue_fmt_shift,
    // array results
    input  smo_cmac_pkg::smo_cmac_res_t                   cmac_seq_res,
    // rows of the result to the matrix store
    output logic                                          fmt_store_wr_valid,
    output ssor_ctx_t                                     fmt_store_wr_ctx,
    output ssor_mat_t                                     fmt_store_wr_mat,
    output logic                        [SMO_LAYER_W-1:0] fmt_store_wr_row,
    output ssor_row16_t                                   fmt_store_wr_data,
    output logic                                          fmt_store_wr_exp_valid,
    output ssor_exp_t                                     fmt_store_wr_exp,
    // captured diagonal entries at full width
    output logic                                          fmt_cap_valid,
    output ssor_ctx_t                                     fmt_cap_ctx,
    output logic                        [ SSOR_CAP_W-1:0] fmt_cap_index,
    output logic                        [SMO_LAYER_W-1:0] fmt_cap_layer,
    output smo_cacc_t                                     fmt_cap_value,
    output ssor_exp_t                                     fmt_cap_exp,
    // a pass is written back
    output logic                                          fmt_ctl_done_valid,
    output ssor_ctx_t                                     fmt_ctl_done_ctx,
    // readout rows expected by the timing, for the checker
    output logic                                          fmt_row_due
);

  import smo_cmac_pkg::*;

  localparam int unsigned QUEUE = 2;

  typedef struct packed {
    ssor_pass_t pass;
    ssor_exp_t  exp;
  } entry_t;

  entry_t      [            QUEUE-1:0] queue_q;
  logic        [            QUEUE-1:0] queue_valid_q;
  logic        [SMO_CMAC_GRAM_LAT-1:0] due_q;
  logic        [      SMO_LAYER_W-1:0] row_q;
  ssor_row40_t [       SMO_LAYERS-1:0] rows_q;
  logic        [        SMO_ACC_W-1:0] mag_q;
  logic                                round_active_q;
  logic        [      SMO_LAYER_W-1:0] round_row_q;
  entry_t                              round_entry_q;
  logic        [    SSOR_BITLEN_W-1:0] round_shift_q;
  ssor_row40_t                         row_in;
  logic        [        SMO_ACC_W-1:0] row_mag;
  logic                                row_take;
  logic                                row_last;
  logic        [    SSOR_BITLEN_W-1:0] block_length;
  logic        [    SSOR_BITLEN_W-1:0] shift_next;
  logic                                pop;
  entry_t                              head;

  // Shift grants delayed to the readout
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
    end else begin
      due_q <= {due_q[SMO_CMAC_GRAM_LAT-2:0], issue_fmt_shift};
    end
  end

  assign row_take = due_q[SMO_CMAC_GRAM_LAT-1];
  assign fmt_row_due = row_take;
  assign head = queue_q[0];
  assign row_last = row_take && row_q == 3'(SMO_LAYERS - 1);
  assign pop = row_last;

  // Pass queue: the issue pushes at pass start, the readout pops after row 7
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
    end else begin
      unique case ({
        issue_fmt_pass_valid, pop
      })
        2'b10: begin
          if (queue_valid_q[0]) queue_valid_q[1] <= 1'b1;
          else queue_valid_q[0] <= 1'b1;
        end
        2'b01: begin
          queue_valid_q[0] <= queue_valid_q[1];
          queue_valid_q[1] <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case ({
      issue_fmt_pass_valid, pop
    })
      2'b10: begin
        if (queue_valid_q[0]) queue_q[1] <= '{pass: issue_fmt_pass, exp: issue_fmt_exp};
        else queue_q[0] <= '{pass: issue_fmt_pass, exp: issue_fmt_exp};
      end
      2'b01:   queue_q[0] <= queue_q[1];
      2'b11: begin
        if (queue_valid_q[1]) begin
          queue_q[0] <= queue_q[1];
          queue_q[1] <= '{pass: issue_fmt_pass, exp: issue_fmt_exp};
        end else begin
          queue_q[0] <= '{pass: issue_fmt_pass, exp: issue_fmt_exp};
        end
      end
      default: ;
    endcase
  end

  // Identity and sign of an incoming row
  always_comb begin
    for (int unsigned b = 0; b < SMO_LAYERS; b++) begin
      row_in[b] = cmac_seq_res.gram[b];
      if (head.pass.step.negate) begin
        row_in[b].re = -row_in[b].re;
        row_in[b].im = -row_in[b].im;
      end
      if (head.pass.step.add_ident && row_q == 3'(b)) begin
        row_in[b].re = row_in[b].re + (SMO_ACC_W'(1) << head.exp[SSOR_BITLEN_W-1:0]);
      end
    end
    row_mag = '0;
    for (int unsigned b = 0; b < SMO_LAYERS; b++) begin
      row_mag = row_mag | ssor_magnitude(row_in[b].re) | ssor_magnitude(row_in[b].im);
    end
  end

  // Row capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
    end else if (row_take) begin
      row_q <= row_q + 3'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (row_take) begin
      rows_q[row_q] <= row_in;
      mag_q <= (row_q == '0) ? row_mag : (mag_q | row_mag);
    end
  end

  // Diagonal capture
  assign fmt_cap_valid = row_take && head.pass.step.capture_diag;
  assign fmt_cap_ctx   = head.pass.ctx;
  assign fmt_cap_index = head.pass.step.capture;
  assign fmt_cap_layer = row_q;
  assign fmt_cap_value = row_in[row_q];
  assign fmt_cap_exp   = head.exp;

  // Rounding shift
  assign block_length  = ssor_bitlen(mag_q | row_mag);
  always_comb begin
    unique case (head.pass.step.shift_mode)
      SSOR_SHIFT_FIXED: shift_next = head.pass.step.shift_fixed;
      default: shift_next = (block_length > 6'd15) ? block_length - 6'd15 : '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_active_q <= 1'b0;
      round_row_q    <= '0;
    end else if (row_last) begin
      round_active_q <= 1'b1;
      round_row_q    <= '0;
    end else if (round_active_q) begin
      round_row_q <= round_row_q + 3'd1;
      if (round_row_q == 3'(SMO_LAYERS - 1)) round_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (row_last) begin
      round_entry_q <= head;
      round_shift_q <= shift_next;
    end
  end

  // Rows out, rounded
  assign fmt_store_wr_valid = round_active_q;
  assign fmt_store_wr_ctx   = round_entry_q.pass.ctx;
  assign fmt_store_wr_mat   = round_entry_q.pass.step.dst;
  assign fmt_store_wr_row   = round_row_q;
  always_comb begin
    for (int unsigned b = 0; b < SMO_LAYERS; b++) begin
      fmt_store_wr_data[b].re = ssor_round(rows_q[round_row_q][b].re, round_shift_q);
      fmt_store_wr_data[b].im = ssor_round(rows_q[round_row_q][b].im, round_shift_q);
    end
  end
  assign fmt_store_wr_exp_valid = round_active_q && round_row_q == '0;
  assign fmt_store_wr_exp = round_entry_q.exp - ssor_exp_t'(round_shift_q);

  assign fmt_ctl_done_valid = round_active_q && round_row_q == 3'(SMO_LAYERS - 1);
  assign fmt_ctl_done_ctx = round_entry_q.pass.ctx;

endmodule
