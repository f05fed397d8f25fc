// Unit testbench of smo_rd_dma: AXI read memory, jobq stub, spec model
module tb_smo_rd_dma #(
    parameter bit PRECODER = 1'b0
);
  import smo_pkg::*;

  // Test knobs (plusargs)
  int unsigned cfg_jobs = 6;
  int unsigned cfg_max_prb = 6;
  int unsigned cfg_lat_min = 240;
  int unsigned cfg_lat_max = 720;
  int unsigned cfg_err_permille = 0;
  int unsigned cfg_err_job_pct = 40;
  int unsigned cfg_tile_ready_pct = 80;
  int unsigned cfg_ctl_ready_pct = 90;
  int unsigned cfg_cmd_valid_pct = 80;
  int unsigned cfg_ctl_valid_pct = 80;
  int unsigned cfg_arready_pct = 80;
  int unsigned cfg_rvalid_pct = 85;
  int unsigned cfg_ctl_reads = 20;
  int unsigned cfg_reset_at = 0;
  int unsigned cfg_perf = 0;
  int unsigned cfg_perf_prbs = 40;
  int unsigned cfg_max_cycles = 2000000;
  int unsigned cfg_directed = 0;
  int unsigned cfg_perf_limit = 0;
  int unsigned cfg_prec_pct = 0;
  int unsigned cfg_tp_pct = 0;
  int unsigned cfg_scr_ready_pct = 80;
  int unsigned cfg_scr_valid_pct = 70;
  int unsigned cfg_scr_err_only = 0;
  int unsigned cfg_scr_ahead = 0;
  int unsigned cfg_scr_ignore_err = 0;
  int unsigned cfg_fetch_err_pct = 20;

  localparam int unsigned IDLE_LIMIT = 20000;
  localparam int unsigned AR_AFTER_ERROR_LIMIT = 6;

  localparam int unsigned ABORT_WINDOW = 16;
  localparam logic [3:0] CTL_REGION = 4'hF;
  // Scratch areas of a job's region are at bits 35:32 = 2
  localparam logic [3:0] SCR_AREA = 4'h2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  // DUT ports
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [SMO_AXI_ID_W-1:0] m_axi_arid;
  smo_addr_t m_axi_araddr;
  logic [SMO_AXI_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [SMO_AXI_ID_W-1:0] m_axi_rid;
  smo_beat_t m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic jobq_rd_ctl_req_valid;
  logic jobq_rd_ctl_req_ready;
  smo_rd_ctl_req_t jobq_rd_ctl_req;
  logic rd_jobq_ctl_beat_valid;
  logic rd_jobq_ctl_beat_ready;
  smo_rd_ctl_beat_t rd_jobq_ctl_beat;
  logic jobq_rd_cmd_valid;
  logic jobq_rd_cmd_ready;
  smo_prb_cmd_t jobq_rd_cmd;
  logic rd_jobq_abort_valid;
  smo_slot_t rd_jobq_abort;
  logic rd_tile_data_valid;
  logic rd_tile_data_ready;
  smo_rd_data_t rd_tile_data;
  logic idft_rd_scr_req_valid;
  logic idft_rd_scr_req_ready;
  smo_scr_rd_req_t idft_rd_scr_req;
  logic rd_idft_scr_beat_valid;
  logic rd_idft_scr_beat_ready;
  smo_scr_rd_beat_t rd_idft_scr_beat;

  smo_rd_dma #(
      .PRECODER(PRECODER)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .jobq_rd_ctl_req_valid(jobq_rd_ctl_req_valid),
      .jobq_rd_ctl_req_ready(jobq_rd_ctl_req_ready),
      .jobq_rd_ctl_req(jobq_rd_ctl_req),
      .rd_jobq_ctl_beat_valid(rd_jobq_ctl_beat_valid),
      .rd_jobq_ctl_beat_ready(rd_jobq_ctl_beat_ready),
      .rd_jobq_ctl_beat(rd_jobq_ctl_beat),
      .jobq_rd_cmd_valid(jobq_rd_cmd_valid),
      .jobq_rd_cmd_ready(jobq_rd_cmd_ready),
      .jobq_rd_cmd(jobq_rd_cmd),
      .rd_jobq_abort_valid(rd_jobq_abort_valid),
      .rd_jobq_abort(rd_jobq_abort),
      .rd_tile_data_valid(rd_tile_data_valid),
      .rd_tile_data_ready(rd_tile_data_ready),
      .rd_tile_data(rd_tile_data),
      .idft_rd_scr_req_valid(idft_rd_scr_req_valid),
      .idft_rd_scr_req_ready(idft_rd_scr_req_ready),
      .idft_rd_scr_req(idft_rd_scr_req),
      .rd_idft_scr_beat_valid(rd_idft_scr_beat_valid),
      .rd_idft_scr_beat_ready(rd_idft_scr_beat_ready),
      .rd_idft_scr_beat(rd_idft_scr_beat)
  );

  task automatic fail(string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Memory contents and error map, both functions of the address
  function automatic logic [31:0] mix32(logic [63:0] x);
    logic [63:0] z;
    z = x + 64'h9E3779B97F4A7C15;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    z = z ^ (z >> 31);
    return z[31:0];
  endfunction

  function automatic smo_beat_t mem_beat(smo_addr_t addr);
    smo_beat_t beat;
    for (int k = 0; k < 16; k++) begin
      beat[k*32+:32] = mix32({12'(k), 4'h0, addr[47:6], 6'h0});
    end
    return beat;
  endfunction

  bit job_err_en[int];
  bit ctl_err_en = 1'b0;

  function automatic int job_of(smo_addr_t addr);
    if (addr[47:44] == CTL_REGION) begin
      return -1;
    end
    return int'(addr[43:36]) - 1;
  endfunction

  function automatic bit mem_err(smo_addr_t addr);
    int job;
    bit enabled;
    job = job_of(addr);
    enabled = job < 0 ? ctl_err_en : (job_err_en.exists(job) && job_err_en[job]);
    if (cfg_scr_err_only != 0 && (job < 0 || addr[35:32] != SCR_AREA)) enabled = 1'b0;
    return enabled && (mix32({16'h5A5A, addr[47:6], 6'h0}) % 1000) < cfg_err_permille;
  endfunction

  // Expected data bursts, checked when no read error or reset can cut them
  typedef struct {
    longint addr;
    int     beats;
  } exp_ar_t;

  exp_ar_t exp_ars[$];
  bit ar_check = 1'b0;

  // AXI read memory: random arready, latency per burst, out-of-order and
  // interleaved beats across IDs, random rvalid gaps, injected errors
  typedef struct {
    int     id;
    longint addr;
    int     beats;
    longint ready_at;
    int     sent;
    int     job;
  } burst_t;

  burst_t bursts[$];
  bit id_busy[SMO_AXI_READ_IDS];
  int r_burst_id = -1;
  longint ar_count = 0;
  longint ar_beats = 0;
  longint r_beats = 0;
  // Beats of one ID in consecutive cycles, which take the pointer bypass
  longint r_same_id_runs = 0;
  longint r_prev_cycle = -2;
  int r_prev_id = -1;
  int job_outstanding[int];
  longint job_err_cycle[int];
  int job_ar_after_err[int];
  // Jobs whose stub sent a scratch request after it had seen a failed scratch beat of the job
  bit scr_cut[int];

  function automatic int find_burst(int id);
    foreach (bursts[i]) begin
      if (bursts[i].id == id) return i;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arready <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t burst;
        longint page_off;
        ar_count++;
        page_off = longint'(m_axi_araddr[11:0]) + (longint'(m_axi_arlen) + 1) * 64;
        if (m_axi_araddr[5:0] != 0) fail($sformatf("unaligned araddr %h", m_axi_araddr));
        if (m_axi_arlen > 23) fail($sformatf("arlen %0d over one tile", m_axi_arlen));
        if (page_off > 4096)
          fail($sformatf("burst %h len %0d crosses 4 KiB", m_axi_araddr, m_axi_arlen));
        if (id_busy[m_axi_arid]) fail($sformatf("ID %0d reused while outstanding", m_axi_arid));
        if (job_of(
                m_axi_araddr
            ) >= 0 && m_axi_araddr[35:32] == SCR_AREA && scr_cut.exists(
                job_of(m_axi_araddr)
            )) begin
          fail($sformatf("job %0d read scratch after its scratch read error", job_of(m_axi_araddr)
               ));
        end
        if (ar_check && job_of(m_axi_araddr) >= 0) begin
          if (exp_ars.size() == 0) begin
            fail($sformatf("data burst %h len %0d with none expected", m_axi_araddr, m_axi_arlen));
          end else begin
            if (longint'(m_axi_araddr) != exp_ars[0].addr
                || int'(m_axi_arlen) + 1 != exp_ars[0].beats) begin
              fail($sformatf(
                   "data burst %h of %0d beats, expected %h of %0d",
                   m_axi_araddr,
                   int'(m_axi_arlen) + 1,
                   exp_ars[0].addr,
                   exp_ars[0].beats
                   ));
            end
            void'(exp_ars.pop_front());
          end
        end
        if (m_axi_arsize != 3'd6 || m_axi_arburst != 2'b01 || m_axi_arcache != 4'b0011
            || m_axi_arprot != 0 || m_axi_arlock != 0 || m_axi_arqos != 0) begin
          fail("AR attributes");
        end
        burst.id = m_axi_arid;
        burst.addr = longint'(m_axi_araddr);
        burst.beats = m_axi_arlen + 1;
        burst.ready_at = cycle + longint'($urandom_range(cfg_lat_max, cfg_lat_min));
        burst.sent = 0;
        burst.job = job_of(m_axi_araddr);
        bursts.push_back(burst);
        id_busy[m_axi_arid] = 1'b1;
        ar_beats += burst.beats;
        if (burst.job >= 0) begin
          job_outstanding[burst.job] = job_outstanding.exists(burst.job) ?
              job_outstanding[burst.job] + 1 : 1;
          if (job_err_cycle.exists(burst.job)) begin
            job_ar_after_err[burst.job] = job_ar_after_err.exists(burst.job) ?
                job_ar_after_err[burst.job] + 1 : 1;

          end
        end
      end
      m_axi_arready <= chance(cfg_arready_pct);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rvalid <= 1'b0;
      r_burst_id = -1;
    end else begin
      if (m_axi_rvalid && m_axi_rready) begin
        int idx;
        idx = find_burst(r_burst_id);
        r_beats++;
        if (r_prev_cycle == cycle - 1 && r_prev_id == r_burst_id) r_same_id_runs++;
        r_prev_cycle = cycle;
        r_prev_id = r_burst_id;
        if (m_axi_rresp != 0 && bursts[idx].job >= 0 && !job_err_cycle.exists(
                bursts[idx].job
            )) begin
          job_err_cycle[bursts[idx].job] = cycle;
        end
        bursts[idx].sent++;
        if (bursts[idx].sent == bursts[idx].beats) begin
          id_busy[bursts[idx].id] = 1'b0;
          if (bursts[idx].job >= 0) job_outstanding[bursts[idx].job]--;
          bursts.delete(idx);
        end
        m_axi_rvalid <= 1'b0;
        r_burst_id = -1;
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        int ready_list[$];
        ready_list.delete();
        foreach (bursts[i]) begin
          if (bursts[i].ready_at <= cycle) ready_list.push_back(i);
        end
        if (ready_list.size() > 0 && chance(cfg_rvalid_pct)) begin
          int idx;
          smo_addr_t addr;
          idx = ready_list[$urandom_range(ready_list.size()-1)];
          addr = smo_addr_t'(bursts[idx].addr + longint'(bursts[idx].sent) * 64);
          r_burst_id = bursts[idx].id;
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= SMO_AXI_ID_W'(bursts[idx].id);
          m_axi_rdata <= mem_beat(addr);
          m_axi_rresp <= mem_err(addr) ? ($urandom_range(1) ? 2'b10 : 2'b11) : 2'b00;
          m_axi_rlast <= bursts[idx].sent == bursts[idx].beats - 1;
        end
      end
    end
  end

  // No read of a job may be raised once a bad beat of the job has been taken. A read whose AR was
  // already raised then cannot be taken back, so each AR is judged by the cycle it first went up.
  longint mon_cycle = 0;
  longint ar_raised_cycle = 0;
  bit ar_raised = 1'b0;
  int mon_id_job[SMO_AXI_READ_IDS];
  longint mon_err_cycle[int];
  int ars_raised_late = 0;

  always @(posedge clk) begin
    mon_cycle++;
    if (!rst_n) begin
      ar_raised = 1'b0;
      mon_err_cycle.delete();
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rresp[1] && mon_id_job[m_axi_rid] >= 0
          && !mon_err_cycle.exists(
              mon_id_job[m_axi_rid]
          )) begin
        mon_err_cycle[mon_id_job[m_axi_rid]] = mon_cycle;
      end
      if (m_axi_arvalid && !ar_raised) begin
        ar_raised = 1'b1;
        ar_raised_cycle = mon_cycle;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        int job;
        job = job_of(m_axi_araddr);
        mon_id_job[m_axi_arid] = job;
        if (job >= 0 && mon_err_cycle.exists(job) && ar_raised_cycle > mon_err_cycle[job]) begin
          ars_raised_late++;
          fail($sformatf(
               "job %0d raised a read of %h in cycle %0d, after its bad beat in cycle %0d",
               job,
               m_axi_araddr,
               ar_raised_cycle,
               mon_err_cycle[job]
               ));
        end
        ar_raised = 1'b0;
      end
    end
  end

  // Expected streams, written from the read rules of the specification
  typedef struct {
    smo_rd_kind_e kind;
    int           cmd_id;
    longint       addr;
    int           beats;
    int           symbol;
    int           data_symbol;
    int           job;
  } exp_tile_t;

  typedef struct {smo_rd_ctl_req_t req;} exp_ctl_t;

  // Scratch requests of a TP job, and the beats expected from them in order
  typedef struct {
    longint addr;
    int     beats;
    int     job;
  } exp_scr_t;

  smo_scr_rd_req_t scr_plan[int][$];
  exp_scr_t exp_scrs[$];
  int scr_beat_idx = 0;
  int scr_inflight = 0;

  smo_prb_cmd_t cmd_log[int];
  int cmd_job[int];
  exp_tile_t exp_tiles[$];
  exp_ctl_t exp_ctls[$];
  int last_prb_cmd = -1;
  int cmd_count = 0;

  // Bursts of one tile: at most 24 beats, cut at every 4 KiB boundary. The
  // data bursts go out in release order, so without read errors or a reset
  // the data ARs must match this list exactly.
  function automatic void push_bursts(longint addr, int beats);
    while (beats > 0) begin
      int page_left;
      int len;
      exp_ar_t burst;
      page_left = 64 - int'((addr >> 6) & 63);
      len = beats < 24 ? beats : 24;
      if (len > page_left) len = page_left;
      burst.addr  = addr;
      burst.beats = len;
      exp_ars.push_back(burst);
      addr = (addr + longint'(len) * 64) & 64'hFFFF_FFFF_FFFF;
      beats -= len;
    end
  endfunction

  // 384 bytes of layer symbols for a precoding PRB in the precoder build,
  // otherwise 1,536 bytes of IQ samples
  function automatic int iq_tile_beats(smo_prb_cmd_t cmd);
    return PRECODER && cmd.precode ? 6 : 24;
  endfunction

  function automatic void push_iq_tiles(int cmd_id);
    smo_prb_cmd_t cmd;
    int data_symbol;
    cmd = cmd_log[cmd_id];
    data_symbol = 0;
    for (int symbol = 0; symbol < SMO_SYMBOLS; symbol++) begin
      if (cmd.symbol_mask[symbol]) begin
        exp_tile_t tile;
        tile.kind = SMO_RD_IQ;
        tile.cmd_id = cmd_id;
        tile.addr = longint'({cmd.iq_addr[47:6], 6'h0})
            + longint'(symbol) * longint'({cmd.iq_stride[31:6], 6'h0});
        tile.addr = tile.addr & 64'hFFFF_FFFF_FFFF;
        tile.beats = iq_tile_beats(cmd);
        tile.symbol = symbol;
        tile.data_symbol = data_symbol;
        tile.job = cmd_job[cmd_id];
        exp_tiles.push_back(tile);
        push_bursts(tile.addr, tile.beats);
        data_symbol++;
      end
    end
  endfunction

  function automatic void model_take_cmd(smo_prb_cmd_t cmd, int job);
    exp_tile_t tile;
    int cmd_id;
    cmd_id = cmd_count++;
    cmd_log[cmd_id] = cmd;
    cmd_job[cmd_id] = job;
    if (!cmd.eoj) begin
      tile.kind = SMO_RD_CHAN;
      tile.cmd_id = cmd_id;
      tile.addr = longint'({cmd.chan_addr[47:6], 6'h0});
      tile.beats = 2 * int'(cmd.n_layers);
      tile.symbol = 0;
      tile.data_symbol = 0;
      tile.job = job;
      exp_tiles.push_back(tile);
      push_bursts(tile.addr, tile.beats);
      if (last_prb_cmd >= 0) push_iq_tiles(last_prb_cmd);
      last_prb_cmd = cmd_id;
    end else begin
      if (last_prb_cmd >= 0) push_iq_tiles(last_prb_cmd);
      last_prb_cmd = -1;
      // Phase 2 reads come after the last IQ tile and before the end-of-job. An end-of-job that
      // already carries an error cancels them.
      if (cmd.phase2 && cmd.eoj_status == SMO_ST_OK && scr_plan.exists(job)) begin
        for (int r = 0; r < scr_plan[job].size(); r++) begin
          if (!scr_plan[job][r].empty) begin
            exp_scr_t entry;
            entry.addr  = longint'({scr_plan[job][r].addr[47:6], 6'h0});
            entry.beats = int'(scr_plan[job][r].beats_m1) + 1;
            entry.job   = job;
            exp_scrs.push_back(entry);
            push_bursts(entry.addr, entry.beats);
          end
        end
      end
      tile.kind = SMO_RD_EOJ;
      tile.cmd_id = cmd_id;
      tile.addr = 0;
      tile.beats = 0;
      tile.symbol = 0;
      tile.data_symbol = 0;
      tile.job = job;
      exp_tiles.push_back(tile);
    end
  endfunction

  // jobq stub: jobs and their commands
  typedef struct {
    int           job;
    smo_slot_t    slot;
    bit           precode;
    bit           tp;
    int           n_prb;
    smo_prb_cmd_t cmds[$];
  } job_t;

  job_t jobs[$];
  int job_base = 0;
  int send_job = 0;
  int send_cmd = 0;
  bit skip_rest = 1'b0;
  int open_job[SMO_SLOTS];
  // Time of the edge at which each job's end-of-job command was taken
  time job_eoj_taken[int];
  int job_aborts[int];
  longint job_abort_cycle[int];
  longint cmd_taken = 0;

  // Scratch reads of one TP job: up to six whole-beat requests, some across a 4 KiB boundary and
  // up to 64 beats long, then the last one, which may be empty
  function automatic void make_scr_plan(int job);
    logic [47:0] area;
    int count;
    scr_plan[job] = {};
    area = (48'(job + 1) << 36) + (48'(SCR_AREA) << 32);
    count = $urandom_range(6);
    for (int r = 0; r <= count; r++) begin
      smo_scr_rd_req_t req;
      req = '0;
      req.slot = smo_slot_t'(job % 2);
      req.last = r == count;
      req.empty = r == count && chance(40);
      if (chance(30)) begin
        req.addr = area + 48'($urandom_range(255)) * 4096 - 48'($urandom_range(63, 1)) * 64;
      end else begin
        req.addr = area + 48'($urandom_range(32'hFFFFF)) * 64;
      end
      req.addr = req.addr | 48'($urandom_range(63) * (r % 2));
      req.beats_m1 = chance(30) ? 6'd63 : 6'($urandom_range(63));
      scr_plan[job].push_back(req);
    end
  endfunction

  function automatic void make_jobs(int count, bit perf);
    for (int j = 0; j < count; j++) begin
      job_t job;
      logic [47:0] region;
      logic [47:0] chan_base;
      logic [47:0] iq_base;
      logic [31:0] stride;
      int prb;
      smo_prb_cmd_t eoj;
      job.job = job_base + j;
      job.slot = smo_slot_t'(j % 2);
      job.precode = cfg_prec_pct != 0 && chance(cfg_prec_pct);
      job.tp = cfg_tp_pct != 0 && chance(cfg_tp_pct);
      if (job.tp) make_scr_plan(job.job);
      job.n_prb = perf ?
          int'(cfg_perf_prbs) : ($urandom_range(9) == 0 ? 0 : $urandom_range(cfg_max_prb, 1));
      region = 48'(job.job + 1) << 36;
      chan_base = region + 48'($urandom_range(32'hFFFF)) * 64;
      iq_base = region + 48'h1_0000_0000 + 48'($urandom_range(32'hFFFF)) * 64;
      stride = 32'(273 * 1536) + 32'($urandom_range(63) * 64) + 32'($urandom_range(63));
      job_err_en[job.job] = !perf && chance(cfg_err_job_pct);
      prb = $urandom_range(200);
      for (int p = 0; p < job.n_prb; p++) begin
        smo_prb_cmd_t cmd;
        for (int w = 0; w < ($bits(smo_prb_cmd_t) + 31) / 32; w++) begin
          cmd[w*32+:32] = $urandom;
        end
        cmd.eoj = 1'b0;
        cmd.eoj_status = SMO_ST_OK;
        cmd.slot = job.slot;
        cmd.job_first = p == 0;
        cmd.job_last = p == job.n_prb - 1;
        cmd.prb = SMO_PRB_W'(prb % 273);
        cmd.n_layers = perf ? 4'd8 : 4'($urandom_range(8, 1));
        cmd.symbol_mask = perf ? 14'b11_1111_1101_1011 : 14'($urandom_range(14'h3FFF, 1));
        if (cfg_prec_pct != 0) begin
          cmd.precode = job.precode;
          if (perf && job.precode) cmd.symbol_mask = 14'h3FFF;
        end
        cmd.chan_addr = chan_base + 48'(prb % 273) * 1024 + (perf ? 0 : 48'($urandom_range(63)));
        cmd.iq_addr   = iq_base + 48'(prb % 273) * 1536;
        cmd.iq_stride = stride;
        job.cmds.push_back(cmd);
        prb += 1 + ($urandom_range(3) == 0 ? $urandom_range(4) : 0);
      end
      eoj = '0;
      for (int w = 0; w < ($bits(smo_prb_cmd_t) + 31) / 32; w++) begin
        eoj[w*32+:32] = $urandom;
      end
      eoj.eoj = 1'b1;
      eoj.slot = job.slot;
      eoj.phase2 = job.tp;
      eoj.eoj_status = chance(cfg_fetch_err_pct) ? SMO_ST_FETCH_ERROR : SMO_ST_OK;
      job.cmds.push_back(eoj);
      jobs.push_back(job);
    end
    job_base += count;
  endfunction

  // Directed corner jobs: page-crossing channel and IQ tiles, one layer and
  // eight layers, the last symbol only, every symbol, and a job with no PRB
  function automatic void make_directed_jobs();
    make_jobs(4, 1'b0);
    for (int j = 0; j < 4; j++) begin
      job_err_en[jobs[j].job] = 1'b0;
    end
    jobs[0].cmds.delete();
    for (int p = 0; p < 3; p++) begin
      smo_prb_cmd_t cmd;
      cmd = '0;
      cmd.slot = jobs[0].slot;
      cmd.prb = SMO_PRB_W'(p);
      cmd.port_mask = '1;
      cmd.n_layers = p == 1 ? 4'd1 : 4'd8;
      cmd.symbol_mask = p == 0 ? 14'h2000 : (p == 1 ? 14'h3FFF : 14'h0001);
      cmd.chan_addr = (48'(jobs[0].job + 1) << 36) + 48'h3000 - 48'(p * 64 + 64) + 48'(p) * 1024;
      cmd.iq_addr = (48'(jobs[0].job + 1) << 36) + 48'h10_0000 - 48'(64 * (p + 3));
      cmd.iq_stride = 32'h2000 + 32'h3F;
      jobs[0].cmds.push_back(cmd);
    end
    begin
      smo_prb_cmd_t eoj;
      eoj = '0;
      eoj.eoj = 1'b1;
      eoj.slot = jobs[0].slot;
      eoj.phase2 = jobs[0].tp;
      jobs[0].cmds.push_back(eoj);
    end
    while (jobs[1].cmds.size() > 1) void'(jobs[1].cmds.pop_front());
    if (cfg_prec_pct != 0) make_directed_precoding_job(2);
  endfunction

  // Layer-symbol tiles at every offset from a 4 KiB boundary: the stride
  // moves each symbol one beat on, so PRB 0 splits 3+3, 2+4, 1+5, then not at
  // all. PRB 1 (one symbol) splits 5+1, and PRB 2 (last symbol only) 1+5.
  function automatic void make_directed_precoding_job(int index);
    job_t job;
    logic [47:0] region;
    smo_prb_cmd_t eoj;
    job = jobs[index];
    region = 48'(job.job + 1) << 36;
    job_err_en[job.job] = 1'b0;
    job.precode = 1'b1;
    job.cmds.delete();
    for (int p = 0; p < 4; p++) begin
      smo_prb_cmd_t cmd;
      cmd = '0;
      cmd.slot = job.slot;
      cmd.precode = 1'b1;
      cmd.prb = SMO_PRB_W'(10 + p);
      cmd.port_mask = '1;
      cmd.n_layers = p == 1 ? 4'd1 : 4'd8;
      cmd.chan_addr = region + 48'(p) * 1024 + 48'h15;
      case (p)
        0: begin
          cmd.symbol_mask = 14'h3FFF;
          cmd.iq_addr = region + 48'h20_0000 - 48'(3 * 64);
          cmd.iq_stride = 32'h1000 + 32'h40 + 32'h3F;
        end
        1: begin
          cmd.symbol_mask = 14'h0001;
          cmd.iq_addr = region + 48'h30_0000 - 48'(5 * 64) + 48'h2A;
          cmd.iq_stride = 32'h1000;
        end
        2: begin
          cmd.symbol_mask = 14'h2000;
          cmd.iq_addr = region + 48'h40_0000 - 48'(64) + 48'h2A;
          cmd.iq_stride = 32'h1000 + 32'h3F;
        end
        default: begin
          cmd.symbol_mask = 14'h1555;
          cmd.iq_addr = region + 48'h50_0000 + 48'h180 + 48'h15;
          cmd.iq_stride = 32'(384);
        end
      endcase
      job.cmds.push_back(cmd);
    end
    eoj = '0;
    eoj.eoj = 1'b1;
    eoj.slot = job.slot;
    eoj.phase2 = job.tp;
    eoj.precode = 1'b1;
    job.cmds.push_back(eoj);
    jobs[index] = job;
  endfunction

  // Command driver, with the abort shortcut jobq may take
  bit preload_cmd = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      jobq_rd_cmd_valid <= preload_cmd;
      if (preload_cmd) jobq_rd_cmd <= jobs[0].cmds[0];
    end else begin
      if (jobq_rd_cmd_valid && jobq_rd_cmd_ready) begin
        int job;
        job = jobs[send_job].job;
        cmd_taken++;
        model_take_cmd(jobq_rd_cmd, job);
        if (jobq_rd_cmd.eoj) begin
          job_eoj_taken[job] = $time;
          if (job_err_cycle.exists(
                  job
              ) && cycle - job_err_cycle[job] > ABORT_WINDOW && !job_aborts.exists(
                  job
              )) begin
            fail($sformatf("job %0d had a read error at %0d but no abort", job, job_err_cycle[job]
                 ));
          end
          send_job++;
          send_cmd  = 0;
          skip_rest = 1'b0;
        end else begin
          open_job[jobq_rd_cmd.slot] = job;
          send_cmd++;
          if (skip_rest) send_cmd = jobs[send_job-0].cmds.size() - 1;
        end
      end
      if (!jobq_rd_cmd_valid || jobq_rd_cmd_ready) begin
        jobq_rd_cmd_valid <= 1'b0;
        if (send_job < jobs.size() && chance(cfg_cmd_valid_pct)) begin
          jobq_rd_cmd_valid <= 1'b1;
          jobq_rd_cmd <= jobs[send_job].cmds[send_cmd];
        end
      end
    end
  end

  // Abort monitor
  always @(posedge clk) begin
    if (rst_n && rd_jobq_abort_valid) begin
      int job;
      job = open_job[rd_jobq_abort];
      if (!job_err_cycle.exists(job))
        fail($sformatf("abort for job %0d without a read error", job));
      // An abort in the cycle the end-of-job is taken is still in time, whichever block runs first
      if (job_eoj_taken.exists(job) && job_eoj_taken[job] < $time)
        fail($sformatf("abort for job %0d after its end-of-job", job));
      if (job_aborts.exists(job)) fail($sformatf("second abort for job %0d", job));
      job_aborts[job] = 1;
      job_abort_cycle[job] = cycle;
      if (send_job < jobs.size() && jobs[send_job].job == job) skip_rest = 1'b1;
    end
  end

  // Control read driver
  int ctl_left = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      jobq_rd_ctl_req_valid <= 1'b0;
    end else begin
      if (jobq_rd_ctl_req_valid && jobq_rd_ctl_req_ready) begin
        exp_ctl_t entry;
        entry.req = jobq_rd_ctl_req;
        exp_ctls.push_back(entry);
        ctl_left--;
      end
      if (!jobq_rd_ctl_req_valid || jobq_rd_ctl_req_ready) begin
        jobq_rd_ctl_req_valid <= 1'b0;
        if (ctl_left > 0 && chance(cfg_ctl_valid_pct) && chance(10)) begin
          smo_rd_ctl_req_t req;
          logic [47:0] addr;
          if (chance(50)) begin
            addr = {CTL_REGION, 32'($urandom), 12'h0} + 48'(4096 - 64 * $urandom_range(8, 1));
          end else begin
            addr = {CTL_REGION, 32'($urandom), 6'($urandom), 6'h0};
          end
          req.slot = smo_slot_t'($urandom_range(1));
          req.kind = smo_rd_kind_e'($urandom_range(4));
          req.addr = addr | 48'($urandom_range(63));
          req.beats_m1 = 5'($urandom_range(31));
          jobq_rd_ctl_req_valid <= 1'b1;
          jobq_rd_ctl_req <= req;
        end
      end
    end
  end

  // Control beat checker
  int ctl_beat_idx = 0;
  int ctl_done = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_jobq_ctl_beat_ready <= 1'b0;
    end else begin
      if (rd_jobq_ctl_beat_valid && rd_jobq_ctl_beat_ready) begin
        if (exp_ctls.size() == 0) begin
          fail("control beat with no control read outstanding");
        end else begin
          smo_rd_ctl_req_t req;
          smo_addr_t addr;
          req  = exp_ctls[0].req;
          addr = {req.addr[47:6], 6'h0} + smo_addr_t'(ctl_beat_idx * 64);
          if (rd_jobq_ctl_beat.data !== mem_beat(addr))
            fail($sformatf("control beat data at %h", addr));
          if (rd_jobq_ctl_beat.err !== mem_err(addr))
            fail($sformatf("control beat err at %h", addr));
          if (rd_jobq_ctl_beat.slot !== req.slot || rd_jobq_ctl_beat.kind !== req.kind)
            fail("control beat tags");
          if (rd_jobq_ctl_beat.last !== (ctl_beat_idx == int'(req.beats_m1)))
            fail("control beat last");
          ctl_beat_idx++;
          if (ctl_beat_idx > int'(req.beats_m1)) begin
            ctl_beat_idx = 0;
            ctl_done++;
            void'(exp_ctls.pop_front());
          end
        end
      end
      rd_jobq_ctl_beat_ready <= chance(cfg_ctl_ready_pct);
    end
  end

  // Data stream checker: every beat in request order, each exactly once
  int tile_beat_idx = 0;
  bit job_err_seen[int];
  longint tile_beats = 0;
  longint first_beat_cycle = -1;
  longint last_beat_cycle = 0;
  longint last_progress = 0;
  int eoj_seen = 0;
  bit eoj_out[int];
  longint lsym_beats = 0;
  longint lsym_bad_beats = 0;
  int jobs_cut = 0;
  longint unread_beats = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_tile_data_ready <= 1'b0;
    end else begin
      if (rd_tile_data_valid && rd_tile_data_ready) begin
        last_progress = cycle;
        if (exp_tiles.size() == 0) begin
          fail("data item with nothing expected");
        end else if (rd_tile_data.kind == SMO_RD_EOJ) begin
          int job;
          smo_prb_cmd_t cmd;
          job = exp_tiles[0].job;
          eoj_seen++;
          eoj_out[job] = 1'b1;
          if (tile_beat_idx != 0) fail("end-of-job inside a tile");
          if (exp_tiles[0].kind != SMO_RD_EOJ) begin
            if (!job_err_seen.exists(job)) begin
              fail($sformatf("early end-of-job of job %0d without a read error", job));
            end
            jobs_cut++;
            while (exp_tiles.size() > 0 && exp_tiles[0].kind != SMO_RD_EOJ) begin
              void'(exp_tiles.pop_front());
            end
          end
          // Every scratch beat of the job comes before its end-of-job, all of them unless it failed
          if (exp_scrs.size() > 0 && exp_scrs[0].job == job) begin
            if (!job_err_seen.exists(job)) begin
              fail($sformatf("end-of-job of job %0d before its scratch beats", job));
            end
            if (scr_beat_idx != 0) fail("end-of-job inside a scratch read");
            while (exp_scrs.size() > 0 && exp_scrs[0].job == job) void'(exp_scrs.pop_front());
            scr_inflight = 0;
          end
          cmd = cmd_log[exp_tiles[0].cmd_id];
          if (job_err_seen.exists(job) && cmd.eoj_status == SMO_ST_OK) begin
            cmd.eoj_status = SMO_ST_READ_ERROR;
          end
          if (rd_tile_data.cmd !== cmd) begin
            fail($sformatf(
                 "end-of-job command of job %0d status %0d expected %0d",
                 job,
                 rd_tile_data.cmd.eoj_status,
                 cmd.eoj_status
                 ));
          end
          if (job_outstanding.exists(job) && job_outstanding[job] != 0) begin
            fail(
                $sformatf(
                "end-of-job of job %0d with %0d bursts still outstanding", job, job_outstanding[job]
                ));
          end
          if (job_ar_after_err.exists(job) && job_ar_after_err[job] > AR_AFTER_ERROR_LIMIT) begin
            fail($sformatf(
                 "job %0d issued %0d bursts after its read error", job, job_ar_after_err[job]));
          end
          void'(exp_tiles.pop_front());
        end else begin
          exp_tile_t tile;
          smo_addr_t addr;
          tile = exp_tiles[0];
          addr = smo_addr_t'(tile.addr + longint'(tile_beat_idx) * 64);
          if (first_beat_cycle < 0) first_beat_cycle = cycle;
          last_beat_cycle = cycle;
          tile_beats++;
          if (rd_tile_data.kind != tile.kind) begin
            fail($sformatf(
                 "kind %0d expected %0d (tile at %h)", rd_tile_data.kind, tile.kind, tile.addr));
          end
          // A read dropped after the job's bad beat comes out as a bad beat with any data
          if (rd_tile_data.err === 1'b1 && job_err_seen.exists(tile.job)) begin
            if (!mem_err(addr)) unread_beats++;
          end else begin
            if (rd_tile_data.data !== mem_beat(addr)) fail($sformatf("data beat at %h", addr));
            if (rd_tile_data.err !== mem_err(addr)) fail($sformatf("err flag at %h", addr));
          end
          if (rd_tile_data.first !== (tile_beat_idx == 0)) fail("first flag");
          if (rd_tile_data.last !== (tile_beat_idx == tile.beats - 1)) fail("last flag");
          if (rd_tile_data.cmd !== cmd_log[tile.cmd_id]) fail("command on data beat");
          if (tile.kind == SMO_RD_IQ && (rd_tile_data.symbol != 4'(tile.symbol)
              || rd_tile_data.data_symbol != 4'(tile.data_symbol))) begin
            fail("symbol tags");
          end
          if (rd_tile_data.err) job_err_seen[tile.job] = 1'b1;
          if (tile.kind == SMO_RD_IQ && tile.beats == 6) begin
            lsym_beats++;
            if (rd_tile_data.err) lsym_bad_beats++;
          end
          tile_beat_idx++;
          if (tile_beat_idx == tile.beats) begin
            tile_beat_idx = 0;
            void'(exp_tiles.pop_front());
          end
        end
      end
      rd_tile_data_ready <= chance(cfg_tile_ready_pct);
    end
  end

  // smo_idft stub: the scratch requests of each TP job in job order. After a bad scratch beat of
  // its job it sends only an empty last request, as smo_idft does, unless SCR_IGNORE_ERR is set.
  // A job whose end-of-job command carries FETCH_ERROR gets its go from smo_seq only at its first
  // bad data beat or at its end-of-job marker, and then sends only the empty last request.
  int scr_job_idx = 0;
  int scr_req_idx = 0;
  bit scr_bad[int];
  int scr_sent_empty_after_err = 0;
  int scr_fetch_error_closes = 0;

  function automatic bit scr_job_cancelled();
    return jobs[scr_job_idx].cmds[jobs[scr_job_idx].cmds.size()-1].eoj_status != SMO_ST_OK;
  endfunction

  function automatic bit scr_may_send();
    if (scr_job_cancelled()) begin
      return eoj_out.exists(jobs[scr_job_idx].job) || job_err_seen.exists(jobs[scr_job_idx].job);
    end
    return cfg_scr_ahead == 0 || scr_inflight < int'(cfg_scr_ahead) || job_err_seen.exists(
        jobs[scr_job_idx].job
    );
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      idft_rd_scr_req_valid <= 1'b0;
    end else begin
      if (idft_rd_scr_req_valid && idft_rd_scr_req_ready) begin
        if (!idft_rd_scr_req.empty) scr_inflight++;
        // With one request at a time, every earlier request has returned in full by now
        if (!idft_rd_scr_req.empty && cfg_scr_ahead == 1 && scr_bad.exists(
                jobs[scr_job_idx].job
            )) begin
          scr_cut[jobs[scr_job_idx].job] = 1'b1;
        end
        if (idft_rd_scr_req.last) begin
          scr_job_idx++;
          scr_req_idx = 0;
        end else begin
          scr_req_idx++;
        end
      end
      if (!idft_rd_scr_req_valid || idft_rd_scr_req_ready) begin
        idft_rd_scr_req_valid <= 1'b0;
        while (scr_job_idx < jobs.size() && !jobs[scr_job_idx].tp) scr_job_idx++;
        // A job that has failed anywhere is cancelled, and its dropped reads return nothing
        if (scr_job_idx < jobs.size() && chance(cfg_scr_valid_pct) && scr_may_send()) begin
          int job;
          smo_scr_rd_req_t req;
          job = jobs[scr_job_idx].job;
          req = scr_plan[job][scr_req_idx];
          if (scr_job_cancelled()) begin
            req.last  = 1'b1;
            req.empty = 1'b1;
            scr_fetch_error_closes++;
          end else if ((scr_bad.exists(
                  job
              ) || job_err_seen.exists(
                  job
              )) && cfg_scr_ignore_err == 0) begin
            req.last  = 1'b1;
            req.empty = 1'b1;
            scr_sent_empty_after_err++;
          end
          idft_rd_scr_req_valid <= 1'b1;
          idft_rd_scr_req <= req;
        end
      end
    end
  end

  // Scratch beats: the expected ones in request order, or a prefix of them when the job failed
  longint scr_beats = 0;
  longint scr_bad_beats = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_idft_scr_beat_ready <= 1'b0;
    end else begin
      if (rd_idft_scr_beat_valid && rd_idft_scr_beat_ready) begin
        last_progress = cycle;
        if (exp_scrs.size() == 0) begin
          fail("scratch beat with none expected");
        end else begin
          exp_scr_t  entry;
          smo_addr_t addr;
          entry = exp_scrs[0];
          addr  = smo_addr_t'(entry.addr + longint'(scr_beat_idx) * 64);
          scr_beats++;
          if (rd_idft_scr_beat.err === 1'b1 && job_err_seen.exists(entry.job)) begin
            if (!mem_err(addr)) unread_beats++;
          end else begin
            if (rd_idft_scr_beat.data !== mem_beat(addr))
              fail($sformatf("scratch beat data at %h", addr));
            if (rd_idft_scr_beat.err !== mem_err(addr))
              fail($sformatf("scratch beat err at %h", addr));
          end
          if (rd_idft_scr_beat.slot !== smo_slot_t'(entry.job % 2)) fail("scratch beat slot");
          if (rd_idft_scr_beat.last !== (scr_beat_idx == entry.beats - 1))
            fail("scratch beat last");
          if (rd_idft_scr_beat.err) begin
            job_err_seen[entry.job] = 1'b1;
            scr_bad[entry.job] = 1'b1;
            scr_bad_beats++;
          end
          scr_beat_idx++;
          if (scr_beat_idx == entry.beats) begin
            scr_beat_idx = 0;
            scr_inflight--;
            void'(exp_scrs.pop_front());
          end
        end
      end
      rd_idft_scr_beat_ready <= chance(cfg_scr_ready_pct);
    end
  end

  // Reset, phases, watchdog and end of test
  task automatic clear_env();
    bursts.delete();
    foreach (id_busy[i]) id_busy[i] = 1'b0;
    exp_tiles.delete();
    exp_ctls.delete();
    exp_ars.delete();
    exp_scrs.delete();
    scr_job_idx  = 0;
    scr_req_idx  = 0;
    scr_beat_idx = 0;
    scr_inflight = 0;
    jobs.delete();
    job_outstanding.delete();
    send_job = 0;
    send_cmd = 0;
    skip_rest = 1'b0;
    last_prb_cmd = -1;
    tile_beat_idx = 0;
    ctl_beat_idx = 0;
  endtask

  function automatic bit done();
    return send_job == jobs.size() && exp_tiles.size() == 0 && exp_ctls.size() == 0
        && exp_scrs.size() == 0 && scr_job_idx >= jobs.size()
        && ctl_left == 0 && bursts.size() == 0 && !jobq_rd_ctl_req_valid;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cycle - last_progress > IDLE_LIMIT) begin
      $display("TEST FAILED: watchdog, no data progress for %0d cycles", IDLE_LIMIT);
      $finish;
    end
    if (cycle > longint'(cfg_max_cycles)) begin
      $display("TEST FAILED: watchdog, cycle limit %0d reached", cfg_max_cycles);
      $finish;
    end
  end

  initial begin
    void'($value$plusargs("JOBS=%d", cfg_jobs));
    void'($value$plusargs("MAX_PRB=%d", cfg_max_prb));
    void'($value$plusargs("LAT_MIN=%d", cfg_lat_min));
    void'($value$plusargs("LAT_MAX=%d", cfg_lat_max));
    void'($value$plusargs("ERR_PERMILLE=%d", cfg_err_permille));
    void'($value$plusargs("ERR_JOB_PCT=%d", cfg_err_job_pct));
    void'($value$plusargs("TILE_READY_PCT=%d", cfg_tile_ready_pct));
    void'($value$plusargs("CTL_READY_PCT=%d", cfg_ctl_ready_pct));
    void'($value$plusargs("CMD_VALID_PCT=%d", cfg_cmd_valid_pct));
    void'($value$plusargs("ARREADY_PCT=%d", cfg_arready_pct));
    void'($value$plusargs("RVALID_PCT=%d", cfg_rvalid_pct));
    void'($value$plusargs("CTL_READS=%d", cfg_ctl_reads));
    void'($value$plusargs("RESET_AT=%d", cfg_reset_at));
    void'($value$plusargs("PERF=%d", cfg_perf));
    void'($value$plusargs("PERF_PRBS=%d", cfg_perf_prbs));
    void'($value$plusargs("MAX_CYCLES=%d", cfg_max_cycles));
    void'($value$plusargs("DIRECTED=%d", cfg_directed));
    void'($value$plusargs("PERF_LIMIT=%d", cfg_perf_limit));
    void'($value$plusargs("PREC_PCT=%d", cfg_prec_pct));
    void'($value$plusargs("TP_PCT=%d", cfg_tp_pct));
    void'($value$plusargs("SCR_READY_PCT=%d", cfg_scr_ready_pct));
    void'($value$plusargs("SCR_VALID_PCT=%d", cfg_scr_valid_pct));
    void'($value$plusargs("SCR_ERR_ONLY=%d", cfg_scr_err_only));
    void'($value$plusargs("SCR_AHEAD=%d", cfg_scr_ahead));
    void'($value$plusargs("SCR_IGNORE_ERR=%d", cfg_scr_ignore_err));
    void'($value$plusargs("FETCH_ERR_PCT=%d", cfg_fetch_err_pct));
    ctl_err_en = cfg_err_permille != 0;
    ar_check   = cfg_err_permille == 0 && cfg_reset_at == 0;

    if (cfg_perf != 0) begin
      cfg_tile_ready_pct = 100;
      cfg_cmd_valid_pct = 100;
      cfg_arready_pct = 100;
      cfg_rvalid_pct = 100;
      cfg_ctl_reads = 0;
      cfg_err_permille = 0;
    end

    // First phase, optionally cut by a reset in mid-traffic
    if (cfg_directed != 0) begin
      make_directed_jobs();
    end else begin
      make_jobs(cfg_perf != 0 ? 1 : int'(cfg_jobs), cfg_perf != 0);
    end
    ctl_left = int'(cfg_ctl_reads);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if (cfg_reset_at != 0) begin
      repeat (cfg_reset_at) @(posedge clk);
      $display("reset in mid-traffic at cycle %0d (%0d bursts outstanding, %0d data beats seen)",
               cycle, bursts.size(), tile_beats);
      rst_n <= 1'b0;
      @(posedge clk);
      clear_env();
      repeat (3) @(posedge clk);
      make_jobs(int'(cfg_jobs), 1'b0);
      ctl_left = int'(cfg_ctl_reads);
      // A command is presented in the first cycle after reset and must be
      // taken there
      preload_cmd = 1'b1;
      @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      if (!(jobq_rd_cmd_valid && jobq_rd_cmd_ready))
        fail("command not taken in the first cycle after reset");
      preload_cmd = 1'b0;
    end

    while (!done()) @(posedge clk);
    repeat (20) @(posedge clk);
    if (m_axi_arvalid || rd_tile_data_valid || rd_jobq_ctl_beat_valid || rd_idft_scr_beat_valid)
      fail("activity after the end");
    if (ar_beats != r_beats && cfg_reset_at == 0)
      fail($sformatf("%0d beats requested, %0d returned", ar_beats, r_beats));
    if (ar_check && exp_ars.size() != 0)
      fail($sformatf("%0d expected data bursts never issued", exp_ars.size()));

    $display("bursts %0d, beats requested %0d, data beats released %0d, end-of-job items %0d",
             ar_count, ar_beats, tile_beats, eoj_seen);
    $display("jobs with a read error %0d, aborts %0d, jobs cut short %0d, control reads %0d",
             job_err_seen.num(), job_aborts.num(), jobs_cut, ctl_done);
    $display("beats following a beat of the same ID in the cycle before: %0d", r_same_id_runs);
    $display("layer-symbol beats released %0d, %0d of them bad", lsym_beats, lsym_bad_beats);
    $display("scratch beats released %0d, %0d of them bad, empty last requests after an error %0d",
             scr_beats, scr_bad_beats, scr_sent_empty_after_err);
    $display("TP jobs ended by FETCH_ERROR %0d", scr_fetch_error_closes);
    $display("beats not read after their job's bad beat %0d, reads raised after it %0d",
             unread_beats, ars_raised_late);
    if (cfg_tp_pct != 0 && scr_beats == 0) fail("no scratch beat was read");
    if (cfg_tp_pct != 0 && cfg_fetch_err_pct >= 50 && scr_fetch_error_closes == 0)
      fail("no TP job ended by FETCH_ERROR");
    if (cfg_scr_err_only != 0 && scr_bad_beats == 0) fail("no scratch read failed");
    if (r_beats >= 1000 && r_same_id_runs == 0)
      fail("no two beats of one ID in consecutive cycles, so the pointer bypass was not exercised");
    if (cfg_perf != 0) begin
      real rate;
      rate = real'(tile_beats) / real'(last_beat_cycle - first_beat_cycle + 1);
      $display(
          "PERF sustained data rate %0.3f beats per cycle over %0d cycles (latency %0d to %0d)",
          rate, last_beat_cycle - first_beat_cycle + 1, cfg_lat_min, cfg_lat_max);
      if (cfg_perf_limit != 0 && last_beat_cycle - first_beat_cycle + 1 > longint'(cfg_perf_limit)) begin
        fail($sformatf("read stream took longer than %0d cycles", cfg_perf_limit));
      end
    end
    if (smo_chk_pkg::failures != 0)
      fail($sformatf("%0d checker assertions failed", smo_chk_pkg::failures));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
