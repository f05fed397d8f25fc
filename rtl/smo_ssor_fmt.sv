// Readout and normalization of SSOR passes. The rows of a pass arrive a fixed latency after their shifts are
// granted (or after the row strobes of an add step). Each entry is the exact sum of the first term (the product,
// or a stored matrix for an add step) and the second term, with an exponent per entry. The exponent of nrm
// depends on the whole matrix (or row), so every row waits in a buffer until the last one is in, and is then
// rounded to 16 bits, one row a cycle, into the matrix store.
//
// The buffer keeps each entry as 18-bit parts scaled to the entry's own leading bit, truncated toward minus
// infinity. The final exponent puts that leading bit at least two places below bit 15, so the half-up rounding
// of the truncated value gives the same integer as that of the exact one.
module smo_ssor_fmt
  import smo_pkg::*;
  import smo_ssor_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    // passes as they start, and a strobe for every row
    input  logic                                          issue_fmt_pass_valid,
    input  ssor_pass_t                                    issue_fmt_pass,
    input  logic                                          issue_fmt_row,
    // array results, matrix store and PRB values for the terms
    input  smo_cmac_pkg::smo_cmac_res_t                   cmac_seq_res,
    input  ssor_mat16_t                 [  SSOR_MATS-1:0] store_mat,
    input  ssor_exps_t                  [  SSOR_MATS-1:0] store_mat_exp,
    input  ssor_row16_t                 [  SSOR_VECS-1:0] store_vec,
    input  ssor_exps_t                  [  SSOR_VECS-1:0] store_vec_exp,
    input  ssor_prb_t                                     ctl_fmt_prb,
    // rows of the result to the store
    output logic                                          fmt_store_wr_valid,
    output ssor_mat_t                                     fmt_store_wr_mat,
    output logic                        [SMO_LAYER_W-1:0] fmt_store_wr_row,
    output ssor_row16_t                                   fmt_store_wr_data,
    output ssor_exp_t                                     fmt_store_wr_exp,
    // diagonal entries of the exact product
    output logic                                          fmt_cap_valid,
    output logic                                          fmt_cap_index,
    output logic                        [SMO_LAYER_W-1:0] fmt_cap_layer,
    output logic signed                 [  SMO_ACC_W-1:0] fmt_cap_value,
    output ssor_exp_t                                     fmt_cap_exp,
    // a pass is written back
    output logic                                          fmt_ctl_done_valid,
    output ssor_chain_t                                   fmt_ctl_done_chain,
    // the first row of a result is written
    output logic                                          fmt_ctl_first_valid,
    output ssor_mat_t                                     fmt_ctl_first_mat,
    // readout rows expected from the array, for the checker
    output logic                                          fmt_row_due
);

  import smo_cmac_pkg::*;

  localparam ssor_exp_t EYE_EXP = 10'sd14;
  localparam ssor_exp_t OMEGA_EXP = 10'sd7;
  localparam logic signed [SMO_IQ_W-1:0] EYE_VALUE = 16'sd16384;
  localparam int unsigned QUEUE = 3;
  localparam ssor_exp_t NO_TOP = -10'sd512;

  ssor_pass_t [            QUEUE-1:0] queue_q;
  logic       [                  1:0] queue_count_q;
  logic       [SMO_CMAC_GRAM_LAT-1:0] due_q;
  logic       [      SMO_LAYER_W-1:0] row_q;
  logic                               row_take;
  logic                               row_last;
  ssor_pass_t                         head;
  ssor_prb_t                          prb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
    end else begin
      due_q <= {due_q[SMO_CMAC_GRAM_LAT-2:0], issue_fmt_row};
    end
  end

  assign row_take = due_q[SMO_CMAC_GRAM_LAT-1];
  assign fmt_row_due = row_take && head.step.kind == SSOR_STEP_PASS;
  assign head = queue_q[0];
  assign prb = ctl_fmt_prb;
  assign row_last = row_take && row_q == 3'(SMO_LAYERS - 1);

  // Pass queue: pushed at the start, popped when the last row arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      row_q <= '0;
    end else begin
      if (row_take) row_q <= row_q + 3'd1;
      queue_count_q <= queue_count_q + 2'(issue_fmt_pass_valid) - 2'(row_last);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < QUEUE; i++) begin
      automatic int unsigned count = 32'(queue_count_q) - 32'(row_last);
      if (row_last && i + 1 < QUEUE) queue_q[i] <= queue_q[i+1];
      if (issue_fmt_pass_valid && i == count) queue_q[i] <= issue_fmt_pass;
    end
  end

  // Terms of row a of the stored operands. Each reads only the fields of its source kind.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic masked(input ssor_mask_e mask, input int unsigned row,
                                  input int unsigned col);
    unique case (mask)
      SSOR_MASK_LOWER: return row <= col;
      SSOR_MASK_OFFDIAG: return row == col;
      default: return 1'b0;
    endcase
  endfunction

  function automatic smo_cint16_t term_value(input ssor_src_t source, input int unsigned row,
                                             input int unsigned col, input ssor_mat16_t plain,
                                             input ssor_mat16_t herm, input ssor_row16_t vec,
                                             input ssor_prb_t values);
    smo_cint16_t value;
    value = '0;
    unique case (source.kind)
      SSOR_SRC_MAT:
      value = source.herm ? '{re: herm[col][row].re, im: -herm[col][row].im} : plain[row][col];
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

  function automatic ssor_exp_t term_exp(input ssor_src_t source, input int unsigned row,
                                         input int unsigned col, input ssor_exps_t plain_exp,
                                         input ssor_exps_t herm_exp, input ssor_exps_t vec_exp);
    unique case (source.kind)
      SSOR_SRC_MAT: return source.herm ? herm_exp[col] : plain_exp[row];
      SSOR_SRC_VEC: return vec_exp[row];
      SSOR_SRC_EYE: return EYE_EXP;
      SSOR_SRC_OMEGA: return OMEGA_EXP;
      default: return '0;
    endcase
  endfunction

  function automatic ssor_exp_t adjust_exp(input ssor_adjust_e adjust, input int unsigned row,
                                           input int unsigned col, input ssor_prb_t values);
    ssor_exp_t two_e;
    two_e = ssor_exp_t'(2 * values.exponent);
    unique case (adjust)
      SSOR_ADJ_COLSHIFT: return two_e - ssor_exp_t'(2 * $signed(values.shift[col]));
      SSOR_ADJ_MOUT:
      return ssor_exp_t'(21) - two_e + ssor_exp_t'($signed(
          values.shift[row]
      )) + ssor_exp_t'($signed(
          values.shift[col]
      )) + ssor_exp_t'(values.col_shift[col]);
      default: return '0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 1: operands of the row
  typedef struct packed {
    logic                   valid;
    logic                   last;
    logic [SMO_LAYER_W-1:0] row;
  } stage_t;

  stage_t s1_q;
  stage_t s2_q;
  stage_t s3_q;
  ssor_pass_t s1_pass_q;
  ssor_pass_t s2_pass_q;
  ssor_pass_t s3_pass_q;

  smo_cacc_t [SMO_LAYERS-1:0] first;
  ssor_exps_t first_exp;
  smo_cint16_t [SMO_LAYERS-1:0] second;
  ssor_exps_t second_exp;

  always_comb begin
    for (int unsigned b = 0; b < SMO_LAYERS; b++) begin
      automatic ssor_src_t   term0 = head.step.term0;
      automatic ssor_src_t   term1 = head.step.term1;
      automatic smo_cint16_t stored;
      if (head.step.kind == SSOR_STEP_PASS) begin
        first[b] = cmac_seq_res.gram[b];
        first_exp[b] = head.x_exp[row_q] + head.y_exp[b];
      end else begin
        stored = term_value(
          term0,
          32'(row_q),
          b,
          ssor_pick(
            store_mat, term0.id, SSOR_T0_PLAIN
          ),
          ssor_pick(
            store_mat, term0.id, SSOR_T0_HERM
          ),
          store_vec[term0.id[SSOR_VEC_W-1:0]],
          prb
        );
        first[b].re = SMO_ACC_W'(stored.re);
        first[b].im = SMO_ACC_W'(stored.im);
        first_exp[b] = term_exp(
          term0,
          32'(row_q),
          b,
          ssor_pick_exp(
            store_mat_exp, term0.id, SSOR_T0_PLAIN
          ),
          ssor_pick_exp(
            store_mat_exp, term0.id, SSOR_T0_HERM
          ),
          store_vec_exp[term0.id[SSOR_VEC_W-1:0]]
        );
      end
      first_exp[b] = first_exp[b] + adjust_exp(head.step.adjust, 32'(row_q), b, prb);
      second[b] = term_value(
        term1,
        32'(row_q),
        b,
        ssor_pick(
          store_mat, term1.id, SSOR_T1_PLAIN
        ),
        ssor_pick(
          store_mat, term1.id, SSOR_T1_HERM
        ),
        store_vec[term1.id[SSOR_VEC_W-1:0]],
        prb
      );
      second_exp[b] = term_exp(
        term1,
        32'(row_q),
        b,
        ssor_pick_exp(
          store_mat_exp, term1.id, SSOR_T1_PLAIN
        ),
        ssor_pick_exp(
          store_mat_exp, term1.id, SSOR_T1_HERM
        ),
        store_vec_exp[term1.id[SSOR_VEC_W-1:0]]
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
    end else begin
      s1_q <= '{valid: row_take, last: row_last, row: row_q};
      s2_q <= s1_q;
      s3_q <= s2_q;
    end
  end

  // Signs, and the larger exponent of each entry with the shift of each term to it. A term that is zero takes
  // the other's exponent, so that a zero never widens the sum.
  smo_cacc_t   [SMO_LAYERS-1:0]      s1_first_q;
  smo_cint16_t [SMO_LAYERS-1:0]      s1_second_q;
  ssor_exps_t                        s1_exp_q;
  logic        [SMO_LAYERS-1:0][5:0] s1_first_shift_q;
  logic        [SMO_LAYERS-1:0][5:0] s1_second_shift_q;
  logic        [SMO_LAYERS-1:0]      s1_swap_q;

  always_ff @(posedge clk) begin
    if (row_take) begin
      s1_pass_q <= head;
      for (int unsigned b = 0; b < SMO_LAYERS; b++) begin
        automatic logic first_zero = first[b] == '0;
        automatic logic second_zero = second[b] == '0;
        automatic ssor_exp_t e = first_exp[b];
        automatic ssor_exp_t first_shift;
        automatic ssor_exp_t second_shift;
        automatic logic second_larger = first_zero || (!second_zero && second_exp[b] > e);
        if (second_larger) e = second_exp[b];
        if (second_zero) e = first_exp[b];
        first_shift  = e - first_exp[b];
        second_shift = e - second_exp[b];
        s1_exp_q[b] <= e;
        s1_swap_q[b] <= second_larger;
        s1_first_shift_q[b] <= (first_zero || first_shift > 10'sd63) ? 6'd63 : 6'(first_shift);
        s1_second_shift_q[b] <= (second_zero || second_shift > 10'sd63) ? 6'd63 : 6'(second_shift);
        s1_first_q[b] <= first[b];
        s1_second_q[b] <= second[b];
        if (head.step.prod_negate || head.step.term0.negate) begin
          s1_first_q[b].re <= -first[b].re;
          s1_first_q[b].im <= -first[b].im;
        end
        if (head.step.term1.negate) begin
          s1_second_q[b].re <= -second[b].re;
          s1_second_q[b].im <= -second[b].im;
        end
      end
    end
  end

  // Diagonal capture of the exact product
  assign fmt_cap_valid = row_take && head.step.capture != SSOR_CAP_NONE;
  assign fmt_cap_index = head.step.capture == SSOR_CAP_V;
  assign fmt_cap_layer = row_q;
  assign fmt_cap_value = cmac_seq_res.gram[row_q].re;
  assign fmt_cap_exp   = first_exp[row_q];

  // Stage 2: the term at the larger exponent as it is, and the other one shifted to that exponent. The term at
  // the larger exponent has shift 0 (or both are zero), so one shifter per part does.
  smo_cacc_t   [SMO_LAYERS-1:0] s2_kept_q;
  ssor_cwide_t [SMO_LAYERS-1:0] s2_moved_q;
  ssor_exps_t                   s2_exp_q;

  always_ff @(posedge clk) begin
    if (s1_q.valid) begin
      s2_pass_q <= s1_pass_q;
      s2_exp_q  <= s1_exp_q;
      for (int unsigned b = 0; b < SMO_LAYERS; b++) begin
        automatic smo_cacc_t widened;
        automatic smo_cacc_t kept;
        automatic smo_cacc_t moved;
        automatic logic [5:0] shift;
        widened.re = SMO_ACC_W'(s1_second_q[b].re);
        widened.im = SMO_ACC_W'(s1_second_q[b].im);
        kept = s1_swap_q[b] ? widened : s1_first_q[b];
        moved = s1_swap_q[b] ? s1_first_q[b] : widened;
        shift = s1_swap_q[b] ? s1_first_shift_q[b] : s1_second_shift_q[b];
        s2_kept_q[b] <= kept;
        s2_moved_q[b].re <= ssor_wide_t'(moved.re) <<< shift;
        s2_moved_q[b].im <= ssor_wide_t'(moved.im) <<< shift;
      end
    end
  end

  // Stage 3: the exact sum. The bits above the kept term's 40 are added for both carries out of the lower
  // bits, which then select one, so the carry does not ripple through all 64 bits.
  ssor_cwide_t [SMO_LAYERS-1:0] s3_sum_q;
  ssor_exps_t s3_exp_q;

  function automatic ssor_wide_t exact_sum(input logic signed [SMO_ACC_W-1:0] kept,
                                           input ssor_wide_t moved);
    localparam int unsigned HIGH_W = SSOR_WIDE_W - SMO_ACC_W;
    logic [SMO_ACC_W:0] low;
    logic [ HIGH_W-1:0] high;
    logic [ HIGH_W-1:0] high_carry;
    low = {1'b0, kept} + {1'b0, moved[SMO_ACC_W-1:0]};
    high = moved[SSOR_WIDE_W-1:SMO_ACC_W] + {HIGH_W{kept[SMO_ACC_W-1]}};
    high_carry = moved[SSOR_WIDE_W-1:SMO_ACC_W] + {HIGH_W{kept[SMO_ACC_W-1]}} + HIGH_W'(1);
    return {low[SMO_ACC_W] ? high_carry : high, low[SMO_ACC_W-1:0]};
  endfunction

  always_ff @(posedge clk) begin
    if (s2_q.valid) begin
      s3_pass_q <= s2_pass_q;
      s3_exp_q  <= s2_exp_q;
      for (int unsigned b = 0; b < SMO_LAYERS; b++) begin
        s3_sum_q[b].re <= exact_sum(s2_kept_q[b].re, s2_moved_q[b].re);
        s3_sum_q[b].im <= exact_sum(s2_kept_q[b].im, s2_moved_q[b].im);
      end
    end
  end

  // Stage 4: bit lengths of the parts that nrm looks at (the lower triangle of a symmetrized pass)
  stage_t s4_q;
  ssor_pass_t s4_pass_q;
  ssor_cwide_t [SMO_LAYERS-1:0] s4_sum_q;
  ssor_exps_t s4_exp_q;
  logic [SMO_LAYERS-1:0][SSOR_LEN_W-1:0] s4_length_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_q <= '0;
    end else begin
      s4_q <= s3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_q.valid) begin
      s4_pass_q <= s3_pass_q;
      s4_sum_q  <= s3_sum_q;
      s4_exp_q  <= s3_exp_q;
      for (int unsigned b = 0; b < SMO_LAYERS; b++) begin
        automatic logic [SSOR_WIDE_W-1:0] magnitude = ssor_magnitude(s3_sum_q[b].re);
        if (!(s3_pass_q.step.sym && 3'(b) == s3_q.row)) magnitude |= ssor_magnitude(s3_sum_q[b].im);
        if (s3_pass_q.step.sym && 3'(b) > s3_q.row) magnitude = '0;
        s4_length_q[b] <= ssor_bitlen(magnitude);
      end
    end
  end

  // Stage 5: the row into the buffer, each entry scaled to its own leading bit, with the largest
  // floor(log2 |v|) + 1 of the row
  localparam int unsigned BUF_FRAC = SSOR_BUF_W - 1;
  localparam logic signed [SSOR_BUF_W-1:0] BUF_MAX = {1'b0, {(SSOR_BUF_W - 1) {1'b1}}};
  localparam logic signed [SSOR_BUF_W-1:0] BUF_MIN = {1'b1, {(SSOR_BUF_W - 1) {1'b0}}};

  // floor(value * 2^(BUF_FRAC - length)) in SSOR_BUF_W bits, saturated. A part that nrm does not look at can
  // exceed its entry's leading bit and is saturated here; it is never read.
  function automatic logic signed [SSOR_BUF_W-1:0] to_buffer(input ssor_wide_t value,
                                                             input logic [SSOR_LEN_W-1:0] length);
    ssor_wide_t scaled;
    if (length > SSOR_LEN_W'(BUF_FRAC)) scaled = value >>> (length - SSOR_LEN_W'(BUF_FRAC));
    else scaled = value <<< (SSOR_LEN_W'(BUF_FRAC) - length);
    if (scaled > ssor_wide_t'(BUF_MAX)) return BUF_MAX;
    if (scaled < ssor_wide_t'(BUF_MIN)) return BUF_MIN;
    return scaled[SSOR_BUF_W-1:0];
  endfunction

  function automatic logic lost_bits(input ssor_wide_t value, input logic [SSOR_LEN_W-1:0] length);
    ssor_wide_t mask;
    if (length <= SSOR_LEN_W'(BUF_FRAC)) return 1'b0;
    mask = ~({SSOR_WIDE_W{1'b1}} << (length - SSOR_LEN_W'(BUF_FRAC)));
    return |(value & mask);
  endfunction

  ssor_buf_t [SMO_LAYERS-1:0][SMO_LAYERS-1:0] rows_q;
  ssor_exp_t [SMO_LAYERS-1:0] row_top_q;
  ssor_exp_t matrix_top_q;
  ssor_exp_t row_top;
  ssor_exps_t s4_top;

  always_comb begin
    row_top = NO_TOP;
    for (int unsigned b = 0; b < SMO_LAYERS; b++) begin
      s4_top[b] = ssor_exp_t'(s4_length_q[b]) - s4_exp_q[b];
      if (s4_length_q[b] != '0 && s4_top[b] > row_top) row_top = s4_top[b];
    end
  end

  always_ff @(posedge clk) begin
    if (s4_q.valid) begin
      for (int unsigned b = 0; b < SMO_LAYERS; b++) begin
        rows_q[s4_q.row][b] <= '{
            top: s4_top[b],
            im_sticky: lost_bits(s4_sum_q[b].im, s4_length_q[b]),
            im: to_buffer(s4_sum_q[b].im, s4_length_q[b]),
            re: to_buffer(s4_sum_q[b].re, s4_length_q[b])
        };
      end
      row_top_q[s4_q.row] <= row_top;
      matrix_top_q <= (s4_q.row == '0 || row_top > matrix_top_q) ? row_top : matrix_top_q;
    end
  end

  // Rounding from the cycle after the last row is in, one row a cycle: the exponent of every row first, then
  // for each row the entries (transposed for a symmetrized pass) with their shifts, and then the half-up
  // rounding with the write
  localparam int unsigned ROUND_SHIFT_MAX = SSOR_BUF_W + 2;
  localparam int unsigned ROUND_SHIFT_W = $clog2(ROUND_SHIFT_MAX + 1);

  function automatic logic signed [SMO_IQ_W-1:0] round_entry(
      input logic signed [SSOR_BUF_W:0] value, input logic [ROUND_SHIFT_W-1:0] shift);
    logic signed [SSOR_BUF_W:0] half;
    logic signed [SSOR_BUF_W:0] rounded;
    if (shift == '0) begin
      rounded = value;
    end else begin
      half = value >>> (shift - 1'b1);
      rounded = (half + (SSOR_BUF_W + 1)'(1)) >>> 1;
    end
    if (rounded > (SSOR_BUF_W + 1)'(32767)) return 16'sd32767;
    if (rounded < -(SSOR_BUF_W + 1)'(32767)) return -16'sd32767;
    return rounded[SMO_IQ_W-1:0];
  endfunction

  logic rnd_active_q;
  logic [SMO_LAYER_W-1:0] rnd_row_q;
  ssor_pass_t rnd_pass_q;
  ssor_exps_t rnd_row_exp_q;
  logic s5_last_q;
  logic sel_valid_q;
  logic [SMO_LAYER_W-1:0] sel_row_q;
  ssor_exp_t sel_exp_q;
  ssor_chain_t sel_chain_q;
  ssor_mat_t sel_mat_q;
  logic signed [SMO_LAYERS-1:0][SSOR_BUF_W:0] sel_re_q;
  logic signed [SMO_LAYERS-1:0][SSOR_BUF_W:0] sel_im_q;
  logic [SMO_LAYERS-1:0][ROUND_SHIFT_W-1:0] sel_shift_q;
  logic wr_valid_q;
  logic [SMO_LAYER_W-1:0] wr_row_q;
  ssor_exp_t wr_exp_q;
  ssor_chain_t wr_chain_q;
  ssor_mat_t wr_mat_q;
  ssor_row16_t wr_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_last_q <= 1'b0;
      rnd_active_q <= 1'b0;
      rnd_row_q <= '0;
      sel_valid_q <= 1'b0;
      wr_valid_q <= 1'b0;
    end else begin
      s5_last_q   <= s4_q.valid && s4_q.last;
      sel_valid_q <= rnd_active_q;
      wr_valid_q  <= sel_valid_q;
      if (s5_last_q) begin
        rnd_active_q <= 1'b1;
        rnd_row_q <= '0;
      end else if (rnd_active_q) begin
        rnd_row_q <= rnd_row_q + 3'd1;
        if (rnd_row_q == 3'(SMO_LAYERS - 1)) rnd_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s4_q.valid && s4_q.last) rnd_pass_q <= s4_pass_q;
    if (s5_last_q) begin
      for (int unsigned r = 0; r < SMO_LAYERS; r++) begin
        automatic ssor_exp_t top = rnd_pass_q.step.row_norm ? row_top_q[r] : matrix_top_q;
        rnd_row_exp_q[r] <= (top == NO_TOP) ? '0 : ssor_exp_t'(15) - top;
      end
    end
  end

  // The shift of an entry is 17 - top - e, at least 2 for every part nrm looks at. Zero entries and parts that
  // are never read may give any shift, which is clamped.
  always_ff @(posedge clk) begin
    if (rnd_active_q) begin
      sel_row_q   <= rnd_row_q;
      sel_exp_q   <= rnd_row_exp_q[rnd_row_q];
      sel_chain_q <= rnd_pass_q.chain;
      sel_mat_q   <= rnd_pass_q.step.dst;
      for (int unsigned b = 0; b < SMO_LAYERS; b++) begin
        automatic ssor_buf_t value = rows_q[rnd_row_q][b];
        automatic logic signed [SSOR_BUF_W:0] im = (SSOR_BUF_W + 1)'(value.im);
        automatic ssor_exp_t shift;
        // the conjugate of a truncated part is truncated again: -floor(x) - 1 when bits were lost
        if (rnd_pass_q.step.sym && 3'(b) > rnd_row_q) begin
          value = rows_q[b][rnd_row_q];
          im = -(SSOR_BUF_W + 1)'(value.im) - (SSOR_BUF_W + 1)'(value.im_sticky);
        end
        if (rnd_pass_q.step.sym && 3'(b) == rnd_row_q) im = '0;
        shift = ssor_exp_t'(BUF_FRAC) - value.top - rnd_row_exp_q[rnd_row_q];
        if (shift > ssor_exp_t'(ROUND_SHIFT_MAX)) shift = ssor_exp_t'(ROUND_SHIFT_MAX);
        if (shift < 0) shift = '0;
        sel_re_q[b] <= (SSOR_BUF_W + 1)'(value.re);
        sel_im_q[b] <= im;
        sel_shift_q[b] <= ROUND_SHIFT_W'(shift);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sel_valid_q) begin
      wr_row_q   <= sel_row_q;
      wr_exp_q   <= sel_exp_q;
      wr_chain_q <= sel_chain_q;
      wr_mat_q   <= sel_mat_q;
      for (int unsigned b = 0; b < SMO_LAYERS; b++) begin
        wr_data_q[b].re <= round_entry(sel_re_q[b], sel_shift_q[b]);
        wr_data_q[b].im <= round_entry(sel_im_q[b], sel_shift_q[b]);
      end
    end
  end

  assign fmt_store_wr_valid = wr_valid_q;
  assign fmt_store_wr_mat = wr_mat_q;
  assign fmt_store_wr_row = wr_row_q;
  assign fmt_store_wr_data = wr_data_q;
  assign fmt_store_wr_exp = wr_exp_q;

  assign fmt_ctl_done_valid = wr_valid_q && wr_row_q == 3'(SMO_LAYERS - 1);
  assign fmt_ctl_done_chain = wr_chain_q;
  assign fmt_ctl_first_valid = wr_valid_q && wr_row_q == '0;
  assign fmt_ctl_first_mat = wr_mat_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // the readout takes only the Gram rows of the array results, and the rounding only part of a pass
  logic unused_signals;
  assign unused_signals = ^{cmac_seq_res, rnd_pass_q};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
