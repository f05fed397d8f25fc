// Unit testbench of smo_jobq: register driver, rd_dma, ldl, sinr and wr_dma stand-ins, and a model
`timescale 1ns / 1ps
module tb_jobq;
  import smo_pkg::*;
  import smo_jobq_tb_pkg::*;
  import smo_model_dpi::*;

  parameter bit PRECODER = 1'b0;
  // 0 for release 1.0.1 (the product until transform precoding runs at the top), 1 for release 1.1
  parameter logic [7:0] RELEASE_MINOR = 8'd0;
  localparam logic [7:0] RELEASE_PATCH = (RELEASE_MINOR == 8'd0) ? 8'd1 : 8'd0;
  localparam bit TP = RELEASE_MINOR != 8'd0;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cyc = 0;
  int errors = 0;
  string test_name;
  longint watchdog_limit = 400000;
  initial
    if ($value$plusargs("WATCHDOG=%d", watchdog_limit)) $display("watchdog %0d", watchdog_limit);

  always #1 clk = !clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > watchdog_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d in test %s", cyc, test_name);
      $finish;
    end
  end

  function automatic void fail(input string message);
    errors++;
    $display("ERROR (cycle %0d): %s", cyc, message);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endfunction

  // DUT ports
  logic                                     s_axil_awvalid = 0;
  logic                                     s_axil_awready;
  logic             [  SMO_AXIL_ADDR_W-1:0] s_axil_awaddr = 0;
  logic             [                  2:0] s_axil_awprot = 0;
  logic                                     s_axil_wvalid = 0;
  logic                                     s_axil_wready;
  logic             [  SMO_AXIL_DATA_W-1:0] s_axil_wdata = 0;
  logic             [SMO_AXIL_DATA_W/8-1:0] s_axil_wstrb = 4'hF;
  logic                                     s_axil_bvalid;
  logic                                     s_axil_bready = 0;
  logic             [                  1:0] s_axil_bresp;
  logic                                     s_axil_arvalid = 0;
  logic                                     s_axil_arready;
  logic             [  SMO_AXIL_ADDR_W-1:0] s_axil_araddr = 0;
  logic             [                  2:0] s_axil_arprot = 0;
  logic                                     s_axil_rvalid;
  logic                                     s_axil_rready = 0;
  logic             [  SMO_AXIL_DATA_W-1:0] s_axil_rdata;
  logic             [                  1:0] s_axil_rresp;
  logic                                     irq;
  logic                                     jobq_rd_ctl_req_valid;
  logic                                     jobq_rd_ctl_req_ready = 0;
  smo_rd_ctl_req_t                          jobq_rd_ctl_req;
  logic                                     rd_jobq_ctl_beat_valid = 0;
  logic                                     rd_jobq_ctl_beat_ready;
  smo_rd_ctl_beat_t                         rd_jobq_ctl_beat = '0;
  logic                                     jobq_rd_cmd_valid;
  logic                                     jobq_rd_cmd_ready = 0;
  smo_prb_cmd_t                             jobq_rd_cmd;
  logic                                     jobq_idft_cmd_valid;
  logic                                     idft_jobq_cmd_ready = 0;
  smo_tp_cmd_t                              jobq_idft_cmd;
  logic                                     rd_jobq_abort_valid = 0;
  smo_slot_t                                rd_jobq_abort = 0;
  logic                                     jobq_ldl_cfg_valid;
  logic                                     jobq_ldl_cfg_ready = 0;
  smo_job_cfg_t                             jobq_ldl_cfg;
  logic                                     jobq_sinr_cfg_valid;
  logic                                     jobq_sinr_cfg_ready = 0;
  smo_rpt_cfg_t                             jobq_sinr_cfg;
  logic                                     jobq_wr_cpl_valid;
  logic                                     jobq_wr_cpl_ready = 0;
  smo_cpl_wr_t                              jobq_wr_cpl;
  logic                                     wr_jobq_cpl_resp_valid = 0;
  logic                                     wr_jobq_cpl_resp = 0;
  logic                                     wr_jobq_done_valid = 0;
  smo_job_done_t                            wr_jobq_done = '0;
  logic                                     seq_jobq_array_busy = 0;

  smo_jobq #(
      .PRECODER(PRECODER),
      .RELEASE_MINOR(RELEASE_MINOR),
      .RELEASE_PATCH(RELEASE_PATCH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .jobq_rd_ctl_req_valid(jobq_rd_ctl_req_valid),
      .jobq_rd_ctl_req_ready(jobq_rd_ctl_req_ready),
      .jobq_rd_ctl_req(jobq_rd_ctl_req),
      .rd_jobq_ctl_beat_valid(rd_jobq_ctl_beat_valid),
      .rd_jobq_ctl_beat_ready(rd_jobq_ctl_beat_ready),
      .rd_jobq_ctl_beat(rd_jobq_ctl_beat),
      .jobq_rd_cmd_valid(jobq_rd_cmd_valid),
      .jobq_rd_cmd_ready(jobq_rd_cmd_ready),
      .jobq_rd_cmd(jobq_rd_cmd),
      .jobq_idft_cmd_valid(jobq_idft_cmd_valid),
      .idft_jobq_cmd_ready(idft_jobq_cmd_ready),
      .jobq_idft_cmd(jobq_idft_cmd),
      .rd_jobq_abort_valid(rd_jobq_abort_valid),
      .rd_jobq_abort(rd_jobq_abort),
      .jobq_ldl_cfg_valid(jobq_ldl_cfg_valid),
      .jobq_ldl_cfg_ready(jobq_ldl_cfg_ready),
      .jobq_ldl_cfg(jobq_ldl_cfg),
      .jobq_sinr_cfg_valid(jobq_sinr_cfg_valid),
      .jobq_sinr_cfg_ready(jobq_sinr_cfg_ready),
      .jobq_sinr_cfg(jobq_sinr_cfg),
      .jobq_wr_cpl_valid(jobq_wr_cpl_valid),
      .jobq_wr_cpl_ready(jobq_wr_cpl_ready),
      .jobq_wr_cpl(jobq_wr_cpl),
      .wr_jobq_cpl_resp_valid(wr_jobq_cpl_resp_valid),
      .wr_jobq_cpl_resp(wr_jobq_cpl_resp),
      .wr_jobq_done_valid(wr_jobq_done_valid),
      .wr_jobq_done(wr_jobq_done),
      .seq_jobq_array_busy(seq_jobq_array_busy)
  );

  // Memory model: 64-byte beats, unwritten beats read as zero
  logic [511:0] mem[longint];
  bit read_error_at[longint];
  bit gen_error_at[longint];

  function automatic void mem_write(input longint addr, input longint value, input int bytes);
    for (int b = 0; b < bytes; b++) begin
      longint a;
      logic [511:0] beat;
      a = addr + b;
      beat = mem.exists(a >> 6) ? mem[a>>6] : '0;
      beat[(a&63)*8+:8] = 8'(value >> (8 * b));
      mem[a>>6] = beat;
      smo_mem_wr8(a, 8'(value >> (8 * b)));
    end
  endfunction

  function automatic logic [511:0] mem_beat(input longint addr);
    return mem.exists(addr >> 6) ? mem[addr>>6] : '0;
  endfunction

  // Stand-in behaviour knobs
  int ready_pct = 70;
  int beat_gap_pct = 30;
  int lat_min = 2;
  int lat_max = 40;
  int done_min = 5;
  int done_max = 200;
  int resp_min = 2;
  int resp_max = 60;

  // Software view
  longint desc_base;
  longint cpl_base;
  int desc_size;
  int cpl_size;
  int sw_tail;
  int sw_cpl_head;
  int exp_cpl_tail;
  job_c ring_jobs[$];
  job_c fetch_queue[$];
  job_c cpl_queue[$];
  job_c slot_job[2];
  int completed;
  bit fatal_seen;
  bit auto_cpl_head = 1;
  int next_job_id = 1;

  // Model: validation outcome and expected commands, from the specification
  function automatic bit beat_bad(input longint addr);
    return read_error_at.exists(addr >> 6);
  endfunction

  function automatic int qm_of(job_c j, int u, int v);
    return j.u_qm[u][v];
  endfunction

  // A UE of a TP job with bit 0 of its tp byte set; only release 1.1 runs TP jobs
  function automatic bit tp_ue(job_c j, int u);
    return TP && j.job_type == 2 && j.u_tp[u][0];
  endfunction

  function automatic int data_symbols(job_c j);
    return $countones(j.symbol_mask & 16'h3FFF);
  endfunction

  // Scratch bytes of one data symbol of a TP UE (H), 0 for a size outside the table
  function automatic longint tp_symbol_bytes(job_c j, int u);
    int k;
    k = tp_size_index(j.u_prb_total[u]);
    return (k < 0) ? 0 : longint'(TP_SIZE_TABLE[k][3]);
  endfunction

  function automatic smo_mod_e mod_of_qm(int q);
    return (q == 1) ? SMO_MOD_QPSK : smo_mod_e'(q / 2 - 1);
  endfunction

  function automatic void model(job_c j);
    int     step_rules [      $];
    bit     step_error;
    int     total;
    bit     tp_job;
    longint area       [MAX_UES];
    j.exp_details.delete();
    j.exp_cmds.delete();
    j.exp_tp_cmds.delete();
    j.exp_phase2 = 0;
    j.exp_mod_free.delete();
    tp_job = TP && j.job_type == 2;
    foreach (j.exp_reads[k]) j.exp_reads[k] = 0;
    j.exp_datapath = 0;
    j.report_count = 0;
    j.exp_reads[SMO_RD_DESC] = 1;
    // Descriptor
    if (beat_bad(desc_base + 64 * (j.desc_index & ((1 << desc_size) - 1)))) begin
      j.exp_status = SMO_ST_FETCH_ERROR;
      return;
    end
    if (j.n_groups == 0 || j.n_groups > 64) step_rules.push_back(1);
    if (j.n_ues == 0 || j.n_ues > 32) step_rules.push_back(2);
    if (j.ssor && j.omega == 0) step_rules.push_back(14);
    if (j.ssor && (j.sweeps == 0 || j.sweeps > 4)) step_rules.push_back(15);
    if ((j.symbol_mask & 16'h3FFF) == 0) step_rules.push_back(16);
    if (j.job_type == 3 || (j.job_type == 2 && !TP)) step_rules.push_back(17);
    // Rules 18 and 19 exist only where precoding jobs run
    if (PRECODER && j.job_type == 1) begin
      int exponent;
      exponent = (j.alpha >> 23) & 8'hFF;
      // Alpha from 1 up to below 2^64
      if ((j.alpha >> 31) != 0 || exponent < 127 || exponent > 190) step_rules.push_back(18);
      if (j.ssor) step_rules.push_back(19);
    end
    if (step_rules.size() != 0) begin
      j.exp_status  = SMO_ST_DESC_ERROR;
      j.exp_details = step_rules;
      return;
    end
    // Without the precoder a precoding job stops here. SSOR detection jobs run in both builds.
    if (!PRECODER && j.job_type == 1) begin
      j.exp_status = SMO_ST_UNSUPPORTED;
      j.exp_details.push_back(1);
      return;
    end
    // UE table: errored beats are left out. A TP job reads the scratch entry (entry n_ues) with it.
    j.exp_reads[SMO_RD_UE] = 1;
    step_error = 0;
    total = 0;
    for (int b = 0; b < (j.n_ues + tp_job + 3) / 4; b++) begin
      if (beat_bad(j.ue_base + 64 * b)) begin
        step_error = 1;
        continue;
      end
      for (int u = 4 * b; u < 4 * b + 4 && u < j.n_ues; u++) begin
        if (j.u_layers[u] == 0 || j.u_layers[u] > 8) step_rules.push_back(10);
        for (int v = 0; v < j.u_layers[u] && v < 8; v++) begin
          int q;
          q = j.u_qm[u][v];
          if (q == 1 && tp_job && !tp_ue(j, u)) step_rules.push_back(22);
          else if (q == 1 && tp_ue(j, u) && v == 0) continue;
          else if (j.job_type != 1 && q != 2 && q != 4 && q != 6 && q != 8)
            step_rules.push_back(11);
        end
        if (tp_ue(j, u)) begin
          if (j.u_layers[u] != 1) step_rules.push_back(21);
          if (tp_size_index(j.u_prb_total[u]) < 0) step_rules.push_back(23);
        end
        total += j.u_layers[u];
      end
      if (total > 64) step_rules.push_back(13);
    end
    // Rule 24 over the whole table: the areas follow each other from scratch_base
    if (tp_job && !step_error) begin
      longint area_end;
      area_end = 0;
      for (int u = 0; u < j.n_ues; u++) begin
        area[u] = area_end;
        if (!tp_ue(j, u) || tp_size_index(j.u_prb_total[u]) < 0) continue;
        area_end += 2 * data_symbols(j) * tp_symbol_bytes(j, u);
        if (area_end > (j.scratch_size & 64'hFFFF_FFFF)) step_rules.push_back(24);
      end
    end
    if (step_rules.size() != 0) begin
      j.exp_status  = SMO_ST_DESC_ERROR;
      j.exp_details = step_rules;
      return;
    end
    if (step_error) begin
      j.exp_status = SMO_ST_FETCH_ERROR;
      return;
    end
    // Group table
    j.exp_reads[SMO_RD_GROUP_VAL] = 1;
    begin
      int prev_end;
      int prb_sum  [MAX_UES];
      int run_end  [MAX_UES];
      prev_end = 0;
      foreach (prb_sum[u]) prb_sum[u] = 0;
      foreach (run_end[u]) run_end[u] = -1;
      for (int b = 0; b < (j.n_groups + 3) / 4; b++) begin
        if (beat_bad(j.group_base + 64 * b)) begin
          step_error = 1;
          continue;
        end
        for (int g = 4 * b; g < 4 * b + 4 && g < j.n_groups; g++) begin
          int layer_sum;
          if (j.g_count[g] == 0) step_rules.push_back(3);
          if (j.g_nue[g] == 0 || j.g_nue[g] > 8) step_rules.push_back(4);
          if (j.g_first[g] < prev_end) step_rules.push_back(5);
          if (j.g_first[g] + j.g_count[g] > 273) step_rules.push_back(6);
          layer_sum = 0;
          for (int e = 0; e < j.g_nue[g] && e < 8; e++) begin
            if (j.g_ue[g][e] >= j.n_ues) step_rules.push_back(7);
            else begin
              int u;
              u = j.g_ue[g][e];
              layer_sum += j.u_layers[u];
              prb_sum[u] += j.g_count[g];
              if (tp_ue(j, u)) begin
                if (run_end[u] >= 0 && j.g_first[g] != run_end[u]) step_rules.push_back(25);
                run_end[u] = j.g_first[g] + j.g_count[g];
              end
            end
            for (int o = 0; o < e; o++) if (j.g_ue[g][o] == j.g_ue[g][e]) step_rules.push_back(8);
          end
          if (layer_sum > 8) step_rules.push_back(9);
          prev_end = j.g_first[g] + j.g_count[g];
        end
      end
      if (step_rules.size() != 0) begin
        j.exp_status  = SMO_ST_DESC_ERROR;
        j.exp_details = step_rules;
        return;
      end
      if (step_error) begin
        j.exp_status = SMO_ST_FETCH_ERROR;
        return;
      end
      // Rule 12 for a detection job, rule 20 for a precoding job with more than one symbol
      if (j.job_type != 1) begin
        for (int u = 0; u < j.n_ues; u++) begin
          if (j.u_prb_total[u] != prb_sum[u]) step_rules.push_back(12);
        end
      end else if ($countones(j.symbol_mask & 16'h3FFF) > 1) begin
        if (64 * j.llr_scale < 1536 * (j.g_first[j.n_groups-1] + j.g_count[j.n_groups-1]))
          step_rules.push_back(20);
      end
      if (step_rules.size() != 0) begin
        j.exp_status  = SMO_ST_DESC_ERROR;
        j.exp_details = step_rules;
        return;
      end
    end
    // Noise table
    if (j.job_type != 1) begin
      j.exp_reads[SMO_RD_NOISE] = 1;
      if (beat_bad(j.noise_base) || beat_bad(j.noise_base + 64)) begin
        j.exp_status = SMO_ST_READ_ERROR;
        return;
      end
    end
    // Datapath
    j.exp_datapath = 1;
    j.exp_reads[SMO_RD_GROUP_GEN] = 1;
    j.report_count = (j.job_type != 1) ? total : 0;
    for (int u = 0; u < j.n_ues; u++) if (tp_ue(j, u)) j.exp_phase2 = 1;
    j.exp_status = SMO_ST_OK;
    if (j.write_error) j.exp_status = SMO_ST_WRITE_ERROR;
    begin
      int report_base[MAX_UES];
      int prbs_done  [MAX_UES];
      int rb;
      int cmd_total;
      int cmd_index;
      rb = 0;
      for (int u = 0; u < j.n_ues; u++) begin
        report_base[u] = rb;
        rb += j.u_layers[u];
        prbs_done[u] = 0;
      end
      cmd_total = 0;
      for (int g = 0; g < j.n_groups; g++) cmd_total += j.g_count[g];
      cmd_index = 0;
      for (int g = 0; g < j.n_groups; g++) begin
        for (int p = j.g_first[g]; p < j.g_first[g] + j.g_count[g]; p++) begin
          smo_prb_cmd_t c;
          int layer;
          bit [7:0] mod_free;
          c = '0;
          c.slot = 0;
          c.eoj_status = SMO_ST_OK;
          c.ssor = 1'(j.ssor && j.job_type != 1);
          c.phase2 = j.exp_phase2;
          c.precode = j.job_type == 1;
          c.job_first = cmd_index == 0;
          c.job_last = cmd_index == cmd_total - 1;
          c.prb = SMO_PRB_W'(p);
          c.port_mask = j.port_mask;
          c.symbol_mask = 14'(j.symbol_mask);
          c.chan_addr = SMO_AXI_ADDR_W'((j.chan_base & 64'hFFFF_FFFF_FFC0) + 1024 * p);
          // Layer symbols take 32 bytes a subcarrier, the IQ grid 128
          c.iq_addr = SMO_AXI_ADDR_W'((j.iq_base & 64'hFFFF_FFFF_FFC0) + ((j.job_type == 1) ? 384 : 1536) * p);
          mod_free = '0;
          c.iq_stride = j.iq_stride & 32'hFFFF_FFC0;
          layer = 0;
          for (int e = 0; e < j.g_nue[g]; e++) begin
            int u;
            int bpr;
            u   = j.g_ue[g][e];
            bpr = 0;
            for (int v = 0; v < j.u_layers[u]; v++) bpr += j.u_qm[u][v];
            // A precoding command carries no LLR runs. A TP UE's run is its scratch area,
            // with subcarrier k = 12 * (its PRBs before this one) placed as k1 + M1 k2.
            if (tp_ue(j, u)) begin
              int k;
              int row;
              k = 12 * prbs_done[u];
              row = tp_size_index(j.u_prb_total[u]);
              c.ue[e].valid = 1'b1;
              c.ue[e].run_addr = SMO_AXI_ADDR_W'((j.scratch_base & 64'hFFFF_FFFF_FFC0) + area[u]);
              c.ue[e].sym_stride = 18'(tp_symbol_bytes(j, u));
              c.ue[e].bytes_per_re = '0;
              c.ue[e].tp.tp = 1'b1;
              c.ue[e].tp.k1 = 6'(k % TP_SIZE_TABLE[row][1]);
              c.ue[e].tp.k2 = 6'(k / TP_SIZE_TABLE[row][1]);
              c.ue[e].tp.m1 = 7'(TP_SIZE_TABLE[row][1]);
              c.ue[e].tp.m2 = 7'(TP_SIZE_TABLE[row][2]);
            end else if (j.job_type != 1) begin
              c.ue[e].valid = 1'b1;
              c.ue[e].run_addr = SMO_AXI_ADDR_W'((j.u_llr[u] & 64'hFFFF_FFFF_FFC0) +
                  longint'(12 * prbs_done[u]) * bpr);
              c.ue[e].sym_stride = 18'(12 * j.u_prb_total[u] * bpr);
              c.ue[e].bytes_per_re = 7'(bpr);
            end
            for (int v = 0; v < j.u_layers[u]; v++) begin
              int q;
              q = j.u_qm[u][v];
              c.layer[layer].ue_slot = 3'(e);
              c.layer[layer].tp = tp_ue(j, u);
              // A precoding job ignores qm, so a layer whose qm is not a modulation has no expected mod.
              // pi/2-BPSK (code 1) goes on as QPSK.
              if (q == 2 || q == 4 || q == 6 || q == 8 || (q == 1 && tp_ue(j, u)))
                c.layer[layer].mod = mod_of_qm(q);
              else mod_free[layer] = 1'b1;
              c.layer[layer].report_idx = SMO_REPORT_W'(report_base[u] + v);
              layer++;
            end
          end
          c.n_layers = SMO_LAYER_CNT_W'(layer);
          j.exp_cmds.push_back(c);
          j.exp_mod_free.push_back(mod_free);
          cmd_index++;
          for (int e = 0; e < j.g_nue[g]; e++) prbs_done[j.g_ue[g][e]]++;
        end
      end
    end
    // TP commands, one per TP UE in UE order
    begin
      int rb;
      int last_tp;
      rb = 0;
      last_tp = -1;
      for (int u = 0; u < j.n_ues; u++) if (tp_ue(j, u)) last_tp = u;
      for (int u = 0; u < j.n_ues; u++) begin
        if (tp_ue(j, u)) begin
          smo_tp_cmd_t t;
          t = '0;
          t.last = u == last_tp;
          t.ue = SMO_UE_W'(u);
          t.report_idx = SMO_REPORT_W'(rb);
          t.size = SMO_TP_SIZE_IDX_W'(tp_size_index(j.u_prb_total[u]));
          t.n_symbols = SMO_SYM_W'(data_symbols(j));
          t.mod = mod_of_qm(j.u_qm[u][0]);
          t.bpsk = j.u_qm[u][0] == 1;
          t.area = SMO_AXI_ADDR_W'((j.scratch_base & 64'hFFFF_FFFF_FFC0) + area[u]);
          t.llr_base = SMO_AXI_ADDR_W'(j.u_llr[u] & 64'hFFFF_FFFF_FFC0);
          j.exp_tp_cmds.push_back(t);
        end
        rb += j.u_layers[u];
      end
    end
    // A read error on the re-read group table
    for (int b = 0; b < (j.n_groups + 3) / 4; b++) begin
      if (beat_bad(j.group_base + 64 * b) || gen_error_at.exists((j.group_base + 64 * b) >> 6))
        j.exp_status = SMO_ST_FETCH_ERROR;
    end
  endfunction

  // Writing a job into memory
  function automatic void store_job(job_c j, int ring_index);
    longint d;
    d = desc_base + 64 * ring_index;
    mem_write(d + 8'h00, j.iq_base, 8);
    mem_write(d + 8'h08, j.chan_base, 8);
    if (j.job_type == 1) begin
      mem_write(d + 8'h10, j.alpha, 4);
      mem_write(d + 8'h14, (j.out_shift & 15) | (j.noise_ignored << 4), 4);
    end else begin
      mem_write(d + 8'h10, j.noise_base, 8);
    end
    mem_write(d + 8'h18, j.group_base, 8);
    mem_write(d + 8'h20, j.ue_base, 8);
    mem_write(d + 8'h28, j.report_base, 8);
    mem_write(d + 8'h30, j.iq_stride, 4);
    mem_write(d + 8'h34, j.port_mask, 4);
    mem_write(d + 8'h38, j.symbol_mask, 2);
    mem_write(d + 8'h3A, j.n_groups, 1);
    mem_write(d + 8'h3B, j.n_ues, 1);
    mem_write(d + 8'h3C,
              (j.job_type & 3) | (j.ssor << 2) | ((j.sweeps & 7) << 4) | 8'h88 * $urandom_range(0, 1
              ), 1);
    mem_write(d + 8'h3D, j.omega, 1);
    mem_write(d + 8'h3E, j.llr_scale, 2);
    for (int g = 0; g < MAX_GROUPS; g++) begin
      longint a;
      a = j.group_base + 16 * g;
      mem_write(a, j.g_first[g], 2);
      mem_write(a + 2, j.g_count[g], 2);
      mem_write(a + 4, j.g_nue[g], 1);
      mem_write(a + 5, $urandom, 3);
      for (int e = 0; e < 8; e++) mem_write(a + 8 + e, j.g_ue[g][e], 1);
    end
    for (int u = 0; u < MAX_UES; u++) begin
      longint a;
      longint qm;
      a  = j.ue_base + 16 * u;
      qm = 0;
      for (int v = 0; v < 8; v++) qm |= longint'(j.u_qm[u][v] & 15) << (4 * v);
      mem_write(a, j.u_llr[u], 8);
      mem_write(a + 8, j.u_prb_total[u], 2);
      mem_write(a + 10, j.u_layers[u], 1);
      // Other job types treat the tp byte as reserved
      mem_write(a + 11, (j.job_type == 2) ? j.u_tp[u] : $urandom, 1);
      mem_write(a + 12, qm, 4);
    end
    if (j.job_type == 2) begin
      longint a;
      a = j.ue_base + 16 * j.n_ues;
      mem_write(a, j.scratch_base | 64'hFFFF_0000_0000_0000 * $urandom_range(0, 1), 8);
      mem_write(a + 8, j.scratch_size, 4);
      mem_write(a + 12, $urandom, 4);
    end
    for (int p = 0; p < 32; p++) mem_write(j.noise_base + 4 * p, j.noise[p], 4);
  endfunction

  // AXI4-Lite driver
  task automatic reg_write(input int addr, input int unsigned data, input int exp_resp = 0);
    fork
      begin
        repeat ($urandom_range(0, 2)) @(posedge clk);
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr  <= 12'(addr);
        do @(posedge clk); while (!s_axil_awready);
        s_axil_awvalid <= 1'b0;
      end
      begin
        repeat ($urandom_range(0, 2)) @(posedge clk);
        s_axil_wvalid <= 1'b1;
        s_axil_wdata  <= data;
        do @(posedge clk); while (!s_axil_wready);
        s_axil_wvalid <= 1'b0;
      end
    join
    s_axil_bready <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    if (s_axil_bresp != 2'(exp_resp))
      fail($sformatf("write 0x%03x: bresp %0d, expected %0d", addr, s_axil_bresp, exp_resp));
    s_axil_bready <= 1'b0;
  endtask

  task automatic reg_read(input int addr, output int unsigned data, input int exp_resp = 0);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= 12'(addr);
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    if (s_axil_rresp != 2'(exp_resp))
      fail($sformatf("read 0x%03x: rresp %0d, expected %0d", addr, s_axil_rresp, exp_resp));
    s_axil_rready <= 1'b0;
  endtask

  task automatic reg_expect(input int addr, input int unsigned value,
                            input int unsigned mask = 32'hFFFF_FFFF);
    int unsigned data;
    reg_read(addr, data);
    if ((data & mask) != (value & mask))
      fail($sformatf("register 0x%03x reads 0x%08x, expected 0x%08x", addr, data, value));
  endtask

  // PERF_ARRAY model from the specification: busy cycles since reset or the
  // last clear, as a read sees them in the cycle of its AR handshake. A write
  // takes effect at the edge after both its AW and W have been transferred,
  // and a clear drops the busy cycle it meets. Sampled mid-cycle.
  int unsigned                       array_model;
  int unsigned                       array_read_model[$];
  bit                                perf_aw_held;
  bit                                perf_w_held;
  bit                                perf_clear_due;
  logic        [SMO_AXIL_ADDR_W-1:0] perf_aw_addr;
  logic        [SMO_AXIL_DATA_W-1:0] perf_w_data;

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      array_model = 0;
      array_read_model.delete();
      perf_aw_held   = 1'b0;
      perf_w_held    = 1'b0;
      perf_clear_due = 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready && s_axil_araddr[SMO_AXIL_ADDR_W-1:2] == SMO_REG_PERF_ARRAY[SMO_AXIL_ADDR_W-1:2])
        array_read_model.push_back(array_model);

      if (perf_clear_due) array_model = 0;
      else if (seq_jobq_array_busy) array_model++;
      perf_clear_due = 1'b0;

      if (s_axil_awvalid && s_axil_awready) begin
        perf_aw_held = 1'b1;
        perf_aw_addr = s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        perf_w_held = 1'b1;
        perf_w_data = s_axil_wdata;
      end
      if (perf_aw_held && perf_w_held) begin
        perf_clear_due = perf_aw_addr[SMO_AXIL_ADDR_W-1:2] == SMO_REG_PERF_CTRL[SMO_AXIL_ADDR_W-1:2] && perf_w_data[0];
        perf_aw_held = 1'b0;
        perf_w_held = 1'b0;
      end
    end
  end

  task automatic perf_array_check();
    int unsigned data;
    reg_read(SMO_REG_PERF_ARRAY, data);
    if (array_read_model.size() == 0) fail("PERF_ARRAY read not seen by the model");
    else if (data != array_read_model[0])
      fail($sformatf("PERF_ARRAY reads %0d, expected %0d", data, array_read_model[0]));
    if (array_read_model.size() != 0) void'(array_read_model.pop_front());
  endtask

  // rd_dma stand-in: control beats in request order after a random delay
  typedef struct {
    smo_rd_ctl_beat_t beat;
    longint due;
  } beat_entry_t;
  beat_entry_t beats[$];
  longint last_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats.delete();
      last_due = 0;
      rd_jobq_ctl_beat_valid <= 1'b0;
      jobq_rd_ctl_req_ready  <= 1'b0;
    end else begin
      if (rd_jobq_ctl_beat_valid && !rd_jobq_ctl_beat_ready)
        fail("control beat presented while jobq is not ready");
      if (rd_jobq_ctl_beat_valid) void'(beats.pop_front());
      if (jobq_rd_ctl_req_valid && jobq_rd_ctl_req_ready) begin
        smo_rd_ctl_req_t r;
        job_c j;
        longint due;
        r = jobq_rd_ctl_req;
        if (r.kind == SMO_RD_DESC) begin
          if (fetch_queue.size() == 0) fail("descriptor fetched with no descriptor pending");
          else begin
            j = fetch_queue.pop_front();
            if (r.addr != SMO_AXI_ADDR_W'(desc_base + 64 * (j.desc_index & ((1 << desc_size) - 1))))
              fail($sformatf("descriptor read at 0x%012x, expected index %0d", r.addr, j.desc_index
                   ));
            if (slot_job[r.slot] != null) fail($sformatf("slot %0d taken while held", r.slot));
            slot_job[r.slot] = j;
            j.t_desc = cyc;
            if (r.beats_m1 != 0) fail("descriptor read longer than one beat");
          end
        end
        j = slot_job[r.slot];
        if (j == null) fail($sformatf("control read kind %0d for empty slot %0d", r.kind, r.slot));
        else begin
          j.reads_seen[r.kind] = 1;
          if (!j.exp_reads[r.kind])
            fail($sformatf("job %0d: unexpected control read kind %0d", j.id, r.kind));
          case (r.kind)
            SMO_RD_UE:
            if (r.addr != SMO_AXI_ADDR_W'(j.ue_base) ||
                r.beats_m1 != 5'((j.n_ues + (TP && j.job_type == 2) - 1) / 4))
              fail($sformatf("job %0d: UE read addr 0x%012x beats %0d", j.id, r.addr, r.beats_m1 + 1
                   ));
            SMO_RD_GROUP_VAL:
            if (r.addr != SMO_AXI_ADDR_W'(j.group_base) || r.beats_m1 != 5'((j.n_groups - 1) / 4))
              fail($sformatf(
                   "job %0d: group read addr 0x%012x beats %0d", j.id, r.addr, r.beats_m1 + 1));
            SMO_RD_NOISE:
            if (r.addr != SMO_AXI_ADDR_W'(j.noise_base) || r.beats_m1 != 5'd1)
              fail($sformatf(
                   "job %0d: noise read addr 0x%012x beats %0d", j.id, r.addr, r.beats_m1 + 1));
            SMO_RD_GROUP_GEN:
            if (r.beats_m1 != 0 || r.addr < SMO_AXI_ADDR_W'(j.group_base) ||
                r.addr >= SMO_AXI_ADDR_W'(j.group_base + 64 * ((j.n_groups + 3) / 4)) || r.addr[5:0] != 0)
              fail($sformatf("job %0d: group re-read at 0x%012x", j.id, r.addr));
            default: ;
          endcase
        end
        due = cyc + $urandom_range(lat_min, lat_max);
        if (due < last_due) due = last_due;
        last_due = due;
        for (int b = 0; b <= r.beats_m1; b++) begin
          beat_entry_t e;
          longint a;
          a = longint'(r.addr) + 64 * b;
          e.beat = '0;
          e.beat.slot = r.slot;
          e.beat.kind = r.kind;
          e.beat.last = b == r.beats_m1;
          e.beat.err = read_error_at.exists(a >> 6) ||
              (r.kind == SMO_RD_GROUP_GEN && gen_error_at.exists(a >> 6));
          e.beat.data = e.beat.err ? {16{$urandom}} : mem_beat(a);
          e.due = due;
          beats.push_back(e);
        end
      end
      jobq_rd_ctl_req_ready <= $urandom_range(0, 99) < ready_pct;
      if (beats.size() != 0 && $urandom_range(0, 99) >= beat_gap_pct) begin
        beat_entry_t e;
        e = beats[0];
        if (e.due <= cyc) begin
          rd_jobq_ctl_beat_valid <= 1'b1;
          rd_jobq_ctl_beat <= e.beat;
        end else begin
          rd_jobq_ctl_beat_valid <= 1'b0;
        end
      end else begin
        rd_jobq_ctl_beat_valid <= 1'b0;
      end
    end
  end

  // PRB commands, configurations and aborts
  typedef struct {
    smo_slot_t slot;
    longint due;
    smo_status_e status;
    int llr_bytes;
  } done_entry_t;
  done_entry_t dones[$];
  longint last_done_due;
  int abort_pending_slot = -1;
  longint abort_due;

  function automatic bit tp_cmds_complete(smo_slot_t slot);
    job_c j;
    j = slot_job[slot];
    return j == null || j.tp_cmds_seen >= j.exp_tp_cmds.size();
  endfunction

  function automatic void check_cmd(job_c j, smo_prb_cmd_t c);
    smo_prb_cmd_t e;
    if (j.eoj_seen) begin
      fail($sformatf("job %0d: command after its end-of-job", j.id));
      return;
    end
    if (!j.ldl_seen || !j.sinr_seen)
      fail($sformatf("job %0d: command before both configurations", j.id));
    if (c.eoj) begin
      if (c.ssor) fail($sformatf("job %0d: end-of-job command with the SSOR flag", j.id));
      if (c.precode != (PRECODER && j.job_type == 1))
        fail($sformatf("job %0d: end-of-job command with precode %0d", j.id, c.precode));
      if (c.precode) precode_eojs_checked++;
      if (c.phase2 != j.exp_phase2)
        fail($sformatf("job %0d: end-of-job command with phase2 %0d", j.id, c.phase2));
      if (c.phase2) phase2_eojs_checked++;
      j.eoj_seen   = 1;
      j.eoj_status = c.eoj_status;
      if (!j.aborted && j.exp_status != SMO_ST_FETCH_ERROR && j.cmds_seen != j.exp_cmds.size())
        fail($sformatf(
             "job %0d: end-of-job after %0d of %0d commands", j.id, j.cmds_seen, j.exp_cmds.size()
             ));
      if (j.exp_status == SMO_ST_FETCH_ERROR && c.eoj_status != SMO_ST_FETCH_ERROR)
        fail($sformatf("job %0d: end-of-job status %0d, expected FETCH_ERROR", j.id, c.eoj_status));
      if (j.exp_status != SMO_ST_FETCH_ERROR && c.eoj_status != SMO_ST_OK)
        fail($sformatf("job %0d: end-of-job status %0d, expected OK", j.id, c.eoj_status));
      return;
    end
    if (j.cmds_seen >= j.exp_cmds.size()) begin
      fail($sformatf("job %0d: more commands than PRBs", j.id));
      return;
    end
    if (j.tp_cmds_seen != 0) fail($sformatf("job %0d: PRB command after a TP command", j.id));
    j.got_cmds.push_back(c);
    for (int u = 0; u < 8; u++) if (c.ue[u].tp.tp) tp_ctx_checked++;
    if (j.aborted) begin
      j.cmds_after_abort++;
      if (j.cmds_after_abort > 2)
        fail($sformatf("job %0d: PRB commands go on after the abort", j.id));
    end
    e = j.exp_cmds[j.cmds_seen];
    e.slot = c.slot;
    for (int l = 0; l < 8; l++) if (j.exp_mod_free[j.cmds_seen][l]) e.layer[l].mod = c.layer[l].mod;
    if (c.ssor != e.ssor)
      fail($sformatf(
           "job %0d command %0d: SSOR flag %0d, expected %0d", j.id, j.cmds_seen, c.ssor, e.ssor));
    if (c.ssor) ssor_cmds_checked++;
    if (c.precode) precode_cmds_checked++;
    if (c.slot != slot_of(j)) fail($sformatf("job %0d: command slot %0d", j.id, c.slot));
    if (c !== e) begin
      fail($sformatf(
           "job %0d command %0d (PRB %0d) differs from the model", j.id, j.cmds_seen, e.prb));
      if (c.prb != e.prb) $display("  prb %0d, expected %0d", c.prb, e.prb);
      if (c.chan_addr != e.chan_addr)
        $display("  chan_addr %x, expected %x", c.chan_addr, e.chan_addr);
      if (c.iq_addr != e.iq_addr) $display("  iq_addr %x, expected %x", c.iq_addr, e.iq_addr);
      if (c.n_layers != e.n_layers)
        $display("  n_layers %0d, expected %0d", c.n_layers, e.n_layers);
      if (c.layer != e.layer) $display("  layer %x, expected %x", c.layer, e.layer);
      for (int u = 0; u < 8; u++)
      if (c.ue[u] != e.ue[u]) $display("  ue %0d: %x, expected %x", u, c.ue[u], e.ue[u]);
      if (c.phase2 != e.phase2) $display("  phase2 %0d, expected %0d", c.phase2, e.phase2);
      if (c.job_first != e.job_first || c.job_last != e.job_last)
        $display(
            "  first/last %b%b expected %b%b", c.job_first, c.job_last, e.job_first, e.job_last
        );
      if (c.port_mask != e.port_mask || c.symbol_mask != e.symbol_mask || c.iq_stride != e.iq_stride)
        $display("  masks or stride differ");
    end
    j.cmds_seen++;
    cmds_checked++;
  endfunction

  function automatic int slot_of(job_c j);
    for (int s = 0; s < 2; s++) if (slot_job[s] == j) return s;
    return -1;
  endfunction

  // LLR placement: every byte of a UE's buffer written exactly once by the commands of a job
  bit placement_check = 1;
  int placement_bytes[longint];
  job_c placement_job;

  function automatic void placement_add(job_c j, smo_prb_cmd_t c);
    int n_symbols;
    int ue_bytes  [8];
    n_symbols = 0;
    for (int l = 0; l < 14; l++) if (c.symbol_mask[l]) n_symbols++;
    ue_bytes = '{default: 0};
    for (int layer = 0; layer < c.n_layers; layer++) begin
      int e;
      int qm;
      int byte_offset;
      e  = c.layer[layer].ue_slot;
      qm = 2 * (int'(c.layer[layer].mod) + 1);
      // A TP layer writes scratch words in phase 1, not LLRs
      if (c.layer[layer].tp) continue;

      // A UE's layers follow each other in its RE, in command order
      byte_offset = ue_bytes[e];
      ue_bytes[e] += qm;
      for (int l = 0; l < n_symbols; l++) begin
        for (int k = 0; k < 12; k++) begin
          longint a;
          a = longint'(c.ue[e].run_addr) + longint'(l) * c.ue[e].sym_stride + k * c.ue[e].bytes_per_re +
              byte_offset;
          for (int b = 0; b < qm; b++) begin
            if (placement_bytes.exists(a + b))
              fail($sformatf("job %0d: LLR byte 0x%012x written twice", j.id, a + b));
            placement_bytes[a+b] = 1;
          end
        end
      end
    end
  endfunction

  function automatic void placement_finish(job_c j);
    longint expected;
    int n_symbols;
    n_symbols = 0;
    for (int l = 0; l < 14; l++) if (j.symbol_mask[l]) n_symbols++;
    expected = 0;
    for (int u = 0; u < j.n_ues; u++) begin
      longint base;
      longint size;
      int bpr;
      bpr = 0;
      for (int v = 0; v < j.u_layers[u]; v++) bpr += j.u_qm[u][v];
      base = j.u_llr[u] & 64'hFFFF_FFFF_FFC0;
      size = tp_ue(j, u) ? 0 : longint'(n_symbols) * 12 * j.u_prb_total[u] * bpr;
      expected += size;
      foreach (placement_bytes[a]) begin
        if (a >= base && a < base + size) placement_bytes[a] = 2;
      end
    end
    foreach (placement_bytes[a]) begin
      if (placement_bytes[a] != 2) begin
        fail($sformatf("job %0d: LLR byte 0x%012x outside every UE buffer", j.id, a));
        break;
      end
    end
    if (placement_bytes.num() != expected)
      fail($sformatf(
           "job %0d: %0d LLR bytes placed, expected %0d", j.id, placement_bytes.num(), expected));
    placement_bytes.delete();
  endfunction

  int cmd_ready_pct = 70;

  // Direction rule: the first command of a job comes only after every earlier job of the
  // other direction has been reported done. Same-direction neighbours (detection and TP
  // jobs count as one direction) may overlap.
  int direction_changes = 0;
  int same_type_overlaps = 0;
  int tp_detect_overlaps = 0;

  function automatic void direction_check(job_c j);
    job_c last;
    last = null;
    foreach (ring_jobs[k]) begin
      job_c e;
      e = ring_jobs[k];
      if (e == j) break;
      if (!e.ldl_seen) continue;
      last = e;
      if ((e.job_type == 1) != (j.job_type == 1) && !e.done_seen)
        fail($sformatf(
             "job %0d (type %0d): command before job %0d (type %0d) was reported done",
             j.id,
             j.job_type,
             e.id,
             e.job_type
             ));
    end
    if (last != null && (last.job_type == 1) != (j.job_type == 1)) direction_changes++;
    if (last != null && (last.job_type == 1) == (j.job_type == 1) && !last.done_seen)
      same_type_overlaps++;
    if (last != null && last.job_type != 1 && j.job_type != 1 && last.job_type != j.job_type && !last.done_seen)
      tp_detect_overlaps++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dones.delete();
      last_done_due = 0;
      abort_pending_slot = -1;
      jobq_rd_cmd_ready   <= 1'b0;
      jobq_ldl_cfg_ready  <= 1'b0;
      jobq_sinr_cfg_ready <= 1'b0;
      rd_jobq_abort_valid <= 1'b0;
      wr_jobq_done_valid  <= 1'b0;
    end else begin
      // A command valid in the same cycle as the done pulse was issued before it
      if (jobq_rd_cmd_valid) begin
        job_c j;
        j = slot_job[jobq_rd_cmd.slot];
        if (j != null && !j.direction_checked) begin
          j.direction_checked = 1;
          direction_check(j);
        end
      end
      if (wr_jobq_done_valid) begin
        job_c j;
        j = slot_job[wr_jobq_done.slot];
        if (j != null) j.done_seen = 1;
      end
      // Configurations
      if (jobq_ldl_cfg_valid && jobq_ldl_cfg_ready) begin
        job_c j;
        j = slot_job[jobq_ldl_cfg.slot];
        if (j == null || !j.exp_datapath) fail("ldl configuration for a job that has no datapath");
        else begin
          if (j.ldl_seen) fail($sformatf("job %0d: second ldl configuration", j.id));
          j.ldl_seen = 1;
          if (j.job_type != 1 && (jobq_ldl_cfg.job_type != 2'(j.job_type) ||
              jobq_ldl_cfg.llr_scale != 16'(j.llr_scale) || jobq_ldl_cfg.port_mask != j.port_mask ||
              jobq_ldl_cfg.ssor != 1'(j.ssor) || jobq_ldl_cfg.sweeps != 3'(j.sweeps) ||
              jobq_ldl_cfg.omega != 8'(j.omega) || jobq_ldl_cfg.alpha != 0 || jobq_ldl_cfg.out_shift != 0 ||
              jobq_ldl_cfg.grid_base != 0 || jobq_ldl_cfg.grid_stride != 0))
            fail($sformatf("job %0d: ldl configuration fields differ", j.id));
          // Precoding job: the fields it does not use are zero
          if (j.job_type == 1 && (jobq_ldl_cfg.job_type != 2'd1 || jobq_ldl_cfg.ssor != 1'b0 ||
              jobq_ldl_cfg.alpha != j.alpha || jobq_ldl_cfg.out_shift != 4'(j.out_shift) ||
              jobq_ldl_cfg.grid_base != SMO_AXI_ADDR_W'(j.report_base & 64'hFFFF_FFFF_FFC0) ||
              jobq_ldl_cfg.grid_stride != 16'(j.llr_scale) || jobq_ldl_cfg.port_mask != j.port_mask ||
              jobq_ldl_cfg.sweeps != 0 || jobq_ldl_cfg.omega != 0 || jobq_ldl_cfg.llr_scale != 0 ||
              jobq_ldl_cfg.noise_var != '0))
            fail($sformatf("job %0d: ldl configuration of a precoding job differs", j.id));
          if (j.job_type == 1) prec_cfgs_checked++;
          for (int p = 0; p < 32; p++) begin
            if (j.job_type != 1 && jobq_ldl_cfg.noise_var[p] != j.noise[p])
              fail($sformatf(
                   "job %0d: noise of port %0d is 0x%08x, expected 0x%08x",
                   j.id,
                   p,
                   jobq_ldl_cfg.noise_var[p],
                   j.noise[p]
                   ));
          end
        end
      end
      if (jobq_sinr_cfg_valid && jobq_sinr_cfg_ready) begin
        job_c j;
        j = slot_job[jobq_sinr_cfg.slot];
        if (j == null || !j.exp_datapath) fail("sinr configuration for a job that has no datapath");
        else begin
          int r;
          if (j.sinr_seen) fail($sformatf("job %0d: second sinr configuration", j.id));
          j.sinr_seen = 1;
          if (jobq_sinr_cfg.report_base != SMO_AXI_ADDR_W'(j.report_base & 64'hFFFF_FFFF_FFC0) ||
              jobq_sinr_cfg.report_count != 7'(j.report_count))
            fail($sformatf(
                 "job %0d: sinr base or count differ (count %0d, expected %0d)",
                 j.id,
                 jobq_sinr_cfg.report_count,
                 j.report_count
                 ));
          // The record of a TP UE carries its UE and size index, and pi/2-BPSK reads as QPSK.
          // Records past the count are QPSK, and only a job with a TP UE gets ssor and llr_scale.
          r = 0;
          for (int u = 0; u < j.n_ues && j.job_type != 1; u++) begin
            for (int v = 0; v < j.u_layers[u]; v++) begin
              bit tp;
              tp = tp_ue(j, u);
              if (jobq_sinr_cfg.report_mod[r] != mod_of_qm(j.u_qm[u][v]))
                fail($sformatf("job %0d: report %0d modulation differs", j.id, r));
              if (jobq_sinr_cfg.report_tp[r] != tp ||
                  jobq_sinr_cfg.report_ue[r] != (tp ? SMO_UE_W'(u) : '0) ||
                  jobq_sinr_cfg.report_size[r] != (tp ? SMO_TP_SIZE_IDX_W'(tp_size_index(
                      j.u_prb_total[u]
                  )) : '0))
                fail($sformatf(
                     "job %0d: report %0d has TP flag %0d, UE %0d and size %0d, expected %0d, %0d and %0d",
                     j.id,
                     r,
                     jobq_sinr_cfg.report_tp[r],
                     jobq_sinr_cfg.report_ue[r],
                     jobq_sinr_cfg.report_size[r],
                     tp,
                     tp ? u : 0,
                     tp ? tp_size_index(
                         j.u_prb_total[u]
                     ) : 0
                     ));
              if (tp) begin
                tp_records_checked++;
                if (j.u_qm[u][0] == 1) bpsk_records_checked++;
              end
              r++;
            end
          end
          for (; r < SMO_MAX_UE_LAYERS; r++) begin
            if (jobq_sinr_cfg.report_mod[r] != SMO_MOD_QPSK || jobq_sinr_cfg.report_tp[r] ||
                jobq_sinr_cfg.report_ue[r] != '0 || jobq_sinr_cfg.report_size[r] != '0)
              fail($sformatf("job %0d: unused report %0d is not QPSK with zero TP fields", j.id, r
                   ));
          end
          if (jobq_sinr_cfg.ssor != (j.exp_phase2 && j.ssor != 0) ||
              jobq_sinr_cfg.llr_scale != (j.exp_phase2 ? 16'(j.llr_scale) : 16'd0))
            fail($sformatf(
                 "job %0d: sinr ssor %0d and llr_scale %0d, expected %0d and %0d",
                 j.id,
                 jobq_sinr_cfg.ssor,
                 jobq_sinr_cfg.llr_scale,
                 j.exp_phase2 && j.ssor != 0,
                 j.exp_phase2 ? 16'(j.llr_scale) : 16'd0
                 ));
          if (j.exp_phase2 && j.ssor != 0) ssor_tp_cfgs_checked++;
          j.got_sinr = jobq_sinr_cfg;
        end
      end
      // Cycles from the ldl configuration to the sinr one, both valid for the first time
      if (jobq_ldl_cfg_valid && !ldl_valid_last) begin
        job_c j;
        j = slot_job[jobq_ldl_cfg.slot];
        if (j != null) j.ldl_valid_cyc = cyc;
      end
      if (jobq_sinr_cfg_valid && !sinr_valid_last) begin
        job_c j;
        j = slot_job[jobq_sinr_cfg.slot];
        if (j != null) j.sinr_gap = cyc - j.ldl_valid_cyc;
      end
      ldl_valid_last  = jobq_ldl_cfg_valid;
      sinr_valid_last = jobq_sinr_cfg_valid;
      // PRB commands
      if (jobq_rd_cmd_valid && jobq_rd_cmd_ready) begin
        job_c j;
        j = slot_job[jobq_rd_cmd.slot];
        if (j == null || !j.exp_datapath) fail("PRB command for a job that has no datapath");
        else begin
          check_cmd(j, jobq_rd_cmd);
          if (!jobq_rd_cmd.eoj && placement_check && j.job_type != 1) placement_add(j, jobq_rd_cmd);
          if (jobq_rd_cmd.eoj) begin
            done_entry_t d;
            smo_status_e s;
            if (placement_check && !j.aborted && j.exp_status != SMO_ST_FETCH_ERROR && j.job_type != 1)
              placement_finish(j);
            else placement_bytes.delete();
            // rd_dma upgrades a job with a data read error, wr_dma adds write errors
            s = smo_status_e'(jobq_rd_cmd.eoj_status);
            if (s == SMO_ST_OK && j.aborted) s = SMO_ST_READ_ERROR;
            if (s == SMO_ST_OK && j.write_error) s = SMO_ST_WRITE_ERROR;
            j.exp_status = (jobq_rd_cmd.eoj_status == SMO_ST_FETCH_ERROR) ? SMO_ST_FETCH_ERROR : s;
            d.slot = jobq_rd_cmd.slot;
            d.due = cyc + $urandom_range(done_min, done_max);
            if (d.due <= last_done_due) d.due = last_done_due + 1;
            last_done_due = d.due;
            d.status = s;
            d.llr_bytes = j.llr_bytes;
            dones.push_back(d);
          end else if (j.abort_after >= 0 && j.cmds_seen == j.abort_after + 1 && abort_pending_slot < 0) begin
            abort_pending_slot = jobq_rd_cmd.slot;
            abort_due = cyc + $urandom_range(0, 20);
          end
        end
      end
      jobq_rd_cmd_ready   <= $urandom_range(0, 99) < cmd_ready_pct;
      jobq_ldl_cfg_ready  <= $urandom_range(0, 99) < ready_pct;
      jobq_sinr_cfg_ready <= $urandom_range(0, 99) < ready_pct;
      // Abort pulse; commands issued after it are flagged from the cycle after
      rd_jobq_abort_valid <= 1'b0;
      if (abort_pending_slot >= 0 && cyc >= abort_due) begin
        job_c j;
        j = slot_job[abort_pending_slot];
        rd_jobq_abort_valid <= 1'b1;
        rd_jobq_abort <= smo_slot_t'(abort_pending_slot);
        if (j != null && !j.eoj_seen) j.aborted = 1;
        abort_pending_slot = -1;
      end
      // Done pulses
      wr_jobq_done_valid <= 1'b0;
      // smo_wr_dma reports a TP job done only after its phase 2, so after all of its TP commands
      if (dones.size() != 0 && dones[0].due <= cyc && tp_cmds_complete(dones[0].slot)) begin
        done_entry_t d;
        job_c j;
        d = dones.pop_front();
        wr_jobq_done_valid <= 1'b1;
        wr_jobq_done.slot <= d.slot;
        wr_jobq_done.status <= d.status;
        wr_jobq_done.llr_bytes <= d.llr_bytes;
        j = slot_job[d.slot];
        if (j != null) j.done_sent = 1;
      end
    end
  end

  // smo_idft stand-in: TP commands under random backpressure, each against the model. Like smo_idft in the
  // top, it takes a job's TP commands only after the job's end-of-job command, because phase 2 starts once the
  // last PRB is applied, and smo_rd_dma reads that PRB's IQ tiles only when the end-of-job command is in.
  int idft_ready_pct = 60;

  function automatic bit tp_cmd_due(smo_slot_t slot);
    job_c j;
    j = slot_job[slot];
    return j != null && j.eoj_seen;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idft_jobq_cmd_ready <= 1'b0;
    end else begin
      if (jobq_idft_cmd_valid && idft_jobq_cmd_ready) begin
        job_c j;
        smo_tp_cmd_t t;
        j = slot_job[jobq_idft_cmd.slot];
        t = jobq_idft_cmd;
        if (j == null || !j.exp_datapath) fail("TP command for a job that has no datapath");
        else if (j.tp_cmds_seen >= j.exp_tp_cmds.size())
          fail($sformatf("job %0d: more TP commands than TP UEs", j.id));
        else begin
          smo_tp_cmd_t e;
          e = j.exp_tp_cmds[j.tp_cmds_seen];
          e.slot = smo_slot_t'(slot_of(j));
          if (!j.aborted && j.exp_status != SMO_ST_FETCH_ERROR && j.cmds_seen != j.exp_cmds.size())
            fail($sformatf(
                 "job %0d: TP command after %0d of %0d PRB commands",
                 j.id,
                 j.cmds_seen,
                 j.exp_cmds.size()
                 ));
          if (t !== e) begin
            fail($sformatf("job %0d TP command %0d differs from the model", j.id, j.tp_cmds_seen));
            $display("  got      %p", t);
            $display("  expected %p", e);
          end
          j.tp_cmds_seen++;
          tp_cmds_checked++;
        end
      end
      idft_jobq_cmd_ready <= $urandom_range(
          0, 99
      ) < idft_ready_pct && jobq_idft_cmd_valid && tp_cmd_due(
          jobq_idft_cmd.slot
      );
    end
  end

  // wr_dma stand-in for completion entries
  typedef struct {
    longint due;
    bit err;
    job_c job;
  } resp_entry_t;
  resp_entry_t resps[$];
  longint cpl_first_valid;
  bit cpl_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resps.delete();
      cpl_waiting = 0;
      jobq_wr_cpl_ready <= 1'b0;
      wr_jobq_cpl_resp_valid <= 1'b0;
    end else begin
      if (jobq_wr_cpl_valid && !cpl_waiting) begin
        cpl_waiting = 1;
        cpl_first_valid = cyc;
      end
      if (jobq_wr_cpl_valid && jobq_wr_cpl_ready) begin
        job_c j;
        smo_cpl_t entry;
        cpl_waiting = 0;
        entry = jobq_wr_cpl.entry;
        if (fatal_seen) fail("completion entry written after the block halted");
        if (cpl_queue.size() == 0) fail("completion entry with no job expected");
        else begin
          j = cpl_queue.pop_front();
          check_completion(j, entry, jobq_wr_cpl.addr);
          begin
            resp_entry_t r;
            r.due = cyc + $urandom_range(resp_min, resp_max);
            r.err = j.cpl_error;
            r.job = j;
            resps.push_back(r);
          end
        end
      end
      jobq_wr_cpl_ready <= $urandom_range(0, 99) < ready_pct;
      wr_jobq_cpl_resp_valid <= 1'b0;
      if (resps.size() != 0 && resps[0].due <= cyc) begin
        resp_entry_t r;
        r = resps.pop_front();
        wr_jobq_cpl_resp_valid <= 1'b1;
        wr_jobq_cpl_resp <= r.err;
        if (slot_of(r.job) >= 0) slot_job[slot_of(r.job)] = null;
        if (r.err) fatal_seen = 1;
        else begin
          exp_cpl_tail = (exp_cpl_tail + 1) & ((2 << cpl_size) - 1);
          completed++;
        end
      end
    end
  end

  int entries_checked = 0;
  int entries_ok = 0;
  int cmds_checked = 0;
  int ssor_cmds_checked = 0;
  int precode_cmds_checked = 0;
  int precode_eojs_checked = 0;
  int prec_cfgs_checked = 0;
  int tp_cmds_checked = 0;
  int tp_ctx_checked = 0;
  int phase2_eojs_checked = 0;
  int tp_records_checked = 0;
  int bpsk_records_checked = 0;
  int ssor_tp_cfgs_checked = 0;
  bit ldl_valid_last = 0;
  bit sinr_valid_last = 0;

  function automatic void check_completion(job_c j, smo_cpl_t entry, smo_addr_t addr);
    bit detail_ok;
    longint exp_addr;
    int exp_index;
    int exp_reports;
    exp_addr = cpl_base + 64 * (exp_cpl_tail & ((1 << cpl_size) - 1));
    if (addr != SMO_AXI_ADDR_W'(exp_addr))
      fail($sformatf("job %0d: completion at 0x%012x, expected 0x%012x", j.id, addr, exp_addr));
    if (entry.status != smo_status_e'(j.exp_status))
      fail($sformatf("job %0d: status %0d, expected %0d", j.id, entry.status, j.exp_status));
    detail_ok = (j.exp_details.size() == 0) ? (entry.detail == 0) : 0;
    foreach (j.exp_details[k]) if (entry.detail == 8'(j.exp_details[k])) detail_ok = 1;
    if (!detail_ok)
      fail($sformatf("job %0d: detail %0d, expected one of %p", j.id, entry.detail, j.exp_details));
    exp_index = (((j.desc_index >> desc_size) & 1) << 12) | (j.desc_index & ((1 << desc_size) - 1));
    if (entry.desc_index != 16'(exp_index))
      fail($sformatf(
           "job %0d: desc_index 0x%04x, expected 0x%04x", j.id, entry.desc_index, exp_index));
    if (entry.cycles != 32'(cpl_first_valid - j.t_desc))
      fail($sformatf(
           "job %0d: cycles %0d, expected %0d", j.id, entry.cycles, cpl_first_valid - j.t_desc));
    if (entry.llr_bytes != (j.exp_datapath ? 32'(j.llr_bytes) : 32'd0))
      fail($sformatf("job %0d: llr_bytes %0d", j.id, entry.llr_bytes));
    // Only jobs that end OK, READ_ERROR in the datapath or WRITE_ERROR write reports
    exp_reports = (j.exp_datapath && j.exp_status inside {SMO_ST_OK, SMO_ST_READ_ERROR, SMO_ST_WRITE_ERROR}) ?
        j.report_count : 0;
    if (entry.report_count != 32'(exp_reports))
      fail($sformatf(
           "job %0d: report_count %0d, expected %0d", j.id, entry.report_count, exp_reports));
    if (entry.reserved != '0) fail($sformatf("job %0d: reserved bytes not zero", j.id));
    entries_checked++;
    if (entry.status == SMO_ST_OK) entries_ok++;
    if (j.exp_datapath && !j.done_sent)
      fail($sformatf("job %0d: completed before its datapath reported done", j.id));
    if (j.exp_datapath && (!j.eoj_seen || !j.ldl_seen || !j.sinr_seen))
      fail($sformatf("job %0d: completed without its configurations and end-of-job", j.id));
    if (j.exp_datapath && j.tp_cmds_seen != j.exp_tp_cmds.size())
      fail($sformatf(
           "job %0d: completed after %0d of %0d TP commands",
           j.id,
           j.tp_cmds_seen,
           j.exp_tp_cmds.size()
           ));
    if (!j.exp_datapath && (j.cmds_seen != 0 || j.eoj_seen || j.ldl_seen || j.sinr_seen))
      fail($sformatf("job %0d: a failed job reached the datapath", j.id));
    for (int k = 0; k < 8; k++) begin
      if (j.exp_reads[k] && !j.reads_seen[k] && k != SMO_RD_GROUP_GEN)
        fail($sformatf("job %0d: control read kind %0d missing", j.id, k));
    end
  endfunction

  // Software actions
  task automatic setup_rings(input int dsize, input int csize);
    desc_size = dsize;
    cpl_size  = csize;
    desc_base = 64'h0000_0500_0000_1000;
    cpl_base  = 64'h0000_0600_0000_2000;
    reg_write(SMO_REG_CTRL, 0);
    reg_write(SMO_REG_DESC_BASE_LO, 32'(desc_base));
    reg_write(SMO_REG_DESC_BASE_HI, 32'(desc_base >> 32));
    reg_write(SMO_REG_DESC_SIZE, dsize);
    reg_write(SMO_REG_CPL_BASE_LO, 32'(cpl_base));
    reg_write(SMO_REG_CPL_BASE_HI, 32'(cpl_base >> 32));
    reg_write(SMO_REG_CPL_SIZE, csize);
    reg_write(SMO_REG_IRQ_ENABLE, 32'hF);
    sw_tail = 0;
    sw_cpl_head = 0;
    exp_cpl_tail = 0;
    reg_write(SMO_REG_CTRL, 1);
  endtask

  // The validation outcome of the testbench model against the C reference model, for detection and TP
  // jobs whose descriptor and tables read without error. The C model has no read errors, and its
  // precoding path is not linked here.
  int c_model_checked = 0;

  function automatic bit tables_clean(job_c j);
    longint d;
    d = desc_base + 64 * (j.desc_index & ((1 << desc_size) - 1));
    if (beat_bad(d)) return 0;
    for (int b = 0; b < 9; b++) if (beat_bad(j.ue_base + 64 * b)) return 0;
    for (int b = 0; b < 16; b++) if (beat_bad(j.group_base + 64 * b)) return 0;
    return !beat_bad(j.noise_base) && !beat_bad(j.noise_base + 64);
  endfunction

  function automatic void c_model_check(job_c j);
    int handle;
    int status;
    int detail;
    int llr_bytes;
    int reports;
    longint d;
    if (j.job_type == 1 || !tables_clean(j)) return;
    d = desc_base + 64 * (j.desc_index & ((1 << desc_size) - 1));
    smo_model_set_release(1, RELEASE_MINOR);
    handle = smo_model_job(d, 0, PRECODER);
    smo_model_cpl(handle, status, detail, llr_bytes, reports);
    if (status == SMO_ST_DESC_ERROR || j.exp_status == SMO_ST_DESC_ERROR) begin
      bit same;
      same = status == j.exp_status;
      // Both sets of the TP rules must agree. The two models differ on whether an invalid UE index
      // listed twice also breaks rule 8, which either may report.
      foreach (j.exp_details[k])
      if (j.exp_details[k] >= 21 && smo_model_detail_ok(handle, j.exp_details[k]) == 0) same = 0;
      for (int rule = 21; rule <= 25; rule++)
      if (smo_model_detail_ok(handle, rule) != 0 && !(rule inside {j.exp_details})) same = 0;
      if (!same || !(detail inside {j.exp_details}))
        fail($sformatf(
             "job %0d: the C model gives status %0d detail %0d, the testbench model %0d %p",
             j.id,
             status,
             detail,
             j.exp_status,
             j.exp_details
             ));
    end else if (status != SMO_ST_OK || !j.exp_datapath) begin
      fail($sformatf(
           "job %0d: the C model gives status %0d, the testbench model %0d",
           j.id,
           status,
           j.exp_status
           ));
    end
    c_model_checked++;
    smo_model_retire(handle);
  endfunction

  // Put a job in the ring (no doorbell)
  function automatic void post_job(job_c j);
    j.desc_index = sw_tail;
    store_job(j, sw_tail & ((1 << desc_size) - 1));
    model(j);
    if (TP) c_model_check(j);
    sw_tail = (sw_tail + 1) & ((2 << desc_size) - 1);
    ring_jobs.push_back(j);
    fetch_queue.push_back(j);
    cpl_queue.push_back(j);
  endfunction

  task automatic doorbell();
    reg_write(SMO_REG_DESC_TAIL,
              ((sw_tail >> desc_size) << 16) | (sw_tail & ((1 << desc_size) - 1)));
  endtask

  // Wait until the ring has room for one more descriptor
  task automatic wait_ring_space();
    int unsigned value;
    int head;
    forever begin
      reg_read(SMO_REG_DESC_HEAD, value);
      head = (((value >> 16) & 1) << desc_size) | (value & 12'hFFF);
      if (((sw_tail - head) & ((2 << desc_size) - 1)) < (1 << desc_size)) break;
      doorbell();
      repeat (20) @(posedge clk);
      consume_cpl();
    end
  endtask

  // Software reads every completion entry written so far
  task automatic consume_cpl();
    int unsigned value;
    if (auto_cpl_head) begin
      int head;
      reg_read(SMO_REG_CPL_TAIL, value);
      head = ((value >> 16) & 1) << cpl_size | (value & 12'hFFF);
      if (head != sw_cpl_head) begin
        sw_cpl_head = head;
        reg_write(SMO_REG_CPL_HEAD, value);
      end
    end
  endtask

  // Software consumes completions and frees ring space
  task automatic service(input longint max_cycles, input int target);
    longint stop;
    stop = cyc + max_cycles;
    while (completed < target && !fatal_seen && cyc < stop) begin
      int unsigned value;
      repeat (20) @(posedge clk);
      consume_cpl();
    end
    if (completed < target && !fatal_seen)
      fail($sformatf("only %0d of %0d jobs completed", completed, target));
  endtask

  task automatic wait_idle(input longint max_cycles);
    int unsigned value;
    longint stop;
    stop = cyc + max_cycles;
    do begin
      repeat (10) @(posedge clk);
      reg_read(SMO_REG_STATUS, value);
    end while (!value[0] && cyc < stop);
    if (!value[0]) fail("block not idle");
  endtask

  task automatic reset_block(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Forget everything the testbench expects, as after a reset of the block and its memory side
  task automatic forget();
    ring_jobs.delete();
    fetch_queue.delete();
    cpl_queue.delete();
    slot_job[0] = null;
    slot_job[1] = null;
    completed   = 0;
    fatal_seen  = 0;
    read_error_at.delete();
    placement_bytes.delete();
  endtask

  job_c j;

  `include "tb_jobq_tests.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs";
    $display("test %s, PRECODER %0d, RELEASE_MINOR %0d", test_name, PRECODER, RELEASE_MINOR);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_test(test_name);
    repeat (20) @(posedge clk);
    $display(
        "%0d completions checked (%0d OK), %0d PRB commands checked, %0d with the SSOR flag, %0d precoding, %0d precoding end-of-job commands",
        entries_checked, entries_ok, cmds_checked, ssor_cmds_checked, precode_cmds_checked,
        precode_eojs_checked);
    $display("%0d TP commands, %0d TP UE contexts and %0d phase-2 end-of-job commands checked",
             tp_cmds_checked, tp_ctx_checked, phase2_eojs_checked);
    $display("%0d TP report records (%0d pi/2-BPSK) and %0d SSOR TP report configurations checked",
             tp_records_checked, bpsk_records_checked, ssor_tp_cfgs_checked);
    $display("%0d validation outcomes compared with the C model", c_model_checked);
    if (entries_checked == 0 && test_name != "regs") fail("no completion entry was checked");
    if (smo_chk_pkg::failures != 0)
      fail($sformatf("%0d checker assertions failed", smo_chk_pkg::failures));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
