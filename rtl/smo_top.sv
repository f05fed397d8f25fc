// Sotkamo-MIMO top level. The job queue turns descriptors into PRB commands, the read DMA and tile unit feed
// channel and IQ tiles to the sequencer, which forms and applies the MMSE weights on the complex-MAC array with the
// factorization unit, and the demapper and write DMA put LLRs and reports back in memory. The precoder build adds
// smo_prec, which normalizes the downlink weights and turns the transposed apply's port sums into grid bursts.
module smo_top
  import smo_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [SMO_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [SMO_AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [SMO_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    output logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [SMO_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [SMO_AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic irq,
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
    input logic [SMO_AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp
);

  logic rst_sync_n;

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
  logic jobq_ldl_cfg_valid;
  logic jobq_ldl_cfg_ready;
  smo_job_cfg_t jobq_ldl_cfg;
  logic jobq_sinr_cfg_valid;
  logic jobq_sinr_cfg_ready;
  smo_rpt_cfg_t jobq_sinr_cfg;
  logic jobq_wr_cpl_valid;
  logic jobq_wr_cpl_ready;
  smo_cpl_wr_t jobq_wr_cpl;
  logic wr_jobq_cpl_resp_valid;
  logic wr_jobq_cpl_resp;
  logic wr_jobq_done_valid;
  smo_job_done_t wr_jobq_done;
  logic seq_jobq_array_busy;
  logic rd_tile_data_valid;
  logic rd_tile_data_ready;
  smo_rd_data_t rd_tile_data;
  smo_chan_tile_t [1:0] tile_seq_chan;
  logic seq_tile_chan_rd_en;
  logic seq_tile_chan_rd_buf;
  logic [SMO_LAYER_W-1:0] seq_tile_chan_rd_col;
  logic [1:0] seq_tile_chan_rd_word;
  smo_word8_t tile_seq_chan_rd_data;
  logic seq_tile_chan_wr_en;
  logic seq_tile_chan_wr_buf;
  logic [SMO_LAYER_W-1:0] seq_tile_chan_wr_col;
  logic [1:0] seq_tile_chan_wr_word;
  smo_word8_t seq_tile_chan_wr_data;
  logic seq_tile_chan_release;
  logic seq_tile_chan_release_buf;
  logic tile_seq_iq_valid;
  logic tile_seq_iq_ready;
  smo_iq_word_t tile_seq_iq;
  logic seq_ldl_gram_valid;
  logic seq_ldl_gram_ready;
  smo_gram_t seq_ldl_gram;
  logic ldl_seq_minv_valid;
  logic ldl_seq_minv_ready;
  smo_minv_row_t ldl_seq_minv;
  logic ldl_seq_whiten_valid;
  logic ldl_seq_whiten_ready;
  smo_whiten_t ldl_seq_whiten;
  smo_cmac_pkg::smo_cmac_op_t seq_cmac_op;
  smo_cmac_pkg::smo_cmac_res_t cmac_seq_res;
  logic seq_demap_valid;
  logic seq_demap_ready;
  smo_dm_in_t seq_demap;
  logic seq_wr_cmd_valid;
  logic seq_wr_cmd_ready;
  smo_prb_cmd_t seq_wr_cmd;
  logic ldl_sinr_stat_valid;
  logic ldl_sinr_stat_ready;
  smo_layer_stat_t ldl_sinr_stat;
  logic seq_ssor_gram_valid;
  logic seq_ssor_gram_ready;
  smo_gram_t seq_ssor_gram;
  logic ssor_seq_minv_valid;
  logic ssor_seq_minv_ready;
  smo_minv_row_t ssor_seq_minv;
  logic ssor_seq_op_valid;
  logic seq_ssor_op_ready;
  smo_cmac_pkg::smo_ssor_op_t ssor_seq_op;
  logic ssor_sinr_stat_valid;
  logic ssor_sinr_stat_ready;
  smo_layer_stat_t ssor_sinr_stat;
  logic ssor_ldl_req_valid;
  logic ssor_ldl_req_ready;
  smo_ldl_pkg::smo_scalar_req_t ssor_ldl_req;
  logic ldl_ssor_rsp_valid;
  smo_ldl_pkg::smo_scalar_rsp_t ldl_ssor_rsp;
  logic mux_sinr_stat_valid;
  logic mux_sinr_stat_ready;
  smo_layer_stat_t mux_sinr_stat;
  logic sinr_ldl_req_valid;
  logic sinr_ldl_req_ready;
  smo_ldl_pkg::smo_scalar_req_t sinr_ldl_req;
  logic ldl_sinr_rsp_valid;
  smo_ldl_pkg::smo_scalar_rsp_t ldl_sinr_rsp;
  logic demap_sinr_evm_valid;
  logic demap_sinr_evm_ready;
  smo_evm_t demap_sinr_evm;
  logic sinr_wr_rpt_valid;
  logic sinr_wr_rpt_ready;
  smo_rpt_wr_t sinr_wr_rpt;
  logic demap_wr_llr_valid;
  logic demap_wr_llr_ready;
  smo_llr_t demap_wr_llr;

  // Phase-2 links
  logic jobq_idft_cmd_valid;
  logic idft_jobq_cmd_ready;
  smo_tp_cmd_t jobq_idft_cmd;
  logic sinr_idft_scal_valid;
  logic idft_sinr_scal_ready;
  smo_tp_scal_t sinr_idft_scal;
  logic seq_idft_go_valid;
  logic idft_seq_go_ready;
  smo_tp_go_t seq_idft_go;
  logic idft_seq_busy;
  logic seq_idft_op_ready;
  smo_cmac_pkg::smo_cmac_op_t idft_seq_op;
  // The operation's own valid field is what smo_seq reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic idft_seq_op_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic idft_seq_sample_valid;
  logic seq_idft_sample_ready;
  smo_dm_in_t idft_seq_sample;
  logic idft_seq_done_valid;
  logic seq_idft_done_ready;
  smo_slot_t idft_seq_done;
  logic tile_idft_idle;
  logic idft_tile_own;
  logic idft_tile_rd_en;
  logic [7:0] idft_tile_rd_addr;
  smo_word8_t tile_idft_rd_data;
  logic idft_tile_wr_en;
  logic [7:0] idft_tile_wr_addr;
  smo_word8_t idft_tile_wr_data;
  logic idft_rd_scr_req_valid;
  logic idft_rd_scr_req_ready;
  smo_scr_rd_req_t idft_rd_scr_req;
  logic rd_idft_scr_beat_valid;
  logic rd_idft_scr_beat_ready;
  smo_scr_rd_beat_t rd_idft_scr_beat;
  logic idft_wr_grid_valid;
  logic idft_wr_grid_ready;
  smo_grid_beat_t idft_wr_grid;
  logic [SMO_SLOTS-1:0] wr_idft_p1_done;
  logic [SMO_SLOTS-1:0][SMO_TP_ACK_W-1:0] wr_idft_ack_beats;


  // Precoder links, unused in the uplink build
  /* verilator lint_off UNUSEDSIGNAL */
  logic seq_prec_norm_valid;
  logic seq_prec_norm_ready;
  smo_prec_norm_t seq_prec_norm;
  logic prec_seq_scale_valid;
  logic prec_seq_scale_ready;
  smo_prec_scale_t prec_seq_scale;
  logic seq_prec_out_valid;
  smo_prec_out_t seq_prec_out;
  logic prec_seq_credit;
  logic prec_seq_eoj_done;
  logic prec_ldl_req_valid;
  logic prec_ldl_req_ready;
  smo_ldl_pkg::smo_scalar_req_t prec_ldl_req;
  logic ldl_prec_rsp_valid;
  smo_ldl_pkg::smo_scalar_rsp_t ldl_prec_rsp;
  logic prec_wr_grid_valid;
  logic prec_wr_grid_ready;
  smo_grid_beat_t prec_wr_grid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset synchronizer
  smo_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Job queue and registers
  smo_jobq #(
      .PRECODER(PRECODER)
  ) u_jobq (
      .clk(clk),
      .rst_n(rst_sync_n),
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

  // Read DMA and reorder buffer
  smo_rd_dma #(
      .PRECODER(PRECODER)
  ) u_rd_dma (
      .clk(clk),
      .rst_n(rst_sync_n),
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

  // Tile gather
  smo_tile #(
      .PRECODER(PRECODER)
  ) u_tile (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rd_tile_data_valid(rd_tile_data_valid),
      .rd_tile_data_ready(rd_tile_data_ready),
      .rd_tile_data(rd_tile_data),
      .tile_seq_chan(tile_seq_chan),
      .seq_tile_chan_rd_en(seq_tile_chan_rd_en),
      .seq_tile_chan_rd_buf(seq_tile_chan_rd_buf),
      .seq_tile_chan_rd_col(seq_tile_chan_rd_col),
      .seq_tile_chan_rd_word(seq_tile_chan_rd_word),
      .tile_seq_chan_rd_data(tile_seq_chan_rd_data),
      .seq_tile_chan_wr_en(seq_tile_chan_wr_en),
      .seq_tile_chan_wr_buf(seq_tile_chan_wr_buf),
      .seq_tile_chan_wr_col(seq_tile_chan_wr_col),
      .seq_tile_chan_wr_word(seq_tile_chan_wr_word),
      .seq_tile_chan_wr_data(seq_tile_chan_wr_data),
      .seq_tile_chan_release(seq_tile_chan_release),
      .seq_tile_chan_release_buf(seq_tile_chan_release_buf),
      .tile_seq_iq_valid(tile_seq_iq_valid),
      .tile_seq_iq_ready(tile_seq_iq_ready),
      .tile_seq_iq(tile_seq_iq),
      .tile_idft_idle(tile_idft_idle),
      .idft_tile_own(idft_tile_own),
      .idft_tile_rd_en(idft_tile_rd_en),
      .idft_tile_rd_addr(idft_tile_rd_addr),
      .tile_idft_rd_data(tile_idft_rd_data),
      .idft_tile_wr_en(idft_tile_wr_en),
      .idft_tile_wr_addr(idft_tile_wr_addr),
      .idft_tile_wr_data(idft_tile_wr_data)
  );

  // Array sequencer
  smo_seq #(
      .PRECODER (PRECODER),
      .SSOR_PRBS(smo_ssor_pkg::SSOR_PRBS)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_sync_n),
      .tile_seq_chan(tile_seq_chan),
      .seq_tile_chan_rd_en(seq_tile_chan_rd_en),
      .seq_tile_chan_rd_buf(seq_tile_chan_rd_buf),
      .seq_tile_chan_rd_col(seq_tile_chan_rd_col),
      .seq_tile_chan_rd_word(seq_tile_chan_rd_word),
      .tile_seq_chan_rd_data(tile_seq_chan_rd_data),
      .seq_tile_chan_wr_en(seq_tile_chan_wr_en),
      .seq_tile_chan_wr_buf(seq_tile_chan_wr_buf),
      .seq_tile_chan_wr_col(seq_tile_chan_wr_col),
      .seq_tile_chan_wr_word(seq_tile_chan_wr_word),
      .seq_tile_chan_wr_data(seq_tile_chan_wr_data),
      .seq_tile_chan_release(seq_tile_chan_release),
      .seq_tile_chan_release_buf(seq_tile_chan_release_buf),
      .tile_seq_iq_valid(tile_seq_iq_valid),
      .tile_seq_iq_ready(tile_seq_iq_ready),
      .tile_seq_iq(tile_seq_iq),
      .seq_ldl_gram_valid(seq_ldl_gram_valid),
      .seq_ldl_gram_ready(seq_ldl_gram_ready),
      .seq_ldl_gram(seq_ldl_gram),
      .ldl_seq_minv_valid(ldl_seq_minv_valid),
      .ldl_seq_minv_ready(ldl_seq_minv_ready),
      .ldl_seq_minv(ldl_seq_minv),
      .ldl_seq_whiten_valid(ldl_seq_whiten_valid),
      .ldl_seq_whiten_ready(ldl_seq_whiten_ready),
      .ldl_seq_whiten(ldl_seq_whiten),
      .seq_ssor_gram_valid(seq_ssor_gram_valid),
      .seq_ssor_gram_ready(seq_ssor_gram_ready),
      .seq_ssor_gram(seq_ssor_gram),
      .ssor_seq_minv_valid(ssor_seq_minv_valid),
      .ssor_seq_minv_ready(ssor_seq_minv_ready),
      .ssor_seq_minv(ssor_seq_minv),
      .ssor_seq_op_valid(ssor_seq_op_valid),
      .seq_ssor_op_ready(seq_ssor_op_ready),
      .ssor_seq_op(ssor_seq_op),
      .seq_cmac_op(seq_cmac_op),
      .cmac_seq_res(cmac_seq_res),
      .seq_demap_valid(seq_demap_valid),
      .seq_demap_ready(seq_demap_ready),
      .seq_demap(seq_demap),
      .seq_wr_cmd_valid(seq_wr_cmd_valid),
      .seq_wr_cmd_ready(seq_wr_cmd_ready),
      .seq_wr_cmd(seq_wr_cmd),
      .seq_prec_norm_valid(seq_prec_norm_valid),
      .seq_prec_norm_ready(seq_prec_norm_ready),
      .seq_prec_norm(seq_prec_norm),
      .prec_seq_scale_valid(prec_seq_scale_valid),
      .prec_seq_scale_ready(prec_seq_scale_ready),
      .prec_seq_scale(prec_seq_scale),
      .seq_prec_out_valid(seq_prec_out_valid),
      .seq_prec_out(seq_prec_out),
      .prec_seq_credit(prec_seq_credit),
      .prec_seq_eoj_done(prec_seq_eoj_done),
      .seq_jobq_array_busy(seq_jobq_array_busy),
      .seq_idft_go_valid(seq_idft_go_valid),
      .idft_seq_go_ready(idft_seq_go_ready),
      .seq_idft_go(seq_idft_go),
      .idft_seq_busy(idft_seq_busy),
      .seq_idft_op_ready(seq_idft_op_ready),
      .idft_seq_op(idft_seq_op),
      .idft_seq_sample_valid(idft_seq_sample_valid),
      .seq_idft_sample_ready(seq_idft_sample_ready),
      .idft_seq_sample(idft_seq_sample),
      .idft_seq_done_valid(idft_seq_done_valid),
      .seq_idft_done_ready(seq_idft_done_ready),
      .idft_seq_done(idft_seq_done)
  );

  // Complex-MAC array
  smo_cmac #(
      .PRECODER(PRECODER)
  ) u_cmac (
      .clk(clk),
      .rst_n(rst_sync_n),
      .seq_cmac_op(seq_cmac_op),
      .cmac_seq_res(cmac_seq_res)
  );

  // Factorization and scalar path
  smo_ldl #(
      .PRECODER(PRECODER)
  ) u_ldl (
      .clk(clk),
      .rst_n(rst_sync_n),
      .jobq_ldl_cfg_valid(jobq_ldl_cfg_valid),
      .jobq_ldl_cfg_ready(jobq_ldl_cfg_ready),
      .jobq_ldl_cfg(jobq_ldl_cfg),
      .ldl_seq_whiten_valid(ldl_seq_whiten_valid),
      .ldl_seq_whiten_ready(ldl_seq_whiten_ready),
      .ldl_seq_whiten(ldl_seq_whiten),
      .seq_ldl_gram_valid(seq_ldl_gram_valid),
      .seq_ldl_gram_ready(seq_ldl_gram_ready),
      .seq_ldl_gram(seq_ldl_gram),
      .ldl_seq_minv_valid(ldl_seq_minv_valid),
      .ldl_seq_minv_ready(ldl_seq_minv_ready),
      .ldl_seq_minv(ldl_seq_minv),
      .ldl_sinr_stat_valid(ldl_sinr_stat_valid),
      .ldl_sinr_stat_ready(ldl_sinr_stat_ready),
      .ldl_sinr_stat(ldl_sinr_stat),
      .sinr_ldl_req_valid(sinr_ldl_req_valid),
      .sinr_ldl_req_ready(sinr_ldl_req_ready),
      .sinr_ldl_req(sinr_ldl_req),
      .ldl_sinr_rsp_valid(ldl_sinr_rsp_valid),
      .ldl_sinr_rsp(ldl_sinr_rsp),
      .ssor_ldl_req_valid(ssor_ldl_req_valid),
      .ssor_ldl_req_ready(ssor_ldl_req_ready),
      .ssor_ldl_req(ssor_ldl_req),
      .ldl_ssor_rsp_valid(ldl_ssor_rsp_valid),
      .ldl_ssor_rsp(ldl_ssor_rsp),
      .prec_ldl_req_valid(prec_ldl_req_valid),
      .prec_ldl_req_ready(prec_ldl_req_ready),
      .prec_ldl_req(prec_ldl_req),
      .ldl_prec_rsp_valid(ldl_prec_rsp_valid),
      .ldl_prec_rsp(ldl_prec_rsp)
  );

  // SSOR weight formation
  smo_ssor u_ssor (
      .clk(clk),
      .rst_n(rst_sync_n),
      .jobq_ldl_cfg_valid(jobq_ldl_cfg_valid),
      .jobq_ldl_cfg_ready(jobq_ldl_cfg_ready),
      .jobq_ldl_cfg(jobq_ldl_cfg),
      .seq_ssor_gram_valid(seq_ssor_gram_valid),
      .seq_ssor_gram_ready(seq_ssor_gram_ready),
      .seq_ssor_gram(seq_ssor_gram),
      .ssor_seq_op_valid(ssor_seq_op_valid),
      .seq_ssor_op_ready(seq_ssor_op_ready),
      .ssor_seq_op(ssor_seq_op),
      .cmac_seq_res(cmac_seq_res),
      .ssor_ldl_req_valid(ssor_ldl_req_valid),
      .ssor_ldl_req_ready(ssor_ldl_req_ready),
      .ssor_ldl_req(ssor_ldl_req),
      .ldl_ssor_rsp_valid(ldl_ssor_rsp_valid),
      .ldl_ssor_rsp(ldl_ssor_rsp),
      .ssor_seq_minv_valid(ssor_seq_minv_valid),
      .ssor_seq_minv_ready(ssor_seq_minv_ready),
      .ssor_seq_minv(ssor_seq_minv),
      .ssor_sinr_stat_valid(ssor_sinr_stat_valid),
      .ssor_sinr_stat_ready(ssor_sinr_stat_ready),
      .ssor_sinr_stat(ssor_sinr_stat)
  );

  // Statistics of both weight units into one stream
  smo_stat_mux u_stat_mux (
      .clk(clk),
      .rst_n(rst_sync_n),
      .ldl_sinr_stat_valid(ldl_sinr_stat_valid),
      .ldl_sinr_stat_ready(ldl_sinr_stat_ready),
      .ldl_sinr_stat(ldl_sinr_stat),
      .ssor_sinr_stat_valid(ssor_sinr_stat_valid),
      .ssor_sinr_stat_ready(ssor_sinr_stat_ready),
      .ssor_sinr_stat(ssor_sinr_stat),
      .mux_sinr_stat_valid(mux_sinr_stat_valid),
      .mux_sinr_stat_ready(mux_sinr_stat_ready),
      .mux_sinr_stat(mux_sinr_stat)
  );

  // SINR and reports
  smo_sinr u_sinr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .jobq_sinr_cfg_valid(jobq_sinr_cfg_valid),
      .jobq_sinr_cfg_ready(jobq_sinr_cfg_ready),
      .jobq_sinr_cfg(jobq_sinr_cfg),
      .ldl_sinr_stat_valid(mux_sinr_stat_valid),
      .ldl_sinr_stat_ready(mux_sinr_stat_ready),
      .ldl_sinr_stat(mux_sinr_stat),
      .demap_sinr_evm_valid(demap_sinr_evm_valid),
      .demap_sinr_evm_ready(demap_sinr_evm_ready),
      .demap_sinr_evm(demap_sinr_evm),
      .sinr_ldl_req_valid(sinr_ldl_req_valid),
      .sinr_ldl_req_ready(sinr_ldl_req_ready),
      .sinr_ldl_req(sinr_ldl_req),
      .ldl_sinr_rsp_valid(ldl_sinr_rsp_valid),
      .ldl_sinr_rsp(ldl_sinr_rsp),
      .sinr_wr_rpt_valid(sinr_wr_rpt_valid),
      .sinr_wr_rpt_ready(sinr_wr_rpt_ready),
      .sinr_wr_rpt(sinr_wr_rpt),
      .sinr_idft_scal_valid(sinr_idft_scal_valid),
      .idft_sinr_scal_ready(idft_sinr_scal_ready),
      .sinr_idft_scal(sinr_idft_scal)
  );

  // Phase 2 of transform-precoded UEs
  smo_idft u_idft (
      .clk(clk),
      .rst_n(rst_sync_n),
      .jobq_idft_cmd_valid(jobq_idft_cmd_valid),
      .idft_jobq_cmd_ready(idft_jobq_cmd_ready),
      .jobq_idft_cmd(jobq_idft_cmd),
      .sinr_idft_scal_valid(sinr_idft_scal_valid),
      .idft_sinr_scal_ready(idft_sinr_scal_ready),
      .sinr_idft_scal(sinr_idft_scal),
      .seq_idft_go_valid(seq_idft_go_valid),
      .idft_seq_go_ready(idft_seq_go_ready),
      .seq_idft_go(seq_idft_go),
      .idft_seq_op_valid(idft_seq_op_valid),
      .seq_idft_op_ready(seq_idft_op_ready),
      .idft_seq_op(idft_seq_op),
      .cmac_idft_res(cmac_seq_res),
      .idft_seq_busy(idft_seq_busy),
      .idft_seq_sample_valid(idft_seq_sample_valid),
      .seq_idft_sample_ready(seq_idft_sample_ready),
      .idft_seq_sample(idft_seq_sample),
      .idft_seq_done_valid(idft_seq_done_valid),
      .seq_idft_done_ready(seq_idft_done_ready),
      .idft_seq_done(idft_seq_done),
      .wr_idft_p1_done(wr_idft_p1_done),
      .wr_idft_ack_beats(wr_idft_ack_beats),
      .idft_wr_beat_valid(idft_wr_grid_valid),
      .wr_idft_beat_ready(idft_wr_grid_ready),
      .idft_wr_beat(idft_wr_grid),
      .idft_rd_req_valid(idft_rd_scr_req_valid),
      .rd_idft_req_ready(idft_rd_scr_req_ready),
      .idft_rd_req(idft_rd_scr_req),
      .rd_idft_beat_valid(rd_idft_scr_beat_valid),
      .idft_rd_beat_ready(rd_idft_scr_beat_ready),
      .rd_idft_beat(rd_idft_scr_beat),
      .idft_tile_own(idft_tile_own),
      .tile_idft_idle(tile_idft_idle),
      .idft_tile_rd_en(idft_tile_rd_en),
      .idft_tile_rd_addr(idft_tile_rd_addr),
      .tile_idft_rd_data(tile_idft_rd_data),
      .idft_tile_wr_en(idft_tile_wr_en),
      .idft_tile_wr_addr(idft_tile_wr_addr),
      .idft_tile_wr_data(idft_tile_wr_data)
  );

  // LLR demapper
  smo_demap u_demap (
      .clk(clk),
      .rst_n(rst_sync_n),
      .seq_demap_valid(seq_demap_valid),
      .seq_demap_ready(seq_demap_ready),
      .seq_demap(seq_demap),
      .demap_wr_llr_valid(demap_wr_llr_valid),
      .demap_wr_llr_ready(demap_wr_llr_ready),
      .demap_wr_llr(demap_wr_llr),
      .demap_sinr_evm_valid(demap_sinr_evm_valid),
      .demap_sinr_evm_ready(demap_sinr_evm_ready),
      .demap_sinr_evm(demap_sinr_evm)
  );

  // Write DMA
  smo_wr_dma #(
      .PRECODER(PRECODER)
  ) u_wr_dma (
      .clk(clk),
      .rst_n(rst_sync_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .seq_wr_cmd_valid(seq_wr_cmd_valid),
      .seq_wr_cmd_ready(seq_wr_cmd_ready),
      .seq_wr_cmd(seq_wr_cmd),
      .demap_wr_llr_valid(demap_wr_llr_valid),
      .demap_wr_llr_ready(demap_wr_llr_ready),
      .demap_wr_llr(demap_wr_llr),
      .sinr_wr_rpt_valid(sinr_wr_rpt_valid),
      .sinr_wr_rpt_ready(sinr_wr_rpt_ready),
      .sinr_wr_rpt(sinr_wr_rpt),
      .jobq_wr_cpl_valid(jobq_wr_cpl_valid),
      .jobq_wr_cpl_ready(jobq_wr_cpl_ready),
      .jobq_wr_cpl(jobq_wr_cpl),
      .prec_wr_grid_valid(prec_wr_grid_valid),
      .prec_wr_grid_ready(prec_wr_grid_ready),
      .prec_wr_grid(prec_wr_grid),
      .idft_wr_grid_valid(idft_wr_grid_valid),
      .idft_wr_grid_ready(idft_wr_grid_ready),
      .idft_wr_grid(idft_wr_grid),
      .wr_idft_p1_done(wr_idft_p1_done),
      .wr_idft_ack_beats(wr_idft_ack_beats),
      .wr_jobq_cpl_resp_valid(wr_jobq_cpl_resp_valid),
      .wr_jobq_cpl_resp(wr_jobq_cpl_resp),
      .wr_jobq_done_valid(wr_jobq_done_valid),
      .wr_jobq_done(wr_jobq_done)
  );

  // Downlink normalization, grid staging and bursts
  if (PRECODER) begin : g_prec
    smo_prec u_prec (
        .clk(clk),
        .rst_n(rst_sync_n),
        .jobq_ldl_cfg_valid(jobq_ldl_cfg_valid),
        .jobq_ldl_cfg_ready(jobq_ldl_cfg_ready),
        .jobq_ldl_cfg(jobq_ldl_cfg),
        .seq_prec_norm_valid(seq_prec_norm_valid),
        .seq_prec_norm_ready(seq_prec_norm_ready),
        .seq_prec_norm(seq_prec_norm),
        .prec_seq_scale_valid(prec_seq_scale_valid),
        .prec_seq_scale_ready(prec_seq_scale_ready),
        .prec_seq_scale(prec_seq_scale),
        .seq_prec_out_valid(seq_prec_out_valid),
        .seq_prec_out(seq_prec_out),
        .prec_seq_credit(prec_seq_credit),
        .prec_seq_eoj_done(prec_seq_eoj_done),
        .prec_ldl_req_valid(prec_ldl_req_valid),
        .prec_ldl_req_ready(prec_ldl_req_ready),
        .prec_ldl_req(prec_ldl_req),
        .ldl_prec_rsp_valid(ldl_prec_rsp_valid),
        .ldl_prec_rsp(ldl_prec_rsp),
        .prec_wr_grid_valid(prec_wr_grid_valid),
        .prec_wr_grid_ready(prec_wr_grid_ready),
        .prec_wr_grid(prec_wr_grid)
    );
  end else begin : g_no_prec
    assign seq_prec_norm_ready = 1'b0;
    assign prec_seq_scale_valid = 1'b0;
    assign prec_seq_scale = '0;
    assign prec_seq_credit = 1'b0;
    assign prec_seq_eoj_done = 1'b0;
    assign prec_ldl_req_valid = 1'b0;
    assign prec_ldl_req = '0;
    assign prec_wr_grid_valid = 1'b0;
    assign prec_wr_grid = '0;
  end

endmodule
