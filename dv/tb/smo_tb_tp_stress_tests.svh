// Constrained-random stress of TP jobs at the top level

// TP jobs of several TP UEs of any size class, on their own PRB runs or stacked on one run, beside CP-OFDM UEs,
// type 0, SSOR and precoding jobs, rung in batches on small or large rings, against memory latencies from a few
// cycles to many hundreds, with stall windows that open on phase-2 traffic. Every job must also complete within
// a bound of its own (job_bound below), counted from its doorbell or from the completion of the job before it.
class smo_tb_test_tp_stress extends smo_tb_test_tp_random;
  string size_classes[$];
  int tp_ues_max = 3;
  int stack_pct = 30;
  int ofdm_ues_max = 2;
  int symbols_max = 2;
  int ssor_pct = 30;
  int other_pct = 25;
  int batch_max = 3;
  int gap_pct = 20;
  bit small_rings;
  string latency = "spec";

  // Stall windows opened by phase-2 traffic of a TP UE: W (or AW, W and B) on its LLR writes, R on its
  // intermediate reads and B on its intermediate writes, each with this chance per TP UE
  int llr_stall_pct;
  int read_stall_pct;
  int ack_stall_pct;
  int stall_max = 1500;

  smo_tb_test_precode precode_helper;
  smo_tb_stall windows[$];
  smo_tb_sb_job queued[$];
  longint unsigned bound[$];
  longint unsigned rung[$];
  longint unsigned stall_cycles_of[$];

  virtual function void configure(smo_tb_cfg cfg);
    string classes = "all";
    super.configure(cfg);
    void'($value$plusargs("sizes=%s", classes));
    split_into(classes, size_classes);
    void'($value$plusargs("tp_ues=%d", tp_ues_max));
    void'($value$plusargs("stack=%d", stack_pct));
    void'($value$plusargs("ofdm_ues=%d", ofdm_ues_max));
    void'($value$plusargs("symbols=%d", symbols_max));
    void'($value$plusargs("ssor_pct=%d", ssor_pct));
    void'($value$plusargs("other=%d", other_pct));
    void'($value$plusargs("batch=%d", batch_max));
    void'($value$plusargs("gap=%d", gap_pct));
    void'($value$plusargs("llr_stalls=%d", llr_stall_pct));
    void'($value$plusargs("read_stalls=%d", read_stall_pct));
    void'($value$plusargs("ack_stalls=%d", ack_stall_pct));
    void'($value$plusargs("stall_max=%d", stall_max));
    void'($value$plusargs("interleave=%d", cfg.interleave_pct));
    void'($value$plusargs("rvalid=%d", cfg.rvalid_pct));
    void'($value$plusargs("bvalid=%d", cfg.bvalid_pct));
    small_rings = $test$plusargs("small_rings");
    void'($value$plusargs("latency=%s", latency));
    set_latency(cfg);
    cfg.watchdog_cycles = 200_000 + 400_000 * jobs;
  endfunction

  function void set_latency(smo_tb_cfg cfg);
    case (latency)
      "spec": ;
      "short": begin
        cfg.rd_latency_min = 1;
        cfg.rd_latency_max = 8;
        cfg.wr_latency_min = 1;
        cfg.wr_latency_max = 8;
      end
      "long": begin
        cfg.rd_latency_min = 400;
        cfg.rd_latency_max = 1000;
        cfg.wr_latency_min = 400;
        cfg.wr_latency_max = 1000;
      end
      // Each burst draws its latency from either range, so that short and long bursts overtake each other
      "mixed": begin
        cfg.rd_latency_min = 1;
        cfg.rd_latency_max = 8;
        cfg.wr_latency_min = 1;
        cfg.wr_latency_max = 8;
        cfg.rd_latency_alt_pct = 50;
        cfg.rd_latency_alt_min = 300;
        cfg.rd_latency_alt_max = 900;
        cfg.wr_latency_alt_pct = 50;
        cfg.wr_latency_alt_min = 300;
        cfg.wr_latency_alt_max = 900;
      end
      "slow_acks": begin
        cfg.rd_latency_min = 1;
        cfg.rd_latency_max = 8;
        cfg.wr_latency_min = 300;
        cfg.wr_latency_max = 900;
      end
      "slow_reads": begin
        cfg.rd_latency_min = 300;
        cfg.rd_latency_max = 900;
        cfg.wr_latency_min = 1;
        cfg.wr_latency_max = 8;
      end
      default: smo_tb_fail($sformatf("no latency profile %s", latency));
    endcase
  endfunction

  function void split_into(string text, ref string parts[$]);
    string part = "";
    for (int i = 0; i <= text.len(); i++) begin
      if (i < text.len() && text[i] != ",") begin
        part = {part, text.substr(i, i)};
        continue;
      end
      if (part != "") parts.push_back(part);
      part = "";
    end
  endfunction

  // Size classes: small up to 16 PRBs, medium 18 to 120, large 128 and up, odd, or all 53
  function bit in_class(int prbs, string name);
    case (name)
      "small": return prbs <= 16;
      "medium": return prbs > 16 && prbs < 128;
      "large": return prbs >= 128;
      "odd": return prbs % 2 == 1;
      "all": return 1;
      default: smo_tb_fail($sformatf("no TP size class %s", name));
    endcase
    return 0;
  endfunction

  // A size of one of the classes that fits in `room` PRBs, or 0 when none does
  function int draw_size(int room);
    string name = size_classes[rng().range(0, size_classes.size() - 1)];
    int choices[$];
    for (int i = 0; i < SMO_TB_TP_SIZES; i++)
    if (SMO_TB_TP_PRBS[i] <= room && in_class(SMO_TB_TP_PRBS[i], name)) choices.push_back(SMO_TB_TP_PRBS[i]);
    if (choices.size() == 0) return 0;
    return choices[rng().range(0, choices.size() - 1)];
  endfunction

  function int m2_of(int prbs);
    return SMO_TB_TP_M2[smo_tb_tp_index(prbs)];
  endfunction

  function int layers_of(smo_tb_job job, int g);
    int total = 0;
    for (int i = 0; i < job.groups[g].n_ue; i++) total += job.ues[job.groups[g].ue[i]].n_layers;
    return total;
  endfunction

  // UE indices permuted, so that TP UEs and CP-OFDM UEs come in any order in the UE table, and the UEs of each
  // group listed in any order
  function void shuffle_ues(smo_tb_job job);
    int order[$];
    int place[$];
    smo_tb_ue moved[$];
    foreach (job.ues[u]) order.push_back(u);
    order.shuffle();
    place = order;
    foreach (order[k]) place[order[k]] = k;
    foreach (order[k]) moved.push_back(job.ues[order[k]]);
    job.ues = moved;
    foreach (job.groups[g]) begin
      int listed[$];
      for (int i = 0; i < job.groups[g].n_ue; i++) listed.push_back(place[job.groups[g].ue[i]]);
      listed.shuffle();
      foreach (listed[i]) job.groups[g].ue[i] = listed[i];
    end
  endfunction

  function smo_tb_job stress_tp_job();
    int tp_count = rng().range(1, tp_ues_max);
    int qm_codes[5] = '{1, 2, 4, 6, 8};
    int run_first[$];
    int run_size[$];
    int run_group_first[$];
    int run_group_count[$];
    int cursor = rng().range(0, 8);
    bit [15:0] mask = '0;
    int symbols = rng().range(1, symbols_max);
    smo_tb_job job;
    int amp = rng().range(1, 4);
    int noise_top = 32'd1 << rng().range(4, 16);
    while (smo_tb_popcount(64'(mask[13:0])) < symbols) mask[rng().range(0, 13)] = 1'b1;
    job = builder().simple_job(0, 1, 1, 2, mask);
    job.ues.delete();
    job.groups.delete();
    job.set_tp_job();
    for (int p = 0; p < 32; p++) begin
      job.chan_shift[p] = amp + rng().range(0, 1);
      job.iq_shift[p] = amp + rng().range(0, 1);
      job.noise[p] = 32'(rng().range(1, noise_top));
    end

    // TP UEs, each on a run of its own or stacked on an earlier run
    for (int t = 0; t < tp_count; t++) begin
      smo_tb_ue ue = new();
      int u = job.ues.size();
      int run = -1;
      int size = 0;
      ue.n_layers = 1;
      ue.tp = 1'b1;
      ue.qm = '{qm_codes[rng().range(0, 4)], 0, 0, 0, 0, 0, 0, 0};
      job.ues.push_back(ue);
      if (run_first.size() == 0 || !rng().chance(stack_pct)) size = draw_size(SMO_MAX_PRB - cursor);
      if (size == 0) begin
        int open[$];
        foreach (run_first[r]) if (layers_of(job, run_group_first[r]) < 8) open.push_back(r);
        if (open.size() == 0) begin
          // Nowhere to go: drop the UE
          void'(job.ues.pop_back());
          continue;
        end
        run = open[rng().range(0, open.size() - 1)];
        for (int g = run_group_first[run]; g < run_group_first[run] + run_group_count[run]; g++) begin
          job.groups[g].ue[job.groups[g].n_ue] = u;
          job.groups[g].n_ue++;
        end
        continue;
      end

      // A new run cut into up to four consecutive groups
      run_first.push_back(cursor);
      run_size.push_back(size);
      run_group_first.push_back(job.groups.size());
      begin
        int groups = rng().range(1, size < 4 ? size : 4);
        int start = cursor;
        int left = size;
        run_group_count.push_back(groups);
        for (int g = 0; g < groups; g++) begin
          int count = (g == groups - 1) ? left : rng().range(1, left - (groups - 1 - g));
          add_group(job, start, count, {u});
          start += count;
          left -= count;
        end
      end
      cursor += size + rng().range(0, 6);
    end

    // CP-OFDM UEs over some of the groups, and at times a group of their own above the runs
    for (int k = rng().range(0, ofdm_ues_max); k > 0; k--) begin
      int layers = rng().range(1, 3);
      int qm[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
      int list[$];
      for (int v = 0; v < layers; v++) qm[v] = 2 * rng().range(1, 4);
      foreach (job.groups[g]) if (layers_of(job, g) + layers <= 8 && rng().chance(50)) list.push_back(g);
      if (list.size() == 0 && job.prb_end() + 6 <= SMO_MAX_PRB) begin
        int none[$];
        int u = add_ue(job, layers, qm, none);
        add_group(job, job.prb_end() + rng().range(0, 2), rng().range(1, 4), {u});
        continue;
      end
      if (list.size() != 0) void'(add_ue(job, layers, qm, list));
    end
    shuffle_ues(job);

    if (rng().chance(ssor_pct)) random_ssor(job);
    if (rng().chance(30)) begin
      foreach (job.ues[u]) if (job.ues[u].tp) job.ues[u].reserved = 8'(rng().range(0, 255)) & 8'hFE;
      job.scratch_reserved = rng().next32();
      job.symbol_mask[15:14] = 2'(rng().range(0, 3));
      job.mode[7] = 1'b1;
    end
    job.llr_scale = 16'(rng().range(64, 2048));
    return tp_placed(job, 64 * rng().range(0, 4));
  endfunction

  function smo_tb_job other_job();
    int pick = rng().range(0, 99);
    smo_tb_job job;
    if (pick < 25) return no_tp_ue_job();
    if (pick < 50) begin
      if (precode_helper == null) begin
        precode_helper = new();
        precode_helper.env = env;
      end
      return precode_helper.random_precode_job(4, 4, 24, 3);
    end
    job = random_job(4, 4, 24, 3);
    if (rng().chance(50)) random_ssor(job);
    return job;
  endfunction

  // Stall windows on the phase-2 traffic of each TP UE, opened after a random number of its bursts
  function longint unsigned add_windows(smo_tb_job job);
    longint unsigned total = 0;
    foreach (job.ues[u]) begin
      longint unsigned area;
      longint unsigned half;
      int samples;
      if (!job.is_tp_ue(u)) continue;
      area = job.base(job.scratch_base) + job.scratch_offset(u);
      half = job.scratch_area_bytes(u) / 2;
      samples = 12 * job.ues[u].prb_total * job.data_symbols();
      if (rng().chance(llr_stall_pct)) begin
        smo_tb_stall stall = new(rng().chance(50) ? SMO_TB_HOLD_W : SMO_TB_HOLD_AW | SMO_TB_HOLD_W |
                                     SMO_TB_HOLD_B, rng().range(50, stall_max));
        stall.open_on_write(job.base(job.ues[u].llr_base), job.base(job.ues[u].llr_base) + job.llr_length(u));
        stall.skip_bursts = rng().range(0, samples / 16);
        windows.push_back(stall);
        env.mem.stalls.push_back(stall);
        total += stall.cycles;
      end
      if (rng().chance(read_stall_pct)) begin
        smo_tb_stall stall = new(SMO_TB_HOLD_R, rng().range(20, stall_max / 2));
        stall.open_on_read(area + (m2_of(job.ues[u].prb_total) > 1 ? half : 0), area + 2 * half);
        stall.skip_bursts = rng().range(0, int'(half / 64) / 8);
        windows.push_back(stall);
        env.mem.stalls.push_back(stall);
        total += stall.cycles;
      end
      if (m2_of(job.ues[u].prb_total) > 1 && rng().chance(ack_stall_pct)) begin
        smo_tb_stall stall = new(SMO_TB_HOLD_B, rng().range(50, stall_max));
        stall.open_on_write(area + half, area + 2 * half);
        stall.skip_bursts = rng().range(0, int'(half / 64) / 4);
        windows.push_back(stall);
        env.mem.stalls.push_back(stall);
        total += stall.cycles;
      end
    end
    return total;
  endfunction

  // The job's bound in cycles. It is no figure of the specification, which bounds only the full-carrier TP job
  // (240,000 cycles at 240 to 720 cycles of latency). We take that job's rate per PRB and data symbol, and the
  // full-slot job's rate for the layers beside it, four times over, and add a round trip of the memory for
  // every step the job must wait on, the beats at the ready rates of the port and the stall windows it opened.
  function longint unsigned job_bound(smo_tb_job job, longint unsigned stalls);
    longint unsigned trip = 64'(env.cfg.rd_latency_max) + 64'(env.cfg.wr_latency_max);
    longint unsigned work = 0;
    longint unsigned read_beats = 0;
    longint unsigned write_beats = 0;
    longint unsigned write_bursts = 0;
    int symbols = job.data_symbols();
    int ready = 100;
    int steps = 12;
    if (env.cfg.rd_latency_alt_pct != 0 && env.cfg.rd_latency_alt_max > env.cfg.rd_latency_max)
      trip += 64'(env.cfg.rd_latency_alt_max - env.cfg.rd_latency_max);
    if (env.cfg.wr_latency_alt_pct != 0 && env.cfg.wr_latency_alt_max > env.cfg.wr_latency_max)
      trip += 64'(env.cfg.wr_latency_alt_max - env.cfg.wr_latency_max);
    if (env.cfg.arready_pct < ready) ready = env.cfg.arready_pct;
    if (env.cfg.rvalid_pct < ready) ready = env.cfg.rvalid_pct;
    if (env.cfg.bvalid_pct < ready) ready = env.cfg.bvalid_pct;

    // Phase 1 and the CP-OFDM layers
    foreach (job.groups[g]) begin
      int layers = job.group_layers(g);
      longint unsigned per_prb = (job.is_ssor() ? 2400 : 1200) + 64'(symbols) * 300;
      work += 64'(job.groups[g].prb_count) * per_prb;
      read_beats += 64'(job.groups[g].prb_count) * (2 * 64'(layers) + 64'(symbols) * SMO_IQ_TILE_BEATS);
      write_beats += 64'(job.groups[g].prb_count) * 64'(symbols) * (64'(layers) * 2 + 3);
      write_bursts += 64'(job.groups[g].prb_count) * 64'(symbols) * (64'(layers) * 2 + 3);
    end

    // Phase 2: both passes of every data symbol, each a memory round trip behind the one before
    foreach (job.ues[u]) begin
      int prbs = job.ues[u].prb_total;
      longint unsigned half;
      if (!job.is_tp_ue(u)) continue;
      half = job.scratch_area_bytes(u) / 2;
      work += 64'(symbols) * (2 * trip + 320 * 64'(prbs) + 2000);
      read_beats += 2 * half / 64;
      write_beats += half / 64 + 64'(prbs) * 64'(symbols) * 4;
      write_bursts += half / 64 + 64'(prbs) * 64'(symbols) * 3;
      steps += 2;
    end
    if (job.is_precode()) work += 64'(job.prb_count_total()) * 14 * 400;
    return 64'(steps) * trip + work * 100 / 64'(ready) + read_beats * 100 / 64'(ready) +
        write_beats * 100 / 64'(env.cfg.wready_pct) + write_bursts * 100 / 64'(env.cfg.awready_pct) + stalls +
        20_000;
  endfunction

  virtual task run();
    int sent = 0;
    if (small_rings) begin
      env.desc_log2 = 2;
      env.cpl_log2  = rng().range(1, 2);
    end
    if (batch_max > (1 << env.desc_log2)) batch_max = 1 << env.desc_log2;
    env.init_block();
    check_size_table();
    while (sent < jobs) begin
      int batch = rng().range(1, batch_max);
      int first = queued.size();
      if (batch > jobs - sent) batch = jobs - sent;
      for (int k = 0; k < batch; k++) begin
        smo_tb_sb_job sb_job;
        smo_tb_job job;
        longint unsigned stalls = 0;
        if (rng().chance(other_pct)) job = other_job();
        else begin
          job = stress_tp_job();
          stalls = add_windows(job);
        end
        env.queue_job(job, -1, -1, sb_job);
        queued.push_back(sb_job);
        bound.push_back(job_bound(job, stalls));
        describe(job, sent + k);
      end
      env.doorbell();
      for (int k = first; k < queued.size(); k++) rung.push_back(smo_tb_cycle);
      sent += batch;
      if (rng().chance(gap_pct)) env.regs.wait_cycles(rng().range(0, 4000));
    end
    // A job that hangs fails here with its count rather than at the watchdog
    begin
      longint unsigned total = 0;
      foreach (bound[i]) total += bound[i];
      env.wait_completed(jobs, total);
    end
    check_bounds();
    check_windows();
  endtask

  function void describe(smo_tb_job job, int index);
    string text = "";
    foreach (job.ues[u])
    if (job.is_tp_ue(u)) text = {text, $sformatf(" %0d", job.ues[u].prb_total)};
    smo_tb_note($sformatf(
                "stress job %0d: type %0d%s, %0d groups, %0d UEs, %0d data symbols%s%s",
                index,
                int'(job.mode[1:0]),
                job.is_ssor() ? " SSOR" : "",
                job.groups.size(),
                job.ues.size(),
                job.data_symbols(),
                text != "" ? ", TP UEs of" : "",
                text
                ));
  endfunction

  // Jobs complete in ring order, so each gets its bound from its doorbell or the completion before it
  function void check_bounds();
    real worst = 0.0;
    int worst_job = -1;
    foreach (queued[i]) begin
      longint unsigned start = rung[i];
      longint unsigned took;
      real share;
      if (!queued[i].entry_seen) continue;
      if (i > 0 && queued[i-1].entry_seen && queued[i-1].entry_cycle > start) start = queued[i-1].entry_cycle;
      took = queued[i].entry_cycle - start;
      share = real'(took) / real'(bound[i]);
      if (share > worst) begin
        worst = share;
        worst_job = i;
      end
      if (took > bound[i])
        smo_tb_fail($sformatf(
                    "job %0d took %0d cycles to its completion entry, bound %0d", i, took, bound[i]));
    end
    smo_tb_note($sformatf("bounds: the slowest job, %0d, took %.1f%% of its bound", worst_job, 100.0 * worst));
  endfunction

  // A window that never held a transfer tested nothing; all of them together must have held some
  function void check_windows();
    int opened = 0;
    int held = 0;
    foreach (windows[i]) begin
      longint unsigned waited = 0;
      if (!windows[i].armed) continue;
      opened++;
      for (int c = 0; c < 5; c++) waited += windows[i].waited[c];
      if (waited != 0) held++;
    end
    smo_tb_note($sformatf("stall windows: %0d drawn, %0d opened, %0d held a transfer", windows.size(), opened, held));
    if (windows.size() != 0 && held == 0) smo_tb_fail("no stall window held a transfer");
  endfunction
endclass

function automatic smo_tb_test smo_tb_make_tp_stress_test(string name);
  smo_tb_test_tp_stress stress;
  if (name != "tp_stress") return null;
  stress = new();
  return stress;
endfunction
