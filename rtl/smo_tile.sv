// Tile gather: collects channel beats into channel tiles and IQ beats into
// (PRB, symbol) IQ tiles, zeroes disabled ports on the way in and finds one
// block-floating-point exponent per tile from the OR of all magnitudes. The
// shift by that exponent is applied on the way out, to seq's channel reads
// and to the IQ word stream, so a tile is usable the cycle after its last
// beat. Two channel buffers fill alternately from buffer 0, and two IQ
// buffers are emitted in arrival order with end-of-job items between them.
// In the precoder build a precoding PRB's layer-symbol tile (6 beats, one
// subcarrier per half beat) is kept unmasked with exponent 0, and each
// subcarrier's word is sent four times. Phase 2 of a transform-precoded job
// borrows the five RAMs through a word port while the tile holds nothing.
module smo_tile
  import smo_pkg::*;
#(
    parameter bit PRECODER = 1'b0,
    localparam int unsigned WORD_ADDR_W = 8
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
    input logic [WORD_ADDR_W-1:0] idft_tile_rd_addr = '0,
    output smo_word8_t tile_idft_rd_data,
    input logic idft_tile_wr_en = 1'b0,
    input logic [WORD_ADDR_W-1:0] idft_tile_wr_addr = '0,
    input smo_word8_t idft_tile_wr_data = '0
);

  localparam int unsigned HALF_W = SMO_AXI_DATA_W / 2;
  localparam int unsigned MAG_W = SMO_IQ_W - 1;
  localparam int unsigned BUFS = 2;
  localparam int unsigned CHAN_ADDR_W = 1 + SMO_LAYER_W + 1;
  localparam int unsigned IQ_BANKS = 3;
  localparam int unsigned IQ_BANK_DEPTH = BUFS * SMO_IQ_TILE_BEATS * 2 / IQ_BANKS;
  localparam int unsigned IQ_ADDR_W = $clog2(IQ_BANK_DEPTH);
  localparam int unsigned IQ_OFFSET_W = IQ_ADDR_W - 1;
  localparam int unsigned IQ_WORDS = SMO_RE_PER_PRB * SMO_WORDS_PER_RE;
  localparam int unsigned IQ_WORD_W = $clog2(IQ_WORDS);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned CHAN_BEAT_W = SMO_LAYER_W + 1;
  localparam int unsigned IQ_BEAT_W = $clog2(SMO_IQ_TILE_BEATS);
  localparam bit PREC = PRECODER;
  // Word port: address bits 7:5 name the RAM (channel banks 0 and 1, then IQ
  // banks 0 to 2) and bits 4:0 its row
  localparam int unsigned ROW_W = 5;
  localparam int unsigned RAM_SEL_W = WORD_ADDR_W - ROW_W;
  localparam int unsigned CHAN_RAM_FIRST = 0;
  localparam int unsigned IQ_RAM_FIRST = 2;

  typedef struct packed {
    logic                 eoj;
    logic                 err;
    logic [SMO_EXP_W-1:0] exponent;
    logic [SMO_SYM_W-1:0] symbol;
    logic [SMO_SYM_W-1:0] data_symbol;
    logic                 last_symbol;
    smo_prb_cmd_t         cmd;
  } iq_meta_t;

  typedef struct packed {
    logic                buffer;
    logic [SMO_RE_W-1:0] re;
    logic [1:0]          word;
    logic                last;
    smo_word8_t          data;
  } iq_out_t;

  // OR of the magnitude bits of every I and Q value of a beat. A negative
  // value is inverted first, so the count of leading zeros of the tile's OR
  // is the largest left shift that keeps every value in 16 bits.
  function automatic logic [MAG_W-1:0] beat_magnitude(smo_beat_t data);
    logic [MAG_W-1:0] acc;
    logic [SMO_IQ_W-1:0] value;
    acc = '0;
    for (int i = 0; i < SMO_AXI_DATA_W / SMO_IQ_W; i++) begin
      value = data[i*SMO_IQ_W+:SMO_IQ_W];
      acc |= value[SMO_IQ_W-1] ? ~value[MAG_W-1:0] : value[MAG_W-1:0];
    end
    return acc;
  endfunction

  function automatic logic [SMO_EXP_W-1:0] leading_zeros(logic [MAG_W-1:0] magnitude);
    logic [SMO_EXP_W-1:0] count;
    count = SMO_EXP_W'(MAG_W);
    for (int bit_idx = 0; bit_idx < MAG_W; bit_idx++) begin
      if (magnitude[bit_idx]) begin
        count = SMO_EXP_W'(MAG_W - 1 - bit_idx);
      end
    end
    return count;
  endfunction

  function automatic smo_word8_t shift_word(smo_word8_t word, logic [SMO_EXP_W-1:0] shift);
    smo_word8_t shifted;
    for (int i = 0; i < SMO_SAMPLES_PER_WORD; i++) begin
      shifted[i].re = word[i].re <<< shift;
      shifted[i].im = word[i].im <<< shift;
    end
    return shifted;
  endfunction

  // Input register slice
  logic                           in_valid;
  logic                           in_ready;
  smo_rd_data_t                   in_beat;
  smo_beat_t                      in_masked;
  logic         [      MAG_W-1:0] in_magnitude;
  logic         [SMO_PORTS/2-1:0] in_port_mask;

  // Phase 2's ownership stops beats at the input. Beats already in the slice
  // still go in, so that a tile cut at the slice can complete.
  logic                           in_slice_ready;

  assign rd_tile_data_ready = in_slice_ready && !idft_tile_own;

  smo_skid #(
      .WIDTH($bits(smo_rd_data_t))
  ) u_in_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_tile_data_valid && !idft_tile_own),
      .in_ready(in_slice_ready),
      .in_data(rd_tile_data),
      .out_valid(in_valid),
      .out_ready(in_ready),
      .out_data(in_beat)
  );

  // Port masking, half of the ports per beat. Layer symbols are not masked.
  logic in_lsym;
  logic in_half;
  logic [CHAN_BEAT_W-1:0] chan_beat_q;
  logic [IQ_BEAT_W-1:0] iq_beat_q;
  logic [CHAN_BEAT_W-1:0] chan_beat;
  logic [IQ_BEAT_W-1:0] iq_beat;

  assign chan_beat = in_beat.first ? '0 : chan_beat_q;
  assign iq_beat   = in_beat.first ? '0 : iq_beat_q;
  assign in_half   = in_beat.kind == SMO_RD_CHAN ? chan_beat[0] : iq_beat[0];

  assign in_lsym   = PREC && in_beat.kind == SMO_RD_IQ && in_beat.cmd.precode;

  always_comb begin
    if (in_lsym) begin
      in_port_mask = '1;
    end else if (in_half) begin
      in_port_mask = in_beat.cmd.port_mask[SMO_PORTS-1:SMO_PORTS/2];
    end else begin
      in_port_mask = in_beat.cmd.port_mask[SMO_PORTS/2-1:0];
    end
  end

  always_comb begin
    for (int port = 0; port < SMO_PORTS / 2; port++) begin
      in_masked[port*32+:32] = in_port_mask[port] ? in_beat.data[port*32+:32] : '0;
    end
  end

  assign in_magnitude = beat_magnitude(in_masked);

  // Word port of phase 2
  logic word_port_on;
  logic [RAM_SEL_W-1:0] rd_ram;
  logic [RAM_SEL_W-1:0] wr_ram;
  logic [RAM_SEL_W-1:0] rd_ram_q;

  // Channel buffers
  logic [BUFS-1:0] chan_valid_q;
  logic [BUFS-1:0] chan_err_q;
  logic [SMO_EXP_W-1:0] chan_exp_q[BUFS];
  smo_prb_cmd_t chan_cmd_q[BUFS];
  logic [BUFS-1:0][SMO_LAYERS-1:0][SMO_WORDS_PER_RE-1:0] chan_written_q;
  logic chan_fill_q;
  logic [MAG_W-1:0] chan_mag_q;
  logic chan_err_acc_q;
  logic chan_take;
  logic chan_done;
  logic [CHAN_ADDR_W-1:0] chan_wr_addr;
  logic [1:0] chan_bank_wr_en;
  logic [CHAN_ADDR_W-1:0] chan_bank_wr_addr[2];
  logic [HALF_W-1:0] chan_bank_wr_data[2];
  logic [1:0] chan_bank_rd_en;
  logic [CHAN_ADDR_W-1:0] chan_rd_addr;
  logic [HALF_W-1:0] chan_bank_rd_data[2];
  logic chan_rd_bank_q;
  logic [SMO_EXP_W-1:0] chan_rd_shift_q;
  logic chan_rd_zero_q;

  // IQ buffers. A buffer is full from its last beat until its last word has
  // left the output queue, and unread until its last word has been read. An
  // end-of-job item is read in one cycle, so the two differ.
  logic [BUFS-1:0] iq_full_q;
  logic [BUFS-1:0] iq_unread_q;
  iq_meta_t iq_meta_q[BUFS];
  logic iq_fill_q;
  logic [MAG_W-1:0] iq_mag_q;
  logic iq_err_acc_q;
  logic iq_take;
  logic iq_done;
  logic eoj_take;
  logic [1:0] iq_wr_bank_q;
  logic [IQ_OFFSET_W-1:0] iq_wr_offset_q;
  logic [1:0] iq_wr_bank;
  logic [IQ_OFFSET_W-1:0] iq_wr_offset;
  logic [1:0] iq_odd_bank;
  logic [IQ_OFFSET_W-1:0] iq_odd_offset;
  logic [IQ_BANKS-1:0] iq_bank_wr_en;
  logic [IQ_ADDR_W-1:0] iq_bank_wr_addr[IQ_BANKS];
  logic [HALF_W-1:0] iq_bank_wr_data[IQ_BANKS];
  logic last_symbol;
  logic [SMO_EXP_W-1:0] iq_exponent;

  // Input acceptance. Seq's channel writes take the channel RAM's write
  // port, so a channel beat waits in any cycle seq writes.
  assign chan_take = in_valid && in_beat.kind == SMO_RD_CHAN
      && !chan_valid_q[chan_fill_q] && !seq_tile_chan_wr_en;
  assign iq_take = in_valid && in_beat.kind == SMO_RD_IQ && !iq_full_q[iq_fill_q];
  assign eoj_take = in_valid && in_beat.kind == SMO_RD_EOJ && !iq_full_q[iq_fill_q];
  assign in_ready = chan_take || iq_take || eoj_take || (in_valid &&
      !(in_beat.kind inside {SMO_RD_CHAN, SMO_RD_IQ, SMO_RD_EOJ}));
  assign chan_done = chan_take && in_beat.last;
  assign iq_done = iq_take && in_beat.last;

  // Channel beat position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_beat_q <= '0;
    end else if (chan_take) begin
      chan_beat_q <= in_beat.last ? '0 : chan_beat + 1'b1;
    end
  end

  // Channel exponent and error accumulation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_mag_q <= '0;
      chan_err_acc_q <= 1'b0;
    end else if (chan_take) begin
      chan_mag_q <= in_beat.last ? '0 : (in_beat.first ? '0 : chan_mag_q) | in_magnitude;
      chan_err_acc_q <= in_beat.last ? 1'b0 : (in_beat.first ? 1'b0 : chan_err_acc_q) | in_beat.err;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_fill_q <= 1'b0;
    end else if (chan_done) begin
      chan_fill_q <= !chan_fill_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_valid_q <= '0;
      chan_err_q   <= '0;
      for (int b = 0; b < BUFS; b++) begin
        chan_exp_q[b] <= '0;
      end
    end else begin
      if (seq_tile_chan_release) begin
        chan_valid_q[seq_tile_chan_release_buf] <= 1'b0;
      end
      if (chan_done) begin
        chan_valid_q[chan_fill_q] <= 1'b1;
        chan_err_q[chan_fill_q]   <= chan_err_acc_q | in_beat.err;
        chan_exp_q[chan_fill_q]   <= leading_zeros(chan_mag_q | in_magnitude);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chan_done) begin
      chan_cmd_q[chan_fill_q] <= in_beat.cmd;
    end
  end

  // A word seq wrote back is returned as written, without the shift
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_written_q <= '0;
    end else begin
      if (chan_done) begin
        chan_written_q[chan_fill_q] <= '0;
      end
      if (seq_tile_chan_wr_en) begin
        chan_written_q[seq_tile_chan_wr_buf][seq_tile_chan_wr_col][seq_tile_chan_wr_word] <= 1'b1;
      end
    end
  end

  // Channel RAM: bank k holds the words with word[0] = k, so one beat fills
  // both banks at {buffer, column, word[1]}
  assign chan_wr_addr = {chan_fill_q, chan_beat[CHAN_BEAT_W-1:1], chan_beat[0]};
  assign chan_rd_addr = word_port_on ? idft_tile_rd_addr[ROW_W-1:0] :
      {seq_tile_chan_rd_buf, seq_tile_chan_rd_col, seq_tile_chan_rd_word[1]};

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      if (word_port_on) begin
        chan_bank_wr_en[bank]   = idft_tile_wr_en && wr_ram == RAM_SEL_W'(CHAN_RAM_FIRST + bank);
        chan_bank_wr_addr[bank] = idft_tile_wr_addr[ROW_W-1:0];
        chan_bank_wr_data[bank] = idft_tile_wr_data;
      end else if (seq_tile_chan_wr_en) begin
        chan_bank_wr_en[bank] = seq_tile_chan_wr_word[0] == bank[0];
        chan_bank_wr_addr[bank] = {
          seq_tile_chan_wr_buf, seq_tile_chan_wr_col, seq_tile_chan_wr_word[1]
        };
        chan_bank_wr_data[bank] = seq_tile_chan_wr_data;
      end else begin
        chan_bank_wr_en[bank]   = chan_take;
        chan_bank_wr_addr[bank] = chan_wr_addr;
        chan_bank_wr_data[bank] = in_masked[bank*HALF_W+:HALF_W];
      end
      chan_bank_rd_en[bank] = word_port_on ? idft_tile_rd_en &&
          rd_ram == RAM_SEL_W'(CHAN_RAM_FIRST + bank) :
          seq_tile_chan_rd_en && seq_tile_chan_rd_word[0] == bank[0];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_chan_bank
    smo_ram_1r1w #(
        .WIDTH(HALF_W),
        .DEPTH(2 ** CHAN_ADDR_W)
    ) u_ram (
        .clk(clk),
        .wr_en(chan_bank_wr_en[bank]),
        .wr_addr(chan_bank_wr_addr[bank]),
        .wr_data(chan_bank_wr_data[bank]),
        .rd_en(chan_bank_rd_en[bank]),
        .rd_addr(chan_rd_addr),
        .rd_data(chan_bank_rd_data[bank])
    );
  end

  // Channel read: columns at or above the tile's layer count read as zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_rd_bank_q  <= 1'b0;
      chan_rd_shift_q <= '0;
      chan_rd_zero_q  <= 1'b0;
    end else if (seq_tile_chan_rd_en) begin
      chan_rd_bank_q <= seq_tile_chan_rd_word[0];
      if (chan_written_q[seq_tile_chan_rd_buf][seq_tile_chan_rd_col][seq_tile_chan_rd_word]) begin
        chan_rd_shift_q <= '0;
        chan_rd_zero_q  <= 1'b0;
      end else begin
        chan_rd_shift_q <= chan_exp_q[seq_tile_chan_rd_buf];
        chan_rd_zero_q <= {1'b0, seq_tile_chan_rd_col} >= chan_cmd_q[seq_tile_chan_rd_buf].n_layers;
      end
    end
  end

  assign tile_seq_chan_rd_data = chan_rd_zero_q ? '0 : shift_word(
      chan_bank_rd_data[chan_rd_bank_q], chan_rd_shift_q
  );

  for (genvar b = 0; b < BUFS; b++) begin : g_chan_status
    assign tile_seq_chan[b].valid = chan_valid_q[b];
    assign tile_seq_chan[b].err = chan_err_q[b];
    assign tile_seq_chan[b].exponent = chan_exp_q[b];
    assign tile_seq_chan[b].cmd = chan_cmd_q[b];
  end

  // IQ beat position. Word g of a tile lives in bank g mod 3 at offset
  // g div 3, which both sides walk with running counters.
  always_comb begin
    iq_wr_bank = in_beat.first ? '0 : iq_wr_bank_q;
    iq_wr_offset = in_beat.first ? '0 : iq_wr_offset_q;
    iq_odd_bank = iq_wr_bank == 2'd2 ? 2'd0 : iq_wr_bank + 1'b1;
    iq_odd_offset = iq_wr_offset + IQ_OFFSET_W'(iq_wr_bank == 2'd2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_beat_q <= '0;
      iq_wr_bank_q <= '0;
      iq_wr_offset_q <= '0;
    end else if (iq_take) begin
      iq_beat_q <= in_beat.last ? '0 : iq_beat + 1'b1;
      iq_wr_bank_q <= iq_odd_bank == 2'd2 ? 2'd0 : iq_odd_bank + 1'b1;
      iq_wr_offset_q <= iq_odd_offset + IQ_OFFSET_W'(iq_odd_bank == 2'd2);
    end
  end

  always_comb begin
    for (int bank = 0; bank < IQ_BANKS; bank++) begin
      iq_bank_wr_en[bank] = iq_take && (iq_wr_bank == bank[1:0] || iq_odd_bank == bank[1:0]);
      if (word_port_on) begin
        iq_bank_wr_en[bank]   = idft_tile_wr_en && wr_ram == RAM_SEL_W'(IQ_RAM_FIRST + bank);
        iq_bank_wr_addr[bank] = idft_tile_wr_addr[ROW_W-1:0];
        iq_bank_wr_data[bank] = idft_tile_wr_data;
      end else if (iq_odd_bank == bank[1:0]) begin
        iq_bank_wr_addr[bank] = {iq_fill_q, iq_odd_offset};
        iq_bank_wr_data[bank] = in_masked[HALF_W+:HALF_W];
      end else begin
        iq_bank_wr_addr[bank] = {iq_fill_q, iq_wr_offset};
        iq_bank_wr_data[bank] = in_masked[0+:HALF_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_mag_q <= '0;
      iq_err_acc_q <= 1'b0;
    end else if (iq_take) begin
      iq_mag_q <= in_beat.last ? '0 : (in_beat.first ? '0 : iq_mag_q) | in_magnitude;
      iq_err_acc_q <= in_beat.last ? 1'b0 : (in_beat.first ? 1'b0 : iq_err_acc_q) | in_beat.err;
    end
  end

  assign last_symbol = (in_beat.cmd.symbol_mask >> in_beat.symbol) == SMO_SYMBOLS'(1);

  // Layer symbols are used as they are, with exponent 0
  assign iq_exponent = iq_done && !in_lsym ? leading_zeros(iq_mag_q | in_magnitude) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_fill_q <= 1'b0;
    end else if (iq_done || eoj_take) begin
      iq_fill_q <= !iq_fill_q;
    end
  end

  always_ff @(posedge clk) begin
    if (iq_done || eoj_take) begin
      iq_meta_q[iq_fill_q].eoj <= eoj_take;
      iq_meta_q[iq_fill_q].err <= iq_done && (iq_err_acc_q || in_beat.err);
      iq_meta_q[iq_fill_q].exponent <= iq_exponent;
      iq_meta_q[iq_fill_q].symbol <= in_beat.symbol;
      iq_meta_q[iq_fill_q].data_symbol <= in_beat.data_symbol;
      iq_meta_q[iq_fill_q].last_symbol <= iq_done && last_symbol;
      iq_meta_q[iq_fill_q].cmd <= in_beat.cmd;
    end
  end

  // IQ RAM banks
  logic [IQ_BANKS-1:0] iq_bank_rd_en;
  logic [IQ_ADDR_W-1:0] iq_rd_addr;
  logic [HALF_W-1:0] iq_bank_rd_data[IQ_BANKS];

  for (genvar bank = 0; bank < IQ_BANKS; bank++) begin : g_iq_bank
    smo_ram_1r1w #(
        .WIDTH(HALF_W),
        .DEPTH(IQ_BANK_DEPTH)
    ) u_ram (
        .clk(clk),
        .wr_en(iq_bank_wr_en[bank]),
        .wr_addr(iq_bank_wr_addr[bank]),
        .wr_data(iq_bank_wr_data[bank]),
        .rd_en(iq_bank_rd_en[bank]),
        .rd_addr(iq_rd_addr),
        .rd_data(iq_bank_rd_data[bank])
    );
  end

  // IQ drain: one word a cycle from the oldest full buffer
  logic iq_out_buf_q;
  logic [IQ_WORD_W-1:0] iq_rd_word_q;
  logic [1:0] iq_rd_bank_q;
  logic [IQ_OFFSET_W-1:0] iq_rd_offset_q;
  logic [SMO_RE_W-1:0] iq_rd_re_q;
  logic [1:0] iq_rd_sub_q;
  logic iq_rd_last;
  logic iq_rd_fire;
  logic iq_rd_eoj;
  logic iq_rd_lsym;
  logic iq_rd_step;
  logic [OUT_CNT_W-1:0] out_count;
  logic out_push_s1;
  iq_out_t out_item_s1;
  logic [1:0] out_bank_s1;
  logic out_eoj_s1;
  iq_out_t out_push_item;
  logic out_valid;
  logic out_pop;
  iq_out_t out_head;
  iq_meta_t head_meta;

  assign iq_rd_eoj  = iq_meta_q[iq_out_buf_q].eoj;

  // A layer-symbol tile holds one word per subcarrier, read four times
  assign iq_rd_lsym = PREC && iq_meta_q[iq_out_buf_q].cmd.precode;
  assign iq_rd_step = !iq_rd_lsym || iq_rd_sub_q == 2'd3;
  assign iq_rd_last = iq_rd_eoj || iq_rd_word_q == IQ_WORD_W'(IQ_WORDS - 1);
  assign iq_rd_fire = iq_unread_q[iq_out_buf_q] && 32'(out_count) + 32'(out_push_s1) < OUT_DEPTH;
  assign iq_rd_addr = word_port_on ? idft_tile_rd_addr[ROW_W-1:0] : {iq_out_buf_q, iq_rd_offset_q};

  always_comb begin
    for (int bank = 0; bank < IQ_BANKS; bank++) begin
      iq_bank_rd_en[bank] = word_port_on ? idft_tile_rd_en && rd_ram == RAM_SEL_W'(IQ_RAM_FIRST + bank) :
          iq_rd_fire && !iq_rd_eoj && iq_rd_bank_q == bank[1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_out_buf_q <= 1'b0;
      iq_rd_word_q <= '0;
      iq_rd_bank_q <= '0;
      iq_rd_offset_q <= '0;
      iq_rd_re_q <= '0;
      iq_rd_sub_q <= '0;
    end else if (iq_rd_fire) begin
      if (iq_rd_last) begin
        iq_out_buf_q <= !iq_out_buf_q;
        iq_rd_word_q <= '0;
        iq_rd_bank_q <= '0;
        iq_rd_offset_q <= '0;
        iq_rd_re_q <= '0;
        iq_rd_sub_q <= '0;
      end else if (iq_rd_step) begin
        iq_rd_word_q <= iq_rd_word_q + 1'b1;
        iq_rd_bank_q <= iq_rd_bank_q == 2'd2 ? 2'd0 : iq_rd_bank_q + 1'b1;
        iq_rd_offset_q <= iq_rd_offset_q + IQ_OFFSET_W'(iq_rd_bank_q == 2'd2);
        iq_rd_sub_q <= iq_rd_sub_q + 1'b1;
        iq_rd_re_q <= iq_rd_re_q + SMO_RE_W'(iq_rd_sub_q == 2'd3);
      end else begin
        iq_rd_word_q <= iq_rd_word_q + 1'b1;
        iq_rd_sub_q  <= iq_rd_sub_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_push_s1 <= 1'b0;
    end else begin
      out_push_s1 <= iq_rd_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (iq_rd_fire) begin
      out_item_s1.buffer <= iq_out_buf_q;
      out_item_s1.re <= iq_rd_re_q;
      out_item_s1.word <= iq_rd_sub_q;
      out_item_s1.last <= iq_rd_last;
      out_item_s1.data <= '0;
      out_bank_s1 <= iq_rd_bank_q;
      out_eoj_s1 <= iq_rd_eoj;
    end
  end

  always_comb begin
    out_push_item = out_item_s1;
    if (out_eoj_s1) begin
      out_push_item.data = '0;
    end else begin
      out_push_item.data =
          shift_word(iq_bank_rd_data[out_bank_s1], iq_meta_q[out_item_s1.buffer].exponent);
    end
  end

  // Output queue; its ready is only looked at by the checker, because the
  // credit check never pushes it full
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  smo_fifo #(
      .WIDTH($bits(iq_out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_push_s1),
      .in_ready(out_in_ready),
      .in_data(out_push_item),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data(out_head),
      .count(out_count)
  );

  assign out_pop = out_valid && tile_seq_iq_ready;

  // A buffer is free again once its last word has left
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_full_q <= '0;
    end else begin
      if (out_pop && out_head.last) begin
        iq_full_q[out_head.buffer] <= 1'b0;
      end
      if (iq_done || eoj_take) begin
        iq_full_q[iq_fill_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_unread_q <= '0;
    end else begin
      if (iq_rd_fire && iq_rd_last) begin
        iq_unread_q[iq_out_buf_q] <= 1'b0;
      end
      if (iq_done || eoj_take) begin
        iq_unread_q[iq_fill_q] <= 1'b1;
      end
    end
  end

  // Word port. The buffers are idle when no tile is held or half filled and
  // the input slice is empty, and they stay idle while phase 2 owns them.
  assign tile_idft_idle = chan_valid_q == '0 && iq_full_q == '0 && iq_unread_q == '0 &&
      chan_beat_q == '0 && iq_beat_q == '0 && !out_push_s1 && !out_valid && !in_valid;
  assign word_port_on = idft_tile_own && tile_idft_idle;
  assign rd_ram = idft_tile_rd_addr[WORD_ADDR_W-1:ROW_W];
  assign wr_ram = idft_tile_wr_addr[WORD_ADDR_W-1:ROW_W];

  always_ff @(posedge clk) begin
    if (word_port_on && idft_tile_rd_en) begin
      rd_ram_q <= rd_ram;
    end
  end

  always_comb begin
    unique case (rd_ram_q)
      RAM_SEL_W'(CHAN_RAM_FIRST): tile_idft_rd_data = chan_bank_rd_data[0];
      RAM_SEL_W'(CHAN_RAM_FIRST + 1): tile_idft_rd_data = chan_bank_rd_data[1];
      RAM_SEL_W'(IQ_RAM_FIRST): tile_idft_rd_data = iq_bank_rd_data[0];
      RAM_SEL_W'(IQ_RAM_FIRST + 1): tile_idft_rd_data = iq_bank_rd_data[1];
      default: tile_idft_rd_data = iq_bank_rd_data[2];
    endcase
  end

  assign head_meta = iq_meta_q[out_head.buffer];
  assign tile_seq_iq_valid = out_valid;

  always_comb begin
    tile_seq_iq.eoj = head_meta.eoj;
    tile_seq_iq.err = head_meta.err;
    tile_seq_iq.slot = head_meta.cmd.slot;
    tile_seq_iq.prb = head_meta.cmd.prb;
    tile_seq_iq.symbol = head_meta.symbol;
    tile_seq_iq.data_symbol = head_meta.data_symbol;
    tile_seq_iq.last_symbol = head_meta.last_symbol;
    tile_seq_iq.re = out_head.re;
    tile_seq_iq.word = out_head.word;
    tile_seq_iq.last = out_head.last;
    tile_seq_iq.exponent = head_meta.exponent;
    tile_seq_iq.cmd = head_meta.cmd;
    tile_seq_iq.data = out_head.data;
  end

endmodule
