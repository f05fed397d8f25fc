// Directed tests for cover points that the other tests of make coverage leave open

// Every layer class and modulation mix in exact and SSOR mode, every SSOR sweep count against five omega
// ranges, and in the precoder build a precoding job of every layer class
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
    if (env.precoder_build) begin
      int layers[5] = '{1, 2, 3, 6, 8};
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

function automatic smo_tb_test smo_tb_make_cover_test(string name);
  smo_tb_test_prb_mix prb_mix;
  smo_tb_test_read_error_channel read_error_channel;
  case (name)
    "prb_mix": begin
      prb_mix = new();
      return prb_mix;
    end
    "read_error_channel": begin
      read_error_channel = new();
      return read_error_channel;
    end
    default: return null;
  endcase
endfunction
