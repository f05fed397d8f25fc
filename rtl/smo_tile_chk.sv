// Assertions for smo_tile, attached by the bind statement at the end
module smo_tile_chk
  import smo_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 rd_tile_data_valid,
    input logic                 rd_tile_data_ready,
    input smo_rd_data_t         rd_tile_data,
    input smo_chan_tile_t [1:0] tile_seq_chan,
    input logic                 seq_tile_chan_rd_en,
    input logic                 seq_tile_chan_rd_buf,
    input logic                 seq_tile_chan_wr_en,
    input logic                 seq_tile_chan_wr_buf,
    input logic                 seq_tile_chan_release,
    input logic                 seq_tile_chan_release_buf,
    input logic                 tile_seq_iq_valid,
    input logic                 tile_seq_iq_ready,
    input smo_iq_word_t         tile_seq_iq,
    input logic                 in_valid,
    input smo_rd_data_t         in_beat,
    input logic                 chan_fill_q,
    input logic           [1:0] chan_valid_q,
    input logic                 iq_done,
    input logic                 eoj_take,
    input logic                 last_symbol,
    input logic                 out_push_s1,
    input logic                 out_in_ready,
    input logic                 tile_idft_idle,
    input logic                 idft_tile_own,
    input logic                 idft_tile_rd_en,
    input logic           [7:0] idft_tile_rd_addr,
    input logic                 idft_tile_wr_en,
    input logic           [7:0] idft_tile_wr_addr
);

  localparam int unsigned TAG_W = 1 + SMO_PRB_W;

  // Fill order of the channel buffers
  logic chan_expect_q;
  logic [1:0][TAG_W-1:0] chan_tag_q;
  logic [1:0] chan_iq_seen_q;
  logic [1:0] chan_valid_prev_q;
  logic [1:0] chan_rise;
  logic [TAG_W-1:0] in_tag;
  logic [SMO_RE_W-1:0] iq_re_q;
  logic [1:0] iq_word_q;

  assign in_tag = {in_beat.cmd.slot, in_beat.cmd.prb};
  assign chan_rise = chan_valid_q & ~chan_valid_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_valid_prev_q <= '0;
    end else begin
      chan_valid_prev_q <= chan_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_expect_q <= 1'b0;
      chan_tag_q <= '0;
      chan_iq_seen_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if ((iq_done && last_symbol && in_tag == chan_tag_q[b])
            || (eoj_take && in_beat.cmd.slot == chan_tag_q[b][TAG_W-1])) begin
          chan_iq_seen_q[b] <= 1'b1;
        end
      end
      for (int b = 0; b < 2; b++) begin
        if (chan_rise[b]) begin
          chan_expect_q <= !chan_expect_q;
          chan_tag_q[b] <= {tile_seq_chan[b].cmd.slot, tile_seq_chan[b].cmd.prb};
          chan_iq_seen_q[b] <= 1'b0;
        end
      end
    end
  end

  // IQ word position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_re_q   <= '0;
      iq_word_q <= '0;
    end else if (tile_seq_iq_valid && tile_seq_iq_ready && !tile_seq_iq.eoj) begin
      iq_word_q <= iq_word_q + 1'b1;
      if (tile_seq_iq.last) begin
        iq_re_q   <= '0;
        iq_word_q <= '0;
      end else if (iq_word_q == 2'd3) begin
        iq_re_q <= iq_re_q + 1'b1;
      end
    end
  end

  // Streams hold until taken
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_tile_data_valid && !rd_tile_data_ready |=> rd_tile_data_valid && $stable(
      rd_tile_data
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end
  a_iq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_seq_iq_valid && !tile_seq_iq_ready |=> tile_seq_iq_valid && $stable(
      tile_seq_iq
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !rd_tile_data_ready && !tile_seq_iq_valid
      && !tile_seq_chan[0].valid && !tile_seq_chan[1].valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end

  // Seq uses only buffers that hold a tile
  a_read_valid_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_tile_chan_rd_en |-> tile_seq_chan[seq_tile_chan_rd_buf].valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end
  a_write_valid_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_tile_chan_wr_en |-> tile_seq_chan[seq_tile_chan_wr_buf].valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end
  a_release_valid_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_tile_chan_release |-> tile_seq_chan[seq_tile_chan_release_buf].valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end

  // Channel buffers fill alternately from buffer 0
  a_chan_alternate_0 :
  assert property (@(posedge clk) disable iff (!rst_n) chan_rise[0] |-> !chan_expect_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end
  a_chan_alternate_1 :
  assert property (@(posedge clk) disable iff (!rst_n) chan_rise[1] |-> chan_expect_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end
  a_chan_fill_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_rise == '0 |-> chan_fill_q == chan_expect_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end

  // A channel tile waits for its buffer only while that buffer holds a PRB
  // whose IQ tiles have all gone by, or whose job has ended. Seq can then
  // free it without any later item of the stream.
  a_chan_wait_earlier :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_beat.kind == SMO_RD_CHAN && chan_valid_q[chan_fill_q]
      |-> chan_iq_seen_q[chan_fill_q])
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end

  // Beat kinds and IQ word order
  a_in_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_tile_data_valid |-> rd_tile_data.kind inside {SMO_RD_CHAN, SMO_RD_IQ, SMO_RD_EOJ})
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end
  a_iq_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_seq_iq_valid && !tile_seq_iq.eoj
      |-> tile_seq_iq.re == iq_re_q && tile_seq_iq.word == iq_word_q
      && tile_seq_iq.last == (iq_re_q == SMO_RE_W'(SMO_RE_PER_PRB - 1) && iq_word_q == 2'd3))
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end
  a_eoj_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_seq_iq_valid && tile_seq_iq.eoj |-> tile_seq_iq.last && iq_re_q == '0 && iq_word_q == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push_s1 |-> out_in_ready)
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end

  // Layer-symbol words: exponent 0, the same samples on the four words of a
  // subcarrier
  smo_word8_t iq_data_q;
  logic iq_lsym;

  assign iq_lsym = PRECODER && tile_seq_iq_valid && !tile_seq_iq.eoj && tile_seq_iq.cmd.precode;

  always_ff @(posedge clk) begin
    if (tile_seq_iq_valid && tile_seq_iq_ready) begin
      iq_data_q <= tile_seq_iq.data;
    end
  end

  a_lsym_exponent :
  assert property (@(posedge clk) disable iff (!rst_n) iq_lsym |-> tile_seq_iq.exponent == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end
  a_lsym_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
      iq_lsym && tile_seq_iq.word != 2'd0 |-> tile_seq_iq.data == iq_data_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: assertion failed");
  end

  // Word port of phase 2
  localparam int unsigned WORDS = 160;

  a_word_port_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_tile_rd_en || idft_tile_wr_en |-> idft_tile_own && tile_idft_idle)
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: word port used while the buffers are not idle and owned");
  end

  a_word_port_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!idft_tile_rd_en || 32'(idft_tile_rd_addr) < WORDS) &&
      (!idft_tile_wr_en || 32'(idft_tile_wr_addr) < WORDS))
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: word port address beyond the buffers");
  end

  a_owned_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) idft_tile_own |-> !rd_tile_data_ready)
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: beat taken while phase 2 owns the buffers");
  end

  a_owned_stays_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_tile_own && tile_idft_idle |=> !idft_tile_own || tile_idft_idle)
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: buffers left idle while phase 2 owns them");
  end

  a_owned_no_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_tile_own && tile_idft_idle |-> !tile_seq_chan[0].valid && !tile_seq_chan[1].valid &&
      !tile_seq_iq_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_tile: tile shown to seq while phase 2 owns the buffers");
  end

endmodule

bind smo_tile smo_tile_chk #(.PRECODER(PRECODER)) u_chk (.*);
