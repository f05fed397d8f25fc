// Top-level TP tests chosen by the split and plan of each size's IDFT

// TP UEs of listed sizes, bit exact with the model: one job per size rung back to back, two TP UEs of different
// sizes in one job, or a TP UE among CP-OFDM UEs on groups of odd PRB counts. The memory's latency and the
// ready and valid of its ports can be drawn per burst and per cycle.
class smo_tb_test_tp_plan extends smo_tb_test_tp;
  string shape = "sizes";
  int sizes[$];
  int qm;
  int symbols = 2;
  int groups_max = 3;
  int ssor_pct;
  bit stacked;
  bit small_first;
  int ready = 100;
  int noise_log2;

  virtual function void configure(smo_tb_cfg cfg);
    string list = "";
    int latency_min = 1;
    int latency_max;
    longint unsigned cycles = 100_000;
    super.configure(cfg);
    void'($value$plusargs("shape=%s", shape));
    void'($value$plusargs("sizes=%s", list));
    void'($value$plusargs("qm=%d", qm));
    void'($value$plusargs("symbols=%d", symbols));
    void'($value$plusargs("groups=%d", groups_max));
    void'($value$plusargs("ssor_pct=%d", ssor_pct));
    void'($value$plusargs("noise_log2=%d", noise_log2));
    if ($test$plusargs("ssor")) ssor_pct = 100;
    stacked = $test$plusargs("stacked");
    small_first = $test$plusargs("small_first");
    read_sizes(list);

    // Memory: latency uniform per burst, and every handshake of both ports at random per cycle
    if ($value$plusargs("ready=%d", ready)) cfg.backpressure(ready);
    if ($value$plusargs("latency_max=%d", latency_max)) begin
      void'($value$plusargs("latency_min=%d", latency_min));
      cfg.rd_latency_min = latency_min;
      cfg.rd_latency_max = latency_max;
      cfg.wr_latency_min = latency_min;
      cfg.wr_latency_max = latency_max;
    end

    // The watchdog of top_tp_size per job, stretched by the ready rate
    foreach (sizes[i]) cycles += 150_000 + 1_500 * 64'(sizes[i]) * 64'(symbols);
    if (shape == "beside_ofdm") cycles += 100_000 * 64'(symbols);
    cfg.watchdog_cycles = cycles * 100 / 64'(ready);
  endfunction

  function void read_sizes(string list);
    string word = "";
    for (int i = 0; i <= list.len(); i++) begin
      if (i < list.len() && list[i] != ",") begin
        word = {word, list.substr(i, i)};
        continue;
      end
      if (word != "") sizes.push_back(word.atoi());
      word = "";
    end
  endfunction

  function bit sizes_ok(int needed);
    if (sizes.size() < needed) begin
      smo_tb_fail($sformatf("TP plan test %s needs %0d sizes in +sizes, got %0d", shape, needed, sizes.size()));
      return 0;
    end
    foreach (sizes[i])
    if (smo_tb_tp_index(sizes[i]) < 0) begin
      smo_tb_fail($sformatf("%0d PRBs is none of the 53 TP sizes", sizes[i]));
      return 0;
    end
    return 1;
  endfunction

  // The modulations in turn from a random one, unless +qm fixes it
  function int qm_of(int turn);
    int codes[5] = '{1, 2, 4, 6, 8};
    if (qm != 0) return qm;
    return codes[turn%5];
  endfunction

  function bit [15:0] random_mask(int count);
    bit [15:0] mask = '0;
    while (smo_tb_popcount(64'(mask[13:0])) < count) mask[rng().range(0, 13)] = 1'b1;
    return mask;
  endfunction

  // A run of prbs PRBs from first cut into up to `most` groups, each listing the given UEs
  function void add_run(smo_tb_job job, int first, int prbs, int most, int ue_list[$]);
    int groups = rng().range(1, prbs < most ? prbs : most);
    int left = prbs;
    for (int g = 0; g < groups; g++) begin
      int count = (g == groups - 1) ? left : rng().range(1, left - (groups - 1 - g));
      add_group(job, first, count, ue_list);
      first += count;
      left -= count;
    end
  endfunction

  function void finish(smo_tb_job job, int turn);
    // Noise near the channel's power, so that fewer TP LLRs saturate
    if (noise_log2 != 0)
      for (int p = 0; p < 32; p++) job.noise[p] = 32'(rng().range(1 << (noise_log2 - 1), 1 << noise_log2));
    if (rng().chance(ssor_pct)) random_ssor(job);
    job.llr_scale = 16'(rng().range(64, 1024));
    void'(tp_placed(job));
    describe(job, turn);
  endfunction

  function void describe(smo_tb_job job, int index);
    string text = "";
    foreach (job.ues[u])
    text = {
      text,
      $sformatf(
          " %s%0dx%0d/Qm%0d",
          job.is_tp_ue(u) ? "TP " : "",
          job.ues[u].prb_total,
          job.ues[u].n_layers,
          job.ues[u].qm[0]
      )
    };
    smo_tb_note($sformatf(
                "plan job %0d: %0d groups, %0d data symbols, %s mode, UEs%s",
                index,
                job.groups.size(),
                job.data_symbols(),
                job.is_ssor() ? "SSOR" : "exact",
                text
                ));
  endfunction

  // One job of one TP UE per size
  function void size_jobs(ref smo_tb_job jobs[$]);
    int turn = rng().range(0, 4);
    foreach (sizes[i]) begin
      int prbs = sizes[i];
      smo_tb_job job = tp_job(rng().range(0, SMO_MAX_PRB - prbs), prbs, qm_of(turn + i), random_mask(symbols),
                              rng().range(1, groups_max));
      finish(job, i);
      jobs.push_back(job);
    end
  endfunction

  // Two TP UEs of the first two sizes. Their runs follow each other, or with +stacked the smaller one shares the
  // first PRBs of the larger. The larger comes first in the UE table unless +small_first.
  function smo_tb_job two_sizes_job();
    int big = sizes[0] >= sizes[1] ? sizes[0] : sizes[1];
    int little = sizes[0] >= sizes[1] ? sizes[1] : sizes[0];
    int span = stacked ? big : big + little;
    int first = rng().range(0, SMO_MAX_PRB - span);
    int turn = rng().range(0, 4);
    int big_ue = small_first ? 1 : 0;
    int little_ue = small_first ? 0 : 1;
    smo_tb_job job = builder().simple_job(first, 1, 1, 2, random_mask(symbols));
    job.ues.delete();
    job.groups.delete();
    job.set_tp_job();
    for (int u = 0; u < 2; u++) begin
      smo_tb_ue ue = new();
      ue.n_layers = 1;
      ue.tp = 1'b1;
      ue.qm = '{qm_of(turn + u), 0, 0, 0, 0, 0, 0, 0};
      job.ues.push_back(ue);
    end
    if (stacked) begin
      add_run(job, first, little, groups_max, {big_ue, little_ue});
      if (big > little) add_run(job, first + little, big - little, groups_max, {big_ue});
    end else if (small_first) begin
      add_run(job, first, little, groups_max, {little_ue});
      add_run(job, first + little, big, groups_max, {big_ue});
    end else begin
      add_run(job, first, big, groups_max, {big_ue});
      add_run(job, first + big, little, groups_max, {little_ue});
    end
    finish(job, 0);
    return job;
  endfunction

  // An odd count from 1 to most, most odd
  function int odd_count(int most);
    return 2 * rng().range(0, (most - 1) / 2) + 1;
  endfunction

  // A TP UE of an odd size in three groups of odd PRB counts. A 3-layer CP-OFDM UE shares every group and a
  // 4-layer one the middle group, which then carries all eight layers, and a 2-layer UE has an odd group of its
  // own above the run. Every CP-OFDM UE thus has an odd PRB total too.
  function smo_tb_job beside_ofdm_job();
    int prbs = sizes[0];
    int extra = odd_count(5);
    int first = rng().range(0, SMO_MAX_PRB - prbs - extra - 2);
    int counts[3];
    int start = first;
    int wide;
    int middle;
    int own;
    int none[$];
    smo_tb_job job;
    int tp_qm;
    if (prbs % 2 == 0 || prbs < 3) smo_tb_fail($sformatf("beside_ofdm needs an odd size of 3 or more, got %0d", prbs));
    counts[0] = odd_count(prbs - 2);
    counts[1] = odd_count(prbs - counts[0] - 1);
    counts[2] = prbs - counts[0] - counts[1];
    job = builder().simple_job(first, 1, 1, 2, random_mask(symbols));
    job.groups.delete();
    job.set_tp_job();
    job.ues[0].tp = 1'b1;
    tp_qm = qm_of(rng().range(0, 4));
    for (int layer = 0; layer < 8; layer++) begin
      job.ues[0].qm[layer] = layer == 0 ? tp_qm : 0;
    end
    for (int g = 0; g < 3; g++) begin
      add_group(job, start, counts[g], {0});
      start += counts[g];
    end
    wide = add_ue(job, 3, '{8, 2, 6, 0, 0, 0, 0, 0}, {0, 1, 2});
    middle = add_ue(job, 4, '{4, 8, 2, 6, 0, 0, 0, 0}, {1});
    own = add_ue(job, 2, '{6, 4, 0, 0, 0, 0, 0, 0}, none);
    add_group(job, start + rng().range(0, 2), extra, {own});
    finish(job, 0);
    return job;
  endfunction

  virtual task run();
    smo_tb_job jobs[$];
    check_size_table();
    case (shape)
      "sizes":       if (sizes_ok(1)) size_jobs(jobs);
      "two_sizes":   if (sizes_ok(2)) jobs.push_back(two_sizes_job());
      "beside_ofdm": if (sizes_ok(1)) jobs.push_back(beside_ofdm_job());
      default:       smo_tb_fail($sformatf("no TP plan shape %s", shape));
    endcase
    if (jobs.size() == 0) return;
    env.init_block();
    foreach (jobs[i]) env.submit(jobs[i], 0);
    env.wait_completed(jobs.size());
    note_saturated(jobs);
  endtask

  // A TP LLR at +-127 or at 0 hides most errors of its time sample, so we print how many there are
  function void note_saturated(smo_tb_job jobs[$]);
    longint unsigned total = 0;
    longint unsigned saturated = 0;
    longint unsigned zero = 0;
    foreach (jobs[j])
    foreach (jobs[j].ues[u])
    if (jobs[j].is_tp_ue(u)) begin
      longint unsigned base = jobs[j].base(jobs[j].ues[u].llr_base);
      for (longint unsigned i = 0; i < jobs[j].llr_length(u); i++) begin
        byte unsigned value = smo_mem_rd8(base + i);
        if (value == 8'h7F || value == 8'h81) saturated++;
        if (value == 8'h00) zero++;
      end
      total += jobs[j].llr_length(u);
    end
    smo_tb_note($sformatf(
                "TP LLRs: %0d bytes, %.1f%% at +-127, %.1f%% at 0",
                total,
                total == 0 ? 0.0 : 100.0 * real'(saturated) / real'(total),
                total == 0 ? 0.0 : 100.0 * real'(zero) / real'(total)
                ));
  endfunction
endclass

function automatic smo_tb_test smo_tb_make_tp_plan_test(string name);
  smo_tb_test_tp_plan plan;
  if (name != "tp_plan") return null;
  plan = new();
  return plan;
endfunction
