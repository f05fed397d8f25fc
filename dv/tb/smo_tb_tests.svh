// Top-level tests

localparam bit [15:0] SMO_TB_SLOT_SYMBOLS = 16'h37FB;  // 12 data symbols, DM-RS on 2 and 11

class smo_tb_test;
  smo_tb_env env;
  int ok_jobs;

  virtual function void configure(smo_tb_cfg cfg);
  endfunction

  virtual task run();
  endtask

  function smo_tb_rng rng();
    return env.builder.rng;
  endfunction

  function smo_tb_job_shape shape(int ues_max = 4, int groups_max = 4, int prb_max = 12,
                                  int symbols_max = 3, int groups_min = 1);
    smo_tb_job_shape s = new();
    s.groups_min = groups_min;
    s.ues_max = ues_max;
    s.groups_max = groups_max;
    s.prb_max = prb_max;
    s.symbols_max = symbols_max;
    s.srandom(rng().next32());
    if (!s.randomize()) smo_tb_fail("job shape did not randomize");
    return s;
  endfunction

  function smo_tb_job random_job(int ues_max = 4, int groups_max = 4, int prb_max = 12,
                                 int symbols_max = 3, int groups_min = 1);
    smo_tb_job_shape s = shape(ues_max, groups_max, prb_max, symbols_max, groups_min);
    smo_tb_job job = env.builder.random_job(s);
    env.builder.finalize(job, s.junk_fields);
    env.builder.write(job);
    return job;
  endfunction

  function void set_ue(smo_tb_ue ue, int n_layers, int qm[8]);
    ue.n_layers = n_layers;
    ue.qm = qm;
  endfunction

  function void set_group_ues(smo_tb_group group, int n_ue, int ue[8]);
    group.n_ue = n_ue;
    group.ue   = ue;
  endfunction

  function smo_tb_job placed(smo_tb_job job);
    env.builder.finalize(job);
    env.builder.write(job);
    return job;
  endfunction

  // SSOR mode from +ssor_sweeps and +ssor_omega when given
  function void apply_ssor(smo_tb_job job);
    int sweeps;
    int omega_value = 128;
    if (!$value$plusargs("ssor_sweeps=%d", sweeps)) return;
    void'($value$plusargs("ssor_omega=%d", omega_value));
    job.set_ssor(sweeps, omega_value);
  endfunction

  // Random sweeps and omega, half of them from the values the cases use, with the ignored mode bit 3 at times
  function void random_ssor(smo_tb_job job);
    int usual[6] = '{64, 128, 160, 192, 1, 255};
    int omega_value = rng().chance(50) ? usual[rng().range(0, 5)] : rng().range(1, 255);
    job.set_ssor(rng().range(1, 4), omega_value);
    if (rng().chance(20)) job.mode[3] = 1'b1;
  endfunction
endclass

// One PRB, one QPSK layer, plus the register reset values
class smo_tb_test_smoke extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 40_000;
  endfunction

  virtual task run();
    smo_tb_job job;
    env.regs.expect_reg(SMO_REG_ID, SMO_ID_VALUE);
    env.regs.expect_reg(SMO_REG_BUILD, 32'h0001_0100 | 32'(env.precoder_build));
    env.regs.expect_reg(SMO_REG_STATUS, 32'h1);
    env.init_block();
    job = placed(env.builder.simple_job(5, 1, 1, 2, SMO_TB_SLOT_SYMBOLS));
    env.submit(job, 0);
    env.wait_completed(1);
  endtask
endclass

// Several random small jobs under random backpressure
class smo_tb_test_random extends smo_tb_test;
  int jobs = 6;
  int backpressure = 70;

  virtual function void configure(smo_tb_cfg cfg);
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("backpressure=%d", backpressure));
    cfg.backpressure(backpressure);
    cfg.watchdog_cycles = 60_000 + 40_000 * jobs;
  endfunction

  virtual task run();
    env.init_block();
    for (int i = 0; i < jobs; i++) begin
      env.submit(random_job(), 0);
      if (rng().chance(30)) env.regs.wait_cycles(rng().range(0, 3000));
    end
    env.wait_completed(jobs);
  endtask
endclass

// Full slot: 273 PRBs, 12 data symbols, 8 layers of 256-QAM, as one UE or eight
class smo_tb_test_full_slot extends smo_tb_test;
  int ues = 1;
  localparam int unsigned CYCLE_LIMIT = 220_000;
  localparam int unsigned ARRAY_PERCENT = 65;

  virtual function void configure(smo_tb_cfg cfg);
    void'($value$plusargs("ues=%d", ues));
    cfg.watchdog_cycles = 600_000;
  endfunction

  virtual task run();
    smo_tb_job job = env.builder.simple_job(0, SMO_MAX_PRB, 8, 8, SMO_TB_SLOT_SYMBOLS);
    bit [31:0] array_cycles;
    bit [31:0] busy_cycles;
    longint unsigned doorbell_cycle;
    longint unsigned cycles;
    real array_share;
    if (ues == 8) begin
      job.ues.delete();
      for (int u = 0; u < 8; u++) begin
        smo_tb_ue ue = new();
        ue.n_layers = 1;
        ue.qm = '{8, 0, 0, 0, 0, 0, 0, 0};
        job.ues.push_back(ue);
        job.groups[0].ue[u] = u;
      end
      job.groups[0].n_ue = 8;
    end
    for (int p = 0; p < 32; p++) begin
      job.chan_shift[p] = 3;
      job.iq_shift[p] = 1;
      job.noise[p] = 32'(rng().range(200, 800));
    end
    job.llr_scale = 16'h0200;
    void'(placed(job));
    env.init_block();
    env.regs.wr(SMO_REG_PERF_CTRL, 32'h1);
    env.submit(job, 0);
    doorbell_cycle = smo_tb_cycle;
    env.wait_completed(1);
    cycles = env.irq_rise_cycle - doorbell_cycle;
    env.regs.rd(SMO_REG_PERF_ARRAY, array_cycles);
    env.regs.rd(SMO_REG_PERF_BUSY, busy_cycles);
    array_share = 100.0 * real'(array_cycles) / real'(cycles);
    $display(
        "PERF full_slot ues=%0d doorbell_to_irq=%0d cycles (limit %0d) PERF_ARRAY=%0d PERF_BUSY=%0d array=%.1f%% (limit %0d%%)",
        ues, cycles, CYCLE_LIMIT, array_cycles, busy_cycles, array_share, ARRAY_PERCENT);
    if (cycles > CYCLE_LIMIT)
      smo_tb_fail($sformatf("full slot took %0d cycles, limit %0d", cycles, CYCLE_LIMIT));
    if (array_share < real'(ARRAY_PERCENT))
      smo_tb_fail($sformatf("array busy %.1f%% of the job, limit %0d%%", array_share, ARRAY_PERCENT
                  ));
  endtask
endclass

// Two UEs whose channel columns are identical, with the smallest noise: both layers must be erased
class smo_tb_test_identical_columns extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 60_000;
  endfunction

  virtual task run();
    smo_tb_job job = env.builder.simple_job(10, 3, 1, 4, 16'h0011);
    smo_tb_ue second = new();
    smo_tb_sb_job sb_job;
    second.n_layers = 1;
    second.qm = '{4, 0, 0, 0, 0, 0, 0, 0};
    job.ues.push_back(second);
    job.groups[0].n_ue = 2;
    job.groups[0].ue[1] = 1;
    job.identical_columns = 2;
    for (int p = 0; p < 32; p++) begin
      job.noise[p] = 1;
      job.chan_shift[p] = 0;
    end
    void'(placed(job));
    env.init_block();
    env.queue_job(job, 0, -1, sb_job);
    env.doorbell();
    env.wait_completed(1);
    foreach (sb_job.stat_erased[key])
      if (!sb_job.stat_erased[key])
        smo_tb_fail($sformatf("identical columns: PRB %0d layer %0d not erased", key / 8, key % 8));
    if (sb_job.stat_erased.num() != 6)
      smo_tb_fail($sformatf(
                  "identical columns: %0d stats seen, expected 6", sb_job.stat_erased.num()));
    for (int u = 0; u < 2; u++) begin
      longint unsigned base = job.base(job.ues[u].llr_base);
      for (longint unsigned i = 0; i < job.llr_length(u); i++)
      if (smo_mem_rd8(base + i) != 0) begin
        smo_tb_fail($sformatf(
                    "identical columns: UE %0d LLR byte %0d is %0d, erased layers give 0",
                    u,
                    i,
                    smo_mem_rd8(
                        base + i
                    )
                    ));
        break;
      end
    end
  endtask
endclass

// A 1-layer QPSK group beside an 8-layer group mixing QPSK and 256-QAM in one RE
class smo_tb_test_mixed_groups extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 80_000;
  endfunction

  virtual task run();
    smo_tb_job job = env.builder.simple_job(20, 2, 1, 2, 16'h0C06);
    smo_tb_group wide = new();
    int qm_a[8] = '{2, 8, 2, 8, 0, 0, 0, 0};
    int qm_b[8] = '{8, 2, 4, 6, 0, 0, 0, 0};
    for (int k = 0; k < 2; k++) begin
      smo_tb_ue ue = new();
      ue.n_layers = 4;
      if (k == 0) ue.qm = qm_a;
      else ue.qm = qm_b;
      job.ues.push_back(ue);
    end
    wide.first_prb = 22;
    wide.prb_count = 3;
    wide.n_ue = 2;
    wide.ue = '{1, 2, 0, 0, 0, 0, 0, 0};
    job.groups.push_back(wide);
    apply_ssor(job);
    void'(placed(job));
    env.init_block();
    env.submit(job, 0);
    env.wait_completed(1);
  endtask
endclass

// An all-zero port beside a full-scale one
class smo_tb_test_zero_port extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 60_000;
  endfunction

  virtual task run();
    smo_tb_job job = env.builder.simple_job(100, 4, 4, 6, 16'h0104);
    job.zero_ports = 32'h0000_0001;
    job.full_ports = 32'h0000_0002;
    job.noise[0]   = 0;
    apply_ssor(job);
    void'(placed(job));
    env.init_block();
    env.submit(job, 0);
    env.wait_completed(1);
  endtask
endclass

// Small rings that wrap several times, doorbells back to back
class smo_tb_test_ring_wrap extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 200_000;
    cfg.fast_memory();
  endfunction

  virtual task run();
    int jobs = 11;
    env.desc_log2 = 2;
    env.cpl_log2  = 1;
    env.init_block();
    for (int i = 0; i < jobs; i++) begin
      smo_tb_sb_job sb_job;
      env.queue_job(random_job(2, 2, 3, 1), 0, -1, sb_job);
      env.doorbell();
    end
    env.wait_completed(jobs);
  endtask
endclass

// Two jobs on one doorbell with multi-beat group tables, then a 64-group job
class smo_tb_test_multi_group extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 300_000;
  endfunction

  virtual task run();
    smo_tb_sb_job sb_job;
    smo_tb_job big;
    env.init_block();
    for (int i = 0; i < 2; i++) env.queue_job(random_job(6, 9, 14, 1, 5), 0, -1, sb_job);
    env.doorbell();
    big = env.builder.simple_job(0, 1, 1, 2, 16'h0100);
    big.groups.delete();
    for (int g = 0; g < 64; g++) begin
      smo_tb_group group = new();
      group.first_prb = 4 * g + rng().range(0, 2);
      group.prb_count = 1;
      group.n_ue = 1;
      group.ue = '{0, 0, 0, 0, 0, 0, 0, 0};
      big.groups.push_back(group);
    end
    set_ue(big.ues[0], 2, '{4, 2, 0, 0, 0, 0, 0, 0});
    void'(placed(big));
    env.queue_job(big, 0, -1, sb_job);
    env.doorbell();
    env.wait_completed(3);
  endtask
endclass

// One validation rule broken per test; DESC_ERROR with its detail, no data read, nothing written
class smo_tb_test_desc_rule extends smo_tb_test;
  int rule = 1;

  virtual function void configure(smo_tb_cfg cfg);
    void'($value$plusargs("rule=%d", rule));
    cfg.watchdog_cycles = 60_000;
  endfunction

  function smo_tb_job base_job();
    smo_tb_job job = env.builder.simple_job(8, 4, 2, 4, 16'h0101);
    smo_tb_ue other = new();
    smo_tb_group group = new();
    other.n_layers = 3;
    other.qm = '{2, 6, 8, 0, 0, 0, 0, 0};
    job.ues.push_back(other);
    group.first_prb = 20;
    group.prb_count = 2;
    group.n_ue = 2;
    group.ue = '{1, 0, 0, 0, 0, 0, 0, 0};
    job.groups.push_back(group);
    env.builder.finalize(job);
    return job;
  endfunction

  virtual task run();
    smo_tb_job job = base_job();
    smo_tb_job good = base_job();
    int status = 1;
    int detail = rule;
    case (rule)
      0: begin
        job.mode = 8'h01;
        status   = 5;
        detail   = 1;

        // The precoder build runs the job, so the address in noise_base is read as alpha and the grid stride
        // comes from llr_scale
        if (env.precoder_build) begin
          bit [7:0] exponent = job.alpha_bits()[30:23];
          status = 1;
          detail = (job.alpha_bits()[31] || exponent < 8'd127 || exponent > 8'd190) ? 18 : 20;
        end
      end
      1: job.n_groups = rng().chance(50) ? 0 : 65;
      2: job.n_ues = rng().chance(50) ? 0 : 33;
      3: job.groups[1].prb_count = 0;
      4: job.groups[0].n_ue = 0;
      5: begin
        job.groups[1].first_prb = 10;
        job.groups[0].first_prb = 8;
      end
      6: begin
        job.groups[1].first_prb = 272;
        job.groups[1].prb_count = 2;
      end
      7: job.groups[1].ue[1] = 2;
      8: job.groups[1].ue[1] = 1;
      9: begin
        set_ue(job.ues[1], 7, '{2, 4, 6, 8, 2, 4, 6, 0});
      end
      10: begin
        set_ue(job.ues[0], rng().chance(50) ? 0 : 9, '{4, 4, 4, 4, 4, 4, 4, 4});
      end
      11: job.ues[1].qm[2] = rng().chance(50) ? 3 : 0;
      12: job.ues[1].prb_total = 7;
      13: begin
        job.ues.delete();
        for (int u = 0; u < 9; u++) begin
          smo_tb_ue ue = new();
          ue.n_layers = 8;
          ue.qm = '{2, 2, 2, 2, 2, 2, 2, 2};
          ue.llr_base = 64'h0000_5B00_0000_0000;
          job.ues.push_back(ue);
        end
        job.ues[0].prb_total = 4;
        job.ues[1].prb_total = 2;
        set_group_ues(job.groups[0], 1, '{0, 0, 0, 0, 0, 0, 0, 0});
        set_group_ues(job.groups[1], 1, '{1, 0, 0, 0, 0, 0, 0, 0});
        job.n_ues   = 9;
        job.ue_base = env.builder.alloc(16 * 9);
      end
      14: begin
        job.mode  = 8'h14;
        job.omega = 0;
      end
      15: begin
        job.mode  = rng().chance(50) ? 8'h04 : 8'h54;
        job.omega = 8'd128;
      end
      16: job.symbol_mask = 16'hC000;
      // Type 2 is a valid job type from release 1.1 on, so only type 3 breaks the rule
      17: job.mode = 8'h03;
      default: smo_tb_fail($sformatf("no such rule %0d", rule));
    endcase
    job.write_tables();
    env.builder.write(good);
    env.init_block();
    env.submit(job, status, detail);
    env.submit(good, 0);
    env.wait_completed(2);
    if (env.sb.finished.size() >= 1) begin
      smo_tb_sb_job rejected = env.sb.finished[0];
      if (rejected.reads[SMO_TB_REGION_NOISE] + rejected.reads[SMO_TB_REGION_CHAN] + rejected.reads[SMO_TB_REGION_IQ] != 0)
        smo_tb_fail("rejected job read data");
    end
  endtask
endclass

// Read error in the middle of a job's data; the next job is unaffected
class smo_tb_test_read_error extends smo_tb_test;
  bit slow;

  virtual function void configure(smo_tb_cfg cfg);
    slow = $test$plusargs("slow");
    cfg.watchdog_cycles = 300_000;
    if (slow) begin
      cfg.rd_latency_min = 700;
      cfg.rd_latency_max = 1400;
      cfg.rvalid_pct = 60;
      cfg.wr_latency_min = 5;
      cfg.wr_latency_max = 20;
    end
  endfunction

  virtual task run();
    smo_tb_job first = env.builder.simple_job(30, 12, 4, 6, 16'h0410);
    smo_tb_job second;
    smo_tb_job third;
    smo_tb_err_rule rule;
    void'(placed(first));
    second = random_job(3, 3, 8, 2);
    third = random_job(3, 3, 8, 2);
    rule = new(
        first.base(
            first.iq_base
        ),
        first.base(
            first.iq_base
        ) + first.iq_span(),
        rng().range(
            6, 14
        ),
        1
    );
    if (slow) rule.extra_latency = 600;
    env.mem.rd_rules.push_back(rule);
    env.init_block();
    env.submit(first, 0);
    env.submit(second, 0);
    if (slow) env.submit(third, 0);
    env.wait_completed(slow ? 3 : 2);
    if (rule.hits != 1) smo_tb_fail("the read error was never injected");
    if (env.sb.finished.size() > 0 && env.sb.finished[0].entry[7:0] != 8'd3)
      smo_tb_fail("the failing job did not end with READ_ERR");
  endtask
endclass

// Read errors on descriptor, UE table, group table (both passes) and noise
class smo_tb_test_fetch_error extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 300_000;
  endfunction

  virtual task run();
    smo_tb_job jobs[6];
    smo_tb_err_rule rule;
    longint unsigned desc_addr;
    for (int i = 0; i < 6; i++) jobs[i] = random_job(5, 6, 12, 2);
    env.init_block();

    // Descriptor of job 0
    desc_addr = env.desc_base;
    rule = new(desc_addr, desc_addr + 64, 0, 1);
    env.mem.rd_rules.push_back(rule);
    // UE table of job 1, validation pass and second pass of the group table of jobs 2 and 3
    rule = new(jobs[1].base(jobs[1].ue_base), jobs[1].base(jobs[1].ue_base) + 64, 0, 1);
    env.mem.rd_rules.push_back(rule);
    rule = new(jobs[2].base(jobs[2].group_base), jobs[2].base(jobs[2].group_base) + 64, 0, 1);
    env.mem.rd_rules.push_back(rule);
    rule = new(jobs[3].base(jobs[3].group_base), jobs[3].base(jobs[3].group_base) + 64, 1, 1);
    env.mem.rd_rules.push_back(rule);
    // Noise of job 4
    rule = new(jobs[4].base(jobs[4].noise_base), jobs[4].base(jobs[4].noise_base) + 128, 0, 1);
    env.mem.rd_rules.push_back(rule);
    for (int i = 0; i < 6; i++) env.submit(jobs[i], 0);
    env.wait_completed(6);
    foreach (env.mem.rd_rules[i])
      if (env.mem.rd_rules[i].hits != 1) smo_tb_fail($sformatf("read error rule %0d never hit", i));
  endtask
endclass

// Write errors on an LLR burst and on a report burst
class smo_tb_test_write_error extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 300_000;
  endfunction

  virtual task run();
    smo_tb_job jobs[3];
    smo_tb_err_rule rule;
    for (int i = 0; i < 3; i++) jobs[i] = random_job(3, 3, 8, 2);
    rule = new(
        jobs[0].base(
            jobs[0].ues[0].llr_base
        ),
        jobs[0].base(
            jobs[0].ues[0].llr_base
        ) + jobs[0].llr_length(
            0
        ),
        1,
        1
    );
    env.mem.wr_rules.push_back(rule);
    rule = new(
        jobs[1].base(
            jobs[1].report_base
        ),
        jobs[1].base(
            jobs[1].report_base
        ) + 16 * jobs[1].total_layers(),
        0,
        1
    );
    env.mem.wr_rules.push_back(rule);
    env.init_block();
    for (int i = 0; i < 3; i++) env.submit(jobs[i], 0);
    env.wait_completed(3);
    foreach (env.mem.wr_rules[i])
      if (env.mem.wr_rules[i].hits != 1)
        smo_tb_fail($sformatf("write error rule %0d never hit", i));
  endtask
endclass

// Completion ring of two entries left unread: the block must wait, then resume
class smo_tb_test_cpl_full extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 300_000;
    cfg.fast_memory();
  endfunction

  virtual task run();
    bit [31:0] tail;
    int jobs = 5;
    env.cpl_log2 = 1;
    env.init_block(1, 4'h0);
    env.service_enabled = 0;
    for (int i = 0; i < jobs; i++) env.submit(random_job(2, 2, 3, 1), 0);
    env.regs.wait_cycles(30_000);
    env.regs.rd(SMO_REG_CPL_TAIL, tail);
    if (tail != 32'h0001_0000)
      smo_tb_fail($sformatf("CPL_TAIL %08h with a full ring of two, expected 00010000", tail));
    if (env.sb.entries_written != 2)
      smo_tb_fail($sformatf("%0d entries written into a ring of two", env.sb.entries_written));
    env.set_irq_enable(4'hF);
    env.service_enabled = 1;
    env.wait_completed(jobs);
  endtask
endclass

// Completion write error: HALTED and FATAL, nothing fetched or completed after it
class smo_tb_test_cpl_write_error extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 200_000;
    cfg.fast_memory();
  endfunction

  virtual task run();
    smo_tb_err_rule rule;
    bit [31:0] status;
    env.init_block();
    rule = new(env.cpl_base + 64, env.cpl_base + 128, 0, 1);
    env.mem.wr_rules.push_back(rule);
    for (int i = 0; i < 4; i++) env.submit(random_job(2, 2, 3, 1), 0);
    env.wait_completed(1);
    env.regs.wait_cycles(40_000);
    env.regs.rd(SMO_REG_STATUS, status);
    if (!status[1])
      smo_tb_fail($sformatf("STATUS %08h after a completion write error, HALTED expected", status));
    if (!(env.irq_status_seen[3])) smo_tb_fail("FATAL never raised");
    if (env.completed != 1)
      smo_tb_fail($sformatf("%0d completions reached software, expected 1", env.completed));
    env.regs.expect_reg(SMO_REG_CPL_TAIL, 32'h1);
    env.reset_block(10, 1);
    env.init_block();
    env.completed = 0;
    env.submit(random_job(2, 2, 3, 1), 0);
    env.wait_completed(1);
  endtask
endclass

// Reset in the middle of traffic, an access in the first cycle after it, then a clean job
class smo_tb_test_reset_traffic extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 200_000;
    cfg.backpressure(80);
  endfunction

  virtual task run();
    env.init_block();
    for (int i = 0; i < 3; i++) env.submit(random_job(4, 4, 10, 3), 0);
    env.regs.wait_cycles(rng().range(3000, 9000));
    env.reset_block(rng().range(1, 20), 1);
    env.regs.expect_reg(SMO_REG_STATUS, 32'h1);
    env.regs.expect_reg(SMO_REG_DESC_HEAD, 32'h0);
    env.regs.expect_reg(SMO_REG_IRQ_STATUS, 32'h0);
    env.init_block();
    env.completed = 0;
    env.submit(random_job(), 0);
    env.submit(random_job(), 0);
    env.wait_completed(2);
  endtask
endclass

// Register map: reset values, access rules, unmapped offsets
class smo_tb_test_regs extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 20_000;
    cfg.axil_delay_max = 3;
    cfg.axil_ready_delay_max = 3;
  endfunction

  virtual task run();
    bit [31:0] data;
    bit [1:0] resp;
    bit [11:0] rw_regs[4] = '{
        SMO_REG_DESC_BASE_LO,
        SMO_REG_DESC_BASE_HI,
        SMO_REG_CPL_BASE_LO,
        SMO_REG_CPL_BASE_HI
    };
    bit [31:0] rw_masks[4] = '{32'hFFFF_FFC0, 32'h0000_FFFF, 32'hFFFF_FFC0, 32'h0000_FFFF};
    bit [11:0] zero_regs[] = '{
        SMO_REG_CTRL,
        SMO_REG_DESC_BASE_LO,
        SMO_REG_DESC_BASE_HI,
        SMO_REG_DESC_SIZE,
        SMO_REG_DESC_TAIL,
        SMO_REG_DESC_HEAD,
        SMO_REG_CPL_BASE_LO,
        SMO_REG_CPL_BASE_HI,
        SMO_REG_CPL_SIZE,
        SMO_REG_CPL_TAIL,
        SMO_REG_CPL_HEAD,
        SMO_REG_IRQ_STATUS,
        SMO_REG_IRQ_ENABLE,
        SMO_REG_IRQ_CLEAR,
        SMO_REG_ERR_LOG,
        SMO_REG_PERF_BUSY,
        SMO_REG_PERF_ARRAY
    };
    env.regs.expect_reg(SMO_REG_ID, SMO_ID_VALUE);
    env.regs.expect_reg(SMO_REG_BUILD, 32'h0001_0100 | 32'(env.precoder_build));
    env.regs.expect_reg(SMO_REG_STATUS, 32'h1);
    foreach (zero_regs[i]) env.regs.expect_reg(zero_regs[i], 32'h0);

    // Writable fields
    foreach (rw_regs[i]) begin
      bit [31:0] value = rng().next32();
      env.regs.wr(rw_regs[i], value);
      env.regs.expect_reg(rw_regs[i], value & rw_masks[i]);
    end
    env.regs.wr(SMO_REG_DESC_SIZE, 32'h3);
    env.regs.expect_reg(SMO_REG_DESC_SIZE, 32'h3, 32'hF);
    env.regs.wr(SMO_REG_IRQ_ENABLE, 32'hF);
    env.regs.expect_reg(SMO_REG_IRQ_ENABLE, 32'hF, 32'hF);
    env.regs.wr(SMO_REG_IRQ_ENABLE, 32'h0);

    // Read-only registers keep their value
    env.regs.wr(SMO_REG_ID, 32'h0);
    env.regs.expect_reg(SMO_REG_ID, SMO_ID_VALUE);
    env.regs.wr(SMO_REG_BUILD, 32'hFFFF_FFFF);
    env.regs.expect_reg(SMO_REG_BUILD, 32'h0001_0100 | 32'(env.precoder_build));

    // Release 1.1: major in bits 23:16, minor in bits 15:8, patch in bits 31:24
    env.regs.read(SMO_REG_BUILD, data, resp);
    if (data[23:16] != 8'd1 || data[15:8] != 8'd1 || data[31:24] != 8'd0 || resp != SMO_AXI_RESP_OKAY)
      smo_tb_fail($sformatf("BUILD reads release %0d.%0d.%0d (resp %0d), expected 1.1.0", data[23:16], data[15:8],
                            data[31:24], resp));

    // Unmapped offsets: SLVERR, reads return 0
    for (int k = 0; k < 6; k++) begin
      bit [11:0] addr = 12'h100 + 12'(4 * rng().range(0, 900));
      env.regs.read(addr, data, resp);
      if (resp != SMO_AXI_RESP_SLVERR || data != 0)
        smo_tb_fail($sformatf("unmapped read %03h gave %08h resp %0d", addr, data, resp));
      env.regs.write(addr, rng().next32(), resp);
      if (resp != SMO_AXI_RESP_SLVERR)
        smo_tb_fail($sformatf("unmapped write %03h resp %0d", addr, resp));
    end

    // Ring registers ignore writes while enabled
    env.regs.wr(SMO_REG_CTRL, 32'h1);
    env.regs.wr(SMO_REG_DESC_SIZE, 32'h5);
    env.regs.expect_reg(SMO_REG_DESC_SIZE, 32'h3, 32'hF);
    env.regs.wr(SMO_REG_CTRL, 32'h0);
    env.regs.expect_reg(SMO_REG_CTRL, 32'h0);
  endtask
endclass

// Doorbells and CPL_HEAD writes outside the ring rules
class smo_tb_test_ring_error extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 40_000;
  endfunction

  task expect_ring_error(string what);
    bit [31:0] status;
    env.regs.rd(SMO_REG_IRQ_STATUS, status);
    if (!status[SMO_IRQ_RING_ERROR]) smo_tb_fail($sformatf("%s did not set RING_ERROR", what));
    env.regs.wr(SMO_REG_IRQ_CLEAR, 32'h4);
    env.regs.expect_reg(SMO_REG_IRQ_STATUS, 32'h0, 32'h4);
  endtask

  virtual task run();
    env.desc_log2 = 2;
    env.init_block(0, 4'h0);
    env.regs.wr(SMO_REG_DESC_TAIL, 32'h0000_0004);
    expect_ring_error("doorbell index beyond the ring");
    env.regs.wr(SMO_REG_DESC_TAIL, 32'h0001_0001);
    expect_ring_error("doorbell past the ring size");
    env.regs.expect_reg(SMO_REG_DESC_TAIL, 32'h0);
    env.regs.wr(SMO_REG_CPL_HEAD, 32'h0000_0001);
    expect_ring_error("CPL_HEAD ahead of CPL_TAIL");
    env.regs.expect_reg(SMO_REG_CPL_HEAD, 32'h0);
    env.regs.wr(SMO_REG_DESC_TAIL, 32'h0000_0000);
    env.regs.expect_reg(SMO_REG_IRQ_STATUS, 32'h0, 32'h4);
    env.set_irq_enable(4'h4);
    env.service_enabled = 0;
    env.regs.wr(SMO_REG_DESC_TAIL, 32'h0000_0007);
    env.regs.wait_cycles(4);
    if (env.axil_vif.irq !== 1'b1) smo_tb_fail("irq low with RING_ERROR enabled");
    expect_ring_error("doorbell index 7 in a ring of four");
    env.regs.wait_cycles(4);
    if (env.axil_vif.irq !== 1'b0) smo_tb_fail("irq high after RING_ERROR cleared");
    env.set_irq_enable(4'hF);
    env.service_enabled = 1;
    env.regs.wr(SMO_REG_CTRL, 32'h1);
    env.submit(random_job(2, 2, 3, 1), 0);
    env.wait_completed(1);
  endtask
endclass

// NumPy-generated case image with its sidecar
class smo_tb_test_case extends smo_tb_test;
  string image;
  string llr_dump;
  string grid_dump;
  string report_dump;
  int jobs;
  int expect_status[int];
  int expect_detail[int];

  virtual function void configure(smo_tb_cfg cfg);
    if (!$value$plusargs("case=%s", image)) smo_tb_fail("+case=IMAGE missing");
    cfg.watchdog_cycles = 600_000;
    void'($value$plusargs("watchdog=%d", cfg.watchdog_cycles));
  endfunction

  function bit read_sidecar(string path);
    int fd = $fopen(path, "r");
    string line;
    string key;
    longint unsigned value;
    int index;
    int status;
    int detail;
    if (fd == 0) return 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "expect %d %d %d", index, status, detail) == 3) begin
        expect_status[index] = status;
        expect_detail[index] = detail;
      end else if ($sscanf(line, "%s %h", key, value) == 2) begin
        case (key)
          "desc_base": env.desc_base = value;
          "desc_size_log2": env.desc_log2 = int'(value);
          "cpl_base": env.cpl_base = value;
          "cpl_size_log2": env.cpl_log2 = int'(value);
          "jobs": jobs = int'(value);
          default: smo_tb_fail($sformatf("sidecar %s: unknown key %s", path, key));
        endcase
      end else smo_tb_fail($sformatf("sidecar %s: cannot parse '%s'", path, line));
    end
    $fclose(fd);
    return 1;
  endfunction

  virtual task run();
    int loaded;
    smo_tb_sb_job sb_job;
    if (image.len() == 0) return;
    loaded = smo_mem_load(image);
    if (loaded < 0) begin
      smo_tb_fail($sformatf("case image %s did not load", image));
      return;
    end
    if (!read_sidecar({image, ".txt"})) begin
      smo_tb_fail($sformatf("sidecar %s.txt missing", image));
      return;
    end
    smo_tb_note($sformatf("case %s: %0d bytes, %0d jobs", image, loaded, jobs));
    if (jobs < 1 || jobs > (1 << env.desc_log2)) begin
      smo_tb_fail($sformatf("case %s: %0d jobs do not fit the ring", image, jobs));
      return;
    end
    env.init_block();
    for (int i = 0; i < jobs; i++) begin
      sb_job = env.sb.add_job(
          env.desc_base + 64 * i,
          i,
          expect_status.exists(
              i
          ) ? expect_status[i] : -1,
          expect_detail.exists(
              i) ? expect_detail[i] : -1
      );
      env.desc_tail++;
    end
    env.doorbell();
    env.wait_completed(jobs);
    if ($value$plusargs("llr_dump=%s", llr_dump)) dump_llrs(llr_dump);
    if ($value$plusargs("report_dump=%s", report_dump)) dump_reports(report_dump);
    if ($value$plusargs("grid_dump=%s", grid_dump)) dump_grids(grid_dump);
  endtask

  // Grid of every precoding job as the block left it, one range per symbol of the mask
  function void dump_grids(string path);
    int append = 0;
    int ranges = 0;
    foreach (env.sb.finished[j]) begin
      smo_tb_job plan = env.sb.finished[j].plan;
      if (!plan.is_precode()) continue;
      for (int l = 0; l < SMO_SYMBOLS; l++) begin
        longint base;
        if (!plan.symbol_mask[l]) continue;
        base = longint'(plan.grid_symbol_base(l) + 64'(plan.groups[0].first_prb) * SMO_GRID_RUN_BYTES);
        if (smo_mem_dump(path, base, longint'(64'(plan.prb_end() - plan.groups[0].first_prb) * SMO_GRID_RUN_BYTES),
                         append) < 0)
          smo_tb_fail($sformatf("cannot write the grid dump %s", path));
        append = 1;
        ranges++;
      end
    end
    if (ranges == 0) smo_tb_fail("grid dump asked for, but no precoding job completed");
    smo_tb_note($sformatf("%0d grid ranges written to %s", ranges, path));
  endfunction

  // Report records of every detection job as the block left them
  function void dump_reports(string path);
    int append = 0;
    foreach (env.sb.finished[j]) begin
      smo_tb_job plan = env.sb.finished[j].plan;
      if (plan.is_precode()) continue;
      if (smo_mem_dump(path, longint'(plan.base(plan.report_base)), longint'(16 * plan.total_layers()), append) < 0)
        smo_tb_fail($sformatf("cannot write the report dump %s", path));
      append = 1;
    end
    smo_tb_note($sformatf("report records of %0d jobs written to %s", env.sb.finished.size(), path));
  endfunction

  // LLR buffers as the block left them, for the NumPy checks
  function void dump_llrs(string path);
    int append = 0;
    foreach (env.sb.finished[j]) begin
      smo_tb_job plan = env.sb.finished[j].plan;
      foreach (plan.ues[u]) begin
        longint base = longint'(plan.base(plan.ues[u].llr_base));
        longint length = longint'(plan.llr_length(u));
        if (smo_mem_dump(path, base, length, append) < 0)
          smo_tb_fail($sformatf("cannot write the LLR dump %s", path));
        append = 1;
      end
    end
    smo_tb_note($sformatf("LLR buffers of %0d jobs written to %s", env.sb.finished.size(), path));
  endfunction
endclass

// SSOR jobs of 8 and 4 layers, one doorbell each
class smo_tb_test_ssor_smoke extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 80_000;
  endfunction

  virtual task run();
    smo_tb_job wide = env.builder.simple_job(40, 3, 8, 6, 16'h0018);
    smo_tb_job narrow = env.builder.simple_job(7, 2, 4, 4, 16'h0201);
    wide.set_ssor(2, 128);
    narrow.set_ssor(1, 160);
    void'(placed(wide));
    void'(placed(narrow));
    env.init_block();
    env.submit(wide, 0);
    env.submit(narrow, 0);
    env.wait_completed(2);
  endtask
endclass

// Exact and SSOR jobs on one doorbell sharing the two slots, or alternating across ring wraps
class smo_tb_test_ssor_mode_change extends smo_tb_test;
  bit wrap;

  virtual function void configure(smo_tb_cfg cfg);
    wrap = $test$plusargs("wrap");
    cfg.watchdog_cycles = wrap ? 250_000 : 200_000;
    if (wrap) cfg.fast_memory();
  endfunction

  virtual task run();
    smo_tb_sb_job sb_job;
    smo_tb_job job;
    int jobs = 0;
    if (wrap) begin
      env.desc_log2 = 2;
      env.cpl_log2  = 1;
    end
    env.init_block();

    // Exact then SSOR on one doorbell
    job = random_job(3, 2, 6, 2);
    env.queue_job(job, 0, -1, sb_job);
    job = random_job(3, 2, 6, 2);
    random_ssor(job);
    env.queue_job(job, 0, -1, sb_job);
    env.doorbell();
    jobs += 2;
    if (!wrap) env.wait_completed(jobs);

    // SSOR and exact alternating, each pair on one doorbell
    for (int i = 0; i < (wrap ? 5 : 2); i++) begin
      job = random_job(2, 2, wrap ? 3 : 6, wrap ? 1 : 2);
      random_ssor(job);
      env.queue_job(job, 0, -1, sb_job);
      job = random_job(2, 2, wrap ? 3 : 6, wrap ? 1 : 2);
      env.queue_job(job, 0, -1, sb_job);
      env.doorbell();
      jobs += 2;
    end
    env.wait_completed(jobs);
    check_overlap();
  endtask

  // Each pair on one doorbell must have held both slots: the second job reads data before the first completes
  function void check_overlap();
    int overlapped = 0;
    for (int k = 0; k + 1 < env.sb.finished.size(); k += 2) begin
      smo_tb_sb_job first = env.sb.finished[k];
      smo_tb_sb_job second = env.sb.finished[k+1];
      if (first.plan.is_ssor() == second.plan.is_ssor())
        smo_tb_fail($sformatf("jobs %0d and %0d are of one mode", first.number, second.number));
      if (second.first_data_cycle != 0 && second.first_data_cycle < first.entry_cycle) overlapped++;
    end
    smo_tb_note($sformatf(
                "%0d of %0d exact/SSOR pairs held both slots at once",
                overlapped,
                env.sb.finished.size() / 2
                ));
    if (overlapped == 0) smo_tb_fail("no exact/SSOR pair held both slots at once");
  endfunction
endclass

// Read error in the middle of an SSOR job; the exact job after it is unaffected
class smo_tb_test_ssor_read_error extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 300_000;
  endfunction

  virtual task run();
    smo_tb_job first = env.builder.simple_job(30, 12, 8, 6, 16'h0410);
    smo_tb_job second;
    smo_tb_job third;
    smo_tb_err_rule rule;
    first.set_ssor(2, 128);
    void'(placed(first));
    second = random_job(3, 3, 8, 2);
    third  = random_job(3, 3, 8, 2);
    random_ssor(third);
    rule = new(
        first.base(
            first.iq_base
        ),
        first.base(
            first.iq_base
        ) + first.iq_span(),
        rng().range(
            6, 14
        ),
        1
    );
    env.mem.rd_rules.push_back(rule);
    env.init_block();
    env.submit(first, 0);
    env.submit(second, 0);
    env.submit(third, 0);
    env.wait_completed(3);
    if (rule.hits != 1) smo_tb_fail("the read error was never injected");
    if (env.sb.finished.size() > 0 && env.sb.finished[0].entry[7:0] != 8'd3)
      smo_tb_fail("the failing SSOR job did not end with READ_ERR");
    if (env.sb.finished.size() > 1 && env.sb.finished[1].entry[7:0] != 8'd0)
      smo_tb_fail("the exact job after the failing SSOR job did not end with OK");
  endtask
endclass

// Reset in the middle of SSOR jobs, an access in the first cycle after it, then an SSOR and an exact job
class smo_tb_test_ssor_reset extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 200_000;
    cfg.backpressure(80);
  endfunction

  // Until an SSOR job without its completion entry has read IQ samples
  task wait_ssor_data(int limit);
    for (int cycle = 0; cycle < limit; cycle++) begin
      foreach (env.sb.pending[i])
      if (env.sb.pending[i].plan.is_ssor() && !env.sb.pending[i].entry_seen &&
            env.sb.pending[i].reads[SMO_TB_REGION_IQ] > 0)
        return;
      env.regs.wait_cycles(1);
    end
    smo_tb_fail($sformatf(
                "no SSOR job read IQ samples within %0d cycles, so the reset would miss it", limit
                ));
  endtask

  virtual task run();
    smo_tb_job job;
    env.init_block();
    for (int i = 0; i < 3; i++) begin
      job = random_job(4, 4, 10, 3);
      random_ssor(job);
      env.submit(job, 0);
    end
    wait_ssor_data(50_000);
    env.regs.wait_cycles(rng().range(0, 1500));
    env.reset_block(rng().range(1, 20), 1);
    env.regs.expect_reg(SMO_REG_STATUS, 32'h1);
    env.regs.expect_reg(SMO_REG_DESC_HEAD, 32'h0);
    env.regs.expect_reg(SMO_REG_IRQ_STATUS, 32'h0);
    env.init_block();
    env.completed = 0;
    job = random_job();
    random_ssor(job);
    env.submit(job, 0);
    env.submit(random_job(), 0);
    env.wait_completed(2);
  endtask
endclass

// Random exact and SSOR jobs under backpressure
class smo_tb_test_ssor_random extends smo_tb_test;
  int jobs = 8;
  int backpressure = 70;
  int ssor_percent = 60;

  virtual function void configure(smo_tb_cfg cfg);
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("backpressure=%d", backpressure));
    void'($value$plusargs("ssor_percent=%d", ssor_percent));
    cfg.backpressure(backpressure);
    cfg.watchdog_cycles = 60_000 + 40_000 * jobs;
  endfunction

  virtual task run();
    env.init_block();
    for (int i = 0; i < jobs; i++) begin
      smo_tb_job job = random_job();
      if (rng().chance(ssor_percent)) random_ssor(job);
      env.submit(job, 0);
      if (rng().chance(30)) env.regs.wait_cycles(rng().range(0, 3000));
    end
    env.wait_completed(jobs);
  endtask
endclass

// 273 PRBs, one 8-layer 256-QAM UE, a few data symbols: exact mode, then SSOR mode on the same data
class smo_tb_test_ssor_speed extends smo_tb_test;
  int symbols = 2;
  int sweeps = 2;
  int omega_value = 128;

  virtual function void configure(smo_tb_cfg cfg);
    void'($value$plusargs("symbols=%d", symbols));
    void'($value$plusargs("ssor_sweeps=%d", sweeps));
    void'($value$plusargs("ssor_omega=%d", omega_value));
    cfg.watchdog_cycles = 1_600_000;
  endfunction

  task timed_job(smo_tb_job job, string mode_name, output longint unsigned cycles);
    longint unsigned doorbell_cycle;
    int done_before = env.completed;
    env.submit(job, 0);
    doorbell_cycle = smo_tb_cycle;
    env.wait_completed(done_before + 1);
    if (env.irq_rise_cycle < doorbell_cycle)
      smo_tb_fail($sformatf("no interrupt after the %s job", mode_name));
    cycles = env.irq_rise_cycle - doorbell_cycle;
    $display(
        "PERF speed mode=%s prbs=%0d layers=8 qam=256 data_symbols=%0d doorbell_to_irq=%0d cycles",
        mode_name, SMO_MAX_PRB, symbols, cycles);
  endtask

  function smo_tb_job speed_job();
    bit [15:0] mask = '0;
    smo_tb_job job;
    for (int l = 0; l < symbols; l++) mask[3+l] = 1'b1;
    job = env.builder.simple_job(0, SMO_MAX_PRB, 8, 8, mask);
    for (int p = 0; p < 32; p++) begin
      job.chan_shift[p] = 3;
      job.iq_shift[p] = 1;
      job.noise[p] = 32'(rng().range(200, 800));
    end
    job.llr_scale = 16'h0200;
    return job;
  endfunction

  // An SSOR job and an exact job on one doorbell, in the two job slots, with the cycles from the doorbell to
  // each completion
  task timed_pair(smo_tb_job ssor_job, smo_tb_job exact_job);
    smo_tb_sb_job sb_job;
    longint unsigned doorbell_cycle;
    longint unsigned first_cycle;
    int done_before = env.completed;
    env.queue_job(ssor_job, -1, -1, sb_job);
    env.queue_job(exact_job, -1, -1, sb_job);
    doorbell_cycle = smo_tb_cycle;
    env.doorbell();
    env.wait_completed(done_before + 1);
    first_cycle = smo_tb_cycle;
    env.wait_completed(done_before + 2);
    $display(
        "PERF pair ssor_then_exact prbs=%0d layers=8 qam=256 data_symbols=%0d ssor_done=%0d exact_done=%0d cycles",
        SMO_MAX_PRB, symbols, first_cycle - doorbell_cycle, smo_tb_cycle - doorbell_cycle);
  endtask

  virtual task run();
    smo_tb_job job;
    smo_tb_job exact_job;
    longint unsigned exact_cycles;
    longint unsigned ssor_cycles;
    job = speed_job();
    void'(placed(job));
    env.init_block();
    timed_job(job, "exact", exact_cycles);
    job.set_ssor(sweeps, omega_value);
    timed_job(job, $sformatf("ssor_sweeps%0d", sweeps), ssor_cycles);
    if ($test$plusargs("pair")) begin
      exact_job = speed_job();
      void'(placed(exact_job));
      timed_pair(job, exact_job);
    end
    if (symbols == 2 && ssor_cycles > exact_cycles)
      smo_tb_fail(
          $sformatf(
          "SSOR job took %0d cycles, exact mode %0d at 2 data symbols", ssor_cycles, exact_cycles));
  endtask
endclass

// Precoding jobs

// Base class of the precoding tests: job shapes, alpha and the checks on the grid in memory
class smo_tb_test_precode extends smo_tb_test;

  // Binary32 alpha for a channel of rms amplitude 2^15 >> shift per part and a UE SNR in dB, kept to 1 or more
  // because rule 18 rejects alpha below 1
  function bit [31:0] alpha_for(int chan_shift, real snr_db);
    real part = 32768.0 / real'(1 << chan_shift);
    real power = 2.0 * part * part / 3.0;
    real alpha = power * 10.0 ** (-snr_db / 10.0);
    return smo_tb_binary32(alpha < 1.0 ? 1.0 : alpha);
  endfunction

  function smo_tb_job precode_job(int first_prb, int prb_count, int layers, bit [15:0] symbol_mask,
                                  real snr_db = 10.0, int out_shift = 2);
    smo_tb_job job = env.builder.simple_job(first_prb, prb_count, layers, 2, symbol_mask);
    job.set_precode(alpha_for(2, snr_db), out_shift, 0);
    return job;
  endfunction

  // Random shape turned into a precoding job; qm, prb_total and llr_base stay as the shape left them
  function smo_tb_job random_precode_job(int ues_max = 4, int groups_max = 4, int prb_max = 12,
                                         int symbols_max = 3);
    smo_tb_job_shape s = shape(ues_max, groups_max, prb_max, symbols_max);
    smo_tb_job job = env.builder.random_job(s);
    int shift = int'(s.amp_shift) + 1;
    real snr_db = real'(rng().range(0, 30));
    job.set_precode(alpha_for(shift, snr_db), rng().range(0, 4), 0);
    if (rng().chance(10)) job.set_precode(job.alpha_bits(), rng().range(5, 15), 0);
    job.symbol_shift = rng().range(0, 4);
    if (s.junk_fields) begin
      job.mode[7:3] = 5'(rng().range(0, 31));
      job.omega = 8'(rng().range(0, 255));
    end
    env.builder.finalize(job, s.junk_fields);
    env.builder.write(job);
    return job;
  endfunction

  function smo_tb_job random_detect_job(bit ssor);
    smo_tb_job job = random_job();
    if (ssor) random_ssor(job);
    return job;
  endfunction

  // Bytes of the grid of a job that differ from zero, over the given ports
  function int grid_nonzero(smo_tb_job job, bit [31:0] ports);
    int count = 0;
    for (int l = 0; l < SMO_SYMBOLS; l++) begin
      if (!job.symbol_mask[l]) continue;
      foreach (job.groups[g])
      for (int prb = job.groups[g].first_prb; prb < job.groups[g].first_prb + job.groups[g].prb_count; prb++)
      for (int k = 0; k < SMO_RE_PER_PRB; k++)
      for (int p = 0; p < SMO_PORTS; p++) begin
        longint unsigned addr = job.grid_symbol_base(l) + 64'(prb) * SMO_GRID_RUN_BYTES + 128 * k + 4 * p;
        if (!ports[p]) continue;
        for (int b = 0; b < 4; b++) if (smo_mem_rd8(addr + b) != 0) count++;
      end
    end
    return count;
  endfunction

  // Layer symbol slot j of every subcarrier and symbol set to zero
  function void clear_slot(smo_tb_job job, int slot);
    for (int l = 0; l < SMO_SYMBOLS; l++) begin
      if (!job.symbol_mask[l]) continue;
      foreach (job.groups[g])
      for (int prb = job.groups[g].first_prb; prb < job.groups[g].first_prb + job.groups[g].prb_count; prb++)
      for (int k = 0; k < SMO_RE_PER_PRB; k++)
      smo_tb_wr_mem(job.base(job.iq_base) + 64'(l) * (64'(job.iq_stride) & ~64'h3F) +
                        64'(prb) * SMO_LSYM_TILE_BYTES + 32 * k + 4 * slot, 0, 4);
    end
  endfunction

  function void expect_status(int index, int status, string what);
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
endclass

// One small precoding job
class smo_tb_test_precoder_smoke extends smo_tb_test_precode;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 60_000;
  endfunction

  virtual task run();
    smo_tb_job job = precode_job(12, 2, 4, 16'h0124);
    void'(placed(job));
    env.regs.expect_reg(SMO_REG_BUILD, 32'h0001_0100 | 32'(env.precoder_build));
    env.init_block();
    env.submit(job, 0);
    env.wait_completed(1);
    expect_status(0, 0, "precoder smoke");
  endtask
endclass

// Full slot: 273 PRBs, one group of 8 layers, 14 symbols, as one UE or eight single-layer UEs
class smo_tb_test_precoder_full_slot extends smo_tb_test_precode;
  int ues = 1;
  localparam int unsigned CYCLE_LIMIT = 240_000;

  virtual function void configure(smo_tb_cfg cfg);
    void'($value$plusargs("ues=%d", ues));
    cfg.watchdog_cycles = 700_000;
  endfunction

  virtual task run();
    smo_tb_job job = precode_job(0, SMO_MAX_PRB, 8, 16'h3FFF, 20.0, 3);
    bit [31:0] array_cycles;
    bit [31:0] busy_cycles;
    bit [31:0] entry_cycles;
    longint unsigned doorbell_cycle;
    longint unsigned cycles;
    real array_share;
    if (ues == 8) begin
      job.ues.delete();
      for (int u = 0; u < 8; u++) begin
        smo_tb_ue ue = new();
        ue.n_layers = 1;
        job.ues.push_back(ue);
        job.groups[0].ue[u] = u;
      end
      job.groups[0].n_ue = 8;
    end
    job.symbol_shift = 1;
    void'(placed(job));
    env.init_block();
    env.regs.wr(SMO_REG_PERF_CTRL, 32'h1);
    env.submit(job, 0);
    doorbell_cycle = smo_tb_cycle;
    env.wait_completed(1);
    cycles = env.irq_rise_cycle - doorbell_cycle;
    env.regs.rd(SMO_REG_PERF_ARRAY, array_cycles);
    env.regs.rd(SMO_REG_PERF_BUSY, busy_cycles);
    array_share = 100.0 * real'(array_cycles) / real'(cycles);
    if (env.sb.finished.size() > 0) entry_cycles = env.sb.finished[0].entry[63:32];
    $display(
        "PERF precoder_full_slot ues=%0d doorbell_to_irq=%0d cycles (limit %0d) entry_cycles=%0d PERF_ARRAY=%0d PERF_BUSY=%0d array=%.1f%%",
        ues, cycles, CYCLE_LIMIT, entry_cycles, array_cycles, busy_cycles, array_share);
    expect_status(0, 0, "precoder full slot");
    if (cycles > CYCLE_LIMIT)
      smo_tb_fail($sformatf("precoding full slot took %0d cycles, limit %0d", cycles, CYCLE_LIMIT));
  endtask
endclass

// Two UEs with identical channel columns and a tiny alpha: both layers erased, so the grid is zero
class smo_tb_test_precoder_identical_columns extends smo_tb_test_precode;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 60_000;
  endfunction

  virtual task run();
    smo_tb_job job = precode_job(10, 3, 1, 16'h0011);
    smo_tb_ue second = new();
    smo_tb_ue third = new();
    int nonzero;
    second.n_layers = 1;
    third.n_layers = 1;
    job.ues.push_back(second);
    job.ues.push_back(third);
    job.groups[0].n_ue = 3;
    job.groups[0].ue[1] = 1;
    job.groups[0].ue[2] = 2;
    job.identical_columns = 2;
    job.set_precode(32'h3F80_0000, 0, 0);
    for (int p = 0; p < 32; p++) job.chan_shift[p] = 0;
    void'(placed(job));

    // Only the two identical layers carry symbols, so every grid byte must be zero
    clear_slot(job, 2);
    env.init_block();
    env.submit(job, 0);
    env.wait_completed(1);
    expect_status(0, 0, "identical columns");
    nonzero = grid_nonzero(job, '1);
    if (nonzero != 0)
      smo_tb_fail($sformatf(
                  "identical columns: %0d grid bytes are not zero, the erased layers must transmit zero",
                  nonzero
                  ));
  endtask
endclass

// An all-zero port beside a full-scale one: the zero port transmits zero
class smo_tb_test_precoder_zero_port extends smo_tb_test_precode;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 60_000;
  endfunction

  virtual task run();
    smo_tb_job job = precode_job(100, 4, 4, 16'h0104, 20.0, 1);
    int nonzero;
    job.zero_ports = 32'h0000_0001;
    job.full_ports = 32'h0000_0002;
    void'(placed(job));
    env.init_block();
    env.submit(job, 0);
    env.wait_completed(1);
    expect_status(0, 0, "zero port");
    nonzero = grid_nonzero(job, 32'h0000_0001);
    if (nonzero != 0) smo_tb_fail($sformatf("zero port: %0d grid bytes of port 0 are not zero", nonzero));
    if (grid_nonzero(job, 32'h0000_0002) == 0) smo_tb_fail("zero port: the full-scale port transmits nothing");
  endtask
endclass

// A 1-layer group beside an 8-layer group
class smo_tb_test_precoder_mixed_groups extends smo_tb_test_precode;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 80_000;
  endfunction

  virtual task run();
    smo_tb_job job = precode_job(20, 2, 1, 16'h0C06);
    smo_tb_group wide = new();
    for (int k = 0; k < 2; k++) begin
      smo_tb_ue ue = new();
      ue.n_layers = 4;
      job.ues.push_back(ue);
    end
    wide.first_prb = 22;
    wide.prb_count = 3;
    wide.n_ue = 2;
    wide.ue = '{1, 2, 0, 0, 0, 0, 0, 0};
    job.groups.push_back(wide);
    void'(placed(job));
    env.init_block();
    env.submit(job, 0);
    env.wait_completed(1);
    expect_status(0, 0, "mixed groups");
  endtask
endclass

// Grid base and stride chosen so that runs cross 4 KiB at many beats, with slow write responses
class smo_tb_test_precoder_grid_4k extends smo_tb_test_precode;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 200_000;
    cfg.wr_latency_min = 900;
    cfg.wr_latency_max = 2400;
    cfg.wready_pct = 70;
  endfunction

  virtual task run();
    smo_tb_job job = precode_job(3, 9, 6, 16'h2A55);
    smo_tb_sb_job sb_job;
    bit crossing_beats[int];
    longint unsigned page;
    job.set_precode(job.alpha_bits(), 2, (12 * SMO_GRID_RUN_BYTES) / 64 + 7);
    void'(placed(job));

    // Grid base 5 beats below a page
    page = (job.base(job.report_base) + 64'h1FFF) & ~64'hFFF;
    job.report_base = page - 5 * 64;
    env.builder.next_free = job.report_base + job.grid_span() + 64'h1000;

    for (int l = 0; l < SMO_SYMBOLS; l++) begin
      if (!job.symbol_mask[l]) continue;
      for (int prb = 3; prb < 12; prb++) begin
        longint unsigned start = job.grid_symbol_base(l) + 64'(prb) * SMO_GRID_RUN_BYTES;
        longint unsigned next_page = (start | 64'hFFF) + 1;
        if (next_page < start + SMO_GRID_RUN_BYTES) crossing_beats[int'((next_page - start) / 64)] = 1;
      end
    end
    smo_tb_note($sformatf("grid runs cross 4 KiB after %0d different beat counts", crossing_beats.num()));
    if (crossing_beats.num() < 4)
      smo_tb_fail($sformatf("only %0d crossing positions, the stimulus misses its aim", crossing_beats.num()));

    env.init_block();
    env.queue_job(job, 0, -1, sb_job);
    env.doorbell();
    env.wait_completed(1);
    expect_status(0, 0, "grid across 4 KiB");
    if (sb_job.entry_cycle != 0 && sb_job.entry_cycle <= sb_job.last_response_cycle)
      smo_tb_fail($sformatf(
                  "completion entry at cycle %0d, last grid write response at %0d",
                  sb_job.entry_cycle,
                  sb_job.last_response_cycle
                  ));
  endtask
endclass

// Validation rules of precoding jobs: 18 alpha, 19 SSOR bit, 20 grid stride, and the rules a precoding job skips
class smo_tb_test_precoder_rule extends smo_tb_test_precode;
  int rule = 18;

  virtual function void configure(smo_tb_cfg cfg);
    void'($value$plusargs("rule=%d", rule));
    cfg.watchdog_cycles = 200_000;
  endfunction

  function smo_tb_job base_job();
    smo_tb_job job = precode_job(8, 4, 2, 16'h0101);
    smo_tb_ue other = new();
    smo_tb_group group = new();
    other.n_layers = 3;
    job.ues.push_back(other);
    group.first_prb = 20;
    group.prb_count = 2;
    group.n_ue = 2;
    group.ue = '{1, 0, 0, 0, 0, 0, 0, 0};
    job.groups.push_back(group);
    return job;
  endfunction

  task run_job(smo_tb_job job, int status, int detail);
    env.builder.write(job);
    env.submit(job, status, detail);
  endtask

  virtual task run();
    smo_tb_job job;
    int count = 0;
    int span_units = (22 * SMO_GRID_RUN_BYTES) / 64;
    bit [31:0] bad_alpha[7] = '{
        32'h0000_0000,
        32'hBF80_0000,
        32'h7F80_0000,
        32'h7FC0_0001,
        32'h0000_0400,
        32'h3F7F_FFFF,
        32'h5F80_0000
    };
    bit [31:0] edge_alpha[2] = '{32'h3F80_0000, 32'h5F7F_FFFF};
    env.init_block();
    case (rule)
      18: begin
        foreach (bad_alpha[i]) begin
          job = base_job();
          job.set_precode(bad_alpha[i], 0, span_units);
          env.builder.finalize(job);
          run_job(job, 1, 18);
          count++;
        end

        // 1.0 and the largest binary32 below 2^64 are the ends of the range
        foreach (edge_alpha[i]) begin
          job = base_job();
          job.set_precode(edge_alpha[i], 0, span_units);
          env.builder.finalize(job);
          run_job(job, 0, 0);
          count++;
        end
      end
      19: begin
        job = base_job();
        env.builder.finalize(job);
        job.mode = 8'h25;
        job.omega = 8'd128;
        run_job(job, 1, 19);

        // Sweeps 0 and omega 0 as well: rule 14, 15 or 19 may be reported
        job = base_job();
        env.builder.finalize(job);
        job.mode = 8'h05;
        job.omega = 8'd0;
        run_job(job, 1, -1);
        count += 2;
      end
      20: begin
        job = base_job();
        job.set_precode(job.alpha_bits(), 1, span_units - 1);
        env.builder.finalize(job);
        job.llr_scale = 16'(span_units - 1);
        run_job(job, 1, 20);
        job = base_job();
        job.set_precode(job.alpha_bits(), 1, span_units);
        env.builder.finalize(job);
        job.llr_scale = 16'(span_units);
        run_job(job, 0, 0);
        job = base_job();
        job.symbol_mask = 16'h0200;
        job.set_precode(job.alpha_bits(), 1, 0);
        env.builder.finalize(job);
        job.llr_scale = 16'h0;
        run_job(job, 0, 0);
        count += 3;
      end
      default: begin
        // Bad qm and prb_total are not checked in a precoding job
        job = base_job();
        env.builder.finalize(job);
        set_ue(job.ues[1], job.ues[1].n_layers, '{3, 0, 9, 0, 0, 0, 0, 0});
        job.ues[0].prb_total = 7;
        job.ues[1].prb_total = 0;
        run_job(job, 0, 0);
        count++;
      end
    endcase

    // A good precoding job behind them
    job = base_job();
    env.builder.finalize(job);
    run_job(job, 0, 0);
    count++;
    env.wait_completed(count);
    foreach (env.sb.finished[i]) begin
      smo_tb_sb_job done = env.sb.finished[i];
      if (done.model_status == 1 &&
          done.reads[SMO_TB_REGION_CHAN] + done.reads[SMO_TB_REGION_IQ] + done.reads[SMO_TB_REGION_NOISE] != 0)
        smo_tb_fail($sformatf("rejected job %0d read data", done.number));
    end
  endtask
endclass

// Detection (exact and SSOR) and precoding jobs alternating in a small ring, doorbells back to back
class smo_tb_test_precoder_mixed_ring extends smo_tb_test_precode;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 500_000;
    cfg.fast_memory();
  endfunction

  virtual task run();
    int jobs = 12;
    int shared = 0;
    env.desc_log2 = 2;
    env.cpl_log2  = 2;
    env.init_block();
    for (int i = 0; i < jobs; i++) begin
      smo_tb_sb_job sb_job;
      smo_tb_job job;
      if (i % 2 == 1) job = random_precode_job(3, 2, 5, 2);
      else job = random_detect_job(i % 4 == 2);
      env.queue_job(job, 0, -1, sb_job);
      env.doorbell();
    end
    env.wait_completed(jobs);

    // Both slots held jobs of both directions: the next descriptor was read before the entry of the job before it
    for (int k = 0; k + 1 < env.sb.finished.size(); k++) begin
      smo_tb_sb_job first = env.sb.finished[k];
      smo_tb_sb_job second = env.sb.finished[k+1];
      if (first.precode() == second.precode())
        smo_tb_fail($sformatf("jobs %0d and %0d are of one direction", first.number, second.number));
      if (second.desc_read_cycle != 0 && second.desc_read_cycle < first.entry_cycle) shared++;
    end
    smo_tb_note($sformatf(
                "%0d of %0d neighbouring jobs of both directions were held at once",
                shared,
                env.sb.finished.size() - 1
                ));
    if (shared == 0) smo_tb_fail("no job was fetched while a job of the other direction was held");
  endtask
endclass

// A precoding job right after a detection job whose noise table spans 30 dB
class smo_tb_test_precoder_after_uneven_noise extends smo_tb_test_precode;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 150_000;
  endfunction

  virtual task run();
    smo_tb_job detect = env.builder.simple_job(40, 3, 8, 4, 16'h0110);
    smo_tb_job precode = precode_job(40, 3, 8, 16'h0110);
    for (int p = 0; p < 32; p++) detect.noise[p] = (p % 2 == 0) ? 32'd40 : 32'd40_000;
    void'(placed(detect));
    void'(placed(precode));
    env.init_block();
    env.submit(detect, 0);
    env.submit(precode, 0);
    env.wait_completed(2);
    expect_status(0, 0, "uneven noise");
    expect_status(1, 0, "uneven noise");
  endtask
endclass

// Read errors on the channel and on the layer symbols of precoding jobs
class smo_tb_test_precoder_read_error extends smo_tb_test_precode;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 400_000;
  endfunction

  virtual task run();
    smo_tb_job chan_job = precode_job(30, 10, 8, 16'h0410);
    smo_tb_job symbol_job = precode_job(50, 10, 5, 16'h3003);
    smo_tb_job between;
    smo_tb_job after;
    smo_tb_err_rule chan_rule;
    smo_tb_err_rule symbol_rule;
    void'(placed(chan_job));
    void'(placed(symbol_job));
    between = random_precode_job(3, 3, 8, 2);
    after = random_precode_job(3, 3, 8, 2);
    chan_rule = new(chan_job.base(chan_job.chan_base),
                    chan_job.base(chan_job.chan_base) + 64'(SMO_MAX_PRB) * SMO_CHAN_PRB_BYTES,
                    rng().range(3, 6), 1);
    symbol_rule = new(symbol_job.base(symbol_job.iq_base), symbol_job.base(symbol_job.iq_base) + symbol_job.iq_span(),
                      rng().range(8, 20), 1);
    env.mem.rd_rules.push_back(chan_rule);
    env.mem.rd_rules.push_back(symbol_rule);
    env.init_block();
    env.submit(chan_job, 0);
    env.submit(between, 0);
    env.submit(symbol_job, 0);
    env.submit(after, 0);
    env.wait_completed(4);
    if (chan_rule.hits != 1) smo_tb_fail("the channel read error was never injected");
    if (symbol_rule.hits != 1) smo_tb_fail("the layer symbol read error was never injected");
    expect_status(0, 3, "channel read error");
    expect_status(1, 0, "job after the channel read error");
    expect_status(2, 3, "layer symbol read error");
    expect_status(3, 0, "job after the layer symbol read error");
  endtask
endclass

// SLVERR on a grid write: WRITE_ERROR, and the job still writes its whole grid
class smo_tb_test_precoder_write_error extends smo_tb_test_precode;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 300_000;
  endfunction

  virtual task run();
    smo_tb_job failing = precode_job(60, 6, 3, 16'h0881);
    smo_tb_job after;
    smo_tb_err_rule rule;
    void'(placed(failing));
    after = random_precode_job(3, 3, 8, 2);
    rule = new(failing.base(failing.report_base), failing.base(failing.report_base) + failing.grid_span(),
               rng().range(2, 20), 1);
    env.mem.wr_rules.push_back(rule);
    env.init_block();
    env.submit(failing, 0);
    env.submit(after, 0);
    env.wait_completed(2);
    if (rule.hits != 1) smo_tb_fail("the grid write error was never injected");
    expect_status(0, 4, "grid write error");
    expect_status(1, 0, "job after the grid write error");
  endtask
endclass

// Read errors on the descriptor, UE table and both passes of the group table of precoding jobs
class smo_tb_test_precoder_fetch_error extends smo_tb_test_precode;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 300_000;
  endfunction

  virtual task run();
    smo_tb_job jobs[5];
    smo_tb_err_rule rule;
    for (int i = 0; i < 5; i++) jobs[i] = random_precode_job(5, 6, 12, 2);
    env.init_block();
    rule = new(env.desc_base, env.desc_base + 64, 0, 1);
    env.mem.rd_rules.push_back(rule);
    rule = new(jobs[1].base(jobs[1].ue_base), jobs[1].base(jobs[1].ue_base) + 64, 0, 1);
    env.mem.rd_rules.push_back(rule);
    rule = new(jobs[2].base(jobs[2].group_base), jobs[2].base(jobs[2].group_base) + 64, 0, 1);
    env.mem.rd_rules.push_back(rule);
    rule = new(jobs[3].base(jobs[3].group_base), jobs[3].base(jobs[3].group_base) + 64, 1, 1);
    env.mem.rd_rules.push_back(rule);
    for (int i = 0; i < 5; i++) env.submit(jobs[i], 0);
    env.wait_completed(5);
    foreach (env.mem.rd_rules[i])
      if (env.mem.rd_rules[i].hits != 1) smo_tb_fail($sformatf("read error rule %0d never hit", i));
    for (int i = 0; i < 4; i++) expect_status(i, 2, "fetch error");
    expect_status(4, 0, "job after the fetch errors");
  endtask
endclass

// Reset while a precoding job reads its layer symbols, an access in the first cycle after it, then clean jobs
class smo_tb_test_precoder_reset extends smo_tb_test_precode;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 300_000;
    cfg.backpressure(80);
  endfunction

  task wait_precode_data(int limit);
    for (int cycle = 0; cycle < limit; cycle++) begin
      foreach (env.sb.pending[i])
      if (env.sb.pending[i].precode() && !env.sb.pending[i].entry_seen &&
            env.sb.pending[i].reads[SMO_TB_REGION_IQ] > 0)
        return;
      env.regs.wait_cycles(1);
    end
    smo_tb_fail($sformatf("no precoding job read layer symbols within %0d cycles, so the reset would miss it",
                          limit));
  endtask

  virtual task run();
    env.init_block();
    env.submit(random_detect_job(0), 0);
    for (int i = 0; i < 2; i++) env.submit(random_precode_job(4, 4, 10, 3), 0);
    wait_precode_data(80_000);
    env.regs.wait_cycles(rng().range(0, 1500));
    env.reset_block(rng().range(1, 20), 1);
    env.regs.expect_reg(SMO_REG_STATUS, 32'h1);
    env.regs.expect_reg(SMO_REG_DESC_HEAD, 32'h0);
    env.regs.expect_reg(SMO_REG_IRQ_STATUS, 32'h0);
    env.init_block();
    env.completed = 0;
    env.submit(random_precode_job(), 0);
    env.submit(random_detect_job(1), 0);
    env.submit(random_precode_job(), 0);
    env.wait_completed(3);
  endtask
endclass

// Random jobs of both directions and both detection modes under backpressure on every channel
class smo_tb_test_precoder_random extends smo_tb_test_precode;
  int jobs = 10;
  int backpressure = 70;

  virtual function void configure(smo_tb_cfg cfg);
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("backpressure=%d", backpressure));
    cfg.backpressure(backpressure);
    cfg.watchdog_cycles = 80_000 + 50_000 * jobs;
  endfunction

  // The uplink build completes every precoding job UNSUPPORTED with detail 1
  virtual task run();
    env.init_block();
    for (int i = 0; i < jobs; i++) begin
      smo_tb_job job;
      bit precode = rng().chance(50);
      if (precode) job = random_precode_job();
      else job = random_detect_job(rng().chance(40));
      if (precode && !env.precoder_build) env.submit(job, 5, 1);
      else env.submit(job, 0);
      if (rng().chance(30)) env.regs.wait_cycles(rng().range(0, 3000));
    end
    env.wait_completed(jobs);
  endtask
endclass

// The precoding checks of the scoreboard against bursts made up from the model, with no traffic from the block
class smo_tb_test_precoder_scoreboard extends smo_tb_test_precode;
  int problems;

  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 20_000;
  endfunction

  // Runs one check and expects the scoreboard to report `expected` mismatches for it
  function void expect_mismatches(int expected, int count_before, string what);
    int seen = int'(smo_tb_fail_count) - count_before;
    if ((expected == 0) != (seen == 0)) begin
      problems++;
      $display("scoreboard selftest: %s gave %0d mismatches, expected %s", what, seen,
               expected == 0 ? "none" : "some");
    end else $display("scoreboard selftest: %s ok (%0d mismatches)", what, seen);
  endfunction

  function smo_tb_wr_burst grid_burst(longint unsigned addr, int len);
    smo_tb_wr_burst burst = new();
    burst.addr = addr;
    burst.len  = len;
    burst.resp = SMO_AXI_RESP_OKAY;
    return burst;
  endfunction

  function smo_beat_t model_beat(longint unsigned addr);
    smo_beat_t data = '0;
    for (int b = 0; b < 64; b++) begin
      byte unsigned value;
      void'(smo_model_expect(longint'(addr + b), value));
      data[8*b+:8] = value;
    end
    return data;
  endfunction

  virtual task run();
    smo_tb_job job = precode_job(2, 3, 4, 16'h0006);
    smo_tb_sb_job sb_job;
    smo_tb_wr_burst burst;
    longint unsigned run_start;
    longint unsigned page;
    smo_beat_t data;
    int count_before;
    job.set_precode(job.alpha_bits(), 1, 0);
    void'(placed(job));
    job.set_precode(job.alpha_bits(), 1, 2 * (5 * SMO_GRID_RUN_BYTES) / 64);

    // The run of PRB 2 in symbol 1 starts 4 beats below a page
    page = (job.base(job.report_base) + job.grid_stride_bytes() + 64'h1FFF) & ~64'hFFF;
    job.report_base = page - 4 * 64 - 64'(2) * SMO_GRID_RUN_BYTES - job.grid_stride_bytes();
    env.builder.next_free = job.report_base + job.grid_span() + 64'h1000;
    job.write_desc(env.desc_base);
    env.sb.set_rings(env.desc_base, env.desc_log2, env.cpl_base, env.cpl_log2);
    sb_job = env.sb.add_job(env.desc_base, 0, 0, 0);
    run_start = job.grid_symbol_base(1) + 64'(2) * SMO_GRID_RUN_BYTES;

    // Bursts of the first run: 4 beats to the page, then 16 and 4
    count_before = int'(smo_tb_fail_count);
    env.sb.on_write_burst(grid_burst(run_start, 3));
    expect_mismatches(0, count_before, "burst up to the 4 KiB boundary");
    count_before = int'(smo_tb_fail_count);
    env.sb.on_write_burst(grid_burst(run_start + 4 * 64, 15));
    expect_mismatches(0, count_before, "16-beat burst after the boundary");
    count_before = int'(smo_tb_fail_count);
    env.sb.on_write_burst(grid_burst(run_start, 15));
    expect_mismatches(1, count_before, "16-beat burst across 4 KiB");
    count_before = int'(smo_tb_fail_count);
    env.sb.on_write_burst(grid_burst(run_start + 4 * 64, 19));
    expect_mismatches(1, count_before, "20-beat burst");
    count_before = int'(smo_tb_fail_count);
    env.sb.on_write_burst(grid_burst(run_start + 20 * 64, 2));
    expect_mismatches(1, count_before, "last burst one beat short");
    count_before = int'(smo_tb_fail_count);
    env.sb.on_write_burst(grid_burst(job.grid_symbol_base(0) + 64'(2) * SMO_GRID_RUN_BYTES, 3));
    expect_mismatches(1, count_before, "burst into a symbol outside the mask");

    // Beats against the model
    burst = grid_burst(run_start + 4 * 64, 15);
    burst.region = SMO_TB_REGION_GRID;
    burst.job_index = sb_job.number;
    data = model_beat(run_start + 4 * 64);
    count_before = int'(smo_tb_fail_count);
    env.sb.on_write_beat(burst, run_start + 4 * 64, data, '1);
    expect_mismatches(0, count_before, "grid beat equal to the model");
    data = model_beat(run_start + 5 * 64);
    data[8*17+:8] ^= 8'h01;
    count_before = int'(smo_tb_fail_count);
    env.sb.on_write_beat(burst, run_start + 5 * 64, data, '1);
    expect_mismatches(1, count_before, "grid beat with one bit changed");
    data = model_beat(run_start + 6 * 64);
    count_before = int'(smo_tb_fail_count);
    env.sb.on_write_beat(burst, run_start + 6 * 64, data, {32'h0, 32'hFFFF_FFFF});
    expect_mismatches(1, count_before, "grid beat with half its strobes");
    data = model_beat(run_start + 4 * 64);
    count_before = int'(smo_tb_fail_count);
    env.sb.on_write_beat(burst, run_start + 4 * 64, data, '1);
    expect_mismatches(1, count_before, "grid beat written twice");
    if (sb_job.llr_bytes_seen != 64 * 3 + 32)
      begin
        problems++;
        $display("scoreboard selftest: %0d grid bytes counted, expected 224", sb_job.llr_bytes_seen);
      end

    // The mismatches above were meant; only the selftest's own verdict counts
    env.sb.reset();
    smo_tb_fail_count = 0;
    smo_tb_first_fail = "";
    if (problems != 0) smo_tb_fail($sformatf("scoreboard selftest: %0d checks did not behave", problems));
  endtask
endclass

// Alpha across the range of rule 18, one job each
class smo_tb_test_precoder_alpha_range extends smo_tb_test_precode;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 200_000;
  endfunction

  virtual task run();
    bit [31:0] alphas[6] = '{32'h3F80_0000, 32'h3FC0_0000, 32'h4980_0000, 32'h5380_0000, 32'h5F00_0000, 32'h5F7F_FFFF};
    env.init_block();
    foreach (alphas[i]) begin
      smo_tb_job job = precode_job(60 + 3 * i, 2, 1 + i, 16'h0041);
      job.set_precode(alphas[i], 0, 0);
      void'(placed(job));
      env.submit(job, 0);
    end
    env.wait_completed(6);
    foreach (alphas[i]) expect_status(i, 0, $sformatf("alpha %08h", alphas[i]));
  endtask
endclass

// Precoding jobs stopped by a fetch error before their first PRB, each followed by a job of the other
// direction. One group per stopped job, so the failing group read is the only beat of its burst.
class smo_tb_test_precoder_fetch_error_no_prb extends smo_tb_test_precode;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 300_000;
  endfunction

  virtual task run();
    smo_tb_job jobs[6];
    smo_tb_err_rule rule;
    jobs[0] = random_precode_job(3, 3, 8, 2);
    jobs[1] = placed(precode_job(20, 6, 4, 16'h0104));
    jobs[2] = random_detect_job(0);
    jobs[3] = placed(precode_job(40, 3, 8, 16'h2001));
    jobs[4] = placed(precode_job(70, 2, 2, 16'h0010));
    jobs[5] = random_detect_job(1);
    env.init_block();

    // Second pass of the group table, the one that feeds the PRB commands
    foreach (jobs[i]) begin
      if (i != 1 && i != 4) continue;
      rule = new(jobs[i].base(jobs[i].group_base), jobs[i].base(jobs[i].group_base) + 64, 1, 1);
      env.mem.rd_rules.push_back(rule);
    end
    foreach (jobs[i]) env.submit(jobs[i], 0);
    env.wait_completed(6);

    foreach (env.mem.rd_rules[i])
      if (env.mem.rd_rules[i].hits != 1) smo_tb_fail($sformatf("read error rule %0d never hit", i));
    if (jobs[1].groups.size() != 1 || jobs[4].groups.size() != 1)
      smo_tb_fail("a stopped job has more than one group");
    expect_status(0, 0, "precoding job before");
    expect_status(1, 2, "precoding job stopped before its first PRB");
    expect_status(2, 0, "detection job after it");
    expect_status(3, 0, "precoding job after the detection job");
    expect_status(4, 2, "second precoding job stopped before its first PRB");
    expect_status(5, 0, "SSOR detection job after it");
  endtask
endclass

// Choose the test by name
function automatic smo_tb_test smo_tb_make_test(string name);
  smo_tb_test_smoke smoke;
  smo_tb_test_random random;
  smo_tb_test_full_slot full_slot;
  smo_tb_test_identical_columns identical_columns;
  smo_tb_test_mixed_groups mixed_groups;
  smo_tb_test_zero_port zero_port;
  smo_tb_test_ring_wrap ring_wrap;
  smo_tb_test_multi_group multi_group;
  smo_tb_test_desc_rule desc_rule;
  smo_tb_test_read_error read_error;
  smo_tb_test_fetch_error fetch_error;
  smo_tb_test_write_error write_error;
  smo_tb_test_cpl_full cpl_full;
  smo_tb_test_cpl_write_error cpl_write_error;
  smo_tb_test_reset_traffic reset_traffic;
  smo_tb_test_regs regs;
  smo_tb_test_ring_error ring_error;
  smo_tb_test_case case_image;
  smo_tb_test_ssor_smoke ssor_smoke;
  smo_tb_test_ssor_mode_change ssor_mode_change;
  smo_tb_test_ssor_read_error ssor_read_error;
  smo_tb_test_ssor_reset ssor_reset;
  smo_tb_test_ssor_random ssor_random;
  smo_tb_test_ssor_speed ssor_speed;
  smo_tb_test_precoder_smoke precoder_smoke;
  smo_tb_test_precoder_full_slot precoder_full_slot;
  smo_tb_test_precoder_identical_columns precoder_identical_columns;
  smo_tb_test_precoder_zero_port precoder_zero_port;
  smo_tb_test_precoder_mixed_groups precoder_mixed_groups;
  smo_tb_test_precoder_grid_4k precoder_grid_4k;
  smo_tb_test_precoder_rule precoder_rule;
  smo_tb_test_precoder_mixed_ring precoder_mixed_ring;
  smo_tb_test_precoder_after_uneven_noise precoder_after_uneven_noise;
  smo_tb_test_precoder_read_error precoder_read_error;
  smo_tb_test_precoder_write_error precoder_write_error;
  smo_tb_test_precoder_fetch_error precoder_fetch_error;
  smo_tb_test_precoder_fetch_error_no_prb precoder_fetch_error_no_prb;
  smo_tb_test_precoder_reset precoder_reset;
  smo_tb_test_precoder_random precoder_random;
  smo_tb_test_precoder_scoreboard precoder_scoreboard;
  smo_tb_test_precoder_alpha_range precoder_alpha_range;
  case (name)
    "smoke": begin
      smoke = new();
      return smoke;
    end
    "random": begin
      random = new();
      return random;
    end
    "full_slot": begin
      full_slot = new();
      return full_slot;
    end
    "identical_columns": begin
      identical_columns = new();
      return identical_columns;
    end
    "mixed_groups": begin
      mixed_groups = new();
      return mixed_groups;
    end
    "zero_port": begin
      zero_port = new();
      return zero_port;
    end
    "ring_wrap": begin
      ring_wrap = new();
      return ring_wrap;
    end
    "multi_group": begin
      multi_group = new();
      return multi_group;
    end
    "desc_rule": begin
      desc_rule = new();
      return desc_rule;
    end
    "read_error": begin
      read_error = new();
      return read_error;
    end
    "fetch_error": begin
      fetch_error = new();
      return fetch_error;
    end
    "write_error": begin
      write_error = new();
      return write_error;
    end
    "cpl_full": begin
      cpl_full = new();
      return cpl_full;
    end
    "cpl_write_error": begin
      cpl_write_error = new();
      return cpl_write_error;
    end
    "reset_traffic": begin
      reset_traffic = new();
      return reset_traffic;
    end
    "regs": begin
      regs = new();
      return regs;
    end
    "ring_error": begin
      ring_error = new();
      return ring_error;
    end
    "case": begin
      case_image = new();
      return case_image;
    end
    "ssor_smoke": begin
      ssor_smoke = new();
      return ssor_smoke;
    end
    "ssor_mode_change": begin
      ssor_mode_change = new();
      return ssor_mode_change;
    end
    "ssor_read_error": begin
      ssor_read_error = new();
      return ssor_read_error;
    end
    "ssor_reset": begin
      ssor_reset = new();
      return ssor_reset;
    end
    "ssor_random": begin
      ssor_random = new();
      return ssor_random;
    end
    "ssor_speed": begin
      ssor_speed = new();
      return ssor_speed;
    end
    "precoder_smoke": begin
      precoder_smoke = new();
      return precoder_smoke;
    end
    "precoder_full_slot": begin
      precoder_full_slot = new();
      return precoder_full_slot;
    end
    "precoder_identical_columns": begin
      precoder_identical_columns = new();
      return precoder_identical_columns;
    end
    "precoder_zero_port": begin
      precoder_zero_port = new();
      return precoder_zero_port;
    end
    "precoder_mixed_groups": begin
      precoder_mixed_groups = new();
      return precoder_mixed_groups;
    end
    "precoder_grid_4k": begin
      precoder_grid_4k = new();
      return precoder_grid_4k;
    end
    "precoder_rule": begin
      precoder_rule = new();
      return precoder_rule;
    end
    "precoder_mixed_ring": begin
      precoder_mixed_ring = new();
      return precoder_mixed_ring;
    end
    "precoder_after_uneven_noise": begin
      precoder_after_uneven_noise = new();
      return precoder_after_uneven_noise;
    end
    "precoder_read_error": begin
      precoder_read_error = new();
      return precoder_read_error;
    end
    "precoder_write_error": begin
      precoder_write_error = new();
      return precoder_write_error;
    end
    "precoder_fetch_error": begin
      precoder_fetch_error = new();
      return precoder_fetch_error;
    end
    "precoder_fetch_error_no_prb": begin
      precoder_fetch_error_no_prb = new();
      return precoder_fetch_error_no_prb;
    end
    "precoder_reset": begin
      precoder_reset = new();
      return precoder_reset;
    end
    "precoder_random": begin
      precoder_random = new();
      return precoder_random;
    end
    "precoder_scoreboard": begin
      precoder_scoreboard = new();
      return precoder_scoreboard;
    end
    "precoder_alpha_range": begin
      precoder_alpha_range = new();
      return precoder_alpha_range;
    end
    default: return null;
  endcase
endfunction
