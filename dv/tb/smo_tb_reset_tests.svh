// Resets of the block under TP traffic

// A reset while a TP job is at one point of its work (+at=), with a job of +other= in the other slot. The first
// accesses (+first=register or doorbell) are raised in the cycle rst_n rises. Every register must then read its
// reset value and the manager port must stay quiet until the rings are set up again, after which a fresh TP job,
// a job of the other kind and the lost job rung again must complete as the model gives. With
// +fall_between_edges rst_n falls at a falling edge of clk instead of just after a rising one, and with
// +first_at_fourth_edge each first access must be taken at the fourth rising edge after rst_n rises, as the interface
// specification gives it.
class smo_tb_test_tp_reset extends smo_tb_test_probe;
  string at = "pass2_read";
  string first = "register";
  bit fall_between_edges;
  bit first_at_fourth_edge;

  smo_tb_job target;
  smo_tb_sb_job target_sb;

  // Bursts of the target job at the manager port, by kind
  bit counting;
  int phase1_writes;
  int intermediate_writes;
  int intermediate_reads;
  int tp_llr_writes;

  // Manager-port valids from the release of rst_n until the rings are set up again
  bit quiet_watch;
  int valid_cycles;

  // Rising edge after the release of rst_n at which each first access was taken
  int ar_edge;
  int aw_edge;
  int w_edge;

  virtual function void configure(smo_tb_cfg cfg);
    super.configure(cfg);
    void'($value$plusargs("at=%s", at));
    void'($value$plusargs("first=%s", first));
    fall_between_edges = $test$plusargs("fall_between_edges");
    first_at_fourth_edge = $test$plusargs("first_at_fourth_edge");
  endfunction

  function bit in_range(longint unsigned addr, longint unsigned low, longint unsigned bytes);
    return addr >= low && addr < low + bytes;
  endfunction

  function bit in_phase1_area(longint unsigned addr);
    foreach (target.ues[u])
    if (target.is_tp_ue(u) && in_range(addr, area(target, u), half_bytes(target, u))) return 1;
    return 0;
  endfunction

  function bit in_intermediate_area(longint unsigned addr);
    foreach (target.ues[u])
    if (target.is_tp_ue(u) && in_range(addr, area(target, u) + half_bytes(target, u), half_bytes(target, u)))
      return 1;
    return 0;
  endfunction

  function bit in_tp_llrs(longint unsigned addr);
    foreach (target.ues[u])
    if (target.is_tp_ue(u) && in_range(addr, target.base(target.ues[u].llr_base), target.llr_length(u)))
      return 1;
    return 0;
  endfunction

  function bit in_phase1_data(longint unsigned addr);
    return in_range(addr, target.base(target.iq_base), target.iq_span()) ||
        in_range(addr, target.base(target.chan_base), 64'(SMO_MAX_PRB) * SMO_CHAN_PRB_BYTES);
  endfunction

  task watch_manager_port();
    virtual smo_tb_axi_if axi = env.mem.vif;
    forever begin
      @(posedge axi.clk);
      if (quiet_watch && (axi.arvalid !== 1'b0 || axi.awvalid !== 1'b0 || axi.wvalid !== 1'b0))
        valid_cycles++;
      if (!counting || !axi.rst_n) continue;
      if (axi.arvalid && axi.arready && in_intermediate_area(64'(axi.araddr))) intermediate_reads++;
      if (axi.awvalid && axi.awready) begin
        if (in_phase1_area(64'(axi.awaddr))) phase1_writes++;
        if (in_intermediate_area(64'(axi.awaddr))) intermediate_writes++;
        if (in_tp_llrs(64'(axi.awaddr))) tp_llr_writes++;
      end
    end
  endtask

  // Bursts still open at the memory: reads not fully returned, writes without their response
  function int reads_open(string kind);
    int count = 0;
    foreach (env.mem.rd_q[id, k]) begin
      longint unsigned addr = env.mem.rd_q[id][k].addr;
      if ((kind == "data" && in_phase1_data(addr)) || (kind == "intermediate" && in_intermediate_area(addr)))
        count++;
    end
    return count;
  endfunction

  function int writes_open(string kind);
    smo_tb_wr_burst open[$];
    int count = 0;
    open = {env.mem.aw_q, env.mem.b_q};
    foreach (open[k]) begin
      longint unsigned addr = open[k].addr;
      if ((kind == "phase1" && in_phase1_area(addr)) || (kind == "intermediate" && in_intermediate_area(addr)) ||
          (kind == "llr" && in_tp_llrs(addr)))
        count++;
    end
    return count;
  endfunction

  function bit reached();
    int tiles = target.prb_count_total() * target.data_symbols() * tile_beats(target);
    case (at)
      "phase1_read": return target_sb.reads[SMO_TB_REGION_IQ] >= tiles / 2;
      "phase1_write": return phase1_writes > 0;
      "pass1_write": return intermediate_writes > 0;
      "pass2_read": return intermediate_reads > 0;
      "llr_write": return tp_llr_writes > 0;
      "completion_write": return target_sb.entry_seen;
      default: smo_tb_fail($sformatf("no reset point %s", at));
    endcase
    return 1;
  endfunction

  // Cycles the reset may wait past the point, a third of the shortest latency of the channel that keeps the job
  // in its phase
  function int unsigned delay_limit();
    int unsigned read_bound = env.cfg.rd_latency_min / 3;
    int unsigned write_bound = env.cfg.wr_latency_min / 3;
    case (at)
      "phase1_read": return read_bound;
      "pass2_read": return (read_bound < 20) ? read_bound : 20;
      "completion_write": return write_bound;
      default: return (write_bound < 20) ? write_bound : 20;
    endcase
  endfunction

  // Empty when the job is still in the phase the test names, else what it is missing
  function string phase_missed();
    case (at)
      "phase1_read":
      if (reads_open("data") == 0 || target_sb.scratch_reads != 0) return "no channel or IQ read open in phase 1";
      "phase1_write":
      if (writes_open("phase1") == 0 || target_sb.scratch_reads != 0) return "no phase-1 write open in phase 1";
      "pass1_write":
      if (writes_open("intermediate") == 0 || intermediate_reads != 0)
        return "no intermediate-area write open before pass 2";
      "pass2_read": if (reads_open("intermediate") == 0) return "no intermediate-area read open";
      "llr_write": if (writes_open("llr") == 0) return "no TP LLR write open";
      "completion_write": if (!target_sb.entry_seen || target_sb.done) return "no completion write open";
      "completion_response": if (!target_sb.done) return "completion write not answered";
      default: ;
    endcase
    return "";
  endfunction

  // Reset values of the register table, with one register as the first write left it
  task check_registers(bit [11:0] written, bit [31:0] value);
    bit [11:0] addr[21] = '{
        SMO_REG_ID,
        SMO_REG_BUILD,
        SMO_REG_CTRL,
        SMO_REG_STATUS,
        SMO_REG_DESC_BASE_LO,
        SMO_REG_DESC_BASE_HI,
        SMO_REG_DESC_SIZE,
        SMO_REG_DESC_TAIL,
        SMO_REG_DESC_HEAD,
        SMO_REG_CPL_BASE_LO,
        SMO_REG_CPL_BASE_HI,
        SMO_REG_CPL_SIZE,
        SMO_REG_CPL_TAIL,
        SMO_REG_CPL_HEAD,
        SMO_REG_IRQ_STATUS,
        SMO_REG_IRQ_ENABLE,
        SMO_REG_IRQ_CLEAR,
        SMO_REG_ERR_LOG,
        SMO_REG_PERF_BUSY,
        SMO_REG_PERF_ARRAY,
        SMO_REG_PERF_CTRL
    };
    bit [31:0] reset_value[21] = '{
        32'h534D_4F01,
        32'h0001_0100 | 32'(env.precoder_build),
        32'h0,
        32'h1,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0
    };
    foreach (addr[i]) begin
      bit [31:0] data;
      bit [31:0] expected = (addr[i] == written) ? value : reset_value[i];
      env.regs.rd(addr[i], data);
      if (data != expected)
        smo_tb_fail($sformatf("after the reset register %03h reads %08h, expected %08h", addr[i], data, expected));
    end
  endtask

  task watch_first_handshakes();
    ar_edge = 0;
    aw_edge = 0;
    w_edge  = 0;
    for (int count = 1; count <= 64 && (ar_edge == 0 || aw_edge == 0 || w_edge == 0); count++) begin
      @(posedge env.axil_vif.clk);
      if (ar_edge == 0 && env.axil_vif.arvalid && env.axil_vif.arready) ar_edge = count;
      if (aw_edge == 0 && env.axil_vif.awvalid && env.axil_vif.awready) aw_edge = count;
      if (w_edge == 0 && env.axil_vif.wvalid && env.axil_vif.wready) w_edge = count;
    end
  endtask

  // A read and a write of the same register raised together in the first cycle after the release
  task first_accesses(output bit [11:0] written, output bit [31:0] value);
    bit [31:0] read_value;
    bit [1:0] read_resp;
    bit [1:0] write_resp;
    int taken;
    case (first)
      "register": begin
        written = SMO_REG_IRQ_ENABLE;
        value   = 32'(rng().range(1, 15));
      end
      "doorbell": begin
        // With DESC_SIZE 0 the ring holds one entry, so a tail of index 0 with the wrap bit set is accepted
        written = SMO_REG_DESC_TAIL;
        value   = 32'h0001_0000;
      end
      default: smo_tb_fail($sformatf("no first access %s", first));
    endcase
    fork
      env.regs.read(written, read_value, read_resp);
      env.regs.write(written, value, write_resp);
      watch_first_handshakes();
    join
    smo_tb_note($sformatf("first %s access: AR taken at edge %0d, AW at %0d, W at %0d after the release", first,
                          ar_edge, aw_edge, w_edge));
    if (ar_edge < 4 || aw_edge < 4 || w_edge < 4)
      smo_tb_fail("a register access was taken before the fourth rising edge after the release of rst_n");
    if (first_at_fourth_edge && (ar_edge != 4 || aw_edge != 4 || w_edge != 4))
      smo_tb_fail($sformatf("first accesses taken at edges %0d (AR), %0d (AW) and %0d (W) after rst_n rose, not 4",
                            ar_edge, aw_edge, w_edge));
    if (read_resp != SMO_AXI_RESP_OKAY || write_resp != SMO_AXI_RESP_OKAY)
      smo_tb_fail($sformatf("first accesses answered %0d (read) and %0d (write)", read_resp, write_resp));

    // The write takes effect at the edge after both AW and W, so a read taken no later than that returns 0
    taken = (aw_edge > w_edge) ? aw_edge : w_edge;
    if (ar_edge <= taken && read_value != 0)
      smo_tb_fail($sformatf("register %03h read with its first write reads %08h, expected 0", written, read_value));
    if (ar_edge > taken + 1 && read_value != value)
      smo_tb_fail($sformatf("register %03h read after its first write reads %08h, expected %08h", written, read_value,
                            value));
  endtask

  task reset_in_phase();
    int unsigned hold = rng().range(1, 20);
    string missed;
    int reads;
    int writes;
    if (!fall_between_edges) env.axil_vif.rst_n <= 1'b0;
    // Transfers of the edge before the fall reach the scoreboard before it drops its jobs
    @(negedge env.axil_vif.clk);
    env.axil_vif.rst_n <= 1'b0;
    missed = phase_missed();
    reads  = env.mem.rd_pending;
    writes = env.mem.aw_q.size() + env.mem.b_q.size();
    smo_tb_note($sformatf("reset at %s%s, %0d reads and %0d writes open, rst_n low for %0d cycles", at,
                          fall_between_edges ? " on a falling edge" : "", reads, writes, hold));
    if (missed != "") smo_tb_fail($sformatf("the reset at %s came too late: %s", at, missed));
    if (at == "completion_response")
      smo_tb_note($sformatf("completion write of the target answered at cycle %0d", target_sb.done_cycle));
    counting = 0;
    env.sb.reset();
    env.desc_tail = 0;
    env.cpl_head = 0;
    env.irq_enable = 0;
    repeat (hold) @(posedge env.axil_vif.clk);
    env.axil_vif.rst_n <= 1'b1;
    quiet_watch = 1;
  endtask

  virtual task run();
    smo_tb_sb_job sb_job;
    bit [11:0] written;
    bit [31:0] value;
    int waited = 0;
    int finished_before;
    fork
      watch_manager_port();
    join_none

    env.init_block();
    target = probe_job(kind);
    env.queue_job(target, 0, -1, target_sb);
    env.queue_job(probe_job(follower), 0, -1, sb_job);
    counting = 1;
    env.doorbell();
    // No interrupt service, so that nothing holds up the reset
    env.service_enabled = 0;

    // The completion's response is awaited in its own time step, so that the reset falls before the edge at
    // which CPL_TAIL would take it
    if (at == "completion_response") begin
      wait (target_sb.done);
    end else begin
      while (!reached() && waited < 300_000) begin
        env.regs.wait_cycles(1);
        waited++;
      end
      if (!reached()) begin
        smo_tb_fail($sformatf("the %s job never reached %s", kind, at));
        return;
      end
      env.regs.wait_cycles(rng().range(0, delay_limit()));
    end
    reset_in_phase();

    first_accesses(written, value);
    check_registers(written, value);
    if (env.axil_vif.irq !== 1'b0) smo_tb_fail("irq high after the reset with IRQ_STATUS clear");
    env.regs.wait_cycles(200);
    quiet_watch = 0;
    if (valid_cycles != 0)
      smo_tb_fail($sformatf(
                  "the manager port raised a valid in %0d cycles after the reset, before the rings were set up",
                  valid_cycles));

    // A fresh TP job, one of the other kind and the lost job rung again
    env.init_block();
    env.regs.expect_reg(SMO_REG_DESC_TAIL, 32'h0);
    env.completed   = 0;
    finished_before = env.sb.finished.size();
    env.queue_job(probe_job(kind), 0, -1, sb_job);
    env.queue_job(probe_job(follower), 0, -1, sb_job);
    env.queue_job(target, 0, -1, sb_job);
    env.doorbell();
    env.wait_completed(3);
    for (int i = 0; i < 3; i++) expect_entry(finished_before + i, 0, $sformatf("job %0d after the reset", i));
    env.regs.expect_reg(SMO_REG_ERR_LOG, 32'h0);
  endtask
endclass

function automatic smo_tb_test smo_tb_make_reset_test(string name);
  smo_tb_test_tp_reset tp_reset;
  case (name)
    "tp_reset": begin
      tp_reset = new();
      return tp_reset;
    end
    default: return null;
  endcase
endfunction
