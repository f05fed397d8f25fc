// Samplers of the cover points inside the units, bound to each unit beside its checker

// A reset that falls while the unit was busy in the cycle before. The edge is the testbench's reset, because
// a unit's own reset may reach it later than the reset of the units that feed it.
module smo_tb_cover_reset #(
    parameter int UNIT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic busy
);
  logic tb_rst_n;
  logic busy_q;
  logic running_q;

  assign tb_rst_n = tb_top.axil.rst_n;

  always @(posedge clk) begin
    busy_q <= tb_rst_n && rst_n && busy;
    running_q <= tb_rst_n;
  end

  always @(negedge tb_rst_n) begin
    if (running_q === 1'b1 && busy_q === 1'b1)
      smo_tb_pkg::smo_tb_cov().reset_busy(smo_tb_pkg::smo_tb_unit_e'(UNIT));
  end
endmodule

module smo_tb_cover_jobq (
    input logic clk,
    input logic rst_n
);
  smo_tb_cover_reset #(
      .UNIT(smo_tb_pkg::SMO_TB_UNIT_JOBQ)
  ) u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .busy (!smo_jobq.core_idle)
  );
endmodule

module smo_tb_cover_rd_dma
  import smo_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  int beats;
  int ids;

  assign beats = SMO_ROB_BEATS - int'(smo_rd_dma.u_issue.rob_free_q);
  assign ids   = $countones(smo_rd_dma.rob_issue_id_busy);

  always @(posedge clk) begin
    if (rst_n === 1'b1) smo_tb_pkg::smo_tb_cov().read_buffer(beats, ids);
  end

  smo_tb_cover_reset #(
      .UNIT(smo_tb_pkg::SMO_TB_UNIT_RD_DMA)
  ) u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .busy (beats != 0 || smo_rd_dma.store_count_q != '0)
  );
endmodule

module smo_tb_cover_tile (
    input logic clk,
    input logic rst_n
);
  smo_tb_cover_reset #(
      .UNIT(smo_tb_pkg::SMO_TB_UNIT_TILE)
  ) u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .busy (smo_tile.chan_valid_q != '0 || smo_tile.chan_fill_q || smo_tile.tile_seq_iq_valid)
  );
endmodule

// The sequencer also reports the array busy, which stands for smo_cmac. Its precoding credits exist only in
// the precoder build.
module smo_tb_cover_seq #(
    parameter bit PRECODER = 1'b0
) (
    input logic clk,
    input logic rst_n
);
  always @(posedge clk) begin
    if (PRECODER && rst_n === 1'b1)
      smo_tb_pkg::smo_tb_cov().precode_credit(int'(smo_seq.credits_q));
  end

  smo_tb_cover_reset #(
      .UNIT(smo_tb_pkg::SMO_TB_UNIT_SEQ)
  ) u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .busy (smo_seq.apply_active_q || smo_seq.seq_ldl_gram_valid || smo_seq.seq_demap_valid)
  );

  smo_tb_cover_reset #(
      .UNIT(smo_tb_pkg::SMO_TB_UNIT_CMAC)
  ) u_reset_cmac (
      .clk  (clk),
      .rst_n(rst_n),
      .busy (smo_seq.seq_jobq_array_busy)
  );
endmodule

// Pivot floor, unreliable pivot and gain cap, at the reciprocal stage the checker also watches
module smo_tb_cover_ldl
  import smo_ldl_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  logic [31:0] pivot_floor;
  logic        pivot_test;
  logic        pivot_floored;
  logic        gain_test;

  assign pivot_floor = smo_ldl.prb_precode_q ? smo_ldl.prb_floor_q : 32'h3F80_0000;
  assign pivot_test = smo_ldl.recip_pre_q == LDL_PRE_FLOOR;
  assign pivot_floored = smo_ldl.recip_src_q[31] || smo_ldl.recip_src_q[30:0] < pivot_floor[30:0];
  assign gain_test = smo_ldl.recip_pre_q == LDL_PRE_CLAMP;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (pivot_test && pivot_floored)
        smo_tb_pkg::smo_tb_cov().ldl_limit(smo_ldl.prb_precode_q ? 1 : 0);
      if (pivot_test && smo_ldl.recip_unreliable) smo_tb_pkg::smo_tb_cov().ldl_limit(2);
      if (gain_test && smo_ldl.recip_overgain) smo_tb_pkg::smo_tb_cov().ldl_limit(3);
    end
  end

  smo_tb_cover_reset #(
      .UNIT(smo_tb_pkg::SMO_TB_UNIT_LDL)
  ) u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .busy (smo_ldl.in_flight_q != '0 || smo_ldl.seq_ldl_gram_valid || smo_ldl.ldl_seq_minv_valid)
  );
endmodule

module smo_tb_cover_ssor (
    input logic clk,
    input logic rst_n
);
  smo_tb_cover_reset #(
      .UNIT(smo_tb_pkg::SMO_TB_UNIT_SSOR)
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .busy (smo_ssor.u_scalar.pending_q != '0 || smo_ssor.seq_ssor_gram_valid ||
             smo_ssor.ssor_seq_op_valid || smo_ssor.ssor_seq_minv_valid)
  );
endmodule

// An LLR at +-127 among the bits of its lane's modulation
module smo_tb_cover_demap
  import smo_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  always @(posedge clk) begin
    if (rst_n === 1'b1 && smo_demap.demap_wr_llr_valid && smo_demap.demap_wr_llr_ready &&
        !smo_demap.demap_wr_llr.eoj) begin
      for (int lane = 0; lane < 2; lane++) begin
        smo_llr_lane_t item;
        bit saturated;
        item = smo_demap.demap_wr_llr.lane[lane];
        saturated = 0;
        for (int b = 0; b < 2 * (int'(item.mod) + 1); b++)
        if (item.llr[b] == 8'sd127 || item.llr[b] == -8'sd127) saturated = 1;
        if (item.valid && saturated) smo_tb_pkg::smo_tb_cov().llr_saturated(int'(item.mod));
      end
    end
  end

  smo_tb_cover_reset #(
      .UNIT(smo_tb_pkg::SMO_TB_UNIT_DEMAP)
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .busy(smo_demap.stage_valid_q != '0 || smo_demap.llr_count != '0 || smo_demap.evm_count != '0)
  );
endmodule

module smo_tb_cover_sinr (
    input logic clk,
    input logic rst_n
);
  smo_tb_cover_reset #(
      .UNIT(smo_tb_pkg::SMO_TB_UNIT_SINR)
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .busy (smo_sinr.queue_valid_q != '0 || smo_sinr.slot_report_q != '0 || smo_sinr.slot_adding ||
             smo_sinr.ldl_sinr_stat_valid || smo_sinr.demap_sinr_evm_valid || smo_sinr.sinr_ldl_req_valid ||
             smo_sinr.sinr_wr_rpt_valid)
  );
endmodule

module smo_tb_cover_wr_dma (
    input logic clk,
    input logic rst_n
);
  always @(posedge clk) begin
    if (rst_n === 1'b1) smo_tb_pkg::smo_tb_cov().write_credit(int'(smo_wr_dma.tag_count));
  end

  smo_tb_cover_reset #(
      .UNIT(smo_tb_pkg::SMO_TB_UNIT_WR_DMA)
  ) u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .busy (smo_wr_dma.tag_count != '0 || smo_wr_dma.in_burst_q)
  );
endmodule

module smo_tb_cover_prec (
    input logic clk,
    input logic rst_n
);
  smo_tb_cover_reset #(
      .UNIT(smo_tb_pkg::SMO_TB_UNIT_PREC)
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .busy (smo_prec.u_grid.runs_pending_q != '0 || smo_prec.seq_prec_out_valid || smo_prec.prec_wr_grid_valid ||
             smo_prec.seq_prec_norm_valid || smo_prec.prec_ldl_req_valid)
  );
endmodule

// First register read and write after each reset, and whether it came in the first cycle
module smo_tb_cover_regs (
    smo_tb_axil_if axil
);
  int unsigned cycles_q;
  bit read_seen_q;
  bit write_seen_q;

  always @(posedge axil.clk or negedge axil.rst_n) begin
    if (!axil.rst_n) begin
      cycles_q <= 0;
      read_seen_q <= 0;
      write_seen_q <= 0;
    end else begin
      cycles_q <= cycles_q + 1;
      if (!read_seen_q && axil.arvalid) begin
        read_seen_q <= 1;
        smo_tb_pkg::smo_tb_cov().first_access(0, cycles_q == 0);
      end
      if (!write_seen_q && (axil.awvalid || axil.wvalid)) begin
        write_seen_q <= 1;
        smo_tb_pkg::smo_tb_cov().first_access(1, cycles_q == 0);
      end
    end
  end
endmodule

bind smo_jobq smo_tb_cover_jobq u_cover (
    .clk  (clk),
    .rst_n(rst_n)
);
bind smo_rd_dma smo_tb_cover_rd_dma u_cover (
    .clk  (clk),
    .rst_n(rst_n)
);
bind smo_tile smo_tb_cover_tile u_cover (
    .clk  (clk),
    .rst_n(rst_n)
);
bind smo_seq smo_tb_cover_seq #(
    .PRECODER(PRECODER)
) u_cover (
    .clk  (clk),
    .rst_n(rst_n)
);
bind smo_ldl smo_tb_cover_ldl u_cover (
    .clk  (clk),
    .rst_n(rst_n)
);
bind smo_ssor smo_tb_cover_ssor u_cover (
    .clk  (clk),
    .rst_n(rst_n)
);
bind smo_demap smo_tb_cover_demap u_cover (
    .clk  (clk),
    .rst_n(rst_n)
);
bind smo_sinr smo_tb_cover_sinr u_cover (
    .clk  (clk),
    .rst_n(rst_n)
);
bind smo_wr_dma smo_tb_cover_wr_dma u_cover (
    .clk  (clk),
    .rst_n(rst_n)
);
bind smo_prec smo_tb_cover_prec u_cover (
    .clk  (clk),
    .rst_n(rst_n)
);
