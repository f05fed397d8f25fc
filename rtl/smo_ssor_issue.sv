// Array operations of one SSOR product pass. A pass is one or two segments of GRAM-mode operations (op k puts
// conj(X[a][k]) on row a and Y[k][b] on column b), then eight readout shifts, the last one with free set. The
// next operation is formed from the matrix store while the current one waits for its grant, so a granted
// operation is followed by the next one in the following cycle.
module smo_ssor_issue
  import smo_pkg::*;
  import smo_ssor_pkg::*;
(
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    // pass start from the context control
    input  logic                                                     ctl_issue_valid,
    output logic                                                     ctl_issue_ready,
    input  ssor_pass_t                                               ctl_issue_pass,
    // matrix store, read by the operand select
    input  ssor_mat16_t                [SSOR_CTX-1:0][SSOR_MATS-1:0] store_mat,
    input  ssor_exp_t                  [SSOR_CTX-1:0][SSOR_MATS-1:0] store_mat_exp,
    input  ssor_row16_t                [SSOR_CTX-1:0][SSOR_VECS-1:0] store_vec,
    input  ssor_exp_t                  [SSOR_CTX-1:0][SSOR_VECS-1:0] store_vec_exp,
    // operations to the sequencer
    output logic                                                     ssor_seq_op_valid,
    input  logic                                                     seq_ssor_op_ready,
    output smo_cmac_pkg::smo_ssor_op_t                               ssor_seq_op,
    // readout bookkeeping: the pass and its product exponent, and every granted shift
    output logic                                                     issue_fmt_pass_valid,
    output ssor_pass_t                                               issue_fmt_pass,
    output ssor_exp_t                                                issue_fmt_exp,
    output logic                                                     issue_fmt_shift
);

  import smo_cmac_pkg::*;

  localparam ssor_exp_t IDENT_EXP = 8'sd14;
  localparam logic signed [SMO_IQ_W-1:0] IDENT_VALUE = 16'sd16384;

  typedef enum logic [1:0] {
    GEN_IDLE  = 2'd0,
    GEN_ACC   = 2'd1,
    GEN_SHIFT = 2'd2
  } gen_state_e;

  gen_state_e         gen_state_q;
  ssor_pass_t         gen_pass_q;
  logic               gen_seg_q;
  logic         [3:0] gen_k_q;
  logic         [2:0] gen_shift_q;
  logic               gen_first_q;
  logic               op_take;
  logic               gen_load;
  smo_ssor_op_t       gen_op;
  ssor_seg_t          seg;
  logic               seg_last_op;
  logic               acc_last_op;
  ssor_mat16_t        x_mat;
  ssor_mat16_t        y_mat;
  ssor_row16_t        x_vec;
  ssor_row16_t        y_vec;

  function automatic smo_cint16_t conj16(input smo_cint16_t value);
    return '{re: value.re, im: -value.im};
  endfunction

  function automatic ssor_exp_t operand_exp(input logic y_side, input logic [2:0] form,
                                            input ssor_exp_t mat_exp, input ssor_exp_t vec_exp);
    if (form == (y_side ? 3'(SSOR_Y_IDENT) : 3'(SSOR_X_IDENT))) return IDENT_EXP;
    if (form == (y_side ? 3'(SSOR_Y_DIAG) : 3'(SSOR_X_DIAG))) return vec_exp;
    return mat_exp;
  endfunction

  // Operation register: the next operation loads when the current one is granted or none is held
  assign op_take = ssor_seq_op_valid && seq_ssor_op_ready;
  assign gen_load = gen_state_q != GEN_IDLE && (!ssor_seq_op_valid || seq_ssor_op_ready);

  // Pass start, in the cycle the generator is idle
  assign ctl_issue_ready = gen_state_q == GEN_IDLE;

  // Operand select
  assign seg = gen_pass_q.step.seg[gen_seg_q];
  assign x_mat = store_mat[gen_pass_q.ctx][seg.x_mat];
  assign y_mat = store_mat[gen_pass_q.ctx][seg.y_mat];
  assign x_vec = store_vec[gen_pass_q.ctx][seg.x_mat[SSOR_VEC_W-1:0]];
  assign y_vec = store_vec[gen_pass_q.ctx][seg.y_mat[SSOR_VEC_W-1:0]];

  assign seg_last_op = gen_k_q == seg.count - 4'd1;
  assign acc_last_op = seg_last_op && (gen_seg_q || gen_pass_q.step.seg[1].count == '0);

  always_comb begin
    gen_op = '0;
    if (gen_state_q == GEN_ACC) begin
      gen_op.accumulate = 1'b1;
      gen_op.first = gen_first_q;
      gen_op.last = acc_last_op;
      for (int unsigned a = 0; a < SMO_LAYERS; a++) begin
        unique case (seg.x_form)
          SSOR_X_MAT: gen_op.row_data[a] = conj16(x_mat[a][gen_k_q[2:0]]);
          SSOR_X_HERM: gen_op.row_data[a] = x_mat[gen_k_q[2:0]][a];
          SSOR_X_DIAG: gen_op.row_data[a] = (gen_k_q[2:0] == 3'(a)) ? conj16(x_vec[a]) : '0;
          SSOR_X_IDENT:
          gen_op.row_data[a] = (gen_k_q[2:0] == 3'(a)) ? '{re: IDENT_VALUE, im: '0} : '0;
          default: gen_op.row_data[a] = '0;
        endcase
      end
      for (int unsigned b = 0; b < SMO_LAYERS; b++) begin
        unique case (seg.y_form)
          SSOR_Y_MAT: gen_op.col_data[b] = y_mat[gen_k_q[2:0]][b];
          SSOR_Y_HERM: gen_op.col_data[b] = conj16(y_mat[b][gen_k_q[2:0]]);
          SSOR_Y_DIAG: gen_op.col_data[b] = (gen_k_q[2:0] == 3'(b)) ? y_vec[b] : '0;
          SSOR_Y_IDENT:
          gen_op.col_data[b] = (gen_k_q[2:0] == 3'(b)) ? '{re: IDENT_VALUE, im: '0} : '0;
          default: gen_op.col_data[b] = '0;
        endcase
      end
    end else if (gen_state_q == GEN_SHIFT) begin
      gen_op.shift = 1'b1;
      gen_op.free  = gen_shift_q == 3'(SMO_LAYERS - 1);
    end
  end

  // Generator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_state_q <= GEN_IDLE;
      gen_seg_q   <= 1'b0;
      gen_k_q     <= '0;
      gen_shift_q <= '0;
      gen_first_q <= 1'b0;
    end else if (ctl_issue_valid && ctl_issue_ready) begin
      gen_state_q <= GEN_ACC;
      gen_seg_q   <= 1'b0;
      gen_k_q     <= '0;
      gen_shift_q <= '0;
      gen_first_q <= 1'b1;
    end else if (gen_load) begin
      gen_first_q <= 1'b0;
      if (gen_state_q == GEN_ACC) begin
        if (!seg_last_op) begin
          gen_k_q <= gen_k_q + 4'd1;
        end else if (!acc_last_op) begin
          gen_seg_q <= 1'b1;
          gen_k_q   <= '0;
        end else begin
          gen_state_q <= GEN_SHIFT;
        end
      end else begin
        gen_shift_q <= gen_shift_q + 3'd1;
        if (gen_op.free) gen_state_q <= GEN_IDLE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_issue_valid && ctl_issue_ready) begin
      gen_pass_q <= ctl_issue_pass;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssor_seq_op_valid <= 1'b0;
    end else if (gen_load) begin
      ssor_seq_op_valid <= 1'b1;
    end else if (op_take) begin
      ssor_seq_op_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (gen_load) begin
      ssor_seq_op <= gen_op;
    end
  end

  // Readout bookkeeping
  ssor_seg_t start_seg;
  assign start_seg = ctl_issue_pass.step.seg[0];

  assign issue_fmt_pass_valid = ctl_issue_valid && ctl_issue_ready;
  assign issue_fmt_pass = ctl_issue_pass;
  assign issue_fmt_exp = operand_exp(
      1'b0,
      start_seg.x_form,
      store_mat_exp[ctl_issue_pass.ctx][start_seg.x_mat],
      store_vec_exp[ctl_issue_pass.ctx][start_seg.x_mat[SSOR_VEC_W-1:0]]
  ) + operand_exp(
      1'b1,
      start_seg.y_form,
      store_mat_exp[ctl_issue_pass.ctx][start_seg.y_mat],
      store_vec_exp[ctl_issue_pass.ctx][start_seg.y_mat[SSOR_VEC_W-1:0]]
  );
  assign issue_fmt_shift = op_take && ssor_seq_op.shift;

endmodule
