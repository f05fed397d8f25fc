// Read DMA: plans channel and IQ reads from PRB commands, issues AXI4 read
// bursts on up to 32 IDs, and returns control and data beats in request
// order through a 320-beat reorder buffer. After a data read error of a job,
// no read of the job is raised any more, its remaining requests are dropped
// and its end-of-job marker reports it. In
// the precoder build a precoding PRB reads 6-beat layer-symbol tiles in place
// of its IQ tiles. The end-of-job of a transform-precoded job follows its
// scratch reads, whose beats go to smo_idft.
module smo_rd_dma
  import smo_pkg::*;
  import smo_rd_dma_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input logic clk,
    input logic rst_n,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [SMO_AXI_ID_W-1:0] m_axi_arid,
    output smo_addr_t m_axi_araddr,
    output logic [SMO_AXI_LEN_W-1:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic [3:0] m_axi_arqos,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [SMO_AXI_ID_W-1:0] m_axi_rid,
    input smo_beat_t m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic jobq_rd_ctl_req_valid,
    output logic jobq_rd_ctl_req_ready,
    input smo_rd_ctl_req_t jobq_rd_ctl_req,
    output logic rd_jobq_ctl_beat_valid,
    input logic rd_jobq_ctl_beat_ready,
    output smo_rd_ctl_beat_t rd_jobq_ctl_beat,
    input logic jobq_rd_cmd_valid,
    output logic jobq_rd_cmd_ready,
    input smo_prb_cmd_t jobq_rd_cmd,
    output logic rd_jobq_abort_valid,
    output smo_slot_t rd_jobq_abort,
    output logic rd_tile_data_valid,
    input logic rd_tile_data_ready,
    output smo_rd_data_t rd_tile_data,
    input logic idft_rd_scr_req_valid,
    output logic idft_rd_scr_req_ready,
    input smo_scr_rd_req_t idft_rd_scr_req,
    output logic rd_idft_scr_beat_valid,
    input logic rd_idft_scr_beat_ready,
    output smo_scr_rd_beat_t rd_idft_scr_beat
);

  // Command entries. The UE contexts have an array of their own, because
  // four whole commands (4,424 bits) are over the 4,096 bits that synthesis
  // takes for one inferred memory.
  localparam int unsigned STORE_UE_W = $bits(smo_ue_ctx_t) * SMO_GROUP_UES;
  localparam int unsigned STORE_CMD_W = $bits(smo_prb_cmd_t) - STORE_UE_W;

  logic          [     STORE_CMD_W-1:0] store_cmd_q              [RD_CMD_ENTRIES];
  logic          [      STORE_UE_W-1:0] store_ue_q               [RD_CMD_ENTRIES];
  logic          [  RD_CMD_ENTRIES-1:0] store_done_q;
  logic          [    RD_CMD_IDX_W-1:0] store_head_q;
  logic          [    RD_CMD_IDX_W-1:0] store_tail_q;
  logic          [      RD_CMD_IDX_W:0] store_count_q;
  logic                                 store_free;
  logic                                 store_retire;
  logic                                 plan_store_write;

  // Slot state
  logic          [       SMO_SLOTS-1:0] slot_busy_q;
  logic          [       SMO_SLOTS-1:0] slot_open_q;
  logic          [       SMO_SLOTS-1:0] slot_drop_q;
  smo_rd_gen_t   [       SMO_SLOTS-1:0] slot_generation_q;
  smo_rd_gen_t                          rob_top_err_generation;
  logic                                 plan_top_take_valid;
  smo_slot_t                            plan_top_take_slot;
  logic                                 plan_top_take_eoj;
  logic                                 plan_top_eoj_valid;
  smo_slot_t                            plan_top_eoj_slot;
  logic                                 rob_top_err_valid;
  smo_slot_t                            rob_top_err_slot;
  logic                                 err_new;

  // Internal streams
  logic                                 plan_issue_req_valid;
  logic                                 plan_issue_req_ready;
  smo_rd_req_t                          plan_issue_req;
  logic                                 issue_rob_meta_valid;
  logic                                 rob_issue_meta_ready;
  smo_rd_meta_t                         issue_rob_meta;
  logic                                 issue_rob_alloc_valid;
  smo_rd_alloc_t                        issue_rob_alloc;
  logic          [SMO_AXI_READ_IDS-1:0] rob_issue_id_busy;
  logic                                 rob_issue_release;
  logic                                 rob_issue_bad_valid;
  smo_slot_t                            rob_issue_bad_slot;
  smo_rd_gen_t                          rob_issue_bad_generation;
  logic                                 issue_rob_unread_valid;
  logic                                 rob_issue_unread_ready;
  logic          [    SMO_AXI_ID_W-1:0] issue_rob_unread_id;
  logic          [   SMO_AXI_LEN_W-1:0] issue_rob_unread_len;
  logic                                 rob_top_out_valid;
  logic                                 top_rob_out_ready;
  smo_rd_out_t                          rob_top_out;
  logic                                 out_ctl;
  smo_prb_cmd_t                         out_cmd;

  // Fixed burst attributes
  assign m_axi_arsize  = SMO_AXI_SIZE_BEAT;
  assign m_axi_arburst = SMO_AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = SMO_AXI_CACHE;
  assign m_axi_arprot  = '0;
  assign m_axi_arqos   = '0;

  smo_rd_dma_plan #(
      .PRECODER(PRECODER)
  ) u_plan (
      .clk(clk),
      .rst_n(rst_n),
      .jobq_rd_cmd_valid(jobq_rd_cmd_valid),
      .jobq_rd_cmd_ready(jobq_rd_cmd_ready),
      .jobq_rd_cmd(jobq_rd_cmd),
      .store_plan_free(store_free),
      .store_plan_idx(store_tail_q),
      .plan_store_write(plan_store_write),
      .top_plan_drop(slot_drop_q),
      .idft_rd_scr_req_valid(idft_rd_scr_req_valid),
      .idft_rd_scr_req_ready(idft_rd_scr_req_ready),
      .idft_rd_scr_req(idft_rd_scr_req),
      .plan_top_take_valid(plan_top_take_valid),
      .plan_top_take_slot(plan_top_take_slot),
      .plan_top_take_eoj(plan_top_take_eoj),
      .plan_top_eoj_valid(plan_top_eoj_valid),
      .plan_top_eoj_slot(plan_top_eoj_slot),
      .plan_issue_req_valid(plan_issue_req_valid),
      .plan_issue_req_ready(plan_issue_req_ready),
      .plan_issue_req(plan_issue_req)
  );

  smo_rd_dma_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .jobq_rd_ctl_req_valid(jobq_rd_ctl_req_valid),
      .jobq_rd_ctl_req_ready(jobq_rd_ctl_req_ready),
      .jobq_rd_ctl_req(jobq_rd_ctl_req),
      .plan_issue_req_valid(plan_issue_req_valid),
      .plan_issue_req_ready(plan_issue_req_ready),
      .plan_issue_req(plan_issue_req),
      .top_issue_drop(slot_drop_q),
      .top_issue_generation(slot_generation_q),
      .issue_rob_meta_valid(issue_rob_meta_valid),
      .rob_issue_meta_ready(rob_issue_meta_ready),
      .issue_rob_meta(issue_rob_meta),
      .issue_rob_alloc_valid(issue_rob_alloc_valid),
      .issue_rob_alloc(issue_rob_alloc),
      .rob_issue_id_busy(rob_issue_id_busy),
      .rob_issue_release(rob_issue_release),
      .rob_issue_bad_valid(rob_issue_bad_valid),
      .rob_issue_bad_slot(rob_issue_bad_slot),
      .rob_issue_bad_generation(rob_issue_bad_generation),
      .top_issue_eoj_valid(plan_top_eoj_valid),
      .top_issue_eoj_slot(plan_top_eoj_slot),
      .issue_rob_unread_valid(issue_rob_unread_valid),
      .rob_issue_unread_ready(rob_issue_unread_ready),
      .issue_rob_unread_id(issue_rob_unread_id),
      .issue_rob_unread_len(issue_rob_unread_len)
  );

  smo_rd_dma_rob u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .issue_rob_meta_valid(issue_rob_meta_valid),
      .rob_issue_meta_ready(rob_issue_meta_ready),
      .issue_rob_meta(issue_rob_meta),
      .issue_rob_alloc_valid(issue_rob_alloc_valid),
      .issue_rob_alloc(issue_rob_alloc),
      .rob_issue_id_busy(rob_issue_id_busy),
      .rob_issue_release(rob_issue_release),
      .rob_issue_bad_valid(rob_issue_bad_valid),
      .rob_issue_bad_slot(rob_issue_bad_slot),
      .rob_issue_bad_generation(rob_issue_bad_generation),
      .issue_rob_unread_valid(issue_rob_unread_valid),
      .rob_issue_unread_ready(rob_issue_unread_ready),
      .issue_rob_unread_id(issue_rob_unread_id),
      .issue_rob_unread_len(issue_rob_unread_len),
      .rob_top_err_valid(rob_top_err_valid),
      .rob_top_err_slot(rob_top_err_slot),
      .rob_top_err_generation(rob_top_err_generation),
      .rob_top_out_valid(rob_top_out_valid),
      .top_rob_out_ready(top_rob_out_ready),
      .rob_top_out(rob_top_out)
  );

  // Command entries are taken in command order and freed in that order.
  // An entry is marked done when the last item that names it leaves, and
  // the head skips over done entries.
  assign store_free   = store_count_q != (RD_CMD_IDX_W + 1)'(RD_CMD_ENTRIES);
  assign store_retire = store_count_q != '0 && store_done_q[store_head_q];

  always_ff @(posedge clk) begin
    if (plan_store_write) begin
      store_cmd_q[store_tail_q] <= jobq_rd_cmd[$bits(smo_prb_cmd_t)-1:STORE_UE_W];
      store_ue_q[store_tail_q]  <= jobq_rd_cmd.ue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_tail_q <= '0;
    end else if (plan_store_write) begin
      store_tail_q <= store_tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_head_q <= '0;
    end else if (store_retire) begin
      store_head_q <= store_head_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_count_q <= '0;
    end else if (plan_store_write != store_retire) begin
      store_count_q <= plan_store_write ? store_count_q + 1'b1 : store_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_done_q <= '0;
    end else begin
      if (store_retire) begin
        store_done_q[store_head_q] <= 1'b0;
      end
      if (rob_top_out_valid && top_rob_out_ready && rob_top_out.retire) begin
        store_done_q[rob_top_out.cmd_idx] <= 1'b1;
      end
    end
  end

  // Slot drop window. It opens at the first data read error of a job whose
  // end-of-job has not been planned yet, and closes when it is planned. The
  // abort goes out only while jobq may still send commands of the job.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
      slot_open_q <= '0;
    end else begin
      if (plan_top_eoj_valid) begin
        slot_busy_q[plan_top_eoj_slot] <= 1'b0;
      end
      // A job that reads scratch stays busy until its end-of-job is planned, even with no PRB
      if (plan_top_take_valid) begin
        if (plan_top_take_eoj) begin
          slot_open_q[plan_top_take_slot] <= 1'b0;
          if (jobq_rd_cmd.phase2) begin
            slot_busy_q[plan_top_take_slot] <= 1'b1;
          end
        end else begin
          slot_busy_q[plan_top_take_slot] <= 1'b1;
          slot_open_q[plan_top_take_slot] <= 1'b1;
        end
      end
    end
  end

  // Each planned end-of-job steps its slot's two-bit generation. A late bad
  // beat of one of the three jobs before on the same slot carries another
  // generation and is ignored here, and its own end-of-job still reports it.
  // smo_jobq reuses a slot only once its job has completed, but the unit
  // testbench starts jobs while older ones of the slot still read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_generation_q <= '0;
    end else if (plan_top_eoj_valid) begin
      slot_generation_q[plan_top_eoj_slot] <= slot_generation_q[plan_top_eoj_slot] + 1'b1;
    end
  end

  assign err_new = rob_top_err_valid && slot_busy_q[rob_top_err_slot]
      && rob_top_err_generation == slot_generation_q[rob_top_err_slot]
      && !slot_drop_q[rob_top_err_slot]
      && !(plan_top_eoj_valid && plan_top_eoj_slot == rob_top_err_slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_drop_q <= '0;
    end else begin
      if (err_new) begin
        slot_drop_q[rob_top_err_slot] <= 1'b1;
      end
      if (plan_top_eoj_valid) begin
        slot_drop_q[plan_top_eoj_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_jobq_abort_valid <= 1'b0;
      rd_jobq_abort <= '0;
    end else begin
      rd_jobq_abort_valid <= err_new && slot_open_q[rob_top_err_slot]
          && !(plan_top_take_valid && plan_top_take_eoj && plan_top_take_slot == rob_top_err_slot);
      rd_jobq_abort <= rob_top_err_slot;
    end
  end

  // Output steering: control beats to jobq, scratch beats to idft, the rest
  // to tile, silent markers are dropped here
  assign out_ctl = rd_kind_is_ctl(rob_top_out.kind);
  assign top_rob_out_ready = rob_top_out.silent
      || (out_ctl ? rd_jobq_ctl_beat_ready
                  : (rob_top_out.scr ? rd_idft_scr_beat_ready : rd_tile_data_ready));

  assign rd_idft_scr_beat_valid = rob_top_out_valid && !rob_top_out.silent && rob_top_out.scr;
  assign rd_idft_scr_beat.slot = rob_top_out.slot;
  assign rd_idft_scr_beat.err = rob_top_out.err;
  assign rd_idft_scr_beat.last = rob_top_out.last;
  assign rd_idft_scr_beat.data = rob_top_out.data;

  assign rd_jobq_ctl_beat_valid = rob_top_out_valid && !rob_top_out.silent && out_ctl;
  assign rd_jobq_ctl_beat.slot = rob_top_out.slot;
  assign rd_jobq_ctl_beat.kind = rob_top_out.kind;
  assign rd_jobq_ctl_beat.err = rob_top_out.err;
  assign rd_jobq_ctl_beat.last = rob_top_out.last;
  assign rd_jobq_ctl_beat.data = rob_top_out.data;

  always_comb begin
    out_cmd = {store_cmd_q[rob_top_out.cmd_idx], store_ue_q[rob_top_out.cmd_idx]};
    if (rob_top_out.read_error && out_cmd.eoj_status == SMO_ST_OK) begin
      out_cmd.eoj_status = SMO_ST_READ_ERROR;
    end
  end

  assign rd_tile_data_valid = rob_top_out_valid && !rob_top_out.silent && !out_ctl
      && !rob_top_out.scr;
  assign rd_tile_data.kind = rob_top_out.kind;
  assign rd_tile_data.err = rob_top_out.err;
  assign rd_tile_data.first = rob_top_out.first;
  assign rd_tile_data.last = rob_top_out.last;
  assign rd_tile_data.symbol = rob_top_out.symbol;
  assign rd_tile_data.data_symbol = rob_top_out.data_symbol;
  assign rd_tile_data.cmd = out_cmd;
  assign rd_tile_data.data = rob_top_out.data;

endmodule
