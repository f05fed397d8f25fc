// Unit testbench of smo_wr_dma: jobs from the placement formula, an AXI write subordinate and a
// byte-level scoreboard
module tb_smo_wr_dma
  import smo_pkg::*;
#(
    parameter bit PRECODER = 1'b0
);

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned STALL_LIMIT = 20_000;

  logic clk;
  logic rst_n;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [SMO_AXI_ID_W-1:0] m_axi_awid;
  smo_addr_t m_axi_awaddr;
  logic [SMO_AXI_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_wvalid;
  logic m_axi_wready;
  smo_beat_t m_axi_wdata;
  smo_strb_t m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [SMO_AXI_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic seq_wr_cmd_valid;
  logic seq_wr_cmd_ready;
  smo_prb_cmd_t seq_wr_cmd;
  logic demap_wr_llr_valid;
  logic demap_wr_llr_ready;
  smo_llr_t demap_wr_llr;
  logic sinr_wr_rpt_valid;
  logic sinr_wr_rpt_ready;
  smo_rpt_wr_t sinr_wr_rpt;
  logic jobq_wr_cpl_valid;
  logic jobq_wr_cpl_ready;
  smo_cpl_wr_t jobq_wr_cpl;
  logic prec_wr_grid_valid;
  logic prec_wr_grid_ready;
  smo_grid_beat_t prec_wr_grid;
  logic idft_wr_grid_valid;
  logic idft_wr_grid_ready;
  smo_grid_beat_t idft_wr_grid;
  logic [SMO_SLOTS-1:0] wr_idft_p1_done;
  logic [SMO_SLOTS-1:0][SMO_TP_ACK_W-1:0] wr_idft_ack_beats;
  logic wr_jobq_cpl_resp_valid;
  logic wr_jobq_cpl_resp;
  logic wr_jobq_done_valid;
  smo_job_done_t wr_jobq_done;

  smo_wr_dma #(.PRECODER(PRECODER)) u_dut (.*);

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Settings from plusargs
  int unsigned aw_ready_pct;
  int unsigned w_ready_pct;
  int unsigned gap_pct;
  int unsigned err_per_mille;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned aw_stall_at;
  int unsigned aw_stall;
  int unsigned aw_stall_every;
  bit aw_stalled;
  string test_name;

  // Scoreboard: expected bytes, the job that owns them, and bytes already written
  byte unsigned exp_byte[longint];
  int exp_job[longint];
  bit written[longint];
  int unsigned errors;
  int unsigned cycle;
  int unsigned last_progress;

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("mismatch at cycle %0d: %s", cycle, message);
  endtask

  // Jobs
  typedef struct {
    int slot;
    smo_status_e eoj_status;
    int llr_bytes;
    int report_beats;
    bit write_error;
    int outstanding;
    bit eoj_sent;
    bit rpt_done_sent;
    bit done;
    longint cpl_addr;
    bit precode;
  } job_t;

  job_t jobs[$];
  smo_prb_cmd_t cmd_q[int][$];
  smo_llr_t llr_q[int][$];
  smo_rpt_wr_t rpt_q[int][$];
  int slot_job[2];
  int next_job_for_slot[2][$];
  int jobs_done;
  longint next_addr;
  // Options of make_job for directed cases: a fixed slot, and a job without
  // report beats (only its report-done item)
  int force_slot = -1;
  bit skip_reports = 1'b0;

  function automatic longint alloc(longint bytes, longint align);
    longint base;
    base = ((next_addr + align - 1) / align) * align;
    next_addr = base + bytes + 64 * $urandom_range(0, 40);
    return base;
  endfunction

  task automatic expect_byte(longint addr, byte unsigned value, int job);
    if (exp_byte.exists(addr)) fail($sformatf("byte %h expected twice", addr));
    exp_byte[addr] = value;
    exp_job[addr]  = job;
  endtask

  // One job: UEs with their layers, groups of PRBs, data symbols, an optional cut
  // ue_layers/qm describe UEs; groups list UE indices; cut_prb < 0 means no read error.
  task automatic make_job(int n_ues, int ue_layers[], int ue_qm[][], int group_ues[][],
                          int group_prbs[], int n_sym, int cut_prb, int cut_sym,
                          longint forced_base);
    int job;
    int slot;
    longint llr_base[];
    int bytes_per_re[];
    int prb_total[];
    int prbs_done[];
    int prb_counter;
    bit stopped;
    job_t entry;
    job = jobs.size();
    slot = force_slot >= 0 ? force_slot : job % 2;
    entry = '{
        slot: slot,
        eoj_status: SMO_ST_OK,
        llr_bytes: 0,
        report_beats: 0,
        write_error: 0,
        outstanding: 0,
        eoj_sent: 0,
        rpt_done_sent: 0,
        done: 0,
        cpl_addr: 0,
        precode: 0
    };
    llr_base = new[n_ues];
    bytes_per_re = new[n_ues];
    prb_total = new[n_ues];
    prbs_done = new[n_ues];
    for (int u = 0; u < n_ues; u++) begin
      bytes_per_re[u] = 0;
      for (int v = 0; v < ue_layers[u]; v++) bytes_per_re[u] += ue_qm[u][v];
      prb_total[u] = 0;
      prbs_done[u] = 0;
    end
    foreach (group_ues[g]) begin
      foreach (group_ues[g][i]) prb_total[group_ues[g][i]] += group_prbs[g];
    end
    for (int u = 0; u < n_ues; u++) begin
      longint size;
      size = longint'(n_sym) * 12 * prb_total[u] * bytes_per_re[u];
      if (forced_base >= 0 && u == 0) begin
        llr_base[u] = forced_base;
        if (next_addr < forced_base + size) next_addr = forced_base + size + 4096;
      end else begin
        llr_base[u] = alloc(size, 64);
      end
    end
    if ($test$plusargs("debug")) begin
      for (int u = 0; u < n_ues; u++) begin
        $display("job %0d ue %0d base %h B %0d prbs %0d syms %0d cut %0d/%0d", job, u, llr_base[u],
                 bytes_per_re[u], prb_total[u], n_sym, cut_prb, cut_sym);
      end
    end
    cmd_q[job] = {};
    llr_q[job] = {};
    rpt_q[job] = {};
    prb_counter = 0;
    stopped = 0;
    foreach (group_ues[g]) begin
      for (int p = 0; p < group_prbs[g] && !stopped; p++) begin
        smo_prb_cmd_t cmd;
        int layer_ue[8];
        int layer_v[8];
        int layer_off[8];
        int n_layers;
        int sym_end;
        cmd = '0;
        cmd.slot = 1'(slot);
        cmd.prb = SMO_PRB_W'(prb_counter);
        n_layers = 0;
        foreach (group_ues[g][i]) begin
          int u;
          int offset;
          u = group_ues[g][i];
          offset = 0;
          cmd.ue[i].valid = 1'b1;
          cmd.ue[i].run_addr = llr_base[u] + longint'(12 * prbs_done[u]) * bytes_per_re[u];
          cmd.ue[i].sym_stride = 18'(12 * prb_total[u] * bytes_per_re[u]);
          cmd.ue[i].bytes_per_re = 7'(bytes_per_re[u]);
          for (int v = 0; v < ue_layers[u]; v++) begin
            cmd.layer[n_layers].ue_slot = 3'(i);
            cmd.layer[n_layers].mod = smo_mod_e'(ue_qm[u][v] / 2 - 1);
            cmd.layer[n_layers].report_idx = '0;
            layer_ue[n_layers] = u;
            layer_v[n_layers] = v;
            layer_off[n_layers] = offset;
            offset += ue_qm[u][v];
            n_layers++;
          end
        end
        cmd.n_layers = SMO_LAYER_CNT_W'(n_layers);
        cmd_q[job].push_back(cmd);
        sym_end = (prb_counter == cut_prb) ? cut_sym : n_sym;
        for (int l = 0; l < sym_end; l++) begin
          for (int k = 0; k < 12; k++) begin
            for (int q = 0; q < 4; q++) begin
              smo_llr_t item;
              item = '0;
              item.slot = 1'(slot);
              item.prb = SMO_PRB_W'(prb_counter);
              item.data_symbol = SMO_SYM_W'(l);
              item.re = SMO_RE_W'(k);
              item.last_re = q == 3;
              item.last_symbol = k == 11 && q == 3;
              item.last_prb = prb_counter != cut_prb && l == n_sym - 1 && k == 11 && q == 3;
              for (int lane = 0; lane < 2; lane++) begin
                int j;
                j = 2 * q + lane;
                item.lane[lane].layer = 3'(j);
                for (int b = 0; b < 8; b++) item.lane[lane].llr[b] = 8'($urandom);
                if (j < n_layers) begin
                  int u;
                  int qm;
                  longint addr;
                  u = layer_ue[j];
                  qm = ue_qm[u][layer_v[j]];
                  item.lane[lane].valid = 1'b1;
                  item.lane[lane].mod = smo_mod_e'(qm / 2 - 1);
                  // Placement of spec section 4
                  addr = llr_base[u] + (longint'(l) * 12 * prb_total[u]
                      + 12 * prbs_done[u] + k) * bytes_per_re[u] + layer_off[j];
                  for (int b = 0; b < qm; b++) begin
                    expect_byte(addr + b, item.lane[lane].llr[b], job);
                  end
                end
              end
              llr_q[job].push_back(item);
            end
          end
        end
        if (prb_counter == cut_prb) begin
          smo_llr_t item;
          item = '0;
          item.slot = 1'(slot);
          item.prb = SMO_PRB_W'(prb_counter);
          item.last_prb = 1'b1;
          llr_q[job].push_back(item);
          stopped = 1;
          entry.eoj_status = SMO_ST_READ_ERROR;
        end
        // Bytes of complete runs
        for (int i = 0; i < group_ues[g].size(); i++) begin
          entry.llr_bytes += 12 * bytes_per_re[group_ues[g][i]] * sym_end;
        end
        foreach (group_ues[g][i]) prbs_done[group_ues[g][i]]++;
        prb_counter++;
      end
    end
    // End of job
    begin
      smo_llr_t item;
      item = '0;
      item.eoj = 1'b1;
      item.eoj_status = entry.eoj_status;
      item.slot = 1'(slot);
      llr_q[job].push_back(item);
    end
    // Report beats: one record per layer, then the done item
    begin
      int records;
      longint base;
      records = 0;
      if (!skip_reports) begin
        for (int u = 0; u < n_ues; u++) records += ue_layers[u];
      end
      base = alloc(16 * records, 64);
      for (int beat = 0; beat * 4 < records; beat++) begin
        smo_rpt_wr_t rpt;
        rpt = '0;
        rpt.slot = 1'(slot);
        rpt.addr = base + 64 * beat;
        for (int b = 0; b < 64; b++) begin
          rpt.data[8*b+:8] = 8'($urandom);
          if (beat * 64 + b < 16 * records) begin
            rpt.strb[b] = 1'b1;
            expect_byte(rpt.addr + b, rpt.data[8*b+:8], job);
          end
        end
        rpt_q[job].push_back(rpt);
        entry.report_beats++;
      end
      begin
        smo_rpt_wr_t rpt;
        rpt = '0;
        rpt.done = 1'b1;
        rpt.slot = 1'(slot);
        rpt_q[job].push_back(rpt);
      end
    end
    entry.cpl_addr = alloc(64, 64);
    jobs.push_back(entry);
    next_job_for_slot[slot].push_back(job);
  endtask

  // Random job: up to 8 UEs, groups of up to 8 layers, mixed modulations
  task automatic random_job(int max_prbs, bit allow_cut);
    int n_ues;
    int ue_layers[];
    int ue_qm[][];
    int group_ues[][];
    int group_prbs[];
    int n_groups;
    int n_sym;
    int cut_prb;
    int cut_sym;
    int total_prbs;
    n_ues = $urandom_range(1, 8);
    ue_layers = new[n_ues];
    ue_qm = new[n_ues];
    for (int u = 0; u < n_ues; u++) begin
      ue_layers[u] = $urandom_range(1, 4);
      ue_qm[u] = new[ue_layers[u]];
      for (int v = 0; v < ue_layers[u]; v++) ue_qm[u][v] = 2 * $urandom_range(1, 4);
    end
    n_groups   = $urandom_range(1, 3);
    group_ues  = new[n_groups];
    group_prbs = new[n_groups];
    total_prbs = 0;
    for (int g = 0; g < n_groups; g++) begin
      int layers;
      int picks  [$];
      layers = 0;
      for (int u = 0; u < n_ues; u++) begin
        if ($urandom_range(0, 2) != 0 && layers + ue_layers[u] <= 8) begin
          picks.push_back(u);
          layers += ue_layers[u];
        end
      end
      if (picks.size() == 0) picks.push_back(0);
      picks.shuffle();
      group_ues[g] = new[picks.size()];
      foreach (picks[i]) group_ues[g][i] = picks[i];
      group_prbs[g] = $urandom_range(1, max_prbs);
      total_prbs += group_prbs[g];
    end
    n_sym   = $urandom_range(1, 4);
    cut_prb = -1;
    cut_sym = 0;
    if (allow_cut && $urandom_range(0, 3) == 0) begin
      cut_prb = $urandom_range(0, total_prbs - 1);
      cut_sym = $urandom_range(0, n_sym - 1);
    end
    make_job(n_ues, ue_layers, ue_qm, group_ues, group_prbs, n_sym, cut_prb, cut_sym, -1);
  endtask

  // Precoding job: (PRB, symbol) runs of 24 beats at grid_base + 64*l*stride + 1536*n, each
  // cut at 4 KiB and into bursts of at most 16 beats. Half the runs are cut as smo_prec does
  // (16 beats, then the rest), the others at random points. A quarter of the jobs end with a
  // read error and leave some runs out. The end-of-job item is the job's only LLR item, and its
  // report stream is the done item alone.
  smo_grid_beat_t grid_q[int][$];
  int grid_left[int];
  bit grid_random_cut = 1'b1;
  bit prec_allow_cut = 1'b1;

  task automatic make_prec_job(int n_prbs, int n_syms);
    int job;
    int slot;
    job_t entry;
    longint base;
    int stride;
    int symbols[$];
    longint runs[$];
    job = jobs.size();
    slot = force_slot >= 0 ? force_slot : job % 2;
    entry = '{
        slot: slot,
        eoj_status: SMO_ST_OK,
        llr_bytes: 0,
        report_beats: 0,
        write_error: 0,
        outstanding: 0,
        eoj_sent: 0,
        rpt_done_sent: 0,
        done: 0,
        cpl_addr: 0,
        precode: 1
    };
    for (int l = 0; l < SMO_SYMBOLS; l++) symbols.push_back(l);
    symbols.shuffle();
    symbols = symbols[0:n_syms-1];
    symbols.sort();
    stride = SMO_GRID_RUN_BEATS * n_prbs + $urandom_range(0, 40);
    base   = alloc(64 * longint'(stride) * (symbols[n_syms-1] + 1), 64);
    foreach (symbols[i]) begin
      for (int n = 0; n < n_prbs; n++) begin
        runs.push_back(
            base + 64 * longint'(symbols[i]) * stride + longint'(SMO_GRID_RUN_BYTES) * n);
      end
    end
    runs.shuffle();
    if (prec_allow_cut && $urandom_range(0, 3) == 0) begin
      entry.eoj_status = SMO_ST_READ_ERROR;
      runs = runs[0:$urandom_range(0, runs.size()-1)];
      if ($urandom_range(0, 2) == 0) runs.delete();
    end
    grid_q[job] = {};
    foreach (runs[r]) begin
      bit random_cut;
      int beat;
      random_cut = grid_random_cut && $urandom_range(0, 1) == 1;
      beat = 0;
      while (beat < SMO_GRID_RUN_BEATS) begin
        longint addr;
        int to_boundary;
        int most;
        int beats;
        addr = runs[r] + 64 * beat;
        to_boundary = int'((4096 - (addr % 4096)) / 64);
        most = SMO_GRID_BURST_BEATS;
        if (SMO_GRID_RUN_BEATS - beat < most) most = SMO_GRID_RUN_BEATS - beat;
        if (to_boundary < most) most = to_boundary;
        beats = random_cut ? $urandom_range(1, most) : most;
        for (int k = 0; k < beats; k++) begin
          smo_grid_beat_t item;
          item = '0;
          item.slot = 1'(slot);
          item.first = k == 0;
          item.last = k == beats - 1;
          if (k == 0) begin
            item.addr = addr;
            item.len  = SMO_AXI_LEN_W'(beats - 1);
          end else begin
            // Fields other than the slot are not read after the first beat
            item.addr = {$urandom, $urandom};
            item.len  = 8'($urandom);
          end
          for (int b = 0; b < 64; b++) begin
            item.data[8*b+:8] = 8'($urandom);
            expect_byte(addr + 64 * k + b, item.data[8*b+:8], job);
          end
          grid_q[job].push_back(item);
        end
        beat += beats;
      end
      entry.llr_bytes += SMO_GRID_RUN_BYTES;
    end
    grid_left[job] = grid_q[job].size();
    if ($test$plusargs("debug")) begin
      $display("job %0d precoding, slot %0d, %0d runs, %0d beats, base %h stride %0d", job, slot,
               runs.size(), grid_left[job], base, stride);
    end
    cmd_q[job] = {};
    llr_q[job] = {};
    rpt_q[job] = {};
    begin
      smo_llr_t item;
      item = '0;
      item.eoj = 1'b1;
      item.eoj_status = entry.eoj_status;
      item.slot = 1'(slot);
      llr_q[job].push_back(item);
    end
    begin
      smo_rpt_wr_t rpt;
      rpt = '0;
      rpt.done = 1'b1;
      rpt.slot = 1'(slot);
      rpt_q[job].push_back(rpt);
    end
    entry.cpl_addr = alloc(64, 64);
    jobs.push_back(entry);
    next_job_for_slot[slot].push_back(job);
  endtask

  // Transform-precoded jobs. Phase-1 words go to their places in the UE's scratch area, which we
  // take from the specification's formula, smo_idft's intermediate-area bursts go out after
  // wr_idft_p1_done, and the LLR runs of the time samples are cut at random lengths (up to 64
  // samples, so up to nine beats) and come in random order. Sizes (N, M1, M2) of the specification's table, some with M1 not a multiple of
  // 16 and some with M2 = 1.
  localparam int TP_SIZES = 16;
  localparam int TP_N[TP_SIZES] = '{1, 2, 3, 5, 6, 8, 9, 10, 12, 15, 16, 18, 20, 25, 32, 40};
  localparam int TP_M1[TP_SIZES] = '{12, 24, 36, 60, 12, 16, 9, 15, 12, 15, 16, 9, 15, 15, 48, 30};
  localparam int TP_M2[TP_SIZES] = '{1, 1, 1, 1, 6, 6, 12, 8, 12, 12, 12, 24, 16, 20, 8, 16};
  localparam int KIND_P1 = 1;
  localparam int KIND_MID = 2;

  bit tp_job[int];
  int exp_kind[longint];
  smo_grid_beat_t idft_q[int][$];
  int p1_out[int];
  int p1_bytes_exp[int];
  int p1_bytes_written[int];
  int p1_bursts_exp[int];
  int p1_bursts_seen[int];
  int tb_ack[int];
  bit p1_end_taken[int];
  bit scratch_err_only = 1'b0;
  bit tp_runs_of_16 = 1'b0;
  int tp_samples_taken;
  int tp_first_cycle;
  int tp_last_cycle;

  // Byte offset of sample k of a data symbol in the phase-1 area, interface section "Scratch area"
  function automatic longint tp_offset(int m1, int m2, int k);
    int k1;
    int k2;
    k1 = k % m1;
    k2 = k / m1;
    return 64 * longint'(m2 * (k1 / 16) + k2) + 4 * (k1 % 16);
  endfunction

  // Pieces of the 12 samples of PRB j: a new one at the first sample, at k1 = 0 and at k1 mod 16 = 0
  function automatic int tp_pieces(int m1, int j);
    int count;
    count = 0;
    for (int re = 0; re < 12; re++) begin
      int k1;
      k1 = (12 * j + re) % m1;
      if (re == 0 || k1 % 16 == 0) count++;
    end
    return count;
  endfunction

  task automatic make_tp_job(int n_tp, bit with_other, int size, int n_sym, bit bpsk, int qm);
    int job;
    int slot;
    int n;
    int m1;
    int m2;
    int m;
    longint h;
    int tp_qm;
    longint area[];
    longint tp_llr[];
    int other_layers;
    int other_qm[];
    int other_bytes;
    longint other_base;
    int positions[$];
    int n_layers;
    int layer_owner[8];
    int layer_off[8];
    job_t entry;
    job = jobs.size();
    slot = force_slot >= 0 ? force_slot : job % 2;
    entry = '{
        slot: slot,
        eoj_status: SMO_ST_OK,
        llr_bytes: 0,
        report_beats: 0,
        write_error: 0,
        outstanding: 0,
        eoj_sent: 0,
        rpt_done_sent: 0,
        done: 0,
        cpl_addr: 0,
        precode: 0
    };
    n = TP_N[size];
    m1 = TP_M1[size];
    m2 = TP_M2[size];
    m = 12 * n;
    h = 64 * longint'(m2) * ((m1 + 15) / 16);
    tp_qm = bpsk ? 1 : qm;
    tp_job[job] = 1'b1;
    p1_out[job] = 0;
    p1_bytes_exp[job] = 0;
    p1_bytes_written[job] = 0;
    p1_bursts_exp[job] = 0;
    p1_bursts_seen[job] = 0;
    tb_ack[job] = 0;
    p1_end_taken[job] = 1'b0;
    area = new[n_tp];
    tp_llr = new[n_tp];
    for (int t = 0; t < n_tp; t++) begin
      area[t]   = alloc(2 * n_sym * h, 64);
      tp_llr[t] = alloc(longint'(m) * n_sym * tp_qm, 64);
    end
    other_layers = with_other ? $urandom_range(1, 8 - n_tp) : 0;
    other_qm = new[other_layers];
    other_bytes = 0;
    for (int v = 0; v < other_layers; v++) begin
      other_qm[v] = 2 * $urandom_range(1, 4);
      other_bytes += other_qm[v];
    end
    other_base = with_other ? alloc(longint'(n_sym) * 12 * n * other_bytes, 64) : 0;
    // UE places in the group: TP UEs are 0 to n_tp-1, the other UE is n_tp
    for (int i = 0; i < n_tp + (with_other ? 1 : 0); i++) positions.push_back(i);
    positions.shuffle();
    n_layers = 0;
    foreach (positions[i]) begin
      if (positions[i] < n_tp) begin
        layer_owner[n_layers] = i;
        layer_off[n_layers]   = 0;
        n_layers++;
      end else begin
        int offset;
        offset = 0;
        for (int v = 0; v < other_layers; v++) begin
          layer_owner[n_layers] = i;
          layer_off[n_layers]   = offset;
          offset += other_qm[v];
          n_layers++;
        end
      end
    end
    if ($test$plusargs("debug")) begin
      $display(
          "job %0d TP, slot %0d, %0d TP UEs of N %0d (M1 %0d M2 %0d), other %0d layers, %0d syms",
          job, slot, n_tp, n, m1, m2, other_layers, n_sym);
    end
    cmd_q[job]  = {};
    llr_q[job]  = {};
    rpt_q[job]  = {};
    idft_q[job] = {};
    for (int j = 0; j < n; j++) begin
      smo_prb_cmd_t cmd;
      int items;
      cmd = '0;
      cmd.slot = 1'(slot);
      cmd.prb = SMO_PRB_W'(j);
      cmd.phase2 = 1'b1;
      cmd.n_layers = SMO_LAYER_CNT_W'(n_layers);
      foreach (positions[i]) begin
        int u;
        u = positions[i];
        cmd.ue[i].valid = 1'b1;
        if (u < n_tp) begin
          cmd.ue[i].run_addr = area[u];
          cmd.ue[i].sym_stride = 18'(h);
          cmd.ue[i].bytes_per_re = 7'(4);
          cmd.ue[i].tp.tp = 1'b1;
          cmd.ue[i].tp.k1 = 6'((12 * j) % m1);
          cmd.ue[i].tp.k2 = 6'((12 * j) / m1);
          cmd.ue[i].tp.m1 = 7'(m1);
          cmd.ue[i].tp.m2 = 7'(m2);
        end else begin
          cmd.ue[i].run_addr = other_base + longint'(12 * j) * other_bytes;
          cmd.ue[i].sym_stride = 18'(12 * n * other_bytes);
          cmd.ue[i].bytes_per_re = 7'(other_bytes);
        end
      end
      for (int k = 0; k < n_layers; k++) begin
        cmd.layer[k].ue_slot = 3'(layer_owner[k]);
        cmd.layer[k].tp = positions[layer_owner[k]] < n_tp;
        cmd.layer[k].mod = SMO_MOD_QPSK;
      end
      cmd_q[job].push_back(cmd);
      for (int l = 0; l < n_sym; l++) begin
        p1_bursts_exp[job] += n_tp * tp_pieces(m1, j);
      end
      items = (n_layers + 1) / 2;
      for (int l = 0; l < n_sym; l++) begin
        for (int k = 0; k < 12; k++) begin
          for (int q = 0; q < items; q++) begin
            smo_llr_t item;
            item = '0;
            item.slot = 1'(slot);
            item.prb = SMO_PRB_W'(j);
            item.data_symbol = SMO_SYM_W'(l);
            item.re = SMO_RE_W'(k);
            item.last_re = q == items - 1;
            item.last_symbol = k == 11 && q == items - 1;
            item.last_prb = l == n_sym - 1 && k == 11 && q == items - 1;
            for (int lane = 0; lane < 2; lane++) begin
              int c;
              c = 2 * q + lane;
              item.lane[lane].layer = 3'(c);
              for (int b = 0; b < 8; b++) item.lane[lane].llr[b] = 8'($urandom);
              if (c < n_layers) begin
                int u;
                longint addr;
                u = positions[layer_owner[c]];
                item.lane[lane].valid = 1'b1;
                if (u < n_tp) begin
                  item.lane[lane].tp = 1'b1;
                  item.lane[lane].mod = smo_mod_e'($urandom_range(0, 3));
                  addr = area[u] + longint'(l) * h + tp_offset(m1, m2, 12 * j + k);
                  for (int b = 0; b < 4; b++) begin
                    expect_byte(addr + b, item.lane[lane].llr[b], job);
                    exp_kind[addr+b] = KIND_P1;
                  end
                  p1_bytes_exp[job] += 4;
                end else begin
                  int v;
                  v = c;
                  foreach (positions[i]) if (positions[i] < n_tp && i < layer_owner[c]) v--;
                  item.lane[lane].mod = smo_mod_e'(other_qm[v] / 2 - 1);
                  addr = other_base + (longint'(l) * 12 * n + 12 * j + k) * other_bytes
                      + layer_off[c];
                  for (int b = 0; b < other_qm[v]; b++) begin
                    expect_byte(addr + b, item.lane[lane].llr[b], job);
                  end
                end
              end
            end
            llr_q[job].push_back(item);
          end
        end
      end
      entry.llr_bytes += 12 * other_bytes * n_sym;
    end
    begin
      smo_llr_t item;
      item = '0;
      item.slot = 1'(slot);
      item.p1_end = 1'b1;
      llr_q[job].push_back(item);
    end
    // Intermediate area: whole beats in bursts of 1 to 16 that stay inside 4 KiB
    if (m2 > 1) begin
      for (int t = 0; t < n_tp; t++) begin
        longint addr;
        longint stop;
        addr = area[t] + longint'(n_sym) * h;
        stop = addr + longint'(n_sym) * h;
        while (addr < stop) begin
          int most;
          int beats;
          most = int'((4096 - (addr % 4096)) / 64);
          if (most > 16) most = 16;
          if (most > int'((stop - addr) / 64)) most = int'((stop - addr) / 64);
          beats = $urandom_range(1, most);
          for (int k = 0; k < beats; k++) begin
            smo_grid_beat_t beat;
            beat = '0;
            beat.slot = 1'(slot);
            beat.first = k == 0;
            beat.last = k == beats - 1;
            beat.addr = k == 0 ? addr : {$urandom, $urandom};
            beat.len = k == 0 ? SMO_AXI_LEN_W'(beats - 1) : 8'($urandom);
            for (int b = 0; b < 64; b++) begin
              beat.data[8*b+:8] = 8'($urandom);
              expect_byte(addr + 64 * k + b, beat.data[8*b+:8], job);
              exp_kind[addr+64*k+b] = KIND_MID;
            end
            idft_q[job].push_back(beat);
          end
          addr += 64 * beats;
        end
      end
    end
    // Time samples: runs of 1 to 24 samples in random order, two samples an item
    for (int t = 0; t < n_tp; t++) begin
      for (int l = 0; l < n_sym; l++) begin
        int starts [$];
        int lengths[$];
        int order  [$];
        int at;
        at = 0;
        while (at < m) begin
          int len;
          len = $urandom_range(0, 1) ? 16 : $urandom_range(1, $urandom_range(0, 3) == 0 ? 64 : 24);
          if (tp_runs_of_16) len = 16;
          if (len > m - at) len = m - at;
          starts.push_back(at);
          lengths.push_back(len);
          order.push_back(order.size());
          at += len;
        end
        order.shuffle();
        foreach (order[r]) begin
          int first;
          int len;
          first = starts[order[r]];
          len   = lengths[order[r]];
          for (int s = 0; s < len; s += 2) begin
            smo_llr_t item;
            item = '0;
            item.slot = 1'(slot);
            item.tp_sample = 1'b1;
            item.tp_bpsk = bpsk;
            item.tp_run_first = s == 0;
            item.tp_run_last = s + 2 >= len;
            item.tp_addr = tp_llr[t] + (longint'(l) * m + first + s) * tp_qm;
            for (int lane = 0; lane < 2; lane++) begin
              item.lane[lane].mod = bpsk ? SMO_MOD_QPSK : smo_mod_e'(qm / 2 - 1);
              for (int b = 0; b < 8; b++) item.lane[lane].llr[b] = 8'($urandom);
              if (s + lane < len) begin
                item.lane[lane].valid = 1'b1;
                for (int b = 0; b < tp_qm; b++) begin
                  expect_byte(item.tp_addr + lane * tp_qm + b, item.lane[lane].llr[b], job);
                end
                entry.llr_bytes += tp_qm;
              end
            end
            llr_q[job].push_back(item);
          end
        end
      end
    end
    begin
      smo_llr_t item;
      item = '0;
      item.eoj = 1'b1;
      item.eoj_status = SMO_ST_OK;
      item.slot = 1'(slot);
      llr_q[job].push_back(item);
    end
    begin
      int records;
      longint base;
      records = n_tp + other_layers;
      base = alloc(16 * records, 64);
      for (int beat = 0; beat * 4 < records; beat++) begin
        smo_rpt_wr_t rpt;
        rpt = '0;
        rpt.slot = 1'(slot);
        rpt.addr = base + 64 * beat;
        for (int b = 0; b < 64; b++) begin
          rpt.data[8*b+:8] = 8'($urandom);
          if (beat * 64 + b < 16 * records) begin
            rpt.strb[b] = 1'b1;
            expect_byte(rpt.addr + b, rpt.data[8*b+:8], job);
          end
        end
        rpt_q[job].push_back(rpt);
        entry.report_beats++;
      end
      begin
        smo_rpt_wr_t rpt;
        rpt = '0;
        rpt.done = 1'b1;
        rpt.slot = 1'(slot);
        rpt_q[job].push_back(rpt);
      end
    end
    entry.cpl_addr = alloc(64, 64);
    jobs.push_back(entry);
    next_job_for_slot[slot].push_back(job);
  endtask

  task automatic random_tp_job();
    int size;
    bit bpsk;
    size = $urandom_range(0, TP_SIZES - 1);
    bpsk = $urandom_range(0, 3) == 0;
    make_tp_job($urandom_range(1, 2), $urandom_range(0, 1), size, $urandom_range(1, 3), bpsk,
                2 * $urandom_range(1, 4));
  endtask

  // Drivers release a job's items only while the job holds its slot
  int cmd_job;
  int llr_job;
  int rpt_job;
  // Directed report items, each put on the port for exactly the cycle given;
  // the generic report stream waits while any is queued
  smo_rpt_wr_t direct_rpt[$];
  int direct_rpt_job[$];
  int unsigned direct_rpt_at[$];
  int rpt_item_job;
  int unsigned rpt_take_cycle[int];
  bit driving;
  bit in_reset;
  bit hold_rpt_for_grid = 1'b0;

  function automatic int active_job(int slot);
    return slot_job[slot];
  endfunction

  // The streams take jobs in order; a job starts once the previous job of its slot is done
  int cmd_order[$];
  int llr_order[$];
  int rpt_order[$];

  function automatic bit job_started(int job);
    return job >= 0 && slot_job[jobs[job].slot] == job;
  endfunction

  // Time samples of a TP job follow the end of its phase 1, and in the rate test also its last
  // intermediate beat, as pass 2 follows pass 1
  function automatic bit samples_due(int job);
    if (tp_runs_of_16 && llr_q[job][0].tp_sample && (idft_q[job].size() != 0 || idft_wr_grid_valid)) begin
      return 1'b0;
    end
    return !llr_q[job][0].tp_sample || wr_idft_p1_done[jobs[job].slot];
  endfunction

  // The end-of-job item of a precoding job follows its last grid beat
  function automatic bit grid_done(int job);
    return !jobs[job].precode || grid_left[job] == 0;
  endfunction

  always @(posedge clk) begin
    if (in_reset) begin
      seq_wr_cmd_valid   <= 1'b0;
      demap_wr_llr_valid <= 1'b0;
      sinr_wr_rpt_valid  <= 1'b0;
    end else begin
      // Commands
      if (seq_wr_cmd_valid && seq_wr_cmd_ready) last_progress <= cycle;
      if (!seq_wr_cmd_valid || seq_wr_cmd_ready) begin
        seq_wr_cmd_valid <= 1'b0;
        while (cmd_order.size() > 0 && cmd_q[cmd_order[0]].size() == 0)
        void'(cmd_order.pop_front());
        if (driving && cmd_order.size() > 0 && job_started(
                cmd_order[0]
            ) && $urandom_range(
                0, 99
            ) >= gap_pct) begin
          seq_wr_cmd <= cmd_q[cmd_order[0]].pop_front();
          seq_wr_cmd_valid <= 1'b1;
        end
      end
      // LLR items
      if (demap_wr_llr_valid && demap_wr_llr_ready) begin
        last_progress <= cycle;
        if (demap_wr_llr.eoj) jobs[slot_job[demap_wr_llr.slot]].eoj_sent = 1;
        if (demap_wr_llr.p1_end) p1_end_taken[slot_job[demap_wr_llr.slot]] = 1;
        if (demap_wr_llr.tp_sample) begin
          if (tp_samples_taken == 0) tp_first_cycle = cycle;
          tp_last_cycle = cycle;
          tp_samples_taken++;
        end
      end
      if (!demap_wr_llr_valid || demap_wr_llr_ready) begin
        demap_wr_llr_valid <= 1'b0;
        while (llr_order.size() > 0 && llr_q[llr_order[0]].size() == 0)
        void'(llr_order.pop_front());
        if (driving && llr_order.size() > 0 && job_started(
                llr_order[0]
            ) && grid_done(
                llr_order[0]
            ) && samples_due(
                llr_order[0]
            ) && $urandom_range(
                0, 99
            ) >= gap_pct) begin
          demap_wr_llr <= llr_q[llr_order[0]].pop_front();
          demap_wr_llr_valid <= 1'b1;
        end
      end
      // Report beats
      if (sinr_wr_rpt_valid && sinr_wr_rpt_ready) begin
        last_progress <= cycle;
        if (sinr_wr_rpt.done) begin
          jobs[rpt_item_job].rpt_done_sent = 1;
          rpt_take_cycle[rpt_item_job] = cycle;
        end
      end
      if (!sinr_wr_rpt_valid || sinr_wr_rpt_ready) begin
        sinr_wr_rpt_valid <= 1'b0;
        while (rpt_order.size() > 0 && rpt_q[rpt_order[0]].size() == 0)
        void'(rpt_order.pop_front());
        if (direct_rpt.size() > 0) begin
          if (direct_rpt_at[0] == cycle + 1) begin
            void'(direct_rpt_at.pop_front());
            rpt_item_job = direct_rpt_job.pop_front();
            sinr_wr_rpt <= direct_rpt.pop_front();
            sinr_wr_rpt_valid <= 1'b1;
          end
        end else if (driving && rpt_order.size() > 0 && job_started(
                rpt_order[0]
            ) && (!hold_rpt_for_grid || grid_done(
                rpt_order[0]
            )) && $urandom_range(
                0, 99
            ) >= gap_pct + 20) begin
          rpt_item_job = rpt_order[0];
          sinr_wr_rpt <= rpt_q[rpt_order[0]].pop_front();
          sinr_wr_rpt_valid <= 1'b1;
        end
      end
    end
  end

  // Grid beats: jobs in order, each job's bursts back to back, random gaps
  // between beats, also inside a burst
  int grid_order[$];
  int grid_item_job;
  int grid_beats_taken;
  int grid_stall_cycles;
  longint grid_first_cycle;
  longint grid_last_cycle;

  always @(posedge clk) begin
    if (in_reset) begin
      prec_wr_grid_valid <= 1'b0;
    end else begin
      if (prec_wr_grid_valid && prec_wr_grid_ready) begin
        last_progress <= cycle;
        grid_left[grid_item_job]--;
        if (grid_beats_taken == 0) grid_first_cycle = cycle;
        grid_last_cycle = cycle;
        grid_beats_taken++;
      end else if (prec_wr_grid_valid && grid_beats_taken > 0) begin
        grid_stall_cycles++;
      end
      if (!PRECODER && prec_wr_grid_ready) fail("grid port ready in the uplink build");
      if (!prec_wr_grid_valid || prec_wr_grid_ready) begin
        prec_wr_grid_valid <= 1'b0;
        while (grid_order.size() > 0 && grid_q[grid_order[0]].size() == 0)
        void'(grid_order.pop_front());
        if (driving && grid_order.size() > 0 && job_started(
                grid_order[0]
            ) && $urandom_range(
                0, 99
            ) >= gap_pct) begin
          grid_item_job = grid_order[0];
          prec_wr_grid <= grid_q[grid_order[0]].pop_front();
          prec_wr_grid_valid <= 1'b1;
        end
      end
    end
  end

  // Turn-taking of grid bursts and LLR tokens, watched at the writer: while a
  // first grid beat waits at most one token may be taken, and while a token
  // waits at most one grid burst may start
  int tokens_past_grid;
  int bursts_past_token;
  int grid_waits_for_token;
  int token_waits_for_grid;

  always @(posedge clk) begin
    if (in_reset) begin
      tokens_past_grid  = 0;
      bursts_past_token = 0;
    end else begin
      if (prec_wr_grid_valid && prec_wr_grid.first && !prec_wr_grid_ready) begin
        if (u_dut.u_out.tok_take) begin
          tokens_past_grid++;
          grid_waits_for_token++;
          if (tokens_past_grid > 1) fail("grid burst passed over by two LLR tokens");
        end
      end else begin
        tokens_past_grid = 0;
      end
      if (u_dut.u_out.tok_valid && !u_dut.u_out.tok_take) begin
        if (prec_wr_grid_valid && prec_wr_grid_ready && prec_wr_grid.first) begin
          bursts_past_token++;
          token_waits_for_grid++;
          if (bursts_past_token > 1) fail("LLR token passed over by two grid bursts");
        end
      end else begin
        bursts_past_token = 0;
      end
    end
  end

  // Completion entries: one per finished job, written after its done pulse
  int cpl_pending[$];
  int cpl_wait[$];
  int cpl_sent;
  int cpl_resp_seen;
  bit hold_cpl = 1'b0;

  always @(posedge clk) begin
    if (in_reset) begin
      jobq_wr_cpl_valid <= 1'b0;
    end else begin
      if (jobq_wr_cpl_valid && jobq_wr_cpl_ready) begin
        cpl_sent++;
      end
      if (!jobq_wr_cpl_valid || jobq_wr_cpl_ready) begin
        jobq_wr_cpl_valid <= 1'b0;
        if (cpl_pending.size() > 0 && !hold_cpl && $urandom_range(0, 99) >= gap_pct) begin
          int job;
          smo_cpl_wr_t entry;
          job = cpl_pending.pop_front();
          entry.addr = jobs[job].cpl_addr;
          entry.entry = smo_cpl_t'({
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom
          });
          for (int b = 0; b < 64; b++) begin
            expect_byte(entry.addr + b, entry.entry[8*b+:8], -1 - job);
          end
          jobq_wr_cpl <= entry;
          jobq_wr_cpl_valid <= 1'b1;
          cpl_wait.push_back(job);
        end
      end
    end
  end

  // AXI write subordinate
  typedef struct {
    longint addr;
    int len;
    int job;
    int beats_seen;
    int kind;
  } burst_t;

  burst_t aw_log[$];
  burst_t w_pending[$];
  int aw_count;
  int w_burst_count;
  int outstanding;
  int max_outstanding;
  longint resp_time[$];
  logic [1:0] resp_code[$];
  int resp_job[$];
  int resp_kind[$];
  int resp_beats[$];
  longint last_resp_time;
  int aw_trace_addr[$];
  bit hold_resp = 1'b0;
  int unsigned job_last_b[int];

  always @(posedge clk) begin
    m_axi_awready <= !in_reset && $urandom_range(0, 99) < aw_ready_pct && !aw_stalled;
    m_axi_wready  <= !in_reset && $urandom_range(0, 99) < w_ready_pct;
  end

  // AWREADY held low for aw_stall cycles from aw_stall_at, and again every
  // aw_stall_every cycles when that is set
  always_comb begin
    aw_stalled = 1'b0;
    if (aw_stall != 0 && cycle >= aw_stall_at) begin
      if (aw_stall_every == 0) aw_stalled = cycle < aw_stall_at + aw_stall;
      else aw_stalled = (cycle - aw_stall_at) % aw_stall_every < aw_stall;
    end
  end

  function automatic int owner(longint addr);
    if (!exp_job.exists(addr)) return -1000000;
    return exp_job[addr];
  endfunction

  always @(posedge clk) begin
    if (!in_reset && m_axi_awvalid && m_axi_awready) begin
      burst_t burst;
      longint first_beat;
      longint last_byte;
      last_progress <= cycle;
      if (m_axi_awid != 0 || m_axi_awsize != 3'd6 || m_axi_awburst != 2'b01
          || m_axi_awcache != 4'b0011 || m_axi_awlock != 0 || m_axi_awprot != 0
          || m_axi_awqos != 0)
        fail("AW attributes");
      if (m_axi_awlen > 15) fail($sformatf("AWLEN %0d", m_axi_awlen));
      first_beat = longint'(m_axi_awaddr) & ~longint'(63);
      last_byte  = first_beat + 64 * (longint'(m_axi_awlen) + 1) - 1;
      if ((first_beat >> 12) != (last_byte >> 12)) begin
        fail($sformatf("burst at %h len %0d crosses 4 KiB", m_axi_awaddr, m_axi_awlen));
      end
      burst.addr = longint'(m_axi_awaddr);
      burst.len = int'(m_axi_awlen);
      burst.job = owner(longint'(m_axi_awaddr));
      burst.beats_seen = 0;
      burst.kind = exp_kind.exists(longint'(m_axi_awaddr)) ? exp_kind[longint'(m_axi_awaddr)] : 0;
      if (burst.kind == KIND_P1) begin
        p1_out[burst.job]++;
        p1_bursts_seen[burst.job]++;
        if (m_axi_awlen != 0)
          fail($sformatf("phase-1 piece at %h of %0d beats", m_axi_awaddr, m_axi_awlen + 1));
      end
      if (burst.job == -1000000) fail($sformatf("AW to unexpected address %h", m_axi_awaddr));
      else if (burst.job >= 0) jobs[burst.job].outstanding++;
      aw_log.push_back(burst);
      if ($test$plusargs("debug"))
        $display("%0d AW %h len %0d job %0d", cycle, m_axi_awaddr, m_axi_awlen, burst.job);
      w_pending.push_back(burst);
      aw_count++;
      outstanding++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      if (outstanding > 128) fail("more than 128 bursts outstanding");
    end
  end

  always @(posedge clk) begin
    if (!in_reset && m_axi_wvalid && m_axi_wready) begin
      last_progress <= cycle;
      if (w_pending.size() == 0) begin
        fail("W beat before its AW");
      end else begin
        longint beat_addr;
        beat_addr = (w_pending[0].addr & ~longint'(63)) + 64 * w_pending[0].beats_seen;
        for (int b = 0; b < 64; b++) begin
          if (m_axi_wstrb[b]) begin
            longint addr;
            addr = beat_addr + b;
            if (addr < w_pending[0].addr) fail($sformatf("strobe below AWADDR at %h", addr));
            if (!exp_byte.exists(addr)) begin
              fail($sformatf("byte %h written but not expected", addr));
            end else if (written.exists(addr)) begin
              fail($sformatf("byte %h written twice", addr));
            end else if (exp_byte[addr] != m_axi_wdata[8*b+:8]) begin
              fail($sformatf("byte %h is %h, expected %h", addr, m_axi_wdata[8*b+:8], exp_byte[addr]
                   ));
            end
            written[addr] = 1;
            if (exp_kind.exists(addr) && exp_kind[addr] == KIND_P1) begin
              p1_bytes_written[exp_job[addr]]++;
            end
          end
        end
        if (m_axi_wlast != (w_pending[0].beats_seen == w_pending[0].len)) fail("WLAST");
        w_pending[0].beats_seen++;
        if (m_axi_wlast) begin
          burst_t done_burst;
          logic [1:0] code;
          longint when;
          done_burst = w_pending.pop_front();
          code = ($urandom_range(0, 999) < err_per_mille) ? 2'b10 : 2'b00;
          if (scratch_err_only && done_burst.kind == 0) code = 2'b00;
          if (code != 0 && done_burst.job >= 0) jobs[done_burst.job].write_error = 1;
          when = cycle + $urandom_range(lat_min, lat_max);
          if (when <= last_resp_time) when = last_resp_time + 1;
          last_resp_time = when;
          resp_time.push_back(when);
          resp_code.push_back(code);
          resp_job.push_back(done_burst.job);
          resp_kind.push_back(done_burst.kind);
          resp_beats.push_back(done_burst.len + 1);
        end
      end
    end
  end

  // Responses in order, each after its latency
  always @(posedge clk) begin
    if (in_reset) begin
      m_axi_bvalid <= 1'b0;
    end else begin
      if (m_axi_bvalid && m_axi_bready) begin
        int job;
        job = resp_job.pop_front();
        if (job >= 0) job_last_b[job] = cycle;
        if (resp_kind[0] == KIND_P1) p1_out[job]--;
        if (resp_kind[0] == KIND_MID) tb_ack[job] += resp_beats[0];
        void'(resp_kind.pop_front());
        void'(resp_beats.pop_front());
        void'(resp_time.pop_front());
        void'(resp_code.pop_front());
        outstanding--;
        if (job >= 0) jobs[job].outstanding--;
      end
      if (!m_axi_bvalid || m_axi_bready) begin
        if (resp_time.size() > 0 && resp_time[0] <= cycle && !hold_resp) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bresp <= resp_code[0];
          m_axi_bid <= '0;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end
    end
  end

  // Completion responses and done pulses
  int unsigned done_cycle[int];

  always @(posedge clk) begin
    if (!in_reset && wr_jobq_cpl_resp_valid) begin
      cpl_resp_seen++;
    end
    if (!in_reset && wr_jobq_done_valid) begin
      int job;
      smo_status_e status;
      job = slot_job[wr_jobq_done.slot];
      last_progress <= cycle;
      if (job < 0) begin
        fail("done pulse for an idle slot");
      end else begin
        status = jobs[job].eoj_status;
        if (status == SMO_ST_OK && jobs[job].write_error) status = SMO_ST_WRITE_ERROR;
        if (jobs[job].outstanding != 0)
          fail($sformatf("job %0d done with %0d writes outstanding", job, jobs[job].outstanding));
        if (!jobs[job].eoj_sent || !jobs[job].rpt_done_sent) fail("done before the end items");
        if (wr_jobq_done.status != status)
          fail($sformatf("job %0d status %0d expected %0d", job, wr_jobq_done.status, status));
        if (wr_jobq_done.llr_bytes != jobs[job].llr_bytes) begin
          fail(
              $sformatf(
              "job %0d llr_bytes %0d expected %0d", job, wr_jobq_done.llr_bytes, jobs[job].llr_bytes
              ));
        end
        // Every byte of the job must already be in memory
        foreach (exp_job[addr]) begin
          if (exp_job[addr] == job && !written.exists(addr)) begin
            fail($sformatf("job %0d done but byte %h not written", job, addr));
            break;
          end
        end
        jobs[job].done  = 1;
        done_cycle[job] = cycle;
        jobs_done++;
        cpl_pending.push_back(job);
        slot_job[wr_jobq_done.slot] = -1;
        if (next_job_for_slot[wr_jobq_done.slot].size() > 0) begin
          slot_job[wr_jobq_done.slot] = next_job_for_slot[wr_jobq_done.slot].pop_front();
        end
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES || (driving && cycle - last_progress > STALL_LIMIT)) begin
      $display("TEST FAILED: watchdog at cycle %0d (last progress %0d)", cycle, last_progress);
      $display(
          "  slots %0d %0d, llr queue head job %0d, llr valid %b ready %b item eoj %b slot %0d",
          slot_job[0], slot_job[1], llr_order.size() > 0 ? llr_order[0] : -1, demap_wr_llr_valid,
          demap_wr_llr_ready, demap_wr_llr.eoj, demap_wr_llr.slot);
      $display("  cmd valid %b ready %b, rpt valid %b ready %b, outstanding %0d", seq_wr_cmd_valid,
               seq_wr_cmd_ready, sinr_wr_rpt_valid, sinr_wr_rpt_ready, outstanding);
      $finish;
    end
  end

  // smo_idft stub: a job's intermediate beats once its phase 1 has landed
  int idft_order[$];

  always @(posedge clk) begin
    if (in_reset) begin
      idft_wr_grid_valid <= 1'b0;
    end else begin
      if (idft_wr_grid_valid && idft_wr_grid_ready) last_progress <= cycle;
      if (!idft_wr_grid_valid || idft_wr_grid_ready) begin
        idft_wr_grid_valid <= 1'b0;
        while (idft_order.size() > 0 && idft_q[idft_order[0]].size() == 0)
        void'(idft_order.pop_front());
        if (driving && idft_order.size() > 0 && job_started(
                idft_order[0]
            ) && wr_idft_p1_done[jobs[idft_order[0]].slot] && $urandom_range(
                0, 99
            ) >= gap_pct) begin
          idft_wr_grid <= idft_q[idft_order[0]].pop_front();
          idft_wr_grid_valid <= 1'b1;
        end
      end
    end
  end

  // Phase-1 and acknowledge levels, sampled between clock edges: p1_done only once the job's
  // end of phase 1 is in and every phase-1 byte has been written and acknowledged, and the
  // acknowledged count equal to the intermediate beats whose responses we sent
  always @(negedge clk) begin
    if (!in_reset) begin
      for (int s = 0; s < 2; s++) begin
        int job;
        job = slot_job[s];
        if (job >= 0 && !jobs[job].eoj_sent) begin
          if (!tp_job.exists(job)) begin
            if (wr_idft_p1_done[s]) fail($sformatf("p1_done for job %0d without phase 1", job));
            if (wr_idft_ack_beats[s] != 0) fail($sformatf("ack count for job %0d", job));
          end else begin
            if (wr_idft_p1_done[s] && (!p1_end_taken[job] || p1_out[job] != 0
                || p1_bytes_written[job] != p1_bytes_exp[job])) begin
              fail($sformatf(
                   "job %0d p1_done with end %0b, %0d phase-1 bursts out, %0d of %0d bytes",
                   job,
                   p1_end_taken[job],
                   p1_out[job],
                   p1_bytes_written[job],
                   p1_bytes_exp[job]
                   ));
            end
            if (int'(wr_idft_ack_beats[s]) != tb_ack[job]) begin
              fail($sformatf(
                   "job %0d acknowledged beats %0d, expected %0d",
                   job,
                   wr_idft_ack_beats[s],
                   tb_ack[job]
                   ));
            end
          end
        end
      end
    end
  end

  // Piece counts per job, and what the TP jobs exercised
  task automatic check_tp_jobs();
    int pieces;
    int mid_beats;
    int p1_bytes;
    pieces = 0;
    mid_beats = 0;
    p1_bytes = 0;
    foreach (tp_job[job]) begin
      if (p1_bursts_seen[job] != p1_bursts_exp[job]) begin
        fail($sformatf(
             "job %0d wrote %0d phase-1 bursts, expected %0d pieces",
             job,
             p1_bursts_seen[job],
             p1_bursts_exp[job]
             ));
      end
      pieces += p1_bursts_seen[job];
      mid_beats += tb_ack[job];
      p1_bytes += p1_bytes_written[job];
    end
    $display(
        "tp: %0d TP jobs, %0d phase-1 pieces with %0d bytes, %0d intermediate beats acknowledged",
        tp_job.num(), pieces, p1_bytes, mid_beats);
    if (tp_job.num() == 0 || pieces == 0 || mid_beats == 0) fail("TP jobs exercised nothing");
  endtask

  task automatic run_tp_random(int count, int tp_pct);
    int first;
    first = jobs.size();
    for (int j = 0; j < count; j++) begin
      if ($urandom_range(0, 99) < tp_pct) random_tp_job();
      else if (PRECODER && $urandom_range(0, 1) == 0) make_prec_job($urandom_range(1, 3), 2);
      else random_job(3, 0);
    end
    start_jobs(first);
    wait_jobs();
    final_checks("tp");
    check_tp_jobs();
  endtask

  // Phase-2 rate: one 256-QAM TP UE of 40 PRBs, two data symbols, runs of 16 samples in random
  // order, no gaps and no backpressure. Each item must take one cycle, and a run at most one more.
  task automatic run_tp_rate();
    int runs;
    tp_runs_of_16 = 1'b1;
    tp_samples_taken = 0;
    make_tp_job(1, 1'b0, TP_SIZES - 1, 2, 1'b0, 8);
    runs = 2 * 12 * TP_N[TP_SIZES-1] / 16;
    start_jobs(0);
    wait_jobs();
    final_checks("tp rate");
    $display("tp rate: %0d time-sample items taken in %0d cycles, %0d runs", tp_samples_taken,
             tp_last_cycle - tp_first_cycle + 1, runs);
    if (tp_last_cycle - tp_first_cycle + 1 > tp_samples_taken + runs) begin
      fail($sformatf(
           "tp rate: %0d cycles for %0d items in %0d runs",
           tp_last_cycle - tp_first_cycle + 1,
           tp_samples_taken,
           runs
           ));
    end
  endtask

  // Every size once, each with a second TP UE and another UE beside it
  task automatic run_tp_sizes();
    int first;
    first = jobs.size();
    for (int size = 0; size < TP_SIZES; size++) begin
      make_tp_job(1 + size % 2, size % 3 != 0, size, 1 + size % 3, size % 4 == 1,
                  2 + 2 * (size % 4));
    end
    start_jobs(first);
    wait_jobs();
    final_checks("tp sizes");
    check_tp_jobs();
  endtask

  task automatic start_jobs(int first);
    for (int j = first; j < jobs.size(); j++) begin
      cmd_order.push_back(j);
      llr_order.push_back(j);
      rpt_order.push_back(j);
      if (jobs[j].precode) grid_order.push_back(j);
      if (tp_job.exists(j)) idft_order.push_back(j);
    end
    for (int s = 0; s < 2; s++) begin
      if (slot_job[s] < 0 && next_job_for_slot[s].size() > 0) begin
        slot_job[s] = next_job_for_slot[s].pop_front();
      end
    end
    driving = 1'b1;
  endtask

  task automatic wait_jobs();
    while (jobs_done < jobs.size() || cpl_resp_seen < jobs.size() || outstanding != 0) begin
      @(posedge clk);
    end
  endtask

  task automatic clear_all();
    exp_byte.delete();
    exp_job.delete();
    written.delete();
    jobs.delete();
    cmd_q.delete();
    llr_q.delete();
    rpt_q.delete();
    cmd_order.delete();
    llr_order.delete();
    rpt_order.delete();
    grid_order.delete();
    grid_q.delete();
    idft_order.delete();
    idft_q.delete();
    tp_job.delete();
    exp_kind.delete();
    p1_out.delete();
    p1_bytes_exp.delete();
    p1_bytes_written.delete();
    p1_bursts_exp.delete();
    p1_bursts_seen.delete();
    tb_ack.delete();
    p1_end_taken.delete();
    resp_kind.delete();
    resp_beats.delete();
    grid_left.delete();
    grid_beats_taken = 0;
    grid_waits_for_token = 0;
    token_waits_for_grid = 0;
    grid_stall_cycles = 0;
    next_job_for_slot[0].delete();
    next_job_for_slot[1].delete();
    slot_job[0] = -1;
    slot_job[1] = -1;
    jobs_done   = 0;
    cpl_pending.delete();
    cpl_wait.delete();
    cpl_sent = 0;
    cpl_resp_seen = 0;
    aw_log.delete();
    w_pending.delete();
    resp_time.delete();
    resp_code.delete();
    resp_job.delete();
    outstanding = 0;
    last_resp_time = 0;
    direct_rpt.delete();
    direct_rpt_job.delete();
    direct_rpt_at.delete();
    rpt_take_cycle.delete();
    done_cycle.delete();
    job_last_b.delete();
  endtask

  task automatic final_checks(string label);
    int missing;
    missing = 0;
    foreach (exp_byte[addr]) begin
      if (!written.exists(addr)) begin
        missing++;
        if (missing < 5) fail($sformatf("%s: byte %h never written", label, addr));
      end
    end
    if (cpl_resp_seen != jobs.size())
      fail($sformatf("%s: %0d completion responses for %0d jobs", label, cpl_resp_seen, jobs.size()
           ));
  endtask

  // Directed 4 KiB case: one UE, eight 256-QAM layers, base on a 4 KiB boundary
  task automatic run_split_case();
    int ue_layers[];
    int ue_qm[][];
    int group_ues[][];
    int group_prbs[];
    longint base;
    bit found_low;
    bit found_high;
    ue_layers = '{8};
    ue_qm = new[1];
    ue_qm[0] = '{8, 8, 8, 8, 8, 8, 8, 8};
    group_ues = new[1];
    group_ues[0] = '{0};
    group_prbs = '{8};
    base = 64'h0000_0001_0000;
    next_addr = 64'h0000_0100_0000;
    make_job(1, ue_layers, ue_qm, group_ues, group_prbs, 2, -1, 0, base);
    start_jobs(0);
    wait_jobs();
    // Run of PRB 5 in the first data symbol covers offsets 3840 to 4607
    found_low  = 0;
    found_high = 0;
    foreach (aw_log[i]) begin
      if (aw_log[i].addr == base + 3840) begin
        found_low = 1;
        if (aw_log[i].len != 3) fail($sformatf("low part len %0d, expected 3", aw_log[i].len));
        if (i + 1 >= aw_log.size() || aw_log[i+1].addr != base + 4096 || aw_log[i+1].len != 7) begin
          fail("high part of the PRB 5 run is not the next burst at base+4096 with AWLEN 7");
        end else begin
          found_high = 1;
        end
      end
    end
    if (!found_low || !found_high) fail("PRB 5 run was not split at the 4 KiB boundary");
    final_checks("split");
    $display("split case: %0d bursts", aw_log.size());
  endtask

  // AW held low for a long stretch while the packer keeps going, so that the
  // token FIFO fills and a token waits on offer. Single-layer UEs end each PRB
  // with items that have no valid lane, and a job of three QPSK UEs (layers 0,
  // 1 and 2, and 3) completes the first UE's run an item before the others.
  // Their runs take a staging word each, and with six data symbols a PRB the
  // packer can start the next PRB while a token waits, so it still has room.
  int unsigned stall_prb_ends;
  int unsigned stall_completions;

  always @(posedge clk) begin
    if (u_dut.tok_in_valid && !u_dut.tok_in_ready) begin
      if (u_dut.u_pack.llr_valid && u_dut.u_pack.prb_last && !u_dut.u_pack.sym_active_q)
        stall_prb_ends++;
      if (u_dut.u_pack.proceed && u_dut.u_pack.completes != '0) stall_completions++;
    end
  end

  task automatic run_stall_case();
    int ue_layers[];
    int ue_qm[][];
    int group_ues[][];
    int group_prbs[];
    ue_layers = '{1, 2, 1};
    ue_qm = new[3];
    ue_qm[0] = '{2};
    ue_qm[1] = '{2, 2};
    ue_qm[2] = '{2};
    group_ues = new[1];
    group_ues[0] = '{0, 1, 2};
    group_prbs = '{12};
    make_job(3, ue_layers, ue_qm, group_ues, group_prbs, 6, -1, 0, -1);
    make_job(3, ue_layers, ue_qm, group_ues, group_prbs, 5, 5, 3, -1);
    ue_layers = '{1};
    ue_qm = new[1];
    ue_qm[0] = '{2};
    group_ues[0] = '{0};
    group_prbs = '{24};
    make_job(1, ue_layers, ue_qm, group_ues, group_prbs, 3, -1, 0, -1);
    make_job(1, ue_layers, ue_qm, group_ues, group_prbs, 3, -1, 0, -1);
    for (int j = 0; j < 4; j++) random_job(4, 1);
    stall_prb_ends = 0;
    stall_completions = 0;
    start_jobs(0);
    wait_jobs();
    $display(
        "stall case: token on offer and stalled at %0d PRB ends without a lane and %0d run completions",
        stall_prb_ends, stall_completions);
    if (stall_prb_ends == 0) fail("stall: no empty PRB end met a token on offer");
    if (stall_completions == 0) fail("stall: no run completed while a token was on offer");
    final_checks("stall");
  endtask

  // Rate case: eight single-layer 256-QAM UEs, items at full rate
  task automatic run_rate_case(int prbs);
    int ue_layers[];
    int ue_qm[][];
    int group_ues[][];
    int group_prbs[];
    int unsigned start_cycle;
    int unsigned items;
    ue_layers = new[8];
    ue_qm = new[8];
    group_ues = new[1];
    group_ues[0] = new[8];
    for (int u = 0; u < 8; u++) begin
      ue_layers[u] = 1;
      ue_qm[u] = '{8};
      group_ues[0][u] = u;
    end
    group_prbs = '{prbs};
    make_job(8, ue_layers, ue_qm, group_ues, group_prbs, 12, -1, 0, -1);
    items = llr_q[0].size();
    start_cycle = cycle;
    start_jobs(0);
    while (llr_q[0].size() > 0 || demap_wr_llr_valid) @(posedge clk);
    $display("rate case: %0d LLR items taken in %0d cycles, %0d PRBs, %0d per PRB", items,
             cycle - start_cycle, prbs, (cycle - start_cycle) / prbs);
    if ((cycle - start_cycle) > 650 * prbs) begin
      fail($sformatf(
           "rate: %0d cycles for %0d PRBs, limit %0d", cycle - start_cycle, prbs, 650 * prbs));
    end
    wait_jobs();
    $display("rate case: most bursts outstanding %0d", max_outstanding);
    final_checks("rate");
  endtask

  // Precoding jobs, and with mix set detection jobs too, each kind on either slot
  task automatic run_prec_random(int count, bit mix);
    int first;
    first = jobs.size();
    for (int j = 0; j < count; j++) begin
      if (mix && $urandom_range(0, 1) == 0) random_job(4, 1);
      else make_prec_job($urandom_range(1, 4), $urandom_range(1, 3));
    end
    start_jobs(first);
    wait_jobs();
    final_checks("precoding");
    $display(
        "precoding: a grid burst waited for a token %0d times, a token for a grid burst %0d times",
        grid_waits_for_token, token_waits_for_grid);
    if (mix && grid_waits_for_token + token_waits_for_grid == 0) begin
      fail("grid bursts and LLR tokens never met at the writer");
    end
  endtask

  // Grid rate: one precoding job at full rate, cut as smo_prec cuts its runs
  // (or at random with +random_cuts), with the report-done item held back until
  // the last grid beat
  task automatic run_grid_rate_case(int prbs, int symbols);
    int beats;
    grid_random_cut = $test$plusargs("random_cuts");
    prec_allow_cut = 1'b0;
    hold_rpt_for_grid = 1'b1;
    make_prec_job(prbs, symbols);
    beats = grid_left[0];
    start_jobs(0);
    wait_jobs();
    $display(
        "grid rate: %0d beats taken in %0d cycles, %0d cycles with a beat waiting, %0.3f beats a cycle",
        grid_beats_taken, grid_last_cycle - grid_first_cycle + 1, grid_stall_cycles,
        real'(grid_beats_taken) / real'(grid_last_cycle - grid_first_cycle + 1));
    if (grid_beats_taken != beats)
      fail($sformatf("grid rate: %0d of %0d beats taken", grid_beats_taken, beats));
    if (grid_stall_cycles != 0)
      fail($sformatf("grid rate: %0d cycles with a beat waiting", grid_stall_cycles));
    $display("grid rate: most bursts outstanding %0d", max_outstanding);
    final_checks("grid rate");
  endtask

  task automatic run_random(int count, int max_prbs, bit allow_cut);
    int first;
    first = jobs.size();
    for (int j = 0; j < count; j++) random_job(max_prbs, allow_cut);
    start_jobs(first);
    wait_jobs();
    final_checks("random");
  endtask

  // A job of one UE with two QPSK layers, one PRB and one data symbol
  task automatic small_job(bit no_reports);
    int ue_layers[];
    int ue_qm[][];
    int group_ues[][];
    int group_prbs[];
    ue_layers = '{2};
    ue_qm = new[1];
    ue_qm[0] = '{2, 2};
    group_ues = new[1];
    group_ues[0] = '{0};
    group_prbs = '{1};
    skip_reports = no_reports;
    make_job(1, ue_layers, ue_qm, group_ues, group_prbs, 1, -1, 0, -1);
    skip_reports = 1'b0;
  endtask

  function automatic bit all_written(int job);
    foreach (exp_job[addr]) begin
      if (exp_job[addr] == job && !written.exists(addr)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Report-done item of a slot's next job in the cycle the unit decides that
  // the previous job is done, and in the two cycles after. Job A ends either
  // with its last write response or with its own report-done item; job B on
  // the same slot has no report beats, so its report-done item is the first
  // item it sends. We name the cycles by the AXI and report handshakes and
  // check them against A's done pulse, which comes a cycle after the decision.
  task automatic run_finish_case();
    force_slot = 0;
    for (int by_report = 0; by_report < 2; by_report++) begin
      for (int offset = 0; offset <= 2; offset++) begin
        int a;
        int b;
        int unsigned decide_at;
        int pending;
        smo_rpt_wr_t a_done_item;
        smo_rpt_wr_t b_done_item;
        a = jobs.size();
        small_job(1'b0);
        b = jobs.size();
        small_job(1'b1);
        if (by_report != 0) a_done_item = rpt_q[a].pop_back();
        b_done_item = rpt_q[b].pop_back();
        hold_cpl = 1'b1;
        hold_resp = by_report == 0;
        start_jobs(a);

        // Job A with all its items in but the last response, or with all its
        // responses back but its report-done item
        while (!jobs[a].eoj_sent || (by_report == 0 && !jobs[a].rpt_done_sent)
               || rpt_q[a].size() != 0 || sinr_wr_rpt_valid || !all_written(
            a
        ) || w_pending.size() != 0 || (by_report != 0 && jobs[a].outstanding != 0)) begin
          @(posedge clk);
        end
        repeat (40) @(posedge clk);
        if (by_report == 0) begin
          // Earlier responses at once, the last one alone after them
          pending = resp_time.size();
          for (int k = 0; k < pending; k++) resp_time[k] = cycle;
          resp_time[pending-1] = cycle + pending + 10;
          last_resp_time = resp_time[pending-1];
          decide_at = int'(resp_time[pending-1]) + 2;
          hold_resp = 1'b0;
        end else begin
          decide_at = cycle + 10;
          direct_rpt.push_back(a_done_item);
          direct_rpt_job.push_back(a);
          direct_rpt_at.push_back(decide_at - 1);
        end
        direct_rpt.push_back(b_done_item);
        direct_rpt_job.push_back(b);
        direct_rpt_at.push_back(decide_at + offset);

        while (!rpt_take_cycle.exists(b)) @(posedge clk);
        hold_cpl = 1'b0;
        wait_jobs();

        if (!done_cycle.exists(a) || done_cycle[a] != decide_at + 1) begin
          fail($sformatf("job %0d done pulse not at %0d", a, decide_at + 1));
        end
        if (by_report == 0 && job_last_b[a] != decide_at - 1) begin
          fail($sformatf("job %0d last response not at %0d", a, decide_at - 1));
        end
        if (by_report != 0 && rpt_take_cycle[a] != decide_at - 1) begin
          fail($sformatf("job %0d report-done item not taken at %0d", a, decide_at - 1));
        end
        if (rpt_take_cycle[b] != decide_at + offset) begin
          fail($sformatf(
               "job %0d report-done item taken at %0d, not %0d",
               b,
               rpt_take_cycle[b],
               decide_at + offset
               ));
        end
        $display(
            "finish case: job %0d decided done at %0d after its %s, job %0d report-done at +%0d",
            a, decide_at, by_report != 0 ? "report-done item" : "last response", b, offset);
      end
    end
    force_slot = -1;
    final_checks("finish");
  endtask

  task automatic apply_reset();
    in_reset = 1'b1;
    driving = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    clear_all();
    #1 rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    last_progress = 0;
    driving = 1'b0;
    in_reset = 1'b1;
    rst_n = 1'b1;
    max_outstanding = 0;
    next_addr = 64'h0000_0100_0000;
    clear_all();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("aw_ready=%d", aw_ready_pct)) aw_ready_pct = 70;
    if (!$value$plusargs("w_ready=%d", w_ready_pct)) w_ready_pct = 70;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("err=%d", err_per_mille)) err_per_mille = 0;
    if (!$value$plusargs("aw_stall=%d", aw_stall)) aw_stall = 0;
    if (!$value$plusargs("aw_stall_at=%d", aw_stall_at)) aw_stall_at = 0;
    if (!$value$plusargs("aw_stall_every=%d", aw_stall_every)) aw_stall_every = 0;
    lat_min = 240;
    lat_max = 720;
    if ($test$plusargs("short_latency")) begin
      lat_min = 1;
      lat_max = 40;
    end
    seq_wr_cmd_valid = 1'b0;
    demap_wr_llr_valid = 1'b0;
    sinr_wr_rpt_valid = 1'b0;
    jobq_wr_cpl_valid = 1'b0;
    prec_wr_grid_valid = 1'b0;
    prec_wr_grid = '0;
    idft_wr_grid_valid = 1'b0;
    idft_wr_grid = '0;
    m_axi_bvalid = 1'b0;
    m_axi_bresp = '0;
    m_axi_bid = '0;
    // A fall at time 0 is lost after a random start
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    in_reset = 1'b0;

    if (test_name == "split") begin
      run_split_case();
    end else if (test_name == "rate") begin
      run_rate_case(12);
    end else if (test_name == "stall") begin
      run_stall_case();
    end else if (test_name == "finish") begin
      run_finish_case();
    end else if (test_name == "tp") begin
      run_tp_random(20, 70);
    end else if (test_name == "tp_rate") begin
      run_tp_rate();
    end else if (test_name == "tp_sizes") begin
      run_tp_sizes();
    end else if (test_name == "tp_scratch_errors") begin
      scratch_err_only = 1'b1;
      run_tp_random(16, 100);
    end else if (test_name == "prec") begin
      run_prec_random(16, 1'b0);
    end else if (test_name == "prec_mixed") begin
      run_prec_random(24, 1'b1);
    end else if (test_name == "prec_rate") begin
      run_grid_rate_case(8, 4);
    end else if (test_name == "prec_reset") begin
      for (int j = 0; j < 8; j++) begin
        if (j % 3 == 0) random_job(4, 1);
        else make_prec_job($urandom_range(1, 4), $urandom_range(1, 3));
      end
      start_jobs(0);
      repeat ($urandom_range(1500, 3000)) @(posedge clk);
      apply_reset();
      next_addr = 64'h0000_2000_0000;
      run_prec_random(12, 1'b1);
    end else if (test_name == "reset") begin
      // Reset while jobs are in flight, then fresh jobs from the first cycle after reset
      for (int j = 0; j < 6; j++) random_job(4, 1);
      start_jobs(0);
      repeat (3000) @(posedge clk);
      apply_reset();
      next_addr = 64'h0000_2000_0000;
      run_random(10, 4, 1);
    end else begin
      run_random(24, 5, 1);
    end

    if (smo_chk_pkg::failures != 0)
      fail($sformatf("%0d checker assertions failed", smo_chk_pkg::failures));
    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
    end else if (written.size() == 0) begin
      $display("TEST FAILED: nothing written");
    end else begin
      $display("%0d jobs, %0d bytes checked, most bursts outstanding %0d", jobs.size(),
               written.size(), max_outstanding);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
