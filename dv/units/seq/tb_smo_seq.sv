// Unit testbench of smo_seq with smo_cmac: stubs for tile, ldl, demap and the write DMA
module tb_smo_seq #(
    parameter bit PRECODER = 1'b0
);
  import smo_pkg::*;
  import smo_cmac_pkg::*;

  localparam int unsigned PORTS = SMO_PORTS;
  localparam int unsigned MAX_PRB = 48;
  localparam int unsigned MAX_JOBS = 16;
  localparam int unsigned SSOR_PRBS = 2;

  typedef struct packed {
    longint re;
    longint im;
  } cplx_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned watchdog;

  // DUT signals
  smo_chan_tile_t [1:0] tile_seq_chan;
  logic seq_tile_chan_rd_en;
  logic seq_tile_chan_rd_buf;
  logic [SMO_LAYER_W-1:0] seq_tile_chan_rd_col;
  logic [1:0] seq_tile_chan_rd_word;
  smo_word8_t tile_seq_chan_rd_data;
  logic seq_tile_chan_wr_en;
  logic seq_tile_chan_wr_buf;
  logic [SMO_LAYER_W-1:0] seq_tile_chan_wr_col;
  logic [1:0] seq_tile_chan_wr_word;
  smo_word8_t seq_tile_chan_wr_data;
  logic seq_tile_chan_release;
  logic seq_tile_chan_release_buf;
  logic tile_seq_iq_valid;
  logic tile_seq_iq_ready;
  smo_iq_word_t tile_seq_iq;
  logic seq_ldl_gram_valid;
  logic seq_ldl_gram_ready;
  smo_gram_t seq_ldl_gram;
  logic ldl_seq_minv_valid;
  logic ldl_seq_minv_ready;
  smo_minv_row_t ldl_seq_minv;
  logic ldl_seq_whiten_valid;
  logic ldl_seq_whiten_ready;
  smo_whiten_t ldl_seq_whiten;
  smo_cmac_op_t seq_cmac_op;
  smo_cmac_res_t cmac_seq_res;
  logic seq_demap_valid;
  logic seq_demap_ready;
  smo_dm_in_t seq_demap;
  logic seq_wr_cmd_valid;
  logic seq_wr_cmd_ready;
  smo_prb_cmd_t seq_wr_cmd;
  logic seq_jobq_array_busy;
  logic seq_ssor_gram_valid;
  logic seq_ssor_gram_ready;
  smo_gram_t seq_ssor_gram;
  logic ssor_seq_minv_valid;
  logic ssor_seq_minv_ready;
  smo_minv_row_t ssor_seq_minv;
  logic ssor_seq_op_valid;
  logic seq_ssor_op_ready;
  smo_ssor_op_t ssor_seq_op;

  logic seq_prec_norm_valid;
  logic seq_prec_norm_ready;
  smo_prec_norm_t seq_prec_norm;
  logic prec_seq_scale_valid;
  logic prec_seq_scale_ready;
  smo_prec_scale_t prec_seq_scale;
  logic seq_prec_out_valid;
  smo_prec_out_t seq_prec_out;
  logic prec_seq_credit;
  logic prec_seq_eoj_done;
  smo_cacc_t [SMO_SAMPLES_PER_WORD-1:0] prec_out_sums;

  logic seq_idft_go_valid;
  logic idft_seq_go_ready;
  smo_tp_go_t seq_idft_go;
  logic idft_seq_busy;
  logic seq_idft_op_ready;
  smo_cmac_op_t idft_seq_op;
  logic idft_seq_sample_valid;
  logic seq_idft_sample_ready;
  smo_dm_in_t idft_seq_sample;
  logic idft_seq_done_valid;
  logic seq_idft_done_ready;
  smo_slot_t idft_seq_done;

  logic ssor_start;
  logic ssor_start_at_reset;
  logic ssor_busy;

  smo_seq #(
      .SSOR_PRBS(SSOR_PRBS),
      .PRECODER (PRECODER)
  ) u_seq (
      .*
  );

  smo_cmac #(
      .PRECODER(PRECODER)
  ) u_cmac (
      .clk         (clk),
      .rst_n       (rst_n),
      .seq_cmac_op (seq_cmac_op),
      .cmac_seq_res(cmac_seq_res)
  );

  // Test knobs
  int demap_ready_pct;
  int cmd_ready_pct;
  int iq_valid_pct;
  int ldl_latency_min;
  int ldl_latency_max;

  // Stimulus tables, one entry per PRB of the run
  int prb_count;
  int prb_job[MAX_PRB];
  int prb_num[MAX_PRB];
  int prb_layers[MAX_PRB];
  int prb_syms[MAX_PRB];
  int prb_eh[MAX_PRB];
  int prb_em[MAX_PRB][SMO_LAYERS];
  int shifts_negative;
  int shifts_saturating;
  int shifts_to_zero;
  int col_shift_seen[16];
  bit full_scale_job;
  int full_scale_prbs;
  bit prb_chan_err[MAX_PRB];
  int prb_iq_err_sym[MAX_PRB];
  smo_prb_cmd_t prb_cmd[MAX_PRB];
  cplx_t hm[MAX_PRB][PORTS][SMO_LAYERS];
  cplx_t m16[MAX_PRB][SMO_LAYERS][SMO_LAYERS];
  int prb_beta[MAX_PRB][SMO_LAYERS];
  bit prb_erased[MAX_PRB][SMO_LAYERS];
  int job_count;
  int job_slot[MAX_JOBS];
  int job_kmin[MAX_JOBS];
  int job_wp[MAX_JOBS][PORTS];
  bit job_bad[MAX_JOBS];
  int job_first_prb[MAX_JOBS];
  int job_last_prb[MAX_JOBS];

  // Jobs whose whitening item comes late, a number of cycles after their
  // end-of-job item reached the port
  bit job_late_white[MAX_JOBS];
  int job_eoj_cycle[MAX_JOBS];
  int eoj_jobs[$];
  int late_white_min;
  int late_white_max;
  int late_white_due;
  int late_white_cases;
  bit slot_order;

  // Jobs whose end-of-job item reaches the port late, after the first PRB of
  // the other slot's next job has had time to be handed to the apply
  bit job_late_eoj[MAX_JOBS];
  int late_eoj_min;
  int late_eoj_max;
  int late_eoj_due;
  int late_eoj_cases;

  // Expected items by key, and what arrived
  smo_dm_in_t expect_item[longint];
  bit seen_item[longint];
  int items_seen;
  int eoj_seen[MAX_JOBS];
  int segments_open;
  int closes_seen;
  int cmds_seen;
  int segments_seen;
  int last_key;
  int gram_prb;
  int gram_entries;
  smo_cacc_t gram_got[SMO_GRAM_ENTRIES];
  int minv_pending_prb[$];
  int minv_due[$];
  int ssor_pending_prb[$];
  int ssor_due[$];
  int ssor_latency_min;
  int ssor_latency_max;
  int ssor_prbs_formed;
  int ssor_in_flight_max;
  int ssor_in_flight_min;
  int ssor_first_wait_max;
  int ssor_job_pct;
  int ssor_wait_max;
  logic rst_n_q;
  int reset_offers;
  int ssor_free_wait_max;
  int busy_cycles;
  int eoj_wait_cycles;
  int run_cycles;
  int first_item_cycle[MAX_PRB];
  int formed_layers;
  smo_cmac_mode_e pass_mode;
  int pass_ops;
  int apply_words;
  int last_apply_cycle;
  int apply_gap_max;
  int apply_gap_sum;
  int apply_gaps;

  // Release-wait targets
  bit release_target[MAX_PRB];
  bit minv_hold[MAX_PRB];
  bit gram_done[MAX_PRB];
  int minv_last_cycle[MAX_PRB];
  int last_release_buf;
  int last_release_prb;
  int release_wait_cases;
  bit late_passes;

  // Precoding jobs: W16 and norms from the Gram time, Wn once the stub has answered the norms
  bit job_prec[MAX_JOBS];
  int prec_job_pct;
  int prb_sym0[MAX_PRB];
  longint w16_re[MAX_PRB][SMO_LAYERS][PORTS];
  longint w16_im[MAX_PRB][SMO_LAYERS][PORTS];
  longint wn_re[MAX_PRB][SMO_LAYERS][PORTS];
  longint wn_im[MAX_PRB][SMO_LAYERS][PORTS];
  longint norm_of[MAX_PRB][SMO_LAYERS];
  bit wn_ready[MAX_PRB];
  bit norm_done[MAX_PRB];
  int prec_items[MAX_PRB];
  bit prec_seen[longint];
  int prec_eoj_out[MAX_JOBS];
  int prec_open_g[SMO_SLOTS];
  int prec_items_total;
  int prec_items_epoch;
  int prec_closes;
  int prec_norms;
  int credits_back;
  int credit_min;
  int credit_max;
  int credit_hold_pct;
  int scale_latency_min;
  int scale_latency_max;
  int eoj_done_max;
  int eoj_done_seen;
  int prec_eoj_popped;
  int eoj_hold_cycles;
  int credit_stall_cycles;
  int scale_g[$];
  int scale_due[$];
  int credit_due[$];
  int eoj_done_due[$];
  bit apply_kind[$];
  int apply_word_expect[$];

  // Transform-precoded jobs: one layer of each PRB is the TP layer, and a stand-in for smo_idft runs phase 2
  int tp_job_pct;
  int tp_seed = 1;
  bit job_tp[MAX_JOBS];
  bit job_released[MAX_JOBS];
  int job_p1_end[MAX_JOBS];
  int job_go[MAX_JOBS];
  bit job_cancel[MAX_JOBS];
  bit job_done[MAX_JOBS];
  int job_samples_sent[MAX_JOBS];
  int job_samples_seen[MAX_JOBS];
  smo_dm_in_t sample_expect[$];
  int tp_lanes_seen;
  int idft_ops_passed;
  int idft_results_masked;
  int idft_grant_cycles;
  int idft_wait_max;
  int tp_cancels;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    if ($test$plusargs("trace") && cycle > 9700 && cycle < 9800 && seq_cmac_op.valid)
      $display(
          "%0d op mode %0d k %0d first %0d last %0d eng %0d",
          cycle,
          seq_cmac_op.mode,
          seq_cmac_op.reg_sel,
          seq_cmac_op.first,
          seq_cmac_op.last,
          u_seq.u_eng.front_q
      );
    cycle <= cycle + 1;
    if (rst_n && seq_jobq_array_busy) busy_cycles <= busy_cycles + 1;
    // an SSOR operation offered in the first cycle after reset
    rst_n_q <= rst_n;
    if (rst_n && !rst_n_q && ssor_start_at_reset) begin
      if (ssor_seq_op_valid) reset_offers++;
      else fail("no SSOR operation offered in the first cycle after reset");
    end
    if (cycle > watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors < 30) $display("ERROR: %s (cycle %0d)", what, cycle);
  endtask

  // Spec arithmetic
  function automatic longint rnd(input longint v, input int s);
    if (s <= 0) return v;
    return (v + (longint'(1) <<< (s - 1))) >>> s;
  endfunction

  function automatic longint sat(input longint v, input int n);
    longint limit = (longint'(1) <<< (n - 1)) - 1;
    if (v > limit) return limit;
    if (v < -limit) return -limit;
    return v;
  endfunction

  function automatic int bit_length(input longint v);
    int n = 0;
    while (v > 0) begin
      n++;
      v = v >>> 1;
    end
    return n;
  endfunction

  function automatic longint rand16();
    case ($urandom_range(
        0, 9
    ))
      0: return -32768;
      1: return 32767;
      2: return 0;
      default: return longint'($signed(16'($urandom)));
    endcase
  endfunction

  function automatic longint x_value(input longint acc, input int s);
    if (s >= 62) return 0;
    if (s >= 0) return sat(rnd(acc, s), SMO_X_W);
    if (-s >= 30)
      return acc == 0 ? 0 : sat(acc < 0 ? -(longint'(1) <<< 30) : (longint'(1) <<< 30), SMO_X_W);
    return sat(acc <<< (-s), SMO_X_W);
  endfunction

  function automatic longint item_key(input int g, input int dsym, input int re, input int q);
    return ((longint'(g) * 16 + longint'(dsym)) * 16 + longint'(re)) * 4 + longint'(q);
  endfunction

  function automatic cplx_t hw_of(input int g, input int p, input int j);
    cplx_t  v = '{0, 0};
    longint factor = longint'(job_wp[prb_job[g]][p]);
    if (j < prb_layers[g] && prb_cmd[g].precode) begin
      v = hm[g][p][j];
    end else if (j < prb_layers[g]) begin
      v.re = sat(rnd(hm[g][p][j].re * factor, 15), 16);
      v.im = sat(rnd(hm[g][p][j].im * factor, 15), 16);
    end
    return v;
  endfunction

  // Column shift of layer j: the largest n from 0 to 15 for which every I and Q value v of the
  // column gives -32768 <= v * 2^n <= 32767, and 0 at or above L
  function automatic int col_shift_of(input int g, input int j);
    int shift = 15;
    if (j >= prb_layers[g]) return 0;
    for (int p = 0; p < PORTS; p++) begin
      cplx_t h = hw_of(g, p, j);
      for (int k = 0; k < 2; k++) begin
        longint v = k == 0 ? h.re : h.im;
        while (shift > 0 && (v * (longint'(1) <<< shift) > 32767 || v * (longint'(1) <<< shift) < -32768))
        shift--;
      end
    end
    return shift;
  endfunction

  // Whitened channel as the weight passes read it, column j shifted left by its column shift
  function automatic cplx_t hw_shifted(input int g, input int p, input int j, input int shift);
    cplx_t  h = hw_of(g, p, j);
    longint scale = longint'(1) <<< shift;
    h.re = h.re * scale;
    h.im = h.im * scale;
    return h;
  endfunction

  // Expected Gram entry (i <= j) of a PRB, from the unshifted columns
  function automatic cplx_t gram_of(input int g, input int i, input int j);
    cplx_t s = '{0, 0};
    for (int p = 0; p < PORTS; p++) begin
      cplx_t a = hw_of(g, p, i);
      cplx_t b = hw_of(g, p, j);
      s.re += a.re * b.re + a.im * b.im;
      s.im += a.re * b.im - a.im * b.re;
    end
    return s;
  endfunction

  // IQ sample of a PRB, data symbol, RE and port, from a hash so that it needs no storage
  function automatic cplx_t ym_of(input int g, input int dsym, input int re, input int p);
    cplx_t v;
    int unsigned h = (g * 7919 + dsym * 104729 + re * 1299709 + p * 15485863) ^ 32'h5bd1e995;
    h = h * 32'h01000193 ^ (h >> 13);
    h = h * 32'h01000193 ^ (h >> 15);
    v.re = longint'($signed(16'(h)));
    v.im = longint'($signed(16'(h >> 16)));
    if ((h & 32'hff00_0000) == 32'h0300_0000) v.re = -32768;
    return v;
  endfunction

  function automatic int ey_of(input int g, input int dsym);
    return (g * 5 + dsym * 3) % 16;
  endfunction

  // Expected items of a PRB, from spec arithmetic
  task automatic build_expect(input int g);
    cplx_t wc[SMO_LAYERS][PORTS];
    int sw[SMO_LAYERS];
    int shift[SMO_LAYERS];
    int job = prb_job[g];
    for (int j = 0; j < SMO_LAYERS; j++) shift[j] = col_shift_of(g, j);
    for (int i = 0; i < SMO_LAYERS; i++) begin
      cplx_t wm[PORTS];
      longint peak = 0;
      for (int p = 0; p < PORTS; p++) begin
        wm[p] = '{0, 0};
        for (int j = 0; j < prb_layers[g]; j++) begin
          cplx_t h = hw_shifted(g, p, j, shift[j]);
          if (h.re > 32767 || h.re < -32768 || h.im > 32767 || h.im < -32768)
            fail($sformatf("shifted column %0d of PRB %0d leaves 16 bits", j, g));
          wm[p].re += m16[g][i][j].re * h.re + m16[g][i][j].im * h.im;
          wm[p].im += m16[g][i][j].im * h.re - m16[g][i][j].re * h.im;
        end
        if (wm[p].re > peak) peak = wm[p].re;
        if (-wm[p].re > peak) peak = -wm[p].re;
        if (wm[p].im > peak) peak = wm[p].im;
        if (-wm[p].im > peak) peak = -wm[p].im;
      end
      sw[i] = bit_length(peak) > 15 ? bit_length(peak) - 15 : 0;
      norm_of[g][i] = 0;
      for (int p = 0; p < PORTS; p++) begin
        cplx_t w16;
        w16.re = sat(rnd(wm[p].re, sw[i]), 16);
        w16.im = sat(rnd(wm[p].im, sw[i]), 16);
        wc[i][p].re = sat(rnd(w16.re * job_wp[job][p], 15), 16);
        wc[i][p].im = sat(rnd(w16.im * job_wp[job][p], 15), 16);
        w16_re[g][i][p] = i < prb_layers[g] ? w16.re : 0;
        w16_im[g][i][p] = i < prb_layers[g] ? w16.im : 0;
        norm_of[g][i] += w16_re[g][i][p] * w16_re[g][i][p] + w16_im[g][i][p] * w16_im[g][i][p];
      end
    end
    if (prb_cmd[g].precode) return;
    for (int d = 0; d < prb_syms[g]; d++) begin
      for (int re = 0; re < SMO_RE_PER_PRB; re++) begin
        longint acc_re[SMO_LAYERS];
        longint acc_im[SMO_LAYERS];
        for (int i = 0; i < SMO_LAYERS; i++) begin
          acc_re[i] = 0;
          acc_im[i] = 0;
          for (int p = 0; p < PORTS; p++) begin
            cplx_t y = ym_of(g, d, re, p);
            acc_re[i] += wc[i][p].re * y.re - wc[i][p].im * y.im;
            acc_im[i] += wc[i][p].re * y.im + wc[i][p].im * y.re;
          end
        end
        for (int q = 0; q < 4; q++) begin
          smo_dm_in_t it = '0;
          it.slot = smo_slot_t'(job_slot[job]);
          it.prb = SMO_PRB_W'(prb_num[g]);
          it.data_symbol = SMO_SYM_W'(d);
          it.re = SMO_RE_W'(re);
          it.last_re = q == 3;
          it.last_symbol = q == 3 && re == 11;
          it.last_prb = q == 3 && re == 11 && d == prb_syms[g] - 1;
          for (int n = 0; n < 2; n++) begin
            int i = 2 * q + n;
            int s = prb_em[g][i] + prb_eh[g] + 2 * job_kmin[job] + ey_of(g, d) - sw[i];
            it.lane[n].valid = i < prb_layers[g];
            it.lane[n].tp = i < prb_layers[g] && prb_cmd[g].layer[i].tp;
            it.lane[n].layer = SMO_LAYER_W'(i);
            it.lane[n].report_idx = prb_cmd[g].layer[i].report_idx;
            it.lane[n].mod = prb_cmd[g].layer[i].mod;
            if (i < prb_layers[g] && !prb_erased[g][i]) begin
              it.lane[n].beta = SMO_BETA_W'(prb_beta[g][i]);
              it.lane[n].x_re = SMO_X_W'(x_value(acc_re[i], s));
              it.lane[n].x_im = SMO_X_W'(x_value(acc_im[i], s));
              if (s < 0) shifts_negative++;
              if (s <= -int'(SMO_X_W)) shifts_saturating++;
              if (s > int'(SMO_ACC_W)) shifts_to_zero++;
            end
          end
          expect_item[item_key(g, d, re, q)] = it;
        end
      end
    end
  endtask

  // Row exponents come from a stream of their own, so that the rest of the stimulus is drawn as before
  int em_seed = 1;

  function automatic int em_draw(input int low, input int high);
    int unsigned value = $random(em_seed);
    return low + int'(value % (high - low + 1));
  endfunction

  // Column sizes too: one column in eight at full scale, the others scaled down by 1 to 15 bits, made of
  // -1, 0 and 1 only, all zero, or tiny but for one port (port 0, port 31 or any), so that the column
  // shifts reach every value from 0 to 15 and may rest on the first or last port the Gram pass reads.
  // The scaled columns take the sizes in turn.
  // Their stream is a plain xorshift, because $random with a seed variable moves Verilator's $urandom
  // stream.
  int unsigned size_state = 1;
  int size_turn = 0;

  function automatic int size_draw(input int low, input int high);
    size_state ^= size_state << 13;
    size_state ^= size_state >> 17;
    size_state ^= size_state << 5;
    return low + int'(size_state % (high - low + 1));
  endfunction

  function automatic longint sized(input longint v, input int size);
    if (size == 16) return 0;
    if (size == 17) return longint'(size_draw(-1, 1));
    return v >>> size;
  endfunction

  function automatic bit prec_job();
    return prec_job_pct > 0 && $urandom_range(0, 99) < prec_job_pct;
  endfunction

  function automatic int tp_draw(input int low, input int high);
    int unsigned value = $random(tp_seed);
    return low + int'(value % (high - low + 1));
  endfunction

  function automatic int tp_word();
    return $random(tp_seed);
  endfunction

  function automatic bit ssor_job();
    return ssor_job_pct > 0 && $urandom_range(0, 99) < ssor_job_pct;
  endfunction

  // Job set-up: PRBs with random channels, M matrices and layer contexts
  task automatic add_job(input int prbs, input int layers, input int syms, input int err_kind,
                         input bit ssor = 1'b0, input bit prec = 1'b0);
    int job = job_count++;
    job_slot[job] = job % 2;
    job_prec[job] = prec;
    job_kmin[job] = prec ? 0 : $urandom_range(0, 3);
    job_bad[job]  = err_kind != 0;
    job_tp[job]   = tp_job_pct > 0 && !prec && tp_draw(0, 99) < tp_job_pct;
    for (int p = 0; p < PORTS; p++) begin
      job_wp[job][p] = ($urandom_range(0, 7) == 0) ?
          0 : (($urandom_range(0, 3) == 0) ? 32767 : $urandom_range(1, 32767));
    end
    job_first_prb[job] = prb_count;
    for (int n = 0; n < prbs; n++) begin
      int g = prb_count++;
      int l = layers == 0 ? $urandom_range(1, 8) : layers;
      int em_base;
      int col_size[SMO_LAYERS];
      int spike_port[SMO_LAYERS];
      int spike_size[SMO_LAYERS];
      prb_job[g] = job;
      prb_num[g] = 3 * n + 1;
      prb_layers[g] = l;
      prb_syms[g] = syms;
      prb_eh[g] = $urandom_range(0, 15);
      em_base = $urandom_range(0, 24) - 4;
      prb_chan_err[g] = err_kind == 1 && n == prbs / 2;
      prb_iq_err_sym[g] = (err_kind == 2 && n == prbs / 2) ? syms / 2 : -1;
      prb_cmd[g] = '0;
      prb_cmd[g].slot = smo_slot_t'(job_slot[job]);
      prb_cmd[g].ssor = ssor && !prec;
      prb_cmd[g].precode = prec;
      prb_sym0[g] = $urandom_range(0, SMO_SYMBOLS - syms);
      prb_cmd[g].job_first = n == 0;
      prb_cmd[g].job_last = n == prbs - 1;
      prb_cmd[g].phase2 = job_tp[job];
      prb_cmd[g].prb = SMO_PRB_W'(prb_num[g]);
      prb_cmd[g].n_layers = SMO_LAYER_CNT_W'(l);
      for (int i = 0; i < SMO_LAYERS; i++) begin
        prb_cmd[g].layer[i].report_idx = 6'($urandom_range(0, 63));
        prb_cmd[g].layer[i].mod = smo_mod_e'($urandom_range(0, 3));
        prb_erased[g][i] = i < l && $urandom_range(0, 9) == 0;
        prb_beta[g][i] = (i < l && !prb_erased[g][i]) ? $urandom_range(1, 262143) : 0;
      end
      if (job_tp[job]) prb_cmd[g].layer[tp_draw(0, l-1)].tp = 1'b1;
      for (int j = 0; j < SMO_LAYERS; j++) begin
        col_size[j] = 0;
        if (size_draw(0, 7) != 0) begin
          col_size[j] = 1 + size_turn % 18;
          size_turn++;
        end
        case (size_draw(
            0, 2
        ))
          0: spike_port[j] = 0;
          1: spike_port[j] = PORTS - 1;
          default: spike_port[j] = size_draw(0, PORTS - 1);
        endcase
        spike_size[j] = size_draw(0, 13);
      end
      for (int p = 0; p < PORTS; p++) begin
        for (int j = 0; j < SMO_LAYERS; j++) begin
          automatic
          int
          size = col_size[j] < 18 ? col_size[j] : (p == spike_port[j] ? spike_size[j] : 15);
          hm[g][p][j].re = j < l ? sized(rand16(), size) : 0;
          hm[g][p][j].im = j < l ? sized(rand16(), size) : 0;
        end
      end
      for (int i = 0; i < SMO_LAYERS; i++) begin
        for (int j = 0; j < SMO_LAYERS; j++) begin
          // rows of M at or above L stay non-zero in a precoding PRB, whose load must ignore them
          bit zero = (i >= l && !prec) || j >= l || prb_erased[g][i];
          m16[g][i][j].re = zero ? 0 : (rand16() == -32768 ? -32767 : rand16());
          m16[g][i][j].im = zero ? 0 : longint'($signed(16'($urandom_range(0, 65534) - 32767)));
        end
        // One exponent per row, spread around the PRB's over the range of a detection job (-13 to 24), and on
        // one row in eight any value of the field. A zero row has exponent 0.
        prb_em[g][i] = em_base + em_draw(-9, 4);
        if (em_draw(0, 7) == 0) prb_em[g][i] = em_draw(-128, 127);
        if ((i >= l && !prec) || prb_erased[g][i]) prb_em[g][i] = 0;
      end
      // The accumulators' worst case: every part of the channel at -32768 and of M at -32767, so that
      // every product of a weight pass adds 2 * 32767 * 32768 with the same sign. Set after the draws,
      // so that the rest of the stimulus stays as it was.
      if (full_scale_job && n == 0) begin
        full_scale_prbs++;
        for (int j = 0; j < l; j++) begin
          for (int p = 0; p < PORTS; p++) hm[g][p][j] = '{-32768, -32768};
          for (int i = 0; i < SMO_LAYERS; i++) begin
            if (m16[g][i][j].re != 0 || m16[g][i][j].im != 0) m16[g][i][j] = '{-32767, -32767};
          end
        end
      end
    end
    job_last_prb[job] = prb_count - 1;
  endtask

  // A release-wait target PRB g has an error on its first IQ word. Its M rows wait until the front has let
  // go of PRB g + 1.
  task automatic add_release_target(input int g);
    job_bad[prb_job[g]] = 1'b1;
    prb_iq_err_sym[g] = 0;
    release_target[g] = 1'b1;
    minv_hold[g] = 1'b1;
  endtask

  // The tile after a target comes once every earlier IQ word is taken and the target's Gram is sent, so
  // that the front takes it ahead at once. Unless late_passes is set, smo_ssor's passes are done too.
  function automatic bit tile_after_target_due(input int g);
    bit passes_done = !ssor_busy && u_ssor.bursts_done == ssor_rows_done + ssor_pending_prb.size();
    return iq_queue.size() == 0 && !tile_seq_iq_valid && gram_done[g] && (late_passes || passes_done);
  endfunction

  // Tile stub: two channel buffers, the IQ stream in rd_dma order
  bit chan_busy[2];
  int chan_prb[2];
  smo_word8_t chan_mem[2][SMO_LAYERS][4];
  smo_iq_word_t iq_queue[$];
  int next_chan_buf;
  smo_chan_tile_t chan_next[2];
  bit chan_post[2];

  // The tile status is driven from here only. place_chan posts a new tile,
  // and only clear_run drops a post, because a post may come in the very
  // cycle that reset is released.
  always @(posedge clk) begin
    if (!rst_n) begin
      tile_seq_chan_rd_data <= '0;
      tile_seq_chan <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (chan_post[b]) begin
          tile_seq_chan[b] <= chan_next[b];
          chan_post[b] = 1'b0;
        end
      end
      if (seq_tile_chan_rd_en) begin
        tile_seq_chan_rd_data <= chan_mem[seq_tile_chan_rd_buf][seq_tile_chan_rd_col][seq_tile_chan_rd_word];
        if (!chan_busy[seq_tile_chan_rd_buf]) fail("read of a free channel buffer");
      end
      if (seq_tile_chan_wr_en) begin
        chan_mem[seq_tile_chan_wr_buf][seq_tile_chan_wr_col][seq_tile_chan_wr_word] <= seq_tile_chan_wr_data;
        if (!chan_busy[seq_tile_chan_wr_buf]) fail("write to a free channel buffer");
      end
      if (seq_tile_chan_release) begin
        automatic int b = int'(seq_tile_chan_release_buf);
        automatic int g = chan_prb[b];
        if (!chan_busy[b]) fail("release of a free channel buffer");
        // As in smo_tile, a release must name a buffer that shows a tile. Without this check a second
        // release of one tile frees the next tile in silence when that tile is placed in the same cycle.
        if (!tile_seq_chan[b].valid) begin
          fail($sformatf("release of channel buffer %0d, which shows no tile", b));
        end else begin
          if (g > 0 && minv_hold[g-1]) minv_hold[g-1] = 1'b0;
          // release-wait case reached
          if (release_target[g] && last_release_buf == 1 - b && !gram_done[last_release_prb] &&
              gram_done[g] && minv_last_cycle[g] == int'(cycle) - 1)
            release_wait_cases++;
          last_release_buf = b;
          last_release_prb = g;
        end
        chan_busy[b] <= 1'b0;
        tile_seq_chan[b].valid <= 1'b0;
      end
    end
  end

  task automatic place_chan(input int g);
    int b = next_chan_buf;
    while (chan_busy[b]) @(posedge clk);
    for (int j = 0; j < SMO_LAYERS; j++) begin
      for (int w = 0; w < 4; w++) begin
        for (int c = 0; c < 8; c++) begin
          chan_mem[b][j][w][c].re = 16'(hm[g][8*w+c][j].re);
          chan_mem[b][j][w][c].im = 16'(hm[g][8*w+c][j].im);
        end
      end
    end
    chan_busy[b] = 1'b1;
    chan_prb[b] = g;
    chan_next[b].valid = 1'b1;
    chan_next[b].err = prb_chan_err[g];
    chan_next[b].exponent = SMO_EXP_W'(prb_eh[g]);
    chan_next[b].cmd = prb_cmd[g];
    chan_post[b] = 1'b1;
    next_chan_buf = 1 - b;
    @(posedge clk);
  endtask

  task automatic push_iq(input int g, input int d);
    while (iq_queue.size() >= 96) @(posedge clk);
    for (int re = 0; re < SMO_RE_PER_PRB; re++) begin
      for (int w = 0; w < 4; w++) begin
        smo_iq_word_t it = '0;
        it.err = prb_iq_err_sym[g] == d;
        it.slot = prb_cmd[g].slot;
        it.prb = SMO_PRB_W'(prb_num[g]);
        it.symbol = prb_cmd[g].precode ? SMO_SYM_W'(prb_sym0[g] + d) : SMO_SYM_W'(d + 1);
        it.data_symbol = SMO_SYM_W'(d);
        it.last_symbol = d == prb_syms[g] - 1;
        it.re = SMO_RE_W'(re);
        it.word = 2'(w);
        it.last = re == 11 && w == 3;
        it.exponent = prb_cmd[g].precode ? '0 : SMO_EXP_W'(ey_of(g, d));
        it.cmd = prb_cmd[g];
        for (int c = 0; c < 8; c++) begin
          cplx_t y = prb_cmd[g].precode ? ym_of(g, d, re, c) : ym_of(g, d, re, 8 * w + c);
          it.data[c].re = 16'(y.re);
          it.data[c].im = 16'(y.im);
        end
        iq_queue.push_back(it);
      end
    end
  endtask

  task automatic push_eoj(input int job);
    smo_iq_word_t it = '0;
    it.eoj = 1'b1;
    it.slot = smo_slot_t'(job_slot[job]);
    it.cmd.eoj = 1'b1;
    it.cmd.slot = smo_slot_t'(job_slot[job]);
    it.cmd.eoj_status = job_bad[job] ? SMO_ST_READ_ERROR : SMO_ST_OK;
    it.cmd.phase2 = job_tp[job];
    // A job without a PRB shows no tile, so its type comes on the item, as the job queue sets it
    if (job_last_prb[job] < job_first_prb[job]) it.cmd.precode = job_prec[job];
    while (iq_queue.size() >= 96) @(posedge clk);
    iq_queue.push_back(it);
    eoj_jobs.push_back(job);
  endtask

  // Stream order of rd_dma: the channel of PRB p+1 before the IQ of PRB p
  task automatic run_stream();
    for (int job = 0; job < job_count; job++) begin
      // a job of the other direction starts once the previous job is done
      if (job > 0 && job_prec[job] != job_prec[job-1]) begin
        while (eoj_seen[job-1] == 0) @(posedge clk);
      end
      // As in the block, a job may wait for the end of the slot's previous job
      if (slot_order && job > 1) begin
        while (eoj_seen[job-2] == 0) @(posedge clk);
      end
      for (int g = job_first_prb[job]; g <= job_last_prb[job]; g++) begin
        if (g == job_first_prb[job]) place_chan(g);
        // A target's IQ, with its error, follows a few cycles after the next tile, while the front still
        // works on that tile
        if (release_target[g]) begin
          while (!tile_after_target_due(g)) @(posedge clk);
        end
        if (g < job_last_prb[job]) place_chan(g + 1);
        if (release_target[g]) repeat (4) @(posedge clk);
        for (int d = 0; d < prb_syms[g]; d++) push_iq(g, d);
      end
      push_eoj(job);
      // smo_rd_dma issues no read of a later job before phase 2's last scratch read
      if (job_tp[job]) begin
        while (!job_released[job]) @(posedge clk);
      end
    end
  endtask

  // IQ stream driver with random valid gaps; a presented word stays until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      tile_seq_iq_valid <= 1'b0;
      tile_seq_iq <= '0;
    end else begin
      if (tile_seq_iq_valid && tile_seq_iq_ready) begin
        if (tile_seq_iq.eoj && job_late_eoj[eoj_jobs[0]] && u_seq.apply_active_q &&
            u_seq.apply_slot_q != tile_seq_iq.slot)
          late_eoj_cases++;
        if (tile_seq_iq.eoj) void'(eoj_jobs.pop_front());
        void'(iq_queue.pop_front());
      end
      if (!tile_seq_iq_valid || tile_seq_iq_ready) begin
        automatic bit late = iq_queue.size() > 0 && iq_queue[0].eoj && job_late_eoj[eoj_jobs[0]];
        if (late && late_eoj_due < 0)
          late_eoj_due = cycle + $urandom_range(late_eoj_min, late_eoj_max);
        if (late && cycle < late_eoj_due) begin
          tile_seq_iq_valid <= 1'b0;
        end else if (iq_queue.size() > 0 && $urandom_range(0, 99) < iq_valid_pct) begin
          tile_seq_iq_valid <= 1'b1;
          tile_seq_iq <= iq_queue[0];
          if (iq_queue[0].eoj && job_eoj_cycle[eoj_jobs[0]] < 0) job_eoj_cycle[eoj_jobs[0]] = cycle;
          if (iq_queue[0].eoj) late_eoj_due = -1;
        end else begin
          tile_seq_iq_valid <= 1'b0;
        end
      end
    end
  end

  // Whitening factors, one message a job in job order. A late item waits
  // until its job's end-of-job item has stood at the port for a while.
  int whiten_next;
  function automatic bit white_due(input int job);
    if (!job_late_white[job]) return 1'b1;
    if (job_eoj_cycle[job] < 0) return 1'b0;
    if (late_white_due < 0)
      late_white_due = job_eoj_cycle[job] + $urandom_range(late_white_min, late_white_max);
    return cycle >= late_white_due;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ldl_seq_whiten_valid <= 1'b0;
    end else begin
      if (ldl_seq_whiten_valid && ldl_seq_whiten_ready) begin
        ldl_seq_whiten_valid <= 1'b0;
        if (job_late_white[whiten_next] && job_eoj_cycle[whiten_next] >= 0 && eoj_seen[whiten_next] == 0)
          late_white_cases++;
        whiten_next = whiten_next + 1;
        late_white_due = -1;
      end else if (!ldl_seq_whiten_valid && whiten_next < job_count && white_due(
              whiten_next
          ) && $urandom_range(
              0, 3
          ) == 0) begin
        ldl_seq_whiten_valid <= 1'b1;
        ldl_seq_whiten.slot  <= smo_slot_t'(job_slot[whiten_next]);
        ldl_seq_whiten.kmin  <= SMO_EXP_W'(job_kmin[whiten_next]);
        for (int p = 0; p < PORTS; p++)
        ldl_seq_whiten.wp[p] <= SMO_WHITE_W'(job_wp[whiten_next][p]);
      end
    end
  end

  // Weight-unit stubs. smo_ldl and smo_ssor each check every Gram entry they
  // take and answer with M after a random latency; smo_ssor also runs its
  // product passes on the array first. Both sides live in one block, so that
  // the end-of-job check sees the queues before this cycle's updates.
  int minv_row;
  int ssor_minv_row;
  // PRBs whose last M row smo_ssor has sent, since reset
  int ssor_rows_done;
  int gram_slot;

  tb_seq_ssor u_ssor (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (ssor_start),
      .start_at_reset   (ssor_start_at_reset),
      .busy             (ssor_busy),
      .ssor_seq_op_valid(ssor_seq_op_valid),
      .seq_ssor_op_ready(seq_ssor_op_ready),
      .ssor_seq_op      (ssor_seq_op),
      .cmac_seq_res     (cmac_seq_res)
  );

  // One Gram entry taken by either unit; gives the PRB when it was the last
  task automatic take_gram(input smo_gram_t e, input bit ssor, output int done);
    int g = -1;
    done = -1;
    for (int n = 0; n < prb_count; n++) begin
      if (prb_cmd[n].slot == e.slot && prb_num[n] == int'(e.prb) && n >= gram_prb) begin
        g = n;
        break;
      end
    end
    if (g < 0) begin
      fail($sformatf("Gram of unknown PRB %0d", e.prb));
    end else begin
      automatic int i = int'(e.row);
      automatic int j = int'(e.col);
      automatic cplx_t v = gram_of(g, i, j);
      checks++;
      if (prb_cmd[g].ssor != ssor)
        fail($sformatf("Gram of PRB %0d sent to the wrong weight unit", g));
      if (i > j || longint'($signed(e.value.re)) != v.re || longint'($signed(e.value.im)) != v.im)
        fail($sformatf(
             "Gram (%0d,%0d) of PRB %0d: %0d,%0d expected %0d,%0d",
             i,
             j,
             g,
             $signed(
                 e.value.re
             ),
             $signed(
                 e.value.im
             ),
             v.re,
             v.im
             ));
      if (int'(e.exponent) != prb_eh[g] + job_kmin[prb_job[g]]) fail("Gram exponent");
      for (int c = 0; c < SMO_LAYERS; c++) begin
        automatic int want = col_shift_of(g, c);
        if (int'(e.col_shift[c]) != want)
          fail($sformatf("column shift %0d of PRB %0d: %0d expected %0d", c, g, e.col_shift[c], want
               ));
        if (e.last && c < prb_layers[g]) col_shift_seen[want]++;
      end
      if (int'(e.n_layers) != prb_layers[g]) fail("Gram layer count");
      // smo_ldl holds one PRB; smo_ssor holds up to two of its own mode
      if (gram_entries == 0) begin
        if (minv_pending_prb.size() != 0 || (!ssor && ssor_pending_prb.size() != 0))
          fail("Gram sent while another PRB waits for M");
        if (ssor && ssor_pending_prb.size() >= SSOR_PRBS)
          fail($sformatf("Gram sent to smo_ssor while it holds %0d PRBs", ssor_pending_prb.size()));
      end
      gram_entries++;
      gram_slot = int'(e.slot);
      if (e.last) begin
        if (gram_entries != SMO_GRAM_ENTRIES) fail("Gram entry count");
        gram_entries = 0;
        gram_prb = g + 1;
        gram_done[g] = 1'b1;
        build_expect(g);
        done = g;
      end
    end
  endtask

  function automatic smo_minv_row_t minv_of(input int g, input int row);
    smo_minv_row_t m = '0;
    m.slot = prb_cmd[g].slot;
    m.prb = SMO_PRB_W'(prb_num[g]);
    m.row = SMO_LAYER_W'(row);
    m.last = row == 7;
    m.exponent = SMO_MEXP_W'(prb_em[g][row]);
    m.erased = prb_erased[g][row];
    m.beta = SMO_BETA_W'(prb_beta[g][row]);
    for (int j = 0; j < SMO_LAYERS; j++) begin
      m.value[j].re = 16'(m16[g][row][j].re);
      m.value[j].im = 16'(m16[g][row][j].im);
    end
    return m;
  endfunction

  always @(posedge clk) begin
    ssor_start <= 1'b0;
    if (!rst_n) begin
      ldl_seq_minv_valid  <= 1'b0;
      seq_ldl_gram_ready  <= 1'b0;
      ssor_seq_minv_valid <= 1'b0;
      seq_ssor_gram_ready <= 1'b0;
      minv_row = 0;
      ssor_minv_row = 0;
      ssor_rows_done = 0;
      gram_entries = 0;
    end else begin
      // An end-of-job item may pass only once every M row of its slot's sent Grams is taken
      if (tile_seq_iq_valid && tile_seq_iq.eoj) begin
        automatic bit gram_busy = 1'b0;
        for (int n = 0; n < minv_pending_prb.size(); n++) begin
          if (int'(prb_cmd[minv_pending_prb[n]].slot) == int'(tile_seq_iq.slot) &&
              !(n == 0 && ldl_seq_minv_valid && ldl_seq_minv_ready && ldl_seq_minv.last))
            gram_busy = 1'b1;
        end
        for (int n = 0; n < ssor_pending_prb.size(); n++) begin
          if (int'(prb_cmd[ssor_pending_prb[n]].slot) == int'(tile_seq_iq.slot) &&
              !(n == 0 && ssor_seq_minv_valid && ssor_seq_minv_ready && ssor_seq_minv.last))
            gram_busy = 1'b1;
        end
        if (gram_entries > 0 && gram_slot == int'(tile_seq_iq.slot)) gram_busy = 1'b1;
        if (seq_ldl_gram_valid && seq_ldl_gram_ready && seq_ldl_gram.slot == tile_seq_iq.slot)
          gram_busy = 1'b1;
        if (seq_ssor_gram_valid && seq_ssor_gram_ready && seq_ssor_gram.slot == tile_seq_iq.slot)
          gram_busy = 1'b1;
        if (gram_busy && tile_seq_iq_ready)
          fail("end-of-job item taken before the last M row of its slot");
        if (gram_busy && !tile_seq_iq_ready) eoj_wait_cycles++;
      end

      // Gram entries
      seq_ldl_gram_ready  <= $urandom_range(0, 3) != 0;
      seq_ssor_gram_ready <= seq_ssor_gram_valid && $urandom_range(0, 3) != 0;
      if (seq_ldl_gram_valid && seq_ldl_gram_ready) begin
        automatic int g;
        take_gram(seq_ldl_gram, 1'b0, g);
        if (g >= 0) begin
          minv_pending_prb.push_back(g);
          minv_due.push_back(cycle + $urandom_range(ldl_latency_min, ldl_latency_max));
        end
      end
      if (seq_ssor_gram_valid && seq_ssor_gram_ready) begin
        automatic int g;
        take_gram(seq_ssor_gram, 1'b1, g);
        if (g >= 0) begin
          ssor_pending_prb.push_back(g);
          if (ssor_pending_prb.size() > ssor_in_flight_max)
            ssor_in_flight_max = ssor_pending_prb.size();
          ssor_due.push_back(cycle + $urandom_range(ssor_latency_min, ssor_latency_max));
          ssor_start <= 1'b1;
        end
      end

      // M rows from smo_ldl
      if (ldl_seq_minv_valid && ldl_seq_minv_ready) begin
        if (ldl_seq_minv.last) begin
          ldl_seq_minv_valid <= 1'b0;
          formed_layers <= prb_layers[minv_pending_prb[0]];
          minv_last_cycle[minv_pending_prb[0]] = int'(cycle);
          void'(minv_pending_prb.pop_front());
          void'(minv_due.pop_front());
          minv_row = 0;
        end else begin
          minv_row = minv_row + 1;
        end
      end
      if (minv_pending_prb.size() > 0 && cycle >= minv_due[0] &&
          !(ldl_seq_minv_valid && ldl_seq_minv_ready && ldl_seq_minv.last)) begin
        ldl_seq_minv_valid <= 1'b1;
        ldl_seq_minv <= minv_of(minv_pending_prb[0], minv_row);
      end

      // M rows from smo_ssor, once the passes of their PRB are done
      if (ssor_seq_minv_valid && ssor_seq_minv_ready) begin
        if (ssor_seq_minv.last) begin
          ssor_seq_minv_valid <= 1'b0;
          formed_layers <= prb_layers[ssor_pending_prb[0]];
          minv_last_cycle[ssor_pending_prb[0]] = int'(cycle);
          void'(ssor_pending_prb.pop_front());
          void'(ssor_due.pop_front());
          ssor_rows_done++;
          ssor_minv_row = 0;
          ssor_prbs_formed++;
        end else begin
          ssor_minv_row = ssor_minv_row + 1;
        end
      end
      // A held target's rows go 3,000 cycles after they are due at the latest, so that a front that never
      // lets go of the next PRB shows in the release-wait count rather than at the watchdog.
      if (ssor_pending_prb.size() > 0 && cycle >= ssor_due[0] &&
          (ssor_seq_minv_valid || u_ssor.bursts_done > ssor_rows_done) &&
          (ssor_seq_minv_valid || !minv_hold[ssor_pending_prb[0]] || cycle > ssor_due[0] + 3000) &&
          !(ssor_seq_minv_valid && ssor_seq_minv_ready && ssor_seq_minv.last)) begin
        ssor_seq_minv_valid <= 1'b1;
        ssor_seq_minv <= minv_of(ssor_pending_prb[0], ssor_minv_row);
      end
    end
  end

  // Array operation framing. A pass that accumulates opens with first and
  // closes with last: a Gram over the 32 ports, a sizing or load pass over
  // the L layers of the PRB whose M came back last, an apply over the four
  // words of an RE. Whitening and column scaling accumulate nothing, so each
  // of their operations is a pass of its own with both flags set. The array
  // ignores the flags in some modes, so a wrong flag there changes no result
  // and only this check sees it.
  function automatic int pass_length(input smo_cmac_mode_e mode);
    if (mode == SMO_CMAC_NORM) return 4;
    return mode == SMO_CMAC_GRAM ? PORTS : formed_layers;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_ops = 0;
      apply_words = 0;
    end else if (seq_idft_op_ready) begin
      // the stand-in of smo_idft checks the operations of phase 2
    end else if (seq_cmac_op.valid && seq_cmac_op.mode == SMO_CMAC_APPLY && apply_kind.size() > 0 &&
                 apply_kind[0]) begin
      // a transposed apply word: one register, first and last both set
      automatic smo_cmac_op_t op = seq_cmac_op;
      if (!op.first || !op.last || int'(op.reg_sel) != apply_word_expect[0])
        fail($sformatf(
             "transposed apply of word %0d from register %0d with first %0b last %0b",
             apply_word_expect[0],
             op.reg_sel,
             op.first,
             op.last
             ));
      void'(apply_kind.pop_front());
      void'(apply_word_expect.pop_front());
      // the array cycles between the applies of two precoding PRBs
      if (op.reg_sel == '0 && cycle - last_apply_cycle > 40 && last_apply_cycle > 0) begin
        apply_gaps++;
        apply_gap_sum += cycle - last_apply_cycle - 1;
        if (cycle - last_apply_cycle - 1 > apply_gap_max)
          apply_gap_max = cycle - last_apply_cycle - 1;
      end
      last_apply_cycle = cycle;
    end else if (seq_cmac_op.valid &&
                 !(ssor_seq_op_valid && seq_ssor_op_ready && ssor_seq_op.accumulate)) begin
      automatic smo_cmac_op_t op = seq_cmac_op;
      automatic string mode = op.mode.name();
      automatic string flags = $sformatf("first %0b last %0b", op.first, op.last);
      case (op.mode)
        SMO_CMAC_WHITEN, SMO_CMAC_WSCALE, SMO_CMAC_TSCALE: begin
          if (!op.first || !op.last) fail({mode, " operation with ", flags});
          if (op.mode == SMO_CMAC_TSCALE && !PRECODER) fail("TSCALE in the uplink build");
        end
        SMO_CMAC_GRAM, SMO_CMAC_WSIZE, SMO_CMAC_WLOAD, SMO_CMAC_TLOAD, SMO_CMAC_NORM: begin
          automatic int length;
          if (op.first) begin
            if (pass_ops != 0) fail({mode, " pass opened inside a ", pass_mode.name(), " pass"});
            pass_mode = op.mode;
            pass_ops  = 0;
          end else if (pass_ops == 0) begin
            fail({mode, " operation outside a pass"});
            pass_mode = op.mode;
          end else if (op.mode != pass_mode) begin
            fail({mode, " operation inside a ", pass_mode.name(), " pass"});
          end
          pass_ops++;
          length = pass_length(pass_mode);
          if (op.mode == SMO_CMAC_NORM && int'(op.reg_sel) != pass_ops - 1)
            fail($sformatf("NORM operation %0d reads register %0d", pass_ops, op.reg_sel));
          if ((op.mode == SMO_CMAC_TLOAD || op.mode == SMO_CMAC_NORM) && !PRECODER)
            fail({mode, " in the uplink build"});
          if (op.last != (pass_ops == length))
            fail($sformatf("%s operation %0d of %0d with %s", mode, pass_ops, length, flags));
          if (op.last || pass_ops >= length) pass_ops = 0;
        end
        SMO_CMAC_APPLY: begin
          if (op.first != (apply_words == 0) || op.last != (apply_words == 3) ||
              int'(op.reg_sel) != apply_words)
            fail($sformatf(
                 "apply word %0d from register %0d with %s", apply_words, op.reg_sel, flags));
          apply_words = (apply_words + 1) % 4;
          if (apply_kind.size() > 0) begin
            void'(apply_kind.pop_front());
            void'(apply_word_expect.pop_front());
          end
        end
        default: ;
      endcase
    end
    // kind of each apply at its select, two cycles ahead of the array
    if (rst_n && u_seq.iq_apply) begin
      apply_kind.push_back(tile_seq_iq.cmd.precode);
      apply_word_expect.push_back(int'(tile_seq_iq.word));
    end
  end

  // q and t of a norm: the rule of doc/precoder.rst with a double-precision
  // square root, or a random pair. The stub's Wn follows from whichever it sent.
  task automatic scale_of(input longint n, output int q, output int t);
    real g;
    real m;
    int  x;
    q = 0;
    t = 0;
    if ($urandom_range(0, 9) < 3) begin
      case ($urandom_range(
          0, 3
      ))
        0: q = 32767;
        1: q = $urandom_range(0, 3);
        default: q = $urandom_range(0, 32767);
      endcase
      t = $urandom_range(0, 9) == 0 ? $urandom_range(18, 31) : $urandom_range(0, 17);
      return;
    end
    if (n == 0) return;
    g = 1.0 / $sqrt(real'(n));
    m = g;
    x = 0;
    while (m < 1.0) begin
      m = m * 2.0;
      x--;
    end
    q = int'($floor(m * 16384.0 + 0.5));
    if (q > 32767) q = 32767;
    t = -x - 1;
  endtask

  // Expected port sum of a transposed apply: ports 8 * word + r of one subcarrier
  function automatic cplx_t port_sum(input int g, input int d, input int re, input int p);
    cplx_t acc = '{0, 0};
    for (int i = 0; i < prb_layers[g]; i++) begin
      cplx_t x = ym_of(g, d, re, i);
      acc.re += wn_re[g][i][p] * x.re - wn_im[g][i][p] * x.im;
      acc.im += wn_re[g][i][p] * x.im + wn_im[g][i][p] * x.re;
    end
    return acc;
  endfunction

  // the field name sum reads as an array method to some tools
  assign prec_out_sums = seq_prec_out[$bits(prec_out_sums)-1:0];

  // smo_prec stub: norms answered after a random latency, one credit back for
  // every item after a random delay, and one pulse for every end-of-job item
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_prec_norm_ready <= 1'b0;
      prec_seq_scale_valid <= 1'b0;
      prec_seq_scale <= '0;
      prec_seq_credit <= 1'b0;
      prec_seq_eoj_done <= 1'b0;
      scale_g.delete();
      scale_due.delete();
      credit_due.delete();
      eoj_done_due.delete();
    end else begin
      // norms
      seq_prec_norm_ready <= $urandom_range(0, 3) != 0;
      if (seq_prec_norm_valid && seq_prec_norm_ready) begin
        automatic int g = -1;
        for (int n = 0; n < prb_count; n++) begin
          if (g < 0 && prb_cmd[n].precode && !norm_done[n] && prb_cmd[n].slot == seq_prec_norm.slot &&
              prb_num[n] == int'(seq_prec_norm.prb))
            g = n;
        end
        if (!PRECODER) fail("norm item in the uplink build");
        if (g < 0) begin
          fail($sformatf("norm item of unknown PRB %0d", seq_prec_norm.prb));
        end else begin
          automatic smo_prec_scale_t sc = '0;
          norm_done[g] = 1'b1;
          prec_norms++;
          checks++;
          if (int'(seq_prec_norm.n_layers) != prb_layers[g]) fail("norm item layer count");
          if (scale_g.size() != 0) fail("norm item before the previous one was answered");
          for (int i = 0; i < SMO_LAYERS; i++) begin
            automatic longint want = i < prb_layers[g] ? norm_of[g][i] : 0;
            automatic int q;
            automatic int t;
            if (longint'(seq_prec_norm.norm[i]) != want)
              fail($sformatf(
                   "norm %0d of PRB %0d: %0d expected %0d", i, g, seq_prec_norm.norm[i], want));
            scale_of(want, q, t);
            sc.q[i] = SMO_PREC_Q_W'(q);
            sc.t[i] = SMO_PREC_T_W'(t);
            for (int p = 0; p < PORTS; p++) begin
              wn_re[g][i][p] = sat(rnd(w16_re[g][i][p] * q, t), 16);
              wn_im[g][i][p] = sat(rnd(w16_im[g][i][p] * q, t), 16);
            end
          end
          sc.slot = seq_prec_norm.slot;
          sc.prb = seq_prec_norm.prb;
          wn_ready[g] = 1'b1;
          scale_g.push_back(g);
          scale_due.push_back(cycle + $urandom_range(scale_latency_min, scale_latency_max));
          prec_seq_scale <= sc;
        end
      end
      if (prec_seq_scale_valid && prec_seq_scale_ready) begin
        prec_seq_scale_valid <= 1'b0;
        void'(scale_g.pop_front());
        void'(scale_due.pop_front());
      end else if (!prec_seq_scale_valid && scale_due.size() > 0 && cycle >= scale_due[0]) begin
        prec_seq_scale_valid <= 1'b1;
      end

      // credits
      prec_seq_credit <= 1'b0;
      if (credit_due.size() > 0 && cycle >= credit_due[0]) begin
        prec_seq_credit <= 1'b1;
        credits_back++;
        void'(credit_due.pop_front());
      end

      // end-of-job pulses, in order
      prec_seq_eoj_done <= 1'b0;
      if (eoj_done_due.size() > 0 && cycle >= eoj_done_due[0]) begin
        prec_seq_eoj_done <= 1'b1;
        void'(eoj_done_due.pop_front());
      end

      // items
      if (seq_prec_out_valid) begin
        automatic smo_prec_out_t it = seq_prec_out;
        prec_items_total++;
        prec_items_epoch++;
        if (!PRECODER) fail("precoding item in the uplink build");
        if (prec_items_epoch > SMO_PREC_CREDITS + credits_back)
          fail($sformatf(
               "%0d precoding items for %0d credits",
               prec_items_epoch,
               SMO_PREC_CREDITS + credits_back
               ));
        // credits come back in order, so an item held long holds back every later credit
        credit_due.push_back(cycle + $urandom_range(credit_min, credit_max) + ($urandom_range(0, 99
                             ) < credit_hold_pct ? 300 : 0));
        if (it.eoj) begin
          automatic int job = -1;
          for (int n = 0; n < job_count; n++) begin
            if (job < 0 && job_slot[n] == int'(it.slot) && eoj_seen[n] == 0 && prec_eoj_out[n] == 0)
              job = n;
          end
          if (job < 0 || !job_prec[job]) begin
            fail("precoding end-of-job item of a job that is not a precoding job");
          end else begin
            automatic int due = cycle + $urandom_range(1, eoj_done_max);
            prec_eoj_out[job] = 1;
            if (prec_open_g[it.slot] >= 0) fail("precoding end-of-job item inside an open PRB");
            if (eoj_done_due.size() > 0 && due <= eoj_done_due[eoj_done_due.size()-1])
              due = eoj_done_due[eoj_done_due.size()-1] + 1;
            eoj_done_due.push_back(due);
          end
        end else if (it.close) begin
          automatic int g = prec_open_g[it.slot];
          if (g < 0) fail("precoding closing item outside a PRB");
          else if (!job_bad[prb_job[g]]) fail("precoding closing item in a good job");
          else if (int'(it.prb) != prb_num[g]) fail("precoding closing item of another PRB");
          prec_open_g[it.slot] = -1;
          prec_closes++;
        end else begin
          automatic int g = -1;
          for (int n = 0; n < prb_count; n++) begin
            if (g < 0 && prb_cmd[n].precode && prb_cmd[n].slot == it.slot &&
                prb_num[n] == int'(it.prb) && prec_eoj_out[prb_job[n]] == 0)
              g = n;
          end
          if (g < 0 || !wn_ready[g]) begin
            fail($sformatf("precoding item of unknown PRB %0d", it.prb));
          end else begin
            automatic int d = int'(it.symbol) - prb_sym0[g];
            automatic longint key = item_key(g, d, int'(it.re), int'(it.word));
            if (prec_open_g[it.slot] < 0) begin
              prec_open_g[it.slot] = g;
              first_item_cycle[g]  = cycle;
            end else if (prec_open_g[it.slot] != g) begin
              fail("precoding item of a new PRB before the previous one was complete");
              prec_open_g[it.slot] = g;
            end
            if (d < 0 || d >= prb_syms[g] || int'(it.re) >= SMO_RE_PER_PRB) begin
              fail($sformatf("precoding item of PRB %0d with symbol %0d re %0d", g, it.symbol, it.re
                   ));
            end else begin
              if (prec_seen.exists(key)) fail("precoding item twice");
              prec_seen[key] = 1'b1;
              prec_items[g]++;
              for (int r = 0; r < SMO_SAMPLES_PER_WORD; r++) begin
                automatic smo_cacc_t got = prec_out_sums[r];
                automatic cplx_t want = port_sum(g, d, int'(it.re), 8 * int'(it.word) + r);
                checks++;
                if (longint'($signed(got.re)) != want.re || longint'($signed(got.im)) != want.im)
                  fail($sformatf(
                       "PRB %0d sym %0d re %0d port %0d: %0d,%0d expected %0d,%0d",
                       g,
                       d,
                       it.re,
                       8 * it.word + r,
                       $signed(
                           got.re
                       ),
                       $signed(
                           got.im
                       ),
                       want.re,
                       want.im
                       ));
              end
              if (prec_items[g] == prb_syms[g] * SMO_RE_PER_PRB * 4) prec_open_g[it.slot] = -1;
            end
          end
        end
      end
    end
  end

  // Stall figures: credits run out, or a precoding end-of-job item waits for its pulse
  if (PRECODER) begin : g_stall
    always @(posedge clk) begin
      if (rst_n) begin
        if (u_seq.credits_q == 0) credit_stall_cycles++;
        if (u_seq.u_out.fifo_out_valid && u_seq.u_out.head_hold && !seq_demap_valid)
          eoj_hold_cycles++;
      end
    end
  end

  // Demap and write DMA stubs
  int last_g;
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_demap_ready  <= 1'b0;
      seq_wr_cmd_ready <= 1'b0;
    end else begin
      seq_demap_ready  <= $urandom_range(0, 99) < demap_ready_pct;
      seq_wr_cmd_ready <= $urandom_range(0, 99) < cmd_ready_pct;
      if (seq_wr_cmd_valid && seq_wr_cmd_ready) begin
        cmds_seen++;
        if (seq_wr_cmd.eoj) fail("end-of-job on the command stream");
        if (seq_wr_cmd.precode) fail("write command of a precoding PRB");
      end
      if (seq_demap_valid && seq_demap_ready) begin
        automatic smo_dm_in_t it = seq_demap;
        if (it.tp_sample || it.p1_end) begin
          tp_item(it);
        end else if (it.eoj) begin
          automatic int job = -1;
          for (int n = 0; n < job_count; n++) begin
            if (job_slot[n] == int'(it.slot) && eoj_seen[n] == 0 && job < 0) job = n;
          end
          if (job < 0) fail("unexpected end-of-job item");
          else begin
            eoj_seen[job] = 1;
            if (it.eoj_status != (job_bad[job] ? SMO_ST_READ_ERROR : SMO_ST_OK))
              fail("end-of-job status");
            if (job_prec[job]) begin
              prec_eoj_popped++;
              if (prec_eoj_out[job] == 0)
                fail("end-of-job item of a precoding job before its precoding item");
              if (eoj_done_seen < prec_eoj_popped)
                fail("end-of-job item of a precoding job passed before its grid-written pulse");
            end
            if (segments_open != 0) fail("end-of-job inside an open PRB");
            if (job_tp[job]) begin
              checks++;
              if (job_p1_end[job] != 1)
                fail($sformatf(
                     "job %0d: end-of-job after %0d phase-1 end items", job, job_p1_end[job]));
              if (!job_done[job])
                fail($sformatf("job %0d: end-of-job before phase 2 was done", job));
              if (job_samples_seen[job] != job_samples_sent[job])
                fail($sformatf(
                     "job %0d: end-of-job after %0d of %0d phase-2 samples",
                     job,
                     job_samples_seen[job],
                     job_samples_sent[job]
                     ));
            end
          end
        end else begin
          automatic int g = -1;
          for (int n = 0; n < prb_count; n++) begin
            if (prb_cmd[n].slot == it.slot && prb_num[n] == int'(it.prb) && eoj_seen[prb_job[n]] == 0 &&
                g < 0)
              g = n;
          end
          if (g >= 0 && job_p1_end[prb_job[g]] != 0)
            fail($sformatf("PRB %0d item after its phase-1 end", g));
          if (it.lane[0].tp || it.lane[1].tp) tp_lanes_seen++;
          if (g < 0) begin
            fail($sformatf("item of unknown PRB %0d", it.prb));
          end else if (prb_cmd[g].precode) begin
            fail($sformatf("demap item of precoding PRB %0d", g));
          end else if (it.lane[0].valid || it.lane[0].layer != 0 || !it.last_prb) begin
            automatic int q = int'(it.lane[0].layer) / 2;
            automatic longint key = item_key(g, int'(it.data_symbol), int'(it.re), q);
            if (segments_open == 0) begin
              segments_open = 1;
              segments_seen++;
              if (cmds_seen < segments_seen) fail("item before its write command");
              first_item_cycle[g] = cycle;
            end
            if (!expect_item.exists(key)) begin
              fail($sformatf(
                   "item without expectation prb %0d sym %0d re %0d", g, it.data_symbol, it.re));
            end else begin
              checks++;
              if (seen_item.exists(key)) fail("item twice");
              seen_item[key] = 1'b1;
              items_seen++;
              if (it != expect_item[key]) begin
                fail($sformatf(
                     "PRB %0d sym %0d re %0d item %0d: got %h expected %h",
                     g,
                     it.data_symbol,
                     it.re,
                     q,
                     it,
                     expect_item[key]
                     ));
              end
            end
            if (it.last_prb) segments_open = 0;
          end else begin
            // empty closing item of a PRB cut short
            if (segments_open == 0) fail("closing item outside a PRB");
            if (!job_bad[prb_job[g]]) fail("closing item in a good job");
            segments_open = 0;
            closes_seen++;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && prec_seq_eoj_done) eoj_done_seen <= eoj_done_seen + 1;
  end

  // Items of phase 1's end and phase-2 samples at the demapper
  task automatic tp_item(input smo_dm_in_t it);
    int job = -1;
    for (int n = 0; n < job_count; n++) begin
      if (job < 0 && job_slot[n] == int'(it.slot) && eoj_seen[n] == 0) job = n;
    end
    checks++;
    if (job < 0 || !job_tp[job]) begin
      fail("phase-1 end item or phase-2 sample of a job without phase 2");
    end else if (it.p1_end) begin
      smo_dm_in_t want = '0;
      want.p1_end = 1'b1;
      want.slot = it.slot;
      want.prb = it.prb;
      job_p1_end[job]++;
      if (it != want) fail($sformatf("phase-1 end item %h", it));
      if (segments_open != 0) fail("phase-1 end item inside an open PRB");
      if (job_samples_seen[job] != 0) fail("phase-1 end item after a phase-2 sample");
      if (!job_bad[job]) begin
        for (int g = job_first_prb[job]; g <= job_last_prb[job]; g++) begin
          for (int d = 0; d < prb_syms[g]; d++) begin
            for (int re = 0; re < SMO_RE_PER_PRB; re++) begin
              for (int q = 0; q < 4; q++) begin
                if (!seen_item.exists(item_key(g, d, re, q))) begin
                  fail($sformatf(
                       "job %0d: phase-1 end before PRB %0d sym %0d re %0d item %0d",
                       job,
                       g,
                       d,
                       re,
                       q
                       ));
                  return;
                end
              end
            end
          end
        end
      end
    end else begin
      if (job_p1_end[job] == 0) fail("phase-2 sample before the phase-1 end item");
      if (sample_expect.size() == 0) begin
        fail("phase-2 sample that the stand-in did not send");
      end else begin
        smo_dm_in_t want = sample_expect.pop_front();
        if (it != want) fail($sformatf("phase-2 sample %h, expected %h", it, want));
      end
      job_samples_seen[job]++;
    end
  endtask

  // Stand-in for smo_idft. After a go item it waits, asks for the array,
  // issues operations that read no register written in phase 2 and sends
  // samples, then lets go of the array and reports done. A cancelled job
  // gets its done item without any of that.
  typedef enum int {
    IDFT_IDLE,
    IDFT_WAIT,
    IDFT_RUN,
    IDFT_TAIL,
    IDFT_DONE
  } idft_state_e;

  idft_state_e idft_state;
  int idft_job;
  int idft_delay;
  int idft_ops_left;
  int idft_samples_left;
  int idft_busy_cycle;
  bit idft_granted;
  int idft_white_due[$];

  function automatic smo_cmac_op_t idft_random_op();
    smo_cmac_op_t op = '0;
    op.valid = tp_draw(0, 4) != 0;
    case (tp_draw(
        0, 3
    ))
      0: op.mode = SMO_CMAC_APPLY;
      1: op.mode = SMO_CMAC_WHITEN;
      2: op.mode = SMO_CMAC_WSIZE;
      default: op.mode = SMO_CMAC_MARK;
    endcase
    op.first = op.mode == SMO_CMAC_WHITEN || tp_draw(0, 1) == 0;
    op.last = op.mode == SMO_CMAC_WHITEN || tp_draw(0, 1) == 0;
    op.reg_sel = 2'(tp_draw(0, 3));
    for (int k = 0; k < SMO_CMAC_ROWS; k++) begin
      op.row_data[k]  = smo_cint16_t'(32'(tp_word()));
      op.row_shift[k] = 5'(tp_draw(0, 31));
    end
    for (int c = 0; c < SMO_CMAC_COLS; c++) op.col_data[c] = smo_cint16_t'(32'(tp_word()));
    op.tag = smo_cmac_tag_t'({16'(tp_draw(0, 65535)), 32'(tp_word())});
    return op;
  endfunction

  function automatic smo_dm_in_t idft_random_sample(input int job);
    smo_dm_in_t it = '0;
    it.tp_sample = 1'b1;
    it.slot = smo_slot_t'(job_slot[job]);
    it.tp_bpsk = tp_draw(0, 1) == 1;
    it.tp_odd = tp_draw(0, 1) == 1;
    it.tp_run_first = tp_draw(0, 3) == 0;
    it.tp_run_last = tp_draw(0, 3) == 0;
    it.tp_addr = smo_addr_t'({32'(tp_word()), 32'(tp_word())});
    for (int n = 0; n < 2; n++) begin
      it.lane[n].valid = 1'b1;
      it.lane[n].tp = 1'b1;
      it.lane[n].mod = smo_mod_e'(tp_draw(0, 3));
      it.lane[n].beta = SMO_BETA_W'(tp_draw(0, 262143));
      it.lane[n].x_re = SMO_X_W'(tp_draw(0, 262143));
      it.lane[n].x_im = SMO_X_W'(tp_draw(0, 262143));
    end
    return it;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      idft_state = IDFT_IDLE;
      idft_white_due.delete();
      idft_seq_go_ready <= 1'b0;
      idft_seq_busy <= 1'b0;
      idft_seq_op <= '0;
      idft_seq_sample_valid <= 1'b0;
      idft_seq_sample <= '0;
      idft_seq_done_valid <= 1'b0;
      idft_seq_done <= '0;
    end else begin
      // phase-2 operations reach the array unchanged, and its results stay out of our own paths
      if (seq_idft_op_ready) begin
        idft_grant_cycles++;
        if (seq_cmac_op != idft_seq_op) fail("phase-2 operation changed on its way to the array");
        if (seq_tile_chan_rd_en) fail("channel read while phase 2 holds the array");
        if (seq_cmac_op.valid && seq_cmac_op.mode == SMO_CMAC_WHITEN)
          idft_white_due.push_back(cycle + SMO_CMAC_WHITE_LAT);
        if (seq_cmac_op.valid) idft_ops_passed++;
      end
      while (idft_white_due.size() > 0 && idft_white_due[0] < int'(cycle))
      void'(idft_white_due.pop_front());
      if (idft_white_due.size() > 0 && idft_white_due[0] == int'(cycle)) begin
        if (cmac_seq_res.white_valid) idft_results_masked++;
        else fail("no whitening result of a phase-2 operation");
        if (seq_tile_chan_wr_en) fail("phase-2 whitening result written to the tile");
      end
      if (seq_idft_op_ready && !idft_seq_busy) fail("array granted to a stand-in that is not busy");

      // samples
      if (idft_seq_sample_valid && seq_idft_sample_ready) idft_seq_sample_valid <= 1'b0;

      unique case (idft_state)
        IDFT_IDLE: begin
          idft_seq_go_ready <= tp_job_pct > 0 && tp_draw(0, 3) != 0;
          if (seq_idft_go_valid && idft_seq_go_ready) begin
            idft_job = -1;
            for (int n = 0; n < job_count; n++) begin
              if (idft_job < 0 && job_tp[n] && job_go[n] == 0 && job_slot[n] == int'(seq_idft_go.slot))
                idft_job = n;
            end
            idft_seq_go_ready <= 1'b0;
            checks++;
            if (idft_job < 0) begin
              fail("go item of a job without phase 2");
            end else begin
              job_go[idft_job]++;
              job_cancel[idft_job] = seq_idft_go.cancel;
              if (seq_idft_go.cancel != job_bad[idft_job])
                fail($sformatf("job %0d: go item with cancel %0b", idft_job, seq_idft_go.cancel));
              if (seq_idft_go.cancel) begin
                tp_cancels++;
                job_released[idft_job] = 1'b1;
                idft_delay = tp_draw(0, 30);
                idft_state = IDFT_TAIL;
              end else begin
                idft_delay = tp_draw(0, 20);
                idft_state = IDFT_WAIT;
              end
            end
          end
        end
        IDFT_WAIT: begin
          if (idft_delay > 0) begin
            idft_delay--;
          end else begin
            idft_seq_busy <= 1'b1;
            idft_busy_cycle = cycle;
            idft_granted = 1'b0;
            // its scratch reads are out, so the next job's reads follow
            job_released[idft_job] = 1'b1;
            idft_ops_left = tp_draw(10, 60);
            idft_samples_left = tp_draw(4, 30);
            idft_seq_op <= idft_random_op();
            idft_state = IDFT_RUN;
          end
        end
        IDFT_RUN: begin
          if (seq_idft_op_ready && !idft_granted) begin
            idft_granted = 1'b1;
            if (int'(cycle) - idft_busy_cycle > idft_wait_max)
              idft_wait_max = cycle - idft_busy_cycle;
          end
          if (seq_idft_op_ready && idft_seq_op.valid) idft_ops_left--;
          if (seq_idft_op_ready) idft_seq_op <= idft_ops_left > 0 ? idft_random_op() : '0;
          if (!idft_seq_sample_valid || seq_idft_sample_ready) begin
            if (idft_samples_left > 0 && tp_draw(0, 2) == 0) begin
              automatic smo_dm_in_t it = idft_random_sample(idft_job);
              idft_seq_sample_valid <= 1'b1;
              idft_seq_sample <= it;
              sample_expect.push_back(it);
              job_samples_sent[idft_job]++;
              idft_samples_left--;
            end
          end
          if (idft_ops_left == 0 && idft_samples_left == 0 &&
              (!idft_seq_sample_valid || seq_idft_sample_ready)) begin
            idft_seq_busy <= 1'b0;
            idft_seq_op   <= '0;
            idft_delay = tp_draw(0, 10);
            idft_state = IDFT_TAIL;
          end
        end
        IDFT_TAIL: begin
          if (idft_delay > 0) begin
            idft_delay--;
          end else begin
            idft_seq_done_valid <= 1'b1;
            idft_seq_done <= smo_slot_t'(job_slot[idft_job]);
            idft_state = IDFT_DONE;
          end
        end
        IDFT_DONE: begin
          if (idft_seq_done_valid && seq_idft_done_ready) begin
            idft_seq_done_valid <= 1'b0;
            job_done[idft_job] = 1'b1;
            idft_state = IDFT_IDLE;
          end
        end
        default: idft_state = IDFT_IDLE;
      endcase
    end
  end

  // Every item of a good job arrived
  task automatic check_complete();
    for (int job = 0; job < job_count; job++) begin
      if (eoj_seen[job] == 0) fail($sformatf("job %0d: no end-of-job item", job));
      if (job_prec[job] && prec_eoj_out[job] == 0)
        fail($sformatf("job %0d: no precoding end-of-job item", job));
      if (!job_bad[job] && job_prec[job]) begin
        for (int g = job_first_prb[job]; g <= job_last_prb[job]; g++) begin
          if (prec_items[g] != prb_syms[g] * SMO_RE_PER_PRB * 4)
            fail($sformatf("job %0d PRB %0d: %0d precoding items", job, g, prec_items[g]));
        end
      end else if (!job_bad[job]) begin
        for (int g = job_first_prb[job]; g <= job_last_prb[job]; g++) begin
          for (int d = 0; d < prb_syms[g]; d++) begin
            for (int re = 0; re < SMO_RE_PER_PRB; re++) begin
              for (int q = 0; q < 4; q++) begin
                if (!seen_item.exists(item_key(g, d, re, q))) begin
                  fail($sformatf("job %0d PRB %0d sym %0d re %0d item %0d missing", job, g, d, re, q
                       ));
                  return;
                end
              end
            end
          end
        end
      end
    end
    for (int job = 0; job < job_count; job++) begin
      if (job_tp[job] && (job_p1_end[job] != 1 || job_go[job] != 1 || !job_done[job]))
        fail($sformatf(
             "job %0d: %0d phase-1 end items, %0d go items, done %0b",
             job,
             job_p1_end[job],
             job_go[job],
             job_done[job]
             ));
    end
    if (sample_expect.size() != 0)
      fail($sformatf("%0d phase-2 samples never arrived", sample_expect.size()));
    if (pass_ops != 0) fail($sformatf("%s pass left open", pass_mode.name()));
    if (apply_words != 0) fail("apply of an RE left open");
    if (cmds_seen != segments_seen)
      fail($sformatf("%0d commands for %0d PRB segments", cmds_seen, segments_seen));
  endtask

  task automatic clear_run();
    prb_count = 0;
    job_count = 0;
    whiten_next = 0;
    late_white_due = -1;
    late_white_cases = 0;
    late_eoj_due = -1;
    late_eoj_cases = 0;
    eoj_jobs.delete();
    gram_prb = 0;
    chan_busy[0] = 1'b0;
    chan_busy[1] = 1'b0;
    iq_queue.delete();
    expect_item.delete();
    seen_item.delete();
    minv_pending_prb.delete();
    minv_due.delete();
    ssor_pending_prb.delete();
    ssor_due.delete();
    items_seen = 0;
    segments_open = 0;
    cmds_seen = 0;
    segments_seen = 0;
    for (int n = 0; n < MAX_JOBS; n++) begin
      eoj_seen[n] = 0;
      job_late_white[n] = 1'b0;
      job_late_eoj[n] = 1'b0;
      job_eoj_cycle[n] = -1;
      prec_eoj_out[n] = 0;
      job_tp[n] = 1'b0;
      job_released[n] = 1'b0;
      job_p1_end[n] = 0;
      job_go[n] = 0;
      job_cancel[n] = 1'b0;
      job_done[n] = 1'b0;
      job_samples_sent[n] = 0;
      job_samples_seen[n] = 0;
    end
    sample_expect.delete();
    for (int n = 0; n < MAX_PRB; n++) begin
      wn_ready[n]   = 1'b0;
      norm_done[n]  = 1'b0;
      prec_items[n] = 0;
    end
    for (int n = 0; n < MAX_PRB; n++) begin
      release_target[n] = 1'b0;
      minv_hold[n] = 1'b0;
      gram_done[n] = 1'b0;
      minv_last_cycle[n] = -2;
    end
    last_release_buf = -1;
    last_release_prb = 0;
    prec_seen.delete();
    prec_items_epoch = 0;
    credits_back = 0;
    eoj_done_seen = 0;
    prec_eoj_popped = 0;
    prec_open_g[0] = -1;
    prec_open_g[1] = -1;
    apply_kind.delete();
    apply_word_expect.delete();
    chan_post[0] = 1'b0;
    chan_post[1] = 1'b0;
  endtask

  task automatic wait_done();
    int idle = 0;
    while (idle < 2000) begin
      @(posedge clk);
      if (iq_queue.size() == 0 && !seq_demap_valid && minv_pending_prb.size() == 0 &&
          ssor_pending_prb.size() == 0 && !ssor_busy && scale_due.size() == 0 &&
          credit_due.size() == 0 && eoj_done_due.size() == 0 && idft_state == IDFT_IDLE)
        idle++;
      else idle = 0;
    end
  endtask

  initial begin
    int seed;
    string mode;
    errors = 0;
    checks = 0;
    cycle = 0;
    busy_cycles = 0;
    closes_seen = 0;
    eoj_wait_cycles = 0;
    release_wait_cases = 0;
    watchdog = 2000000;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    em_seed = seed;
    size_state = 32'(seed) * 32'h9e37_79b9 + 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    demap_ready_pct = 100;
    cmd_ready_pct = 100;
    iq_valid_pct = 100;
    ldl_latency_min = 300;
    ldl_latency_max = 400;
    ssor_latency_min = 20;
    ssor_latency_max = 300;
    ssor_prbs_formed = 0;
    ssor_in_flight_max = 0;
    if (!$value$plusargs("ssor_in_flight_min=%d", ssor_in_flight_min)) ssor_in_flight_min = 0;
    reset_offers = 0;
    ssor_start_at_reset = 1'b0;
    if (!$value$plusargs("ssor_jobs=%d", ssor_job_pct)) ssor_job_pct = 0;
    if (!$value$plusargs("prec_jobs=%d", prec_job_pct)) prec_job_pct = 0;
    if (!$value$plusargs("tp_jobs=%d", tp_job_pct)) tp_job_pct = 0;
    tp_seed = seed + 7;
    if (prec_job_pct > 0 && !PRECODER) fail("precoding jobs need PRECODER=1");
    if (!$value$plusargs("credit_min=%d", credit_min)) credit_min = 0;
    if (!$value$plusargs("credit_max=%d", credit_max)) credit_max = 150;
    if (!$value$plusargs("credit_hold_pct=%d", credit_hold_pct)) credit_hold_pct = 2;
    if (!$value$plusargs("eoj_done_max=%d", eoj_done_max)) eoj_done_max = 300;
    scale_latency_min = 0;
    scale_latency_max = 80;
    prec_items_total = 0;
    credits_back = 0;
    prec_closes = 0;
    prec_norms = 0;
    eoj_done_seen = 0;
    prec_eoj_popped = 0;
    eoj_hold_cycles = 0;
    credit_stall_cycles = 0;
    if (!$value$plusargs("ssor_wait_max=%d", ssor_wait_max)) ssor_wait_max = 2;
    if (!$value$plusargs("ssor_free_wait_max=%d", ssor_free_wait_max)) ssor_free_wait_max = 200;
    // A pass that opens while the engine forms a Gram or a weight waits for
    // that Gram's readout or that weight pass.
    if (!$value$plusargs("ssor_first_wait_max=%d", ssor_first_wait_max)) ssor_first_wait_max = 200;
    if (!$value$plusargs("ssor_free=%d", u_ssor.free_pct)) u_ssor.free_pct = 0;
    clear_run();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    if (mode == "perf") begin
      // one full-rate job: 8 layers, 12 data symbols, ldl at its budget. An
      // SSOR job runs 18 passes of eight products a PRB with no gaps.
      automatic bit ssor = $test$plusargs("ssor");
      automatic bit prec = prec_job_pct > 0;
      if (prec) begin
        // smo_prec's normalization takes about 20 to 40 cycles, and it frees an item soon after
        ldl_latency_min = 300;
        ldl_latency_max = 400;
        scale_latency_min = 20;
        scale_latency_max = 40;
        credit_min = 4;
        credit_max = 30;
        credit_hold_pct = 0;
      end
      if (ssor) begin
        u_ssor.pass_min = 18;
        u_ssor.pass_max = 18;
        u_ssor.ops_min = 8;
        u_ssor.ops_max = 8;
        u_ssor.gap_pct = 0;
        u_ssor.pass_gap_max = 0;
        ssor_latency_min = 0;
        ssor_latency_max = 0;
      end
      if (prec) add_job(16, 8, SMO_SYMBOLS, 0, 1'b0, 1'b1);
      else add_job(12, 8, 12, 0, ssor);
      fork
        run_stream();
      join_none
      begin
        automatic int start = cycle;
        automatic int first_cycles;
        automatic int period;
        automatic int ssor_ops_per_prb = u_ssor.acc_ops / 12;
        wait_done();
        run_cycles = cycle - start - 2000;
        first_cycles = first_item_cycle[prb_count-1] - first_item_cycle[1];
        period = first_cycles / (prb_count - 2);
        ssor_ops_per_prb = u_ssor.acc_ops / prb_count;
        $display("perf: %0d PRBs, %0d cycles per PRB in steady state, array busy %0d%% of the run",
                 prb_count, period, (100 * busy_cycles) / run_cycles);
        if (prec) begin
          // The full slot, 273 such PRBs, must finish within 240,000 cycles at the top
          $display("perf: %0d precoding PRBs, %0d credit stall cycles", prb_count,
                   credit_stall_cycles);
          if (apply_gaps > 0)
            $display(
                "perf: %0d cycles on average (at most %0d) between the applies of two PRBs",
                apply_gap_sum / apply_gaps,
                apply_gap_max
            );
          if (period * SMO_MAX_PRB > 240000)
            fail($sformatf(
                 "%0d cycles per precoding PRB, %0d for the full slot", period, period * SMO_MAX_PRB
                 ));
        end else if (ssor) begin
          // The apply (576 cycles) and the engine's 132 operations take one
          // array cycle each; so does every SSOR product, and a readout shift none.
          $display("perf: %0d SSOR products and %0d shifts a PRB", ssor_ops_per_prb,
                   u_ssor.shift_ops / prb_count);
          if (period > 576 + 132 + ssor_ops_per_prb + 8)
            fail($sformatf(
                 "%0d cycles per SSOR PRB, more than the apply, engine and products need", period));
        end else if (period > 750) begin
          fail("more than 750 cycles per PRB");
        end
      end
    end else if (mode == "errors") begin
      demap_ready_pct = 60;
      cmd_ready_pct = 50;
      iq_valid_pct = 70;
      ldl_latency_min = 20;
      ldl_latency_max = 200;
      if ($test$plusargs("slow_ldl")) begin
        ldl_latency_min = 300;
        ldl_latency_max = 900;
      end
      // with SSOR jobs, the two jobs cut by an error are SSOR jobs
      // with precoding jobs the same, and precoding takes precedence
      add_job(4, 0, 2, 0, ssor_job_pct >= 100, prec_job_pct >= 100);
      add_job(5, 0, 3, 2, ssor_job_pct > 0, prec_job_pct > 0);
      add_job(3, 0, 2, 0, ssor_job_pct >= 100, prec_job_pct >= 100);
      add_job(5, 0, 2, 1, ssor_job_pct > 0, prec_job_pct > 0);
      add_job(3, 0, 2, 0, ssor_job_pct >= 100, prec_job_pct >= 100);
      fork
        run_stream();
      join_none
      wait_done();
    end else if (mode == "run_ahead") begin
      // SSOR jobs long enough for smo_ssor to hold two PRBs, a channel and
      // an IQ tile error in the middle, and an exact job straight after each
      demap_ready_pct = 80;
      cmd_ready_pct = 70;
      iq_valid_pct = 90;
      ldl_latency_min = 20;
      ldl_latency_max = 200;
      ssor_latency_min = 10;
      ssor_latency_max = 120;
      // a one-PRB job between two jobs of one slot, so that a first channel
      // tile comes while the slot's previous job still has its whitening factors
      add_job(3, 8, 1, 0, 1'b1);
      add_job(1, 8, 1, 0, 1'b1);
      add_job(3, 8, 1, 0, 1'b1);
      add_job(6, 8, 2, 0, 1'b1);
      add_job(7, 0, 2, 2, 1'b1);
      add_job(2, 0, 1, 0);
      add_job(7, 0, 1, 1, 1'b1);
      add_job(3, 0, 2, 0);
      add_job(5, 8, 1, 0, 1'b1);
      fork
        run_stream();
      join_none
      wait_done();
    end else if (mode == "release_wait") begin
      // The back abandons a buffer that the front waits on while the other buffer is empty. The error on
      // a target's first IQ word comes just after the front has taken the next PRB ahead, so the front
      // drops that PRB at its readout and turns back to the target's buffer. The target's last M row,
      // held until then, makes the back abandon it. The first target is the first PRB of a job, so its
      // stale tile is one the front could take again. The second is inside a job, and its stale tile is
      // one the front could skip. With late_passes the target's product passes still run at that point.
      late_passes = $test$plusargs("late_passes");
      watchdog = 100000;
      demap_ready_pct = 80;
      cmd_ready_pct = 70;
      ldl_latency_min = 20;
      ldl_latency_max = 200;
      ssor_latency_min = 10;
      ssor_latency_max = 60;
      add_job(2, 8, 1, 0, 1'b1);
      add_job(3, 0, 1, 0, 1'b1);
      add_release_target(job_first_prb[1]);
      add_job(3, 0, 2, 0, 1'b1);
      add_job(3, 0, 1, 0, 1'b1);
      add_release_target(job_first_prb[3] + 1);
      add_job(2, 0, 2, 0);
      add_job(2, 8, 1, 0, 1'b1);
      fork
        run_stream();
      join_none
      wait_done();
    end else if (mode == "early_end") begin
      // Jobs stopped before their first PRB, as by a read error of the group table's second pass. Each
      // sends only its end-of-job item, and its whitening item comes 30 to 300 cycles after that item has
      // reached the port. The next job of the slot must be whitened by its own factors. With precoding
      // jobs the empty jobs and the next job of their slot are of different types. Two jobs with PRBs
      // hold their end-of-job item back until the other slot's next job has its first PRB at the apply,
      // and the item must pass beside it.
      automatic bit prec = prec_job_pct > 0;
      automatic bit ssor = ssor_job_pct > 0;
      watchdog = 200000;
      demap_ready_pct = 80;
      cmd_ready_pct = 70;
      iq_valid_pct = 90;
      ldl_latency_min = 20;
      ldl_latency_max = 200;
      late_white_min = 30;
      late_white_max = 300;
      late_eoj_min = 600;
      late_eoj_max = 900;
      slot_order = 1'b1;
      add_job(0, 0, 1, 0, ssor, prec);
      job_late_white[job_count-1] = 1'b1;
      add_job(3, 0, 2, 0, ssor);
      job_late_eoj[job_count-1] = 1'b1;
      add_job(3, 0, 2, 0, ssor);
      add_job(0, 0, 1, 0, ssor);
      job_late_white[job_count-1] = 1'b1;
      add_job(2, 0, 2, 0, ssor, prec);
      add_job(2, 0, 1, 0, ssor, prec);
      add_job(0, 0, 1, 0, ssor);
      job_late_white[job_count-1] = 1'b1;
      add_job(0, 0, 1, 0, ssor);
      job_late_white[job_count-1] = 1'b1;
      add_job(2, 0, 2, 0, ssor);
      job_late_eoj[job_count-1] = 1'b1;
      add_job(2, 0, 1, 0, ssor);
      fork
        run_stream();
      join_none
      wait_done();
    end else begin
      demap_ready_pct = 70;
      cmd_ready_pct = 60;
      iq_valid_pct = 80;
      ldl_latency_min = 10;
      ldl_latency_max = 500;
      for (int j = 0; j < 5; j++) begin
        automatic bit pj = prec_job();
        add_job($urandom_range(1, 4), 0, $urandom_range(1, 3), 0, !pj && ssor_job(), pj);
      end
      begin
        automatic bit pj = prec_job();
        full_scale_job = 1'b1;
        add_job(3, 8, 12, 0, !pj && ssor_job(), pj);
        full_scale_job = 1'b0;
      end
      fork
        run_stream();
      join_none
      wait_done();
    end
    check_complete();

    if (mode == "early_end") begin
      automatic int late_jobs = 0;
      for (int n = 0; n < job_count; n++) late_jobs += job_late_white[n];
      $display(
          "seq: %0d of %0d end-of-job items stood at the port before their whitening item came",
          late_white_cases, late_jobs);
      if (late_white_cases < late_jobs)
        fail("a late whitening item came before its end-of-job item");
      late_jobs = 0;
      for (int n = 0; n < job_count; n++) late_jobs += job_late_eoj[n];
      $display(
          "seq: %0d of %0d late end-of-job items passed while the other slot's PRB was applied",
          late_eoj_cases, late_jobs);
      if (late_eoj_cases < late_jobs)
        fail(
            "a late end-of-job item passed before the other slot's next PRB was handed to the apply");
    end

    if (mode == "release_wait") begin
      $display("seq: %0d target buffers abandoned by the back while the front waited on them",
               release_wait_cases);
      if (release_wait_cases < 2)
        fail($sformatf(
             "the back abandoned a waited-on buffer for %0d of 2 targets", release_wait_cases));
    end

    // reset in mid-traffic, then a fresh run whose first transfer follows reset at once
    if (mode != "perf" && mode != "release_wait" && mode != "early_end") begin
      clear_run();
      if (mode == "run_ahead") begin
        // reset while smo_ssor holds two PRBs
        automatic int limit = cycle + 20000;
        add_job(8, 8, 1, 0, 1'b1);
        fork
          run_stream();
        join_none
        while (ssor_pending_prb.size() < SSOR_PRBS && cycle < limit) @(posedge clk);
        if (ssor_pending_prb.size() < SSOR_PRBS)
          fail("smo_ssor never held two PRBs before the reset");
        repeat ($urandom_range(0, 40)) @(posedge clk);
      end else begin
        add_job(3, 0, 2, 0, ssor_job_pct > 0, prec_job_pct > 0);
        fork
          run_stream();
        join_none
        repeat (700) @(posedge clk);
      end
      disable fork;
      $display("reset at cycle %0d", cycle);
      rst_n <= 1'b0;
      // with SSOR jobs, smo_ssor offers an operation in the first cycle after reset
      ssor_start_at_reset = ssor_job_pct > 0;
      @(posedge clk);
      clear_run();
      // the DUT restarts at channel buffer 0 only after a reset
      next_chan_buf = 0;
      @(posedge clk);
      add_job(2, 0, 2, 0, ssor_job_pct > 0, prec_job_pct > 0);
      add_job(2, 8, 1, 0);
      rst_n <= 1'b1;
      @(posedge clk);
      ssor_start_at_reset <= 1'b0;
      fork
        run_stream();
      join_none
      wait_done();
      check_complete();
    end

    // smo_ssor's operations: every product checked, bounded waits, shifts never wait
    errors += u_ssor.errors;
    checks += u_ssor.checks;
    if (u_ssor.passes_done > 0 || ssor_prbs_formed > 0) begin
      $display("ssor: %0d PRBs formed, %0d passes, %0d products, %0d readout rows checked",
               ssor_prbs_formed, u_ssor.passes_done, u_ssor.acc_ops, u_ssor.checks);
      $display(
          "ssor: longest wait %0d cycles for a product after a pass's first (%0d for a first), %0d for a shift",
          u_ssor.acc_wait_max, u_ssor.first_wait_max, u_ssor.shift_wait_max);
      $display("ssor: longest wait %0d cycles for a product of a pass outside a PRB",
               u_ssor.free_wait_max);
      $display("ssor: %0d operations offered in the first cycle after reset", reset_offers);
      $display("ssor: at most %0d PRBs in smo_ssor at once", ssor_in_flight_max);
      if (ssor_in_flight_max < ssor_in_flight_min)
        fail($sformatf(
             "at most %0d PRBs in smo_ssor at once, fewer than %0d",
             ssor_in_flight_max,
             ssor_in_flight_min
             ));
      $display("ssor: %0d passes opened in the cycle they were offered", u_ssor.prompt_opens);
      if (u_ssor.free_wait_max > ssor_free_wait_max)
        fail($sformatf(
             "an SSOR product outside a PRB waited %0d cycles, more than %0d",
             u_ssor.free_wait_max,
             ssor_free_wait_max
             ));
      if (u_ssor.first_wait_max > ssor_first_wait_max)
        fail($sformatf(
             "the first product of an SSOR pass waited %0d cycles, more than %0d",
             u_ssor.first_wait_max,
             ssor_first_wait_max
             ));
      if (u_ssor.acc_wait_max > ssor_wait_max)
        fail($sformatf(
             "an SSOR product waited %0d cycles, more than %0d", u_ssor.acc_wait_max, ssor_wait_max
             ));
      if (u_ssor.shift_wait_max != 0) fail("an SSOR readout shift waited for the array");
    end
    if (ssor_job_pct > 0 && (ssor_prbs_formed == 0 || u_ssor.checks == 0))
      fail("no SSOR PRB formed in a run with SSOR jobs");
    if (ssor_job_pct > 0 && mode != "perf" && mode != "early_end" && reset_offers == 0)
      fail("no SSOR operation offered at the end of reset");

    if (prec_job_pct > 0) begin
      $display("prec: %0d norm items, %0d items, %0d closing items, %0d cycles of credit stall",
               prec_norms, prec_items_total, prec_closes, credit_stall_cycles);
      $display("prec: %0d cycles of a precoding end-of-job item held for its pulse",
               eoj_hold_cycles);
      if (prec_norms == 0 || prec_items_total == 0)
        fail("no precoding PRB in a run with precoding jobs");
      if (mode == "errors" && prec_closes == 0) fail("no precoding PRB cut by an error");
      if (mode != "perf" && credit_stall_cycles == 0) fail("credits never ran out");
      if (eoj_hold_cycles == 0) fail("no precoding end-of-job item waited for its pulse");
    end

    if (tp_job_pct > 0) begin
      $display(
          "tp: %0d TP lane items, %0d phase-2 operations passed in %0d granted cycles, %0d cancels",
          tp_lanes_seen, idft_ops_passed, idft_grant_cycles, tp_cancels);
      $display(
          "tp: %0d phase-2 whitening results kept from the tile, longest wait for the array %0d cycles",
          idft_results_masked, idft_wait_max);
      if (tp_lanes_seen == 0) fail("no TP lane in a run with TP jobs");
      if (idft_ops_passed == 0 || (mode == "errors" && tp_cancels == 0))
        fail("phase 2 never ran in a run with TP jobs");
      if (mode != "errors" && idft_results_masked == 0) fail("no phase-2 whitening result");
    end
    $display("seq: output shifts below zero %0d, at or below -%0d %0d, above %0d %0d",
             shifts_negative, SMO_X_W, shifts_saturating, SMO_ACC_W, shifts_to_zero);
    begin
      automatic string counts = "";
      automatic int missing = 0;
      foreach (col_shift_seen[n]) begin
        counts = {counts, $sformatf(" %0d", col_shift_seen[n])};
        if (col_shift_seen[n] == 0) missing++;
      end
      $display("seq: columns of each shift 0 to 15:%s, %0d PRBs at full scale", counts,
               full_scale_prbs);
      if ((mode == "random" || mode == "run_ahead") && missing > 0)
        fail($sformatf("%0d column shift values never reached", missing));
    end
    if (mode == "random" && prec_job_pct < 100 && (shifts_negative == 0 || shifts_saturating == 0 ||
                                                     shifts_to_zero == 0))
      fail("a range of the output shift was not reached");
    if (smo_chk_pkg::failures != 0)
      fail($sformatf("%0d checker assertions failed", smo_chk_pkg::failures));
    if (errors == 0 && checks > 0) begin
      $display("seq: %0d checks, %0d closing items, %0d cycles of end-of-job items waiting for M",
               checks, closes_seen, eoj_wait_cycles);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
