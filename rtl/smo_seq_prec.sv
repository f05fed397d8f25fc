// Precoding part of the engine of smo_seq. It copies a precoding PRB's
// channel words into the transposer and forms the operands of its transposed
// load. After the load it runs the NORM pass and its readout, sends the
// per-layer norms to smo_prec, and scales the weight registers by the answer
// with TSCALE before the back hands the PRB to the apply.
module smo_seq_prec
  import smo_pkg::*;
  import smo_cmac_pkg::*;
  import smo_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // channel copy
    input logic copy_go,
    input logic [SMO_LAYER_W-1:0] copy_col,
    input logic copy_bank,
    output logic copy_valid_q,
    output logic [SMO_LAYER_W-1:0] copy_col_q,
    output logic copy_bank_q,
    // the back's PRB and its transposed load
    input logic start,
    input smo_slot_t slot,
    input logic [SMO_PRB_W-1:0] prb,
    input logic [SMO_LAYER_CNT_W-1:0] n_layers,
    input smo_cint16_t [SMO_LAYERS-1:0][SMO_LAYERS-1:0] m_rows,
    input logic [SMO_LAYER_W-1:0] load_col,
    input logic [SMO_LAYERS-1:0][SMO_CMAC_SHIFT_W-1:0] row_shift,
    output smo_cint16_t [SMO_CMAC_COLS-1:0] load_col_data,
    output logic [SMO_CMAC_ROWS-1:0][SMO_CMAC_SHIFT_W-1:0] load_row_shift,
    // array
    input logic acc_go,
    input logic ssor_acc_busy,
    input logic gram_valid,
    input smo_cacc_t [SMO_CMAC_COLS-1:0] gram,
    output logic done,
    output logic op_go,
    output logic holds_issue,
    output logic acc_claim,
    output logic shift,
    output smo_cmac_op_t op,
    // smo_prec
    output logic seq_prec_norm_valid,
    input logic seq_prec_norm_ready,
    output smo_prec_norm_t seq_prec_norm,
    input logic prec_seq_scale_valid,
    output logic prec_seq_scale_ready,
    input smo_prec_scale_t prec_seq_scale
);

  localparam int unsigned ROWS = SMO_LAYERS;
  localparam int unsigned COLS = SMO_SAMPLES_PER_WORD;
  localparam int unsigned WORDS = SMO_WORDS_PER_RE;
  localparam int unsigned WAIT_W = 3;
  localparam int unsigned MARGIN_W = SMO_LAYER_CNT_W + 2;
  // Cycles between the last select of a transposed load and the first select that reads it
  localparam logic [WAIT_W-1:0] LOAD_WAIT = WAIT_W'(SMO_CMAC_TLOAD_WR_LAT - 1);

  typedef enum logic [2:0] {
    PREC_IDLE,
    PREC_NORM,
    PREC_READ,
    PREC_SEND,
    PREC_GET,
    PREC_SCALE
  } prec_e;

  prec_e                                         state_q;
  logic  [                1:0]                   word_q;
  logic  [         WAIT_W-1:0]                   wait_q;
  logic  [       MARGIN_W-1:0]                   margin;
  logic                                          norm_go;
  logic                                          scale_go;
  logic  [SMO_LAYER_CNT_W-1:0]                   shifts_q;
  logic  [SMO_LAYER_CNT_W-1:0]                   rows_q;
  logic  [           COLS-1:0][  SMO_NORM_W-1:0] norm_q;
  logic                                          gram_valid_q;
  logic                                          norm_add;
  logic  [           COLS-1:0][  SMO_NORM_W-1:0] addend_q;
  logic  [           COLS-1:0][SMO_PREC_Q_W-1:0] scale_q_q;
  logic  [           COLS-1:0][SMO_PREC_T_W-1:0] scale_t_q;

  // Channel copy: the tile's read data arrives one cycle after the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_q <= 1'b0;
    end else begin
      copy_valid_q <= copy_go;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_go) begin
      copy_col_q  <= copy_col;
      copy_bank_q <= copy_bank;
    end
  end

  // Transposed load operands: column j of M on the columns, none at or above L
  always_comb begin
    for (int c = 0; c < COLS; c++) begin
      load_col_data[c]  = c < int'(n_layers) ? m_rows[c][load_col] : '0;
      load_row_shift[c] = c < int'(n_layers) ? row_shift[c] : '0;
    end
  end

  // Register k was last loaded (3 - k) * L selects before register 3, so its
  // NORM may go once the wait for register 3 is down to that margin.
  always_comb begin
    unique case (word_q)
      2'd0: margin = MARGIN_W'({n_layers, 1'b0}) + MARGIN_W'(n_layers);
      2'd1: margin = MARGIN_W'({n_layers, 1'b0});
      2'd2: margin = MARGIN_W'(n_layers);
      default: margin = '0;
    endcase
  end

  assign norm_go = state_q == PREC_NORM && MARGIN_W'(wait_q) <= margin && acc_go;
  assign scale_go = state_q == PREC_SCALE && !ssor_acc_busy;
  assign op_go = norm_go || scale_go;
  assign holds_issue = norm_go || state_q == PREC_SCALE;
  assign acc_claim = state_q == PREC_NORM || state_q == PREC_READ;
  assign done = scale_go && word_q == 2'(WORDS - 1);
  assign shift = state_q == PREC_READ && shifts_q != SMO_LAYER_CNT_W'(ROWS);

  // Steps after the load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= PREC_IDLE;
      word_q   <= '0;
      wait_q   <= '0;
      shifts_q <= '0;
      rows_q   <= '0;
    end else begin
      if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end
      unique case (state_q)
        PREC_IDLE: begin
          word_q <= '0;
          if (start) begin
            wait_q  <= LOAD_WAIT;
            state_q <= PREC_NORM;
          end
        end
        PREC_NORM: begin
          shifts_q <= '0;
          rows_q   <= '0;
          if (norm_go) begin
            word_q <= word_q + 1'b1;
            if (word_q == 2'(WORDS - 1)) begin
              state_q <= PREC_READ;
            end
          end
        end
        PREC_READ: begin
          if (shifts_q != SMO_LAYER_CNT_W'(ROWS)) begin
            shifts_q <= shifts_q + 1'b1;
          end
          if (gram_valid_q && rows_q != SMO_LAYER_CNT_W'(ROWS)) begin
            rows_q <= rows_q + 1'b1;
          end
          if (rows_q == SMO_LAYER_CNT_W'(ROWS)) begin
            state_q <= PREC_SEND;
          end
        end
        PREC_SEND: begin
          if (seq_prec_norm_ready) begin
            state_q <= PREC_GET;
          end
        end
        PREC_GET: begin
          if (prec_seq_scale_valid) begin
            state_q <= PREC_SCALE;
          end
        end
        PREC_SCALE: begin
          if (scale_go) begin
            word_q <= word_q + 1'b1;
            if (word_q == 2'(WORDS - 1)) begin
              state_q <= PREC_IDLE;
            end
          end
        end
        default: state_q <= PREC_IDLE;
      endcase
    end
  end

  // Each readout row adds its CMACs' |W16|^2 terms to the column's norm. The
  // accumulators are exact and never negative here, so their low bits are the
  // value. A row is registered before its add, as zero when it is not counted,
  // so the sums add every cycle. The readout register straight into the add
  // missed 480 MHz by 277 ps, and the row count in front of it by 309 ps.
  assign norm_add = gram_valid &&
      ((state_q == PREC_NORM && norm_go && word_q == 2'(WORDS - 1)) ||
       (state_q == PREC_READ && rows_q != SMO_LAYER_CNT_W'(ROWS) &&
        !(gram_valid_q && rows_q == SMO_LAYER_CNT_W'(ROWS - 1))));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_valid_q <= 1'b0;
    end else begin
      gram_valid_q <= gram_valid;
    end
  end

  for (genvar c = 0; c < COLS; c++) begin : g_norm
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        addend_q[c] <= '0;
      end else begin
        addend_q[c] <= norm_add ? gram[c].re[SMO_NORM_W-1:0] : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (state_q == PREC_NORM) begin
        norm_q[c] <= '0;
      end else begin
        norm_q[c] <= norm_q[c] + addend_q[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prec_seq_scale_valid && prec_seq_scale_ready) begin
      scale_q_q <= prec_seq_scale.q;
      scale_t_q <= prec_seq_scale.t;
    end
  end

  // Norm item
  always_comb begin
    seq_prec_norm = '0;
    seq_prec_norm.slot = slot;
    seq_prec_norm.prb = prb;
    seq_prec_norm.n_layers = n_layers;
    for (int c = 0; c < COLS; c++) begin
      seq_prec_norm.norm[c] = c < int'(n_layers) ? norm_q[c] : '0;
    end
  end

  assign seq_prec_norm_valid  = state_q == PREC_SEND;
  assign prec_seq_scale_ready = state_q == PREC_GET;

  // NORM and TSCALE operations
  always_comb begin
    op = '0;
    op.mode = SMO_CMAC_NORM;
    op.valid = norm_go;
    op.first = word_q == '0;
    op.last = word_q == 2'(WORDS - 1);
    op.reg_sel = word_q;
    if (state_q == PREC_SCALE) begin
      op.mode  = SMO_CMAC_TSCALE;
      op.valid = scale_go;
      op.first = 1'b1;
      op.last  = 1'b1;
      for (int c = 0; c < COLS; c++) begin
        op.col_data[c].re = SMO_IQ_W'(scale_q_q[c]);
        op.row_shift[c]   = SMO_CMAC_SHIFT_W'(scale_t_q[c]);
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // scale items come in the order of the norms, which the checker asserts
  logic unused_scale;
  assign unused_scale = ^{prec_seq_scale.slot, prec_seq_scale.prb};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
