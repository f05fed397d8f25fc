// Stand-in for smo_tile in gate-level runs of its unit testbench: the routed netlist, renamed
// smo_tile_netlist, under the RTL name and ports, with checks of unknown outputs
module smo_tile
  import smo_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic rd_tile_data_valid,
    output logic rd_tile_data_ready,
    input smo_rd_data_t rd_tile_data,
    output smo_chan_tile_t [1:0] tile_seq_chan,
    input logic seq_tile_chan_rd_en,
    input logic seq_tile_chan_rd_buf,
    input logic [SMO_LAYER_W-1:0] seq_tile_chan_rd_col,
    input logic [1:0] seq_tile_chan_rd_word,
    output smo_word8_t tile_seq_chan_rd_data,
    input logic seq_tile_chan_wr_en,
    input logic seq_tile_chan_wr_buf,
    input logic [SMO_LAYER_W-1:0] seq_tile_chan_wr_col,
    input logic [1:0] seq_tile_chan_wr_word,
    input smo_word8_t seq_tile_chan_wr_data,
    input logic seq_tile_chan_release,
    input logic seq_tile_chan_release_buf,
    output logic tile_seq_iq_valid,
    input logic tile_seq_iq_ready,
    output smo_iq_word_t tile_seq_iq,
    output logic tile_idft_idle,
    input logic idft_tile_own = 1'b0,
    input logic idft_tile_rd_en = 1'b0,
    input logic [7:0] idft_tile_rd_addr = '0,
    output smo_word8_t tile_idft_rd_data,
    input logic idft_tile_wr_en = 1'b0,
    input logic [7:0] idft_tile_wr_addr = '0,
    input smo_word8_t idft_tile_wr_data = '0
);

  // The netlist holds one build only
  initial begin
    if (PRECODER != `SMO_GATE_PRECODER) begin
      smo_chk_pkg::failed();
      $error("gate: testbench build PRECODER=%0d, netlist build PRECODER=%0d", PRECODER,
             `SMO_GATE_PRECODER);
    end
  end

  smo_tile_netlist u_netlist (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rd_tile_data_valid       (rd_tile_data_valid),
      .rd_tile_data_ready       (rd_tile_data_ready),
      .rd_tile_data             (rd_tile_data),
      .tile_seq_chan            (tile_seq_chan),
      .seq_tile_chan_rd_en      (seq_tile_chan_rd_en),
      .seq_tile_chan_rd_buf     (seq_tile_chan_rd_buf),
      .seq_tile_chan_rd_col     (seq_tile_chan_rd_col),
      .seq_tile_chan_rd_word    (seq_tile_chan_rd_word),
      .tile_seq_chan_rd_data    (tile_seq_chan_rd_data),
      .seq_tile_chan_wr_en      (seq_tile_chan_wr_en),
      .seq_tile_chan_wr_buf     (seq_tile_chan_wr_buf),
      .seq_tile_chan_wr_col     (seq_tile_chan_wr_col),
      .seq_tile_chan_wr_word    (seq_tile_chan_wr_word),
      .seq_tile_chan_wr_data    (seq_tile_chan_wr_data),
      .seq_tile_chan_release    (seq_tile_chan_release),
      .seq_tile_chan_release_buf(seq_tile_chan_release_buf),
      .tile_seq_iq_valid        (tile_seq_iq_valid),
      .tile_seq_iq_ready        (tile_seq_iq_ready),
      .tile_seq_iq              (tile_seq_iq),
      .tile_idft_idle           (tile_idft_idle),
      .idft_tile_own            (idft_tile_own),
      .idft_tile_rd_en          (idft_tile_rd_en),
      .idft_tile_rd_addr        (idft_tile_rd_addr),
      .tile_idft_rd_data        (tile_idft_rd_data),
      .idft_tile_wr_en          (idft_tile_wr_en),
      .idft_tile_wr_addr        (idft_tile_wr_addr),
      .idft_tile_wr_data        (idft_tile_wr_data)
  );

  wire [4:0] controls = {
    rd_tile_data_ready,
    tile_seq_chan[1].valid,
    tile_seq_chan[0].valid,
    tile_seq_iq_valid,
    tile_idft_idle
  };

  wire [1:0] chan_status_unknown = {
    $isunknown({tile_seq_chan[1].err, tile_seq_chan[1].exponent}),
    $isunknown({tile_seq_chan[0].err, tile_seq_chan[0].exponent})
  };
  wire iq_flags_unknown = $isunknown({tile_seq_iq.eoj, tile_seq_iq.slot, tile_seq_iq.last});
  wire iq_tags_unknown = $isunknown(
      {
        tile_seq_iq.err,
        tile_seq_iq.prb,
        tile_seq_iq.symbol,
        tile_seq_iq.data_symbol,
        tile_seq_iq.last_symbol,
        tile_seq_iq.re,
        tile_seq_iq.word,
        tile_seq_iq.exponent
      }
  );

  logic reset_seen = 1'b0;
  longint unsigned cycles_checked = 0;
  longint unsigned reset_cycles = 0;

  // Checks from the edge after the first one in reset
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    if (reset_seen) begin
      cycles_checked <= cycles_checked + 1;
      if (rst_n !== 1'b1) reset_cycles <= reset_cycles + 1;
      if ($isunknown(controls)) begin
        smo_chk_pkg::failed();
        $error("gate: control outputs %b unknown at check cycle %0d (reset %b)", controls,
               cycles_checked, rst_n);
      end
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (tile_seq_chan[buffer].valid && chan_status_unknown[buffer]) begin
          smo_chk_pkg::failed();
          $error("gate: unknown status of channel buffer %0d", buffer);
        end
      end
      if (tile_seq_iq_valid && iq_flags_unknown) begin
        smo_chk_pkg::failed();
        $error("gate: unknown eoj, slot or last on an IQ word");
      end
      if (tile_seq_iq_valid && tile_seq_iq.eoj === 1'b0 && iq_tags_unknown) begin
        smo_chk_pkg::failed();
        $error("gate: unknown tags on an IQ word");
      end
    end
  end

  final begin
    $display("gate: control outputs checked in %0d cycles, %0d of them in reset", cycles_checked,
             reset_cycles);
  end

endmodule
