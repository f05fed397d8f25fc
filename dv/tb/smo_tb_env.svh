// Testbench environment: memory, register driver, interrupt service and scoreboard

class smo_tb_env;
  smo_tb_cfg cfg;
  smo_tb_rng rng;
  virtual smo_tb_axil_if axil_vif;
  smo_tb_axi_mem mem;
  smo_tb_axil_drv regs;
  smo_tb_scoreboard sb;
  smo_tb_job_builder builder;
  int precoder_build;

  // Ring state as software sees it
  longint unsigned desc_base = 64'h0000_7000_0000_0000;
  int desc_log2 = 4;
  longint unsigned cpl_base = 64'h0000_7100_0000_0000;
  int cpl_log2 = 4;
  int desc_tail;
  int cpl_head;
  bit [3:0] irq_enable;
  longint unsigned irq_enable_cycle;

  // Interrupt service
  bit service_enabled;
  bit service_busy;
  int completed;
  int status_count[8];
  bit [3:0] irq_status_seen;
  longint unsigned irq_rise_cycle;
  bit irq_last;

  function new(smo_tb_cfg cfg, virtual smo_tb_axi_if axi_vif, virtual smo_tb_axil_if axil_vif,
               int precoder_build);
    smo_tb_rng mem_rng;
    smo_tb_rng regs_rng;
    smo_tb_rng job_rng;
    this.cfg = cfg;
    this.precoder_build = precoder_build;
    this.axil_vif = axil_vif;
    rng = new(cfg.seed);
    mem_rng = new(rng.next64());
    regs_rng = new(rng.next64());
    job_rng = new(rng.next64());
    mem = new(axi_vif, cfg, mem_rng);
    regs = new(axil_vif, cfg, regs_rng);
    builder = new(job_rng);
    sb = new(precoder_build, cfg.sinr_dump_path);
    mem.sb = sb;
  endfunction

  // rst_n falls in tb_top at time 1
  task start();
    smo_mem_clear();
    regs.drive_idle();
    fork
      mem.run();
      service_loop();
      irq_monitor();
    join_none
    repeat (5) @(posedge axil_vif.clk);
    axil_vif.rst_n <= 1'b1;
    repeat (3) @(posedge axil_vif.clk);
  endtask

  // Reset in the middle of traffic; the memory model and scoreboard drop everything with the block
  task reset_block(int unsigned cycles, bit access_after = 1);
    bit [31:0] id_value;
    bit [ 1:0] resp;
    service_enabled = 0;
    wait (!service_busy);
    @(posedge axil_vif.clk);
    axil_vif.rst_n <= 1'b0;
    sb.reset();
    desc_tail  = 0;
    cpl_head   = 0;
    irq_enable = 0;
    repeat (cycles) @(posedge axil_vif.clk);
    axil_vif.rst_n <= 1'b1;
    if (access_after) begin
      // Both accesses are presented in the first cycle after reset
      fork
        regs.read(SMO_REG_ID, id_value, resp);
        regs.write(SMO_REG_IRQ_ENABLE, 32'h5, resp);
      join
      if (id_value != SMO_ID_VALUE || resp != SMO_AXI_RESP_OKAY)
        smo_tb_fail($sformatf("first access after reset: ID %08h resp %0d", id_value, resp));
      regs.expect_reg(SMO_REG_IRQ_ENABLE, 32'h5, 32'hF);
      regs.wr(SMO_REG_IRQ_ENABLE, 32'h0);
    end
  endtask

  task set_irq_enable(bit [3:0] value);
    regs.wr(SMO_REG_IRQ_ENABLE, 32'(value));
    irq_enable = value;
    irq_enable_cycle = smo_tb_cycle;
  endtask

  // Rings, interrupt enable and CTRL.ENABLE
  task init_block(bit enable = 1, bit [3:0] irq_mask = 4'hF);
    regs.wr(SMO_REG_CTRL, 32'h0);
    regs.wr(SMO_REG_DESC_BASE_LO, 32'(desc_base));
    regs.wr(SMO_REG_DESC_BASE_HI, 32'(desc_base >> 32));
    regs.wr(SMO_REG_DESC_SIZE, 32'(desc_log2));
    regs.wr(SMO_REG_CPL_BASE_LO, 32'(cpl_base));
    regs.wr(SMO_REG_CPL_BASE_HI, 32'(cpl_base >> 32));
    regs.wr(SMO_REG_CPL_SIZE, 32'(cpl_log2));
    regs.expect_reg(SMO_REG_DESC_BASE_LO, 32'(desc_base) & ~32'h3F);
    regs.expect_reg(SMO_REG_DESC_SIZE, 32'(desc_log2), 32'hF);
    regs.expect_reg(SMO_REG_CPL_SIZE, 32'(cpl_log2), 32'hF);
    regs.expect_reg(SMO_REG_DESC_HEAD, 32'h0);
    regs.expect_reg(SMO_REG_CPL_TAIL, 32'h0);
    sb.set_rings(desc_base, desc_log2, cpl_base, cpl_log2);
    desc_tail = 0;
    cpl_head  = 0;
    set_irq_enable(irq_mask);
    if (enable) regs.wr(SMO_REG_CTRL, 32'h1);
    service_enabled = 1;
  endtask

  function int ring_pointer(int count, int log2);
    int index = count & ((1 << log2) - 1);
    int wrap = (count >> log2) & 1;
    return index | (wrap << 12);
  endfunction

  function int tail_register(int count, int log2);
    return (count & ((1 << log2) - 1)) | (((count >> log2) & 1) << 16);
  endfunction

  function int head_count(bit [31:0] value, int log2);
    return int'(value[11:0]) | (int'(value[16]) << log2);
  endfunction

  // Wait for room in the descriptor ring
  task wait_desc_room();
    bit [31:0] head_value;
    int size = 1 << desc_log2;
    forever begin
      int head;
      regs.rd(SMO_REG_DESC_HEAD, head_value);
      head = head_count(head_value, desc_log2);
      if (((desc_tail - head) & (2 * size - 1)) < size) break;
      regs.wait_cycles(50);
    end
  endtask

  // Descriptor into the ring; the model sees the job now, the doorbell may come later
  task queue_job(smo_tb_job job, int intent_status = -1, int intent_detail = -1,
                 output smo_tb_sb_job sb_job);
    longint unsigned addr;
    wait_desc_room();
    addr = desc_base + 64 * (desc_tail & ((1 << desc_log2) - 1));
    job.write_desc(addr);
    sb_job = sb.add_job(addr, ring_pointer(desc_tail, desc_log2), intent_status, intent_detail);
    desc_tail = (desc_tail + 1) & ((2 << desc_log2) - 1);
  endtask

  task doorbell();
    regs.wr(SMO_REG_DESC_TAIL, 32'(tail_register(desc_tail, desc_log2)));
  endtask

  task submit(smo_tb_job job, int intent_status = -1, int intent_detail = -1);
    smo_tb_sb_job sb_job;
    queue_job(job, intent_status, intent_detail, sb_job);
    doorbell();
  endtask

  task wait_completed(int count, longint unsigned max_cycles = 0);
    longint unsigned start = smo_tb_cycle;
    while (completed < count) begin
      @(posedge axil_vif.clk);
      if (max_cycles != 0 && smo_tb_cycle - start > max_cycles) begin
        smo_tb_fail($sformatf(
                    "%0d of %0d jobs completed after %0d cycles", completed, count, max_cycles));
        return;
      end
    end
  endtask

  // Interrupt handler of the driver
  task service_loop();
    forever begin
      @(posedge axil_vif.clk);
      if (service_enabled && axil_vif.rst_n && axil_vif.irq) begin
        service_busy = 1;
        service_once(1);
        service_busy = 0;
      end
    end
  endtask

  task service_once(bit from_irq);
    bit [31:0] status;
    bit [31:0] tail_value;
    int tail;
    int size = 1 << cpl_log2;
    regs.rd(SMO_REG_IRQ_STATUS, status);
    if (from_irq && (status[3:0] & irq_enable) == 0)
      smo_tb_fail($sformatf("irq high with IRQ_STATUS %h and IRQ_ENABLE %h", status, irq_enable));
    irq_status_seen |= status[3:0];
    if (status[3:0] != 0) regs.wr(SMO_REG_IRQ_CLEAR, status & 32'hF);
    regs.rd(SMO_REG_CPL_TAIL, tail_value);
    tail = head_count(tail_value, cpl_log2);
    while (cpl_head != tail) begin
      bit [511:0] entry;
      longint unsigned addr = cpl_base + 64 * (cpl_head & (size - 1));
      for (int b = 0; b < 64; b++) entry[8*b+:8] = smo_mem_rd8(addr + b);
      if (!sb.cpl_entries.exists(cpl_head))
        smo_tb_fail($sformatf("CPL_TAIL passes entry %0h never written", cpl_head));
      else if (sb.cpl_entries[cpl_head] != entry)
        smo_tb_fail($sformatf(
                    "completion entry %0h in memory differs from the one written", cpl_head));
      status_count[entry[2:0]]++;
      completed++;
      cpl_head = (cpl_head + 1) & (2 * size - 1);
      if (((tail - cpl_head) & (2 * size - 1)) > size) begin
        smo_tb_fail($sformatf("CPL_TAIL %0h out of range of head %0h", tail, cpl_head));
        break;
      end
    end
    sb.sw_cpl_head = cpl_head;
    regs.wr(SMO_REG_CPL_HEAD, 32'(tail_register(cpl_head, cpl_log2)));
  endtask

  // irq is low in reset and whenever nothing is enabled
  task irq_monitor();
    forever begin
      @(posedge axil_vif.clk);
      if (axil_vif.irq && !irq_last) irq_rise_cycle = smo_tb_cycle;
      irq_last = axil_vif.irq;
      if (axil_vif.irq !== 1'b0 && (!axil_vif.rst_n || (irq_enable == 0 && smo_tb_cycle > irq_enable_cycle + 8)))
        smo_tb_fail(
            $sformatf(
            "irq is %b with IRQ_ENABLE %h, rst_n %b", axil_vif.irq, irq_enable, axil_vif.rst_n));
    end
  endtask

  // End of test: block idle, nothing pending, interrupt low
  task final_check(bit expect_idle = 1);
    bit [31:0] status;
    repeat (200) @(posedge axil_vif.clk);
    if (expect_idle) begin
      if (sb.pending.size() != 0)
        smo_tb_fail($sformatf("%0d jobs never completed", sb.pending.size()));
      regs.rd(SMO_REG_STATUS, status);
      if (status[0] != 1'b1 || status[3:2] != 2'd0)
        smo_tb_fail($sformatf("STATUS %08h at the end, expected idle", status));
    end
    service_enabled = 0;
    wait (!service_busy);
    service_once(0);
    repeat (4) @(posedge axil_vif.clk);
    if (axil_vif.irq !== 1'b0) smo_tb_fail("irq still high after the last IRQ_CLEAR");
    if (mem.rd_pending != 0 || mem.aw_q.size() != 0 || mem.b_q.size() != 0)
      smo_tb_fail("memory transactions still open at the end");
  endtask

  function void report_stats();
    smo_tb_note($sformatf(
                "stats: %0d reads (%0d beats), %0d writes (%0d beats), %0d bytes checked, %0d SINR stats, %0d entries",
                mem.reads_accepted,
                mem.read_beats,
                mem.writes_accepted,
                mem.write_beats,
                sb.bytes_checked,
                sb.stats_total,
                sb.entries_written
                ));
  endfunction
endclass
