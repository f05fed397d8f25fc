// Unit testbench of smo_prec against the normalization and grid rules of doc/precoder.rst and
// doc/interface.rst, with a scalar-service stand-in and a grid sink of random ready
module tb_smo_prec;
  import smo_pkg::*;
  import smo_ldl_pkg::*;

  import "DPI-C" function int prec_model_fp(input longint n);
  import "DPI-C" function int prec_model_rsqrt(input int a);
  import "DPI-C" function void prec_model_scale(
    input  int g,
    output int q,
    output int t
  );

  localparam int RUN_ITEMS = 2 * SMO_GRID_RUN_BEATS;
  localparam int RUN_BEATS = SMO_GRID_RUN_BEATS;

  logic clk = 1'b0;
  // rst_n falls at time 1, so the first rising edge waits until time 2
  logic rst_n = 1'b1;
  always #1 if ($time > 1) clk = ~clk;

  logic jobq_ldl_cfg_valid = 1'b0;
  logic jobq_ldl_cfg_ready = 1'b0;
  smo_job_cfg_t jobq_ldl_cfg = '0;
  logic seq_prec_norm_valid = 1'b0;
  logic seq_prec_norm_ready;
  smo_prec_norm_t seq_prec_norm = '0;
  logic prec_seq_scale_valid;
  logic prec_seq_scale_ready = 1'b0;
  smo_prec_scale_t prec_seq_scale;
  logic seq_prec_out_valid = 1'b0;
  smo_prec_out_t seq_prec_out = '0;
  logic prec_seq_credit;
  logic prec_seq_eoj_done;
  logic prec_ldl_req_valid;
  logic prec_ldl_req_ready = 1'b0;
  smo_scalar_req_t prec_ldl_req;
  logic ldl_prec_rsp_valid = 1'b0;
  smo_scalar_rsp_t ldl_prec_rsp = '0;
  logic prec_wr_grid_valid;
  logic prec_wr_grid_ready = 1'b0;
  smo_grid_beat_t prec_wr_grid;

  smo_prec dut (.*);

  // Knobs
  string mode = "random";
  int jobs = 12;
  int max_runs = 8;
  int norms = 40;
  int unequal = 0;
  int cut = 20;
  int gap = 20;
  int stall = 30;
  int scale_stall = 30;
  int srv_stall = 30;
  int cfg_stall = 30;
  int srv_latency_min = 16;
  int srv_latency_max = 40;
  int reset_at = 0;
  int watchdog = 400000;

  // Test state
  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string reason);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, reason);
  endtask

  function automatic bit chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // ---------------------------------------------------------------------------------------------------------
  // Normalization: norm items in, expected scale items out

  smo_prec_norm_t norm_q[$];
  smo_prec_scale_t scale_exp_q[$];
  int norm_taken_cycle[$];
  int norms_checked = 0;
  int norm_requests = 0;
  int norm_latency_worst = 0;
  smo_prec_norm_t norm_now = '0;

  function automatic longint special_norm();
    int shift;
    unique case ($urandom_range(
        0, 9
    ))
      0: return 0;
      1: return 1;
      2: return (longint'(1) << 36) - 1;
      3: return longint'(1) << $urandom_range(0, 35);
      4: begin
        shift = $urandom_range(1, 35);
        return (longint'(1) << shift) + (chance(50) ? 1 : -1);
      end
      // Halfway between two binary32 values: even below, odd above
      5: return ((longint'(1) << 24) + (chance(50) ? 1 : 3)) << $urandom_range(0, 11);
      6: return longint'($urandom_range(1, 1000));
      7: return 3 * (longint'(1) << 28);
      default: begin
        longint value = {$urandom(), $urandom()};
        return value & ((longint'(1) << $urandom_range(1, 36)) - 1);
      end
    endcase
  endfunction

  function automatic smo_prec_scale_t expected_scale(input smo_prec_norm_t item);
    smo_prec_scale_t scale;
    scale = '0;
    scale.slot = item.slot;
    scale.prb = item.prb;
    for (int layer = 0; layer < SMO_LAYERS; layer++) begin
      longint n = longint'(item.norm[layer]);
      if (layer < int'(item.n_layers) && n > 0) begin
        int g, q, t;
        g = prec_model_rsqrt(prec_model_fp(n));
        prec_model_scale(g, q, t);
        scale.q[layer] = SMO_PREC_Q_W'(q);
        scale.t[layer] = SMO_PREC_T_W'(t);
        if (t < 0 || t > 31) $display("ERROR: model gives t = %0d for n = %0d", t, n);
      end
    end
    return scale;
  endfunction

  // Rows of very unequal size, as the row exponents of M leave them. Layers 0 to 3 hold one random row of small
  // entries, each scaled by its own power of two (2^0 to 2^13), so after the scaling pass they must come out
  // identical: a power of two on a row shifts t and leaves q as it was. Layers 4 to 7 hold rows of their own,
  // from single LSBs up to 15 bits. Every scaled row must have a norm of about 2^30.
  localparam int UNEQUAL_PRB = 500;
  localparam int UNEQUAL_SHARED = 4;

  typedef struct {
    int re[SMO_LAYERS][32];
    int im[SMO_LAYERS][32];
  } unequal_rows_t;

  unequal_rows_t unequal_q[$];
  int unequal_checked = 0;
  int unequal_shift_span = 0;

  function automatic smo_prec_norm_t unequal_item(input int index);
    smo_prec_norm_t item;
    unequal_rows_t rows;
    int base_re[32];
    int base_im[32];
    int shift[SMO_LAYERS];
    item = '0;
    item.slot = smo_slot_t'(index % 2);
    item.prb = SMO_PRB_W'(UNEQUAL_PRB + index % 8);
    item.n_layers = SMO_LAYER_CNT_W'(SMO_LAYERS);
    for (int port = 0; port < 32; port++) begin
      base_re[port] = $urandom_range(0, 6) - 3;
      base_im[port] = $urandom_range(0, 6) - 3;
    end
    base_re[index%32] = 3;
    for (int layer = 0; layer < SMO_LAYERS; layer++) shift[layer] = $urandom_range(0, 13);
    shift[0] = 0;
    shift[1] = 13;
    for (int layer = 0; layer < SMO_LAYERS; layer++) begin
      longint norm = 0;
      int limit = 1 << $urandom_range(0, 14);
      for (int port = 0; port < 32; port++) begin
        if (layer < UNEQUAL_SHARED) begin
          rows.re[layer][port] = base_re[port] <<< shift[layer];
          rows.im[layer][port] = base_im[port] <<< shift[layer];
        end else begin
          rows.re[layer][port] = $urandom_range(0, 2 * limit) - limit;
          rows.im[layer][port] = $urandom_range(0, 2 * limit) - limit;
          if (rows.re[layer][port] == 32768) rows.re[layer][port] = 32767;
          if (rows.im[layer][port] == 32768) rows.im[layer][port] = 32767;
        end
        norm += longint'(rows.re[layer][port]) * rows.re[layer][port] +
            longint'(rows.im[layer][port]) * rows.im[layer][port];
      end
      if (norm == 0) begin
        rows.re[layer][0] = 1;
        norm = 1;
      end
      item.norm[layer] = SMO_NORM_W'(norm);
    end
    unequal_q.push_back(rows);
    return item;
  endfunction

  // The scaling pass of doc/precoder.rst on the rows of a directed item, with the unit's q and t
  task automatic check_unequal(input smo_prec_scale_t scale);
    unequal_rows_t rows;
    longint scaled_re[SMO_LAYERS][32];
    longint scaled_im[SMO_LAYERS][32];
    if (unequal_q.size() == 0) begin
      fail("scale item of a directed item without its rows");
      return;
    end
    rows = unequal_q.pop_front();
    for (int layer = 0; layer < SMO_LAYERS; layer++) begin
      longint norm = 0;
      real ratio;
      int t = int'(scale.t[layer]);
      for (int port = 0; port < 32; port++) begin
        longint v_re = longint'(rows.re[layer][port]) * longint'(scale.q[layer]);
        longint v_im = longint'(rows.im[layer][port]) * longint'(scale.q[layer]);
        if (t > 0) begin
          v_re = (v_re + (longint'(1) <<< (t - 1))) >>> t;
          v_im = (v_im + (longint'(1) <<< (t - 1))) >>> t;
        end
        scaled_re[layer][port] = v_re > 32767 ? 32767 : v_re < -32767 ? -32767 : v_re;
        scaled_im[layer][port] = v_im > 32767 ? 32767 : v_im < -32767 ? -32767 : v_im;
        norm += scaled_re[layer][port] * scaled_re[layer][port] +
            scaled_im[layer][port] * scaled_im[layer][port];
      end
      ratio = real'(norm) / 1073741824.0;
      if (ratio < 0.998 || ratio > 1.002)
        fail($sformatf(
             "directed prb %0d layer %0d: scaled norm %0d is %f of 2^30",
             scale.prb,
             layer,
             norm,
             ratio
             ));
      if (layer < UNEQUAL_SHARED) begin
        for (int port = 0; port < 32; port++) begin
          if (scaled_re[layer][port] != scaled_re[0][port] ||
              scaled_im[layer][port] != scaled_im[0][port]) begin
            fail($sformatf(
                 "directed prb %0d: layer %0d, scaled by a power of two, differs from layer 0",
                 scale.prb,
                 layer
                 ));
            break;
          end
        end
        if (int'(scale.t[layer]) - int'(scale.t[0]) > unequal_shift_span)
          unequal_shift_span = int'(scale.t[layer]) - int'(scale.t[0]);
      end
    end
    unequal_checked++;
  endtask

  function automatic smo_prec_norm_t random_norm_item(input int index);
    smo_prec_norm_t item;
    item = '0;
    item.slot = smo_slot_t'($urandom_range(0, 1));
    item.prb = SMO_PRB_W'(index % SMO_MAX_PRB);
    item.n_layers = SMO_LAYER_CNT_W'($urandom_range(1, SMO_LAYERS));
    for (int layer = 0; layer < SMO_LAYERS; layer++) begin
      item.norm[layer] = SMO_NORM_W'(special_norm());
    end
    return item;
  endfunction

  // Norm driver: random gaps, holds until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_prec_norm_valid <= 1'b0;
    end else begin
      if (seq_prec_norm_valid && seq_prec_norm_ready) begin
        scale_exp_q.push_back(expected_scale(seq_prec_norm));
        norm_now = seq_prec_norm;
        norm_taken_cycle.push_back(cycle);
        void'(norm_q.pop_front());
      end
      if (!seq_prec_norm_valid || seq_prec_norm_ready) begin
        if (norm_q.size() != 0 && !chance(gap)) begin
          seq_prec_norm_valid <= 1'b1;
          seq_prec_norm <= norm_q[0];
        end else begin
          seq_prec_norm_valid <= 1'b0;
        end
      end
    end
  end

  // Scale sink
  always @(posedge clk) begin
    if (rst_n && prec_seq_scale_valid && prec_seq_scale_ready) begin
      if (scale_exp_q.size() == 0) begin
        fail("scale item without a norm item");
      end else begin
        automatic smo_prec_scale_t want = scale_exp_q.pop_front();
        automatic int taken = norm_taken_cycle.pop_front();
        if (scale_stall == 0 && cycle - taken > norm_latency_worst)
          norm_latency_worst = cycle - taken;
        if (prec_seq_scale !== want) begin
          fail($sformatf("scale of prb %0d: got %h, want %h", want.prb, prec_seq_scale, want));
        end
        if (int'(want.prb) >= UNEQUAL_PRB) check_unequal(prec_seq_scale);
        norms_checked++;
      end
    end
    prec_seq_scale_ready <= !chance(scale_stall);
  end

  // ---------------------------------------------------------------------------------------------------------
  // Scalar-service stand-in: one-entry request buffer, responses in request order after a random latency

  typedef struct {
    int due;
    logic [3:0] tag;
    int result;
  } srv_rsp_t;

  bit srv_full = 1'b0;
  smo_scalar_req_t srv_buffer;
  srv_rsp_t srv_pending[$];
  int srv_last_due = 0;
  bit [15:0] srv_tag_busy = '0;

  always @(posedge clk) begin
    // Response of this cycle leaves
    if (ldl_prec_rsp_valid) srv_tag_busy[ldl_prec_rsp.tag] = 1'b0;
    ldl_prec_rsp_valid <= 1'b0;
    if (srv_pending.size() != 0 && srv_pending[0].due <= cycle) begin
      automatic srv_rsp_t rsp = srv_pending.pop_front();
      ldl_prec_rsp_valid <= 1'b1;
      ldl_prec_rsp <= '{tag: rsp.tag, result: rsp.result};
    end

    // Buffered request issues
    if (srv_full && !chance(srv_stall)) begin
      srv_rsp_t rsp;
      rsp.due = cycle + $urandom_range(srv_latency_min, srv_latency_max);
      if (rsp.due <= srv_last_due) rsp.due = srv_last_due + 1;
      srv_last_due = rsp.due;
      rsp.tag = srv_buffer.tag;
      rsp.result = prec_model_rsqrt(srv_buffer.a);
      srv_pending.push_back(rsp);
      srv_full = 1'b0;
    end

    // New request
    if (prec_ldl_req_valid && prec_ldl_req_ready) begin
      if (prec_ldl_req.op != SMO_SCALAR_RSQRT) fail($sformatf("service op %0d", prec_ldl_req.op));
      if (srv_tag_busy[prec_ldl_req.tag]) fail($sformatf("tag %0d reused", prec_ldl_req.tag));
      if (prec_ldl_req.tag >= SMO_LAYERS) begin
        fail($sformatf("tag %0d names no layer", prec_ldl_req.tag));
      end else if (prec_ldl_req.a != prec_model_fp(longint'(norm_now.norm[prec_ldl_req.tag]))) begin
        fail($sformatf(
             "request of layer %0d is %h, want fp(%0d)",
             prec_ldl_req.tag,
             prec_ldl_req.a,
             norm_now.norm[prec_ldl_req.tag]
             ));
      end
      srv_tag_busy[prec_ldl_req.tag] = 1'b1;
      srv_buffer = prec_ldl_req;
      srv_full = 1'b1;
      norm_requests++;
    end
    prec_ldl_req_ready <= !srv_full;
  end

  // ---------------------------------------------------------------------------------------------------------
  // Grid stream: configurations and items in, expected bursts out

  typedef enum int {
    ENTRY_CFG,
    ENTRY_ITEM
  } entry_kind_e;

  typedef struct {
    entry_kind_e kind;
    int job;
    smo_job_cfg_t cfg;
    smo_prec_out_t item;
  } entry_t;

  typedef struct {
    int run;
    smo_slot_t slot;
    int beats;
    smo_beat_t data[16];
  } burst_t;

  entry_t stream_q[$];
  burst_t burst_exp[smo_addr_t][$];
  int bursts_open = 0;
  int run_beats_left[int];
  int runs_made = 0;
  int runs_dropped = 0;
  int runs_done = 0;
  int run_done_prefix = 0;
  bit run_done[int];
  int eoj_runs_q[$];
  int eoj_made = 0;
  int eoj_done = 0;
  int eoj_sent_q[$];
  int run_done_cycle[int];
  int eoj_last_pulse = 0;
  int eoj_late_worst = 0;
  int jobs_made = 0;
  int job_slot_wait[$];
  int slot_last_eoj[SMO_SLOTS] = '{0, 0};

  longint items_sent = 0;
  longint credits_back = 0;
  int credits = SMO_PREC_CREDITS;
  int credit_stalls = 0;
  int beats_checked = 0;
  int bursts_checked = 0;
  int crossings = 0;
  int saturated = 0;

  // Sums over the whole 40-bit range, with rounding ties and values next to the saturation limit
  function automatic logic [SMO_ACC_W-1:0] random_sum(input int shift);
    longint value;
    int width;
    int s = 15 + shift;
    unique case ($urandom_range(
        0, 19
    ))
      0: return {1'b0, {(SMO_ACC_W - 1) {1'b1}}};
      1: return {1'b1, {(SMO_ACC_W - 1) {1'b0}}};
      2: return {1'b1, {(SMO_ACC_W - 2) {1'b0}}, 1'b1};
      3, 4: begin
        value = {$urandom(), $urandom()};
        return SMO_ACC_W'(value);
      end
      5: begin
        value = (2 * longint'($urandom_range(0, 40000)) + 1) << (s - 1);
        return SMO_ACC_W'(chance(50) ? -value : value);
      end
      6: begin
        value = (longint'(32767) << s) + longint'($urandom_range(0, 2)) * (longint'(1) << (s - 1)) -
            longint'($urandom_range(0, 1));
        return SMO_ACC_W'(chance(50) ? -value : value);
      end
      default: begin
        width = $urandom_range(1, SMO_ACC_W - 1);
        value = {$urandom(), $urandom()};
        value = value & ((longint'(1) << width) - 1);
        if (chance(50)) value = -value;
        return SMO_ACC_W'(value);
      end
    endcase
  endfunction

  function automatic smo_cacc_t [SMO_SAMPLES_PER_WORD-1:0] random_sums(input int shift);
    smo_cacc_t [SMO_SAMPLES_PER_WORD-1:0] sums;
    for (int k = 0; k < SMO_SAMPLES_PER_WORD; k++) begin
      sums[k].re = random_sum(shift);
      sums[k].im = random_sum(shift);
    end
    return sums;
  endfunction

  // X = sat16(rnd(sum, 15 + shift)), symmetric saturation
  function automatic logic [SMO_IQ_W-1:0] grid_sample(input logic [SMO_ACC_W-1:0] sum,
                                                      input int shift);
    longint value = longint'($signed(sum));
    int s = 15 + shift;
    value = (value + (longint'(1) << (s - 1))) >>> s;
    if (value > 32767) begin
      saturated++;
      return 16'sd32767;
    end
    if (value < -32767) begin
      saturated++;
      return -16'sd32767;
    end
    return SMO_IQ_W'(value);
  endfunction

  function automatic smo_addr_t run_address(input smo_job_cfg_t cfg, input int prb,
                                            input int symbol);
    longint unsigned address;
    address = longint'(cfg.grid_base) + 64 * longint'(symbol) * longint'(cfg.grid_stride) + 1536 * longint'(prb);
    return SMO_AXI_ADDR_W'(address);
  endfunction

  // A run is cut at the 4 KiB boundary, each piece into bursts of 16 and a remainder
  task automatic expect_run(input smo_job_cfg_t cfg, input int prb, input int symbol,
                            input smo_beat_t beats[RUN_BEATS]);
    smo_addr_t address = run_address(cfg, prb, symbol);
    int id = runs_made;
    int first_piece = (4096 - int'(address[11:0])) / 64;
    int piece[2];
    int beat = 0;

    runs_made++;
    run_beats_left[id] = RUN_BEATS;
    run_done[id] = 1'b0;
    if (first_piece > RUN_BEATS) first_piece = RUN_BEATS;
    else crossings += (first_piece < RUN_BEATS);
    piece[0] = first_piece;
    piece[1] = RUN_BEATS - first_piece;
    for (int part = 0; part < 2; part++) begin
      int left = piece[part];
      while (left > 0) begin
        burst_t burst;
        burst.run   = id;
        burst.slot  = cfg.slot;
        burst.beats = left > SMO_GRID_BURST_BEATS ? SMO_GRID_BURST_BEATS : left;
        for (int k = 0; k < burst.beats; k++) burst.data[k] = beats[beat+k];
        burst_exp[address+SMO_AXI_ADDR_W'(64*beat)].push_back(burst);
        bursts_open++;
        beat += burst.beats;
        left -= burst.beats;
      end
    end
  endtask

  function automatic smo_prec_out_t data_item(input smo_slot_t slot, input int shift, input int prb,
                                              input int symbol, input int index);
    smo_prec_out_t item;
    item = '0;
    item.slot = slot;
    item.prb = SMO_PRB_W'(prb);
    item.symbol = SMO_SYM_W'(symbol);
    item.re = SMO_RE_W'(index / 4);
    item.word = 2'(index % 4);
    item.sum = random_sums(shift);
    return item;
  endfunction

  function automatic smo_prec_out_t marker(input smo_slot_t slot, input bit eoj);
    smo_prec_out_t item;
    item = '0;
    item.slot = slot;
    item.eoj = eoj;
    item.close = !eoj;
    item.sum = random_sums(0);
    return item;
  endfunction

  task automatic push_item(input int job, input smo_prec_out_t item);
    entry_t entry;
    entry.kind = ENTRY_ITEM;
    entry.job  = job;
    entry.cfg  = '0;
    entry.item = item;
    stream_q.push_back(entry);
  endtask

  task automatic push_eoj(input int job, input smo_slot_t slot);
    push_item(job, marker(slot, 1'b1));
    eoj_runs_q.push_back(runs_made);
    eoj_made++;
  endtask

  // One job: configuration, runs (some cut by a close, an eoj or the next run), end-of-job item
  // cross_beats: 0 leaves the base random, k moves it so that the first run has k beats before a 4 KiB
  // boundary, -1 picks k from 1 to 23
  task automatic make_job(input int n_runs, input int cut_percent, input int cross_beats);
    int id = jobs_made;
    smo_job_cfg_t cfg;
    smo_addr_t base;
    entry_t entry;
    int prev_prb = -1;
    int prev_symbol = -1;

    jobs_made++;
    cfg = '0;
    cfg.slot = smo_slot_t'(id % 2);
    cfg.job_type = SMO_JOB_PRECODE;
    cfg.out_shift = SMO_OUT_SHIFT_W'($urandom_range(0, 15));
    base = {$urandom(), $urandom()};
    base[5:0] = '0;
    cfg.grid_base = base;
    cfg.grid_stride = SMO_GRID_STRIDE_W'($urandom());
    if (chance(20)) cfg.grid_stride = SMO_GRID_STRIDE_W'($urandom_range(24, 200));

    entry.kind = ENTRY_CFG;
    entry.job  = id;
    entry.cfg  = cfg;
    entry.item = '0;
    stream_q.push_back(entry);
    // The slot takes a new job once the last job on it has its end-of-job pulse
    job_slot_wait.push_back(slot_last_eoj[cfg.slot]);

    for (int run = 0; run < n_runs; run++) begin
      int prb;
      int symbol;
      int length = RUN_ITEMS;
      smo_beat_t beats[RUN_BEATS];

      do begin
        prb = $urandom_range(0, SMO_MAX_PRB - 1);
        symbol = $urandom_range(0, SMO_SYMBOLS - 1);
      end while (prb == prev_prb && symbol == prev_symbol);
      prev_prb = prb;
      prev_symbol = symbol;

      if (run == 0 && cross_beats != 0) begin
        smo_addr_t address;
        int offset;
        cfg.grid_base = base;
        address = run_address(cfg, prb, symbol);
        offset = 4096 - 64 * (cross_beats < 0 ? $urandom_range(1, RUN_BEATS - 1) : cross_beats);
        cfg.grid_base = base + SMO_AXI_ADDR_W'((offset - int'(address[11:0]) + 4096) % 4096);
        stream_q[stream_q.size()-1].cfg = cfg;
      end
      if (chance(cut_percent)) length = $urandom_range(1, RUN_ITEMS - 1);

      for (int index = 0; index < length; index++) begin
        smo_prec_out_t item = data_item(cfg.slot, int'(cfg.out_shift), prb, symbol, index);
        smo_cacc_t [SMO_SAMPLES_PER_WORD-1:0] sums = item.sum;
        for (int k = 0; k < SMO_SAMPLES_PER_WORD; k++) begin
          int beat = 2 * (index / 4) + (index % 4) / 2;
          int bit_base = 256 * (index % 2) + 32 * k;
          beats[beat][bit_base+:16] = grid_sample(sums[k].re, int'(cfg.out_shift));
          beats[beat][bit_base+16+:16] = grid_sample(sums[k].im, int'(cfg.out_shift));
        end
        push_item(id, item);
      end

      if (length == RUN_ITEMS) begin
        expect_run(cfg, prb, symbol, beats);
        // A close item with no part-filled run frees only itself
        if (chance(5)) push_item(id, marker(cfg.slot, 1'b0));
      end else begin
        // Cut by a close item, else by the next run or by the end-of-job item
        runs_dropped++;
        if (chance(35)) push_item(id, marker(cfg.slot, 1'b0));
      end
    end
    push_eoj(id, cfg.slot);
    slot_last_eoj[cfg.slot] = eoj_made;
  endtask

  // Stream driver: a configuration waits for its slot, an item for a credit
  bit cfg_busy = 1'b0;
  bit hold_stream = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_prec_out_valid <= 1'b0;
      jobq_ldl_cfg_valid <= 1'b0;
      jobq_ldl_cfg_ready <= 1'b0;
    end else begin
      if (prec_seq_credit) begin
        credits++;
        credits_back++;
      end
      if (credits > SMO_PREC_CREDITS) begin
        fail($sformatf("%0d credits returned for %0d items", credits_back, items_sent));
        credits = SMO_PREC_CREDITS;
      end

      seq_prec_out_valid <= 1'b0;
      if (jobq_ldl_cfg_valid && jobq_ldl_cfg_ready) begin
        void'(stream_q.pop_front());
        void'(job_slot_wait.pop_front());
        jobq_ldl_cfg_valid <= 1'b0;
        jobq_ldl_cfg_ready <= 1'b0;
        cfg_busy = 1'b0;
      end else if (cfg_busy) begin
        jobq_ldl_cfg_ready <= !chance(cfg_stall);
      end else if (stream_q.size() != 0 && !hold_stream) begin
        if (stream_q[0].kind == ENTRY_CFG) begin
          if (eoj_done >= job_slot_wait[0]) begin
            jobq_ldl_cfg_valid <= 1'b1;
            jobq_ldl_cfg_ready <= !chance(cfg_stall);
            jobq_ldl_cfg <= stream_q[0].cfg;
            cfg_busy = 1'b1;
          end
        end else if (credits == 0) begin
          credit_stalls++;
        end else if (!chance(gap)) begin
          seq_prec_out_valid <= 1'b1;
          seq_prec_out <= stream_q[0].item;
          if (stream_q[0].item.eoj) eoj_sent_q.push_back(cycle);
          void'(stream_q.pop_front());
          credits--;
          items_sent++;
        end
      end
    end
  end

  // Grid sink: random ready, every beat compared with the expected burst of its address
  burst_t burst_now;
  bit in_burst = 1'b0;
  int burst_beat = 0;

  always @(posedge clk) begin
    if (rst_n && prec_wr_grid_valid && prec_wr_grid_ready) begin
      if (prec_wr_grid.first) begin
        if (in_burst) fail("first beat inside a burst");
        if (!burst_exp.exists(prec_wr_grid.addr) || burst_exp[prec_wr_grid.addr].size() == 0) begin
          fail($sformatf("unexpected burst at %h", prec_wr_grid.addr));
          burst_now.run   = -1;
          burst_now.beats = int'(prec_wr_grid.len) + 1;
        end else begin
          burst_now = burst_exp[prec_wr_grid.addr].pop_front();
          if (burst_exp[prec_wr_grid.addr].size() == 0) burst_exp.delete(prec_wr_grid.addr);
          bursts_open--;
          if (int'(prec_wr_grid.len) + 1 != burst_now.beats)
            fail($sformatf(
                 "burst at %h has %0d beats, want %0d",
                 prec_wr_grid.addr,
                 int'(prec_wr_grid.len) + 1,
                 burst_now.beats
                 ));
        end
        in_burst   = 1'b1;
        burst_beat = 0;
      end else if (!in_burst) begin
        fail("beat outside a burst");
      end
      if (in_burst && burst_now.run >= 0 && burst_beat < burst_now.beats) begin
        if (prec_wr_grid.slot != burst_now.slot) fail("wrong slot on a grid beat");
        if (prec_wr_grid.data !== burst_now.data[burst_beat])
          fail($sformatf("run %0d burst beat %0d: data differs", burst_now.run, burst_beat));
        beats_checked++;
        run_beats_left[burst_now.run]--;
        if (run_beats_left[burst_now.run] == 0) begin
          run_done[burst_now.run] = 1'b1;
          run_done_cycle[burst_now.run] = cycle;
          runs_done++;
        end
      end
      if (prec_wr_grid.last != (burst_beat == burst_now.beats - 1))
        fail($sformatf("last flag on beat %0d of %0d", burst_beat, burst_now.beats));
      if (prec_wr_grid.last) begin
        in_burst = 1'b0;
        bursts_checked++;
      end
      burst_beat++;
    end
    prec_wr_grid_ready <= !chance(stall);
  end

  // End-of-job pulses: each one only after every run before its item has been written, and at most
  // EOJ_LATE_LIMIT cycles after the later of its item and the last beat of those runs
  localparam int EOJ_LATE_LIMIT = 4;

  always @(posedge clk) begin
    if (rst_n && prec_seq_eoj_done) begin
      if (eoj_runs_q.size() == 0 || eoj_sent_q.size() == 0) begin
        fail("end-of-job pulse without an eoj item");
      end else begin
        automatic int runs_before = eoj_runs_q.pop_front();
        automatic int due = eoj_sent_q.pop_front();
        for (int run = 0; run < runs_before; run++) begin
          if (run_done.exists(run) && !run_done[run]) begin
            fail($sformatf("end-of-job pulse before run %0d is written", run));
            break;
          end
          if (run_done_cycle.exists(run) && run_done_cycle[run] > due) due = run_done_cycle[run];
        end
        if (eoj_last_pulse + 1 > due) due = eoj_last_pulse + 1;
        if (cycle - due > eoj_late_worst) eoj_late_worst = cycle - due;
        if (cycle - due > EOJ_LATE_LIMIT)
          fail($sformatf("end-of-job pulse %0d cycles late", cycle - due));
      end
      eoj_last_pulse = cycle;
      eoj_done++;
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Sequence

  task automatic clear_state();
    stream_q.delete();
    burst_exp.delete();
    bursts_open = 0;
    eoj_runs_q.delete();
    eoj_sent_q.delete();
    job_slot_wait.delete();
    norm_q.delete();
    scale_exp_q.delete();
    norm_taken_cycle.delete();
    srv_pending.delete();
    srv_full = 1'b0;
    srv_tag_busy = '0;
    srv_last_due = 0;
    in_burst = 1'b0;
    cfg_busy = 1'b0;
    credits = SMO_PREC_CREDITS;
    items_sent = 0;
    credits_back = 0;
    foreach (run_done[run]) run_done[run] = 1'b1;
  endtask

  task automatic wait_drained();
    while (stream_q.size() != 0 || bursts_open != 0 || eoj_done < eoj_made || norm_q.size() != 0
           || scale_exp_q.size() != 0 || seq_prec_norm_valid) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
  endtask

  // Reset with traffic in flight. In the first cycle after it a configuration, a norm item and a
  // close item are all presented.
  task automatic reset_in_traffic();
    smo_job_cfg_t cfg;
    entry_t entry;

    @(negedge clk);
    $display("reset at cycle %0d with %0d stream entries, %0d bursts and %0d norm items waiting",
             cycle, stream_q.size(), bursts_open, norm_q.size() + scale_exp_q.size());
    rst_n = 1'b0;
    hold_stream = 1'b1;
    @(negedge clk);
    clear_state();
    eoj_made = eoj_done;
    slot_last_eoj = '{eoj_done, eoj_done};
    repeat (3) @(negedge clk);
    hold_stream = 1'b0;

    cfg = '0;
    cfg.slot = '0;
    cfg.job_type = SMO_JOB_PRECODE;
    cfg.out_shift = 4'd7;
    cfg.grid_base = 48'h1234_5678_0FC0;
    cfg.grid_stride = 16'd300;
    entry.kind = ENTRY_CFG;
    entry.job = jobs_made;
    entry.cfg = cfg;
    entry.item = '0;
    stream_q.push_back(entry);
    job_slot_wait.push_back(eoj_done);
    cfg_busy = 1'b1;
    jobq_ldl_cfg_valid = 1'b1;
    jobq_ldl_cfg_ready = 1'b1;
    jobq_ldl_cfg = cfg;
    seq_prec_out_valid = 1'b1;
    seq_prec_out = marker(cfg.slot, 1'b0);
    credits--;
    items_sent++;
    norm_q.push_back(random_norm_item(7));
    seq_prec_norm_valid = 1'b1;
    seq_prec_norm = norm_q[0];
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  initial begin
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("max_runs=%d", max_runs));
    void'($value$plusargs("norms=%d", norms));
    void'($value$plusargs("unequal=%d", unequal));
    void'($value$plusargs("cut=%d", cut));
    void'($value$plusargs("gap=%d", gap));
    void'($value$plusargs("stall=%d", stall));
    void'($value$plusargs("scale_stall=%d", scale_stall));
    void'($value$plusargs("srv_stall=%d", srv_stall));
    void'($value$plusargs("cfg_stall=%d", cfg_stall));
    void'($value$plusargs("srv_latency_min=%d", srv_latency_min));
    void'($value$plusargs("srv_latency_max=%d", srv_latency_max));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("watchdog=%d", watchdog));
    if (mode == "full_rate") begin
      gap = 0;
      stall = 0;
      cut = 0;
      scale_stall = 0;
      srv_stall = 0;
      cfg_stall = 0;
    end
    // A fall at time 0 is lost after a random start
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int index = 0; index < unequal; index++) norm_q.push_back(unequal_item(index));
    for (int index = 0; index < norms; index++) norm_q.push_back(random_norm_item(index));
    if (mode == "pages") begin
      for (int beats = 1; beats <= 64; beats++) make_job(2, 0, beats);
    end
    for (int job = 0; job < jobs; job++) begin
      make_job(mode == "full_rate" ? max_runs : $urandom_range(1, max_runs), cut, chance(40
               ) ? -1 : 0);
    end

    if (reset_at > 0) begin
      while (cycle < reset_at) @(posedge clk);
      reset_in_traffic();
      for (int job = 0; job < jobs / 2; job++) begin
        make_job($urandom_range(1, max_runs), cut, chance(40) ? -1 : 0);
      end
    end

    wait_drained();
    if (stream_q.size() != 0) fail($sformatf("%0d stream entries not sent", stream_q.size()));
    if (bursts_open != 0) fail($sformatf("%0d bursts not written", bursts_open));
    if (eoj_done != eoj_made)
      fail($sformatf("%0d end-of-job pulses for %0d eoj items", eoj_done, eoj_made));
    if (credits_back != items_sent)
      fail($sformatf("%0d credits back for %0d items", credits_back, items_sent));
    if (scale_exp_q.size() != 0) fail("scale items missing");
    if (srv_pending.size() != 0 || srv_full) fail("service requests left");
    if (beats_checked == 0) fail("no beat checked");
    if (reset_at == 0 && norms + unequal > 0 && norms_checked != norms + unequal)
      fail($sformatf("%0d of %0d scale items checked", norms_checked, norms + unequal));
    if (unequal_checked != unequal)
      fail($sformatf("%0d of %0d items of unequal rows checked", unequal_checked, unequal));
    if (unequal > 0)
      $display(
          "items of unequal rows: %0d checked, t of a shared row up to %0d above row 0's",
          unequal_checked,
          unequal_shift_span
      );
    if (mode == "full_rate" && credit_stalls != 0)
      fail($sformatf("%0d cycles waiting for a credit at full rate", credit_stalls));
    $display(
        "runs %0d written, %0d cut; bursts %0d, beats %0d, 4 KiB crossings %0d, saturated samples %0d",
        runs_done, runs_dropped, bursts_checked, beats_checked, crossings, saturated);
    $display(
        "items %0d, credit stalls %0d, eoj %0d (worst %0d cycles late); scale items %0d, service requests %0d, worst norm latency %0d",
        items_sent, credit_stalls, eoj_done, eoj_late_worst, norms_checked, norm_requests,
        norm_latency_worst);
    $display("finished at cycle %0d", cycle);
    if (smo_chk_pkg::failures != 0)
      fail($sformatf("%0d checker assertions failed", smo_chk_pkg::failures));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", watchdog);
    $finish;
  end

endmodule
