// Unit testbench of smo_demap against a direct max-log model

module tb_smo_demap;
  import smo_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned STALL_LIMIT = 5_000;
  localparam longint INF = 64'sh3fff_ffff_ffff_ffff;

  logic clk;
  logic rst_n;
  logic seq_demap_valid;
  logic seq_demap_ready;
  smo_dm_in_t seq_demap;
  logic demap_wr_llr_valid;
  logic demap_wr_llr_ready;
  smo_llr_t demap_wr_llr;
  logic demap_sinr_evm_valid;
  logic demap_sinr_evm_ready;
  smo_evm_t demap_sinr_evm;

  smo_demap u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .seq_demap_valid(seq_demap_valid),
      .seq_demap_ready(seq_demap_ready),
      .seq_demap(seq_demap),
      .demap_wr_llr_valid(demap_wr_llr_valid),
      .demap_wr_llr_ready(demap_wr_llr_ready),
      .demap_wr_llr(demap_wr_llr),
      .demap_sinr_evm_valid(demap_sinr_evm_valid),
      .demap_sinr_evm_ready(demap_sinr_evm_ready),
      .demap_sinr_evm(demap_sinr_evm)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Time-domain demapper of a TP UE (dv/model/smo_tp_model.c): LLR bytes packed little-endian,
  // and the EVM sample or -1
  import "DPI-C" function int demap_model_tp(
    input int qm,
    input int beta,
    input int n,
    input int xre,
    input int xim,
    output longint llr,
    output int sample
  );

  // Phase-1 word of one axis
  function automatic logic [15:0] sat_word(longint x);
    if (x > 32767) return 16'sd32767;
    if (x < -32767) return -16'sd32767;
    return 16'(x);
  endfunction

  // Bits per sample of a TP lane: one for pi/2-BPSK
  function automatic int tp_qm(smo_dm_in_t item, int lane);
    return item.tp_bpsk ? 1 : 2 * (int'(item.lane[lane].mod) + 1);
  endfunction

  function automatic int tp_n(smo_dm_in_t item, int lane);
    return int'(item.tp_odd) + lane;
  endfunction

  // Reference model written from the labelling of TS 38.211 section 5.1

  // PAM level of an axis label: bit k of the label is b(2k) on the I axis, b(2k+1) on Q
  function automatic int pam_level(int bits, int label);
    int value;
    value = 1 - 2 * ((label >> (bits - 1)) & 1);
    for (int k = bits - 2; k >= 0; k--) begin
      value = (1 - 2 * ((label >> k) & 1)) * ((1 << (bits - 1 - k)) - value);
    end
    return value;
  endfunction

  function automatic int sat127(longint v);
    if (v > 127) return 127;
    if (v < -127) return -127;
    return int'(v);
  endfunction

  int model_errors;

  // LLRs of one axis: min over the labelled levels of t^2 beta - 4 t x
  function automatic void model_axis(input int bits, input longint x, input longint beta,
                                     output int llr[4], output int q);
    longint best_err;
    int best_t;
    for (int k = 0; k < 4; k++) llr[k] = 0;
    for (int k = 0; k < bits; k++) begin
      longint min0;
      longint min1;
      longint diff;
      min0 = INF;
      min1 = INF;
      for (int label = 0; label < (1 << bits); label++) begin
        int t;
        longint metric;
        t = pam_level(bits, label);
        metric = longint'(t) * t * beta - 4 * longint'(t) * x;
        // Label bit k is the sign factor s_k of the nested formula, b(2k) on the I axis
        if (((label >> k) & 1) != 0) begin
          if (metric < min1) min1 = metric;
        end else begin
          if (metric < min0) min0 = metric;
        end
      end
      diff = min1 - min0;
      if (diff % 8 != 0) model_errors++;
      llr[k] = sat127(diff / 8);
    end
    // Hard decision, ties toward the smaller level
    best_err = INF;
    best_t   = 0;
    for (int label = 0; label < (1 << bits); label++) begin
      int t;
      longint err;
      t   = pam_level(bits, label);
      err = 2 * x - longint'(t) * beta;
      if (err < 0) err = -err;
      if (err < best_err || (err == best_err && (t < 0 ? -t : t) < (best_t < 0 ? -best_t : best_t))) begin
        best_err = err;
        best_t   = t;
      end
    end
    if (beta > 0) begin
      longint quotient;
      quotient = (32 * best_err) / beta;
      q = (quotient > 63) ? 63 : int'(quotient);
    end else begin
      q = 0;
    end
  endfunction

  function automatic smo_llr_t model_llr(smo_dm_in_t item);
    smo_llr_t result;
    result = '0;
    result.eoj = item.eoj;
    result.eoj_status = item.eoj_status;
    result.slot = item.slot;
    result.prb = item.prb;
    result.data_symbol = item.data_symbol;
    result.re = item.re;
    result.last_re = item.last_re;
    result.last_symbol = item.last_symbol;
    result.last_prb = item.last_prb;
    result.p1_end = item.p1_end;
    result.tp_sample = item.tp_sample;
    result.tp_bpsk = item.tp_bpsk;
    result.tp_run_first = item.tp_run_first;
    result.tp_run_last = item.tp_run_last;
    result.tp_addr = item.tp_addr;
    for (int lane = 0; lane < 2; lane++) begin
      int bits;
      int llr_i[4];
      int llr_q[4];
      int q_i;
      int q_q;
      bits = int'(item.lane[lane].mod) + 1;
      result.lane[lane].valid = item.lane[lane].valid;
      result.lane[lane].tp = item.lane[lane].tp;
      result.lane[lane].layer = item.lane[lane].layer;
      result.lane[lane].mod = item.lane[lane].mod;
      if (item.lane[lane].valid && item.lane[lane].tp) begin
        result.lane[lane].llr = 64'({
          sat_word(longint'(item.lane[lane].x_im)), sat_word(longint'(item.lane[lane].x_re))
        });
      end else if (item.lane[lane].valid && item.tp_sample) begin
        longint llr_word;
        int sample;
        void'(demap_model_tp(
            tp_qm(
                item, lane
            ),
            int'(item.lane[lane].beta),
            tp_n(
                item, lane
            ),
            int'(item.lane[lane].x_re),
            int'(item.lane[lane].x_im),
            llr_word,
            sample
        ));
        result.lane[lane].llr = llr_word;
      end else if (item.lane[lane].valid) begin
        model_axis(bits, longint'(item.lane[lane].x_re), longint'(item.lane[lane].beta), llr_i,
                   q_i);
        model_axis(bits, longint'(item.lane[lane].x_im), longint'(item.lane[lane].beta), llr_q,
                   q_q);
        for (int k = 0; k < bits; k++) begin
          result.lane[lane].llr[2*k]   = 8'(llr_i[k]);
          result.lane[lane].llr[2*k+1] = 8'(llr_q[k]);
        end
      end
    end
    return result;
  endfunction

  function automatic bit model_evm(smo_dm_in_t item, output smo_evm_t result);
    bit any;
    result = '0;
    result.eoj = item.eoj;
    result.eoj_status = item.eoj_status;
    result.slot = item.slot;
    any = item.eoj;
    for (int lane = 0; lane < 2; lane++) begin
      int bits;
      int llr_i[4];
      int llr_q[4];
      int q_i;
      int q_q;
      bits = int'(item.lane[lane].mod) + 1;
      result.lane[lane].report_idx = item.lane[lane].report_idx;
      if (item.lane[lane].valid && item.lane[lane].tp) begin
        // A phase-1 estimate gives no EVM sample
      end else if (item.lane[lane].valid && item.tp_sample) begin
        longint llr_word;
        int sample;
        void'(demap_model_tp(
            tp_qm(
                item, lane
            ),
            int'(item.lane[lane].beta),
            tp_n(
                item, lane
            ),
            int'(item.lane[lane].x_re),
            int'(item.lane[lane].x_im),
            llr_word,
            sample
        ));
        if (sample >= 0) begin
          result.lane[lane].valid = 1'b1;
          result.lane[lane].err_sq = SMO_EVM_SQ_W'(sample);
          any = 1'b1;
        end
      end else if (item.lane[lane].valid && item.lane[lane].beta != 0) begin
        model_axis(bits, longint'(item.lane[lane].x_re), longint'(item.lane[lane].beta), llr_i,
                   q_i);
        model_axis(bits, longint'(item.lane[lane].x_im), longint'(item.lane[lane].beta), llr_q,
                   q_q);
        result.lane[lane].valid = 1'b1;
        result.lane[lane].err_sq = SMO_EVM_SQ_W'(q_i * q_i + q_q * q_q);
        any = 1'b1;
      end else begin
        result.lane[lane].report_idx = item.lane[lane].report_idx;
      end
    end
    return any;
  endfunction

  // Stimulus
  smo_dm_in_t stim_q[$];
  smo_llr_t llr_expect_q[$];
  smo_evm_t evm_expect_q[$];
  int unsigned cycle;
  int unsigned last_progress;
  int unsigned items_checked;
  int unsigned evm_checked;
  int unsigned errors;
  int unsigned ready_percent;
  int unsigned gap_percent;
  bit in_reset;

  function automatic logic signed [SMO_X_W-1:0] clip_x(longint v);
    if (v > 131071) return 18'sd131071;
    if (v < -131072) return -18'sd131072;
    return SMO_X_W'(v);
  endfunction

  function automatic smo_dm_in_t blank_item();
    smo_dm_in_t item;
    item = '0;
    item.slot = 1'($urandom_range(0, 1));
    item.prb = SMO_PRB_W'($urandom_range(0, 272));
    item.data_symbol = SMO_SYM_W'($urandom_range(0, 13));
    item.re = SMO_RE_W'($urandom_range(0, 11));
    item.last_re = 1'($urandom_range(0, 1));
    item.last_symbol = 1'($urandom_range(0, 1));
    item.last_prb = 1'($urandom_range(0, 1));
    return item;
  endfunction

  // Pairs of (x_re, x_im) points for one modulation and beta are packed two lanes an item
  int pending_lane;
  smo_dm_in_t pending_item;

  task automatic add_point(smo_mod_e mod, longint beta, longint x_re, longint x_im);
    if (pending_lane == 0) begin
      pending_item = blank_item();
    end
    pending_item.lane[pending_lane].valid = 1'b1;
    pending_item.lane[pending_lane].layer = SMO_LAYER_W'($urandom_range(0, 7));
    pending_item.lane[pending_lane].report_idx = SMO_REPORT_W'($urandom_range(0, 63));
    pending_item.lane[pending_lane].mod = mod;
    pending_item.lane[pending_lane].beta = SMO_BETA_W'(beta);
    pending_item.lane[pending_lane].x_re = clip_x(x_re);
    pending_item.lane[pending_lane].x_im = clip_x(x_im);
    if (pending_lane == 1) begin
      stim_q.push_back(pending_item);
      pending_lane = 0;
    end else begin
      pending_lane = 1;
    end
  endtask

  task automatic flush_point();
    if (pending_lane == 1) begin
      stim_q.push_back(pending_item);
      pending_lane = 0;
    end
  endtask

  // Every x in a window for small beta, then breakpoints and a stride for large beta
  task automatic build_sweep();
    longint betas[$];
    betas = '{
        0,
        1,
        2,
        3,
        4,
        5,
        6,
        7,
        8,
        9,
        13,
        16,
        31,
        100,
        255,
        1000,
        4095,
        20000,
        65536,
        131071,
        262143
    };
    for (int mod = 0; mod < 4; mod++) begin
      int bits;
      bits = mod + 1;
      foreach (betas[b]) begin
        longint beta;
        longint span;
        longint step;
        beta = betas[b];
        span = (longint'(1) << bits) * (beta + 1) + 40;
        if (span > 131072) span = 131072;
        step = (2 * span) / 600;
        if (step < 1) step = 1;
        for (longint x = -span; x <= span; x += step) begin
          add_point(smo_mod_e'(mod), beta, x, -x + step / 2);
        end
        // Breakpoints j*beta and neighbours on both axes
        for (int j = -16; j <= 16; j++) begin
          for (int d = -2; d <= 2; d++) begin
            add_point(smo_mod_e'(mod), beta, j * beta + d, (j * beta) / 2 + d);
          end
        end
        // Extremes
        add_point(smo_mod_e'(mod), beta, 131071, -131072);
        add_point(smo_mod_e'(mod), beta, -131072, 131071);
        add_point(smo_mod_e'(mod), beta, 0, 0);
      end
    end
    flush_point();
  endtask

  // Random items with mixed modulations, invalid and erased lanes, and end-of-job items
  task automatic build_random(int count);
    for (int n = 0; n < count; n++) begin
      smo_dm_in_t item;
      item = blank_item();
      if ($urandom_range(0, 99) < 3) begin
        item.eoj = 1'b1;
        item.eoj_status = smo_status_e'($urandom_range(0, 5));
      end else begin
        for (int lane = 0; lane < 2; lane++) begin
          longint beta;
          longint range_x;
          int shape;
          shape = $urandom_range(0, 9);
          item.lane[lane].valid = shape != 0;
          item.lane[lane].layer = SMO_LAYER_W'($urandom_range(0, 7));
          item.lane[lane].report_idx = SMO_REPORT_W'($urandom_range(0, 63));
          item.lane[lane].mod = smo_mod_e'($urandom_range(0, 3));
          if (shape == 1) begin
            beta = 0;
          end else if (shape < 5) begin
            beta = $urandom_range(1, 300);
          end else begin
            beta = $urandom_range(1, 262143);
          end
          range_x = (longint'(1) << (int'(item.lane[lane].mod) + 1)) * (beta + 1) + 20;
          if (range_x > 131072) range_x = 131072;
          item.lane[lane].beta = SMO_BETA_W'(beta);
          item.lane[lane].x_re = clip_x(longint'($urandom_range(0, 2 * range_x)) - range_x);
          item.lane[lane].x_im = clip_x(longint'($urandom_range(0, 2 * range_x)) - range_x);
        end
      end
      stim_q.push_back(item);
    end
  endtask

  // TP traffic: phase-1 lanes beside ordinary ones, the end of phase 1, and time samples of QAM
  // and pi/2-BPSK UEs, with the worked example of the pi/2-BPSK rule first
  task automatic add_tp_sample(bit bpsk, smo_mod_e mod, bit odd, longint beta, longint x_re,
                               longint x_im);
    smo_dm_in_t item;
    item = blank_item();
    item.tp_sample = 1'b1;
    item.tp_bpsk = bpsk;
    item.tp_odd = odd;
    item.tp_run_first = 1'($urandom_range(0, 1));
    item.tp_run_last = 1'($urandom_range(0, 1));
    item.tp_addr = {$urandom(), $urandom()};
    for (int lane = 0; lane < 2; lane++) begin
      item.lane[lane].valid = 1'b1;
      item.lane[lane].layer = SMO_LAYER_W'($urandom_range(0, 7));
      item.lane[lane].report_idx = SMO_REPORT_W'($urandom_range(0, 63));
      item.lane[lane].mod = mod;
      item.lane[lane].beta = SMO_BETA_W'(beta);
      item.lane[lane].x_re = clip_x(x_re);
      item.lane[lane].x_im = clip_x(x_im);
    end
    stim_q.push_back(item);
  endtask

  task automatic build_tp(int count);
    add_tp_sample(1'b1, SMO_MOD_QPSK, 1'b0, 100, 40, -25);
    add_tp_sample(1'b1, SMO_MOD_QPSK, 1'b1, 100, 40, -25);
    for (int n = 0; n < count; n++) begin
      smo_dm_in_t item;
      int shape;
      shape = $urandom_range(0, 99);
      item  = blank_item();
      if (shape < 3) begin
        item.eoj = 1'b1;
        item.eoj_status = smo_status_e'($urandom_range(0, 5));
      end else if (shape < 8) begin
        item.p1_end = 1'b1;
      end else if (shape < 45) begin
        // A PRB item with phase-1 lanes, some at the limits of sat_16
        for (int lane = 0; lane < 2; lane++) begin
          longint beta;
          longint range_x;
          item.lane[lane].valid = $urandom_range(0, 9) != 0;
          item.lane[lane].tp = $urandom_range(0, 1);
          item.lane[lane].layer = SMO_LAYER_W'($urandom_range(0, 7));
          item.lane[lane].report_idx = SMO_REPORT_W'($urandom_range(0, 63));
          item.lane[lane].mod = smo_mod_e'($urandom_range(0, 3));
          beta = $urandom_range(0, 4) == 0 ? 0 : $urandom_range(1, 262143);
          range_x = $urandom_range(0, 1) ? 131072 : 33000;
          item.lane[lane].beta = SMO_BETA_W'(beta);
          item.lane[lane].x_re = clip_x(longint'($urandom_range(0, 2 * range_x)) - range_x);
          item.lane[lane].x_im = clip_x(longint'($urandom_range(0, 2 * range_x)) - range_x);
        end
      end else begin
        bit bpsk;
        smo_mod_e mod;
        longint beta;
        longint range_x;
        bpsk = $urandom_range(0, 2) == 0;
        mod = bpsk ? SMO_MOD_QPSK : smo_mod_e'($urandom_range(0, 3));
        beta = $urandom_range(0, 9) == 0 ?
            0 : ($urandom_range(0, 1) ? $urandom_range(1, 300) : $urandom_range(1, 262143));
        range_x = (longint'(1) << (int'(mod) + 1)) * (beta + 1) + 20;
        if ($urandom_range(0, 9) == 0 || range_x > 131072) range_x = 131072;
        add_tp_sample(bpsk, mod, 1'($urandom_range(0, 1)), beta, longint'($urandom_range(
                      0, 2 * range_x)) - range_x, longint'($urandom_range(0, 2 * range_x
                      )) - range_x);
        continue;
      end
      stim_q.push_back(item);
    end
  endtask

  // Driver: valid is held until the item is taken
  bit driving;

  always @(posedge clk) begin
    if (in_reset) begin
      seq_demap_valid <= 1'b0;
    end else begin
      if (seq_demap_valid && seq_demap_ready) begin
        smo_evm_t evm_item;
        llr_expect_q.push_back(model_llr(seq_demap));
        if (model_evm(seq_demap, evm_item)) begin
          evm_expect_q.push_back(evm_item);
        end
        last_progress <= cycle;
      end
      if (!seq_demap_valid || seq_demap_ready) begin
        if (stim_q.size() > 0 && driving && $urandom_range(0, 99) >= gap_percent) begin
          seq_demap <= stim_q.pop_front();
          seq_demap_valid <= 1'b1;
        end else begin
          seq_demap_valid <= 1'b0;
          seq_demap <= 'x;
        end
      end
    end
  end

  // Output monitors with random backpressure
  always @(posedge clk) begin
    demap_wr_llr_ready   <= $urandom_range(0, 99) < ready_percent;
    demap_sinr_evm_ready <= $urandom_range(0, 99) < ready_percent;
  end

  always @(posedge clk) begin
    if (!in_reset && demap_wr_llr_valid && demap_wr_llr_ready) begin
      last_progress <= cycle;
      if (llr_expect_q.size() == 0) begin
        $display("TEST FAILED: LLR item with nothing expected at cycle %0d", cycle);
        errors++;
      end else begin
        smo_llr_t expected;
        expected = llr_expect_q.pop_front();
        if (demap_wr_llr !== expected) begin
          errors++;
          if (errors < 10) begin
            $display("mismatch LLR at cycle %0d", cycle);
            for (int lane = 0; lane < 2; lane++) begin
              $display("  lane %0d got llr %h expected %h valid %b/%b mod %0d", lane,
                       demap_wr_llr.lane[lane].llr, expected.lane[lane].llr,
                       demap_wr_llr.lane[lane].valid, expected.lane[lane].valid,
                       expected.lane[lane].mod);
            end
            $display("  got %h\n  exp %h", demap_wr_llr, expected);
          end
        end
        items_checked++;
      end
    end
  end

  always @(posedge clk) begin
    if (!in_reset && demap_sinr_evm_valid && demap_sinr_evm_ready) begin
      if (evm_expect_q.size() == 0) begin
        $display("TEST FAILED: EVM item with nothing expected at cycle %0d", cycle);
        errors++;
      end else begin
        smo_evm_t expected;
        expected = evm_expect_q.pop_front();
        if (demap_sinr_evm !== expected) begin
          errors++;
          if (errors < 10) begin
            $display("mismatch EVM at cycle %0d: got %h expected %h", cycle, demap_sinr_evm,
                     expected);
          end
        end
        evm_checked++;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES || (cycle - last_progress) > STALL_LIMIT) begin
      $display("TEST FAILED: watchdog at cycle %0d (last progress %0d)", cycle, last_progress);
      $finish;
    end
  end

  task automatic wait_drain();
    while (stim_q.size() > 0 || seq_demap_valid || llr_expect_q.size() > 0
           || evm_expect_q.size() > 0) begin
      @(posedge clk);
    end
  endtask

  task automatic apply_reset(int cycles);
    in_reset = 1'b1;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    llr_expect_q.delete();
    evm_expect_q.delete();
    #1 rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  string phase;

  initial begin
    int seed_value;
    cycle = 0;
    last_progress = 0;
    errors = 0;
    model_errors = 0;
    items_checked = 0;
    evm_checked = 0;
    pending_lane = 0;
    driving = 1'b0;
    ready_percent = 100;
    gap_percent = 0;
    seq_demap_valid = 1'b0;
    seq_demap = '0;
    in_reset = 1'b1;
    rst_n = 1'b1;
    if (!$value$plusargs("phase=%s", phase)) phase = "all";
    // A fall at time 0 is lost after a random start
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    in_reset = 1'b0;

    // Full rate first: no gaps, no backpressure, so throughput is checked too
    if (phase == "all" || phase == "sweep") begin
      int unsigned start_cycle;
      int unsigned items;
      build_sweep();
      items = stim_q.size();
      $display("sweep: %0d items", items);
      start_cycle = cycle;
      driving = 1'b1;
      wait_drain();
      if (cycle - start_cycle > items + 40) begin
        $display("TEST FAILED: %0d items took %0d cycles at full rate", items, cycle - start_cycle);
        errors++;
      end
      $display("sweep: %0d items in %0d cycles", items, cycle - start_cycle);
    end

    // Random items with gaps and backpressure on both outputs, then a reset in mid-traffic
    if (phase == "all" || phase == "random") begin
      ready_percent = 60;
      gap_percent   = 30;
      build_random(20000);
      driving = 1'b1;
      repeat (6000) @(posedge clk);
      apply_reset(4);
      // An item is waiting in the first cycle after reset
      build_random(8000);
      wait_drain();
      ready_percent = 20;
      gap_percent   = 0;
      build_random(4000);
      wait_drain();
    end

    // TP items at full rate, then with gaps and backpressure
    if (phase == "tp") begin
      int unsigned start_cycle;
      int unsigned items;
      build_tp(20000);
      items = stim_q.size();
      start_cycle = cycle;
      driving = 1'b1;
      wait_drain();
      if (cycle - start_cycle > items + 40) begin
        $display("TEST FAILED: %0d TP items took %0d cycles at full rate", items,
                 cycle - start_cycle);
        errors++;
      end
      $display("tp: %0d items in %0d cycles", items, cycle - start_cycle);
      ready_percent = 50;
      gap_percent   = 30;
      build_tp(10000);
      wait_drain();
    end

    if (model_errors != 0) begin
      $display("TEST FAILED: model produced %0d non-integer LLRs", model_errors);
    end else if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
    end else if (smo_chk_pkg::failures != 0) begin
      $display("TEST FAILED: %0d checker assertions failed", smo_chk_pkg::failures);
    end else if (items_checked == 0) begin
      $display("TEST FAILED: nothing checked");
    end else begin
      $display("checked %0d LLR items and %0d EVM items", items_checked, evm_checked);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
