// Array operations of the SSOR passes. A product pass is n GRAM-mode operations, where op k puts conj(X[a][k])
// on row a and Y[k][b] on column b, then eight readout shifts, the last one with free set. An add step uses no
// operation and sends eight row strobes to the readout instead. The next operation is formed from the matrix
// store while the current one waits for its grant, so a granted operation is followed by the next one in the
// following cycle.
module smo_ssor_issue
  import smo_pkg::*;
  import smo_ssor_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    // step start from the chain control
    input  logic                                       ctl_issue_valid,
    output logic                                       ctl_issue_ready,
    input  ssor_chain_t                                ctl_issue_chain,
    input  ssor_step_t                                 ctl_issue_step,
    input  ssor_prb_t                                  ctl_issue_prb,
    // matrix store
    input  ssor_mat16_t                [SSOR_MATS-1:0] store_mat,
    input  ssor_exps_t                 [SSOR_MATS-1:0] store_mat_exp,
    input  ssor_row16_t                [SSOR_VECS-1:0] store_vec,
    input  ssor_exps_t                 [SSOR_VECS-1:0] store_vec_exp,
    // operations to the sequencer
    output logic                                       ssor_seq_op_valid,
    input  logic                                       seq_ssor_op_ready,
    output smo_cmac_pkg::smo_ssor_op_t                 ssor_seq_op,
    // readout bookkeeping: the pass with its exponents, and a strobe for every row
    output logic                                       issue_fmt_pass_valid,
    output ssor_pass_t                                 issue_fmt_pass,
    output logic                                       issue_fmt_row
);

  import smo_cmac_pkg::*;

  localparam logic signed [SMO_IQ_W-1:0] EYE_VALUE = 16'sd16384;
  localparam ssor_exp_t EYE_EXP = 10'sd14;
  localparam ssor_exp_t OMEGA_EXP = 10'sd7;
  localparam int unsigned ADD_IDLE_CYCLES = 2;

  typedef enum logic [2:0] {
    GEN_IDLE  = 3'd0,
    GEN_ACC   = 3'd1,
    GEN_SHIFT = 3'd2
  } gen_state_e;

  typedef enum logic [1:0] {
    ADD_IDLE = 2'd0,
    ADD_GAP  = 2'd1,
    ADD_ROWS = 2'd2
  } add_state_e;

  gen_state_e         gen_state_q;
  ssor_step_t         gen_step_q;
  logic         [3:0] gen_count_q;
  logic         [2:0] gen_k_q;
  logic         [2:0] gen_shift_q;
  add_state_e         add_state_q;
  logic         [1:0] add_gap_q;
  logic         [2:0] add_row_q;
  logic               start_pass;
  logic               pass_slot;
  logic               add_slot;
  logic               start_add;
  logic               op_take;
  logic               gen_load;
  smo_ssor_op_t       gen_op;

  function automatic smo_cint16_t conj16(input smo_cint16_t value);
    return '{re: value.re, im: -value.im};
  endfunction

  function automatic logic masked(input ssor_mask_e mask, input int unsigned row,
                                  input int unsigned col);
    unique case (mask)
      SSOR_MASK_LOWER: return row <= col;
      SSOR_MASK_OFFDIAG: return row == col;
      default: return 1'b0;
    endcase
  endfunction

  // Entry (row, col) of a source matrix. Each reads only the fields of its source kind.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic smo_cint16_t entry(input ssor_src_t source, input int unsigned row,
                                        input int unsigned col, input ssor_mat16_t plain,
                                        input ssor_mat16_t herm, input ssor_row16_t vec,
                                        input ssor_prb_t values);
    smo_cint16_t value;
    value = '0;
    unique case (source.kind)
      SSOR_SRC_MAT: value = source.herm ? conj16(herm[col][row]) : plain[row][col];
      SSOR_SRC_VEC: if (row == col) value = vec[row];
      SSOR_SRC_EYE: if (row == col && SMO_LAYER_CNT_W'(row) < values.layers) value.re = EYE_VALUE;
      SSOR_SRC_OMEGA:
      if (row == col && SMO_LAYER_CNT_W'(row) < values.layers)
        value.re = 16'($unsigned(values.omega));
      default: ;
    endcase
    if (masked(source.mask, row, col)) value = '0;
    return value;
  endfunction

  // Exponent of row a (X side) or column b (Y side) of a product operand
  function automatic ssor_exp_t operand_exp(input ssor_src_t source, input logic y_side,
                                            input int unsigned index, input ssor_exps_t plain_exp,
                                            input ssor_exps_t herm_exp, input ssor_exps_t vec_exp);
    ssor_exps_t mat_exp;
    mat_exp = source.herm ? herm_exp : plain_exp;
    unique case (source.kind)
      SSOR_SRC_MAT: return (source.herm == y_side) ? mat_exp[index] : mat_exp[0];
      SSOR_SRC_VEC: return vec_exp[index];
      SSOR_SRC_EYE: return EYE_EXP;
      SSOR_SRC_OMEGA: return OMEGA_EXP;
      default: return '0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Operation register: the next operation loads when the current one is granted or none is held
  assign op_take = ssor_seq_op_valid && seq_ssor_op_ready;
  // A shift waits while an add step sends its row strobes, so that the rows reach the readout in step order
  assign gen_load = (gen_state_q == GEN_ACC || (gen_state_q == GEN_SHIFT && add_state_q == ADD_IDLE)) &&
      (!ssor_seq_op_valid || seq_ssor_op_ready);

  // A product pass starts once the generator is idle, or in the cycle the last shift of the pass before it is
  // formed, so that its first operation follows that shift without a gap. It may run its operations while an
  // add step sends row strobes. An add step starts once every shift before it is granted.
  assign pass_slot = gen_state_q == GEN_IDLE || (gen_state_q == GEN_SHIFT && gen_load && gen_op.free);
  assign add_slot = gen_state_q == GEN_IDLE && !ssor_seq_op_valid && add_state_q == ADD_IDLE;
  assign ctl_issue_ready = (ctl_issue_step.kind == SSOR_STEP_PASS) ? pass_slot : add_slot;
  assign start_pass = ctl_issue_valid && ctl_issue_step.kind == SSOR_STEP_PASS && pass_slot;
  assign start_add = ctl_issue_valid && ctl_issue_step.kind == SSOR_STEP_ADD && add_slot;

  // Operand select
  always_comb begin
    gen_op = '0;
    if (gen_state_q == GEN_ACC) begin
      gen_op.accumulate = 1'b1;
      gen_op.first = gen_k_q == '0;
      gen_op.last = 4'(gen_k_q) == gen_count_q - 4'd1;
      for (int unsigned a = 0; a < SMO_LAYERS; a++) begin
        gen_op.row_data[a] = conj16(
          entry(
            gen_step_q.x,
            a,
            32'(gen_k_q),
            ssor_pick(
              store_mat, gen_step_q.x.id, SSOR_X_PLAIN
            ),
            ssor_pick(
              store_mat, gen_step_q.x.id, SSOR_X_HERM
            ),
            store_vec[gen_step_q.x.id[SSOR_VEC_W-1:0]],
            ctl_issue_prb)
        );
      end
      for (int unsigned b = 0; b < SMO_LAYERS; b++) begin
        gen_op.col_data[b] = entry(
          gen_step_q.y,
          32'(gen_k_q),
          b,
          ssor_pick(
            store_mat, gen_step_q.y.id, SSOR_Y_PLAIN
          ),
          ssor_pick(
            store_mat, gen_step_q.y.id, SSOR_Y_HERM
          ),
          store_vec[gen_step_q.y.id[SSOR_VEC_W-1:0]],
          ctl_issue_prb
        );
      end
    end else if (gen_state_q == GEN_SHIFT) begin
      gen_op.shift = 1'b1;
      gen_op.free  = gen_shift_q == 3'(SMO_LAYERS - 1);
    end
  end

  // Operation generator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_state_q <= GEN_IDLE;
      gen_k_q     <= '0;
      gen_shift_q <= '0;
      gen_count_q <= '0;
    end else if (start_pass) begin
      gen_state_q <= GEN_ACC;
      gen_k_q     <= '0;
      gen_shift_q <= '0;
      gen_count_q <= 4'(ctl_issue_prb.layers);
    end else if (gen_load) begin
      if (gen_state_q == GEN_ACC) begin
        if (gen_op.last) gen_state_q <= GEN_SHIFT;
        gen_k_q <= gen_k_q + 3'd1;
      end else begin
        gen_shift_q <= gen_shift_q + 3'd1;
        if (gen_op.free) gen_state_q <= GEN_IDLE;
      end
    end
  end

  // Row strobes of an add step, after two idle cycles that keep its rows apart from the shifts before them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_state_q <= ADD_IDLE;
      add_gap_q   <= '0;
      add_row_q   <= '0;
    end else begin
      unique case (add_state_q)
        ADD_IDLE: begin
          if (start_add) begin
            add_state_q <= ADD_GAP;
            add_gap_q   <= 2'(ADD_IDLE_CYCLES - 1);
            add_row_q   <= '0;
          end
        end
        ADD_GAP: begin
          add_gap_q <= add_gap_q - 2'd1;
          if (add_gap_q == '0) add_state_q <= ADD_ROWS;
        end
        default: begin
          add_row_q <= add_row_q + 3'd1;
          if (add_row_q == 3'(SMO_LAYERS - 1)) add_state_q <= ADD_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start_pass) begin
      gen_step_q <= ctl_issue_step;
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
  always_comb begin
    issue_fmt_pass = '0;
    issue_fmt_pass.chain = ctl_issue_chain;
    issue_fmt_pass.step = ctl_issue_step;
    for (int unsigned i = 0; i < SMO_LAYERS; i++) begin
      issue_fmt_pass.x_exp[i] = operand_exp(
        ctl_issue_step.x,
        1'b0,
        i,
        ssor_pick_exp(
          store_mat_exp, ctl_issue_step.x.id, SSOR_X_PLAIN
        ),
        ssor_pick_exp(
          store_mat_exp, ctl_issue_step.x.id, SSOR_X_HERM
        ),
        store_vec_exp[ctl_issue_step.x.id[SSOR_VEC_W-1:0]]
      );
      issue_fmt_pass.y_exp[i] = operand_exp(
        ctl_issue_step.y,
        1'b1,
        i,
        ssor_pick_exp(
          store_mat_exp, ctl_issue_step.y.id, SSOR_Y_PLAIN
        ),
        ssor_pick_exp(
          store_mat_exp, ctl_issue_step.y.id, SSOR_Y_HERM
        ),
        store_vec_exp[ctl_issue_step.y.id[SSOR_VEC_W-1:0]]
      );
    end
  end

  assign issue_fmt_pass_valid = start_pass || start_add;
  assign issue_fmt_row = (op_take && ssor_seq_op.shift) || add_state_q == ADD_ROWS;

  /* verilator lint_off UNUSEDSIGNAL */
  // the terms and the output fields of a step belong to the readout
  logic unused_step;
  assign unused_step = ^gen_step_q;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
