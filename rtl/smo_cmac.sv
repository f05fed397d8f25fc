// Complex-MAC array: 8 rows by 8 columns of CMACs, 256 real 16x16 multipliers.
// smo_seq issues one operation a cycle with no handshake, and every result
// comes back at a fixed latency with the tag of its operation. Operand A of
// CMAC (i, c) is row bus i or one of its four weight registers, operand B is
// column bus c; rows sum through registered adder trees, and the CMAC
// accumulators serve the Gram and weight-formation passes. The precoder build
// adds the transposed load, norm and scaling modes on the same cells.
module smo_cmac
  import smo_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  smo_cmac_pkg::smo_cmac_op_t  seq_cmac_op,
    output smo_cmac_pkg::smo_cmac_res_t cmac_seq_res
);

  import smo_cmac_pkg::*;

  localparam bit PREC = PRECODER;
  localparam int unsigned LAST_STAGE = 8;
  localparam int unsigned LOAD_STAGE = 4;

  typedef struct packed {
    logic                      valid;
    smo_cmac_mode_e            mode;
    logic                      first;
    logic                      last;
    logic [SMO_CMAC_REG_W-1:0] reg_sel;
    logic                      gram_shift;
  } ctl_t;

  ctl_t ctl_q[1:LAST_STAGE];
  smo_cmac_tag_t tag_q[1:LAST_STAGE];
  logic [SMO_CMAC_ROWS-1:0][SMO_CMAC_SHIFT_W-1:0] shift_q[1:LOAD_STAGE];
  ctl_t ctl_in;
  logic op_load;
  logic op_use_reg;
  logic op_b_use_reg;
  logic conj_a_s1;
  logic conj_b_s1;
  logic acc_en_s3;
  logic acc_first_s3;
  logic load_wr_s4;
  logic shift_from_col_s4;

  smo_cmac_sum_t [SMO_CMAC_ROWS-1:0][SMO_CMAC_COLS-1:0] sum_s4;
  smo_cacc_t [SMO_CMAC_ROWS-1:0][SMO_CMAC_COLS-1:0] acc_s5;
  smo_cint16_t [SMO_CMAC_ROWS-1:0][SMO_CMAC_COLS-1:0] white_s5;
  logic [SMO_CMAC_ROWS-1:0][SMO_CMAC_COLS-1:0][SMO_CMAC_MAG_W-1:0] mag_s6;
  smo_cacc_t [SMO_CMAC_ROWS-1:0] row_sum_s8;
  logic [SMO_CMAC_ROWS-1:0][SMO_CMAC_MAG_W-1:0] row_mag_q;
  smo_cacc_t [SMO_CMAC_COLS-1:0] gram_q;
  smo_cint16_t [SMO_CMAC_COLS-1:0] white;

  // The precoder modes act as IDLE in the uplink build
  function automatic logic precoding(input smo_cmac_mode_e mode);
    return PREC && (mode == SMO_CMAC_TLOAD || mode == SMO_CMAC_NORM || mode == SMO_CMAC_TSCALE);
  endfunction

  // The operand registers also load for codes that the build does not use,
  // which is harmless because every reader of the products has an enable of its own.
  function automatic logic multiplies(input smo_cmac_mode_e mode);
    return mode != SMO_CMAC_IDLE && mode != SMO_CMAC_MARK;
  endfunction

  function automatic logic accumulates(input smo_cmac_mode_e mode);
    return mode == SMO_CMAC_GRAM || mode == SMO_CMAC_WSIZE || mode == SMO_CMAC_WLOAD ||
        precoding(mode);
  endfunction

  // Register writes that take the rounding of the accumulator
  function automatic logic writes_through_acc(input smo_cmac_mode_e mode, input logic last);
    return (mode == SMO_CMAC_WLOAD && last) || (PREC && mode == SMO_CMAC_TLOAD && last) ||
        (PREC && mode == SMO_CMAC_TSCALE);
  endfunction

  function automatic logic is_mode(input logic valid, input smo_cmac_mode_e actual,
                                   input smo_cmac_mode_e mode);
    return valid && actual == mode;
  endfunction

  // Operation decode
  assign ctl_in.valid = seq_cmac_op.valid;
  assign ctl_in.mode = seq_cmac_op.mode;
  assign ctl_in.first = seq_cmac_op.first;
  assign ctl_in.last = seq_cmac_op.last;
  assign ctl_in.reg_sel = seq_cmac_op.reg_sel;
  assign ctl_in.gram_shift = seq_cmac_op.gram_shift;

  assign op_load = seq_cmac_op.valid && multiplies(seq_cmac_op.mode);
  assign op_use_reg = seq_cmac_op.mode == SMO_CMAC_APPLY || seq_cmac_op.mode == SMO_CMAC_WSCALE ||
      (PREC && (seq_cmac_op.mode == SMO_CMAC_NORM || seq_cmac_op.mode == SMO_CMAC_TSCALE));
  assign op_b_use_reg = PREC && seq_cmac_op.mode == SMO_CMAC_NORM;

  // Cell control, decoded one stage ahead of the cells' own registers
  assign conj_a_s1 = ctl_q[1].mode == SMO_CMAC_GRAM || (PREC && ctl_q[1].mode == SMO_CMAC_TLOAD);
  assign conj_b_s1 = ctl_q[1].mode == SMO_CMAC_WSIZE || ctl_q[1].mode == SMO_CMAC_WLOAD ||
      (PREC && ctl_q[1].mode == SMO_CMAC_NORM);

  assign acc_en_s3 = ctl_q[3].valid && accumulates(ctl_q[3].mode);

  // TSCALE passes its product through the accumulator, so it always starts afresh
  assign acc_first_s3 = ctl_q[3].first || (PREC && ctl_q[3].mode == SMO_CMAC_TSCALE);

  assign load_wr_s4 = ctl_q[4].valid && writes_through_acc(ctl_q[4].mode, ctl_q[4].last);
  assign shift_from_col_s4 = PREC && (ctl_q[4].mode == SMO_CMAC_TLOAD ||
      ctl_q[4].mode == SMO_CMAC_TSCALE);

  // Control pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 1; s <= LAST_STAGE; s++) begin
        ctl_q[s] <= '0;
      end
    end else begin
      ctl_q[1] <= ctl_in;
      for (int s = 2; s <= LAST_STAGE; s++) begin
        ctl_q[s] <= ctl_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_cmac_op.valid) begin
      tag_q[1] <= seq_cmac_op.tag;
    end
    for (int s = 2; s <= LAST_STAGE; s++) begin
      if (ctl_q[s-1].valid) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_cmac_op.valid) begin
      shift_q[1] <= seq_cmac_op.row_shift;
    end
    for (int s = 2; s <= LOAD_STAGE; s++) begin
      if (ctl_q[s-1].valid) begin
        shift_q[s] <= shift_q[s-1];
      end
    end
  end

  // Cells
  for (genvar i = 0; i < SMO_CMAC_ROWS; i++) begin : g_row
    for (genvar c = 0; c < SMO_CMAC_COLS; c++) begin : g_col
      smo_cmac_cell #(
          .DIAG(i == c),
          .PRECODER(PRECODER)
      ) u_cell (
          .clk(clk),
          .rst_n(rst_n),
          .op_load(op_load),
          .op_use_reg(op_use_reg),
          .op_b_use_reg(op_b_use_reg),
          .op_reg_sel(seq_cmac_op.reg_sel),
          .op_row(seq_cmac_op.row_data[i]),
          .op_col(seq_cmac_op.col_data[c]),
          .conj_a_s1(conj_a_s1),
          .conj_b_s1(conj_b_s1),
          .acc_en_s3(acc_en_s3),
          .acc_first_s3(acc_first_s3),
          .gram_shift_s3(ctl_q[3].gram_shift),
          .gram_below((i == SMO_CMAC_ROWS - 1) ? '0 : acc_s5[(i+1)%SMO_CMAC_ROWS][c]),
          .scale_wr_s3(is_mode(ctl_q[3].valid, ctl_q[3].mode, SMO_CMAC_WSCALE)),
          .white_en_s3(is_mode(ctl_q[3].valid, ctl_q[3].mode, SMO_CMAC_WHITEN)),
          .reg_sel_s3(ctl_q[3].reg_sel),
          .load_wr_s4(load_wr_s4),
          .size_en_s4(is_mode(ctl_q[4].valid, ctl_q[4].mode, SMO_CMAC_WSIZE) && ctl_q[4].last),
          .reg_sel_s4(ctl_q[4].reg_sel),
          .load_shift_s4(shift_q[LOAD_STAGE][i]),
          .shift_from_col_s4(shift_from_col_s4),
          .load_col_shift_s4(shift_q[LOAD_STAGE][c]),
          .sum_s4(sum_s4[i][c]),
          .acc_s5(acc_s5[i][c]),
          .white_s5(white_s5[i][c]),
          .mag_s6(mag_s6[i][c])
      );
    end

    // Row tree
    smo_cmac_tree u_tree (
        .clk         (clk),
        .rst_n       (rst_n),
        .level1_en_s3(is_mode(ctl_q[3].valid, ctl_q[3].mode, SMO_CMAC_APPLY)),
        .level2_en_s4(is_mode(ctl_q[4].valid, ctl_q[4].mode, SMO_CMAC_APPLY)),
        .level3_en_s5(is_mode(ctl_q[5].valid, ctl_q[5].mode, SMO_CMAC_APPLY)),
        .acc_en_s6   (is_mode(ctl_q[6].valid, ctl_q[6].mode, SMO_CMAC_APPLY)),
        .acc_first_s6(ctl_q[6].first),
        .sum_s4      (sum_s4[i]),
        .row_sum_s8  (row_sum_s8[i])
    );

    // Row size
    always_ff @(posedge clk) begin
      if (is_mode(ctl_q[6].valid, ctl_q[6].mode, SMO_CMAC_WSIZE) && ctl_q[6].last) begin
        row_mag_q[i] <= mag_s6[i][0] | mag_s6[i][1] | mag_s6[i][2] | mag_s6[i][3] |
                        mag_s6[i][4] | mag_s6[i][5] | mag_s6[i][6] | mag_s6[i][7];
      end
    end
  end

  // Gram readout from the top row
  always_ff @(posedge clk) begin
    if (ctl_q[4].gram_shift) begin
      gram_q <= acc_s5[0];
    end
  end

  for (genvar c = 0; c < SMO_CMAC_COLS; c++) begin : g_white
    assign white[c] = white_s5[c][c];
  end

  // Results
  always_comb begin
    cmac_seq_res = '0;
    cmac_seq_res.valid = is_mode(ctl_q[8].valid, ctl_q[8].mode, SMO_CMAC_MARK) ||
        (is_mode(ctl_q[8].valid, ctl_q[8].mode, SMO_CMAC_APPLY) && ctl_q[8].last);
    cmac_seq_res.tag = tag_q[8];
    cmac_seq_res.row_sum = row_sum_s8;
    cmac_seq_res.white_valid = is_mode(ctl_q[5].valid, ctl_q[5].mode, SMO_CMAC_WHITEN);
    cmac_seq_res.white_tag = tag_q[5];
    cmac_seq_res.white = white;
    cmac_seq_res.size_valid = is_mode(ctl_q[7].valid, ctl_q[7].mode, SMO_CMAC_WSIZE) &&
        ctl_q[7].last;
    cmac_seq_res.size_tag = tag_q[7];
    cmac_seq_res.row_mag = row_mag_q;
    cmac_seq_res.gram_valid = ctl_q[5].gram_shift;
    cmac_seq_res.gram = gram_q;
  end

endmodule
