// Max-log LLR demapper and EVM sampler for two layer lanes a cycle.
// We fold each axis one Gray level at a time: the sign-bit LLR of a 2^m-level PAM is the sum of
// relu(|x| - j*beta) for j below 2^(m-1), and the next bit is the sign bit of the smaller PAM seen
// at 2^(m-2)*beta - |x|. The EVM path takes the hard decision from the level-0 terms, divides the
// error by beta with restoring steps and squares it by table. The pipeline never stalls, because
// the input is admitted only while both output FIFOs have a free entry for everything in flight.
// Transform-precoded items ride the same pipeline: a phase-1 lane leaves as its saturated 16-bit
// word, a pi/2-BPSK sample as one LLR byte from the sum or difference of its axes.
module smo_demap
  import smo_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic seq_demap_valid,
    output logic seq_demap_ready,
    input smo_dm_in_t seq_demap,
    output logic demap_wr_llr_valid,
    input logic demap_wr_llr_ready,
    output smo_llr_t demap_wr_llr,
    output logic demap_sinr_evm_valid,
    input logic demap_sinr_evm_ready,
    output smo_evm_t demap_sinr_evm
);

  localparam int unsigned LANES = 2;
  localparam int unsigned AXES = 2;
  localparam int unsigned LEVELS = 4;
  localparam int unsigned TERMS = 8;
  localparam int unsigned VAL_W = 24;
  localparam int unsigned TERM_W = 7;
  localparam int unsigned SUM_W = TERM_W + 3;
  localparam int unsigned DIV_W = SMO_BETA_W + 2;
  localparam int unsigned DIV_STEPS = 6;
  localparam int unsigned SQ_W = 12;
  localparam int unsigned LLR_DEPTH = 16;
  localparam int unsigned EVM_DEPTH = 16;
  localparam int unsigned CREDIT_W = 5;
  localparam int unsigned LLR_FIFO_W = $bits(smo_llr_t);
  localparam int unsigned EVM_FIFO_W = $bits(smo_evm_t);
  localparam int unsigned FIFO_COUNT_W = 5;
  localparam logic [SMO_LLR_W-1:0] LLR_MAX = 8'sd127;
  localparam int unsigned WORD_W = 2 * SMO_IQ_W;
  localparam int unsigned SUM_X_W = SMO_X_W + 1;
  localparam logic signed [SMO_X_W-1:0] WORD_MAX = 32767;
  localparam logic signed [SUM_X_W-1:0] SOFT_MAX = 127;

  // Item stage numbers: s1 input, s2 beta multiples, s3..s6 the four fold levels. The LLR item is
  // pushed from s7 logic; the EVM item from s11 logic after six division steps in s5..s10.
  localparam int unsigned LLR_LAST_STAGE = 6;
  localparam int unsigned EVM_LAST_STAGE = 10;

  typedef logic signed [VAL_W-1:0] val_t;
  typedef logic [TERM_W-1:0] term_t;
  typedef term_t [TERMS-1:0] terms_t;
  typedef val_t [TERMS-1:0] mults_t;

  typedef struct packed {
    logic                 eoj;
    smo_status_e          eoj_status;
    smo_slot_t            slot;
    logic [SMO_PRB_W-1:0] prb;
    logic [SMO_SYM_W-1:0] data_symbol;
    logic [SMO_RE_W-1:0]  re;
    logic                 last_re;
    logic                 last_symbol;
    logic                 last_prb;
  } item_tag_t;

  // Item fields of a TP job, needed only as far as the LLR item
  typedef struct packed {
    logic      p1_end;
    logic      tp_sample;
    logic      tp_bpsk;
    logic      tp_run_first;
    logic      tp_run_last;
    smo_addr_t tp_addr;
  } tp_tag_t;

  typedef struct packed {
    logic                    valid;
    logic                    tp;
    logic                    bpsk;
    logic [SMO_LAYER_W-1:0]  layer;
    smo_mod_e                mod;
    logic                    evm;
    logic [SMO_REPORT_W-1:0] report_idx;
  } lane_tag_t;

  // Number of PAM bits per axis is mod + 1
  function automatic logic [2:0] axis_bits(input smo_mod_e mod);
    return 3'(mod) + 3'd1;
  endfunction

  // Highest relu term index of fold level lvl, or -1 when the level carries no bit
  function automatic logic level_active(input smo_mod_e mod, input logic [2:0] lvl);
    return lvl < axis_bits(mod);
  endfunction

  function automatic logic term_active(input smo_mod_e mod, input logic [2:0] lvl,
                                       input logic [2:0] term);
    logic [2:0] left;
    left = axis_bits(mod) - lvl;
    return level_active(mod, lvl) && (4'(term) < (4'd1 << (left - 3'd1)));
  endfunction

  // Constant table of q^2 for the EVM sample
  function automatic logic [63:0][SQ_W-1:0] square_table();
    logic [63:0][SQ_W-1:0] table_value;
    for (int q = 0; q < 64; q++) begin
      table_value[q] = SQ_W'(q * q);
    end
    return table_value;
  endfunction

  localparam logic [63:0][SQ_W-1:0] SQUARE = square_table();

  // Phase-1 word of one axis, saturated to +-32767
  function automatic logic [SMO_IQ_W-1:0] sat_word(input logic signed [SMO_X_W-1:0] x);
    if (x > WORD_MAX) begin
      return SMO_IQ_W'(WORD_MAX);
    end else if (x < -WORD_MAX) begin
      return SMO_IQ_W'(-WORD_MAX);
    end else begin
      return SMO_IQ_W'(x);
    end
  endfunction

  // Relu of v clamped to the term width
  function automatic term_t clamp_term(input val_t v);
    if (v[VAL_W-1]) begin
      return '0;
    end else if (v > val_t'(LLR_MAX)) begin
      return TERM_W'(LLR_MAX);
    end else begin
      return TERM_W'(v);
    end
  endfunction

  // Eight clamped terms summed, saturated to 127 and signed
  function automatic logic [SMO_LLR_W-1:0] term_llr(input terms_t terms, input logic negative);
    logic [SUM_W-1:0] sum;
    logic [SMO_LLR_W-1:0] magnitude;
    sum = '0;
    for (int j = 0; j < TERMS; j++) begin
      sum = sum + SUM_W'(terms[j]);
    end
    magnitude = (sum > SUM_W'(LLR_MAX)) ? LLR_MAX : SMO_LLR_W'(sum);
    return negative ? -magnitude : magnitude;
  endfunction

  // Input admission by credits
  logic                accept;
  logic                accept_evm;
  logic                llr_pop;
  logic                evm_pop;
  logic [CREDIT_W-1:0] llr_credit_q;
  logic [CREDIT_W-1:0] evm_credit_q;

  logic                run_q;

  // Ready stays low in reset and rises the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign seq_demap_ready = run_q && (llr_credit_q < CREDIT_W'(LLR_DEPTH))
      && (evm_credit_q < CREDIT_W'(EVM_DEPTH));
  assign accept = seq_demap_valid && seq_demap_ready;

  assign llr_pop = demap_wr_llr_valid && demap_wr_llr_ready;
  assign evm_pop = demap_sinr_evm_valid && demap_sinr_evm_ready;

  always_comb begin
    accept_evm = seq_demap.eoj;
    for (int lane = 0; lane < LANES; lane++) begin
      if (seq_demap.lane[lane].valid && !seq_demap.lane[lane].tp && seq_demap.lane[lane].beta != '0) begin
        accept_evm = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_credit_q <= '0;
    end else if (accept || llr_pop) begin
      llr_credit_q <= llr_credit_q + CREDIT_W'(accept) - CREDIT_W'(llr_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evm_credit_q <= '0;
    end else if (accept_evm && accept || evm_pop) begin
      evm_credit_q <= evm_credit_q + CREDIT_W'(accept_evm && accept) - CREDIT_W'(evm_pop);
    end
  end

  // Stage valids and item tags
  logic      [EVM_LAST_STAGE:1]            stage_valid_q;
  logic      [EVM_LAST_STAGE:1]            stage_evm_q;
  item_tag_t [EVM_LAST_STAGE:1]            stage_tag_q;
  lane_tag_t [EVM_LAST_STAGE:1][LANES-1:0] stage_lane_q;
  item_tag_t                               in_tag;
  lane_tag_t [       LANES-1:0]            in_lane;
  tp_tag_t   [LLR_LAST_STAGE:1]            stage_tp_q;
  tp_tag_t                                 in_tp;

  always_comb begin
    in_tag.eoj = seq_demap.eoj;
    in_tag.eoj_status = seq_demap.eoj_status;
    in_tag.slot = seq_demap.slot;
    in_tag.prb = seq_demap.prb;
    in_tag.data_symbol = seq_demap.data_symbol;
    in_tag.re = seq_demap.re;
    in_tag.last_re = seq_demap.last_re;
    in_tag.last_symbol = seq_demap.last_symbol;
    in_tag.last_prb = seq_demap.last_prb;
    in_tp.p1_end = seq_demap.p1_end;
    in_tp.tp_sample = seq_demap.tp_sample;
    in_tp.tp_bpsk = seq_demap.tp_bpsk;
    in_tp.tp_run_first = seq_demap.tp_run_first;
    in_tp.tp_run_last = seq_demap.tp_run_last;
    in_tp.tp_addr = seq_demap.tp_addr;
    for (int lane = 0; lane < LANES; lane++) begin
      in_lane[lane].valid = seq_demap.lane[lane].valid;
      in_lane[lane].tp = seq_demap.lane[lane].tp;
      in_lane[lane].bpsk = seq_demap.tp_sample && seq_demap.tp_bpsk;
      in_lane[lane].layer = seq_demap.lane[lane].layer;
      in_lane[lane].mod = seq_demap.lane[lane].mod;
      in_lane[lane].evm = seq_demap.lane[lane].valid && !seq_demap.lane[lane].tp
          && seq_demap.lane[lane].beta != '0;
      in_lane[lane].report_idx = seq_demap.lane[lane].report_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
      stage_evm_q   <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[EVM_LAST_STAGE-1:1], accept};
      stage_evm_q   <= {stage_evm_q[EVM_LAST_STAGE-1:1], accept && accept_evm};
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      stage_tag_q[1]  <= in_tag;
      stage_lane_q[1] <= in_lane;
      stage_tp_q[1]   <= in_tp;
    end
    for (int stage = 2; stage <= EVM_LAST_STAGE; stage++) begin
      if (stage_valid_q[stage-1]) begin
        stage_tag_q[stage]  <= stage_tag_q[stage-1];
        stage_lane_q[stage] <= stage_lane_q[stage-1];
      end
    end
    for (int stage = 2; stage <= LLR_LAST_STAGE; stage++) begin
      if (stage_valid_q[stage-1]) begin
        stage_tp_q[stage] <= stage_tp_q[stage-1];
      end
    end
  end

  // Per-lane datapath
  logic [LANES-1:0][ SMO_LLR_W*8-1:0] lane_llr_s7;
  logic [LANES-1:0][SMO_EVM_SQ_W-1:0] lane_err_sq_s11;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [SMO_BETA_W-1:0] beta_s1_q;
    logic signed [SMO_X_W-1:0] x_s1_q[AXES];
    mults_t mults;
    mults_t mults_s2_q;
    logic [SMO_BETA_W-1:0] beta_q[2:EVM_LAST_STAGE];
    logic odd_s1_q;

    // Input registers. Lane 1 holds the sample after lane 0's, so its parity is the other one.
    always_ff @(posedge clk) begin
      if (accept) begin
        beta_s1_q <= seq_demap.lane[lane].beta;
        x_s1_q[0] <= seq_demap.lane[lane].x_re;
        x_s1_q[1] <= seq_demap.lane[lane].x_im;
        odd_s1_q  <= seq_demap.tp_odd ^ 1'(lane);
      end
    end

    // pi/2-BPSK soft bit and the phase-1 word
    logic signed [SUM_X_W-1:0] bpsk_sum;
    logic [WORD_W-1:0] direct;
    logic [WORD_W-1:0] direct_q[2:LLR_LAST_STAGE];
    logic [AXES-1:0] flip_s2_q;

    always_comb begin
      logic [SMO_LLR_W-1:0] bpsk_llr;
      bpsk_sum = odd_s1_q ? SUM_X_W'(x_s1_q[1]) - SUM_X_W'(x_s1_q[0])
                          : SUM_X_W'(x_s1_q[1]) + SUM_X_W'(x_s1_q[0]);
      if (bpsk_sum > SOFT_MAX) begin
        bpsk_llr = LLR_MAX;
      end else if (bpsk_sum < -SOFT_MAX) begin
        bpsk_llr = -LLR_MAX;
      end else begin
        bpsk_llr = SMO_LLR_W'(bpsk_sum);
      end
      direct = stage_lane_q[1][lane].bpsk ?
          WORD_W'(bpsk_llr) : {sat_word(x_s1_q[1]), sat_word(x_s1_q[0])};
    end

    always_ff @(posedge clk) begin
      if (stage_valid_q[1]) begin
        direct_q[2]  <= direct;
        flip_s2_q[0] <= odd_s1_q ^ bpsk_sum[SUM_X_W-1];
        flip_s2_q[1] <= bpsk_sum[SUM_X_W-1];
      end
    end

    for (genvar stage = 3; stage <= LLR_LAST_STAGE; stage++) begin : g_direct_pipe
      always_ff @(posedge clk) begin
        if (stage_valid_q[stage-1]) begin
          direct_q[stage] <= direct_q[stage-1];
        end
      end
    end

    // Multiples 0..7 of beta by shift and add
    always_comb begin
      val_t beta_value;
      beta_value = val_t'(beta_s1_q);
      mults[0]   = '0;
      mults[1]   = beta_value;
      mults[2]   = beta_value <<< 1;
      mults[3]   = (beta_value <<< 1) + beta_value;
      mults[4]   = beta_value <<< 2;
      mults[5]   = (beta_value <<< 2) + beta_value;
      mults[6]   = (beta_value <<< 2) + (beta_value <<< 1);
      mults[7]   = (beta_value <<< 3) - beta_value;
    end

    always_ff @(posedge clk) begin
      if (stage_valid_q[1]) begin
        mults_s2_q <= mults;
        beta_q[2]  <= beta_s1_q;
      end
    end

    for (genvar stage = 3; stage <= EVM_LAST_STAGE; stage++) begin : g_beta_pipe
      always_ff @(posedge clk) begin
        if (stage_valid_q[stage-1]) begin
          beta_q[stage] <= beta_q[stage-1];
        end
      end
    end

    // Beta multiples travel with the fold levels
    mults_t mults_q[3:LLR_LAST_STAGE-1];

    always_ff @(posedge clk) begin
      if (stage_valid_q[2]) begin
        mults_q[3] <= mults_s2_q;
      end
    end

    for (genvar stage = 4; stage <= LLR_LAST_STAGE - 1; stage++) begin : g_mult_pipe
      always_ff @(posedge clk) begin
        if (stage_valid_q[stage-1]) begin
          mults_q[stage] <= mults_q[stage-1];
        end
      end
    end

    logic [AXES-1:0][LEVELS-1:0][SMO_LLR_W-1:0] llr_axis_s7;
    logic [AXES-1:0][SQ_W-1:0] square_s11;

    for (genvar axis = 0; axis < AXES; axis++) begin : g_axis
      // Fold levels: value, clamped terms and sign per level
      val_t value_q[2:LLR_LAST_STAGE-1];
      terms_t terms_q[3:LLR_LAST_STAGE];
      logic negative_q[3:LLR_LAST_STAGE];
      logic [LEVELS-1:0][SMO_LLR_W-1:0] llr_q[4:LLR_LAST_STAGE];
      logic [LEVELS-1:0][SMO_LLR_W-1:0] llr_s7;

      // |x| is registered beside x, so the nearest-level search below needs no negation
      val_t magnitude_s2_q;

      always_ff @(posedge clk) begin
        if (stage_valid_q[1]) begin
          value_q[2] <= val_t'(x_s1_q[axis]);
          magnitude_s2_q <= x_s1_q[axis][SMO_X_W-1] ? -val_t'(x_s1_q[axis]) : val_t'(x_s1_q[axis]);
        end
      end

      // Level lvl is evaluated in the logic of stage lvl+3 from the value held in stage lvl+2
      for (genvar lvl = 0; lvl < LEVELS; lvl++) begin : g_level
        localparam int unsigned IN_STAGE = lvl + 2;
        terms_t   terms;
        smo_mod_e mod;
        mults_t   level_mults;

        assign mod = stage_lane_q[IN_STAGE][lane].mod;

        if (IN_STAGE == 2) begin : g_first
          assign level_mults = mults_s2_q;
        end else begin : g_later
          assign level_mults = mults_q[IN_STAGE];
        end

        always_comb begin
          logic negative;
          negative = value_q[IN_STAGE][VAL_W-1];
          for (int j = 0; j < TERMS; j++) begin
            val_t diff;
            diff = negative ? (-value_q[IN_STAGE] - level_mults[j])
                            : (value_q[IN_STAGE] - level_mults[j]);
            terms[j] = term_active(mod, 3'(lvl), 3'(j)) ? clamp_term(diff) : '0;
          end
        end

        always_ff @(posedge clk) begin
          if (stage_valid_q[IN_STAGE]) begin
            terms_q[IN_STAGE+1] <= terms;
            negative_q[IN_STAGE+1] <= value_q[IN_STAGE][VAL_W-1];
          end
        end

        // The next level sees 2^(bits-lvl-2) beta - |value|
        if (lvl < LEVELS - 1) begin : g_next
          val_t offset;
          val_t next_value;

          always_comb begin
            unique case (axis_bits(
                mod
            ) - 3'(lvl))
              3'd4: offset = level_mults[4];
              3'd3: offset = level_mults[2];
              3'd2: offset = level_mults[1];
              default: offset = '0;
            endcase
            next_value = value_q[IN_STAGE][VAL_W-1] ? (offset + value_q[IN_STAGE])
                                                    : (offset - value_q[IN_STAGE]);
          end

          always_ff @(posedge clk) begin
            if (stage_valid_q[IN_STAGE]) begin
              value_q[IN_STAGE+1] <= next_value;
            end
          end
        end
      end

      // Each level's terms are summed one stage after they are formed
      always_ff @(posedge clk) begin
        if (stage_valid_q[3]) begin
          llr_q[4] <= '0;
          llr_q[4][0] <= term_llr(terms_q[3], negative_q[3]);
        end
      end

      for (genvar stage = 5; stage <= LLR_LAST_STAGE; stage++) begin : g_llr_pipe
        always_ff @(posedge clk) begin
          if (stage_valid_q[stage-1]) begin
            llr_q[stage] <= llr_q[stage-1];
            llr_q[stage][stage-4] <= term_llr(terms_q[stage-1], negative_q[stage-1]);
          end
        end
      end

      always_comb begin
        llr_s7 = llr_q[LLR_LAST_STAGE];
        llr_s7[LEVELS-1] = term_llr(terms_q[LLR_LAST_STAGE], negative_q[LLR_LAST_STAGE]);
      end

      for (genvar lvl = 0; lvl < LEVELS; lvl++) begin : g_byte
        assign llr_axis_s7[axis][lvl] = level_active(
            stage_lane_q[LLR_LAST_STAGE][lane].mod, 3'(lvl)
        ) ? llr_s7[lvl] : '0;
      end

      // EVM: distance to the nearest level from the level-0 terms. The region r counts the
      // breakpoints j*beta strictly below |x|, so a tie takes the level nearer zero. A pi/2-BPSK
      // sample takes its level from the soft bit instead, so x is turned by the level's sign and
      // may end up negative.
      val_t near_s3_q;
      logic [DIV_W-1:0] error_s4_q;

      always_ff @(posedge clk) begin
        if (stage_valid_q[2]) begin
          val_t above;
          above = magnitude_s2_q;
          for (int j = 1; j < TERMS; j++) begin
            val_t diff;
            diff = magnitude_s2_q - mults_s2_q[j];
            if (term_active(
                    stage_lane_q[2][lane].mod, 3'd0, 3'(j)
                ) && !diff[VAL_W-1] && diff != '0) begin
              above = diff;
            end
          end
          if (stage_lane_q[2][lane].bpsk) begin
            above = flip_s2_q[axis] ? -value_q[2] : value_q[2];
          end
          near_s3_q <= above;
        end
      end

      // |2 (|x| - r beta) - beta| is the error 2x - t beta of the hard decision
      always_ff @(posedge clk) begin
        if (stage_valid_q[3]) begin
          val_t twice;
          twice = (near_s3_q <<< 1) - val_t'(beta_q[3]);
          error_s4_q <= DIV_W'(twice[VAL_W-1] ? -twice : twice);
        end
      end

      // Restoring division of 32 |e| by beta, one quotient bit a stage, saturating at 63
      logic [DIV_W-1:0] rem_q[5:EVM_LAST_STAGE];
      logic [DIV_STEPS-1:0] quot_q[5:EVM_LAST_STAGE];
      logic sat_q[5:EVM_LAST_STAGE];

      always_ff @(posedge clk) begin
        if (stage_valid_q[4]) begin
          logic [DIV_W-1:0] beta_value;
          logic fits;
          beta_value = DIV_W'(beta_q[4]);
          fits = error_s4_q >= beta_value;
          sat_q[5]  <= error_s4_q >= (beta_value << 1);
          quot_q[5] <= {fits, 5'd0};
          rem_q[5]  <= fits ? error_s4_q - beta_value : error_s4_q;
        end
      end

      for (genvar step = 1; step < DIV_STEPS; step++) begin : g_div
        localparam int unsigned STAGE = step + 5;
        always_ff @(posedge clk) begin
          if (stage_valid_q[STAGE-1]) begin
            logic [DIV_W-1:0] beta_value;
            logic [DIV_W-1:0] doubled;
            logic fits;
            beta_value = DIV_W'(beta_q[STAGE-1]);
            doubled = rem_q[STAGE-1] << 1;
            fits = doubled >= beta_value;
            sat_q[STAGE]  <= sat_q[STAGE-1];
            quot_q[STAGE] <= quot_q[STAGE-1] | (DIV_STEPS'(fits) << (DIV_STEPS - 1 - step));
            rem_q[STAGE]  <= fits ? doubled - beta_value : doubled;
          end
        end
      end

      assign square_s11[axis] = SQUARE[sat_q[EVM_LAST_STAGE]?6'd63 : quot_q[EVM_LAST_STAGE]];
    end

    // Even LLR bytes come from the I axis, odd ones from the Q axis
    always_comb begin
      for (int lvl = 0; lvl < LEVELS; lvl++) begin
        lane_llr_s7[lane][2*lvl*SMO_LLR_W+:SMO_LLR_W] = llr_axis_s7[0][lvl];
        lane_llr_s7[lane][(2*lvl+1)*SMO_LLR_W+:SMO_LLR_W] = llr_axis_s7[1][lvl];
      end
      if (stage_lane_q[LLR_LAST_STAGE][lane].tp || stage_lane_q[LLR_LAST_STAGE][lane].bpsk) begin
        lane_llr_s7[lane] = (SMO_LLR_W * 8)'(direct_q[LLR_LAST_STAGE]);
      end
    end
    assign lane_err_sq_s11[lane] = SMO_EVM_SQ_W'(square_s11[0]) + SMO_EVM_SQ_W'(square_s11[1]);
  end

  // LLR item
  logic llr_push;
  smo_llr_t llr_item;

  // FIFO ready and counts are only read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic llr_fifo_ready;
  logic [FIFO_COUNT_W-1:0] llr_count;
  logic evm_fifo_ready;
  logic [FIFO_COUNT_W-1:0] evm_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign llr_push = stage_valid_q[LLR_LAST_STAGE];

  always_comb begin
    item_tag_t tag;
    tag = stage_tag_q[LLR_LAST_STAGE];
    llr_item.eoj = tag.eoj;
    llr_item.eoj_status = tag.eoj_status;
    llr_item.slot = tag.slot;
    llr_item.prb = tag.prb;
    llr_item.data_symbol = tag.data_symbol;
    llr_item.re = tag.re;
    llr_item.last_re = tag.last_re;
    llr_item.last_symbol = tag.last_symbol;
    llr_item.last_prb = tag.last_prb;
    llr_item.p1_end = stage_tp_q[LLR_LAST_STAGE].p1_end;
    llr_item.tp_sample = stage_tp_q[LLR_LAST_STAGE].tp_sample;
    llr_item.tp_bpsk = stage_tp_q[LLR_LAST_STAGE].tp_bpsk;
    llr_item.tp_run_first = stage_tp_q[LLR_LAST_STAGE].tp_run_first;
    llr_item.tp_run_last = stage_tp_q[LLR_LAST_STAGE].tp_run_last;
    llr_item.tp_addr = stage_tp_q[LLR_LAST_STAGE].tp_addr;
    for (int lane = 0; lane < LANES; lane++) begin
      llr_item.lane[lane].valid = stage_lane_q[LLR_LAST_STAGE][lane].valid;
      llr_item.lane[lane].tp = stage_lane_q[LLR_LAST_STAGE][lane].tp;
      llr_item.lane[lane].layer = stage_lane_q[LLR_LAST_STAGE][lane].layer;
      llr_item.lane[lane].mod = stage_lane_q[LLR_LAST_STAGE][lane].mod;
      llr_item.lane[lane].llr = stage_lane_q[LLR_LAST_STAGE][lane].valid ? lane_llr_s7[lane] : '0;
    end
  end

  smo_fifo #(
      .WIDTH(LLR_FIFO_W),
      .DEPTH(LLR_DEPTH)
  ) u_llr_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(llr_push),
      .in_ready(llr_fifo_ready),
      .in_data(llr_item),
      .out_valid(demap_wr_llr_valid),
      .out_ready(demap_wr_llr_ready),
      .out_data(demap_wr_llr),
      .count(llr_count)
  );

  // EVM item
  logic evm_push;
  smo_evm_t evm_item;

  assign evm_push = stage_valid_q[EVM_LAST_STAGE] && stage_evm_q[EVM_LAST_STAGE];

  always_comb begin
    evm_item.eoj = stage_tag_q[EVM_LAST_STAGE].eoj;
    evm_item.eoj_status = stage_tag_q[EVM_LAST_STAGE].eoj_status;
    evm_item.slot = stage_tag_q[EVM_LAST_STAGE].slot;
    for (int lane = 0; lane < LANES; lane++) begin
      evm_item.lane[lane].valid = stage_lane_q[EVM_LAST_STAGE][lane].evm;
      evm_item.lane[lane].report_idx = stage_lane_q[EVM_LAST_STAGE][lane].report_idx;
      evm_item.lane[lane].err_sq =
          stage_lane_q[EVM_LAST_STAGE][lane].evm ? lane_err_sq_s11[lane] : '0;
    end
  end

  smo_fifo #(
      .WIDTH(EVM_FIFO_W),
      .DEPTH(EVM_DEPTH)
  ) u_evm_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(evm_push),
      .in_ready(evm_fifo_ready),
      .in_data(evm_item),
      .out_valid(demap_sinr_evm_valid),
      .out_ready(demap_sinr_evm_ready),
      .out_data(demap_sinr_evm),
      .count(evm_count)
  );

endmodule
