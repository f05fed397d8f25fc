// Burst issue: merges control reads and planned requests into one ordered
// request stream, splits each request into bursts of at most one tile that
// stay inside a 4 KiB page, and issues a burst only when a read ID is free and
// all its beats are reserved in the reorder buffer. A data burst of a job
// with a bad beat is not raised on AR any more but handed to the reorder
// buffer, which fills its reserved beats as bad ones.
module smo_rd_dma_issue
  import smo_pkg::*;
  import smo_rd_dma_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    output logic                                   m_axi_arvalid,
    input  logic                                   m_axi_arready,
    output logic            [    SMO_AXI_ID_W-1:0] m_axi_arid,
    output smo_addr_t                              m_axi_araddr,
    output logic            [   SMO_AXI_LEN_W-1:0] m_axi_arlen,
    input  logic                                   jobq_rd_ctl_req_valid,
    output logic                                   jobq_rd_ctl_req_ready,
    input  smo_rd_ctl_req_t                        jobq_rd_ctl_req,
    input  logic                                   plan_issue_req_valid,
    output logic                                   plan_issue_req_ready,
    input  smo_rd_req_t                            plan_issue_req,
    input  logic            [       SMO_SLOTS-1:0] top_issue_drop,
    input  smo_rd_gen_t     [       SMO_SLOTS-1:0] top_issue_generation,
    output logic                                   issue_rob_meta_valid,
    input  logic                                   rob_issue_meta_ready,
    output smo_rd_meta_t                           issue_rob_meta,
    output logic                                   issue_rob_alloc_valid,
    output smo_rd_alloc_t                          issue_rob_alloc,
    input  logic            [SMO_AXI_READ_IDS-1:0] rob_issue_id_busy,
    input  logic                                   rob_issue_release,
    input  logic                                   rob_issue_bad_valid,
    input  smo_slot_t                              rob_issue_bad_slot,
    input  smo_rd_gen_t                            rob_issue_bad_generation,
    input  logic                                   top_issue_eoj_valid,
    input  smo_slot_t                              top_issue_eoj_slot,
    output logic                                   issue_rob_unread_valid,
    input  logic                                   rob_issue_unread_ready,
    output logic            [    SMO_AXI_ID_W-1:0] issue_rob_unread_id,
    output logic            [   SMO_AXI_LEN_W-1:0] issue_rob_unread_len
);

  localparam logic [RD_ROB_CNT_W-1:0] ROB_BEATS = RD_ROB_CNT_W'(SMO_ROB_BEATS);
  localparam logic [RD_BEATS_W-1:0] MAX_BURST = RD_BEATS_W'(RD_MAX_BURST);
  localparam int unsigned BAD_FLAGS = SMO_SLOTS << RD_GEN_W;

  logic                             load_free;
  logic                             plan_dropped;
  logic                             plan_push;
  logic                             plan_burst;
  smo_rd_req_t                      ctl_req;
  smo_rd_req_t                      load_req;
  logic                             load_push;
  logic                             load_burst;

  logic                             cur_valid_q;
  logic        [RD_BEAT_ADDR_W-1:0] cur_addr_q;
  logic        [    RD_BEATS_W-1:0] cur_remain_q;
  smo_slot_t                        cur_slot_q;
  logic                             cur_data_q;
  smo_rd_gen_t                      cur_generation_q;

  logic        [      RD_BEATS_W:0] page_left;
  logic        [ RD_PAGE_BEATS_W:0] cur_offset_sum;
  logic        [RD_BEAT_ADDR_W-1:0] cur_addr_step;
  logic        [    RD_BEATS_W-1:0] burst_len;
  logic                             id_avail;
  logic        [  SMO_AXI_ID_W-1:0] id_free;
  logic                             ar_free;
  logic                             skid_valid_q;
  logic        [  SMO_AXI_ID_W-1:0] skid_id_q;
  logic        [RD_BEAT_ADDR_W-1:0] skid_addr_q;
  logic        [ SMO_AXI_LEN_W-1:0] skid_len_q;
  smo_slot_t                        skid_slot_q;
  logic                             skid_data_q;
  smo_rd_gen_t                      skid_generation_q;
  logic                             skid_bad_q;
  logic        [     BAD_FLAGS-1:0] bad_seen_q;
  smo_rd_gen_t                      eoj_next_generation;
  logic                             cur_bad;
  logic                             skid_bad;
  logic                             skid_bad_known;
  logic                             fire_ar;
  logic                             skid_ar;
  logic                             skid_unread;
  logic                             fire;
  logic        [  RD_ROB_IDX_W-1:0] rob_tail_q;
  logic        [    RD_ROB_IDX_W:0] rob_tail_sum;
  logic        [  RD_ROB_CNT_W-1:0] rob_free_q;
  logic                             release_q;

  // Control read as a request
  always_comb begin
    ctl_req = '0;
    ctl_req.meta.kind = jobq_rd_ctl_req.kind;
    ctl_req.meta.slot = jobq_rd_ctl_req.slot;
    ctl_req.meta.beats = RD_BEATS_W'(jobq_rd_ctl_req.beats_m1) + 1'b1;
    ctl_req.addr = jobq_rd_ctl_req.addr[SMO_AXI_ADDR_W-1:6];
  end

  // Request intake, control reads first. A request is taken whole, so a
  // request that has started is finished even after a read error of its
  // slot. Data requests of a dropped slot that have not started are thrown
  // away here, and only their command-entry release is kept.
  assign load_free = !cur_valid_q && rob_issue_meta_ready;
  assign jobq_rd_ctl_req_ready = load_free;
  assign plan_issue_req_ready = load_free && !jobq_rd_ctl_req_valid;

  // The planned request is judged from registers alone, and the control
  // valid comes in only at the last gate and the select. A control read
  // always has beats.
  always_comb begin
    plan_dropped = rd_kind_is_data(plan_issue_req.meta.kind) &&
        top_issue_drop[plan_issue_req.meta.slot];
    load_req = plan_issue_req;
    if (plan_dropped) begin
      load_req.meta.silent = 1'b1;
      load_req.meta.beats  = '0;
    end
    if (jobq_rd_ctl_req_valid) begin
      load_req = ctl_req;
    end
  end

  assign plan_push = plan_issue_req_valid && !(plan_dropped && !plan_issue_req.meta.retire);
  assign plan_burst = plan_issue_req_valid && !plan_dropped && plan_issue_req.meta.beats != '0;
  assign load_push = load_free && (jobq_rd_ctl_req_valid || plan_push);
  assign load_burst = load_free && (jobq_rd_ctl_req_valid || plan_burst);

  assign issue_rob_meta_valid = load_push;
  assign issue_rob_meta = load_req.meta;

  // Burst length: the rest of the request, one tile, or up to the page end
  assign page_left = (RD_BEATS_W + 1)'(64) - (RD_BEATS_W + 1)'(cur_addr_q[RD_PAGE_BEATS_W-1:0]);

  always_comb begin
    burst_len = cur_remain_q;
    if (burst_len > MAX_BURST) begin
      burst_len = MAX_BURST;
    end
    if ((RD_BEATS_W + 1)'(burst_len) > page_left) begin
      burst_len = RD_BEATS_W'(page_left);
    end
  end

  // Lowest free read ID
  always_comb begin
    id_avail = 1'b0;
    id_free  = '0;
    for (int id = SMO_AXI_READ_IDS - 1; id >= 0; id--) begin
      if (!rob_issue_id_busy[id]) begin
        id_avail = 1'b1;
        id_free  = SMO_AXI_ID_W'(id);
      end
    end
  end

  // A burst goes out while the skid register is empty, so arready reaches
  // only the address registers and not the reservations behind fire
  assign ar_free = !m_axi_arvalid || m_axi_arready;
  assign fire = cur_valid_q && id_avail && !skid_valid_q && RD_ROB_CNT_W'(burst_len) <= rob_free_q;

  // Jobs with a bad beat, per slot and generation. The bad beat is seen on
  // the R port itself, so no burst of its job is raised from the edge that
  // takes it. A generation is cleared when the end-of-job before it is
  // planned, for the slot's next job. By then every request of the job
  // with that generation has left the current request, and a burst of it
  // in the skid register keeps its own flag.
  assign eoj_next_generation = top_issue_generation[top_issue_eoj_slot] + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_seen_q <= '0;
    end else begin
      if (rob_issue_bad_valid) begin
        bad_seen_q[{rob_issue_bad_slot, rob_issue_bad_generation}] <= 1'b1;
      end
      if (top_issue_eoj_valid) begin
        bad_seen_q[{top_issue_eoj_slot, eoj_next_generation}] <= 1'b0;
      end
    end
  end

  assign cur_bad = cur_data_q && (bad_seen_q[{cur_slot_q, cur_generation_q}]
      || (rob_issue_bad_valid && rob_issue_bad_slot == cur_slot_q
          && rob_issue_bad_generation == cur_generation_q));
  assign skid_bad_known = skid_data_q && (skid_bad_q || bad_seen_q[{skid_slot_q, skid_generation_q}]);
  assign skid_bad = skid_bad_known || (skid_data_q && rob_issue_bad_valid
      && rob_issue_bad_slot == skid_slot_q && rob_issue_bad_generation == skid_generation_q);

  // A bad job's burst waits in the skid register until the reorder buffer
  // takes it in place of the memory. The handover looks at registers only,
  // to keep the R port out of the reorder buffer's unread counter.
  assign fire_ar = fire && ar_free && !cur_bad;
  assign skid_ar = skid_valid_q && ar_free && !skid_bad;
  assign skid_unread = skid_valid_q && skid_bad_known && rob_issue_unread_ready;

  assign issue_rob_unread_valid = skid_unread;
  assign issue_rob_unread_id = skid_id_q;
  assign issue_rob_unread_len = skid_len_q;

  // Address step: a burst is shorter than a page, so the page number only
  // takes the carry of the offset sum, from an increment made beside it
  assign cur_offset_sum = {1'b0, cur_addr_q[RD_PAGE_BEATS_W-1:0]}
      + (RD_PAGE_BEATS_W + 1)'(burst_len);
  assign cur_addr_step[RD_PAGE_BEATS_W-1:0] = cur_offset_sum[RD_PAGE_BEATS_W-1:0];
  assign cur_addr_step[RD_BEAT_ADDR_W-1:RD_PAGE_BEATS_W] = cur_offset_sum[RD_PAGE_BEATS_W]
      ? cur_addr_q[RD_BEAT_ADDR_W-1:RD_PAGE_BEATS_W] + 1'b1
      : cur_addr_q[RD_BEAT_ADDR_W-1:RD_PAGE_BEATS_W];

  // Current request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (load_burst) begin
      cur_valid_q <= 1'b1;
    end else if (fire && burst_len == cur_remain_q) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_addr_q <= '0;
      cur_remain_q <= '0;
      cur_slot_q <= '0;
      cur_data_q <= 1'b0;
      cur_generation_q <= '0;
    end else if (load_burst) begin
      cur_addr_q <= load_req.addr;
      cur_remain_q <= load_req.meta.beats;
      cur_slot_q <= load_req.meta.slot;
      cur_data_q <= rd_kind_is_data(load_req.meta.kind);
      cur_generation_q <= top_issue_generation[load_req.meta.slot];
    end else if (fire) begin
      cur_addr_q   <= cur_addr_step;
      cur_remain_q <= cur_remain_q - burst_len;
    end
  end

  // Reorder buffer reservation
  assign rob_tail_sum = {1'b0, rob_tail_q} + (RD_ROB_IDX_W + 1)'(burst_len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_tail_q <= '0;
    end else if (fire) begin
      rob_tail_q <= rob_tail_sum >= (RD_ROB_IDX_W + 1)'(SMO_ROB_BEATS)
          ? RD_ROB_IDX_W'(rob_tail_sum - (RD_ROB_IDX_W + 1)'(SMO_ROB_BEATS))
          : RD_ROB_IDX_W'(rob_tail_sum);
    end
  end

  // A released slot is counted free one cycle late, which keeps the
  // release decision out of this adder's path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= rob_issue_release;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_free_q <= ROB_BEATS;
    end else if (fire || release_q) begin
      rob_free_q <= rob_free_q - (fire ? RD_ROB_CNT_W'(burst_len) : '0) + RD_ROB_CNT_W'(release_q);
    end
  end

  assign issue_rob_alloc_valid = fire;
  assign issue_rob_alloc.id = id_free;
  assign issue_rob_alloc.rob_ptr = rob_tail_q;
  assign issue_rob_alloc.slot = cur_slot_q;
  assign issue_rob_alloc.data = cur_data_q;
  assign issue_rob_alloc.generation = cur_generation_q;

  // Address channel register and its skid register. A burst that fires
  // while the address register is held waits in the skid register, and
  // goes out before any later burst.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
    end else if (ar_free) begin
      m_axi_arvalid <= skid_ar || fire_ar;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
      skid_bad_q   <= 1'b0;
    end else if (skid_valid_q) begin
      skid_valid_q <= !(skid_ar || skid_unread);
      skid_bad_q   <= skid_bad;
    end else begin
      skid_valid_q <= fire && !fire_ar;
      skid_bad_q   <= cur_bad;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arid   <= '0;
      m_axi_araddr <= '0;
      m_axi_arlen  <= '0;
    end else if (ar_free && skid_valid_q) begin
      m_axi_arid   <= skid_id_q;
      m_axi_araddr <= {skid_addr_q, 6'b0};
      m_axi_arlen  <= skid_len_q;
    end else if (ar_free && fire) begin
      m_axi_arid   <= id_free;
      m_axi_araddr <= {cur_addr_q, 6'b0};
      m_axi_arlen  <= SMO_AXI_LEN_W'(burst_len - 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_id_q   <= '0;
      skid_addr_q <= '0;
      skid_len_q  <= '0;
    end else if (fire) begin
      skid_id_q   <= id_free;
      skid_addr_q <= cur_addr_q;
      skid_len_q  <= SMO_AXI_LEN_W'(burst_len - 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_slot_q       <= '0;
      skid_data_q       <= 1'b0;
      skid_generation_q <= '0;
    end else if (fire) begin
      skid_slot_q       <= cur_slot_q;
      skid_data_q       <= cur_data_q;
      skid_generation_q <= cur_generation_q;
    end
  end

endmodule
