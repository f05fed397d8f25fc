// Probes of the error, stall and reset paths, each followed by jobs in both slots

localparam bit [15:0] SMO_TB_PROBE_SYMBOLS = 16'h0104;  // data symbols 2 and 8

// Base class: one job shape for every job type, and the places in it that a probe aims at
class smo_tb_test_probe extends smo_tb_test_tp;
  string kind = "exact";
  string follower = "";
  string latency = "test memory";
  smo_tb_test_precode precode_helper;

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    void'($value$plusargs("job=%s", kind));
    follower = kind;
    void'($value$plusargs("other=%s", follower));
    cfg.watchdog_cycles = 400_000;
    if ($value$plusargs("latency=%s", latency)) set_latency(cfg);
  endfunction

  // Memory latency: the test memory, fast, slow reads with fast writes, or slow writes with fast reads
  function void set_latency(smo_tb_cfg cfg);
    case (latency)
      "test memory": begin
        cfg.rd_latency_min = 240;
        cfg.rd_latency_max = 720;
        cfg.wr_latency_min = 240;
        cfg.wr_latency_max = 720;
      end
      "fast":  cfg.fast_memory();
      "slow_read": begin
        cfg.rd_latency_min = 700;
        cfg.rd_latency_max = 1400;
        cfg.wr_latency_min = 5;
        cfg.wr_latency_max = 20;
      end
      "slow_write": begin
        cfg.rd_latency_min = 10;
        cfg.rd_latency_max = 60;
        cfg.wr_latency_min = 1000;
        cfg.wr_latency_max = 2500;
      end
      default: smo_tb_fail($sformatf("no latency %s", latency));
    endcase
  endfunction

  // Job types of this build
  function string random_kind();
    string kinds[5] = '{"exact", "ssor", "tp", "tp_ssor", "precode"};
    int last = (env.precoder_build != 0) ? 4 : 3;
    return kinds[rng().range(0, last)];
  endfunction

  // Nine one-PRB groups on PRBs 20 to 28 and nine UEs, so that the UE and group tables take three beats each.
  // UE 0 has PRBs 20 to 25 and UE 1 PRBs 26 to 28, as TP UEs in a TP job. UE 2 has two layers in every group.
  function smo_tb_job probe_job(string job_kind);
    smo_tb_job job = builder().simple_job(20, 1, 1, 4, SMO_TB_PROBE_SYMBOLS);
    bit tp = job_kind inside {"tp", "tp_ssor"};
    int none[$];
    int every[$];
    job.ues.delete();
    job.groups.delete();
    for (int g = 0; g < 9; g++) begin
      add_group(job, 20 + g, 1, none);
      every.push_back(g);
    end
    if (tp) job.set_tp_job();
    void'(add_ue(job, 1, '{4, 0, 0, 0, 0, 0, 0, 0}, {0, 1, 2, 3, 4, 5}, tp));
    void'(add_ue(job, 1, '{tp ? 1 : 2, 0, 0, 0, 0, 0, 0, 0}, {6, 7, 8}, tp));
    void'(add_ue(job, 2, '{2, 6, 0, 0, 0, 0, 0, 0}, every));
    for (int k = 0; k < 6; k++) begin
      int qm[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
      int list[$];
      int layers = 1 + k % 2;
      for (int v = 0; v < layers; v++) qm[v] = 2 + 2 * ((k + v) % 4);
      list.push_back(k);
      list.push_back(k + 3);
      void'(add_ue(job, layers, qm, list));
    end
    job.llr_scale = 16'(rng().range(64, 1024));

    case (job_kind)
      "exact", "tp": ;
      "ssor", "tp_ssor": random_ssor(job);
      "precode": begin
        if (precode_helper == null) begin
          precode_helper = new();
          precode_helper.env = env;
        end
        job.set_precode(precode_helper.alpha_for(2, real'(rng().range(0, 30))), rng().range(0, 4),
                        0);
        return placed(job);
      end
      default: smo_tb_fail($sformatf("no probe job type %s", job_kind));
    endcase
    return tp ? tp_placed(job) : placed(job);
  endfunction

  // Early, middle or late one of `count` places
  function int point(string at, int count);
    case (at)
      "early":  return 0;
      "middle": return count / 2;
      "late":   return count - 1;
      default:  smo_tb_fail($sformatf("no point %s", at));
    endcase
    return 0;
  endfunction

  function int data_symbol(smo_tb_job job, int index);
    for (int l = 0; l < SMO_SYMBOLS; l++) begin
      if (!job.symbol_mask[l]) continue;
      if (index == 0) return l;
      index--;
    end
    return 0;
  endfunction

  // IQ tile, or layer symbol tile of a precoding job, of a PRB in data symbol `index`
  function longint unsigned tile(smo_tb_job job, int prb, int index);
    longint unsigned stride = 64'(job.iq_stride) & ~64'h3F;
    longint unsigned bytes = job.is_precode() ? SMO_LSYM_TILE_BYTES : SMO_IQ_TILE_BYTES;
    return job.base(job.iq_base) + 64'(data_symbol(job, index)) * stride + 64'(prb) * bytes;
  endfunction

  function int tile_beats(smo_tb_job job);
    return job.is_precode() ? SMO_LSYM_TILE_BEATS : SMO_IQ_TILE_BEATS;
  endfunction

  function longint unsigned channel(smo_tb_job job, int prb);
    return job.base(job.chan_base) + 64'(prb) * SMO_CHAN_PRB_BYTES;
  endfunction

  // Scratch area of TP UE u, and its intermediate half
  function longint unsigned area(smo_tb_job job, int u);
    return job.base(job.scratch_base) + job.scratch_offset(u);
  endfunction

  function longint unsigned half_bytes(smo_tb_job job, int u);
    return job.scratch_area_bytes(u) / 2;
  endfunction

  function longint unsigned symbol_bytes(smo_tb_job job, int u);
    return smo_tb_tp_symbol_bytes(job.ues[u].prb_total);
  endfunction

  function bit needs(smo_tb_job job, bit tp, bit precode, bit detect, string what);
    if ((tp && !job.is_tp_job()) || (precode && !job.is_precode()) || (detect && job.is_precode())) begin
      smo_tb_fail($sformatf("%s does not exist in this job type", what));
      return 0;
    end
    return 1;
  endfunction
endclass

// An error of one kind at an early, middle or late point of a job, with a job behind it in the other slot and one
// in the same slot, queued behind it (+follow=queued), once both have completed (+follow=later) or once it has
// completed alone (+follow=idle). With +victim=1 the error hits the second job instead, while the first is in
// the datapath.
class smo_tb_test_probe_error extends smo_tb_test_probe;
  string hit = "iq";
  string at = "middle";
  string follow = "queued";
  string stall_hold = "";
  int stall_cycles = 1_500;
  string third = "";
  int victim = 0;
  bit random_pick;
  int rounds = 1;
  string points[$];
  int cpl_hold = 0;
  string also = "";
  int per_round = 3;

  virtual function void configure(smo_tb_cfg cfg);
    string list;
    super.configure(cfg);
    void'($value$plusargs("hit=%s", hit));
    void'($value$plusargs("at=%s", at));
    void'($value$plusargs("follow=%s", follow));
    void'($value$plusargs("stall=%s", stall_hold));
    void'($value$plusargs("stall_cycles=%d", stall_cycles));
    third = kind;
    void'($value$plusargs("again=%s", third));
    void'($value$plusargs("victim=%d", victim));
    random_pick = $test$plusargs("random");
    void'($value$plusargs("cpl_hold=%d", cpl_hold));
    if ($value$plusargs("also=%s", also)) per_round = 5;
    void'($value$plusargs("rounds=%d", rounds));
    if ($value$plusargs("points=%s", list)) begin
      string point_name = "";
      for (int i = 0; i <= list.len(); i++) begin
        if (i < list.len() && list[i] != ",") begin
          point_name = {point_name, list.substr(i, i)};
          continue;
        end
        points.push_back(point_name);
        point_name = "";
      end
      rounds = points.size();
    end
    cfg.watchdog_cycles = 100_000 + 200_000 * rounds;
  endfunction

  // One point of +points, such as iq.late
  function void take_point(string name);
    for (int i = 0; i < name.len(); i++) begin
      if (name[i] != ".") continue;
      hit = name.substr(0, i - 1);
      at  = name.substr(i + 1, name.len() - 1);
      return;
    end
    smo_tb_fail($sformatf("point %s is not ERROR.WHEN", name));
  endfunction

  // Every choice of the test from the seed (+random)
  function void pick();
    string detect_hits[9] = '{
        "desc",
        "ue",
        "group1",
        "group2",
        "noise",
        "chan",
        "iq",
        "llr_write",
        "report_write"
    };
    string tp_hits[5] = '{
        "scratch_read",
        "scratch_read_pass2",
        "scratch_write",
        "scratch_write_pass2",
        "tp_llr_write"
    };
    string precode_hits[7] = '{"desc", "ue", "group1", "group2", "chan", "iq", "grid_write"};
    string ats[3] = '{"early", "middle", "late"};
    string follows[3] = '{"queued", "later", "idle"};
    string latencies[4] = '{"test memory", "fast", "slow_read", "slow_write"};
    string holds[6] = '{"ar", "r", "aw", "w", "b", "aw_w_b"};
    string failing_kind;
    kind = random_kind();
    follower = random_kind();
    third = rng().chance(60) ? kind : random_kind();
    victim = rng().chance(25) ? 1 : 0;
    failing_kind = victim == 1 ? follower : kind;
    if (failing_kind == "precode") hit = precode_hits[rng().range(0, 6)];
    else if (failing_kind inside {"tp", "tp_ssor"} && rng().chance(50))
      hit = tp_hits[rng().range(0, 4)];
    else hit = detect_hits[rng().range(0, 8)];
    at = (hit == "desc") ? "early" : ats[rng().range(0, 2)];
    follow = follows[rng().range(0, 2)];
    latency = latencies[rng().range(0, 3)];
    set_latency(env.cfg);
    stall_hold = "";
    if (rng().chance(30)) begin
      stall_hold   = holds[rng().range(0, 5)];
      stall_cycles = rng().range(200, 3000);
    end
  endfunction

  function smo_tb_err_rule write_rule(longint unsigned addr);
    smo_tb_err_rule rule = new(addr, addr + 1, 0, 1);
    rule.span = 1;
    return rule;
  endfunction

  // The rule of the error and the status the specification gives for it
  function smo_tb_err_rule error_rule(smo_tb_job job, int index, output bit write,
                                      output int status);
    smo_tb_err_rule rule;
    int last_symbol = job.data_symbols() - 1;
    int prb = 20 + point(at, 9);
    write  = 0;
    status = 3;
    if (hit inside {"noise", "llr_write", "report_write"} && !needs(job, 0, 0, 1, hit)) return null;
    if (hit.substr(0, 6) == "scratch" || hit == "tp_llr_write")
      if (!needs(job, 1, 0, 0, hit)) return null;
    if (hit == "grid_write" && !needs(job, 0, 1, 0, hit)) return null;
    case (hit)
      "desc": begin
        int entry = (env.desc_tail + index) & ((1 << env.desc_log2) - 1);
        rule   = smo_tb_beat_error(env.desc_base + 64 * entry, 1);
        status = 2;
      end
      "ue": begin
        rule   = smo_tb_beat_error(job.base(job.ue_base) + 64 * point(at, job.ue_table_beats()), 1);
        status = 2;
      end
      "group1", "group2": begin
        int beat = point(at, (job.n_groups + 3) / 4);
        rule   = smo_tb_beat_error(job.base(job.group_base) + 64 * beat, hit == "group1" ? 1 : 2);
        status = 2;
      end
      "noise": rule = smo_tb_beat_error(job.base(job.noise_base) + (at == "early" ? 0 : 64), 1);
      "chan": begin
        int beats = 2 * job.group_layers(prb - 20);
        rule = smo_tb_beat_error(
            channel(job, prb) + 64 * (at == "early" ? 0 : rng().range(0, beats - 1)), 1);
      end
      "iq": begin
        int beat = (at == "early") ? 0 : rng().range(0, tile_beats(job) - 1);
        rule = smo_tb_beat_error(tile(job, prb, at == "late" ? last_symbol : 0) + 64 * beat, 1);
      end
      "scratch_read": begin
        longint unsigned addr = area(job, 0);
        if (at == "middle")
          addr += symbol_bytes(job, 0) + 64 * rng().range(0, int'(symbol_bytes(job, 0) / 64) - 1);
        if (at == "late") addr = area(job, 1) + half_bytes(job, 1) - 64;
        rule = smo_tb_beat_error(addr, 1);
      end
      "scratch_read_pass2": begin
        longint unsigned addr = area(job, 0) + half_bytes(job, 0);
        if (at == "middle") addr += 64 * rng().range(1, int'(symbol_bytes(job, 0) / 64) - 1);
        if (at == "late") addr += half_bytes(job, 0) - 64;
        rule = smo_tb_beat_error(addr, 1);
      end
      "llr_write": begin
        longint unsigned addr = job.base(job.ues[2].llr_base);
        if (at == "middle") addr += 48 * job.ues[2].bytes_per_re();
        if (at == "late") addr += job.llr_length(2) - 1;
        rule  = write_rule(addr);
        write = 1;
      end
      "report_write": begin
        rule = write_rule(
            job.base(job.report_base) + 64 * point(at, (16 * job.total_layers() + 63) / 64));
        write = 1;
      end
      "scratch_write": begin
        longint unsigned addr = area(job, 0);
        if (at == "middle") addr += smo_tb_tp_sample_offset(job.ues[0].prb_total, 36);
        if (at == "late") begin
          int last_sample = 12 * job.ues[1].prb_total - 1;
          addr = area(job, 1) + 64'(last_symbol) * symbol_bytes(job, 1);
          addr += smo_tb_tp_sample_offset(job.ues[1].prb_total, last_sample);
        end
        rule  = write_rule(addr);
        write = 1;
      end
      "scratch_write_pass2": begin
        longint unsigned addr = area(job, 0) + half_bytes(job, 0);
        if (at == "middle") addr += symbol_bytes(job, 0) - 64;
        if (at == "late") addr += half_bytes(job, 0) - 64;
        rule  = write_rule(addr);
        write = 1;
      end
      "tp_llr_write": begin
        longint unsigned addr = job.base(job.ues[0].llr_base);
        if (at == "middle") addr += 36 * job.ues[0].bytes_per_re();
        if (at == "late") addr = job.base(job.ues[1].llr_base) + job.llr_length(1) - 1;
        rule  = write_rule(addr);
        write = 1;
      end
      "grid_write": begin
        int symbol = data_symbol(job, at == "late" ? last_symbol : 0);
        longint unsigned addr = job.grid_symbol_base(symbol) + 64'(prb) * SMO_GRID_RUN_BYTES;
        if (at == "middle") addr += 64 * rng().range(0, 23);
        if (at == "late") addr += SMO_GRID_RUN_BYTES - 1;
        rule  = write_rule(addr);
        write = 1;
      end
      default: smo_tb_fail($sformatf("no error point %s", hit));
    endcase
    if (write) status = 4;
    if (rule != null && $test$plusargs("decerr")) rule.resp = 2'b11;
    return rule;
  endfunction

  virtual task run();
    // A completion ring of two entries that software leaves unread for a while backs the jobs up
    if (cpl_hold > 0) env.cpl_log2 = 1;
    env.init_block();
    for (int round = 0; round < rounds; round++) begin
      if (random_pick) pick();
      else if (points.size() > 0) take_point(points[round]);
      one_round(round);
    end
  endtask

  function void forbid_groups(smo_tb_job job, int beat);
    int first = 20 + 4 * beat;
    env.sb.forbid_low.push_back(channel(job, first));
    env.sb.forbid_high.push_back(channel(job, 29));
    for (int l = 0; l < job.data_symbols(); l++) begin
      env.sb.forbid_low.push_back(tile(job, first, l));
      env.sb.forbid_high.push_back(tile(job, 29, l));
    end
  endfunction

  // Three jobs, one of them with the error. With +also the third job gets an error of its own, and two more jobs
  // follow in the other slot and in the slot of the first and third.
  task one_round(int round);
    smo_tb_job jobs[5];
    string kinds[5];
    smo_tb_sb_job sb_job;
    smo_tb_err_rule rule;
    smo_tb_err_rule second;
    smo_tb_stall stall;
    bit write;
    bit second_write;
    int status;
    int second_status;
    int expected;
    int done = per_round * round;
    int ring_entry = env.ring_pointer(env.desc_tail + victim, env.desc_log2);
    kinds = '{kind, follower, third, follower, kind};
    for (int i = 0; i < per_round; i++) jobs[i] = probe_job(kinds[i]);
    rule = error_rule(jobs[victim], victim, write, status);
    if (rule == null) return;
    if (write) env.mem.wr_rules.push_back(rule);
    else env.mem.rd_rules.push_back(rule);
    // A failed second read of a group table beat hides its groups and stops the job there, so the job must read
    // no data of those groups or of the groups after them
    if (hit == "group2") forbid_groups(jobs[victim], point(at, (jobs[victim].n_groups + 3) / 4));
    if (also != "") begin
      string first_hit = hit;
      string first_at = at;
      take_point(also);
      second = error_rule(jobs[2], 2, second_write, second_status);
      if (hit == "group2") forbid_groups(jobs[2], point(at, (jobs[2].n_groups + 3) / 4));
      hit = first_hit;
      at  = first_at;
      if (second == null) return;
      if (second_write) env.mem.wr_rules.push_back(second);
      else env.mem.rd_rules.push_back(second);
    end
    env.regs.wr(SMO_REG_ERR_LOG, 32'h0);
    env.irq_status_seen = '0;

    // Stall window opened by the burst that fails
    if (stall_hold != "") begin
      stall = new(smo_tb_hold_channels(stall_hold), stall_cycles);
      if (write) stall.open_on_write(rule.low, rule.high);
      else stall.open_on_read(rule.low, rule.high);
      env.mem.stalls.push_back(stall);
    end
    smo_tb_note($sformatf(
                "probe %0d: jobs %s, %s and %s, %s error %s at %h in job %0d%s (%s, %s, stall %s %0d)",
                round,
                kind,
                follower,
                third,
                hit,
                at,
                rule.low,
                victim,
                also != "" ? {", ", also, " error in job 2"} : "",
                follow,
                latency,
                stall_hold,
                stall_cycles
                ));

    // The first one or two jobs on a doorbell of their own, or all of them together
    case (follow)
      "queued": begin
        for (int i = 0; i < per_round; i++) env.queue_job(jobs[i], 0, -1, sb_job);
        env.doorbell();
        if (cpl_hold > 0) begin
          env.service_enabled = 0;
          env.regs.wait_cycles(cpl_hold);
          env.service_enabled = 1;
        end
      end
      "later", "idle": begin
        int lead = (follow == "later") ? 2 : 1;
        for (int i = 0; i < lead; i++) env.queue_job(jobs[i], 0, -1, sb_job);
        env.doorbell();
        env.wait_completed(done + lead);
        for (int i = lead; i < per_round; i++) env.queue_job(jobs[i], 0, -1, sb_job);
        env.doorbell();
      end
      default: smo_tb_fail($sformatf("no follow pattern %s", follow));
    endcase
    env.wait_completed(done + per_round);

    if (rule.hits != 1)
      smo_tb_fail($sformatf("the %s error %s was injected %0d times", hit, at, rule.hits));
    if (second != null && second.hits != 1)
      smo_tb_fail($sformatf("the %s error was injected %0d times", also, second.hits));
    // A random stall may find nothing to hold, so only a chosen one must
    if (stall != null && !random_pick)
      smo_tb_check_stall(stall, $sformatf("%s stall at the %s error", stall_hold, hit),
                         stall.channels);
    for (int i = 0; i < per_round; i++) begin
      string what = $sformatf("%s job %0d of round %0d", kinds[i], i, round);
      expected = 0;
      if (i == victim) expected = status;
      if (i == 2 && second != null) expected = second_status;
      expect_entry(done + i, expected, what);
    end

    // ERR_LOG holds the first failed job and its ring entry, and JOB_ERROR was raised
    env.regs.expect_reg(SMO_REG_ERR_LOG, {1'b1, 2'b00, 13'(ring_entry), 8'd0, 8'(status)});
    if (!env.irq_status_seen[1])
      smo_tb_fail($sformatf("JOB_ERROR never raised in round %0d", round));
  endtask
endclass

// Stall windows on some channels, opened at a phase of the first of three jobs, and random ready rates per
// channel (+ready_ar= and so on, in percent, or +ready_all=)
class smo_tb_test_probe_stall extends smo_tb_test_probe;
  string hold = "all";
  int hold_cycles = 1_500;
  string phase = "none";
  int rounds = 1;

  virtual function void configure(smo_tb_cfg cfg);
    int all_pct;
    super.configure(cfg);
    void'($value$plusargs("hold=%s", hold));
    void'($value$plusargs("hold_cycles=%d", hold_cycles));
    void'($value$plusargs("phase=%s", phase));
    void'($value$plusargs("rounds=%d", rounds));
    if ($value$plusargs("ready_all=%d", all_pct)) begin
      cfg.arready_pct = all_pct;
      cfg.rvalid_pct  = all_pct;
      cfg.awready_pct = all_pct;
      cfg.wready_pct  = all_pct;
      cfg.bvalid_pct  = all_pct;
    end
    void'($value$plusargs("ready_ar=%d", cfg.arready_pct));
    void'($value$plusargs("ready_r=%d", cfg.rvalid_pct));
    void'($value$plusargs("ready_aw=%d", cfg.awready_pct));
    void'($value$plusargs("ready_w=%d", cfg.wready_pct));
    void'($value$plusargs("ready_b=%d", cfg.bvalid_pct));
    cfg.watchdog_cycles = 200_000 + 300_000 * rounds;
  endfunction

  // Window opened by the first burst of the phase's range
  function smo_tb_stall window(smo_tb_job job);
    smo_tb_stall stall = new(smo_tb_hold_channels(hold), hold_cycles);
    bit write = phase inside {"llr", "report", "phase1_write", "intermediate_write", "tp_llr", "grid"};
    longint unsigned low;
    longint unsigned high;
    if (phase inside {"noise", "llr", "report"} && !needs(job, 0, 0, 1, phase)) return null;
    if (phase inside {"phase1_write", "scratch_read", "pass2_read", "intermediate_write", "tp_llr"})
      if (!needs(job, 1, 0, 0, phase)) return null;
    if (phase == "grid" && !needs(job, 0, 1, 0, phase)) return null;
    case (phase)
      "tables": low = job.base(job.ue_base);
      "group2": begin
        // The last group beat is read once in the validation pass
        low = job.base(job.group_base) + 128;
        stall.skip_bursts = 1;
      end
      "noise": low = job.base(job.noise_base);
      "chan": low = channel(job, 24);
      "iq": low = tile(job, 24, 0);
      "llr": low = job.base(job.ues[2].llr_base) + 48 * job.ues[2].bytes_per_re();
      "report": low = job.base(job.report_base);
      "phase1_write", "scratch_read": low = area(job, 0);
      "pass2_read", "intermediate_write": low = area(job, 0) + half_bytes(job, 0);
      "tp_llr": low = job.base(job.ues[1].llr_base);
      "grid": low = job.grid_symbol_base(data_symbol(job, 0)) + 24 * SMO_GRID_RUN_BYTES;
      "none": return null;
      default: begin
        smo_tb_fail($sformatf("no stall phase %s", phase));
        return null;
      end
    endcase
    high = low + 64;
    if (write) stall.open_on_write(low, high);
    else stall.open_on_read(low, high);
    return stall;
  endfunction

  virtual task run();
    env.init_block();
    for (int round = 0; round < rounds; round++) begin
      smo_tb_job stalled = probe_job(kind);
      smo_tb_job other = probe_job(follower);
      smo_tb_job again = probe_job(kind);
      smo_tb_stall stall = window(stalled);
      smo_tb_sb_job sb_job;
      if (stall != null) env.mem.stalls.push_back(stall);
      env.queue_job(stalled, 0, -1, sb_job);
      env.queue_job(other, 0, -1, sb_job);
      env.queue_job(again, 0, -1, sb_job);
      env.doorbell();
      env.wait_completed(3 * round + 3);
      if (stall != null) begin
        string what = $sformatf(
            "%s stall of %0d cycles at %s, round %0d", hold, hold_cycles, phase, round
        );
        smo_tb_check_stall(stall, what, stall.channels);
      end
      for (int i = 0; i < 3; i++)
      expect_entry(3 * round + i, 0, $sformatf("job %0d of round %0d", i, round));
    end
  endtask
endclass

// Reset once a job (the second of a pair with +pair) reaches a point, then three clean jobs over both slots
class smo_tb_test_probe_reset extends smo_tb_test_probe;
  string at = "iq";

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    void'($value$plusargs("at=%s", at));
  endfunction

  function bit reached(smo_tb_sb_job job);
    int tiles = job.plan.prb_count_total() * job.plan.data_symbols() * tile_beats(job.plan);
    case (at)
      "tables": return job.reads[SMO_TB_REGION_GROUP] > 0;
      "chan": return job.reads[SMO_TB_REGION_CHAN] > 0;
      "iq": return job.reads[SMO_TB_REGION_IQ] >= tiles / 2;
      "writes": return job.llr_bytes_seen > 0;
      "report": return job.report_bytes_seen > 0;
      "phase2": return job.scratch_reads > 0;
      "phase2_late": return job.scratch_reads >= 4;
      default: smo_tb_fail($sformatf("no reset point %s", at));
    endcase
    return 1;
  endfunction

  virtual task run();
    smo_tb_sb_job target;
    smo_tb_sb_job sb_job;
    int waited = 0;
    int finished_before;
    env.init_block();
    if ($test$plusargs("pair")) env.queue_job(probe_job(kind), 0, -1, sb_job);
    env.queue_job(probe_job(kind), 0, -1, target);
    env.doorbell();
    while (waited < 300_000) begin
      if (reached(target)) break;
      env.regs.wait_cycles(1);
      waited++;
    end
    if (!reached(target)) smo_tb_fail($sformatf("the %s job never reached %s", kind, at));
    smo_tb_note($sformatf("probe: reset of a %s job at %s", kind, at));
    env.regs.wait_cycles(rng().range(0, 100));
    env.reset_block(rng().range(1, 20), 1);
    env.regs.expect_reg(SMO_REG_STATUS, 32'h1);
    env.regs.expect_reg(SMO_REG_DESC_HEAD, 32'h0);
    env.regs.expect_reg(SMO_REG_IRQ_STATUS, 32'h0);

    env.init_block();
    env.completed   = 0;
    finished_before = env.sb.finished.size();
    env.queue_job(probe_job(kind), 0, -1, sb_job);
    env.queue_job(probe_job(follower), 0, -1, sb_job);
    env.queue_job(probe_job(kind), 0, -1, sb_job);
    env.doorbell();
    env.wait_completed(3);
    for (int i = 0; i < 3; i++)
      expect_entry(finished_before + i, 0, $sformatf("job %0d after the reset", i));
  endtask
endclass

function automatic smo_tb_test smo_tb_make_probe_test(string name);
  smo_tb_test_probe_error probe_error;
  smo_tb_test_probe_stall probe_stall;
  smo_tb_test_probe_reset probe_reset;
  case (name)
    "probe_error": begin
      probe_error = new();
      return probe_error;
    end
    "probe_stall": begin
      probe_stall = new();
      return probe_stall;
    end
    "probe_reset": begin
      probe_reset = new();
      return probe_reset;
    end
    default: return null;
  endcase
endfunction
