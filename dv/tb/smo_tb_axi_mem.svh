// AXI4 memory subordinate on the block's manager port

typedef class smo_tb_scoreboard;

class smo_tb_rd_burst;
  longint unsigned addr;
  int len;
  int id;
  int beat;
  longint unsigned ready_cycle;
  int err_beat = -1;
  bit [1:0] err_resp;
endclass

class smo_tb_wr_burst;
  longint unsigned addr;
  int len;
  int beat;
  longint unsigned seq;
  longint unsigned ready_cycle;
  bit err;
  bit [1:0] resp;
  int job_index = -1;
  smo_tb_region_e region;

  // Beats of a scratch burst, for the ordering rule of phase 2, and the byte that continues its run
  longint unsigned beat_addr[$];
  bit [63:0] beat_strb[$];
  longint unsigned run_next;
endclass

// Error on bursts that start in [low, high): skip the first `skip` of them, then fail `count`. A read rule whose
// resp is OKAY fails nothing and only delays the bursts it takes by extra_latency.
class smo_tb_err_rule;
  longint unsigned low;
  longint unsigned high;
  int skip;
  int count;
  bit [1:0] resp = SMO_AXI_RESP_SLVERR;
  int extra_latency;
  int hits;
  // Set: the rule takes any burst that covers a byte of the range, not only one that starts in it
  bit span;
  // Set: the failed beat is the one that holds `low`, not a random beat of the burst
  bit beat_at_low;

  function new(longint unsigned low, longint unsigned high, int skip = 0, int count = 1);
    this.low   = low;
    this.high  = high;
    this.skip  = skip;
    this.count = count;
  endfunction

  function bit take(longint unsigned addr, longint unsigned bytes = 1);
    longint unsigned last = span ? addr + bytes - 1 : addr;
    if (last < low || addr >= high || count == 0) return 0;
    if (skip > 0) begin
      skip--;
      return 0;
    end
    count--;
    hits++;
    return 1;
  endfunction
endclass

// Channels of the manager port that a stall window can hold
localparam bit [4:0] SMO_TB_HOLD_AR = 5'b00001;
localparam bit [4:0] SMO_TB_HOLD_R = 5'b00010;
localparam bit [4:0] SMO_TB_HOLD_AW = 5'b00100;
localparam bit [4:0] SMO_TB_HOLD_W = 5'b01000;
localparam bit [4:0] SMO_TB_HOLD_B = 5'b10000;
localparam bit [4:0] SMO_TB_HOLD_ALL = 5'b11111;

// Stall window: the memory drives no ready and raises no valid on the held channels for `cycles` cycles. It opens
// at a given cycle, or in the cycle after the AR or AW handshake of the first read or write burst that covers a
// byte of [low, high). A valid already raised stays up until its handshake, as AXI requires.
class smo_tb_stall;
  bit [4:0] channels;
  int unsigned cycles;
  longint unsigned open_cycle;
  bit armed;
  bit on_read;
  bit on_write;
  longint unsigned low;
  longint unsigned high;
  // Bursts in the range that pass before the window opens
  int skip_bursts;

  // Cycles in which a held channel had a transfer waiting, per channel in the order of the masks
  longint unsigned waited[5];

  function new(bit [4:0] channels, int unsigned cycles);
    this.channels = channels;
    this.cycles   = cycles;
  endfunction

  function void open_at(longint unsigned cycle);
    open_cycle = cycle;
    armed = 1;
  endfunction

  function void open_on_read(longint unsigned low, longint unsigned high);
    this.low  = low;
    this.high = high;
    on_read   = 1;
  endfunction

  function void open_on_write(longint unsigned low, longint unsigned high);
    this.low  = low;
    this.high = high;
    on_write  = 1;
  endfunction

  function void burst_seen(bit write, longint unsigned addr, longint unsigned bytes);
    if ((write ? !on_write : !on_read) || armed || addr + bytes <= low || addr >= high) return;
    if (skip_bursts > 0) begin
      skip_bursts--;
      return;
    end
    open_at(smo_tb_cycle + 1);
    smo_tb_note($sformatf(
                "memory: stall of %0d cycles opens after the %s at %h",
                cycles,
                write ? "write" : "read",
                addr
                ));
  endfunction

  function bit opened();
    return armed && smo_tb_cycle >= open_cycle;
  endfunction

  function bit holds(bit [4:0] channel);
    return armed && (channels & channel) != 0 && smo_tb_cycle >= open_cycle &&
        smo_tb_cycle < open_cycle + cycles;
  endfunction

  function longint unsigned waited_on(bit [4:0] channel);
    for (int c = 0; c < 5; c++) if (channel[c]) return waited[c];
    return 0;
  endfunction
endclass

class smo_tb_axi_mem;
  virtual smo_tb_axi_if vif;
  smo_tb_cfg cfg;
  smo_tb_rng rng;
  smo_tb_scoreboard sb;

  smo_tb_err_rule rd_rules[$];
  smo_tb_err_rule wr_rules[$];
  smo_tb_stall stalls[$];
  bit [SMO_AXI_READ_IDS-1:0] rd_id_stall;

  // Read state
  smo_tb_rd_burst rd_q[SMO_AXI_READ_IDS][$];
  int rd_pending;
  int rd_current = -1;
  bit r_valid_q;
  bit ar_ready_q;
  // First cycle the waiting AR was seen valid
  longint unsigned ar_valid_cycle;
  bit ar_waiting;

  // Write state
  smo_tb_wr_burst aw_q[$];
  smo_tb_wr_burst b_q[$];
  smo_beat_t w_data_q[$];
  smo_strb_t w_strb_q[$];
  bit w_last_q[$];
  bit aw_ready_q;
  bit w_ready_q;
  bit b_valid_q;
  longint unsigned last_b_ready;
  longint unsigned wr_seq;

  // Statistics
  longint unsigned reads_accepted;
  longint unsigned read_beats;
  longint unsigned writes_accepted;
  longint unsigned write_beats;

  function new(virtual smo_tb_axi_if vif, smo_tb_cfg cfg, smo_tb_rng rng);
    this.vif = vif;
    this.cfg = cfg;
    this.rng = rng;
  endfunction

  function void clear();
    foreach (rd_q[id]) rd_q[id].delete();
    rd_pending = 0;
    rd_current = -1;
    r_valid_q  = 0;
    ar_ready_q = 0;
    ar_waiting = 0;
    aw_q.delete();
    b_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_last_q.delete();
    aw_ready_q = 0;
    w_ready_q = 0;
    b_valid_q = 0;
    last_b_ready = 0;
  endfunction

  // A stall window holds the channel; `waiting` says the other side has a transfer for it
  function bit held(bit [4:0] channel, bit waiting);
    bit result = 0;
    foreach (stalls[i]) begin
      if (!stalls[i].holds(channel)) continue;
      result = 1;
      if (waiting) for (int c = 0; c < 5; c++) if (channel[c]) stalls[i].waited[c]++;
    end
    return result;
  endfunction

  // The second range draws nothing unless it is in use, so that every other test keeps its stimulus
  function int unsigned read_latency();
    if (cfg.rd_latency_alt_pct != 0 && rng.chance(cfg.rd_latency_alt_pct))
      return rng.range(cfg.rd_latency_alt_min, cfg.rd_latency_alt_max);
    return rng.range(cfg.rd_latency_min, cfg.rd_latency_max);
  endfunction

  function int unsigned write_latency();
    if (cfg.wr_latency_alt_pct != 0 && rng.chance(cfg.wr_latency_alt_pct))
      return rng.range(cfg.wr_latency_alt_min, cfg.wr_latency_alt_max);
    return rng.range(cfg.wr_latency_min, cfg.wr_latency_max);
  endfunction

  function bit read_due();
    foreach (rd_q[id]) if (rd_q[id].size() > 0 && rd_q[id][0].ready_cycle <= smo_tb_cycle) return 1;
    return 0;
  endfunction

  task drive_idle();
    vif.arready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
  endtask

  task run();
    clear();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        if (rd_pending > 0 || aw_q.size() > 0 || b_q.size() > 0 || r_valid_q || b_valid_q)
          smo_tb_note($sformatf(
                      "memory: reset drops %0d reads and %0d writes in flight",
                      rd_pending,
                      aw_q.size() + b_q.size()
                      ));
        clear();
        drive_idle();
        continue;
      end
      step_read_address();
      step_read_data();
      step_write_address();
      step_write_data();
      pair_writes();
      step_write_response();
    end
  endtask

  function void step_read_address();
    if (vif.arvalid && !ar_waiting) begin
      ar_valid_cycle = smo_tb_cycle;
      ar_waiting = 1;
    end
    if (ar_ready_q && vif.arvalid) begin
      smo_tb_rd_burst burst = new();
      burst.addr = 64'(vif.araddr);
      burst.len = int'(vif.arlen);
      burst.id = int'(vif.arid);
      burst.ready_cycle = smo_tb_cycle + read_latency();
      foreach (stalls[i]) stalls[i].burst_seen(0, burst.addr, 64'(burst.len + 1) * 64);
      foreach (rd_rules[i]) begin
        if (rd_rules[i].take(burst.addr, 64'(burst.len + 1) * 64)) begin
          burst.ready_cycle += rd_rules[i].extra_latency;
          if (rd_rules[i].resp == SMO_AXI_RESP_OKAY) break;
          burst.err_beat = rng.range(0, burst.len);
          if (rd_rules[i].beat_at_low)
            burst.err_beat = int'(((rd_rules[i].low & ~64'h3F) - (burst.addr & ~64'h3F)) / 64);
          burst.err_resp = rd_rules[i].resp;
          break;
        end
      end
      rd_q[burst.id].push_back(burst);
      rd_pending++;
      reads_accepted++;
      sb.on_read_burst(burst.addr, burst.len, burst.id, burst.err_beat >= 0, ar_valid_cycle);
      ar_waiting = 0;
    end
    ar_ready_q = rng.chance(cfg.arready_pct);
    if (held(SMO_TB_HOLD_AR, vif.arvalid)) ar_ready_q = 0;
    vif.arready <= ar_ready_q;
  endfunction

  function void step_read_data();
    if (r_valid_q && vif.rready) begin
      smo_tb_rd_burst burst = rd_q[rd_current][0];
      read_beats++;
      if (burst.beat == burst.err_beat) sb.on_read_error_delivered(burst.addr);
      burst.beat++;
      if (burst.beat > burst.len) begin
        void'(rd_q[rd_current].pop_front());
        rd_pending--;
        rd_current = -1;
      end
      r_valid_q = 0;
    end
    if (!r_valid_q && rd_pending > 0 && rng.chance(
            cfg.rvalid_pct
        ) && !held(
            SMO_TB_HOLD_R, read_due()
        )) begin
      int next = -1;
      if (rd_current >= 0 && rd_q[rd_current].size() > 0 && rd_q[rd_current][0].beat > 0 &&
          !rng.chance(
              cfg.interleave_pct
          ))
        next = rd_current;
      else begin
        int ready_ids[$];
        for (int id = 0; id < SMO_AXI_READ_IDS; id++)
        if (rd_q[id].size() > 0 && rd_q[id][0].ready_cycle <= smo_tb_cycle && !rd_id_stall[id])
          ready_ids.push_back(id);
        if (ready_ids.size() > 0) next = ready_ids[rng.range(0, ready_ids.size()-1)];
      end
      if (next >= 0) begin
        smo_tb_rd_burst burst = rd_q[next][0];
        bit [511:0] data;
        smo_mem_rd_beat(burst.addr + 64 * burst.beat, data);
        rd_current = next;
        r_valid_q  = 1;
        vif.rid   <= 5'(next);
        vif.rdata <= data;
        vif.rresp <= (burst.beat == burst.err_beat) ? burst.err_resp : SMO_AXI_RESP_OKAY;
        vif.rlast <= (burst.beat == burst.len);
      end
    end
    vif.rvalid <= r_valid_q;
  endfunction

  function void step_write_address();
    if (aw_ready_q && vif.awvalid) begin
      smo_tb_wr_burst burst = new();
      burst.addr = 64'(vif.awaddr);
      burst.len  = int'(vif.awlen);
      burst.seq  = wr_seq++;
      burst.resp = SMO_AXI_RESP_OKAY;
      foreach (wr_rules[i]) begin
        if (wr_rules[i].take(burst.addr, 64'(burst.len + 1) * 64)) begin
          burst.err  = 1;
          burst.resp = wr_rules[i].resp;
          break;
        end
      end
      foreach (stalls[i]) stalls[i].burst_seen(1, burst.addr, 64'(burst.len + 1) * 64);
      aw_q.push_back(burst);
      writes_accepted++;
      sb.on_write_burst(burst);
    end
    aw_ready_q = rng.chance(cfg.awready_pct);
    if (held(SMO_TB_HOLD_AW, vif.awvalid)) aw_ready_q = 0;
    vif.awready <= aw_ready_q;
  endfunction

  function void step_write_data();
    if (w_ready_q && vif.wvalid) begin
      w_data_q.push_back(vif.wdata);
      w_strb_q.push_back(vif.wstrb);
      w_last_q.push_back(vif.wlast);
      write_beats++;
    end
    w_ready_q = rng.chance(cfg.wready_pct);
    if (held(SMO_TB_HOLD_W, vif.wvalid)) w_ready_q = 0;
    vif.wready <= w_ready_q;
  endfunction

  // Beats meet their AW in order; the data is stored unless the burst fails
  function void pair_writes();
    while (aw_q.size() > 0 && w_data_q.size() > 0) begin
      smo_tb_wr_burst burst = aw_q[0];
      longint unsigned addr = (burst.addr & ~64'h3F) + 64 * burst.beat;
      smo_beat_t data = w_data_q.pop_front();
      smo_strb_t strb = w_strb_q.pop_front();
      void'(w_last_q.pop_front());
      sb.on_write_beat(burst, addr, data, strb);
      if (!burst.err) smo_mem_wr_beat(addr, data, strb);
      burst.beat++;
      if (burst.beat > burst.len) begin
        longint unsigned ready = smo_tb_cycle + write_latency();
        void'(aw_q.pop_front());
        if (ready < last_b_ready) ready = last_b_ready;
        last_b_ready = ready;
        burst.ready_cycle = ready;
        b_q.push_back(burst);
      end
    end
  endfunction

  function void step_write_response();
    if (b_valid_q && vif.bready) begin
      smo_tb_wr_burst burst = b_q.pop_front();
      sb.on_write_response(burst);
      b_valid_q = 0;
    end
    if (!b_valid_q && b_q.size() > 0 && b_q[0].ready_cycle <= smo_tb_cycle && rng.chance(
            cfg.bvalid_pct
        ) && !held(
            SMO_TB_HOLD_B, 1
        )) begin
      b_valid_q = 1;
      vif.bid   <= '0;
      vif.bresp <= b_q[0].resp;
    end
    vif.bvalid <= b_valid_q;
  endfunction
endclass
