// AXI4 write manager: LLR runs, report beats and completion entries.
// smo_wr_dma_pack stages each (PRB, data symbol) as word-aligned runs, smo_wr_dma_out sends every
// run as one burst (two at a 4 KiB boundary) with exact byte strobes, and here we count each
// slot's outstanding bursts through a FIFO of response tags. A job is reported done once its LLR
// end-of-job item, its report done item and every response of its slot have arrived. The precoder
// build adds grid bursts from smo_prec, which are written as they come and counted like runs.
// Transform-precoded jobs add phase-1 pieces, smo_idft's intermediate-area bursts and LLR runs of
// time samples through smo_wr_dma_tp, and we tell smo_idft when phase 1 has landed and how many
// intermediate beats have their responses.
module smo_wr_dma
  import smo_pkg::*;
  import smo_wr_dma_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input logic clk,
    input logic rst_n,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [SMO_AXI_ID_W-1:0] m_axi_awid,
    output smo_addr_t m_axi_awaddr,
    output logic [SMO_AXI_LEN_W-1:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic [3:0] m_axi_awqos,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output smo_beat_t m_axi_wdata,
    output smo_strb_t m_axi_wstrb,
    output logic m_axi_wlast,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    // Writes use ID 0 only, and BRESP bit 0 (exclusive okay) does not change the outcome
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [SMO_AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic seq_wr_cmd_valid,
    output logic seq_wr_cmd_ready,
    input smo_prb_cmd_t seq_wr_cmd,
    input logic demap_wr_llr_valid,
    output logic demap_wr_llr_ready,
    input smo_llr_t demap_wr_llr,
    input logic sinr_wr_rpt_valid,
    output logic sinr_wr_rpt_ready,
    input smo_rpt_wr_t sinr_wr_rpt,
    input logic jobq_wr_cpl_valid,
    output logic jobq_wr_cpl_ready,
    input smo_cpl_wr_t jobq_wr_cpl,
    input logic prec_wr_grid_valid,
    output logic prec_wr_grid_ready,
    input smo_grid_beat_t prec_wr_grid,
    input logic idft_wr_grid_valid,
    output logic idft_wr_grid_ready,
    input smo_grid_beat_t idft_wr_grid,
    output logic [SMO_SLOTS-1:0] wr_idft_p1_done,
    output logic [SMO_SLOTS-1:0][SMO_TP_ACK_W-1:0] wr_idft_ack_beats,
    output logic wr_jobq_cpl_resp_valid,
    output logic wr_jobq_cpl_resp,
    output logic wr_jobq_done_valid,
    output smo_job_done_t wr_jobq_done
);

  localparam int unsigned AW_DEPTH = 4;
  localparam int unsigned W_DEPTH = 4;
  localparam int unsigned TOK_DEPTH = 4;
  localparam int unsigned CTX_DEPTH = 2;
  localparam int unsigned TAG_DEPTH = SMO_AXI_MAX_WRITES;
  localparam int unsigned OUT_CNT_W = $clog2(SMO_AXI_MAX_WRITES + 1);
  localparam int unsigned AHEAD_W = 4;

  typedef struct packed {
    smo_addr_t addr;
    logic [SMO_AXI_LEN_W-1:0] len;
  } aw_entry_t;

  typedef struct packed {
    smo_beat_t data;
    smo_strb_t strb;
    logic last;
  } w_entry_t;

  typedef struct packed {
    logic idft;
    logic [TAG_BEATS_W-1:0] beats_m1;
    logic cpl;
    smo_slot_t slot;
  } tag_t;

  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // LLR input slice
  logic llr_valid;
  logic llr_ready;
  smo_llr_t llr;

  smo_skid #(
      .WIDTH($bits(smo_llr_t))
  ) u_llr_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(demap_wr_llr_valid),
      .in_ready(demap_wr_llr_ready),
      .in_data(demap_wr_llr),
      .out_valid(llr_valid),
      .out_ready(llr_ready),
      .out_data(llr)
  );

  // Packer
  logic cmd_ready;
  logic ctx_in_valid;
  logic ctx_in_ready;
  wr_ctx_t ctx_in;
  logic tok_in_valid;
  logic tok_in_ready;
  wr_tok_t tok_in;
  logic stage_wr_en;
  logic [STAGE_ADDR_W-1:0] stage_wr_addr;
  smo_beat_t stage_wr_data;
  stage_ptr_t free_ptr;
  logic piece_valid;
  logic piece_ready;
  wr_piece_t piece;
  logic tp_item_valid;
  logic tp_item_ready;
  logic tp_idle;

  assign seq_wr_cmd_ready = cmd_ready && run_q;

  smo_wr_dma_pack u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .seq_wr_cmd_valid(seq_wr_cmd_valid && run_q),
      .seq_wr_cmd_ready(cmd_ready),
      .seq_wr_cmd(seq_wr_cmd),
      .llr_valid(llr_valid),
      .llr_ready(llr_ready),
      .llr(llr),
      .ctx_valid(ctx_in_valid),
      .ctx_ready(ctx_in_ready),
      .ctx(ctx_in),
      .tok_valid(tok_in_valid),
      .tok_ready(tok_in_ready),
      .tok(tok_in),
      .stage_wr_en(stage_wr_en),
      .stage_wr_addr(stage_wr_addr),
      .stage_wr_data(stage_wr_data),
      .free_ptr(free_ptr),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .tp_item_valid(tp_item_valid),
      .tp_item_ready(tp_item_ready),
      .tp_idle(tp_idle)
  );

  // TP writer, which also passes the grid bursts on
  logic xb_valid;
  logic xb_ready;
  wr_xb_t xb;
  logic p1_mark_valid;
  smo_slot_t p1_mark_slot;
  logic prec_ready;
  logic idft_ready;

  assign prec_wr_grid_ready = prec_ready && run_q;
  assign idft_wr_grid_ready = idft_ready && run_q;

  smo_wr_dma_tp #(
      .PRECODER(PRECODER)
  ) u_tp (
      .clk(clk),
      .rst_n(rst_n),
      .item_valid(tp_item_valid),
      .item_ready(tp_item_ready),
      .item(llr),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .idft_wr_grid_valid(idft_wr_grid_valid && run_q),
      .idft_wr_grid_ready(idft_ready),
      .idft_wr_grid(idft_wr_grid),
      .prec_wr_grid_valid(prec_wr_grid_valid && run_q),
      .prec_wr_grid_ready(prec_ready),
      .prec_wr_grid(prec_wr_grid),
      .xb_valid(xb_valid),
      .xb_ready(xb_ready),
      .xb(xb),
      .p1_mark_valid(p1_mark_valid),
      .p1_mark_slot(p1_mark_slot),
      .idle(tp_idle)
  );

  // Contexts and tokens between the packer and the writer
  logic ctx_valid;
  logic ctx_ready;
  wr_ctx_t ctx;
  logic tok_valid;
  logic tok_ready;
  wr_tok_t tok;
  // FIFO counts and some ready flags are only read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(CTX_DEPTH+1)-1:0] ctx_count;
  logic [$clog2(TOK_DEPTH+1)-1:0] tok_count;
  /* verilator lint_on UNUSEDSIGNAL */

  smo_fifo #(
      .WIDTH($bits(wr_ctx_t)),
      .DEPTH(CTX_DEPTH)
  ) u_ctx_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ctx_in_valid),
      .in_ready(ctx_in_ready),
      .in_data(ctx_in),
      .out_valid(ctx_valid),
      .out_ready(ctx_ready),
      .out_data(ctx),
      .count(ctx_count)
  );

  smo_fifo #(
      .WIDTH($bits(wr_tok_t)),
      .DEPTH(TOK_DEPTH)
  ) u_tok_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tok_in_valid),
      .in_ready(tok_in_ready),
      .in_data(tok_in),
      .out_valid(tok_valid),
      .out_ready(tok_ready),
      .out_data(tok),
      .count(tok_count)
  );

  // Staging
  logic stage_rd_en;
  logic [STAGE_ADDR_W-1:0] stage_rd_addr;
  smo_beat_t stage_rd_data;

  smo_ram_1r1w #(
      .WIDTH(SMO_AXI_DATA_W),
      .DEPTH(STAGE_WORDS)
  ) u_stage (
      .clk(clk),
      .wr_en(stage_wr_en),
      .wr_addr(stage_wr_addr),
      .wr_data(stage_wr_data),
      .rd_en(stage_rd_en),
      .rd_addr(stage_rd_addr),
      .rd_data(stage_rd_data)
  );

  // Writer
  logic aw_push;
  logic aw_room;
  aw_entry_t aw_in;
  logic tag_push;
  logic tag_room;
  tag_t tag_in;
  logic w_push;
  logic w_room;
  w_entry_t w_in;
  logic llr_eoj_valid;
  smo_slot_t llr_eoj_slot;
  smo_status_e llr_eoj_status;
  logic rpt_done_valid;
  smo_slot_t rpt_done_slot;
  logic llr_bytes_valid;
  smo_slot_t llr_bytes_slot;
  logic [RUN_BYTES_W-1:0] llr_bytes;
  logic rpt_ready;
  logic cpl_ready;

  assign sinr_wr_rpt_ready = rpt_ready && run_q;
  assign jobq_wr_cpl_ready = cpl_ready && run_q;

  smo_wr_dma_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .tok_valid(tok_valid),
      .tok_ready(tok_ready),
      .tok(tok),
      .ctx_valid(ctx_valid),
      .ctx_ready(ctx_ready),
      .ctx(ctx),
      .stage_rd_en(stage_rd_en),
      .stage_rd_addr(stage_rd_addr),
      .stage_rd_data(stage_rd_data),
      .free_ptr(free_ptr),
      .sinr_wr_rpt_valid(sinr_wr_rpt_valid && run_q),
      .sinr_wr_rpt_ready(rpt_ready),
      .sinr_wr_rpt(sinr_wr_rpt),
      .jobq_wr_cpl_valid(jobq_wr_cpl_valid && run_q),
      .jobq_wr_cpl_ready(cpl_ready),
      .jobq_wr_cpl(jobq_wr_cpl),
      .xb_valid(xb_valid),
      .xb_ready(xb_ready),
      .xb(xb),
      .aw_push(aw_push),
      .aw_room(aw_room),
      .aw_addr(aw_in.addr),
      .aw_len(aw_in.len),
      .tag_push(tag_push),
      .tag_room(tag_room),
      .tag_cpl(tag_in.cpl),
      .tag_slot(tag_in.slot),
      .tag_idft(tag_in.idft),
      .tag_beats_m1(tag_in.beats_m1),
      .w_push(w_push),
      .w_room(w_room),
      .w_data(w_in.data),
      .w_strb(w_in.strb),
      .w_last(w_in.last),
      .llr_eoj_valid(llr_eoj_valid),
      .llr_eoj_slot(llr_eoj_slot),
      .llr_eoj_status(llr_eoj_status),
      .rpt_done_valid(rpt_done_valid),
      .rpt_done_slot(rpt_done_slot),
      .llr_bytes_valid(llr_bytes_valid),
      .llr_bytes_slot(llr_bytes_slot),
      .llr_bytes(llr_bytes)
  );

  // AW, W and response tag queues
  logic aw_valid;
  aw_entry_t aw_out;
  logic w_valid;
  logic w_ready;
  w_entry_t w_out;
  logic [$clog2(W_DEPTH+1)-1:0] w_count;
  logic tag_pop;
  tag_t tag_out;
  logic aw_fifo_ready;
  logic tag_fifo_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(AW_DEPTH+1)-1:0] aw_count;
  logic tag_valid;
  logic [$clog2(TAG_DEPTH+1)-1:0] tag_count;
  logic w_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Room checks leave space for the beat still in flight from staging
  assign aw_room  = aw_fifo_ready;
  assign tag_room = tag_fifo_ready;
  assign w_room   = 32'(w_count) + 2 <= W_DEPTH;

  smo_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_push),
      .in_ready(aw_fifo_ready),
      .in_data(aw_in),
      .out_valid(aw_valid),
      .out_ready(m_axi_awready),
      .out_data(aw_out),
      .count(aw_count)
  );

  smo_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(w_push),
      .in_ready(w_fifo_ready),
      .in_data(w_in),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data(w_out),
      .count(w_count)
  );

  smo_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tag_push),
      .in_ready(tag_fifo_ready),
      .in_data(tag_in),
      .out_valid(tag_valid),
      .out_ready(tag_pop),
      .out_data(tag_out),
      .count(tag_count)
  );

  // AXI write address
  assign m_axi_awvalid = aw_valid;
  assign m_axi_awid = '0;
  assign m_axi_awaddr = aw_out.addr;
  assign m_axi_awlen = aw_out.len;
  assign m_axi_awsize = SMO_AXI_SIZE_BEAT;
  assign m_axi_awburst = SMO_AXI_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = SMO_AXI_CACHE;
  assign m_axi_awprot = '0;
  assign m_axi_awqos = '0;

  // AXI write data: a burst's first beat waits until its address has gone out
  logic [AHEAD_W-1:0] aw_ahead_q;
  logic in_burst_q;
  logic aw_fire;
  logic w_fire;
  logic w_start;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign m_axi_wvalid = w_valid && (in_burst_q || aw_ahead_q != '0);
  assign w_ready = m_axi_wready && (in_burst_q || aw_ahead_q != '0);
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign w_start = w_fire && !in_burst_q;
  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = w_out.strb;
  assign m_axi_wlast = w_out.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead_q <= '0;
    end else if (aw_fire != w_start) begin
      aw_ahead_q <= aw_fire ? aw_ahead_q + 1'b1 : aw_ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_burst_q <= 1'b0;
    end else if (w_fire) begin
      in_burst_q <= !m_axi_wlast;
    end
  end

  // Write responses return in AW order
  assign m_axi_bready = run_q;
  assign tag_pop = m_axi_bvalid && m_axi_bready;

  logic b_error;
  assign b_error = m_axi_bresp[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_jobq_cpl_resp_valid <= 1'b0;
      wr_jobq_cpl_resp <= 1'b0;
    end else begin
      wr_jobq_cpl_resp_valid <= tag_pop && tag_out.cpl;
      wr_jobq_cpl_resp <= tag_pop && tag_out.cpl && b_error;
    end
  end

  // Per-slot job accounting
  logic [SMO_SLOTS-1:0][OUT_CNT_W-1:0] outstanding_q;
  logic [SMO_SLOTS-1:0] llr_eoj_q;
  logic [SMO_SLOTS-1:0] rpt_done_q;
  logic [SMO_SLOTS-1:0] wr_error_q;
  smo_status_e [SMO_SLOTS-1:0] eoj_status_q;
  logic [SMO_SLOTS-1:0][31:0] llr_bytes_q;
  logic [SMO_SLOTS-1:0] p1_seen_q;
  logic [SMO_SLOTS-1:0][OUT_CNT_W-1:0] p1_wait_q;
  logic [SMO_SLOTS-1:0][SMO_TP_ACK_W-1:0] ack_beats_q;
  logic [SMO_SLOTS-1:0] slot_done;
  logic done_go;
  smo_slot_t done_slot;

  always_comb begin
    done_go   = 1'b0;
    done_slot = '0;
    for (int s = SMO_SLOTS - 1; s >= 0; s--) begin
      slot_done[s] = llr_eoj_q[s] && rpt_done_q[s] && outstanding_q[s] == '0;
      if (slot_done[s]) begin
        done_go   = 1'b1;
        done_slot = smo_slot_t'(s);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      llr_eoj_q <= '0;
      rpt_done_q <= '0;
      wr_error_q <= '0;
      eoj_status_q <= '{default: SMO_ST_OK};
      llr_bytes_q <= '0;
    end else begin
      for (int s = 0; s < SMO_SLOTS; s++) begin
        logic issue;
        logic retire;
        logic finish;
        logic eoj_in;
        logic rpt_in;
        logic bytes_in;
        issue = tag_push && !tag_in.cpl && tag_in.slot == smo_slot_t'(s);
        retire = tag_pop && !tag_out.cpl && tag_out.slot == smo_slot_t'(s);
        finish = done_go && done_slot == smo_slot_t'(s);
        eoj_in = llr_eoj_valid && llr_eoj_slot == smo_slot_t'(s);
        rpt_in = rpt_done_valid && rpt_done_slot == smo_slot_t'(s);
        bytes_in = llr_bytes_valid && llr_bytes_slot == smo_slot_t'(s);
        if (issue != retire) begin
          outstanding_q[s] <= issue ? outstanding_q[s] + 1'b1 : outstanding_q[s] - 1'b1;
        end

        // A finishing job's state is dropped, and an item of the slot that
        // arrives in the same cycle starts the next job
        llr_eoj_q[s]  <= (llr_eoj_q[s] && !finish) || eoj_in;
        rpt_done_q[s] <= (rpt_done_q[s] && !finish) || rpt_in;
        wr_error_q[s] <= (wr_error_q[s] && !finish) || (retire && b_error);
        if (eoj_in) begin
          eoj_status_q[s] <= llr_eoj_status;
        end
        if (finish || bytes_in) begin
          llr_bytes_q[s] <= (finish ? '0 : llr_bytes_q[s]) + (bytes_in ? 32'(llr_bytes) : '0);
        end
      end
    end
  end

  // Phase 1 has landed once every write issued before the end-of-phase-1 mark has its response.
  // Responses come in issue order, so we count the slot's writes outstanding at the mark down.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_seen_q   <= '0;
      p1_wait_q   <= '0;
      ack_beats_q <= '0;
    end else begin
      for (int s = 0; s < SMO_SLOTS; s++) begin
        logic issue;
        logic retire;
        logic finish;
        logic mark;
        issue  = tag_push && !tag_in.cpl && tag_in.slot == smo_slot_t'(s);
        retire = tag_pop && !tag_out.cpl && tag_out.slot == smo_slot_t'(s);
        finish = done_go && done_slot == smo_slot_t'(s);
        mark   = p1_mark_valid && p1_mark_slot == smo_slot_t'(s);
        if (mark) begin
          p1_seen_q[s] <= 1'b1;
          p1_wait_q[s] <= outstanding_q[s] + OUT_CNT_W'(issue) - OUT_CNT_W'(retire);
        end else begin
          if (finish) begin
            p1_seen_q[s] <= 1'b0;
          end
          if (retire && p1_wait_q[s] != '0) begin
            p1_wait_q[s] <= p1_wait_q[s] - 1'b1;
          end
        end
        if (finish) begin
          ack_beats_q[s] <= '0;
        end else if (retire && tag_out.idft) begin
          ack_beats_q[s] <= ack_beats_q[s] + SMO_TP_ACK_W'(tag_out.beats_m1) + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SMO_SLOTS; s++) begin
      wr_idft_p1_done[s] = p1_seen_q[s] && p1_wait_q[s] == '0;
    end
  end

  assign wr_idft_ack_beats = ack_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_jobq_done_valid <= 1'b0;
      wr_jobq_done <= '0;
    end else begin
      wr_jobq_done_valid <= done_go;
      if (done_go) begin
        wr_jobq_done.slot <= done_slot;
        wr_jobq_done.llr_bytes <= llr_bytes_q[done_slot];
        wr_jobq_done.status <= (eoj_status_q[done_slot] == SMO_ST_OK && wr_error_q[done_slot])
            ? SMO_ST_WRITE_ERROR : eoj_status_q[done_slot];
      end
    end
  end

endmodule
