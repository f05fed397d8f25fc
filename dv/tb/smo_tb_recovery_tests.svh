// Top-level tests of errors and stalls, each with the jobs that follow it in the same slots

// Read error on the n-th read of the beat that holds addr, on that beat exactly
function automatic smo_tb_err_rule smo_tb_beat_error(longint unsigned addr, int read_number);
  smo_tb_err_rule rule = new(addr & ~64'h3F, (addr & ~64'h3F) + 64, read_number - 1, 1);
  rule.span = 1;
  rule.beat_at_low = 1;
  return rule;
endfunction

// Channels named in +hold, such as aw_w_b, aw, w or all
function automatic bit [4:0] smo_tb_hold_channels(string names);
  bit [4:0] channels = '0;
  string name = "";
  for (int i = 0; i <= names.len(); i++) begin
    if (i < names.len() && names[i] != "_") begin
      name = {name, names.substr(i, i)};
      continue;
    end
    case (name)
      "ar": channels |= SMO_TB_HOLD_AR;
      "r": channels |= SMO_TB_HOLD_R;
      "aw": channels |= SMO_TB_HOLD_AW;
      "w": channels |= SMO_TB_HOLD_W;
      "b": channels |= SMO_TB_HOLD_B;
      "all": channels |= SMO_TB_HOLD_ALL;
      default: smo_tb_fail($sformatf("no channel %s in +hold=%s", name, names));
    endcase
    name = "";
  end
  return channels;
endfunction

// The window must have opened, and a transfer must have waited on it on some channel of must_wait
function automatic void smo_tb_check_stall(smo_tb_stall stall, string what, bit [4:0] must_wait);
  string names[5] = '{"AR", "R", "AW", "W", "B"};
  longint unsigned waited = 0;
  if (!stall.opened()) begin
    smo_tb_fail($sformatf("%s: the stall window never opened", what));
    return;
  end
  for (int c = 0; c < 5; c++) begin
    if (!stall.channels[c]) continue;
    smo_tb_note(
        $sformatf(
        "%s: %s held with a transfer waiting for %0d cycles", what, names[c], stall.waited[c]));
    if (must_wait[c]) waited += stall.waited[c];
  end
  if (waited == 0) smo_tb_fail($sformatf("%s: no transfer waited on the stall", what));
endfunction

// TP job A is cut short by an IQ error on the last PRB of its second TP UE, an SSOR job takes the other slot,
// and job C with A's shape on fresh buffers takes A's slot again
class smo_tb_test_tp_cancel_late_scalar extends smo_tb_test_tp;
  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    cfg.watchdog_cycles = 300_000;
  endfunction

  // UE 0 TP pi/2-BPSK on PRB 50, UE 1 two layers in both groups, UE 2 TP QPSK on PRBs 61 to 66
  function smo_tb_job two_tp_job();
    smo_tb_job job = tp_job(50, 1, 1, 16'h0003, 1);
    void'(add_ue(job, 2, '{4, 6, 0, 0, 0, 0, 0, 0}, {0}));
    add_group(job, 61, 6, {1});
    void'(add_ue(job, 1, '{2, 0, 0, 0, 0, 0, 0, 0}, {1}, 1));
    return tp_placed(job);
  endfunction

  virtual task run();
    smo_tb_job first = two_tp_job();
    smo_tb_job ssor = builder().simple_job(120, 4, 4, 4, 16'h0003);
    smo_tb_job again;
    smo_tb_sb_job sb_job;
    smo_tb_err_rule rule;
    longint unsigned tile = first.base(first.iq_base) + 66 * SMO_IQ_TILE_BYTES;
    ssor.set_ssor(2, 128);
    void'(placed(ssor));
    rule = smo_tb_beat_error(tile + 832, 1);
    env.mem.rd_rules.push_back(rule);
    env.init_block();
    env.queue_job(first, 0, -1, sb_job);
    env.queue_job(ssor, 0, -1, sb_job);
    env.doorbell();
    env.wait_completed(2);

    again = two_tp_job();
    env.submit(again, 0);
    env.wait_completed(3);
    if (rule.hits != 1) smo_tb_fail("the IQ error of PRB 66 was never injected");
    expect_entry(0, 3, "TP job with the IQ error");
    expect_entry(1, 0, "SSOR job in the other slot");
    expect_entry(2, 0, "TP job back in the first slot");
  endtask
endclass

// A TP job whose group table fails on its second pass, then two jobs behind it in both slots
class smo_tb_test_tp_group_table_error extends smo_tb_test_tp;
  bit later_beat;

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    later_beat = $test$plusargs("later_beat");
    cfg.watchdog_cycles = 300_000;
  endfunction

  // UE 0 TP 16-QAM and UE 1 two layers on PRBs 50 and 51, then six one-PRB groups of UE 1; with +two_tp UE 2,
  // TP QPSK, joins the second group
  function smo_tb_job failing_job();
    smo_tb_job job = tp_job(50, 2, 4, 16'h0003, 1);
    void'(add_ue(job, 2, '{2, 8, 0, 0, 0, 0, 0, 0}, {0}));
    for (int g = 0; g < 6; g++) add_group(job, 53 + 2 * g, 1, {1});
    if ($test$plusargs("two_tp")) void'(add_ue(job, 1, '{2, 0, 0, 0, 0, 0, 0, 0}, {1}, 1));
    if ($test$plusargs("ssor")) job.set_ssor(2, 128);
    return tp_placed(job);
  endfunction

  virtual task run();
    smo_tb_job failing = failing_job();
    smo_tb_job tp_after = tp_job(100, 8, 2, 16'h0003, 2);
    smo_tb_job detect_after = random_job(3, 3, 8, 2);
    smo_tb_sb_job sb_job;
    smo_tb_err_rule rule;
    longint unsigned beat = failing.base(failing.group_base) + (later_beat ? 64 : 0);
    void'(add_ue(tp_after, 1, '{4, 0, 0, 0, 0, 0, 0, 0}, {0}));
    void'(tp_placed(tp_after));
    rule = smo_tb_beat_error(beat, 2);
    env.mem.rd_rules.push_back(rule);
    env.init_block();
    env.queue_job(failing, 0, -1, sb_job);
    env.queue_job(tp_after, 0, -1, sb_job);
    env.queue_job(detect_after, 0, -1, sb_job);
    env.doorbell();
    env.wait_completed(3);
    if (rule.hits != 1) smo_tb_fail("the group table error was never injected");
    expect_entry(0, 2, "TP job whose group table failed on its second read");
    expect_entry(1, 0, "TP job behind it");
    expect_entry(2, 0, "detection job in the failed job's slot");

    // The first beat holds the first group, so the failed job has no PRB to work on
    if (!later_beat && env.sb.finished.size() > 0) begin
      smo_tb_sb_job stopped = env.sb.finished[0];
      if (stopped.reads[SMO_TB_REGION_CHAN] + stopped.reads[SMO_TB_REGION_IQ] + stopped.reads[SMO_TB_REGION_SCRATCH] != 0)
        smo_tb_fail("the job stopped at its first group read channel, IQ or scratch data");
      if (stopped.llr_bytes_seen != 0) smo_tb_fail("the job stopped at its first group wrote LLRs");
    end
  endtask
endclass

// Detection jobs of their own noise levels in both slots after a job stopped by a group table error before its
// first PRB; in the precoder build with +precode_job the job in the stopped job's slot is a precoding job
class smo_tb_test_stale_whitening extends smo_tb_test_precode;
  int late_error = 0;
  int late_noise = 0;

  virtual function void configure(smo_tb_cfg cfg);
    void'($value$plusargs("late_error=%d", late_error));
    void'($value$plusargs("late_noise=%d", late_noise));
    // A fast memory brings the failed group read back before the stopped job's whitening factors
    if ($test$plusargs("fast")) cfg.fast_memory();
    cfg.watchdog_cycles = 300_000;
  endfunction

  // UE 0 two layers and UE 1 one layer over six one-PRB groups, every port at the same SNR
  function smo_tb_job noise_job(real snr_db);
    smo_tb_job job = env.builder.simple_job(10, 1, 2, 4, 16'h0003);
    smo_tb_ue second = new();
    real power = 2.0 * 8192.0 * 8192.0 / 3.0;
    second.n_layers = 1;
    second.qm = '{6, 0, 0, 0, 0, 0, 0, 0};
    job.ues.push_back(second);
    job.groups.delete();
    for (int g = 0; g < 6; g++) begin
      smo_tb_group group = new();
      group.first_prb = 10 + 3 * g;
      group.prb_count = 1;
      group.n_ue = 2;
      group.ue = '{0, 1, 0, 0, 0, 0, 0, 0};
      job.groups.push_back(group);
    end
    for (int p = 0; p < 32; p++) job.noise[p] = 32'($rtoi(power * 10.0 ** (-snr_db / 10.0)));
    return placed(job);
  endfunction

  virtual task run();
    real levels[5] = '{30.0, 15.0, 0.0, 20.0, 10.0};
    smo_tb_job jobs[5];
    smo_tb_sb_job sb_job;
    smo_tb_err_rule rule;
    bit precode = $test$plusargs("precode_job");
    if ($test$plusargs("reversed")) levels = '{0.0, 15.0, 30.0, 10.0, 20.0};
    foreach (jobs[i]) jobs[i] = noise_job(levels[i]);
    if (precode) jobs[2] = placed(precode_job(10, 6, 3, 16'h0003));
    rule = smo_tb_beat_error(jobs[0].base(jobs[0].group_base), 2);
    rule.extra_latency = late_error;
    env.mem.rd_rules.push_back(rule);
    if (late_noise > 0) begin
      smo_tb_err_rule delay = new(
          jobs[0].base(jobs[0].noise_base), jobs[0].base(jobs[0].noise_base) + 128
      );
      delay.resp = SMO_AXI_RESP_OKAY;
      delay.extra_latency = late_noise;
      env.mem.rd_rules.push_back(delay);
    end
    env.init_block();

    env.queue_job(jobs[0], 0, -1, sb_job);
    env.queue_job(jobs[1], 0, -1, sb_job);
    env.doorbell();
    env.wait_completed(2);

    env.submit(jobs[2], 0);
    env.wait_completed(3);

    env.queue_job(jobs[3], 0, -1, sb_job);
    env.queue_job(jobs[4], 0, -1, sb_job);
    env.doorbell();
    env.wait_completed(5);

    if (rule.hits != 1) smo_tb_fail("the group table error was never injected");
    expect_status(0, 2, "job stopped before its first PRB");
    for (int i = 1; i < 5; i++) expect_status(i, 0, "job after the stopped job");
  endtask
endclass

// TP jobs, one after another, whose write channels are held once phase 2 reads the job's scratch area, or once it
// writes its intermediate area (+from_first_write)
class smo_tb_test_tp_phase2_write_stall extends smo_tb_test_tp;
  string hold = "aw_w_b";
  int hold_cycles = 1_500;
  int rounds = 1;

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    void'($value$plusargs("hold=%s", hold));
    void'($value$plusargs("hold_cycles=%d", hold_cycles));
    void'($value$plusargs("rounds=%d", rounds));
    cfg.watchdog_cycles = 100_000 + 60_000 * rounds;
  endfunction

  // UE 0 TP 16-QAM on PRBs 20 to 25, so M2 = 6 and the intermediate area is written, beside a 2-layer UE
  function smo_tb_job stalled_job();
    smo_tb_job job = tp_job(20, 6, 4, 16'h0003, 1);
    void'(add_ue(job, 2, '{2, 6, 0, 0, 0, 0, 0, 0}, {0}));
    return tp_placed(job);
  endfunction

  virtual task run();
    env.init_block();
    for (int round = 0; round < rounds; round++) begin
      smo_tb_job job = stalled_job();
      smo_tb_stall stall = new(smo_tb_hold_channels(hold), hold_cycles);
      longint unsigned area = job.base(job.scratch_base);
      longint unsigned half = job.scratch_area_bytes(0) / 2;
      if ($test$plusargs("from_first_write")) stall.open_on_write(area + half, area + 2 * half);
      else stall.open_on_read(area, area + job.scratch_total());
      env.mem.stalls.push_back(stall);
      env.submit(job, 0);
      env.wait_completed(round + 1);
      smo_tb_check_stall(stall, $sformatf("phase 2 stall of job %0d", round),
                         stall.channels & (SMO_TB_HOLD_AW | SMO_TB_HOLD_W));
    end
  endtask
endclass

// Pairs of detection jobs with the memory stalled from a cycle shortly after their doorbell, the pairs spread
// evenly over 1,150 to 1,400 cycles
class smo_tb_test_write_stall extends smo_tb_test;
  string hold = "all";
  int hold_cycles = 7_500;
  int rounds = 6;

  virtual function void configure(smo_tb_cfg cfg);
    void'($value$plusargs("hold=%s", hold));
    void'($value$plusargs("hold_cycles=%d", hold_cycles));
    void'($value$plusargs("rounds=%d", rounds));
    cfg.fast_memory();
    cfg.watchdog_cycles = 50_000 + 30_000 * rounds;
  endfunction

  virtual task run();
    env.init_block();
    for (int round = 0; round < rounds; round++) begin
      smo_tb_job first = placed(env.builder.simple_job(10, 24, 1, 2, 16'h0007));
      smo_tb_job second = placed(env.builder.simple_job(100, 24, 1, 2, 16'h0007));
      smo_tb_stall stall = new(smo_tb_hold_channels(hold), hold_cycles);
      smo_tb_sb_job sb_job;
      int delay = 1_150 + (rounds > 1 ? 250 * round / (rounds - 1) : 0);
      env.mem.stalls.push_back(stall);
      env.queue_job(first, 0, -1, sb_job);
      env.queue_job(second, 0, -1, sb_job);
      env.doorbell();
      stall.open_at(smo_tb_cycle + 64'(delay));
      smo_tb_note(
          $sformatf(
          "stall of %0d cycles on %s from %0d cycles after the doorbell", hold_cycles, hold, delay
          ));
      env.wait_completed(2 * round + 2);
      smo_tb_check_stall(stall, $sformatf("stall %0d cycles after the doorbell", delay),
                         SMO_TB_HOLD_AW);
    end
  endtask
endclass

function automatic smo_tb_test smo_tb_make_recovery_test(string name);
  smo_tb_test_tp_cancel_late_scalar cancel_late_scalar;
  smo_tb_test_tp_group_table_error group_table_error;
  smo_tb_test_stale_whitening stale_whitening;
  smo_tb_test_tp_phase2_write_stall phase2_write_stall;
  smo_tb_test_write_stall write_stall;
  case (name)
    "tp_cancel_late_scalar": begin
      cancel_late_scalar = new();
      return cancel_late_scalar;
    end
    "tp_group_table_error": begin
      group_table_error = new();
      return group_table_error;
    end
    "stale_whitening": begin
      stale_whitening = new();
      return stale_whitening;
    end
    "tp_phase2_write_stall": begin
      phase2_write_stall = new();
      return phase2_write_stall;
    end
    "write_stall": begin
      write_stall = new();
      return write_stall;
    end
    default: return null;
  endcase
endfunction
