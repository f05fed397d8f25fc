// Placeholder body: ports only, outputs held at zero until the unit is written
module smo_seq
  import smo_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  smo_chan_tile_t [1:0] tile_seq_chan,
    output logic seq_tile_chan_rd_en,
    output logic seq_tile_chan_rd_buf,
    output logic [SMO_LAYER_W-1:0] seq_tile_chan_rd_col,
    output logic [1:0] seq_tile_chan_rd_word,
    input  smo_word8_t tile_seq_chan_rd_data,
    output logic seq_tile_chan_wr_en,
    output logic seq_tile_chan_wr_buf,
    output logic [SMO_LAYER_W-1:0] seq_tile_chan_wr_col,
    output logic [1:0] seq_tile_chan_wr_word,
    output smo_word8_t seq_tile_chan_wr_data,
    output logic seq_tile_chan_release,
    output logic seq_tile_chan_release_buf,
    input  logic tile_seq_iq_valid,
    output logic tile_seq_iq_ready,
    input  smo_iq_word_t tile_seq_iq,
    output logic seq_ldl_gram_valid,
    input  logic seq_ldl_gram_ready,
    output smo_gram_t seq_ldl_gram,
    input  logic ldl_seq_minv_valid,
    output logic ldl_seq_minv_ready,
    input  smo_minv_row_t ldl_seq_minv,
    input  logic ldl_seq_whiten_valid,
    output logic ldl_seq_whiten_ready,
    input  smo_whiten_t ldl_seq_whiten,
    output smo_cmac_pkg::smo_cmac_op_t seq_cmac_op,
    input  smo_cmac_pkg::smo_cmac_res_t cmac_seq_res,
    output logic seq_demap_valid,
    input  logic seq_demap_ready,
    output smo_dm_in_t seq_demap,
    output logic seq_wr_cmd_valid,
    input  logic seq_wr_cmd_ready,
    output smo_prb_cmd_t seq_wr_cmd,
    output logic seq_jobq_array_busy
);

  assign seq_tile_chan_rd_en = '0;
  assign seq_tile_chan_rd_buf = '0;
  assign seq_tile_chan_rd_col = '0;
  assign seq_tile_chan_rd_word = '0;
  assign seq_tile_chan_wr_en = '0;
  assign seq_tile_chan_wr_buf = '0;
  assign seq_tile_chan_wr_col = '0;
  assign seq_tile_chan_wr_word = '0;
  assign seq_tile_chan_wr_data = '0;
  assign seq_tile_chan_release = '0;
  assign seq_tile_chan_release_buf = '0;
  assign tile_seq_iq_ready = '0;
  assign seq_ldl_gram_valid = '0;
  assign seq_ldl_gram = '0;
  assign ldl_seq_minv_ready = '0;
  assign ldl_seq_whiten_ready = '0;
  assign seq_cmac_op = '0;
  assign seq_demap_valid = '0;
  assign seq_demap = '0;
  assign seq_wr_cmd_valid = '0;
  assign seq_wr_cmd = '0;
  assign seq_jobq_array_busy = '0;

endmodule
