// Placeholder body: ports only, outputs held at zero until the unit is written
module smo_tile
  import smo_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic rd_tile_data_valid,
    output logic rd_tile_data_ready,
    input  smo_rd_data_t rd_tile_data,
    output smo_chan_tile_t [1:0] tile_seq_chan,
    input  logic seq_tile_chan_rd_en,
    input  logic seq_tile_chan_rd_buf,
    input  logic [SMO_LAYER_W-1:0] seq_tile_chan_rd_col,
    input  logic [1:0] seq_tile_chan_rd_word,
    output smo_word8_t tile_seq_chan_rd_data,
    input  logic seq_tile_chan_wr_en,
    input  logic seq_tile_chan_wr_buf,
    input  logic [SMO_LAYER_W-1:0] seq_tile_chan_wr_col,
    input  logic [1:0] seq_tile_chan_wr_word,
    input  smo_word8_t seq_tile_chan_wr_data,
    input  logic seq_tile_chan_release,
    input  logic seq_tile_chan_release_buf,
    output logic tile_seq_iq_valid,
    input  logic tile_seq_iq_ready,
    output smo_iq_word_t tile_seq_iq
);

  assign rd_tile_data_ready = '0;
  assign tile_seq_chan = '0;
  assign tile_seq_chan_rd_data = '0;
  assign tile_seq_iq_valid = '0;
  assign tile_seq_iq = '0;

endmodule
