// Issue stage of smo_seq and the array arbitration with smo_ssor. An
// operation chosen at the select stage reaches the array two cycles later,
// with its tile operand filled in on the way. smo_ssor's operations skip that
// pipeline and go onto seq_cmac_op in the cycle they are granted, so an
// accumulating one needs a slot that the select stage left empty two cycles
// before, while a readout shift rides on whatever the slot already holds.
module smo_seq_issue
  import smo_pkg::*;
  import smo_cmac_pkg::*;
  import smo_seq_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // select stage
    input  smo_seq_issue_t                                sel,
    input  logic                                          eng_sel_valid,
    input  logic                                          eng_acc_claim,
    output logic                                          ssor_reserve,
    output logic                                          ssor_acc_busy,
    input  smo_word8_t                                    tile_seq_chan_rd_data,
    // sign changes of each layer column over the engine's last Gram pass
    output logic           [SMO_LAYERS-1:0][SMO_IQ_W-2:0] gram_changes_q,
    // smo_ssor operations
    input  logic                                          ssor_seq_op_valid,
    output logic                                          seq_ssor_op_ready,
    input  smo_ssor_op_t                                  ssor_seq_op,
    // phase 2 holds the array
    input  logic                                          idft_grant,
    input  smo_cmac_op_t                                  idft_op,
    output logic                                          issue_idle,
    // array
    output smo_cmac_op_t                                  seq_cmac_op,
    output logic                                          seq_jobq_array_busy
);

  smo_seq_issue_t                 issue_q;
  logic                           issue_valid_q;
  logic                           issue_shift_q;
  logic                           issue_reserved_q;
  smo_cmac_op_t                   op_q;
  logic           [SMO_EXP_W-1:0] op_row_shift_q;
  logic           [SMO_EXP_W-1:0] op_col_shift_q;
  logic                           op_valid_q;
  logic                           op_shift_q;
  logic                           op_reserved_q;
  logic                           op_accumulates;
  logic                           issue_accumulates;
  logic                           slot_empty;
  logic                           pass_open_ok;
  logic                           ssor_owner_q;
  logic                           ssor_take;
  logic                           ssor_acc_grant;
  logic                           ssor_shift_grant;
  logic                           ssor_offer;
  logic           [          1:0] ssor_ahead;

  function automatic smo_word8_t shift_word(input smo_word8_t word,
                                            input logic [SMO_EXP_W-1:0] shift);
    smo_word8_t shifted;
    for (int c = 0; c < SMO_SAMPLES_PER_WORD; c++) begin
      shifted[c].re = word[c].re <<< shift;
      shifted[c].im = word[c].im <<< shift;
    end
    return shifted;
  endfunction

  // Bit k is set where bits k + 1 and k of a part differ. A column may be
  // shifted left by the leading zeros of the OR of this over all its parts.
  function automatic logic [SMO_IQ_W-2:0] sign_changes(input smo_cint16_t v);
    return (v.re[SMO_IQ_W-1:1] ^ v.re[SMO_IQ_W-2:0]) | (v.im[SMO_IQ_W-1:1] ^ v.im[SMO_IQ_W-2:0]);
  endfunction

  function automatic logic accumulates(input smo_cmac_mode_e mode);
    return mode == SMO_CMAC_GRAM || mode == SMO_CMAC_WSIZE || mode == SMO_CMAC_WLOAD ||
        (PRECODER && (mode == SMO_CMAC_TLOAD || mode == SMO_CMAC_NORM));
  endfunction

  // Accumulator ownership of smo_ssor, from its first granted operation to its free shift
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssor_owner_q <= 1'b0;
    end else if (ssor_take && ssor_seq_op.free) begin
      ssor_owner_q <= 1'b0;
    end else if (ssor_acc_grant) begin
      ssor_owner_q <= 1'b1;
    end
  end

  assign ssor_acc_busy = ssor_owner_q || issue_reserved_q || op_reserved_q;

  // Slot reservation. An accumulating operation that is offered and not
  // granted is still offered two cycles later, and one without last is
  // followed by at least one more, so we reserve no more slots than there
  // are operations known to come. A pass may only open while the engine
  // leaves the accumulators alone.
  assign ssor_offer = ssor_seq_op_valid && ssor_seq_op.accumulate;

  always_comb begin
    ssor_ahead = '0;
    if (ssor_offer) begin
      ssor_ahead = ssor_seq_op.last ? 2'd1 : 2'd2;
      if (ssor_acc_grant) begin
        ssor_ahead = ssor_ahead - 1'b1;
      end
    end
  end

  assign ssor_reserve = !eng_sel_valid && ssor_ahead > {1'b0, issue_reserved_q} &&
      (ssor_acc_busy || !eng_acc_claim);

  // Issue stage and operation register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
      issue_shift_q <= 1'b0;
      issue_reserved_q <= 1'b0;
      op_valid_q <= 1'b0;
      op_shift_q <= 1'b0;
      op_reserved_q <= 1'b0;
    end else begin
      issue_valid_q <= sel.op.valid;
      issue_shift_q <= sel.op.gram_shift;
      issue_reserved_q <= ssor_reserve;
      op_valid_q <= issue_valid_q;
      op_shift_q <= issue_shift_q;
      op_reserved_q <= issue_reserved_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sel.op.valid) begin
      issue_q <= sel;
    end
  end

  // Column sizes. The engine's Gram pass reads each port of every layer once
  // from the transposer, which holds the words as the whitening wrote them
  // back (or as the channel copy read them). Its row operands here give each
  // column's largest part from a register, off the tile read path and without
  // another load on the engine's grant. smo_ssor's products never pass here.
  always_ff @(posedge clk) begin
    if (issue_valid_q && issue_q.op.mode == SMO_CMAC_GRAM) begin
      for (int j = 0; j < SMO_LAYERS; j++) begin
        gram_changes_q[j] <= (issue_q.op.first ? '0 : gram_changes_q[j]) |
            sign_changes(issue_q.op.row_data[j]);
      end
    end
  end

  // The column shift of a weight pass is applied after the operation register,
  // so that the tile read data keeps its path into it unchanged. Only the
  // transposed load takes the channel word on the rows with a shift.
  always_ff @(posedge clk) begin
    if (issue_valid_q) begin
      op_q <= issue_q.op;
      op_row_shift_q <= '0;
      op_col_shift_q <= '0;
      if (issue_q.row_source == SMO_SEQ_SRC_TILE) begin
        op_q.row_data  <= tile_seq_chan_rd_data;
        op_row_shift_q <= PRECODER ? issue_q.tile_shift : '0;
      end
      if (issue_q.col_source == SMO_SEQ_SRC_TILE) begin
        op_q.col_data  <= tile_seq_chan_rd_data;
        op_col_shift_q <= issue_q.tile_shift;
      end
    end
  end

  // Grant. A reserved slot takes any operation; an empty slot takes one of a
  // pass already open; an operation that does not accumulate in the CMACs
  // takes a shift alongside.
  assign op_accumulates = op_valid_q && accumulates(op_q.mode);
  assign issue_accumulates = issue_valid_q && accumulates(issue_q.op.mode);

  // An empty slot may also open a pass, when the engine neither claims the
  // accumulators now nor has an accumulating operation or a shift one cycle
  // from the array. This saves the two-cycle reservation at each pass start
  // while the array is otherwise idle.
  assign slot_empty = !op_valid_q && !op_shift_q;
  assign pass_open_ok = !eng_acc_claim && !issue_accumulates && !issue_shift_q;
  assign seq_ssor_op_ready = !idft_grant && (op_reserved_q ||
      (slot_empty && (ssor_owner_q || pass_open_ok)) ||
      (ssor_owner_q && !op_accumulates && !op_shift_q && !ssor_seq_op.accumulate));
  assign ssor_take = ssor_seq_op_valid && seq_ssor_op_ready;
  assign ssor_acc_grant = ssor_take && ssor_seq_op.accumulate;
  assign ssor_shift_grant = ssor_take && !ssor_seq_op.accumulate && ssor_seq_op.shift;

  always_comb begin
    seq_cmac_op = op_q;
    seq_cmac_op.row_data = shift_word(op_q.row_data, op_row_shift_q);
    seq_cmac_op.col_data = shift_word(op_q.col_data, op_col_shift_q);
    seq_cmac_op.valid = op_valid_q;
    seq_cmac_op.gram_shift = op_shift_q;
    if (ssor_acc_grant) begin
      seq_cmac_op = '0;
      seq_cmac_op.valid = 1'b1;
      seq_cmac_op.mode = SMO_CMAC_GRAM;
      seq_cmac_op.first = ssor_seq_op.first;
      seq_cmac_op.last = ssor_seq_op.last;
      seq_cmac_op.row_data = ssor_seq_op.row_data;
      seq_cmac_op.col_data = ssor_seq_op.col_data;
    end
    if (ssor_shift_grant) begin
      seq_cmac_op.gram_shift = 1'b1;
    end
    if (idft_grant) begin
      seq_cmac_op = idft_op;
    end
  end

  assign issue_idle = !issue_valid_q && !issue_shift_q && !issue_reserved_q && !op_valid_q &&
      !op_shift_q && !op_reserved_q && !ssor_owner_q;

  assign seq_jobq_array_busy = seq_cmac_op.valid && seq_cmac_op.mode != SMO_CMAC_MARK;

endmodule
