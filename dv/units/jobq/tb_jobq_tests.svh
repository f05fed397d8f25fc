// Test cases of tb_jobq, included in the module

// Small valid job used as the base of the directed cases
function automatic job_c base_job();
  job_c j;
  j = new(next_job_id++);
  j.n_ues = 6;
  for (int u = 0; u < 6; u++) begin
    j.u_layers[u] = 1 + (u % 3);
    for (int v = 0; v < 8; v++) j.u_qm[u][v] = (v < j.u_layers[u]) ? 2 + 2 * ((u + v) % 4) : 0;
    j.u_llr[u] = 64'h0000_4000_0000_0000 + longint'(j.id) * 64'h100_0000 + longint'(u) * 64'h10_0000;
    j.u_prb_total[u] = 0;
  end
  j.n_groups = 5;
  j.g_first = '{default: 0};
  j.g_first[0] = 2;
  j.g_count[0] = 3;
  j.g_nue[0] = 2;
  j.g_ue[0][0] = 0;
  j.g_ue[0][1] = 1;
  j.g_first[1] = 5;
  j.g_count[1] = 1;
  j.g_nue[1] = 3;
  j.g_ue[1][0] = 2;
  j.g_ue[1][1] = 0;
  j.g_ue[1][2] = 3;
  j.g_first[2] = 9;
  j.g_count[2] = 2;
  j.g_nue[2] = 1;
  j.g_ue[2][0] = 4;
  j.g_first[3] = 11;
  j.g_count[3] = 1;
  j.g_nue[3] = 2;
  j.g_ue[3][0] = 5;
  j.g_ue[3][1] = 1;
  j.g_first[4] = 20;
  j.g_count[4] = 2;
  j.g_nue[4] = 3;
  j.g_ue[4][0] = 3;
  j.g_ue[4][1] = 4;
  j.g_ue[4][2] = 0;
  for (int g = 0; g < 5; g++) begin
    for (int e = j.g_nue[g]; e < 8; e++) j.g_ue[g][e] = 8'hEE;
    for (int e = 0; e < j.g_nue[g]; e++) j.u_prb_total[j.g_ue[g][e]] += j.g_count[g];
  end
  j.symbol_mask = 14'b01101111111011;
  return j;
endfunction

// Add UEs to one group until it holds more than eight layers, if the job has enough UEs
function automatic void add_layers_past_eight(job_c j);
  int g;
  int layer_sum;
  g = $urandom_range(0, j.n_groups - 1);
  layer_sum = 0;
  for (int e = 0; e < j.g_nue[g]; e++) layer_sum += j.u_layers[j.g_ue[g][e]];
  for (int u = 0; u < j.n_ues && j.g_nue[g] < 8 && layer_sum <= 8; u++) begin
    bit listed;
    listed = 0;
    for (int e = 0; e < j.g_nue[g]; e++) if (j.g_ue[g][e] == u) listed = 1;
    if (!listed) begin
      j.g_ue[g][j.g_nue[g]] = u;
      j.g_nue[g]++;
      layer_sum += j.u_layers[u];
      j.u_prb_total[u] += j.g_count[g];
    end
  end
endfunction

// Post one job, ring the doorbell and wait for its completion
task automatic run_one(job_c j);
  int target;
  wait_ring_space();
  post_job(j);
  doorbell();
  target = completed + 1;
  service(20000, target);
endtask

// Register reset values, access rules, ring rules and counters
task automatic test_regs();
  int unsigned value;
  reg_expect(SMO_REG_ID, SMO_ID_VALUE);
  // The specification's values: 0x01010000 for release 1.0.1, 0x00010100 for release 1.1
  reg_expect(SMO_REG_BUILD, (TP ? 32'h0001_0100 : 32'h0101_0000) | PRECODER);
  reg_expect(SMO_REG_CTRL, 0);
  reg_expect(SMO_REG_STATUS, 1);
  for (int a = 12'h010; a <= 12'h078; a += 4) begin
    int resp;
    resp = (a inside {12'h010, 12'h014, 12'h018, 12'h01C, 12'h020, 12'h030, 12'h034, 12'h038, 12'h03C, 12'h040,
                      12'h050, 12'h054, 12'h058, 12'h060, 12'h070, 12'h074, 12'h078}) ? 0 : 2;
    reg_read(a, value, resp);
    if (value != 0) fail($sformatf("register 0x%03x resets to 0x%08x", a, value));
  end
  reg_read(12'hFFC, value, 2);
  reg_write(12'h100, 1, 2);
  reg_write(SMO_REG_ID, 0);
  reg_expect(SMO_REG_ID, SMO_ID_VALUE);
  // Bases keep bits 31:6, WSTRB is ignored
  s_axil_wstrb <= 4'h0;
  reg_write(SMO_REG_DESC_BASE_LO, 32'hDEAD_BEEF);
  s_axil_wstrb <= 4'hF;
  reg_expect(SMO_REG_DESC_BASE_LO, 32'hDEAD_BEC0);
  reg_write(SMO_REG_DESC_BASE_HI, 32'h1234_5678);
  reg_expect(SMO_REG_DESC_BASE_HI, 32'h0000_5678);
  reg_write(SMO_REG_CPL_BASE_LO, 32'h0000_1040);
  reg_expect(SMO_REG_CPL_BASE_LO, 32'h0000_1040);
  reg_write(SMO_REG_DESC_SIZE, 15);
  reg_expect(SMO_REG_DESC_SIZE, 12);
  reg_write(SMO_REG_DESC_SIZE, 3);
  reg_expect(SMO_REG_DESC_SIZE, 3);
  // Ring registers are locked while enabled
  reg_write(SMO_REG_CTRL, 1);
  reg_write(SMO_REG_DESC_SIZE, 5);
  reg_expect(SMO_REG_DESC_SIZE, 3);
  reg_write(SMO_REG_CPL_BASE_LO, 32'h0000_2000);
  reg_expect(SMO_REG_CPL_BASE_LO, 32'h0000_1040);
  reg_write(SMO_REG_CTRL, 0);
  reg_expect(SMO_REG_CTRL, 0);
  // Doorbells on an 8-entry ring, fetching off
  reg_write(SMO_REG_DESC_TAIL, 5);
  reg_expect(SMO_REG_DESC_TAIL, 5);
  reg_expect(SMO_REG_IRQ_STATUS, 0);
  reg_write(SMO_REG_DESC_TAIL, 5);
  reg_expect(SMO_REG_IRQ_STATUS, 0);
  reg_write(SMO_REG_DESC_TAIL, 3);
  reg_expect(SMO_REG_DESC_TAIL, 5);
  reg_expect(SMO_REG_IRQ_STATUS, 4);
  reg_expect(SMO_REG_IRQ_CLEAR, 0);
  reg_write(SMO_REG_IRQ_CLEAR, 4);
  reg_expect(SMO_REG_IRQ_STATUS, 0);
  reg_write(SMO_REG_DESC_TAIL, 9);
  reg_expect(SMO_REG_DESC_TAIL, 5);
  reg_expect(SMO_REG_IRQ_STATUS, 4);
  reg_write(SMO_REG_IRQ_CLEAR, 4);
  reg_write(SMO_REG_DESC_TAIL, 32'h0001_0001);
  reg_expect(SMO_REG_DESC_TAIL, 5);
  reg_expect(SMO_REG_IRQ_STATUS, 4);
  reg_write(SMO_REG_IRQ_CLEAR, 4);
  reg_write(SMO_REG_DESC_TAIL, 32'h0001_0000);
  reg_expect(SMO_REG_DESC_TAIL, 32'h0001_0000);
  reg_expect(SMO_REG_IRQ_STATUS, 0);
  reg_expect(SMO_REG_DESC_HEAD, 0);
  // A size write empties the ring
  reg_write(SMO_REG_DESC_SIZE, 3);
  reg_expect(SMO_REG_DESC_TAIL, 0);
  // Completion head: the ring is empty, so any move is an error
  reg_write(SMO_REG_CPL_SIZE, 2);
  reg_write(SMO_REG_CPL_HEAD, 1);
  reg_expect(SMO_REG_CPL_HEAD, 0);
  reg_expect(SMO_REG_IRQ_STATUS, 4);
  // Interrupt output follows status and enable
  if (irq) fail("irq high with no cause enabled");
  reg_write(SMO_REG_IRQ_ENABLE, 4);
  repeat (2) @(posedge clk);
  if (!irq) fail("irq low with RING_ERROR enabled");
  reg_write(SMO_REG_IRQ_CLEAR, 32'hF);
  repeat (2) @(posedge clk);
  if (irq) fail("irq high after clear");
  reg_write(SMO_REG_ERR_LOG, 32'hFFFF_FFFF);
  reg_expect(SMO_REG_ERR_LOG, 0);
  // Array counter
  @(posedge clk);
  seq_jobq_array_busy <= 1'b1;
  repeat (37) @(posedge clk);
  seq_jobq_array_busy <= 1'b0;
  reg_expect(SMO_REG_PERF_ARRAY, 37);
  reg_expect(SMO_REG_PERF_BUSY, 0);
  reg_write(SMO_REG_PERF_CTRL, 1);
  reg_expect(SMO_REG_PERF_ARRAY, 0);
  reg_expect(SMO_REG_PERF_CTRL, 0);
  // Array counter against the model, the flag toggling through reads and clears
  array_read_model.delete();
  fork
    repeat (600) begin
      @(posedge clk);
      seq_jobq_array_busy <= 1'($urandom_range(0, 1));
    end
    repeat (12) begin
      perf_array_check();
      if ($urandom_range(0, 2) == 0) reg_write(SMO_REG_PERF_CTRL, 1);
      repeat ($urandom_range(0, 30)) @(posedge clk);
    end
  join
  // A clear and reads in the middle of a busy run
  @(posedge clk);
  seq_jobq_array_busy <= 1'b1;
  repeat (20) @(posedge clk);
  perf_array_check();
  reg_write(SMO_REG_PERF_CTRL, 1);
  perf_array_check();
  perf_array_check();
  seq_jobq_array_busy <= 1'b0;
  perf_array_check();
  if (array_model == 0) fail("PERF_ARRAY model saw no busy cycle after the clear");
endtask

// One directed case per validation rule and per fetch error
task automatic test_rules();
  job_c j;
  int unsigned value;
  setup_rings(2, 2);
  // Rule 1
  j = base_job();
  j.n_groups = 0;
  run_one(j);
  j = base_job();
  j.n_groups = 65;
  run_one(j);
  // Rule 2
  j = base_job();
  j.n_ues = 0;
  run_one(j);
  j = base_job();
  j.n_ues = 33;
  run_one(j);
  // Rules 14 and 15, then a good SSOR job, which runs
  j = base_job();
  j.ssor = 1;
  j.omega = 0;
  j.sweeps = 2;
  run_one(j);
  j = base_job();
  j.ssor = 1;
  j.omega = 100;
  j.sweeps = 0;
  run_one(j);
  j = base_job();
  j.ssor = 1;
  j.omega = 100;
  j.sweeps = 5;
  run_one(j);
  j = base_job();
  j.ssor = 1;
  j.omega = 100;
  j.sweeps = 4;
  run_one(j);
  if (j.exp_status != SMO_ST_OK) fail("the good SSOR job is not expected OK");
  // Rule 16
  j = base_job();
  j.symbol_mask = 16'hC000;
  run_one(j);
  // Rule 17, and a precoding job, which runs only in the precoder build
  j = base_job();
  j.job_type = 2;
  run_one(j);
  j = base_job();
  j.job_type = 3;
  run_one(j);
  j = base_job();
  j.job_type = 1;
  j.llr_scale = 528;
  run_one(j);
  if (j.exp_status != (PRECODER ? SMO_ST_OK : SMO_ST_UNSUPPORTED))
    fail("the precoding job is not expected to run in the precoder build alone");
  j = base_job();
  j.job_type = 1;
  j.ssor = 1;
  j.omega = 100;
  j.sweeps = 2;
  run_one(j);
  // Rule 10
  j = base_job();
  j.u_layers[4] = 0;
  run_one(j);
  j = base_job();
  j.u_layers[1] = 9;
  run_one(j);
  // Rule 11
  j = base_job();
  j.u_qm[5][1] = 3;
  run_one(j);
  j = base_job();
  j.u_qm[2][2] = 10;
  run_one(j);
  j = base_job();
  j.u_qm[0][0] = 0;
  run_one(j);
  // Rule 13: nine UEs of eight layers
  j = base_job();
  j.n_ues = 9;
  for (int u = 0; u < 9; u++) begin
    j.u_layers[u] = 8;
    for (int v = 0; v < 8; v++) j.u_qm[u][v] = 2;
  end
  run_one(j);
  // Rule 3
  j = base_job();
  j.u_prb_total[4] -= j.g_count[2];
  j.g_count[2] = 0;
  run_one(j);
  // Rule 4
  j = base_job();
  j.g_nue[2] = 0;
  j.u_prb_total[4] -= j.g_count[2];
  run_one(j);
  j = base_job();
  j.g_nue[4] = 9;
  j.g_ue[4][3] = 5;
  j.g_ue[4][4] = 1;
  run_one(j);
  // Rule 5: overlap and descending
  j = base_job();
  j.g_first[3] = 10;
  run_one(j);
  j = base_job();
  j.g_first[4] = 0;
  run_one(j);
  // Rule 6
  j = base_job();
  j.g_first[4] = 272;
  run_one(j);
  // Rule 7
  j = base_job();
  j.g_ue[3][1] = 6;
  j.u_prb_total[1] -= 1;
  run_one(j);
  // Rule 8
  j = base_job();
  j.g_ue[1][2] = 2;
  j.u_prb_total[3] -= 1;
  j.u_prb_total[2] += 1;
  run_one(j);
  // Rule 9: nine layers in the first group of a beat (1 + 2 + 1 + 3 + 2) and in the last
  // (3 + 2 + 3 + 1), with the PRB totals kept right
  j = base_job();
  j.g_nue[4] = 5;
  j.g_ue[4][3] = 2;
  j.g_ue[4][4] = 1;
  j.u_prb_total[2] += j.g_count[4];
  j.u_prb_total[1] += j.g_count[4];
  run_one(j);
  j = base_job();
  j.g_nue[3] = 4;
  j.g_ue[3][2] = 2;
  j.g_ue[3][3] = 0;
  j.u_prb_total[2] += j.g_count[3];
  j.u_prb_total[0] += j.g_count[3];
  run_one(j);
  // Exactly eight layers in a group is allowed (3 + 1 + 1 + 3)
  j = base_job();
  j.g_nue[1] = 4;
  j.g_ue[1][3] = 5;
  j.u_prb_total[5] += j.g_count[1];
  run_one(j);
  if (j.exp_status != SMO_ST_OK) fail("the eight-layer group job is not expected OK");
  // Rule 12
  j = base_job();
  j.u_prb_total[3] += 1;
  run_one(j);
  j = base_job();
  j.u_prb_total[0] = 16'h100 + j.u_prb_total[0];
  run_one(j);
  // Read errors: descriptor, UE table, group table, noise
  j = base_job();
  read_error_at[(desc_base+64*(sw_tail&3))>>6] = 1;
  run_one(j);
  read_error_at.delete();
  j = base_job();
  read_error_at[(j.ue_base+64)>>6] = 1;
  run_one(j);
  j = base_job();
  read_error_at[j.group_base>>6] = 1;
  run_one(j);
  j = base_job();
  read_error_at[(j.noise_base+64)>>6] = 1;
  run_one(j);
  // A read error on the second pass of the group table: FETCH_ERROR and no reports
  j = base_job();
  gen_error_at[(j.group_base+64)>>6] = 1;
  run_one(j);
  if (j.exp_status != SMO_ST_FETCH_ERROR)
    fail("the group re-read error case is not a FETCH_ERROR job");
  // A broken rule after a read error in the same table outranks it
  j = base_job();
  read_error_at[j.ue_base>>6] = 1;
  j.u_layers[5] = 0;
  run_one(j);
  // A good job at the end, then the error log holds the first failing job
  j = base_job();
  run_one(j);
  reg_read(SMO_REG_ERR_LOG, value);
  if (value != 32'h8000_0101)
    fail($sformatf("ERR_LOG 0x%08x, expected the first job (rule 1)", value));
  reg_expect(SMO_REG_IRQ_STATUS, 3, 3);
endtask

// Multi-group, multi-UE jobs: every command field and the LLR placement
task automatic test_prb();
  setup_rings(3, 3);
  for (int n = 0; n < 12; n++) begin
    job_c j;
    j = new(next_job_id++);
    case (n % 4)
      0: j.randomize_valid(6, 8, 4);
      1: j.randomize_valid(64, 32, 1);
      2: j.randomize_valid(20, 12, 3);
      default: j.randomize_valid(3, 3, 12);
    endcase
    if (n == 5) j.u_llr[0] = j.u_llr[0] + 13;
    wait_ring_space();
    post_job(j);
    if (j.exp_status != SMO_ST_OK)
      fail($sformatf("job %0d of the PRB test is not a valid job (%0d)", j.id, j.exp_status));
    if (n % 3 == 2) doorbell();
  end
  doorbell();
  service(200000, 12);
endtask

// SSOR and plain detection jobs alternating, so that both slots hold one of
// each, and the flag is checked on every command
task automatic test_ssor();
  int expected;
  setup_rings(3, 3);
  expected = 0;
  for (int n = 0; n < 12; n++) begin
    job_c j;
    j = new(next_job_id++);
    j.randomize_valid(8, 8, 4);
    if (n % 2 == 0 || n == 7) begin
      j.ssor   = 1;
      j.sweeps = $urandom_range(1, 4);
      j.omega  = $urandom_range(1, 255);
    end else if (n % 4 == 1) begin
      // Fields an SSOR job uses, left set in a plain job
      j.sweeps = 7;
      j.omega  = $urandom_range(0, 255);
    end
    wait_ring_space();
    post_job(j);
    if (j.exp_status != SMO_ST_OK)
      fail($sformatf("job %0d of the SSOR test is not a valid job (%0d)", j.id, j.exp_status));
    if (j.ssor) expected += j.exp_cmds.size();
    if (n % 3 == 2) doorbell();
  end
  doorbell();
  service(200000, 12);
  if (ssor_cmds_checked != expected)
    fail($sformatf("%0d commands had the SSOR flag, expected %0d", ssor_cmds_checked, expected));
endtask

// A precoding job on the base job's tables. The last group ends at PRB 22, so the
// grid stride must be at least 24 * 22 = 528 units of 64 bytes when the mask has
// more than one symbol.
function automatic job_c precode_job();
  job_c j;
  j = base_job();
  j.job_type = 1;
  j.llr_scale = 528 + $urandom_range(0, 3000);
  j.out_shift = $urandom_range(0, 15);
  j.noise_ignored = $urandom;
  return j;
endfunction

// The case must come out of the model as the test means it to
function automatic void expect_outcome(job_c j, int status, int detail, string what);
  bit found;
  found = detail == 0;
  foreach (j.exp_details[k]) if (j.exp_details[k] == detail) found = 1;
  if (j.exp_status != status || !found)
    fail($sformatf(
         "%s: the model gives status %0d detail %p, the case means %0d detail %0d",
         what,
         j.exp_status,
         j.exp_details,
         status,
         detail
         ));
endfunction

// Status a precoding job that passes its descriptor rules gets in this build
function automatic int precode_status();
  return PRECODER ? SMO_ST_OK : SMO_ST_UNSUPPORTED;
endfunction

function automatic int precode_detail();
  return PRECODER ? 0 : 1;
endfunction

// Validation, configuration and commands of precoding jobs
task automatic test_precode();
  job_c j;
  // Zero, negative zero, negative, infinity, NaN, subnormal, the smallest normal, the largest
  // float below 1, 2^64, the largest float
  int unsigned bad_alpha[10] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'hBF80_0000,
      32'h7F80_0000,
      32'h7FC0_0001,
      32'h0000_0001,
      32'h0080_0000,
      32'h3F7F_FFFF,
      32'h5F80_0000,
      32'h7F7F_FFFF
  };
  // 1, the largest float below 2^64, and two values between
  int unsigned good_alpha[4] = '{32'h3F80_0000, 32'h5F7F_FFFF, 32'h4583_1266, 32'h4000_0001};
  setup_rings(2, 2);

  // Rule 18, then alphas inside its range
  foreach (bad_alpha[k]) begin
    j = precode_job();
    j.alpha = bad_alpha[k];
    run_one(j);
    expect_outcome(j, PRECODER ? SMO_ST_DESC_ERROR : SMO_ST_UNSUPPORTED, PRECODER ? 18 : 1,
                   "rule 18");
  end
  foreach (good_alpha[k]) begin
    j = precode_job();
    j.alpha = good_alpha[k];
    run_one(j);
    expect_outcome(j, precode_status(), precode_detail(), "good alpha");
  end

  // Rule 19, and an SSOR precoding job that breaks rule 14 as well
  j = precode_job();
  j.ssor = 1;
  j.omega = 100;
  j.sweeps = 2;
  run_one(j);
  expect_outcome(j, PRECODER ? SMO_ST_DESC_ERROR : SMO_ST_UNSUPPORTED, PRECODER ? 19 : 1,
                 "rule 19");
  j = precode_job();
  j.ssor = 1;
  j.omega = 0;
  j.sweeps = 2;
  run_one(j);
  expect_outcome(j, SMO_ST_DESC_ERROR, 14, "rule 14 on a precoding job");

  // Descriptor rules of both builds come first
  j = precode_job();
  j.n_groups = 0;
  j.alpha = 0;
  run_one(j);
  expect_outcome(j, SMO_ST_DESC_ERROR, 1, "rule 1 on a precoding job");
  j = precode_job();
  j.symbol_mask = 16'hC000;
  run_one(j);
  expect_outcome(j, SMO_ST_DESC_ERROR, 16, "rule 16 on a precoding job");

  // Rule 20: one unit short of the span, the span, one symbol with stride 0
  j = precode_job();
  j.llr_scale = 527;
  run_one(j);
  expect_outcome(j, PRECODER ? SMO_ST_DESC_ERROR : SMO_ST_UNSUPPORTED, PRECODER ? 20 : 1,
                 "rule 20");
  j = precode_job();
  j.llr_scale = 528;
  run_one(j);
  expect_outcome(j, precode_status(), precode_detail(), "stride of the span");
  j = precode_job();
  j.llr_scale = 0;
  j.symbol_mask = 16'hC000 | 16'h0200;
  run_one(j);
  expect_outcome(j, precode_status(), precode_detail(), "one symbol, stride 0");
  j = precode_job();
  j.llr_scale = 0;
  j.symbol_mask = 16'h2001;
  run_one(j);
  expect_outcome(j, PRECODER ? SMO_ST_DESC_ERROR : SMO_ST_UNSUPPORTED, PRECODER ? 20 : 1,
                 "two symbols, stride 0");

  // Rules 11 and 12 are not checked, rules 10 and 13 are
  j = precode_job();
  j.u_qm[5][1] = 3;
  j.u_qm[2][0] = 0;
  run_one(j);
  expect_outcome(j, precode_status(), precode_detail(), "bad qm");
  j = precode_job();
  j.u_prb_total[3] += 1;
  j.u_prb_total[0] = 0;
  run_one(j);
  expect_outcome(j, precode_status(), precode_detail(), "wrong PRB totals");
  j = precode_job();
  j.u_layers[4] = 0;
  run_one(j);
  expect_outcome(j, PRECODER ? SMO_ST_DESC_ERROR : SMO_ST_UNSUPPORTED, PRECODER ? 10 : 1,
                 "rule 10");
  j = precode_job();
  j.n_ues = 9;
  for (int u = 0; u < 9; u++) j.u_layers[u] = 8;
  run_one(j);
  expect_outcome(j, PRECODER ? SMO_ST_DESC_ERROR : SMO_ST_UNSUPPORTED, PRECODER ? 13 : 1,
                 "rule 13");

  // No noise read: an error planted on the noise table cannot touch the job
  j = precode_job();
  read_error_at[j.noise_base>>6] = 1;
  run_one(j);
  expect_outcome(j, precode_status(), precode_detail(), "noise table error");
  read_error_at.delete();

  // Read errors on the tables, on the re-read, an abort and a write error
  j = precode_job();
  read_error_at[j.group_base>>6] = 1;
  run_one(j);
  expect_outcome(j, PRECODER ? SMO_ST_FETCH_ERROR : SMO_ST_UNSUPPORTED, PRECODER ? 0 : 1,
                 "group table error");
  read_error_at.delete();
  j = precode_job();
  gen_error_at[(j.group_base+64)>>6] = 1;
  run_one(j);
  j = precode_job();
  j.abort_after = 1;
  run_one(j);
  j = precode_job();
  j.write_error = 1;
  run_one(j);

  // Larger random precoding jobs, every command field against the model
  for (int n = 0; n < 8; n++) begin
    j = new(next_job_id++);
    j.randomize_valid((n % 2) ? 64 : 8, (n % 2) ? 32 : 8, (n % 2) ? 1 : 12);
    j.job_type = 1;
    j.alpha = 32'h3F80_0000 + $urandom_range(0, 32'h1FFF_FFFF);
    j.out_shift = $urandom_range(0, 15);
    j.noise_ignored = $urandom;
    j.llr_scale = 6552 + $urandom_range(0, 100);
    if (n == 3) j.u_qm[0][0] = 13;
    run_one(j);
    expect_outcome(j, precode_status(), precode_detail(), "random precoding job");
  end
  if (PRECODER && prec_cfgs_checked == 0) fail("no precoding configuration was checked");
endtask

// Detection and precoding jobs in one ring with back-to-back doorbells. Long done
// delays make a held change of direction and an overlap of same-type jobs visible.
task automatic test_direction();
  // D P D P P D D P P P D P D D P D
  bit [15:0] pattern = 16'b0110_1001_1100_1010;
  setup_rings(3, 3);
  done_min = 50;
  done_max = 400;
  for (int n = 0; n < 16; n++) begin
    job_c j;
    j = new(next_job_id++);
    j.randomize_valid(4, 6, 3);
    if (pattern[n]) begin
      j.job_type  = 1;
      j.out_shift = $urandom_range(0, 15);
      j.llr_scale = 6552;
    end else if (n % 4 == 2) begin
      j.ssor   = 1;
      j.sweeps = $urandom_range(1, 4);
      j.omega  = $urandom_range(1, 255);
    end
    wait_ring_space();
    post_job(j);
    expect_outcome(j, pattern[n] ? precode_status() : SMO_ST_OK, pattern[n] ? precode_detail() : 0,
                   "direction job");
    doorbell();
  end
  service(200000, 16);
  wait_idle(20000);
  $display("%0d changes of direction, %0d overlaps of same-type jobs", direction_changes,
           same_type_overlaps);
  if (PRECODER && direction_changes < 8)
    fail($sformatf("only %0d changes of direction reached the datapath", direction_changes));
  if (same_type_overlaps == 0)
    fail("no job started its commands before the same-type job before it was done");
endtask

// Ring wrap with back-to-back doorbells and bad doorbells in between
task automatic test_ring();
  int posted;
  setup_rings(1, 1);
  posted = 0;
  for (int n = 0; n < 24; n++) begin
    job_c j;
    j = new(next_job_id++);
    j.randomize_valid(4, 4, 2);
    if (n % 5 == 3) j.n_ues = 40;
    wait_ring_space();
    post_job(j);
    posted++;
    if (n % 2 == 1) begin
      doorbell();
      doorbell();
      // Backwards and past the ring end
      reg_write(SMO_REG_DESC_TAIL, 32'h0000_0004);
    end
  end
  doorbell();
  service(200000, posted);
  reg_expect(SMO_REG_IRQ_STATUS, 4, 4);
endtask

// A full completion ring holds completions back until software reads entries
task automatic test_cpl_full();
  int unsigned value;
  setup_rings(3, 1);
  auto_cpl_head = 0;
  for (int n = 0; n < 5; n++) begin
    job_c j;
    j = base_job();
    if (n == 1) j.n_groups = 0;
    post_job(j);
  end
  doorbell();
  repeat (6000) @(posedge clk);
  if (completed != 2) fail($sformatf("%0d completions written into a 2-entry ring", completed));
  reg_expect(SMO_REG_STATUS, 32'h8, 32'hD);
  reg_expect(SMO_REG_CPL_TAIL, 32'h0001_0000);
  reg_write(SMO_REG_CPL_HEAD, 32'h0001_0000);
  sw_cpl_head = 2;
  repeat (3000) @(posedge clk);
  if (completed != 4) fail($sformatf("%0d completions after two entries were read", completed));
  auto_cpl_head = 1;
  service(50000, 5);
  wait_idle(5000);
endtask

// A failed completion write halts the block
task automatic test_fatal();
  setup_rings(3, 3);
  for (int n = 0; n < 5; n++) begin
    job_c j;
    j = base_job();
    if (n == 1) j.cpl_error = 1;
    post_job(j);
  end
  doorbell();
  service(50000, 5);
  if (!fatal_seen) fail("completion write error never happened");
  if (completed != 1) fail($sformatf("%0d completions before the halt", completed));
  repeat (3000) @(posedge clk);
  reg_expect(SMO_REG_STATUS, 32'h3, 32'h3);
  reg_expect(SMO_REG_IRQ_STATUS, 32'h8, 32'h8);
  reg_expect(SMO_REG_CPL_TAIL, 1);
  fetch_queue.delete();
  cpl_queue.delete();
endtask

// Aborts from rd_dma, re-read errors and write errors
task automatic test_errors();
  setup_rings(2, 2);
  for (int n = 0; n < 10; n++) begin
    job_c j;
    j = new(next_job_id++);
    j.randomize_valid(8, 6, 5);
    case (n % 5)
      0: j.abort_after = 0;
      1: j.abort_after = $urandom_range(1, 4);
      2: j.write_error = 1;
      3: begin
        if (j.n_groups > 4) gen_error_at[(j.group_base+64)>>6] = 1;
        else gen_error_at[j.group_base>>6] = 1;
      end
      default: ;
    endcase
    wait_ring_space();
    post_job(j);
    doorbell();
  end
  service(200000, 10);
endtask

// Random mix of good jobs, broken jobs and faults under random timing
task automatic test_random(input int jobs);
  setup_rings($urandom_range(0, 4), $urandom_range(0, 4));
  for (int n = 0; n < jobs; n++) begin
    job_c j;
    int   kind;
    j = new(next_job_id++);
    j.randomize_valid($urandom_range(1, 12), $urandom_range(1, 10), $urandom_range(1, 6));
    kind = $urandom_range(0, 19);
    case (kind)
      0: j.u_prb_total[$urandom_range(0, j.n_ues-1)] += 1;
      1: j.g_count[$urandom_range(0, j.n_groups-1)] = 0;
      2: j.u_qm[0][0] = 5;
      3: j.symbol_mask = 0;
      4: read_error_at[(j.ue_base+64*$urandom_range(0, (j.n_ues-1)/4))>>6] = 1;
      5: read_error_at[(j.group_base+64*$urandom_range(0, (j.n_groups-1)/4))>>6] = 1;
      6: j.abort_after = $urandom_range(0, 3);
      7: j.write_error = 1;
      8: j.ssor = 1;
      9: j.job_type = 1;
      10: add_layers_past_eight(j);
      11: begin
        j.job_type = 1;
        j.alpha = $urandom_range(0, 1) ? $urandom : 32'h3F80_0000;
        j.ssor = $urandom_range(0, 7) == 0;
        j.omega = $urandom_range(0, 2);
        j.sweeps = $urandom_range(0, 5);
      end
      default: ;
    endcase
    // Precoding jobs with faults, broken qm or PRB totals, and strides near their span
    if (kind < 8 && $urandom_range(0, 3) == 0) j.job_type = 1;
    if (j.job_type == 1) begin
      int span;
      span = 24 * (j.g_first[j.n_groups-1] + j.g_count[j.n_groups-1]);
      j.out_shift = $urandom_range(0, 15);
      j.noise_ignored = $urandom;
      if ($urandom_range(0, 2) == 0) j.llr_scale = span + $urandom_range(0, 2) - 1;
    end
    if (kind == 8) begin
      j.omega  = $urandom_range(0, 3);
      j.sweeps = $urandom_range(0, 6);
    end
    // Release 1.1: TP jobs, some broken or with faults
    if (TP && $urandom_range(0, 3) == 0) begin
      j = tp_random_job(3, 5, 25);
      case ($urandom_range(0, 9))
        0: j.scratch_size = tp_scratch_need(j) - $urandom_range(1, 200);
        1: j.abort_after = $urandom_range(0, 5);
        2: j.write_error = 1;
        3: j.u_qm[$urandom_range(0, j.n_ues-1)][0] = 1;
        4: read_error_at[(j.ue_base+64*$urandom_range(0, j.n_ues/4))>>6] = 1;
        5: j.u_prb_total[$urandom_range(0, j.n_ues-1)] += 1;
        6: gen_error_at[j.group_base>>6] = 1;
        default: ;
      endcase
    end
    wait_ring_space();
    post_job(j);
    if ($urandom_range(0, 2) == 0) doorbell();
    ready_pct = $urandom_range(20, 100);
    cmd_ready_pct = $urandom_range(20, 100);
    beat_gap_pct = $urandom_range(0, 70);
    lat_max = $urandom_range(2, 300);
  end
  doorbell();
  service(400000, jobs);
  wait_idle(20000);
endtask

// Reset in mid-traffic, then a read and a write in the first cycle after it
task automatic test_reset();
  int unsigned value;
  setup_rings(3, 2);
  for (int n = 0; n < 6; n++) begin
    job_c j;
    j = new(next_job_id++);
    j.randomize_valid(10, 8, 6);
    post_job(j);
  end
  doorbell();
  while (completed < 2) @(posedge clk);
  repeat ($urandom_range(0, 60)) @(posedge clk);
  #0.3 rst_n = 1'b0;
  s_axil_awvalid <= 1'b0;
  s_axil_wvalid  <= 1'b0;
  s_axil_arvalid <= 1'b0;
  s_axil_bready  <= 1'b0;
  s_axil_rready  <= 1'b0;
  repeat (3) @(posedge clk);
  forget();
  // The first cycle after reset: both an access and its own checks
  rst_n <= 1'b1;
  fork
    reg_write(SMO_REG_IRQ_ENABLE, 32'h5);
    begin
      reg_read(SMO_REG_ID, value);
      if (value != SMO_ID_VALUE) fail("ID read right after reset");
    end
  join
  reg_expect(SMO_REG_IRQ_ENABLE, 5);
  reg_expect(SMO_REG_STATUS, 1);
  reg_expect(SMO_REG_DESC_HEAD, 0);
  reg_expect(SMO_REG_CPL_TAIL, 0);
  reg_expect(SMO_REG_CTRL, 0);
  setup_rings(2, 2);
  for (int n = 0; n < 4; n++) begin
    job_c j;
    j = new(next_job_id++);
    j.randomize_valid(6, 6, 3);
    post_job(j);
  end
  doorbell();
  service(100000, 4);
  wait_idle(5000);
endtask

// No ready or valid output may be high in reset
always @(posedge clk) begin
  if (!rst_n && (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid ||
                 jobq_rd_ctl_req_valid || jobq_rd_cmd_valid || jobq_wr_cpl_valid || irq))
    fail("an output is active in reset");
end

`include "tb_jobq_tp_tests.svh"

task automatic run_test(input string name);
  case (name)
    "tp_rules": test_tp_rules();
    "tp_none": test_tp_none();
    "tp_shared": test_tp_shared();
    "tp_errors": test_tp_errors();
    "tp_off": test_tp_off();
    "tp_mixed": test_tp_mixed();
    "tp_report": test_tp_report();
    "regs": test_regs();
    "rules": test_rules();
    "prb": test_prb();
    "ssor": test_ssor();
    "precode": test_precode();
    "direction": test_direction();
    "ring": test_ring();
    "cpl_full": test_cpl_full();
    "fatal": test_fatal();
    "errors": test_errors();
    "random": begin
      int jobs;
      if (!$value$plusargs("JOBS=%d", jobs)) jobs = 100;
      test_random(jobs);
    end
    "reset": test_reset();
    default: fail($sformatf("no test named %s", name));
  endcase
endtask
