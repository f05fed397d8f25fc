// Scoreboard: expected results from the reference model, checked against the block's memory traffic

class smo_tb_sb_job;
  smo_tb_job plan;
  int number;
  int desc_index;
  longint unsigned desc_addr;
  int handle;
  int slot;

  // Model results at doorbell time, test intent and injected errors
  int model_status;
  int model_detail;
  int model_llr_bytes;
  int model_report_count;
  int model_bytes;
  int intent_status = -1;
  int intent_detail = -1;
  int injected_status;
  bit noise_failed;
  bit fetch_failed_early;

  // Observed traffic
  int reads[SMO_TB_REGIONS];
  longint unsigned good_bytes;
  longint unsigned llr_bytes_seen;
  longint unsigned report_bytes_seen;
  int outstanding;
  bit [63:0] written[longint unsigned];
  bit stat_seen[int];
  bit stat_erased[int];
  bit [31:0] stat_sinr[int];
  int expected_stats;
  int prb_seq[int];
  int prb_group[int];
  int group_report[$];

  bit entry_seen;
  bit done;
  bit [511:0] entry;
  longint unsigned doorbell_cycle;
  longint unsigned first_data_cycle;
  longint unsigned desc_read_cycle;
  longint unsigned entry_cycle;
  longint unsigned done_cycle;
  longint unsigned first_write_cycle;
  longint unsigned last_response_cycle;
  bit other_direction_started;

  // Transform precoding: scratch traffic, the TP UEs' bytes and the errors that touch them
  int scratch_writes_open[longint unsigned];
  bit [63:0] scratch_responded[longint unsigned];
  bit [63:0] scratch_expected[longint unsigned];
  longint unsigned scratch_good_bytes;
  longint unsigned scratch_pad_bytes;
  longint unsigned tp_llr_bytes_seen;
  longint unsigned unspecified_bytes;
  longint unsigned unspecified_scratch_bytes;
  longint unsigned last_scratch_read_cycle;
  int scratch_reads;
  bit phase1_read_failed;
  bit scratch_read_failed;
  bit scratch_error_delivered;
  longint unsigned scratch_error_cycle;
  longint unsigned data_error_cycle;
  bit scratch_write_failed;
  bit tp_record[int];

  // Address ranges of the job; range_ue names the UE of an LLR buffer or scratch area
  longint unsigned range_low[$];
  longint unsigned range_high[$];
  smo_tb_region_e range_kind[$];
  int range_ue[$];

  function void add_range(longint unsigned low, longint unsigned length, smo_tb_region_e kind,
                          int ue = -1);
    if (length == 0) return;
    range_low.push_back(low);
    range_high.push_back(low + length);
    range_kind.push_back(kind);
    range_ue.push_back(ue);
  endfunction

  function smo_tb_region_e region_of(longint unsigned addr);
    foreach (range_low[i]) if (addr >= range_low[i] && addr < range_high[i]) return range_kind[i];
    return SMO_TB_REGION_NONE;
  endfunction

  function int ue_of(longint unsigned addr);
    foreach (range_low[i]) if (addr >= range_low[i] && addr < range_high[i]) return range_ue[i];
    return -1;
  endfunction

  function bit tp_job();
    return plan.is_tp_job();
  endfunction

  // Offset of a scratch byte in its UE's area, and whether it lies in the intermediate half
  function bit scratch_second_half(longint unsigned addr);
    int u = ue_of(addr);
    longint unsigned area;
    if (u < 0) return 0;
    area = plan.base(plan.scratch_base) + plan.scratch_offset(u);
    return addr - area >= plan.scratch_area_bytes(u) / 2;
  endfunction

  function int expected_status();
    return smo_tb_status_merge(model_status, injected_status);
  endfunction

  function bit precode();
    return plan.is_precode();
  endfunction

  // Reports come from OK, WRITE_ERROR and READ_ERROR jobs whose noise table arrived
  function bit writes_reports();
    int status = expected_status();
    if (precode()) return 0;
    if (status inside {0, 4}) return 1;
    return status == 3 && !noise_failed;
  endfunction

  // LLRs are written unless the job stopped before its data
  function bit writes_llrs();
    int status = expected_status();
    if (status inside {1, 5} || noise_failed || fetch_failed_early) return 0;
    return 1;
  endfunction

  // Validation stops the reads at the step that failed
  function bit read_allowed(smo_tb_region_e kind);
    int rule = model_detail;
    if (model_status == 5) return kind == SMO_TB_REGION_DESC;
    if (model_status != 1) begin
      if (kind == SMO_TB_REGION_SCRATCH)
        return model_status == 0 && !fetch_failed_early && !noise_failed && !phase1_read_failed &&
            !scratch_error_delivered;
      if (fetch_failed_early && kind inside {SMO_TB_REGION_NOISE, SMO_TB_REGION_CHAN, SMO_TB_REGION_IQ})
        return 0;
      if (noise_failed && (kind == SMO_TB_REGION_CHAN || kind == SMO_TB_REGION_IQ)) return 0;
      return 1;
    end
    case (kind)
      SMO_TB_REGION_DESC: return 1;
      SMO_TB_REGION_UE: return !(rule inside {1, 2, 14, 15, 16, 17, 18, 19});
      SMO_TB_REGION_GROUP: return rule inside {3, 4, 5, 6, 7, 8, 9, 12, 20, 25};
      default: return 0;
    endcase
  endfunction

  function void build_ranges();
    smo_tb_job p = plan;
    int seq = 0;
    int report_base_index[$];
    int total = 0;
    add_range(desc_addr, 64, SMO_TB_REGION_DESC);
    add_range(p.base(p.ue_base), 64 * p.ue_table_beats(), SMO_TB_REGION_UE);
    add_range(p.base(p.group_base), 64 * ((p.n_groups + 3) / 4), SMO_TB_REGION_GROUP);
    if (precode()) begin
      build_grid_ranges();
      return;
    end
    add_range(p.base(p.noise_base), SMO_NOISE_BYTES, SMO_TB_REGION_NOISE);
    add_range(p.base(p.chan_base), 64'(SMO_MAX_PRB) * SMO_CHAN_PRB_BYTES, SMO_TB_REGION_CHAN);
    add_range(p.base(p.iq_base), p.iq_span(), SMO_TB_REGION_IQ);
    if (model_status inside {1, 5}) return;
    foreach (p.ues[u]) begin
      report_base_index.push_back(total);
      if (p.is_tp_ue(u)) tp_record[total] = 1;
      total += p.ues[u].n_layers;
      add_range(p.base(p.ues[u].llr_base), p.llr_length(u), SMO_TB_REGION_LLR, u);
    end
    add_range(p.base(p.report_base), 16 * total, SMO_TB_REGION_REPORT);
    if (p.is_tp_job() && model_status == 0)
      foreach (p.ues[u])
      add_range(p.base(p.scratch_base) + p.scratch_offset(u), p.scratch_area_bytes(u),
                SMO_TB_REGION_SCRATCH, u);

    // PRB order and report index of each (PRB, layer)
    foreach (p.groups[g]) begin
      int layers = 0;
      for (int i = 0; i < p.groups[g].n_ue; i++) begin
        int u = p.groups[g].ue[i];
        for (int v = 0; v < p.ues[u].n_layers; v++)
        group_report.push_back(report_base_index[u] + v);
        layers += p.ues[u].n_layers;
      end
      for (int k = 0; k < 8 - layers; k++) group_report.push_back(-1);
      for (
          int prb = p.groups[g].first_prb;
          prb < p.groups[g].first_prb + p.groups[g].prb_count;
          prb++
      ) begin
        prb_seq[prb]   = seq++;
        prb_group[prb] = g;
        expected_stats += layers;
      end
    end
  endfunction

  // A precoding job reads no noise table, and its grid is one range per symbol of the mask
  function void build_grid_ranges();
    smo_tb_job p = plan;
    add_range(p.base(p.chan_base), 64'(SMO_MAX_PRB) * SMO_CHAN_PRB_BYTES, SMO_TB_REGION_CHAN);
    add_range(p.base(p.iq_base), p.iq_span(), SMO_TB_REGION_IQ);
    if (model_status inside {1, 5}) return;
    for (int l = 0; l < SMO_SYMBOLS; l++)
    if (p.symbol_mask[l])
      add_range(p.grid_symbol_base(l) + 64'(p.groups[0].first_prb) * SMO_GRID_RUN_BYTES,
                64'(p.prb_end() - p.groups[0].first_prb) * SMO_GRID_RUN_BYTES, SMO_TB_REGION_GRID);
  endfunction

  // The bursts of a grid run: cut at 4 KiB, pieces of 16 beats and one shorter last piece
  function bit grid_burst_ok(longint unsigned addr, int len, output string why);
    longint unsigned run_start = 0;
    longint unsigned run_end;
    longint unsigned burst_addr;
    bit found = 0;
    why = "";
    if (addr[5:0] != 0) begin
      why = "not beat aligned";
      return 0;
    end
    for (int l = 0; l < SMO_SYMBOLS && !found; l++) begin
      longint unsigned symbol_base;
      if (!plan.symbol_mask[l]) continue;
      symbol_base = plan.grid_symbol_base(l);
      if (addr >= symbol_base + 64'(plan.groups[0].first_prb) * SMO_GRID_RUN_BYTES &&
          addr < symbol_base + 64'(plan.prb_end()) * SMO_GRID_RUN_BYTES) begin
        run_start = symbol_base + ((addr - symbol_base) / SMO_GRID_RUN_BYTES) * SMO_GRID_RUN_BYTES;
        found = 1;
      end
    end
    if (!found) begin
      why = "in no run of the grid";
      return 0;
    end
    run_end = run_start + SMO_GRID_RUN_BYTES;
    burst_addr = run_start;
    while (burst_addr < run_end) begin
      longint unsigned piece_end = (burst_addr | 64'hFFF) + 1;
      if (piece_end > run_end) piece_end = run_end;
      while (burst_addr < piece_end) begin
        int beats = int'((piece_end - burst_addr) / 64);
        if (beats > SMO_GRID_BURST_BEATS) beats = SMO_GRID_BURST_BEATS;
        if (burst_addr == addr) begin
          if (len + 1 == beats) return 1;
          why = $sformatf("%0d beats, the run at %h takes %0d there", len + 1, run_start, beats);
          return 0;
        end
        burst_addr += 64 * 64'(beats);
      end
    end
    why = $sformatf("does not start a burst of the run at %h", run_start);
    return 0;
  endfunction
endclass

class smo_tb_scoreboard;
  int precoder_build;
  smo_tb_sb_job pending[$];
  smo_tb_sb_job finished[$];
  int jobs_since_reset;

  // Rings as software set them up
  longint unsigned desc_base;
  int desc_log2;
  longint unsigned cpl_base;
  int cpl_log2;
  int cpl_tail_seen;
  int sw_cpl_head;
  bit [511:0] cpl_entries[int];
  bit fatal_seen;
  bit fatal_expected;
  int entries_written;

  // SINR monitor, off where the statistics stream cannot be seen
  bit stats_watched = 1;
  int sinr_fd;
  longint unsigned stats_total;

  // Memory traffic
  longint unsigned bytes_checked;
  // No channel, IQ or scratch read may be raised after a job's failed channel or IQ beat came back
  bit data_read_rule = 1'b1;
  // Address ranges that no read may touch, such as the data of groups a failed group table read hid
  longint unsigned forbid_low[$];
  longint unsigned forbid_high[$];
  int cache_index = -1;

  function new(int precoder_build, string sinr_dump_path);
    this.precoder_build = precoder_build;
    sinr_fd = $fopen(sinr_dump_path, "w");
    if (sinr_fd == 0) smo_tb_fail($sformatf("cannot open SINR dump %s", sinr_dump_path));
    else $fdisplay(sinr_fd, "# job desc_index seq_prb prb layer report_idx erased sinr_hex sinr");
  endfunction

  function void set_rings(longint unsigned desc_base, int desc_log2, longint unsigned cpl_base,
                          int cpl_log2);
    this.desc_base = desc_base;
    this.desc_log2 = desc_log2;
    this.cpl_base = cpl_base;
    this.cpl_log2 = cpl_log2;
    cpl_tail_seen = 0;
    sw_cpl_head = 0;
  endfunction

  function void reset();
    foreach (pending[i]) smo_tb_cov().tp_reset(pending[i]);
    foreach (pending[i]) smo_model_retire(pending[i].handle);
    pending.delete();
    jobs_since_reset = 0;
    cpl_tail_seen = 0;
    sw_cpl_head = 0;
    cpl_entries.delete();
    fatal_seen = 0;
    fatal_expected = 0;
    cache_index = -1;
  endfunction

  // Doorbell: the model takes the job from memory as it is now
  function smo_tb_sb_job add_job(longint unsigned desc_addr, int desc_index, int intent_status = -1,
                                 int intent_detail = -1);
    smo_tb_sb_job job = new();
    job.plan = new();
    job.plan.read_from(desc_addr);
    job.desc_addr = desc_addr;
    job.desc_index = desc_index;
    job.number = jobs_since_reset++;
    job.slot = job.number % SMO_SLOTS;
    job.intent_status = intent_status;
    job.intent_detail = intent_detail;
    job.doorbell_cycle = smo_tb_cycle;
    job.handle = smo_model_job(longint'(desc_addr), desc_index, precoder_build);
    if (job.handle < 0) smo_tb_fail($sformatf("model refused job at %h", desc_addr));
    smo_model_cpl(job.handle, job.model_status, job.model_detail, job.model_llr_bytes,
                  job.model_report_count);
    job.model_bytes = smo_model_job_bytes(job.handle);
    if (intent_status >= 0 && (intent_status != job.model_status ||
                               (intent_detail >= 0 && intent_detail != job.model_detail)))
      smo_tb_fail($sformatf(
                  "model gives %s/%0d for job %0d, the test meant %s/%0d",
                  smo_tb_status_name(
                      job.model_status
                  ),
                  job.model_detail,
                  job.number,
                  smo_tb_status_name(
                      intent_status
                  ),
                  intent_detail
                  ));
    job.build_ranges();
    note_tp_sizes(job);
    pending.push_back(job);
    cache_index = -1;
    return job;
  endfunction

  // The sizes a TP job reaches, so that a run's logs show which of the 53 its tests took
  function void note_tp_sizes(smo_tb_sb_job job);
    string sizes = "";
    if (!job.plan.is_tp_job() || job.model_status != 0) return;
    foreach (job.plan.ues[u])
    if (job.plan.is_tp_ue(u)) sizes = {sizes, $sformatf(" %0d", job.plan.ues[u].prb_total)};
    if (sizes != "") smo_tb_note($sformatf("job %0d: TP UEs of%s PRBs", job.number, sizes));
  endfunction

  function bit tp_data_done(smo_tb_sb_job job);
    return job.plan.is_tp_job() && job.scratch_reads > 0;
  endfunction

  // Jobs may share their channel and IQ tables, as the TP case images do. When a TP job shares one, its reads go
  // to the oldest job that covers them and has not begun phase 2, because a TP job reads all of its own data
  // before its first scratch read and a later job's data waits for its last.
  function int data_owner(longint unsigned addr, int found);
    bit shared_tp = 0;
    foreach (pending[i]) begin
      if (pending[i].region_of(addr) inside {SMO_TB_REGION_CHAN, SMO_TB_REGION_IQ} && pending[i].plan.is_tp_job())
        shared_tp = 1;
    end
    if (!shared_tp) return found;
    foreach (pending[i]) begin
      smo_tb_region_e kind = pending[i].region_of(addr);
      if (kind inside {SMO_TB_REGION_CHAN, SMO_TB_REGION_IQ} && pending[i].read_allowed(kind) &&
          !tp_data_done(pending[i]))
        return i;
    end
    return found;
  endfunction

  function int job_at(longint unsigned addr, output smo_tb_region_e kind, input bit want_desc = 0);
    int found = job_at_any(addr, kind, want_desc);
    if (found >= 0 && kind inside {SMO_TB_REGION_CHAN, SMO_TB_REGION_IQ}) begin
      found = data_owner(addr, found);
      kind  = pending[found].region_of(addr);
    end
    return found;
  endfunction

  function int job_at_any(longint unsigned addr, output smo_tb_region_e kind, input bit want_desc);
    if (cache_index >= 0 && cache_index < pending.size()) begin
      kind = pending[cache_index].region_of(addr);
      if (kind != SMO_TB_REGION_NONE && kind != SMO_TB_REGION_DESC) return cache_index;
    end
    foreach (pending[i]) begin
      kind = pending[i].region_of(addr);
      if (kind == SMO_TB_REGION_DESC && want_desc && pending[i].reads[SMO_TB_REGION_DESC] > 0)
        continue;
      if (kind != SMO_TB_REGION_NONE) begin
        cache_index = i;
        return i;
      end
    end
    kind = SMO_TB_REGION_NONE;
    return -1;
  endfunction

  function bit in_cpl_ring(longint unsigned addr);
    return addr >= cpl_base && addr < cpl_base + (64'd64 << cpl_log2);
  endfunction

  // AR channel
  function void on_read_burst(longint unsigned addr, int len, int id, bit err,
                              longint unsigned valid_cycle = '1);
    smo_tb_region_e kind;
    int i = job_at(addr, kind, 1);
    smo_tb_sb_job job;
    bit allowed;
    bit delivered;
    if (i < 0) begin
      smo_tb_fail($sformatf("read of %0d beats at %h belongs to no pending job", len + 1, addr));
      return;
    end
    job = pending[i];
    job.reads[kind] += len + 1;
    foreach (forbid_low[f])
      if (addr < forbid_high[f] && addr + 64 * longint'(len + 1) > forbid_low[f])
        smo_tb_fail($sformatf("job %0d reads %s at %h, inside %h to %h, which it must not reach", job.number,
                              kind.name(), addr, forbid_low[f], forbid_high[f]));
    smo_tb_cov().read_burst(kind, job.precode(), job.reads[kind] - (len + 1) < (job.plan.n_groups + 3) / 4,
                            addr, len, err);
    if (kind == SMO_TB_REGION_DESC && job.desc_read_cycle == 0) job.desc_read_cycle = smo_tb_cycle;
    if (kind inside {SMO_TB_REGION_CHAN, SMO_TB_REGION_IQ} && job.first_data_cycle == 0)
      job.first_data_cycle = smo_tb_cycle;
    if (smo_tb_verbose)
      smo_tb_note($sformatf(
                  "AR job %0d %s %h len %0d id %0d%s",
                  job.number,
                  kind.name(),
                  addr,
                  len,
                  id,
                  err ? " (error)" : ""
                  ));

    // An AR already raised when the failed scratch beat came back cannot be taken back
    delivered = job.scratch_error_delivered;
    if (kind == SMO_TB_REGION_SCRATCH && delivered && valid_cycle <= job.scratch_error_cycle) begin
      job.scratch_error_delivered = 0;
      smo_tb_note($sformatf(
                  "job %0d scratch read at %h was raised at cycle %0d, before its failed beat came back at %0d",
                  job.number, addr, valid_cycle, job.scratch_error_cycle));
    end
    allowed = job.read_allowed(kind);
    job.scratch_error_delivered = delivered;

    // After the failed beat of a channel or IQ read the job issues no further data read
    if (data_read_rule && kind inside {SMO_TB_REGION_CHAN, SMO_TB_REGION_IQ, SMO_TB_REGION_SCRATCH} &&
        job.data_error_cycle != 0 && valid_cycle != '1 && valid_cycle > job.data_error_cycle)
      smo_tb_fail($sformatf(
                  "job %0d reads %s at %h, AR valid from cycle %0d, after its failed data beat came back at %0d",
                  job.number, kind.name(), addr, valid_cycle, job.data_error_cycle));
    if (!allowed)
      smo_tb_fail($sformatf(
                  "job %0d (%s detail %0d) reads %s at %h%s",
                  job.number,
                  smo_tb_status_name(
                      job.model_status
                  ),
                  job.model_detail,
                  kind.name(),
                  addr,
                  delivered ? $sformatf(
                      ", AR valid from cycle %0d, failed scratch beat back at %0d",
                      valid_cycle,
                      job.scratch_error_cycle
                  ) : ""
                  ));
    if (kind == SMO_TB_REGION_SCRATCH) check_scratch_read(job, addr, len);
    if (err) begin
      case (kind)
        SMO_TB_REGION_DESC, SMO_TB_REGION_UE, SMO_TB_REGION_GROUP:
        job.injected_status = smo_tb_status_merge(job.injected_status, 2);
        default: job.injected_status = smo_tb_status_merge(job.injected_status, 3);
      endcase
      if (kind == SMO_TB_REGION_NOISE) job.noise_failed = 1;
      // The group table's second pass ends before phase 2 does, and its error stops the job's work there
      if (kind inside {SMO_TB_REGION_GROUP, SMO_TB_REGION_NOISE, SMO_TB_REGION_CHAN, SMO_TB_REGION_IQ})
        job.phase1_read_failed = 1;
      if (kind == SMO_TB_REGION_SCRATCH) job.scratch_read_failed = 1;
      if (job.tp_job()) smo_tb_cov().tp_read_error(job, kind, addr);

      // A table that fails during validation ends the job before its noise; the group table's second pass does not
      if (kind inside {SMO_TB_REGION_DESC, SMO_TB_REGION_UE}) job.fetch_failed_early = 1;
      if (kind == SMO_TB_REGION_GROUP && job.reads[kind] - (len + 1) < (job.plan.n_groups + 3) / 4)
        job.fetch_failed_early = 1;
      smo_tb_note(
          $sformatf(
          "memory: read error injected on %s burst at %h of job %0d", kind.name(), addr, job.number
          ));
    end
  endfunction

  // Bytes of a scratch beat that the model expects the job to have written
  function bit [63:0] scratch_expected_mask(smo_tb_sb_job job, longint unsigned beat);
    bit [63:0] mask = '0;
    if (job.scratch_expected.exists(beat)) return job.scratch_expected[beat];
    for (int b = 0; b < 64; b++) begin
      byte unsigned value;
      mask[b] = smo_model_expect(longint'(beat + b), value) != 0;
    end
    job.scratch_expected[beat] = mask;
    return mask;
  endfunction

  // Ordering rule of phase 2: a scratch beat is read only after every write to it has its response, and no
  // later job has read channel or IQ data before the job's last scratch read
  function void check_scratch_read(smo_tb_sb_job job, longint unsigned addr, int len);
    job.scratch_reads++;
    job.last_scratch_read_cycle = smo_tb_cycle;
    if (addr[5:0] != 0)
      smo_tb_fail($sformatf("job %0d scratch read at %h is not beat aligned", job.number, addr));
    foreach (pending[k])
    if (pending[k].number > job.number && pending[k].first_data_cycle != 0)
      smo_tb_fail($sformatf(
                  "job %0d reads scratch at %h after job %0d read channel or IQ data at cycle %0d",
                  job.number,
                  addr,
                  pending[k].number,
                  pending[k].first_data_cycle
                  ));
    for (int b = 0; b <= len; b++) begin
      longint unsigned beat = (addr & ~64'h3F) + 64 * b;
      bit [63:0] missing;
      if (job.region_of(beat) != SMO_TB_REGION_SCRATCH) begin
        smo_tb_fail($sformatf("job %0d scratch read burst at %h runs out of its area at %h", job.number, addr,
                              beat));
        continue;
      end
      if (job.scratch_writes_open.exists(beat) && job.scratch_writes_open[beat] > 0)
        smo_tb_fail($sformatf(
                    "job %0d reads scratch beat %h with %0d writes to it unanswered",
                    job.number,
                    beat,
                    job.scratch_writes_open[beat]
                    ));
      missing = scratch_expected_mask(job, beat) &
          ~(job.scratch_responded.exists(beat) ? job.scratch_responded[beat] : 64'd0);
      if (missing != 0)
        smo_tb_fail($sformatf(
                    "job %0d reads scratch beat %h before bytes %h of it were written and answered",
                    job.number,
                    beat,
                    missing
                    ));
    end
  endfunction

  // The block has seen the failed beat of a scratch read, so it must issue no further scratch read
  function void on_read_error_delivered(longint unsigned addr);
    smo_tb_region_e kind;
    int i = job_at(addr, kind);
    if (i >= 0 && kind inside {SMO_TB_REGION_CHAN, SMO_TB_REGION_IQ} && pending[i].data_error_cycle == 0)
      pending[i].data_error_cycle = smo_tb_cycle;
    if (i >= 0 && kind == SMO_TB_REGION_SCRATCH && !pending[i].scratch_error_delivered) begin
      pending[i].scratch_error_delivered = 1;
      pending[i].scratch_error_cycle = smo_tb_cycle;
    end
  endfunction

  // AW channel
  function void on_write_burst(smo_tb_wr_burst burst);
    smo_tb_region_e kind;
    longint unsigned addr = burst.addr & ~64'h3F;
    int i;
    if (in_cpl_ring(addr)) begin
      burst.region = SMO_TB_REGION_CPL;
      if (burst.err) fatal_expected = 1;
      smo_tb_cov().write_burst(SMO_TB_REGION_CPL, addr, burst.len, burst.err);
      foreach (pending[k]) begin
        if (pending[k].entry_seen) continue;
        if (pending[k].outstanding != 0)
          smo_tb_fail($sformatf(
                      "completion write of job %0d issued with %0d of its writes unanswered",
                      pending[k].number,
                      pending[k].outstanding
                      ));
        break;
      end
      return;
    end
    i = job_at(addr, kind);
    if (i < 0 || !(kind inside {SMO_TB_REGION_LLR, SMO_TB_REGION_REPORT, SMO_TB_REGION_GRID,
                                SMO_TB_REGION_SCRATCH})) begin
      smo_tb_fail($sformatf(
                  "write burst at %h (%0d beats) outside every LLR buffer, report area, grid, scratch area and ring",
                  burst.addr,
                  burst.len + 1
                  ));
      return;
    end
    check_direction(pending[i]);
    if (kind == SMO_TB_REGION_GRID) begin
      string why;
      if (!pending[i].grid_burst_ok(burst.addr, burst.len, why))
        smo_tb_fail($sformatf(
                    "job %0d grid burst at %h len %0d: %s",
                    pending[i].number,
                    burst.addr,
                    burst.len,
                    why
                    ));
    end
    burst.job_index = pending[i].number;
    smo_tb_cov().write_burst(kind, addr, burst.len, burst.err);
    if (smo_tb_verbose)
      smo_tb_note($sformatf(
                  "AW job %0d %s %h len %0d%s",
                  pending[i].number,
                  kind.name(),
                  burst.addr,
                  burst.len,
                  burst.err ? " (error)" : ""
                  ));
    burst.region = kind;
    pending[i].outstanding++;
    if (kind == SMO_TB_REGION_REPORT && !pending[i].writes_reports())
      smo_tb_fail($sformatf(
                  "job %0d writes reports at %h although it ends with %s%s",
                  pending[i].number,
                  burst.addr,
                  smo_tb_status_name(
                      pending[i].expected_status()
                  ),
                  pending[i].noise_failed ? " after a noise read error" : ""
                  ));
    if (kind == SMO_TB_REGION_SCRATCH) scratch_write_issued(pending[i], burst);
    if (kind == SMO_TB_REGION_SCRATCH && burst.err) smo_tb_cov().tp_write_error(pending[i], addr);
    if (kind == SMO_TB_REGION_LLR && pending[i].phase1_read_failed && pending[i].tp_job() &&
        pending[i].plan.is_tp_ue(pending[i].ue_of(addr)))
      smo_tb_fail($sformatf(
                  "job %0d writes TP LLRs at %h after a read error before phase 2", pending[i].number, burst.addr
                  ));
    if (kind inside {SMO_TB_REGION_LLR, SMO_TB_REGION_GRID, SMO_TB_REGION_SCRATCH} && !pending[i].writes_llrs())
      smo_tb_fail($sformatf(
                  "job %0d writes %s at %h although it stopped before its data",
                  pending[i].number,
                  kind == SMO_TB_REGION_GRID ? "grid" : "LLRs",
                  burst.addr
                  ));
    if (pending[i].entry_seen)
      smo_tb_fail($sformatf("job %0d writes after its completion entry", pending[i].number));
    if (burst.err) begin
      pending[i].injected_status = smo_tb_status_merge(pending[i].injected_status, 4);
      smo_tb_note($sformatf(
                  "memory: write error injected on %s burst at %h of job %0d",
                  kind.name(),
                  burst.addr,
                  pending[i].number
                  ));
    end
  endfunction

  // Scratch write: beats it covers, whole beats in the intermediate area, nothing there after a phase-1 error
  function void scratch_write_issued(smo_tb_sb_job job, smo_tb_wr_burst burst);
    longint unsigned addr = burst.addr & ~64'h3F;
    if (job.scratch_second_half(addr)) begin
      if (burst.addr[5:0] != 0)
        smo_tb_fail($sformatf(
                    "job %0d intermediate-area burst at %h is not beat aligned", job.number, burst.addr));
      if (job.phase1_read_failed)
        smo_tb_fail($sformatf(
                    "job %0d runs phase 2 (write at %h) after a read error before it", job.number, burst.addr));
    end
    for (int b = 0; b <= burst.len; b++) begin
      longint unsigned beat = addr + 64 * b;
      job.scratch_writes_open[beat] = (job.scratch_writes_open.exists(beat) ? job.scratch_writes_open[beat] : 0) + 1;
    end
    if (burst.err) job.scratch_write_failed = 1;
  endfunction

  function smo_tb_sb_job find_job(int number);
    foreach (pending[i]) if (pending[i].number == number) return pending[i];
    return null;
  endfunction

  function smo_tb_sb_job any_job(int number);
    smo_tb_sb_job job = find_job(number);
    if (job != null) return job;
    for (int i = finished.size() - 1; i >= 0; i--) if (finished[i].number == number) return finished[i];
    return null;
  endfunction

  // A job of the other direction writes only after the job before it has every write response, and that job
  // writes nothing more once it has
  function void check_direction(smo_tb_sb_job job);
    smo_tb_sb_job earlier;
    if (job.other_direction_started)
      smo_tb_fail($sformatf(
                  "job %0d writes after job %0d of the other direction has started writing",
                  job.number,
                  job.number + 1
                  ));
    if (job.first_write_cycle != 0) return;
    job.first_write_cycle = smo_tb_cycle;
    earlier = any_job(job.number - 1);
    if (earlier == null || earlier.precode() == job.precode()) return;
    if (earlier.outstanding != 0)
      smo_tb_fail($sformatf(
                  "job %0d (%s) writes while job %0d (%s) before it has %0d writes unanswered",
                  job.number,
                  job.precode() ? "precoding" : "detection",
                  earlier.number,
                  earlier.precode() ? "precoding" : "detection",
                  earlier.outstanding
                  ));
    earlier.other_direction_started = 1;
  endfunction

  // W beat, paired with its AW
  function void on_write_beat(smo_tb_wr_burst burst, longint unsigned addr, smo_beat_t data,
                              smo_strb_t strb);
    smo_tb_sb_job job;
    bit [63:0] mask;
    if (burst.region == SMO_TB_REGION_CPL) begin
      check_entry(addr, data, strb, burst.err);
      return;
    end
    job = find_job(burst.job_index);
    if (job == null) return;
    mask = job.written.exists(addr) ? job.written[addr] : '0;
    if ((mask & strb) != 0)
      smo_tb_fail(
          $sformatf(
          "job %0d writes bytes of beat %h twice (strobes %h)", job.number, addr, mask & strb));
    job.written[addr] = mask | strb;
    if (burst.region == SMO_TB_REGION_GRID && strb != '1)
      smo_tb_fail($sformatf("job %0d grid beat %h written with strobes %h", job.number, addr, strb));
    if (burst.region == SMO_TB_REGION_SCRATCH) begin
      burst.beat_addr.push_back(addr);
      burst.beat_strb.push_back(strb);
      if (job.scratch_second_half(addr) && strb != '1)
        smo_tb_fail($sformatf(
                    "job %0d intermediate-area beat %h written with strobes %h", job.number, addr, strb));
      else if (!job.scratch_second_half(addr)) check_one_run(job, burst, addr, strb, "phase-1");
    end
    if (burst.region == SMO_TB_REGION_LLR && job.tp_job() && job.plan.is_tp_ue(job.ue_of(addr)))
      check_one_run(job, burst, addr, strb, "TP LLR");
    for (int b = 0; b < 64; b++) begin
      byte unsigned   expected;
      byte unsigned   seen;
      smo_tb_region_e kind;
      if (!strb[b]) continue;
      seen = data[8*b+:8];
      kind = job.region_of(addr + b);
      if (kind inside {SMO_TB_REGION_LLR, SMO_TB_REGION_GRID}) job.llr_bytes_seen++;
      else if (kind == SMO_TB_REGION_REPORT) job.report_bytes_seen++;
      else if (kind == SMO_TB_REGION_SCRATCH) begin
        check_scratch_byte(job, addr + b, seen);
        continue;
      end else begin
        smo_tb_fail($sformatf("job %0d writes byte %h outside its buffers", job.number, addr + b));
        continue;
      end
      if (kind == SMO_TB_REGION_LLR && job.tp_job() && job.plan.is_tp_ue(job.ue_of(addr + b)))
        job.tp_llr_bytes_seen++;
      bytes_checked++;
      if (smo_model_expect(longint'(addr + b), expected) == 0) begin
        smo_tb_fail($sformatf(
                    "job %0d writes byte %h that the model does not expect", job.number, addr + b));
        continue;
      end

      // A TP UE's record after a read error has sinr, mse and re_count zero
      if (kind == SMO_TB_REGION_REPORT && job.injected_status == 3 && job.tp_job()) begin
        longint unsigned offset = addr + b - job.plan.base(job.plan.report_base);
        if (job.tp_record.exists(int'(offset / 16)) && offset % 16 < 12 && seen != 0)
          smo_tb_fail($sformatf(
                      "job %0d TP record %0d byte %0d is %02h after a read error, expected 0",
                      job.number,
                      offset / 16,
                      offset % 16,
                      seen
                      ));
      end

      // Reports of a job cut short hold partial means
      if (kind == SMO_TB_REGION_REPORT && job.injected_status inside {2, 3}) continue;

      // After a failed scratch write the TP UE's LLRs and record are not specified, but still written once
      if (seen != expected && job.scratch_write_failed && tp_byte(job, addr + b, kind)) begin
        job.unspecified_bytes++;
        continue;
      end
      if (seen != expected)
        smo_tb_fail($sformatf(
                    "job %0d %s byte %h is %02h, model %02h",
                    job.number,
                    kind.name(),
                    addr + b,
                    seen,
                    expected
                    ));
      else job.good_bytes++;
    end
  endfunction

  // A phase-1 piece or a run of TP LLRs is written by bursts of its own, so the strobed bytes of such a burst
  // follow each other without a gap
  function void check_one_run(smo_tb_sb_job job, smo_tb_wr_burst burst, longint unsigned addr, bit [63:0] strb,
                              string what);
    for (int b = 0; b < 64; b++) begin
      if (!strb[b]) continue;
      if (burst.run_next != 0 && addr + b != burst.run_next) begin
        smo_tb_fail($sformatf(
                    "job %0d %s burst at %h writes byte %h after a gap (next in its run %h)",
                    job.number,
                    what,
                    burst.addr,
                    addr + b,
                    burst.run_next
                    ));
        burst.run_next = 0;
        return;
      end
      burst.run_next = addr + b + 1;
    end
  endfunction

  // A byte of a TP UE's LLR buffer or record
  function bit tp_byte(smo_tb_sb_job job, longint unsigned addr, smo_tb_region_e kind);
    if (kind == SMO_TB_REGION_LLR) return job.plan.is_tp_ue(job.ue_of(addr));
    if (kind == SMO_TB_REGION_REPORT)
      return job.tp_record.exists(int'((addr - job.plan.base(job.plan.report_base)) / 16));
    return 0;
  endfunction

  // Scratch byte: the model's phase-1 word or first-pass output; the padding of an intermediate beat goes
  // unchecked because the specification has those beats written whole
  function void check_scratch_byte(smo_tb_sb_job job, longint unsigned addr, byte unsigned seen);
    byte unsigned expected;
    if (smo_model_expect(longint'(addr), expected) == 0) begin
      if (job.scratch_second_half(addr)) job.scratch_pad_bytes++;
      else smo_tb_fail($sformatf("job %0d writes scratch byte %h that the model does not expect", job.number, addr));
      return;
    end
    bytes_checked++;
    if (seen == expected) job.scratch_good_bytes++;
    else if (job.scratch_write_failed) job.unspecified_scratch_bytes++;
    else
      smo_tb_fail($sformatf(
                  "job %0d scratch byte %h is %02h, model %02h", job.number, addr, seen, expected));
  endfunction

  function void on_write_response(smo_tb_wr_burst burst);
    smo_tb_sb_job job;
    if (burst.region == SMO_TB_REGION_CPL) begin
      complete_entry(burst);
      return;
    end
    job = find_job(burst.job_index);
    if (job == null) return;
    if (burst.region == SMO_TB_REGION_SCRATCH) begin
      for (int b = 0; b <= burst.len; b++) job.scratch_writes_open[(burst.addr & ~64'h3F) + 64 * b]--;
      foreach (burst.beat_addr[k])
      job.scratch_responded[burst.beat_addr[k]] = (job.scratch_responded.exists(
          burst.beat_addr[k]
      ) ? job.scratch_responded[burst.beat_addr[k]] : 64'd0) | burst.beat_strb[k];
    end
    job.outstanding--;
    job.last_response_cycle = smo_tb_cycle;
  endfunction

  function void check_entry(longint unsigned addr, smo_beat_t data, smo_strb_t strb, bit err);
    smo_tb_sb_job job = null;
    int status = int'(data[7:0]);
    int detail = int'(data[15:8]);
    int desc_index = int'(data[31:16]);
    int cycles = int'(data[63:32]);
    int llr_bytes = int'(data[95:64]);
    int report_count = int'(data[127:96]);
    int ring_size = 1 << cpl_log2;
    int occupancy = (cpl_tail_seen - sw_cpl_head) & (2 * ring_size - 1);
    int expected;
    if (fatal_seen) smo_tb_fail("completion entry written after a fatal completion write error");
    if (strb != '1)
      smo_tb_fail($sformatf("completion entry at %h written with strobes %h", addr, strb));
    if (addr != cpl_base + 64 * (cpl_tail_seen & (ring_size - 1)))
      smo_tb_fail(
          $sformatf(
          "completion entry at %h, expected ring index %0d", addr, cpl_tail_seen & (ring_size - 1)
          ));
    if (occupancy >= ring_size)
      smo_tb_fail($sformatf(
                  "completion entry written into a full ring (tail %0h head %0h)",
                  cpl_tail_seen,
                  sw_cpl_head
                  ));
    foreach (pending[i]) begin
      if (!pending[i].entry_seen) begin
        job = pending[i];
        break;
      end
    end
    if (job == null) begin
      smo_tb_fail($sformatf("completion entry at %h with no job pending", addr));
      return;
    end
    smo_tb_cov().completed(job, any_job(job.number - 1), status, detail, occupancy + 1 == ring_size,
                           job.number > 0 && addr == cpl_base);
    job.entry_seen = 1;
    job.entry = data;
    job.entry_cycle = smo_tb_cycle;
    cpl_entries[cpl_tail_seen] = data;
    cpl_tail_seen = (cpl_tail_seen + 1) & (2 * ring_size - 1);
    entries_written++;
    expected = job.expected_status();

    if (desc_index != job.desc_index)
      smo_tb_fail(
          $sformatf(
          "job %0d entry desc_index %0h, expected %0h", job.number, desc_index, job.desc_index));
    if (job.outstanding != 0)
      smo_tb_fail(
          $sformatf(
          "job %0d entry written with %0d of its writes unanswered", job.number, job.outstanding));
    if (status != expected)
      smo_tb_fail($sformatf(
                  "job %0d status %s, expected %s",
                  job.number,
                  smo_tb_status_name(
                      status
                  ),
                  smo_tb_status_name(
                      expected
                  )
                  ));
    if (expected == 1) begin
      if (smo_model_detail_ok(job.handle, detail) == 0)
        smo_tb_fail($sformatf(
                    "job %0d detail %0d, not a rule the job breaks (model %0d)",
                    job.number,
                    detail,
                    job.model_detail
                    ));
    end else if (expected == 5) begin
      if (detail != job.model_detail)
        smo_tb_fail($sformatf(
                    "job %0d detail %0d, expected %0d", job.number, detail, job.model_detail));
    end else if (detail != 0)
      smo_tb_fail($sformatf("job %0d detail %0d, expected 0", job.number, detail));
    if (cycles == 0) smo_tb_fail($sformatf("job %0d entry cycles is 0", job.number));
    if (data[511:128] != '0)
      smo_tb_fail($sformatf("job %0d entry reserved bytes not zero", job.number));

    // Byte counts
    if (llr_bytes != int'(job.llr_bytes_seen))
      smo_tb_fail($sformatf(
                  "job %0d llr_bytes %0d, %0d LLR bytes seen on the bus",
                  job.number,
                  llr_bytes,
                  job.llr_bytes_seen
                  ));
    if (64'(report_count) * 16 != job.report_bytes_seen)
      smo_tb_fail($sformatf(
                  "job %0d report_count %0d, %0d report bytes seen",
                  job.number,
                  report_count,
                  job.report_bytes_seen
                  ));
    case (expected)
      0, 4: begin
        if (llr_bytes != job.model_llr_bytes || report_count != job.model_report_count)
          smo_tb_fail($sformatf(
                      "job %0d llr_bytes %0d report_count %0d, model %0d %0d",
                      job.number,
                      llr_bytes,
                      report_count,
                      job.model_llr_bytes,
                      job.model_report_count
                      ));
        if (job.good_bytes + job.unspecified_bytes != 64'(job.model_bytes))
          smo_tb_fail($sformatf(
                      "job %0d wrote %0d correct bytes (%0d more not specified), model expects %0d",
                      job.number,
                      job.good_bytes,
                      job.unspecified_bytes,
                      job.model_bytes
                      ));
        if (job.tp_job()) check_scratch_total(job);
        if (stats_watched && job.stat_seen.num() != job.expected_stats)
          smo_tb_fail($sformatf(
                      "job %0d gave %0d SINR stats, expected %0d",
                      job.number,
                      job.stat_seen.num(),
                      job.expected_stats
                      ));
      end
      3: begin
        if (report_count != (job.noise_failed ? 0 : job.model_report_count))
          smo_tb_fail($sformatf(
                      "job %0d report_count %0d, expected %0d (model %0d%s)",
                      job.number,
                      report_count,
                      job.noise_failed ? 0 : job.model_report_count,
                      job.model_report_count,
                      job.noise_failed ? ", noise read failed" : ""
                      ));
        if (job.noise_failed && llr_bytes != 0)
          smo_tb_fail(
              $sformatf(
              "job %0d llr_bytes %0d after a noise read error, expected 0", job.number, llr_bytes));
      end
      2: begin
        if (report_count != 0)
          smo_tb_fail(
              $sformatf(
              "job %0d report_count %0d after a fetch error, expected 0", job.number, report_count
              ));
        if (job.fetch_failed_early && llr_bytes != 0)
          smo_tb_fail($sformatf(
                      "job %0d llr_bytes %0d after a fetch error during validation, expected 0",
                      job.number,
                      llr_bytes
                      ));
      end
      1, 5: begin
        if (llr_bytes != 0 || report_count != 0)
          smo_tb_fail($sformatf(
                      "job %0d rejected but llr_bytes %0d report_count %0d",
                      job.number,
                      llr_bytes,
                      report_count
                      ));
      end
      default: ;
    endcase
    smo_tb_note($sformatf(
                "job %0d entry: %s detail %0d llr_bytes %0d reports %0d cycles %0d",
                job.number,
                smo_tb_status_name(
                    status
                ),
                detail,
                llr_bytes,
                report_count,
                cycles
                ));
  endfunction

  // Every phase-1 word and first-pass output written once, and the padding only in whole intermediate beats
  function void check_scratch_total(smo_tb_sb_job job);
    longint unsigned expected = 0;
    foreach (job.plan.ues[u]) expected += job.plan.scratch_written_bytes(u);
    if (job.scratch_good_bytes + job.unspecified_scratch_bytes != expected)
      smo_tb_fail($sformatf(
                  "job %0d wrote %0d scratch bytes as the model gives (%0d more not specified), expected %0d",
                  job.number,
                  job.scratch_good_bytes,
                  job.unspecified_scratch_bytes,
                  expected
                  ));
    smo_tb_note($sformatf(
                "job %0d scratch: %0d bytes checked, %0d padding bytes, %0d reads, last read at cycle %0d",
                job.number,
                job.scratch_good_bytes,
                job.scratch_pad_bytes,
                job.scratch_reads,
                job.last_scratch_read_cycle
                ));
  endfunction

  function void complete_entry(smo_tb_wr_burst burst);
    smo_tb_sb_job job = null;
    foreach (pending[i]) begin
      if (pending[i].entry_seen) begin
        job = pending[i];
        pending.delete(i);
        break;
      end
    end
    cache_index = -1;
    if (job == null) return;
    if (burst.resp != SMO_AXI_RESP_OKAY) begin
      fatal_seen = 1;
      cpl_tail_seen = (cpl_tail_seen - 1) & ((2 << cpl_log2) - 1);
      smo_tb_note($sformatf("memory: completion write of job %0d failed", job.number));
    end
    job.done = 1;
    job.done_cycle = smo_tb_cycle;
    smo_model_retire(job.handle);
    finished.push_back(job);
  endfunction

  // SINR statistics stream inside the block
  function void on_stat(smo_layer_stat_t stat);
    smo_tb_sb_job job = null;
    int key;
    int seq;
    int sinr_bits;
    int erased;
    int report_idx;
    int group;
    foreach (pending[i]) begin
      if (pending[i].slot == int'(stat.slot) && !pending[i].entry_seen) begin
        job = pending[i];
        break;
      end
    end
    stats_total++;
    if (job == null) begin
      smo_tb_fail($sformatf("SINR stat for slot %0d with no job in it", stat.slot));
      return;
    end
    if (job.precode()) begin
      smo_tb_fail($sformatf(
                  "precoding job %0d gave a SINR stat for PRB %0d layer %0d, a precoding PRB gives none",
                  job.number,
                  stat.prb,
                  stat.layer
                  ));
      return;
    end
    if (!job.prb_seq.exists(int'(stat.prb))) begin
      smo_tb_fail($sformatf("job %0d SINR stat for PRB %0d outside its groups", job.number, stat.prb
                  ));
      return;
    end
    seq = job.prb_seq[int'(stat.prb)];
    smo_tb_cov().layer_stat(job.plan.is_ssor(), stat.erased);
    key = 8 * int'(stat.prb) + int'(stat.layer);
    if (job.stat_seen.exists(key))
      smo_tb_fail($sformatf(
                  "job %0d SINR stat for PRB %0d layer %0d twice", job.number, stat.prb, stat.layer
                  ));
    job.stat_seen[key] = 1;
    job.stat_erased[key] = stat.erased;
    job.stat_sinr[key] = stat.sinr;
    group = job.prb_group[int'(stat.prb)];
    group = 8 * group + int'(stat.layer);
    report_idx = (group < job.group_report.size()) ? job.group_report[group] : -1;
    if (report_idx != int'(stat.report_idx))
      smo_tb_fail($sformatf(
                  "job %0d PRB %0d layer %0d report_idx %0d, expected %0d",
                  job.number,
                  stat.prb,
                  stat.layer,
                  stat.report_idx,
                  report_idx
                  ));
    if (smo_model_stat(job.handle, seq, int'(stat.layer), sinr_bits, erased) == 0)
      smo_tb_fail($sformatf(
                  "job %0d: model has no stat for PRB %0d (seq %0d) layer %0d",
                  job.number,
                  stat.prb,
                  seq,
                  stat.layer
                  ));
    else if (32'(sinr_bits) != stat.sinr || erased != int'(stat.erased))
      smo_tb_fail($sformatf(
                  "job %0d PRB %0d layer %0d SINR %08h erased %0d, model %08h erased %0d",
                  job.number,
                  stat.prb,
                  stat.layer,
                  stat.sinr,
                  stat.erased,
                  sinr_bits,
                  erased
                  ));
    if (sinr_fd != 0)
      $fdisplay(
          sinr_fd,
          "%0d %04h %0d %0d %0d %0d %0d %08h %g",
          job.number,
          job.desc_index,
          seq,
          stat.prb,
          stat.layer,
          stat.report_idx,
          stat.erased,
          stat.sinr,
          smo_tb_fp32_real(
              stat.sinr
          )
      );
  endfunction

  function void close();
    if (sinr_fd != 0) $fclose(sinr_fd);
    sinr_fd = 0;
  endfunction
endclass
