// Grid path of smo_prec. Each port sum of the transposed apply is rounded by 15 + out_shift bits and
// saturated, two items make one 64-byte beat, and the beats of a (PRB, symbol) run fill one of two
// staging buffers. A complete run is read out in bursts while the next one fills, possibly into the
// same buffer, because smo_seq's credits never let the fill overtake the beats already sent.
module smo_prec_grid
  import smo_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic           [SMO_SLOTS-1:0][  SMO_OUT_SHIFT_W-1:0] cfg_out_shift,
    input  smo_addr_t      [SMO_SLOTS-1:0]                        cfg_grid_base,
    input  logic           [SMO_SLOTS-1:0][SMO_GRID_STRIDE_W-1:0] cfg_grid_stride,
    input  logic                                                  seq_prec_out_valid,
    input  smo_prec_out_t                                         seq_prec_out,
    output logic                                                  prec_seq_credit,
    output logic                                                  prec_seq_eoj_done,
    output logic                                                  prec_wr_grid_valid,
    input  logic                                                  prec_wr_grid_ready,
    output smo_grid_beat_t                                        prec_wr_grid
);

  localparam int unsigned SAMPLES = SMO_SAMPLES_PER_WORD;
  localparam int unsigned ROUND_SHIFT = 14;
  localparam int unsigned VALUE_W = SMO_ACC_W - ROUND_SHIFT;
  localparam int unsigned RUN_BEATS = SMO_GRID_RUN_BEATS;
  localparam int unsigned RUN_ITEMS = 2 * RUN_BEATS;
  localparam int unsigned BEAT_W = $clog2(RUN_BEATS);
  localparam int unsigned ITEM_W = $clog2(RUN_ITEMS + 1);
  localparam int unsigned STAGE_DEPTH = 2 * RUN_BEATS;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(SMO_PREC_CREDITS + 1);
  localparam int unsigned BURST_W = $clog2(SMO_GRID_BURST_BEATS + 1);
  localparam int unsigned PAGE_BEATS = 4096 / SMO_BEAT_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS + 1);
  localparam int unsigned BEAT_SHIFT = $clog2(SMO_BEAT_BYTES);
  localparam int unsigned SYM_OFFSET_W = SMO_GRID_STRIDE_W + SMO_SYM_W;
  localparam int unsigned HALF_W = SMO_AXI_DATA_W / 2;
  localparam logic signed [VALUE_W:0] SAT_MAX = (VALUE_W + 1)'(32767);

  typedef logic [SAMPLES-1:0][1:0][VALUE_W-1:0] values_t;

  // Shift by 14 + out_shift
  logic s1_valid_q;
  logic s1_eoj_q;
  logic s1_close_q;
  smo_slot_t s1_slot_q;
  logic [SMO_PRB_W-1:0] s1_prb_q;
  logic [SMO_SYM_W-1:0] s1_symbol_q;
  logic [SMO_RE_W-1:0] s1_re_q;
  logic [1:0] s1_word_q;
  values_t s1_value_q;
  values_t in_value;
  smo_cacc_t [SAMPLES-1:0] in_sums;

  assign in_sums = seq_prec_out.sum;

  always_comb begin
    logic [SMO_OUT_SHIFT_W-1:0] shift;
    shift = cfg_out_shift[seq_prec_out.slot];
    for (int unsigned k = 0; k < SAMPLES; k++) begin
      in_value[k][0] = VALUE_W'($signed(in_sums[k].re) >>> (ROUND_SHIFT + 32'(shift)));
      in_value[k][1] = VALUE_W'($signed(in_sums[k].im) >>> (ROUND_SHIFT + 32'(shift)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= seq_prec_out_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_eoj_q <= 1'b0;
      s1_close_q <= 1'b0;
      s1_slot_q <= '0;
      s1_prb_q <= '0;
      s1_symbol_q <= '0;
      s1_re_q <= '0;
      s1_word_q <= '0;
    end else if (seq_prec_out_valid) begin
      s1_eoj_q <= seq_prec_out.eoj;
      s1_close_q <= seq_prec_out.close;
      s1_slot_q <= seq_prec_out.slot;
      s1_prb_q <= seq_prec_out.prb;
      s1_symbol_q <= seq_prec_out.symbol;
      s1_re_q <= seq_prec_out.re;
      s1_word_q <= seq_prec_out.word;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_prec_out_valid) begin
      s1_value_q <= in_value;
    end
  end

  // Round the last bit and saturate
  function automatic logic [SMO_IQ_W-1:0] round_sat(input logic [VALUE_W-1:0] value);
    logic signed [VALUE_W:0] rounded;
    rounded = ($signed({value[VALUE_W-1], value}) + (VALUE_W + 1)'(1)) >>> 1;
    if (rounded > SAT_MAX) return SAT_MAX[SMO_IQ_W-1:0];
    if (rounded < -SAT_MAX) return SMO_IQ_W'(-SAT_MAX);
    return rounded[SMO_IQ_W-1:0];
  endfunction

  smo_word8_t s1_samples;

  always_comb begin
    for (int unsigned k = 0; k < SAMPLES; k++) begin
      s1_samples[k].re = round_sat(s1_value_q[k][0]);
      s1_samples[k].im = round_sat(s1_value_q[k][1]);
    end
  end

  // Run fill
  logic fill_marker;
  logic fill_partial;
  logic fill_other_run;
  logic fill_drop;
  logic fill_data;
  logic fill_start;
  logic fill_complete;
  logic fill_eoj;
  logic fill_close;
  logic [ITEM_W-1:0] fill_count_next;

  logic [ITEM_W-1:0] fill_count_q;
  logic fill_buf_q;
  smo_slot_t fill_slot_q;
  logic [SMO_PRB_W-1:0] fill_prb_q;
  logic [SMO_SYM_W-1:0] fill_symbol_q;
  logic [HALF_W-1:0] hold_q;

  assign fill_marker = s1_eoj_q || s1_close_q;
  assign fill_partial = fill_count_q != '0;
  assign fill_other_run = s1_slot_q != fill_slot_q || s1_prb_q != fill_prb_q
      || s1_symbol_q != fill_symbol_q;
  assign fill_data = s1_valid_q && !fill_marker;
  assign fill_eoj = s1_valid_q && s1_eoj_q;
  assign fill_close = s1_valid_q && !s1_eoj_q && s1_close_q;
  assign fill_drop = s1_valid_q && fill_partial && (fill_marker || fill_other_run);
  assign fill_start = fill_data && (!fill_partial || fill_other_run);
  assign fill_count_next = fill_start ? ITEM_W'(1) : fill_count_q + ITEM_W'(1);
  assign fill_complete = fill_data && fill_count_next == ITEM_W'(RUN_ITEMS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count_q <= '0;
    end else if (fill_complete || (fill_drop && fill_marker)) begin
      fill_count_q <= '0;
    end else if (fill_data) begin
      fill_count_q <= fill_count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_buf_q <= 1'b0;
    end else if (fill_complete) begin
      fill_buf_q <= !fill_buf_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_slot_q <= '0;
      fill_prb_q <= '0;
      fill_symbol_q <= '0;
    end else if (fill_start) begin
      fill_slot_q <= s1_slot_q;
      fill_prb_q <= s1_prb_q;
      fill_symbol_q <= s1_symbol_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_data && !s1_word_q[0]) begin
      hold_q <= s1_samples;
    end
  end

  // Staging, two runs of 24 beats
  logic stage_wr_en;
  logic [STAGE_ADDR_W-1:0] stage_wr_addr;
  smo_beat_t stage_wr_data;
  logic stage_rd_en;
  logic [STAGE_ADDR_W-1:0] stage_rd_addr;
  smo_beat_t stage_rd_data;

  function automatic logic [STAGE_ADDR_W-1:0] stage_addr(input logic buffer,
                                                         input logic [BEAT_W-1:0] beat);
    return buffer ? STAGE_ADDR_W'(RUN_BEATS) + STAGE_ADDR_W'(beat) : STAGE_ADDR_W'(beat);
  endfunction

  assign stage_wr_en   = fill_data && s1_word_q[0];
  assign stage_wr_addr = stage_addr(fill_buf_q, {s1_re_q, s1_word_q[1]});
  assign stage_wr_data = {s1_samples, hold_q};

  smo_ram_1r1w #(
      .WIDTH(SMO_AXI_DATA_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk    (clk),
      .wr_en  (stage_wr_en),
      .wr_addr(stage_wr_addr),
      .wr_data(stage_wr_data),
      .rd_en  (stage_rd_en),
      .rd_addr(stage_rd_addr),
      .rd_data(stage_rd_data)
  );

  // Run address from the filling run's key
  logic [SYM_OFFSET_W-1:0] sym_offset_q;
  logic [SMO_PRB_W+10:0] prb_offset_q;
  smo_addr_t base_q;
  smo_addr_t fill_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_offset_q <= '0;
      prb_offset_q <= '0;
      base_q <= '0;
    end else begin
      logic [SYM_OFFSET_W-1:0] sum;
      sum = '0;
      for (int unsigned bit_index = 0; bit_index < SMO_SYM_W; bit_index++) begin
        if (fill_symbol_q[bit_index]) begin
          sum = sum + (SYM_OFFSET_W'(cfg_grid_stride[fill_slot_q]) << bit_index);
        end
      end
      sym_offset_q <= sum;
      prb_offset_q <= (SMO_PRB_W + 11)'({fill_prb_q, 10'd0}) + (SMO_PRB_W + 11)'({fill_prb_q, 9'd0});
      base_q <= cfg_grid_base[fill_slot_q];
    end
  end

  assign fill_addr = base_q + (SMO_AXI_ADDR_W'(sym_offset_q) << BEAT_SHIFT)
      + SMO_AXI_ADDR_W'(prb_offset_q);

  // Complete runs waiting for the drain
  logic [1:0] complete_q;
  smo_addr_t [1:0] run_addr_q;
  smo_slot_t [1:0] run_slot_q;
  logic drain_run_end;

  logic drain_buf_q;
  logic [BEAT_W-1:0] drain_beat_q;
  logic [PAGE_W-2:0] drain_offset_q;
  logic drain_crossed_q;
  logic [SMO_AXI_ADDR_W-13:0] next_page_q;
  logic [BURST_W-1:0] burst_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q <= '0;
    end else begin
      for (int unsigned buffer = 0; buffer < 2; buffer++) begin
        if (fill_complete && fill_buf_q == buffer[0]) begin
          complete_q[buffer] <= 1'b1;
        end else if (drain_run_end && drain_buf_q == buffer[0]) begin
          complete_q[buffer] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_addr_q <= '0;
      run_slot_q <= '0;
    end else if (fill_complete) begin
      run_addr_q[fill_buf_q] <= fill_addr;
      run_slot_q[fill_buf_q] <= fill_slot_q;
    end
  end

  // Drain, one beat a cycle while the output is free or taken
  logic out_valid_q;
  logic out_run_end_q;
  smo_slot_t out_slot_q;
  logic out_first_q;
  logic out_last_q;
  smo_addr_t out_addr_q;
  logic [SMO_AXI_LEN_W-1:0] out_len_q;
  logic out_take;

  smo_addr_t run_addr;
  smo_addr_t drain_addr;
  logic [PAGE_W-2:0] drain_offset;
  logic drain_crossed;
  logic [PAGE_W-1:0] drain_offset_next;
  logic burst_start;
  logic [BURST_W-1:0] run_left;
  logic [PAGE_W-1:0] page_left;
  logic [BURST_W-1:0] burst_beats;
  logic [BURST_W-1:0] burst_left_next;

  assign out_take = out_valid_q && prec_wr_grid_ready;
  assign stage_rd_en = complete_q[drain_buf_q] && (!out_valid_q || prec_wr_grid_ready);
  assign stage_rd_addr = stage_addr(drain_buf_q, drain_beat_q);
  assign drain_run_end = stage_rd_en && drain_beat_q == BEAT_W'(RUN_BEATS - 1);

  // A run crosses at most one 4 KiB boundary, so only the beat offset in the page is
  // counted, and the next page number is prepared while the run's first beat is read.
  assign run_addr = run_addr_q[drain_buf_q];
  assign drain_offset = drain_beat_q == '0 ? run_addr[11:BEAT_SHIFT] : drain_offset_q;
  assign drain_crossed = drain_beat_q != '0 && drain_crossed_q;
  assign drain_addr = {
    drain_crossed ? next_page_q : run_addr[SMO_AXI_ADDR_W-1:12],
    drain_offset,
    run_addr[BEAT_SHIFT-1:0]
  };
  assign drain_offset_next = PAGE_W'(drain_offset) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_page_q <= '0;
    end else begin
      next_page_q <= run_addr[SMO_AXI_ADDR_W-1:12] + 1'b1;
    end
  end

  // A burst takes at most 16 beats, the rest of the run and the rest of the 4 KiB page
  assign burst_start = burst_left_q == '0;
  assign page_left   = PAGE_W'(PAGE_BEATS) - PAGE_W'(drain_offset);
  always_comb begin
    logic [BEAT_W:0] beats_left;
    beats_left = (BEAT_W + 1)'(RUN_BEATS) - (BEAT_W + 1)'(drain_beat_q);
    run_left = beats_left > (BEAT_W + 1)'(SMO_GRID_BURST_BEATS) ? BURST_W'(SMO_GRID_BURST_BEATS)
                                                               : BURST_W'(beats_left);
    burst_beats = PAGE_W'(run_left) > page_left ? BURST_W'(page_left) : run_left;
  end
  assign burst_left_next = burst_start ? burst_beats - 1'b1 : burst_left_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_buf_q <= 1'b0;
      drain_beat_q <= '0;
      drain_offset_q <= '0;
      drain_crossed_q <= 1'b0;
      burst_left_q <= '0;
    end else if (stage_rd_en) begin
      drain_buf_q <= drain_run_end ? !drain_buf_q : drain_buf_q;
      drain_beat_q <= drain_run_end ? '0 : drain_beat_q + 1'b1;
      drain_offset_q <= drain_offset_next[PAGE_W-2:0];
      drain_crossed_q <= drain_crossed || drain_offset_next[PAGE_W-1];
      burst_left_q <= burst_left_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (stage_rd_en) begin
      out_valid_q <= 1'b1;
    end else if (out_take) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_run_end_q <= 1'b0;
      out_slot_q <= '0;
      out_first_q <= 1'b0;
      out_last_q <= 1'b0;
      out_addr_q <= '0;
      out_len_q <= '0;
    end else if (stage_rd_en) begin
      out_run_end_q <= drain_run_end;
      out_slot_q <= run_slot_q[drain_buf_q];
      out_first_q <= burst_start;
      out_last_q <= burst_left_next == '0;
      out_addr_q <= drain_addr;
      out_len_q <= SMO_AXI_LEN_W'(burst_beats - 1'b1);
    end
  end

  // The beat data is the staging read port itself, which holds until the next read
  assign prec_wr_grid_valid = out_valid_q;
  assign prec_wr_grid = '{
          slot: out_slot_q,
          first: out_first_q,
          last: out_last_q,
          addr: out_addr_q,
          len: out_len_q,
          data: stage_rd_data
      };

  // End-of-job items wait behind the complete runs that came before them
  logic [1:0] runs_pending_q;
  logic [COUNT_W-1:0] eoj_wait1_q;
  logic [COUNT_W-1:0] eoj_wait2_q;
  logic [COUNT_W-1:0] eoj_fire_q;
  logic run_sent;
  logic [1:0] eoj_level;
  logic eoj_fire;

  assign run_sent  = out_take && out_run_end_q;
  assign eoj_level = runs_pending_q - 2'(run_sent);
  assign eoj_fire  = eoj_fire_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      runs_pending_q <= '0;
    end else if (fill_complete != run_sent) begin
      runs_pending_q <= fill_complete ? runs_pending_q + 1'b1 : runs_pending_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eoj_wait1_q <= '0;
      eoj_wait2_q <= '0;
      eoj_fire_q  <= '0;
    end else begin
      eoj_fire_q <= eoj_fire_q - COUNT_W'(eoj_fire) + (run_sent ? eoj_wait1_q : '0)
          + COUNT_W'(fill_eoj && eoj_level == 2'd0);
      eoj_wait1_q <= (run_sent ? eoj_wait2_q : eoj_wait1_q) + COUNT_W'(fill_eoj && eoj_level == 2'd1);
      eoj_wait2_q <= (run_sent ? '0 : eoj_wait2_q) + COUNT_W'(fill_eoj && eoj_level == 2'd2);
    end
  end

  assign prec_seq_eoj_done = eoj_fire;

  // Credits back for sent beats, dropped runs and markers. An end-of-job item's credit goes with its
  // pulse, which bounds the waiting counters by the credits.
  logic [COUNT_W-1:0] credit_q;
  logic [COUNT_W-1:0] credit_add;

  assign credit_add = (out_take ? COUNT_W'(2) : '0) + (fill_drop ? COUNT_W'(fill_count_q) : '0)
      + COUNT_W'(fill_close) + COUNT_W'(eoj_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q - COUNT_W'(prec_seq_credit) + credit_add;
    end
  end

  assign prec_seq_credit = credit_q != '0;

endmodule
