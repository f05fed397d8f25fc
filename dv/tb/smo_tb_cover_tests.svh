// Directed tests for cover points that the other tests of make coverage leave open

// Every layer class and modulation mix in exact and SSOR mode, every SSOR sweep count against five omega
// ranges, identical columns in SSOR mode, and in the precoder build a precoding job of every layer class and one
// with identical columns
class smo_tb_test_prb_mix extends smo_tb_test_precode;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 800_000;
  endfunction

  // One UE per group and one PRB per group; mix 0 to 3 is one modulation, 4 cycles through all four
  function smo_tb_job mix_job(int layer_counts[$], int mixes[$]);
    smo_tb_job job = env.builder.simple_job(0, 1, 1, 2, 16'h0001);
    job.ues.delete();
    job.groups.delete();
    foreach (layer_counts[g]) begin
      smo_tb_ue ue = new();
      smo_tb_group group = new();
      ue.n_layers = layer_counts[g];
      for (int v = 0; v < 8; v++)
      ue.qm[v] = (v >= ue.n_layers) ? 0 : (mixes[g] == 4) ? 2 + 2 * (v % 4) : 2 + 2 * mixes[g];
      group.first_prb = 2 * g;
      group.prb_count = 1;
      group.n_ue = 1;
      group.ue = '{g, 0, 0, 0, 0, 0, 0, 0};
      job.ues.push_back(ue);
      job.groups.push_back(group);
    end
    return job;
  endfunction

  // Layer classes 1 to 5-7 in one job and eight layers in another, so that no job exceeds 64 UE layers
  task submit_mixes(bit ssor);
    int layer_counts[$];
    int mixes[$];
    smo_tb_job job;
    int fewer[4] = '{2, 3, 5, 6};
    int more[4] = '{2, 4, 6, 7};
    for (int mix = 0; mix < 4; mix++) begin
      layer_counts.push_back(1);
      mixes.push_back(mix);
    end
    for (int c = 0; c < 3; c++) begin
      for (int mix = 0; mix < 5; mix++) begin
        layer_counts.push_back((mix % 2 == 0) ? fewer[c] : more[c]);
        mixes.push_back(mix);
      end
    end
    job = mix_job(layer_counts, mixes);
    if (ssor) job.set_ssor(2, 128);
    env.submit(placed(job), 0);
    layer_counts.delete();
    mixes.delete();
    for (int mix = 0; mix < 5; mix++) begin
      layer_counts.push_back(8);
      mixes.push_back(mix);
    end
    job = mix_job(layer_counts, mixes);
    if (ssor) job.set_ssor(3, 192);
    env.submit(placed(job), 0);
  endtask

  virtual task run();
    int omegas[5] = '{40, 96, 128, 176, 224};
    int jobs = 0;
    env.init_block();
    submit_mixes(0);
    submit_mixes(1);
    jobs += 4;
    for (int sweeps = 1; sweeps <= 4; sweeps++) begin
      foreach (omegas[k]) begin
        smo_tb_job job = env.builder.simple_job(10 + k, 1, 2, 2, 16'h0001);
        job.set_ssor(sweeps, omegas[k]);
        env.submit(placed(job), 0);
        jobs++;
      end
    end
    // Identical columns and little noise erase layers in SSOR mode too
    begin
      smo_tb_job job = env.builder.simple_job(60, 2, 1, 4, 16'h0001);
      smo_tb_ue  second = new();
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
      job.set_ssor(2, 128);
      env.submit(placed(job), 0);
      jobs++;
    end
    if (env.precoder_build) begin
      int layers[5] = '{1, 2, 3, 6, 8};
      smo_tb_ue twin;
      smo_tb_job job = precode_job(40, 1, 1, 16'h0001);
      job.groups.delete();
      job.ues.delete();
      foreach (layers[g]) begin
        smo_tb_ue ue = new();
        smo_tb_group group = new();
        ue.n_layers = layers[g];
        group.first_prb = 40 + g;
        group.prb_count = 1;
        group.n_ue = 1;
        group.ue = '{g, 0, 0, 0, 0, 0, 0, 0};
        job.ues.push_back(ue);
        job.groups.push_back(group);
      end
      env.submit(placed(job), 0);
      jobs++;

      // Identical full-scale columns with alpha 1.0, so that rounding takes some pivots below alpha
      job = precode_job(50, 12, 1, 16'h0001);
      twin = new();
      twin.n_layers = 1;
      job.ues.push_back(twin);
      job.groups[0].n_ue = 2;
      job.groups[0].ue[1] = 1;
      job.identical_columns = 2;
      job.set_precode(32'h3F80_0000, 0, 0);
      for (int p = 0; p < 32; p++) job.chan_shift[p] = 0;
      env.submit(placed(job), 0);
      jobs++;
    end
    env.wait_completed(jobs);
  endtask
endclass

// A read error on the channel of an exact-mode job; the job after it completes OK
class smo_tb_test_read_error_channel extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 300_000;
  endfunction

  virtual task run();
    smo_tb_job first = env.builder.simple_job(30, 6, 4, 4, 16'h0410);
    smo_tb_job second;
    smo_tb_err_rule rule;
    longint unsigned low;
    void'(placed(first));
    second = random_job(3, 3, 8, 2);
    low = first.base(first.chan_base) + 30 * SMO_CHAN_PRB_BYTES;
    rule = new(low, low + 6 * SMO_CHAN_PRB_BYTES, rng().range(1, 3), 1);
    env.mem.rd_rules.push_back(rule);
    env.init_block();
    env.submit(first, 0);
    env.submit(second, 0);
    env.wait_completed(2);
    if (rule.hits != 1) smo_tb_fail("the read error was never injected");
    if (env.sb.finished.size() > 0 && env.sb.finished[0].entry[7:0] != 8'd3)
      smo_tb_fail("the job with the channel read error did not end with READ_ERR");
    if (env.sb.finished.size() > 1 && env.sb.finished[1].entry[7:0] != 8'd0)
      smo_tb_fail("the job after the channel read error did not end with OK");
  endtask
endclass

// A completion ring of two: entries that wrap it and fill it for jobs rung one at a time
class smo_tb_test_ring_alone extends smo_tb_test;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 200_000;
    cfg.fast_memory();
  endfunction

  task wait_entries(int count);
    for (int cycle = 0; cycle < 50_000; cycle++) begin
      if (env.sb.entries_written >= count) return;
      env.regs.wait_cycles(1);
    end
    smo_tb_fail($sformatf(
                "%0d completion entries written, expected %0d", env.sb.entries_written, count));
  endtask

  virtual task run();
    env.cpl_log2 = 1;
    env.init_block();
    for (int i = 0; i < 3; i++) begin
      env.submit(random_job(2, 2, 3, 1), 0);
      env.wait_completed(i + 1);
    end

    // Software stops reading the ring, so the next two entries fill it
    env.service_enabled = 0;
    env.set_irq_enable(4'h0);
    env.submit(random_job(2, 2, 3, 1), 0);
    wait_entries(4);
    env.submit(random_job(2, 2, 3, 1), 0);
    wait_entries(5);
    env.set_irq_enable(4'hF);
    env.service_enabled = 1;
    env.wait_completed(5);
  endtask
endclass

// Resets in busy units, with fast memory so that the units rather than the reads set the pace. An SSOR job with
// an exact job behind it is reset once it has written LLRs, while the array and the demapper work, and again once
// it has written its first report, while smo_sinr works. In the precoder build a precoding job is reset once it
// has written grid beats.
class smo_tb_test_reset_busy extends smo_tb_test_precode;
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 400_000;
    cfg.fast_memory();
  endfunction

  task wait_output(smo_tb_sb_job job, bit report, int limit);
    for (int cycle = 0; cycle < limit; cycle++) begin
      if (report ? job.report_bytes_seen > 0 : job.llr_bytes_seen > 0) return;
      env.regs.wait_cycles(1);
    end
    smo_tb_fail($sformatf("job %0d wrote nothing within %0d cycles", job.number, limit));
  endtask

  task reset_after(bit report);
    smo_tb_sb_job first;
    smo_tb_sb_job second;
    smo_tb_job job;
    env.init_block();
    if (env.precoder_build) begin
      env.queue_job(placed(precode_job(20, 12, 8, 16'h3FFF)), 0, -1, first);
    end else begin
      job = placed(env.builder.simple_job(20, 12, 8, 6, 16'h0421));
      job.set_ssor(2, 128);
      env.queue_job(job, 0, -1, first);
      env.queue_job(placed(env.builder.simple_job(40, 12, 4, 4, 16'h0421)), 0, -1, second);
    end
    env.doorbell();
    wait_output(first, report, 100_000);
    if (!report) env.regs.wait_cycles(rng().range(0, 200));
    env.reset_block(rng().range(1, 20), 1);
  endtask

  virtual task run();
    reset_after(0);
    if (!env.precoder_build) reset_after(1);
    env.init_block();
    env.completed = 0;
    env.submit(random_job(), 0);
    env.wait_completed(1);
  endtask
endclass

// Read and write traffic at its limits: eight single-layer 256-QAM UEs over 24 PRBs and 12 data symbols, and in
// the precoder build a precoding job of eight layers over 24 PRBs and 14 symbols, with slow memory
class smo_tb_test_traffic_peak extends smo_tb_test_precode;
  // Late responses keep more reads and writes outstanding
  virtual function void configure(smo_tb_cfg cfg);
    cfg.watchdog_cycles = 400_000;
    cfg.rd_latency_min  = 600;
    cfg.rd_latency_max  = 1400;
    cfg.wr_latency_min  = 1500;
    cfg.wr_latency_max  = 2500;
  endfunction

  virtual task run();
    smo_tb_job job = env.builder.simple_job(100, 24, 8, 8, SMO_TB_SLOT_SYMBOLS);
    int jobs = 1;
    job.ues.delete();
    for (int u = 0; u < 8; u++) begin
      smo_tb_ue ue = new();
      ue.n_layers = 1;
      ue.qm = '{8, 0, 0, 0, 0, 0, 0, 0};
      job.ues.push_back(ue);
      job.groups[0].ue[u] = u;
    end
    job.groups[0].n_ue = 8;
    void'(placed(job));
    env.init_block();
    env.submit(job, 0);
    // W beats taken three cycles in ten, slower than the grid comes, so that smo_prec runs out of credits
    if (env.precoder_build) begin
      env.wait_completed(1);
      env.cfg.wready_pct = 30;
      env.submit(placed(precode_job(10, 24, 8, 16'h3FFF)), 0);
      jobs++;
    end
    env.wait_completed(jobs);
  endtask
endclass

function automatic smo_tb_test smo_tb_make_cover_test(string name);
  smo_tb_test_prb_mix prb_mix;
  smo_tb_test_read_error_channel read_error_channel;
  smo_tb_test_ring_alone ring_alone;
  smo_tb_test_reset_busy reset_busy;
  smo_tb_test_traffic_peak traffic_peak;
  case (name)
    "prb_mix": begin
      prb_mix = new();
      return prb_mix;
    end
    "read_error_channel": begin
      read_error_channel = new();
      return read_error_channel;
    end
    "ring_alone": begin
      ring_alone = new();
      return ring_alone;
    end
    "reset_busy": begin
      reset_busy = new();
      return reset_busy;
    end
    "traffic_peak": begin
      traffic_peak = new();
      return traffic_peak;
    end
    default: return null;
  endcase
endfunction
