// Stand-in for the array side of smo_ssor in the sequencer testbench
module tb_seq_ssor
  import smo_pkg::*;
  import smo_cmac_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    // one burst of product passes per start, and a pass of its own when reset ends
    input  logic          start,
    input  logic          start_at_reset,
    output logic          busy,
    output logic          ssor_seq_op_valid,
    input  logic          seq_ssor_op_ready,
    output smo_ssor_op_t  ssor_seq_op,
    input  smo_cmac_res_t cmac_seq_res
);

  localparam int unsigned ROWS = SMO_CMAC_ROWS;
  localparam int unsigned COLS = SMO_CMAC_COLS;
  localparam int unsigned MAX_K = 16;

  typedef struct {
    longint re;
    longint im;
  } cplx_t;

  // Knobs, set by the testbench
  int pass_min = 2;
  int pass_max = 5;
  int ops_min = 1;
  int ops_max = 12;
  int gap_pct = 20;
  int pass_gap_max = 12;
  int free_pct = 0;

  // Results
  int errors = 0;
  int checks = 0;
  int passes_done = 0;
  int acc_ops = 0;
  int shift_ops = 0;
  int acc_wait_max = 0;
  int first_wait_max = 0;
  int free_wait_max = 0;
  int prompt_opens = 0;
  int shift_wait_max = 0;

  int bursts_left;
  int passes_left;
  int pass_ops;
  int op_index;
  int shift_index;
  int gap;
  int wait_cycles;
  int cycle;
  bit in_pass;
  bit free_pass;
  bit reset_offer = 1'b0;
  int free_left;
  smo_cint16_t row_ops[MAX_K][ROWS];
  smo_cint16_t col_ops[MAX_K][COLS];
  cplx_t expect_c[ROWS][COLS];
  int due_cycle[$];
  int due_row[$];
  cplx_t due_value[$];

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR: ssor stand-in: %s (cycle %0d)", what, cycle);
  endtask

  function automatic logic signed [15:0] rand16();
    case ($urandom_range(
        0, 9
    ))
      0: return -16'sd32768;
      1: return 16'sd32767;
      2: return '0;
      default: return 16'($urandom);
    endcase
  endfunction

  // C = X Y with X(i, k) = conj(row k of lane i) and Y(k, c) = column k of lane c
  task automatic new_pass();
    pass_ops = $urandom_range(ops_min, ops_max);
    for (int k = 0; k < pass_ops; k++) begin
      for (int i = 0; i < ROWS; i++) begin
        row_ops[k][i].re = rand16();
        row_ops[k][i].im = rand16();
      end
      for (int c = 0; c < COLS; c++) begin
        col_ops[k][c].re = rand16();
        col_ops[k][c].im = rand16();
      end
    end
    for (int i = 0; i < ROWS; i++) begin
      for (int c = 0; c < COLS; c++) begin
        cplx_t s = '{0, 0};
        for (int k = 0; k < pass_ops; k++) begin
          longint ar = longint'(row_ops[k][i].re);
          longint ai = longint'(row_ops[k][i].im);
          longint br = longint'(col_ops[k][c].re);
          longint bi = longint'(col_ops[k][c].im);
          s.re += ar * br + ai * bi;
          s.im += ar * bi - ai * br;
        end
        expect_c[i][c] = s;
      end
    end
    op_index = 0;
    shift_index = 0;
    in_pass = 1'b1;
  endtask

  function automatic smo_ssor_op_t op_of(input int index);
    smo_ssor_op_t op = '0;
    if (index < pass_ops) begin
      op.accumulate = 1'b1;
      op.first = index == 0;
      op.last = index == pass_ops - 1;
      for (int i = 0; i < ROWS; i++) op.row_data[i] = row_ops[index][i];
      for (int c = 0; c < COLS; c++) op.col_data[c] = col_ops[index][c];
    end else begin
      op.shift = 1'b1;
      op.free  = index == pass_ops + ROWS - 1;
    end
    return op;
  endfunction

  assign busy = bursts_left > 0 || passes_left > 0 || (in_pass && !free_pass) ||
      (ssor_seq_op_valid && !free_pass) || (due_cycle.size() > 0 && !free_pass);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_left = 0;
      passes_left = 0;
      free_left = 0;
      gap = 0;
      wait_cycles = 0;
      due_cycle.delete();
      due_row.delete();
      due_value.delete();
      // The first operation is offered, once, while reset is still applied,
      // so that it is there in the first cycle after reset.
      if (start_at_reset && !reset_offer) begin
        reset_offer = 1'b1;
        free_pass   = 1'b1;
        new_pass();
        ssor_seq_op_valid <= 1'b1;
        ssor_seq_op <= op_of(0);
      end else if (!reset_offer) begin
        in_pass = 1'b0;
        ssor_seq_op_valid <= 1'b0;
        ssor_seq_op <= '0;
      end
    end else begin
      cycle++;
      reset_offer = 1'b0;

      // Readout rows, SMO_CMAC_GRAM_LAT after their shift
      if (due_cycle.size() > 0 && due_cycle[0] == cycle) begin
        checks++;
        if (!cmac_seq_res.gram_valid) begin
          fail($sformatf("no readout row %0d", due_row[0]));
        end else begin
          for (int c = 0; c < COLS; c++) begin
            if (longint'(cmac_seq_res.gram[c].re) != due_value[c].re ||
                longint'(cmac_seq_res.gram[c].im) != due_value[c].im)
              fail($sformatf(
                   "C(%0d, %0d) = %0d,%0d expected %0d,%0d",
                   due_row[0],
                   c,
                   cmac_seq_res.gram[c].re,
                   cmac_seq_res.gram[c].im,
                   due_value[c].re,
                   due_value[c].im
                   ));
          end
        end
        void'(due_cycle.pop_front());
        void'(due_row.pop_front());
        for (int c = 0; c < COLS; c++) void'(due_value.pop_front());
      end

      // Grant of the offered operation
      if (ssor_seq_op_valid && seq_ssor_op_ready) begin
        if (ssor_seq_op.accumulate) begin
          acc_ops++;
          if (ssor_seq_op.first && wait_cycles == 0) prompt_opens++;
          if (free_pass) begin
            if (wait_cycles > free_wait_max) free_wait_max = wait_cycles;
          end else begin
            if (wait_cycles > acc_wait_max) acc_wait_max = wait_cycles;
            if (ssor_seq_op.first && wait_cycles > first_wait_max) first_wait_max = wait_cycles;
          end
        end else begin
          shift_ops++;
          if (wait_cycles > shift_wait_max) shift_wait_max = wait_cycles;
          for (int c = 0; c < COLS; c++) due_value.push_back(expect_c[shift_index][c]);
          due_cycle.push_back(cycle + SMO_CMAC_GRAM_LAT);
          due_row.push_back(shift_index);
          shift_index++;
        end
        op_index++;
        ssor_seq_op_valid <= 1'b0;
        wait_cycles = 0;
        if (ssor_seq_op.free) begin
          in_pass = 1'b0;
          passes_done++;
          gap = $urandom_range(0, pass_gap_max);
        end
      end else if (ssor_seq_op_valid) begin
        wait_cycles++;
      end

      // Work
      if (start) begin
        bursts_left++;
      end
      if (!in_pass && passes_left == 0 && bursts_left > 0) begin
        bursts_left--;
        passes_left = $urandom_range(pass_min, pass_max);
      end
      if (!in_pass && free_left == 0 && free_pct > 0 && $urandom_range(0, 999) < free_pct) begin
        free_left = 1;
      end

      // Next operation: the pass's operations in order, with random gaps
      if (!(ssor_seq_op_valid && !seq_ssor_op_ready)) begin
        if (gap > 0) begin
          gap--;
        end else if (!in_pass && free_left > 0) begin
          free_left--;
          free_pass = 1'b1;
          new_pass();
        end else if (!in_pass && passes_left > 0) begin
          passes_left--;
          free_pass = 1'b0;
          new_pass();
        end
        if (in_pass && gap == 0 && op_index < pass_ops + ROWS && $urandom_range(
                0, 99
            ) >= gap_pct) begin
          ssor_seq_op_valid <= 1'b1;
          ssor_seq_op <= op_of(op_index);
        end
      end
    end
  end

endmodule
