// Test cases of tb_jobq for transform-precoded jobs, included in the module

// Scratch bytes a TP job needs, from the specification's table
function automatic longint tp_scratch_need(job_c j);
  longint need;
  need = 0;
  for (int u = 0; u < j.n_ues; u++) begin
    if (j.u_tp[u][0] && tp_size_index(j.u_prb_total[u]) >= 0)
      need += 2 * data_symbols(j) * tp_symbol_bytes(j, u);
  end
  return need;
endfunction

// Five UEs over five groups. UE 1 is a QPSK TP UE over PRBs 2 to 7 and UE 3 a
// pi/2-BPSK TP UE over PRBs 5 to 13 (M1 = 9, so its k1 wraps twice in one PRB
// step). Both share their groups with the other UEs' layers.
function automatic job_c tp_base_job();
  job_c j;
  int layers[5] = '{2, 1, 1, 1, 3};
  int qm0[5] = '{4, 2, 6, 1, 8};
  j = new(next_job_id++);
  j.job_type = 2;
  j.n_ues = 5;
  for (int u = 0; u < 5; u++) begin
    j.u_layers[u] = layers[u];
    for (int v = 0; v < 8; v++) j.u_qm[u][v] = (v < layers[u]) ? ((v == 0) ? qm0[u] : 2 + 2 * (v % 4)) : 15;
    j.u_llr[u] = 64'h0000_4000_0000_0000 + longint'(j.id) * 64'h100_0000 + longint'(u) * 64'h10_0000;
    j.u_tp[u] = 2 * $urandom_range(0, 127) + ((u == 1 || u == 3) ? 1 : 0);
    j.u_prb_total[u] = 0;
  end
  j.n_groups = 5;
  j.g_first = '{default: 0};
  j.g_first[0] = 2;
  j.g_count[0] = 3;
  j.g_nue[0] = 2;
  j.g_ue[0][0] = 1;
  j.g_ue[0][1] = 0;
  j.g_first[1] = 5;
  j.g_count[1] = 3;
  j.g_nue[1] = 3;
  j.g_ue[1][0] = 1;
  j.g_ue[1][1] = 3;
  j.g_ue[1][2] = 2;
  j.g_first[2] = 8;
  j.g_count[2] = 4;
  j.g_nue[2] = 2;
  j.g_ue[2][0] = 4;
  j.g_ue[2][1] = 3;
  j.g_first[3] = 12;
  j.g_count[3] = 2;
  j.g_nue[3] = 1;
  j.g_ue[3][0] = 3;
  j.g_first[4] = 20;
  j.g_count[4] = 2;
  j.g_nue[4] = 2;
  j.g_ue[4][0] = 0;
  j.g_ue[4][1] = 2;
  tp_fill_totals(j);
  j.symbol_mask = 14'b01101111111011;
  j.scratch_base = j.scratch_base + 64 * $urandom_range(0, 1000) + $urandom_range(0, 63);
  j.scratch_size = tp_scratch_need(j) + $urandom_range(0, 1) * $urandom_range(0, 5000);
  return j;
endfunction

function automatic void tp_fill_totals(job_c j);
  for (int u = 0; u < MAX_UES; u++) j.u_prb_total[u] = 0;
  for (int g = 0; g < j.n_groups; g++) begin
    for (int e = j.g_nue[g]; e < 8; e++) j.g_ue[g][e] = 8'hEE;
    for (int e = 0; e < j.g_nue[g]; e++) j.u_prb_total[j.g_ue[g][e]] += j.g_count[g];
  end
endfunction

// A random TP job: TP UEs on runs of table sizes that may overlap, groups cut at
// every run boundary and at random places, and other UEs' layers sharing the groups
function automatic job_c tp_random_job(int max_tp, int max_other, int max_size_row);
  job_c j;
  int n_tp;
  int n_other;
  int tp_list[$];
  int run_start[MAX_UES];
  int run_end[MAX_UES];
  int points[$];
  int cursor;
  int prev_start;
  j = new(next_job_id++);
  j.job_type = 2;
  n_tp = $urandom_range(1, max_tp);
  n_other = $urandom_range(0, max_other);
  j.n_ues = n_tp + n_other;
  for (int u = 0; u < j.n_ues; u++) tp_list.push_back(u);
  tp_list.shuffle();
  while (tp_list.size() > n_tp) void'(tp_list.pop_back());
  for (int u = 0; u < j.n_ues; u++) begin
    j.u_tp[u] = 2 * $urandom_range(0, 127);
    j.u_layers[u] = $urandom_range(1, 3);
    for (int v = 0; v < 8; v++) begin
      j.u_qm[u][v] = (v < j.u_layers[u]) ? 2 * $urandom_range(1, 4) : $urandom_range(0, 15);
    end
    j.u_llr[u] = 64'h0000_4000_0000_0000 + longint'(j.id) * 64'h100_0000 + longint'(u) * 64'h10_0000 +
        64 * $urandom_range(0, 100);
    j.u_prb_total[u] = 0;
  end
  foreach (tp_list[t]) begin
    int u;
    u = tp_list[t];
    j.u_tp[u] |= 1;
    j.u_layers[u] = 1;
    j.u_qm[u][0] = ($urandom_range(0, 4) == 0) ? 1 : 2 * $urandom_range(1, 4);
  end
  // Runs: after the one before, or starting inside it
  cursor = $urandom_range(0, 3);
  prev_start = cursor;
  foreach (tp_list[t]) begin
    int u;
    int n;
    int start;
    u = tp_list[t];
    n = TP_SIZE_TABLE[$urandom_range(0, max_size_row)][0];
    if (t > 0 && cursor > prev_start && $urandom_range(0, 2) != 0) start = $urandom_range(prev_start, cursor - 1);
    else start = cursor + (($urandom_range(0, 2) == 0) ? $urandom_range(1, 3) : 0);
    while (start + n > 273) n = TP_SIZE_TABLE[$urandom_range(0, 4)][0];
    if (start + n > 273) start = 273 - n;
    run_start[u] = start;
    run_end[u] = start + n;
    prev_start = start;
    if (run_end[u] > cursor) cursor = run_end[u];
    points.push_back(run_start[u]);
    points.push_back(run_end[u]);
  end
  for (int c = $urandom_range(0, 8); c > 0; c--) points.push_back($urandom_range(0, cursor));
  if (n_other > 0 && cursor + 4 <= 273) points.push_back(cursor + $urandom_range(1, 4));
  points.sort();
  points = points.unique();
  // One group per piece: the TP UEs whose run covers it, then other UEs while the layers fit
  j.n_groups = 0;
  for (int k = 0; k + 1 < points.size(); k++) begin
    int g;
    int layer_sum;
    g = j.n_groups;
    j.g_first[g] = points[k];
    j.g_count[g] = points[k+1] - points[k];
    j.g_nue[g] = 0;
    layer_sum = 0;
    foreach (tp_list[t]) begin
      int u;
      u = tp_list[t];
      if (run_start[u] <= points[k] && points[k+1] <= run_end[u]) begin
        j.g_ue[g][j.g_nue[g]] = u;
        j.g_nue[g]++;
        layer_sum++;
      end
    end
    if (j.g_nue[g] == 0 && $urandom_range(0, 1) == 0) continue;
    for (int t = $urandom_range(0, 4); t > 0 && n_other > 0; t--) begin
      int u;
      bit listed;
      u = $urandom_range(0, j.n_ues - 1);
      listed = j.u_tp[u][0];
      for (int e = 0; e < j.g_nue[g]; e++) if (j.g_ue[g][e] == u) listed = 1;
      if (!listed && j.g_nue[g] < 8 && layer_sum + j.u_layers[u] <= 8) begin
        j.g_ue[g][j.g_nue[g]] = u;
        j.g_nue[g]++;
        layer_sum += j.u_layers[u];
      end
    end
    if (j.g_nue[g] == 0) continue;
    // The TP UEs need not come first in a group
    for (int e = j.g_nue[g] - 1; e > 0; e--) begin
      int other;
      int keep;
      other = $urandom_range(0, e);
      keep = j.g_ue[g][e];
      j.g_ue[g][e] = j.g_ue[g][other];
      j.g_ue[g][other] = keep;
    end
    j.n_groups++;
  end
  tp_fill_totals(j);
  j.symbol_mask = $urandom_range(1, 14'h3FFF);
  if ($urandom_range(0, 3) == 0) j.symbol_mask |= 16'hC000;
  if ($urandom_range(0, 2) == 0) begin
    j.ssor   = 1;
    j.sweeps = $urandom_range(1, 4);
    j.omega  = $urandom_range(1, 255);
  end
  j.scratch_base = j.scratch_base + 64 * $urandom_range(0, 1000) + $urandom_range(0, 63);
  j.scratch_size = tp_scratch_need(j) + (($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 100000));
  return j;
endfunction

// The case must break exactly the one rule it means to
function automatic void expect_alone(job_c j, int detail, string what);
  expect_outcome(j, SMO_ST_DESC_ERROR, detail, what);
  foreach (j.exp_details[k])
  if (j.exp_details[k] != detail)
    fail($sformatf("%s: the case breaks rule %0d as well", what, j.exp_details[k]));
endfunction

// Rules 21 to 25 one at a time, with the cases next to each rule that must pass
task automatic test_tp_rules();
  job_c j;
  setup_rings(2, 2);

  j = tp_base_job();
  run_one(j);
  expect_outcome(j, SMO_ST_OK, 0, "base TP job");
  if (!j.exp_phase2 || j.exp_tp_cmds.size() != 2) fail("the base TP job does not have two TP UEs");

  // Rule 21: a TP UE with two layers
  j = tp_base_job();
  j.u_layers[1] = 2;
  j.u_qm[1][1] = 4;
  run_one(j);
  expect_alone(j, 21, "rule 21");

  // Rule 22: code 1 on a UE without the TP flag, in layer 0, in a later layer, and with tp bits 7:1 set
  j = tp_base_job();
  j.u_qm[2][0] = 1;
  run_one(j);
  expect_alone(j, 22, "rule 22, layer 0");
  j = tp_base_job();
  j.u_qm[4][2] = 1;
  run_one(j);
  expect_alone(j, 22, "rule 22, layer 2");
  j = tp_base_job();
  j.u_tp[0] = 8'hFE;
  j.u_qm[0][1] = 1;
  run_one(j);
  expect_alone(j, 22, "rule 22, tp byte 0xFE");
  // Code 1 is a modulation only in TP jobs, and code 3 never
  j = tp_base_job();
  j.job_type = 0;
  run_one(j);
  expect_alone(j, 11, "code 1 in a type 0 job");
  j = tp_base_job();
  j.u_qm[1][0] = 3;
  run_one(j);
  expect_alone(j, 11, "code 3 on a TP UE");

  // Rule 23: UE 3 over 11 PRBs, and over 10, which passes
  j = tp_base_job();
  j.g_count[3] = 4;
  tp_fill_totals(j);
  j.scratch_size = 64'hFFFF_FFFF;
  run_one(j);
  expect_alone(j, 23, "rule 23, 11 PRBs");
  j = tp_base_job();
  j.g_count[3] = 3;
  tp_fill_totals(j);
  j.scratch_size = tp_scratch_need(j);
  run_one(j);
  expect_outcome(j, SMO_ST_OK, 0, "10 PRBs");

  // Rule 24: one byte short fails, the exact size passes, address bits 63:48 and 5:0 are ignored
  j = tp_base_job();
  j.scratch_size = tp_scratch_need(j) - 1;
  run_one(j);
  expect_alone(j, 24, "rule 24");
  j = tp_base_job();
  j.scratch_size = tp_scratch_need(j);
  j.scratch_base |= 64'hA5A5_0000_0000_003F;
  run_one(j);
  expect_outcome(j, SMO_ST_OK, 0, "exact scratch size");
  j = tp_base_job();
  j.scratch_size = 0;
  j.symbol_mask = 14'h0001;
  run_one(j);
  expect_alone(j, 24, "rule 24, empty scratch area");

  // Rule 25: a gap in UE 3's run inside one table beat, and UE 1 listed again in the next beat
  j = tp_base_job();
  j.g_first[3] = 13;
  run_one(j);
  expect_alone(j, 25, "rule 25, same beat");
  j = tp_base_job();
  j.g_ue[4][2] = 1;
  j.g_nue[4] = 3;
  tp_fill_totals(j);
  j.scratch_size = 64'hFFFF_FFFF;
  run_one(j);
  expect_alone(j, 25, "rule 25, next beat");
  // UE 3 on a run that is contiguous across the beat boundary (10 PRBs) passes
  j = tp_base_job();
  j.g_count[3] = 1;
  j.g_first[4] = 13;
  j.g_ue[4][1] = 3;
  tp_fill_totals(j);
  j.scratch_size = 64'hFFFF_FFFF;
  run_one(j);
  expect_outcome(j, SMO_ST_OK, 0, "run across the beat boundary");

  // The scratch entry is read with the UE table: alone in the last beat when n_ues is a multiple
  // of four, where a read error fails the job
  j = tp_base_job();
  j.n_ues = 4;
  j.g_nue[2] = 1;
  j.g_ue[2][0] = 3;
  tp_fill_totals(j);
  j.scratch_size = tp_scratch_need(j);
  run_one(j);
  expect_outcome(j, SMO_ST_OK, 0, "four UEs");
  j = tp_base_job();
  j.n_ues = 4;
  j.g_nue[2] = 1;
  j.g_ue[2][0] = 3;
  tp_fill_totals(j);
  j.scratch_size = tp_scratch_need(j) - 64;
  run_one(j);
  expect_alone(j, 24, "four UEs, rule 24");
  j = tp_base_job();
  j.n_ues = 4;
  j.g_nue[2] = 1;
  j.g_ue[2][0] = 3;
  tp_fill_totals(j);
  read_error_at[(j.ue_base+64)>>6] = 1;
  run_one(j);
  expect_outcome(j, SMO_ST_FETCH_ERROR, 0, "read error on the scratch entry");
  read_error_at.delete();
  // A broken rule in the clean beat outranks the read error
  j = tp_base_job();
  j.u_layers[1] = 2;
  j.u_qm[1][1] = 4;
  read_error_at[(j.ue_base+64)>>6] = 1;
  run_one(j);
  expect_alone(j, 21, "rule 21 beside a read error");
  read_error_at.delete();

  // Rules of the earlier steps still come first
  j = tp_base_job();
  j.n_groups = 0;
  run_one(j);
  expect_alone(j, 1, "rule 1 on a TP job");
  j = tp_base_job();
  j.u_prb_total[2] += 1;
  run_one(j);
  expect_alone(j, 12, "rule 12 on a TP job");
endtask

// A type 2 job without a TP UE gives the commands of the same job as type 0
task automatic test_tp_none();
  setup_rings(2, 2);
  for (int n = 0; n < 12; n++) begin
    job_c plain;
    job_c twin;
    plain = (n == 0) ? base_job() : new(next_job_id++);
    if (n != 0) plain.randomize_valid(12, (n % 3 == 0) ? 8 : 10, 4);
    if (n % 4 == 1) begin
      plain.ssor   = 1;
      plain.sweeps = $urandom_range(1, 4);
      plain.omega  = $urandom_range(1, 255);
    end
    twin = new plain;
    twin.job_type = 2;
    // Bits 7:1 of tp set, bit 0 clear, and a scratch entry that would fail rule 24 for a TP UE
    for (int u = 0; u < MAX_UES; u++) twin.u_tp[u] = 8'hFE & $urandom;
    twin.scratch_size = 0;
    run_one(plain);
    expect_outcome(plain, SMO_ST_OK, 0, "type 0 job");
    run_one(twin);
    expect_outcome(twin, SMO_ST_OK, 0, "type 2 job without a TP UE");
    if (twin.exp_phase2) fail("the type 2 twin has a TP UE");
    if (plain.got_cmds.size() != twin.got_cmds.size())
      fail($sformatf("twin jobs %0d and %0d: %0d and %0d commands", plain.id, twin.id,
                     plain.got_cmds.size(), twin.got_cmds.size()));
    else
      foreach (plain.got_cmds[k]) begin
        smo_prb_cmd_t a;
        smo_prb_cmd_t b;
        a = plain.got_cmds[k];
        b = twin.got_cmds[k];
        a.slot = 0;
        b.slot = 0;
        if (a !== b) fail($sformatf("twin jobs %0d and %0d: command %0d differs", plain.id, twin.id, k));
      end
    if (twin.tp_cmds_seen != 0) fail("TP command for a job without a TP UE");
  end
endtask

// TP jobs with up to four TP UEs sharing their PRBs with other UEs, back to back in the ring
task automatic test_tp_shared();
  setup_rings(3, 3);
  for (int n = 0; n < 24; n++) begin
    job_c j;
    case (n % 4)
      0: j = tp_random_job(2, 4, 18);
      1: j = tp_random_job(4, 6, 25);
      2: j = tp_random_job(3, 8, 12);
      default: j = tp_random_job(1, 2, TP_SIZES - 1);
    endcase
    if (n == 0) j = tp_base_job();
    wait_ring_space();
    post_job(j);
    expect_outcome(j, SMO_ST_OK, 0, "random TP job");
    if (n % 3 == 2) doorbell();
    idft_ready_pct = $urandom_range(10, 100);
  end
  doorbell();
  service(400000, 24);
  wait_idle(20000);
  if (tp_cmds_checked == 0 || tp_ctx_checked == 0) fail("no TP command or TP UE context was checked");
endtask

// Aborts, group re-read errors and write errors in TP jobs. The TP commands still come,
// all of them, between the last PRB command and the end-of-job command.
task automatic test_tp_errors();
  setup_rings(2, 2);
  for (int n = 0; n < 12; n++) begin
    job_c j;
    j = tp_random_job(3, 4, 20);
    case (n % 4)
      0: j.abort_after = 0;
      1: j.abort_after = $urandom_range(1, 6);
      2: j.write_error = 1;
      default: gen_error_at[(j.group_base+64*$urandom_range(0, (j.n_groups-1)/4))>>6] = 1;
    endcase
    idft_ready_pct = $urandom_range(5, 100);
    wait_ring_space();
    post_job(j);
    doorbell();
  end
  service(200000, 12);
endtask

// TP and plain detection jobs alternating, with long done delays. A TP job is a detection job for
// the change of direction, so each one's commands may start before the other type's job is done.
task automatic test_tp_mixed();
  setup_rings(3, 3);
  done_min = 50;
  done_max = 400;
  for (int n = 0; n < 16; n++) begin
    job_c j;
    if (n % 2 == 0) j = tp_random_job(2, 3, 12);
    else begin
      j = new(next_job_id++);
      j.randomize_valid(4, 6, 3);
      j.job_type = (n % 4 == 3 && PRECODER) ? 1 : 0;
      j.llr_scale = (j.job_type == 1) ? 6552 : j.llr_scale;
    end
    wait_ring_space();
    post_job(j);
    expect_outcome(j, (j.job_type == 1) ? precode_status() : SMO_ST_OK, (j.job_type == 1) ? precode_detail() : 0,
                   "mixed job");
    doorbell();
  end
  service(200000, 16);
  wait_idle(20000);
  $display("%0d TP and detection jobs overlapped", tp_detect_overlaps);
  if (tp_detect_overlaps == 0) fail("no TP job and detection job overlapped in the datapath");
endtask

// 32 UEs, of which only the first and the last are TP UEs: UE 0 pi/2-BPSK over 5 PRBs, UE 31
// 256-QAM over 16 PRBs, and UEs 1 to 30 with two layers each in groups of four
function automatic job_c tp_wide_job();
  job_c j;
  j = new(next_job_id++);
  j.job_type = 2;
  j.n_ues = 32;
  for (int u = 0; u < 32; u++) begin
    bit tp;
    tp = u == 0 || u == 31;
    j.u_tp[u] = 2 * $urandom_range(0, 127) + (tp ? 1 : 0);
    j.u_layers[u] = tp ? 1 : 2;
    for (int v = 0; v < 8; v++) j.u_qm[u][v] = (v < j.u_layers[u]) ? 2 * (1 + (u + v) % 4) : 15;
    j.u_llr[u] = 64'h0000_4000_0000_0000 + longint'(j.id) * 64'h100_0000 + longint'(u) * 64'h10_0000;
  end
  j.u_qm[0][0] = 1;
  j.u_qm[31][0] = 8;
  j.n_groups = 10;
  j.g_first = '{default: 0};
  for (int g = 0; g < 8; g++) begin
    j.g_first[g] = g;
    j.g_count[g] = 1;
    j.g_nue[g] = (g == 7) ? 2 : 4;
    for (int e = 0; e < j.g_nue[g]; e++) j.g_ue[g][e] = 1 + 4 * g + e;
  end
  j.g_first[8] = 8;
  j.g_count[8] = 5;
  j.g_nue[8] = 1;
  j.g_ue[8][0] = 0;
  j.g_first[9] = 13;
  j.g_count[9] = 16;
  j.g_nue[9] = 1;
  j.g_ue[9][0] = 31;
  tp_fill_totals(j);
  j.symbol_mask = 14'h3FFF;
  j.scratch_size = tp_scratch_need(j);
  return j;
endfunction

// Expected TP records written out from the interface specification. Size indices count the
// 53 sizes from 0 (N = 5 is 4, 6 is 5, 9 is 7 and 16 is 11).
function automatic void expect_tp_records(job_c j, int count, int records[$], int ues[$], int sizes[$],
                                          smo_mod_e mods[$], bit ssor, string what);
  smo_rpt_cfg_t c;
  logic [SMO_MAX_UE_LAYERS-1:0] tp_records;
  c = j.got_sinr;
  tp_records = '0;
  foreach (records[k]) tp_records[records[k]] = 1'b1;
  if (!j.sinr_seen) begin
    fail($sformatf("%s: no sinr configuration", what));
    return;
  end
  if (c.report_count != 7'(count) || c.report_tp != tp_records || c.ssor != ssor ||
      c.llr_scale != ((records.size() != 0) ? 16'(j.llr_scale) : 16'd0))
    fail($sformatf("%s: count %0d, TP records 0x%016x, ssor %0d, llr_scale 0x%04x", what, c.report_count,
                   c.report_tp, c.ssor, c.llr_scale));
  foreach (records[k]) begin
    if (c.report_ue[records[k]] != SMO_UE_W'(ues[k]) ||
        c.report_size[records[k]] != SMO_TP_SIZE_IDX_W'(sizes[k]) || c.report_mod[records[k]] != mods[k])
      fail($sformatf("%s: record %0d has UE %0d, size %0d and modulation %0d", what, records[k],
                     c.report_ue[records[k]], c.report_size[records[k]], c.report_mod[records[k]]));
  end
endfunction

// The report configuration of TP jobs, in exact and SSOR mode, against values written out by hand.
// The sinr configuration of a TP job comes (last TP UE + 1) + (TP UEs) cycles after the ldl one.
task automatic test_tp_report();
  job_c j;
  int no_records[$];
  smo_mod_e no_mods[$];
  setup_rings(2, 2);
  for (int pass = 0; pass < 4; pass++) begin
    j = tp_base_job();
    j.llr_scale = 16'h1234 + pass;
    if (pass % 2 == 1) begin
      j.ssor   = 1;
      j.sweeps = 3;
      j.omega  = 77;
    end
    ready_pct = (pass >= 2) ? 20 : 70;
    run_one(j);
    expect_outcome(j, SMO_ST_OK, 0, "base TP job");
    expect_tp_records(j, 8, '{2, 4}, '{1, 3}, '{5, 7}, '{SMO_MOD_QPSK, SMO_MOD_QPSK}, pass % 2,
                      $sformatf("base TP job, pass %0d", pass));
    if (j.sinr_gap != 6) fail($sformatf("base TP job: sinr configuration %0d cycles after the ldl one", j.sinr_gap));
  end
  ready_pct = 70;
  for (int pass = 0; pass < 2; pass++) begin
    j = tp_wide_job();
    j.ssor = pass;
    j.sweeps = pass;
    j.omega = 200 * pass;
    run_one(j);
    expect_outcome(j, SMO_ST_OK, 0, "32 UEs");
    expect_tp_records(j, 62, '{0, 61}, '{0, 31}, '{4, 11}, '{SMO_MOD_QPSK, SMO_MOD_256QAM}, pass,
                      $sformatf("32 UEs, pass %0d", pass));
    if (j.sinr_gap != 34) fail($sformatf("32 UEs: sinr configuration %0d cycles after the ldl one", j.sinr_gap));
  end
  // As a type 0 job, with UE 3 on QPSK, the tp bytes are ignored and no record is a TP one
  j = tp_base_job();
  j.job_type = 0;
  j.u_qm[3][0] = 2;
  run_one(j);
  expect_outcome(j, SMO_ST_OK, 0, "base job as type 0");
  expect_tp_records(j, 8, no_records, no_records, no_records, no_mods, 0, "base job as type 0");
endtask

// Release 1.0.1: a TP job, valid in release 1.1, stops at the descriptor with rule 17
task automatic test_tp_off();
  setup_rings(2, 2);
  reg_expect(SMO_REG_BUILD, 32'h0101_0000 | PRECODER);
  for (int n = 0; n < 8; n++) begin
    job_c j;
    j = (n == 0) ? tp_base_job() : tp_random_job(3, 4, 20);
    run_one(j);
    expect_outcome(j, SMO_ST_DESC_ERROR, 17, "TP job in release 1.0.1");
    if (j.reads_seen[SMO_RD_UE] || j.tp_cmds_seen != 0) fail("a TP job went past its descriptor");
  end
  // Job types 0 and 1 still run, with random tp bytes (store_job) that they must ignore
  for (int n = 0; n < 4; n++) begin
    job_c j;
    j = base_job();
    j.job_type = n % 2;
    j.llr_scale = 528;
    run_one(j);
    expect_outcome(j, (n % 2) ? precode_status() : SMO_ST_OK, (n % 2) ? precode_detail() : 0,
                   "type 0 or 1 job");
  end
endtask
