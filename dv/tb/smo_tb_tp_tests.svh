// Top-level tests of transform-precoded detection jobs

// Base class: TP jobs, CP-OFDM UEs beside them, erased PRBs and the checks on memory after a job
class smo_tb_test_tp extends smo_tb_test;

  // The model runs job type 2 only from release 1.1 on
  virtual function void configure(smo_tb_cfg cfg);
    smo_model_set_release(1, 1);
    cfg.watchdog_cycles = 200_000;
  endfunction

  function smo_tb_job_builder builder();
    return env.builder;
  endfunction

  // One TP UE of one layer over prbs PRBs from first_prb, cut into `groups` consecutive groups
  function smo_tb_job tp_job(int first_prb, int prbs, int qm, bit [15:0] symbol_mask, int groups = 1);
    smo_tb_job job = builder().simple_job(first_prb, prbs, 1, 2, symbol_mask);
    smo_tb_ue ue = job.ues[0];
    int start = first_prb;
    int left = prbs;
    job.set_tp_job();
    ue.tp = 1'b1;
    ue.qm = '{qm, 0, 0, 0, 0, 0, 0, 0};
    if (groups > prbs) groups = prbs;
    job.groups.delete();
    for (int g = 0; g < groups; g++) begin
      smo_tb_group group = new();
      int count = (g == groups - 1) ? left : rng().range(1, left - (groups - 1 - g));
      group.first_prb = start;
      group.prb_count = count;
      group.n_ue = 1;
      group.ue = '{0, 0, 0, 0, 0, 0, 0, 0};
      job.groups.push_back(group);
      start += count;
      left -= count;
    end
    return job;
  endfunction

  // A CP-OFDM UE added to the given groups
  function int add_ue(smo_tb_job job, int layers, int qm[8], int group_list[$], bit tp = 0);
    smo_tb_ue ue = new();
    int u = job.ues.size();
    ue.n_layers = layers;
    ue.qm = qm;
    ue.tp = tp;
    job.ues.push_back(ue);
    foreach (group_list[i]) begin
      smo_tb_group group = job.groups[group_list[i]];
      group.ue[group.n_ue] = u;
      group.n_ue++;
    end
    return u;
  endfunction

  function void add_group(smo_tb_job job, int first_prb, int prb_count, int ue_list[$]);
    smo_tb_group group = new();
    group.first_prb = first_prb;
    group.prb_count = prb_count;
    group.n_ue = ue_list.size();
    group.ue = '{0, 0, 0, 0, 0, 0, 0, 0};
    foreach (ue_list[i]) group.ue[i] = ue_list[i];
    job.groups.push_back(group);
  endfunction

  function smo_tb_job tp_placed(smo_tb_job job, int scratch_spare = 0);
    builder().finalize(job);
    if (scratch_spare != 0) builder().place_scratch(job, scratch_spare);
    builder().write(job);
    return job;
  endfunction

  // Channel column `to` of a PRB made equal to column `from`, so that both layers are erased there
  function void copy_column(smo_tb_job job, int prb, int from, int to);
    longint unsigned prb_base = job.base(job.chan_base) + 64'(prb) * SMO_CHAN_PRB_BYTES;
    for (int b = 0; b < SMO_CHAN_COL_BYTES; b++)
    smo_mem_wr8(prb_base + 64'(to) * SMO_CHAN_COL_BYTES + b,
                smo_mem_rd8(prb_base + 64'(from) * SMO_CHAN_COL_BYTES + b));
  endfunction

  // Erased flags of one layer over the job's work order, as the model gives them
  function int model_erased_count(smo_tb_sb_job sb_job, int layer, output int prbs);
    int count = 0;
    int sinr_bits;
    int erased;
    prbs = 0;
    while (smo_model_stat(sb_job.handle, prbs, layer, sinr_bits, erased) != 0) begin
      count += erased;
      prbs++;
    end
    return count;
  endfunction

  function bit llrs_all_zero(smo_tb_job job, int u);
    longint unsigned base = job.base(job.ues[u].llr_base);
    for (longint unsigned i = 0; i < job.llr_length(u); i++) if (smo_mem_rd8(base + i) != 0) return 0;
    return 1;
  endfunction

  function int record_index(smo_tb_job job, int u);
    int index = 0;
    for (int i = 0; i < u; i++) index += job.ues[i].n_layers;
    return index;
  endfunction

  function void expect_entry(int index, int status, string what);
    if (env.sb.finished.size() <= index) begin
      smo_tb_fail($sformatf("%s: job %0d never completed", what, index));
      return;
    end
    if (int'(env.sb.finished[index].entry[7:0]) != status)
      smo_tb_fail($sformatf(
                  "%s: job %0d completed %s, expected %s",
                  what,
                  index,
                  smo_tb_status_name(
                      int'(env.sb.finished[index].entry[7:0])
                  ),
                  smo_tb_status_name(
                      status
                  )
                  ));
  endfunction

  // The size table of the testbench against the model's bytes per symbol
  function void check_size_table();
    for (int i = 0; i < SMO_TB_TP_SIZES; i++)
    if (longint'(smo_tb_tp_symbol_bytes(SMO_TB_TP_PRBS[i])) != smo_tp_symbol_bytes(SMO_TB_TP_PRBS[i]))
      smo_tb_fail($sformatf(
                  "%0d PRBs: H is %0d bytes by the specification's table, %0d in the model",
                  SMO_TB_TP_PRBS[i],
                  smo_tb_tp_symbol_bytes(
                      SMO_TB_TP_PRBS[i]
                  ),
                  smo_tp_symbol_bytes(
                      SMO_TB_TP_PRBS[i]
                  )
                  ));
  endfunction

  function int random_tp_size(int max_prbs);
    int index;
    do index = rng().range(0, SMO_TB_TP_SIZES - 1); while (SMO_TB_TP_PRBS[index] > max_prbs);
    return SMO_TB_TP_PRBS[index];
  endfunction
endclass

// One TP UE of a given size and modulation, bit exact with the model
class smo_tb_test_tp_size extends smo_tb_test_tp;
  int prbs = 12;
  int qm = 2;
  int groups = 1;
  int symbols = 2;
  bit ssor;

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    void'($value$plusargs("prbs=%d", prbs));
    void'($value$plusargs("qm=%d", qm));
    void'($value$plusargs("groups=%d", groups));
    void'($value$plusargs("symbols=%d", symbols));
    ssor = $test$plusargs("ssor");
    cfg.watchdog_cycles = 150_000 + 1_200 * prbs * symbols;
  endfunction

  virtual task run();
    bit [15:0] mask = '0;
    int first = rng().range(0, SMO_MAX_PRB - prbs);
    smo_tb_job job;
    check_size_table();
    while (smo_tb_popcount(64'(mask[13:0])) < symbols) mask[rng().range(0, 13)] = 1'b1;
    job = tp_job(first, prbs, qm, mask, groups);
    if (ssor) job.set_ssor(2, 128);
    job.llr_scale = 16'(rng().range(64, 1024));
    void'(tp_placed(job));
    smo_tb_note($sformatf(
                "TP UE of %0d PRBs from PRB %0d, Qm %0d, %0d groups, %0d data symbols, %s mode",
                prbs,
                first,
                qm,
                job.groups.size(),
                symbols,
                ssor ? "SSOR" : "exact"
                ));
    env.init_block();
    env.submit(job, 0);
    env.wait_completed(1);
  endtask
endclass

// A TP UE sharing its PRBs with CP-OFDM UEs of other modulations, or two TP UEs in one job
class smo_tb_test_tp_shared extends smo_tb_test_tp;
  string shape = "shared";

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    void'($value$plusargs("shape=%s", shape));
    cfg.watchdog_cycles = 400_000;
  endfunction

  virtual task run();
    smo_tb_job job;
    int none[$];
    case (shape)
      // TP 16-QAM over 30 PRBs in two groups, a 3-layer UE in both and a 1-layer UE in the second
      "shared": begin
        job = tp_job(40, 30, 4, 16'h0C06, 2);
        void'(add_ue(job, 3, '{2, 6, 8, 0, 0, 0, 0, 0}, {0, 1}));
        void'(add_ue(job, 1, '{2, 0, 0, 0, 0, 0, 0, 0}, {1}));
      end

      // Two TP UEs: QPSK over 25 PRBs and pi/2-BPSK over 16, sharing the first group with a 2-layer UE
      "two_ues": begin
        job = tp_job(10, 16, 2, 16'h0810, 1);
        void'(add_ue(job, 1, '{1, 0, 0, 0, 0, 0, 0, 0}, {0}, 1));
        void'(add_ue(job, 2, '{8, 4, 0, 0, 0, 0, 0, 0}, {0}));
        add_group(job, 26, 9, {0});
      end

      // Finding 28: the TP UE on the lowest PRBs, CP-OFDM groups above it
      "low_prbs": begin
        job = tp_job(0, 24, 6, 16'h2201, 2);
        void'(add_ue(job, 4, '{2, 4, 6, 8, 0, 0, 0, 0}, none));
        void'(add_ue(job, 2, '{8, 8, 0, 0, 0, 0, 0, 0}, none));
        add_group(job, 24, 5, {1});
        add_group(job, 31, 7, {1, 2});
        add_group(job, 60, 3, {2});
      end
      default: smo_tb_fail($sformatf("no TP shape %s", shape));
    endcase
    if ($test$plusargs("ssor")) job.set_ssor(2, 160);
    void'(tp_placed(job));
    env.init_block();
    env.submit(job, 0);
    env.wait_completed(1);
  endtask
endclass

// Back-to-back TP jobs on rings of four descriptors and two completion entries, wrapped several times
class smo_tb_test_tp_ring_wrap extends smo_tb_test_tp;
  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    cfg.watchdog_cycles = 600_000;
  endfunction

  virtual task run();
    int jobs = 9;
    env.desc_log2 = 2;
    env.cpl_log2  = 1;
    env.init_block();
    for (int i = 0; i < jobs; i++) begin
      smo_tb_sb_job sb_job;
      int prbs = random_tp_size(16);
      smo_tb_job job = tp_job(rng().range(0, SMO_MAX_PRB - prbs), prbs, 2 * rng().range(0, 4), 16'h0003,
                              rng().range(1, 2));
      if (job.ues[0].qm[0] == 0) job.ues[0].qm[0] = 1;
      if (rng().chance(40)) void'(add_ue(job, rng().range(1, 3), '{4, 2, 8, 0, 0, 0, 0, 0}, {0}));
      if (rng().chance(30)) random_ssor(job);
      void'(tp_placed(job));
      env.queue_job(job, 0, -1, sb_job);
      env.doorbell();
    end
    env.wait_completed(jobs);
  endtask
endclass

// A TP job beside a job of another kind: precoding (precoder build), or an SSOR detection job in the other slot
class smo_tb_test_tp_beside extends smo_tb_test_tp;
  string other = "ssor";

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    void'($value$plusargs("other=%s", other));
    cfg.watchdog_cycles = 500_000;
  endfunction

  // Alpha of a 10 dB UE SNR for channel parts of rms 2^13, as the precoding tests form it
  function bit [31:0] precode_alpha();
    real part = 8192.0;
    return smo_tb_binary32(2.0 * part * part / 3.0 * 0.1);
  endfunction

  function smo_tb_job other_job();
    smo_tb_job job;
    if (other == "precode") begin
      job = builder().simple_job(rng().range(0, 200), rng().range(2, 6), rng().range(1, 8), 2, 16'h0012);
      job.set_precode(precode_alpha(), 2, 0);
      builder().finalize(job);
      builder().write(job);
      return job;
    end
    job = random_job(3, 3, 8, 2);
    random_ssor(job);
    return job;
  endfunction

  virtual task run();
    smo_tb_sb_job sb_job;
    smo_tb_job job;
    env.init_block();
    for (int pair = 0; pair < 3; pair++) begin
      job = tp_job(rng().range(0, 200), random_tp_size(60), 2 * rng().range(1, 4), 16'h0101, 2);
      if (pair == 2) job.set_ssor(3, 192);
      void'(tp_placed(job));
      if (pair == 1) begin
        env.queue_job(other_job(), 0, -1, sb_job);
        env.queue_job(job, 0, -1, sb_job);
      end else begin
        env.queue_job(job, 0, -1, sb_job);
        env.queue_job(other_job(), 0, -1, sb_job);
      end
      env.doorbell();
    end
    env.wait_completed(6);
  endtask
endclass

// Random TP jobs of every modulation beside CP-OFDM UEs, type 2 jobs without a TP UE and type 0 jobs, under
// backpressure
class smo_tb_test_tp_random extends smo_tb_test_tp;
  int jobs = 8;
  int backpressure = 70;
  int max_prbs = 32;
  int tp_percent = 50;

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("backpressure=%d", backpressure));
    cfg.backpressure(backpressure);
    void'($value$plusargs("awready=%d", cfg.awready_pct));
    void'($value$plusargs("wready=%d", cfg.wready_pct));
    void'($value$plusargs("max_prbs=%d", max_prbs));
    void'($value$plusargs("tp_percent=%d", tp_percent));
    cfg.watchdog_cycles = 100_000 + 60_000 * jobs;
  endfunction

  // A type 2 job whose UEs all lack the TP flag, which must run as the same job of type 0
  function smo_tb_job no_tp_ue_job();
    smo_tb_job_shape s = shape();
    smo_tb_job job = builder().random_job(s);
    job.set_tp_job();
    foreach (job.ues[u]) job.ues[u].reserved[0] = 1'b0;
    builder().finalize(job, s.junk_fields);
    job.scratch_base = rng().next64();
    job.scratch_size = rng().next32();
    job.scratch_reserved = rng().next32();
    builder().write(job);
    return job;
  endfunction

  function smo_tb_job random_tp_job();
    int prbs = random_tp_size(max_prbs);
    int room = SMO_MAX_PRB - prbs;
    int qm_codes[5] = '{1, 2, 4, 6, 8};
    bit [15:0] mask = '0;
    int groups;
    int layers = 1;
    smo_tb_job job;
    while (smo_tb_popcount(64'(mask[13:0])) < rng().range(1, 3)) mask[rng().range(0, 13)] = 1'b1;
    groups = rng().range(1, (prbs < 3) ? prbs : 3);
    job = tp_job(rng().range(0, room > 10 ? room - 10 : 0), prbs, qm_codes[rng().range(0, 4)], mask, groups);
    for (int k = rng().range(0, 2); k > 0; k--) begin
      int list[$];
      int ue_layers = rng().range(1, 3);
      int qm[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
      for (int v = 0; v < ue_layers; v++) qm[v] = 2 * rng().range(1, 4);
      for (int g = 0; g < job.groups.size(); g++) if (rng().chance(60)) list.push_back(g);
      if (list.size() == 0) list.push_back(0);
      layers += ue_layers;
      void'(add_ue(job, ue_layers, qm, list));
    end
    // The extra group needs up to eight PRBs above the TP run
    if (job.ues.size() > 1 && job.prb_end() + 8 <= SMO_MAX_PRB && rng().chance(50))
      add_group(job, job.prb_end() + rng().range(0, 5), rng().range(1, 4), {1});
    if (rng().chance(30)) random_ssor(job);
    if (rng().chance(50)) begin
      job.ues[0].reserved = 8'(rng().range(0, 255)) & 8'hFE;
      job.scratch_reserved = rng().next32();
      job.symbol_mask[15:14] = 2'(rng().range(0, 3));
      job.mode[7] = 1'b1;
    end
    job.llr_scale = 16'(rng().range(64, 2048));
    return tp_placed(job, 64 * rng().range(0, 4));
  endfunction

  virtual task run();
    env.init_block();
    for (int i = 0; i < jobs; i++) begin
      int pick = rng().range(0, 99);
      smo_tb_job job;
      if (pick < tp_percent) job = random_tp_job();
      else if (pick < tp_percent + 15) job = no_tp_ue_job();
      else begin
        job = random_job();
        if (rng().chance(40)) random_ssor(job);
      end
      env.submit(job, 0);
      if (rng().chance(30)) env.regs.wait_cycles(rng().range(0, 3000));
    end
    env.wait_completed(jobs);
  endtask
endclass

// BUILD of release 1.1, then one small TP job
class smo_tb_test_tp_build extends smo_tb_test_tp;
  virtual task run();
    smo_tb_job job = tp_job(7, 2, 2, 16'h0010, 1);
    env.regs.expect_reg(SMO_REG_BUILD, 32'h0001_0100 | 32'(env.precoder_build));
    void'(tp_placed(job));
    env.init_block();
    env.submit(job, 0);
    env.wait_completed(1);
  endtask
endclass

// Finding 29: erased PRBs in a TP UE's run, or every PRB of it erased
class smo_tb_test_tp_erased extends smo_tb_test_tp;
  bit all_prbs;

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    all_prbs = $test$plusargs("all");
    cfg.watchdog_cycles = 300_000;
  endfunction

  virtual task run();
    smo_tb_job job = tp_job(50, 20, 4, 16'h0410, 2);
    smo_tb_job clean;
    smo_tb_sb_job sb_job;
    int erased_prbs[$];
    int erased;
    int prbs;
    void'(add_ue(job, 1, '{2, 0, 0, 0, 0, 0, 0, 0}, {0, 1}));
    if ($test$plusargs("ssor")) job.set_ssor(2, 128);
    for (int p = 0; p < 32; p++) begin
      job.noise[p] = 1;
      job.chan_shift[p] = 0;
    end
    void'(tp_placed(job));

    // Copying the TP layer's column into the other UE's erases both layers in that PRB
    for (int prb = 50; prb < 70; prb++)
    if (all_prbs || prb % 5 == 2) begin
      copy_column(job, prb, 0, 1);
      erased_prbs.push_back(prb);
    end
    clean = tp_job(100, 10, 2, 16'h0410, 1);
    void'(tp_placed(clean));
    env.init_block();
    env.queue_job(job, 0, -1, sb_job);
    erased = model_erased_count(sb_job, 0, prbs);
    smo_tb_note($sformatf("model: TP layer erased in %0d of %0d PRBs", erased, prbs));
    if (all_prbs ? erased != prbs : (erased == 0 || erased == prbs))
      smo_tb_fail($sformatf("the stimulus meant %0d erased PRBs, the model erases %0d", erased_prbs.size(), erased));
    env.submit(clean, 0);
    env.wait_completed(2);
    expect_entry(0, 0, "job with erased PRBs");
    if (all_prbs) begin
      int record = record_index(job, 0);
      if (!llrs_all_zero(job, 0)) smo_tb_fail("TP UE with every PRB erased: an LLR is not zero");
      if (smo_tb_rd_mem(job.base(job.report_base) + 16 * record, 8) != 0 ||
          smo_tb_rd_mem(job.base(job.report_base) + 16 * record + 8, 8) != 0)
        smo_tb_fail("TP UE with every PRB erased: its record is not all zero");
    end
  endtask
endclass

// Finding 30: a release 1.0 job with every reserved and ignored byte set runs as in 1.0, in either model release
class smo_tb_test_tp_reserved extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 200_000;
  endfunction

  function smo_tb_job reserved_job(bit ssor);
    smo_tb_job job = env.builder.simple_job(30, 6, 3, 4, 16'hC000 | 16'h0104);
    smo_tb_ue first = job.ues[0];
    smo_tb_ue second = new();
    smo_tb_group both = job.groups[0];
    smo_tb_group group = new();
    second.n_layers = 2;
    second.qm = '{8, 2, 15, 15, 15, 15, 15, 15};
    second.reserved = 8'hFF;
    first.qm = '{2, 6, 8, 15, 15, 15, 15, 15};
    first.reserved = 8'hFF;
    job.ues.push_back(second);
    both.ue = '{0, 1, 255, 255, 255, 255, 255, 255};
    both.n_ue = 2;
    both.reserved = '{8'hFF, 8'hFF, 8'hFF};
    group.first_prb = 40;
    group.prb_count = 3;
    group.n_ue = 1;
    group.ue = '{1, 255, 255, 255, 255, 255, 255, 255};
    group.reserved = '{8'hFF, 8'hFF, 8'hFF};
    job.groups.push_back(group);
    job.mode = 8'h88;
    if (ssor) job.set_ssor(2, 160);
    env.builder.finalize(job, 1);
    job.iq_stride |= 32'h3F;
    job.iq_base |= 64'hFFFF_0000_0000_003F;
    job.chan_base |= 64'hFFFF_0000_0000_003F;
    job.noise_base |= 64'hFFFF_0000_0000_003F;
    job.group_base |= 64'hFFFF_0000_0000_003F;
    job.ue_base |= 64'hFFFF_0000_0000_003F;
    job.report_base |= 64'hFFFF_0000_0000_003F;
    foreach (job.ues[u]) job.ues[u].llr_base |= 64'hFFFF_0000_0000_0000;
    env.builder.write(job);

    // Where a TP job would have its scratch entry
    for (int b = 0; b < 16; b++) smo_mem_wr8(job.base(job.ue_base) + 16 * job.ues.size() + b, 8'hFF);
    return job;
  endfunction

  virtual task run();
    smo_tb_job exact = reserved_job(0);
    smo_tb_job ssor = reserved_job(1);
    env.init_block();
    env.submit(exact, 0);
    env.submit(ssor, 0);
    env.wait_completed(2);
  endtask
endclass

// Finding 30: a TP job breaking one of the rules 21 to 25, then a clean TP job
class smo_tb_test_tp_rule extends smo_tb_test_tp;
  int rule = 21;

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    void'($value$plusargs("rule=%d", rule));
    cfg.watchdog_cycles = 100_000;
  endfunction

  virtual task run();
    smo_tb_job job = tp_job(20, 12, 2, 16'h0101, 2);
    smo_tb_job good = tp_job(80, 9, 4, 16'h0101, 1);
    int spare = 0;
    void'(add_ue(job, 2, '{4, 6, 0, 0, 0, 0, 0, 0}, {1}));
    case (rule)
      21: set_ue(job.ues[0], 2, '{2, 2, 0, 0, 0, 0, 0, 0});
      22: job.ues[1].qm[0] = 1;
      23: begin
        job.groups[0].prb_count = 3;
        job.groups[1].first_prb = 23;
        job.groups[1].prb_count = 4;
      end
      24: spare = -64;
      25: job.groups[1].first_prb += 1;
      default: smo_tb_fail($sformatf("no TP rule %0d", rule));
    endcase
    void'(tp_placed(job, spare));
    void'(tp_placed(good));
    env.init_block();
    env.submit(job, 1, rule);
    env.submit(good, 0);
    env.wait_completed(2);
    if (env.sb.finished.size() >= 1) begin
      smo_tb_sb_job rejected = env.sb.finished[0];
      if (rejected.reads[SMO_TB_REGION_NOISE] + rejected.reads[SMO_TB_REGION_CHAN] +
          rejected.reads[SMO_TB_REGION_IQ] + rejected.reads[SMO_TB_REGION_SCRATCH] != 0)
        smo_tb_fail("rejected TP job read data");
    end
  endtask
endclass

// Finding 31: read errors in phase 1 before and after the TP UE's last PRB, on a scratch read, a write error on a
// scratch write, and a reset in phase 2; each followed by a job that must pass
class smo_tb_test_tp_error extends smo_tb_test_tp;
  string where = "before";

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    void'($value$plusargs("where=%s", where));
    cfg.watchdog_cycles = 500_000;
  endfunction

  // IQ tile of a PRB in the first data symbol of the job
  function smo_tb_err_rule iq_rule(smo_tb_job job, int prb);
    int symbol = 0;
    longint unsigned tile;
    smo_tb_err_rule rule;
    while (!job.symbol_mask[symbol]) symbol++;
    tile = job.base(job.iq_base) + 64'(symbol) * (64'(job.iq_stride) & ~64'h3F) + 64'(prb) * SMO_IQ_TILE_BYTES;
    rule = new(tile, tile + SMO_IQ_TILE_BYTES, 0, 1);
    return rule;
  endfunction

  // Bursts in the scratch area of UE 0, or in its intermediate half only
  function smo_tb_err_rule scratch_rule(smo_tb_job job, int skip, bit intermediate = 0);
    longint unsigned area = job.base(job.scratch_base);
    longint unsigned half = job.scratch_area_bytes(0) / 2;
    smo_tb_err_rule rule = new(intermediate ? area + half : area, area + 2 * half, skip, 1);
    return rule;
  endfunction

  // The access of one random beat of UE 0's area, or of its intermediate half only. The block chooses how it
  // cuts its scratch bursts, so we name a beat and fail the burst that covers it rather than counting bursts.
  function smo_tb_err_rule scratch_beat_rule(smo_tb_job job, bit intermediate);
    longint unsigned area = job.base(job.scratch_base);
    longint unsigned half = job.scratch_area_bytes(0) / 2;
    longint unsigned beat = intermediate ? area + half + 64 * rng().range(0, int'(half / 64) - 1)
                                         : area + 64 * rng().range(0, int'(2 * half / 64) - 1);
    smo_tb_err_rule rule = new(beat, beat + 64, 0, 1);
    rule.span = 1;
    return rule;
  endfunction

  task wait_phase2(smo_tb_sb_job sb_job, int limit);
    for (int cycle = 0; cycle < limit; cycle++) begin
      if (sb_job.scratch_reads > 0) return;
      env.regs.wait_cycles(1);
    end
    smo_tb_fail($sformatf("the TP job read no scratch within %0d cycles, so the reset would miss phase 2", limit));
  endtask

  virtual task run();
    smo_tb_job job = tp_job(30, 16, 6, 16'h0202, 2);
    smo_tb_job after;
    smo_tb_sb_job sb_job;
    smo_tb_err_rule rule;
    int status = 3;
    void'(add_ue(job, 2, '{2, 8, 0, 0, 0, 0, 0, 0}, {1}));
    add_group(job, 50, 4, {1});
    // A second TP UE, pi/2-BPSK on a group of its own, so a failed job has two TP commands to pass on
    if ($test$plusargs("second_tp")) begin
      int none[$];
      int second = add_ue(job, 1, '{1, 0, 0, 0, 0, 0, 0, 0}, none, 1);
      add_group(job, 60, 8, {second});
    end
    void'(tp_placed(job));
    after = tp_job(100, 8, 2, 16'h0202, 2);
    void'(add_ue(after, 1, '{4, 0, 0, 0, 0, 0, 0, 0}, {0}));
    void'(tp_placed(after));
    case (where)
      "before": begin
        rule = iq_rule(job, 30 + rng().range(0, 14));
        env.mem.rd_rules.push_back(rule);
      end
      "after": begin
        rule = iq_rule(job, 50 + rng().range(0, 3));
        env.mem.rd_rules.push_back(rule);
      end
      "scratch_read": begin
        rule = scratch_beat_rule(job, 0);
        env.mem.rd_rules.push_back(rule);
      end
      "scratch_write": begin
        rule = scratch_rule(job, rng().range(0, 20));
        env.mem.wr_rules.push_back(rule);
        status = 4;
      end
      "scratch_read_pass2": begin
        rule = scratch_beat_rule(job, 1);
        env.mem.rd_rules.push_back(rule);
      end
      "scratch_write_pass1": begin
        rule = scratch_beat_rule(job, 1);
        env.mem.wr_rules.push_back(rule);
        status = 4;
      end
      "reset": status = -1;
      default: smo_tb_fail($sformatf("no TP error case %s", where));
    endcase
    env.init_block();
    env.queue_job(job, 0, -1, sb_job);
    env.doorbell();
    if (status < 0) begin
      wait_phase2(sb_job, 150_000);
      env.regs.wait_cycles(rng().range(0, 200));
      env.reset_block(rng().range(1, 20), 1);
      env.regs.expect_reg(SMO_REG_STATUS, 32'h1);
      env.regs.expect_reg(SMO_REG_DESC_HEAD, 32'h0);
      env.init_block();
      env.completed = 0;
      env.submit(after, 0);
      env.submit(random_job(), 0);
      env.wait_completed(2);
      expect_entry(0, 0, "TP job after the reset");
      return;
    end
    env.submit(after, 0);
    env.wait_completed(2);
    if (rule.hits != 1) smo_tb_fail($sformatf("the %s error was never injected", where));
    expect_entry(0, status, $sformatf("TP job with the %s error", where));
    expect_entry(1, 0, "TP job after it");
  endtask
endclass

// Finding 32: the full-carrier TP job (one 1-layer 256-QAM TP UE over 270 PRBs, 12 data symbols, exact mode)
class smo_tb_test_tp_full_carrier extends smo_tb_test_tp;
  // The specification's limit
  int unsigned cycle_limit = 240_000;

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    cfg.watchdog_cycles = 800_000;
  endfunction

  // Sample shifts and noise table
  virtual function void set_levels(smo_tb_job job);
    for (int p = 0; p < 32; p++) begin
      job.chan_shift[p] = 3;
      job.iq_shift[p] = 1;
      job.noise[p] = 32'(rng().range(200, 800));
    end
  endfunction

  virtual task run();
    smo_tb_job job = tp_job(0, 270, 8, SMO_TB_SLOT_SYMBOLS, 1);
    bit [31:0] array_cycles;
    bit [31:0] busy_cycles;
    longint unsigned doorbell_cycle;
    longint unsigned cycles;
    real array_share;
    set_levels(job);
    job.llr_scale = 16'h0200;
    void'(tp_placed(job));
    env.init_block();
    env.regs.wr(SMO_REG_PERF_CTRL, 32'h1);
    env.submit(job, 0);
    doorbell_cycle = smo_tb_cycle;
    env.wait_completed(1);
    cycles = env.irq_rise_cycle - doorbell_cycle;
    env.regs.rd(SMO_REG_PERF_ARRAY, array_cycles);
    env.regs.rd(SMO_REG_PERF_BUSY, busy_cycles);
    array_share = 100.0 * real'(array_cycles) / real'(cycles);
    $display("PERF tp_full_carrier doorbell_to_irq=%0d cycles (limit %0d) PERF_ARRAY=%0d PERF_BUSY=%0d array=%.1f%%",
             cycles, cycle_limit, array_cycles, busy_cycles, array_share);
    if (cycles > cycle_limit)
      smo_tb_fail($sformatf("full-carrier TP job took %0d cycles, limit %0d", cycles, cycle_limit));
  endtask
endclass

// The same job, held to its listed miss so that the miss cannot grow
class smo_tb_test_tp_full_carrier_listed extends smo_tb_test_tp_full_carrier;
  // The figure this miss is listed at
  localparam int unsigned LISTED_CYCLES = 252_415;

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    cycle_limit = LISTED_CYCLES;
  endfunction
endclass

// The listed job with every read burst returned whole and every port at 25 dB SNR
class smo_tb_test_tp_full_carrier_whole_bursts extends smo_tb_test_tp_full_carrier_listed;
  localparam real PORT_SNR_DB = 25.0;

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    cfg.interleave_pct = 0;
  endfunction

  // Noise against the power of a uniform channel sample at shift 3, after the base draws so that the rest of the
  // stimulus keeps its values
  virtual function void set_levels(smo_tb_job job);
    real part = 32768.0 / 8.0;
    real power = 2.0 * part * part / 3.0;
    super.set_levels(job);
    for (int p = 0; p < 32; p++) job.noise[p] = 32'($rtoi(power * 10.0 ** (-PORT_SNR_DB / 10.0)));
  endfunction
endclass

// The TP checks of the scoreboard against traffic made up from the model, with no traffic from the block
class smo_tb_test_tp_scoreboard extends smo_tb_test_tp;
  int problems;

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    cfg.watchdog_cycles = 20_000;
  endfunction

  function void expect_mismatches(bit expected, int count_before, string what);
    int seen = int'(smo_tb_fail_count) - count_before;
    if (expected != (seen != 0)) begin
      problems++;
      $display("TP scoreboard selftest: %s gave %0d mismatches, expected %s", what, seen,
               expected ? "some" : "none");
    end else $display("TP scoreboard selftest: %s ok (%0d mismatches)", what, seen);
  endfunction

  function smo_tb_wr_burst write_burst(smo_tb_sb_job sb_job, longint unsigned addr, int len);
    smo_tb_wr_burst burst = new();
    burst.addr = addr;
    burst.len  = len;
    burst.resp = SMO_AXI_RESP_OKAY;
    env.sb.on_write_burst(burst);
    return burst;
  endfunction

  // Model data of a beat and the strobes of the bytes the model expects there
  function smo_beat_t model_beat(longint unsigned addr, output bit [63:0] strb);
    smo_beat_t data = '0;
    for (int b = 0; b < 64; b++) begin
      byte unsigned value;
      strb[b] = smo_model_expect(longint'(addr + b), value) != 0;
      data[8*b+:8] = value;
    end
    return data;
  endfunction

  virtual task run();
    smo_tb_job job = tp_job(40, 6, 2, 16'h0003, 1);
    smo_tb_job later = builder().simple_job(100, 2, 1, 2, 16'h0001);
    smo_tb_sb_job sb_job;
    smo_tb_sb_job later_job;
    smo_tb_wr_burst burst;
    smo_beat_t data;
    bit [63:0] strb;
    longint unsigned area;
    longint unsigned half;
    longint unsigned llr;
    int count;
    void'(add_ue(job, 1, '{4, 0, 0, 0, 0, 0, 0, 0}, {0}));
    void'(tp_placed(job));
    void'(placed(later));
    job.write_desc(env.desc_base);
    later.write_desc(env.desc_base + 64);
    env.sb.set_rings(env.desc_base, env.desc_log2, env.cpl_base, env.cpl_log2);
    sb_job = env.sb.add_job(env.desc_base, 0, 0, 0);
    later_job = env.sb.add_job(env.desc_base + 64, 1, 0, 0);
    area = job.base(job.scratch_base);
    half = job.scratch_area_bytes(0) / 2;
    llr = job.base(job.ues[0].llr_base);

    // Phase-1 beat: 12 of its 16 places are the model's, the rest is padding of M1 = 12
    data = model_beat(area, strb);
    if (strb != 64'h0000_FFFF_FFFF_FFFF) begin
      problems++;
      $display("TP scoreboard selftest: the model expects bytes %h of the first phase-1 beat", strb);
    end
    count = int'(smo_tb_fail_count);
    burst = write_burst(sb_job, area, 0);
    env.sb.on_write_beat(burst, area, data, strb);
    expect_mismatches(0, count, "phase-1 beat as the model gives it");
    count = int'(smo_tb_fail_count);
    env.sb.on_read_burst(area, 0, 1, 0);
    expect_mismatches(1, count, "scratch read before the write response");
    env.sb.on_write_response(burst);
    count = int'(smo_tb_fail_count);
    env.sb.on_read_burst(area, 0, 1, 0);
    expect_mismatches(0, count, "scratch read after the write response");
    count = int'(smo_tb_fail_count);
    env.sb.on_read_burst(area + 64, 0, 1, 0);
    expect_mismatches(1, count, "scratch read of a beat never written");

    // Phase-1 padding, a wrong byte and a byte written twice
    data = model_beat(area + 64, strb);
    count = int'(smo_tb_fail_count);
    burst = write_burst(sb_job, area + 64, 1);
    env.sb.on_write_beat(burst, area + 64, data, '1);
    expect_mismatches(1, count, "phase-1 beat written with its padding");
    data = model_beat(area + 128, strb);
    data[8*5+:8] ^= 8'h40;
    count = int'(smo_tb_fail_count);
    env.sb.on_write_beat(burst, area + 128, data, strb);
    expect_mismatches(1, count, "phase-1 beat with one bit changed");
    env.sb.on_write_response(burst);
    data = model_beat(area, strb);
    count = int'(smo_tb_fail_count);
    burst = write_burst(sb_job, area, 0);
    env.sb.on_write_beat(burst, area, data, strb);
    expect_mismatches(1, count, "phase-1 beat written twice");
    env.sb.on_write_response(burst);
    data = model_beat(area + 192, strb);
    count = int'(smo_tb_fail_count);
    burst = write_burst(sb_job, area + 192, 0);
    env.sb.on_write_beat(burst, area + 192, data, 64'h0000_0000_FF00_00FF);
    expect_mismatches(1, count, "phase-1 burst of two pieces");
    env.sb.on_write_response(burst);

    // Intermediate beats are written whole; the padding goes unchecked
    data = model_beat(area + half, strb);
    count = int'(smo_tb_fail_count);
    burst = write_burst(sb_job, area + half, 1);
    env.sb.on_write_beat(burst, area + half, data, '1);
    expect_mismatches(0, count, "intermediate beat written whole");
    data = model_beat(area + half + 64, strb);
    count = int'(smo_tb_fail_count);
    env.sb.on_write_beat(burst, area + half + 64, data, strb);
    expect_mismatches(1, count, "intermediate beat without its padding strobes");
    env.sb.on_write_response(burst);
    if (sb_job.scratch_pad_bytes != 16) begin
      problems++;
      $display("TP scoreboard selftest: %0d padding bytes counted, expected 16", sb_job.scratch_pad_bytes);
    end

    // TP LLRs: once each, inside the buffer
    data = model_beat(llr, strb);
    count = int'(smo_tb_fail_count);
    burst = write_burst(sb_job, llr, 0);
    env.sb.on_write_beat(burst, llr, data, strb);
    expect_mismatches(0, count, "TP LLR beat as the model gives it");
    count = int'(smo_tb_fail_count);
    burst = write_burst(sb_job, llr, 0);
    env.sb.on_write_beat(burst, llr, data, 64'h1);
    expect_mismatches(1, count, "TP LLR byte written twice");
    count = int'(smo_tb_fail_count);
    burst = write_burst(sb_job, llr + job.llr_length(0) + 4096, 0);
    expect_mismatches(1, count, "TP LLR burst past every buffer");
    data = model_beat(llr + 64, strb);
    count = int'(smo_tb_fail_count);
    burst = write_burst(sb_job, llr + 64, 1);
    env.sb.on_write_beat(burst, llr + 64, data, 64'hFFFF_FFFF_0000_0000);
    env.sb.on_write_beat(burst, llr + 128, model_beat(llr + 128, strb), 64'h0000_0000_FFFF_FFFF);
    expect_mismatches(0, count, "TP LLR run across a beat boundary");
    data = model_beat(llr + 192, strb);
    count = int'(smo_tb_fail_count);
    burst = write_burst(sb_job, llr + 192, 0);
    env.sb.on_write_beat(burst, llr + 192, data, 64'h0000_FFFF_0000_FFFF);
    expect_mismatches(1, count, "TP LLR burst of two runs");
    if (sb_job.tp_llr_bytes_seen != 65 + 64 + 32) begin
      problems++;
      $display("TP scoreboard selftest: %0d TP LLR bytes counted, expected 161", sb_job.tp_llr_bytes_seen);
    end

    // A later job's data read, then a scratch read of the TP job
    env.sb.on_read_burst(later.base(later.chan_base) + 100 * SMO_CHAN_PRB_BYTES, 1, 2, 0);
    count = int'(smo_tb_fail_count);
    env.sb.on_read_burst(area, 0, 1, 0);
    expect_mismatches(1, count, "scratch read after a later job's channel read");

    // Nothing of phase 2 after a read error before it, and no scratch read once a scratch error came back
    sb_job.phase1_read_failed = 1;
    count = int'(smo_tb_fail_count);
    burst = write_burst(sb_job, area + half + 128, 0);
    expect_mismatches(1, count, "intermediate write after a phase-1 read error");
    count = int'(smo_tb_fail_count);
    burst = write_burst(sb_job, llr + 64, 0);
    expect_mismatches(1, count, "TP LLR write after a phase-1 read error");
    sb_job.phase1_read_failed = 0;
    env.sb.on_read_error_delivered(area);
    count = int'(smo_tb_fail_count);
    env.sb.on_read_burst(area, 0, 1, 0);
    expect_mismatches(1, count, "scratch read after a failed scratch beat");

    env.sb.reset();
    smo_tb_fail_count = 0;
    smo_tb_first_fail = "";
    if (problems != 0) smo_tb_fail($sformatf("TP scoreboard selftest: %0d checks did not behave", problems));
  endtask
endclass

function automatic smo_tb_test smo_tb_make_tp_test(string name);
  smo_tb_test_tp_size size;
  smo_tb_test_tp_shared shared;
  smo_tb_test_tp_ring_wrap ring_wrap;
  smo_tb_test_tp_beside beside;
  smo_tb_test_tp_erased erased;
  smo_tb_test_tp_reserved reserved;
  smo_tb_test_tp_rule rule;
  smo_tb_test_tp_error error;
  smo_tb_test_tp_full_carrier full_carrier;
  smo_tb_test_tp_full_carrier_listed full_carrier_listed;
  smo_tb_test_tp_full_carrier_whole_bursts full_carrier_whole_bursts;
  smo_tb_test_tp_scoreboard scoreboard;
  smo_tb_test_tp_random random;
  smo_tb_test_tp_build build;
  case (name)
    "tp_build": begin
      build = new();
      return build;
    end
    "tp_random": begin
      random = new();
      return random;
    end
    "tp_scoreboard": begin
      scoreboard = new();
      return scoreboard;
    end
    "tp_size": begin
      size = new();
      return size;
    end
    "tp_shared": begin
      shared = new();
      return shared;
    end
    "tp_ring_wrap": begin
      ring_wrap = new();
      return ring_wrap;
    end
    "tp_beside": begin
      beside = new();
      return beside;
    end
    "tp_erased": begin
      erased = new();
      return erased;
    end
    "tp_reserved": begin
      reserved = new();
      return reserved;
    end
    "tp_rule": begin
      rule = new();
      return rule;
    end
    "tp_error": begin
      error = new();
      return error;
    end
    "tp_full_carrier": begin
      full_carrier = new();
      return full_carrier;
    end
    "tp_full_carrier_listed": begin
      full_carrier_listed = new();
      return full_carrier_listed;
    end
    "tp_full_carrier_whole_bursts": begin
      full_carrier_whole_bursts = new();
      return full_carrier_whole_bursts;
    end
    default: return null;
  endcase
endfunction
