// Unit testbench of smo_tile: rd_dma-ordered beat stream, seq stub, spec model

// The model's sample vectors are up to 13 kbit wide, and Verilator counts
// their zero fill ('0) as an over-long replication.
/* verilator lint_off WIDTHCONCAT */
module tb_smo_tile #(
    parameter bit PRECODER = 1'b0
);
  import smo_pkg::*;

  int unsigned cfg_jobs = 4;
  int unsigned cfg_max_prb = 4;
  int unsigned cfg_in_valid_pct = 70;
  int unsigned cfg_iq_ready_pct = 70;
  int unsigned cfg_read_pct = 80;
  int unsigned cfg_write_pct = 50;
  int unsigned cfg_hold_max = 40;
  int unsigned cfg_err_pct = 10;
  int unsigned cfg_reset_at = 0;
  int unsigned cfg_reset_no_first = 0;
  int unsigned cfg_max_cycles = 400000;
  int unsigned cfg_prec_pct = 0;
  int unsigned cfg_full_mask = 0;
  int unsigned cfg_gap_check = 0;
  int unsigned cfg_phase2_pct = 0;
  int unsigned cfg_phase2_late_pct = 0;

  localparam int unsigned IDLE_LIMIT = 5000;
  localparam int unsigned CHAN_BITS = SMO_LAYERS * SMO_PORTS * 32;
  localparam int unsigned IQ_BITS = SMO_RE_PER_PRB * SMO_PORTS * 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint last_progress = 0;
  int errors = 0;

  always #1 clk = ~clk;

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
  logic tile_idft_idle;
  logic idft_tile_own;
  logic idft_tile_rd_en;
  logic [7:0] idft_tile_rd_addr;
  smo_word8_t tile_idft_rd_data;
  logic idft_tile_wr_en;
  logic [7:0] idft_tile_wr_addr;
  smo_word8_t idft_tile_wr_data;

  smo_tile #(
      .PRECODER(PRECODER)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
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

  task automatic fail(string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Model of the tile exponent, straight from its definition: the largest n
  // in 0..15 that keeps every I and Q value times 2^n inside int16
  function automatic int model_exponent(logic [IQ_BITS-1:0] samples, int count);
    for (int n = 15; n >= 0; n--) begin
      bit fits;
      fits = 1'b1;
      for (int i = 0; i < 2 * count; i++) begin
        longint value;
        value = longint'($signed(samples[i*16+:16])) * (longint'(1) << n);
        if (value > 32767 || value < -32768) fits = 1'b0;
      end
      if (fits) return n;
    end
    return 0;
  endfunction

  function automatic logic [IQ_BITS-1:0] model_scale(logic [IQ_BITS-1:0] samples, int count,
                                                     int exponent);
    logic [IQ_BITS-1:0] scaled;
    scaled = '0;
    for (int i = 0; i < 2 * count; i++) begin
      longint value;
      value = longint'($signed(samples[i*16+:16])) * (longint'(1) << exponent);
      scaled[i*16+:16] = 16'(value);
    end
    return scaled;
  endfunction

  // Random sample patterns, including the all-zero port next to a
  // full-scale one
  function automatic logic [31:0] make_sample(int pattern, int port, int scale);
    logic [15:0] re;
    logic [15:0] im;
    int span;
    span = 1 << scale;
    case (pattern)
      0: begin
        re = 16'($urandom);
        im = 16'($urandom);
      end
      1: begin
        re = 16'($signed($urandom_range(2 * span - 1)) - span);
        im = 16'($signed($urandom_range(2 * span - 1)) - span);
      end
      2: begin
        re = '0;
        im = '0;
      end
      default: begin
        if (port == 3) begin
          re = $urandom_range(1) != 0 ? 16'h8000 : 16'h7FFF;
          im = $urandom_range(1) != 0 ? 16'h7FFF : 16'h8001;
        end else if (port == 4) begin
          re = '0;
          im = '0;
        end else begin
          re = 16'($signed($urandom_range(2 * span - 1)) - span);
          im = 16'($signed($urandom_range(2 * span - 1)) - span);
        end
      end
    endcase
    return {im, re};
  endfunction

  typedef struct packed {
    logic                 err;
    logic [3:0]           exponent;
    logic [CHAN_BITS-1:0] hm;
    smo_prb_cmd_t         cmd;
  } chan_exp_t;

  typedef struct packed {
    logic               eoj;
    logic               lsym;
    logic               err;
    logic [3:0]         exponent;
    logic [3:0]         symbol;
    logic [3:0]         data_symbol;
    logic               last_symbol;
    logic [IQ_BITS-1:0] ym;
    smo_prb_cmd_t       cmd;
  } iq_exp_t;

  smo_rd_data_t drive_q[$];
  chan_exp_t chan_exp_q[$];
  iq_exp_t iq_exp_q[$];
  int job_count = 0;

  // Pattern and scale of the next channel tile, random when negative
  int chan_pattern_next = -1;
  int chan_scale_next = -1;

  function automatic void push_tile(smo_rd_kind_e kind, smo_prb_cmd_t cmd, int symbol,
                                    int data_symbol);
    int rows;
    int beats;
    int pattern;
    int scale;
    int err_beat;
    logic [IQ_BITS-1:0] raw;
    logic [IQ_BITS-1:0] masked;
    int exponent;
    if (kind == SMO_RD_IQ && PRECODER && cmd.precode) begin
      push_lsym_tile(cmd, symbol, data_symbol);
      return;
    end
    rows = kind == SMO_RD_CHAN ? int'(cmd.n_layers) : SMO_RE_PER_PRB;
    beats = 2 * rows;
    pattern = $urandom_range(3);
    scale = $urandom_range(14);
    if (kind == SMO_RD_CHAN && chan_pattern_next >= 0) begin
      pattern = chan_pattern_next;
      scale = chan_scale_next;
      chan_pattern_next = -1;
    end
    err_beat = chance(cfg_err_pct) ? $urandom_range(beats - 1) : -1;
    raw = '0;
    masked = '0;
    for (int row = 0; row < rows; row++) begin
      for (int port = 0; port < SMO_PORTS; port++) begin
        raw[(row*SMO_PORTS+port)*32+:32] = make_sample(pattern, port, scale);
        if (cmd.port_mask[port])
          masked[(row*SMO_PORTS+port)*32+:32] = raw[(row*SMO_PORTS+port)*32+:32];
      end
    end
    exponent = model_exponent(masked, rows * SMO_PORTS);
    for (int beat = 0; beat < beats; beat++) begin
      smo_rd_data_t item;
      item.kind = kind;
      item.err = beat == err_beat;
      item.first = beat == 0;
      item.last = beat == beats - 1;
      item.symbol = 4'(symbol);
      item.data_symbol = 4'(data_symbol);
      item.cmd = cmd;
      item.data = raw[beat*512+:512];
      drive_q.push_back(item);
    end
    if (kind == SMO_RD_CHAN) begin
      chan_exp_t entry;
      entry.err = err_beat >= 0;
      entry.exponent = 4'(exponent);
      entry.hm = CHAN_BITS'(model_scale(masked, rows * SMO_PORTS, exponent));
      entry.cmd = cmd;
      chan_exp_q.push_back(entry);
    end else begin
      iq_exp_t entry;
      entry.eoj = 1'b0;
      entry.lsym = 1'b0;
      entry.err = err_beat >= 0;
      entry.exponent = 4'(exponent);
      entry.symbol = 4'(symbol);
      entry.data_symbol = 4'(data_symbol);
      entry.last_symbol = (cmd.symbol_mask >> symbol) == 1;
      entry.ym = model_scale(masked, rows * SMO_PORTS, exponent);
      entry.cmd = cmd;
      iq_exp_q.push_back(entry);
    end
  endfunction

  // Layer-symbol tile of a precoding PRB: 12 subcarriers of 8 samples, two
  // subcarriers a beat. Its words carry the samples as read, exponent 0.
  function automatic void push_lsym_tile(smo_prb_cmd_t cmd, int symbol, int data_symbol);
    localparam int unsigned LSYM_BITS = SMO_RE_PER_PRB * SMO_LAYERS * 32;
    int pattern;
    int scale;
    int err_beat;
    logic [LSYM_BITS-1:0] raw;
    iq_exp_t entry;
    pattern = $urandom_range(3);
    scale = $urandom_range(14);
    err_beat = chance(cfg_err_pct) ? $urandom_range(5) : -1;
    for (int re = 0; re < SMO_RE_PER_PRB; re++) begin
      for (int slot = 0; slot < SMO_LAYERS; slot++) begin
        raw[(re*SMO_LAYERS+slot)*32+:32] = make_sample(pattern, slot, scale);
      end
    end
    for (int beat = 0; beat < 6; beat++) begin
      smo_rd_data_t item;
      item.kind = SMO_RD_IQ;
      item.err = beat == err_beat;
      item.first = beat == 0;
      item.last = beat == 5;
      item.symbol = 4'(symbol);
      item.data_symbol = 4'(data_symbol);
      item.cmd = cmd;
      item.data = raw[beat*512+:512];
      drive_q.push_back(item);
    end
    entry = '0;
    entry.lsym = 1'b1;
    entry.err = err_beat >= 0;
    entry.symbol = 4'(symbol);
    entry.data_symbol = 4'(data_symbol);
    entry.last_symbol = (cmd.symbol_mask >> symbol) == 1;
    entry.ym = IQ_BITS'(raw);
    entry.cmd = cmd;
    iq_exp_q.push_back(entry);
  endfunction

  function automatic void push_iq(smo_prb_cmd_t cmd);
    int data_symbol;
    data_symbol = 0;
    for (int symbol = 0; symbol < SMO_SYMBOLS; symbol++) begin
      if (cmd.symbol_mask[symbol]) begin
        push_tile(SMO_RD_IQ, cmd, symbol, data_symbol);
        data_symbol++;
      end
    end
  endfunction

  // One job in the order smo_rd_dma releases it
  function automatic void make_job();
    smo_prb_cmd_t cmds[$];
    smo_prb_cmd_t eoj;
    int n_prb;
    bit precode;
    n_prb   = $urandom_range(cfg_max_prb);
    precode = cfg_prec_pct != 0 && chance(cfg_prec_pct);
    for (int p = 0; p < n_prb; p++) begin
      smo_prb_cmd_t cmd;
      for (int w = 0; w < ($bits(smo_prb_cmd_t) + 31) / 32; w++) cmd[w*32+:32] = $urandom;
      cmd.eoj = 1'b0;
      cmd.slot = smo_slot_t'(job_count % 2);
      cmd.prb = SMO_PRB_W'(p);
      cmd.iq_addr = {16'(job_count), 32'(p)};
      cmd.n_layers = 4'($urandom_range(8, 1));
      cmd.symbol_mask = $urandom_range(3) == 0 ? 14'h3FFF : 14'($urandom_range(14'h3FFF, 1));
      if (chance(30)) cmd.port_mask = '1;
      if (cfg_prec_pct != 0) cmd.precode = precode;
      if (cfg_full_mask != 0) cmd.symbol_mask = 14'h3FFF;
      cmds.push_back(cmd);
    end
    for (int p = 0; p < n_prb; p++) begin
      push_tile(SMO_RD_CHAN, cmds[p], 0, 0);
      if (p > 0) push_iq(cmds[p-1]);
    end
    if (n_prb > 0) push_iq(cmds[n_prb-1]);
    // Phase 2 of the job borrows the buffers once its tiles have gone in, ahead of its end-of-job
    // beat. A late one asks once that beat is taken too, which smo_rd_dma's order rules out, so that
    // a beat may still wait in the input slice when the buffers are asked for.
    if (cfg_phase2_pct != 0 && chance(cfg_phase2_pct)) begin
      phase2_at.push_back(drive_q.size() + int'(chance(cfg_phase2_late_pct)));
    end
    for (int w = 0; w < ($bits(smo_prb_cmd_t) + 31) / 32; w++) eoj[w*32+:32] = $urandom;
    eoj.eoj  = 1'b1;
    eoj.slot = smo_slot_t'(job_count % 2);
    if (cfg_prec_pct != 0) eoj.precode = precode;
    begin
      smo_rd_data_t item;
      iq_exp_t entry;
      item = '0;
      item.kind = SMO_RD_EOJ;
      item.first = 1'b1;
      item.last = 1'b1;
      item.cmd = eoj;
      drive_q.push_back(item);
      entry = '0;
      entry.eoj = 1'b1;
      entry.cmd = eoj;
      iq_exp_q.push_back(entry);
    end
    job_count++;
  endfunction

  // Beat driver with random valid gaps
  bit preload = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_tile_data_valid <= preload;
      if (preload) rd_tile_data <= drive_q[0];
    end else begin
      if (rd_tile_data_valid && rd_tile_data_ready) begin
        void'(drive_q.pop_front());
        last_progress = cycle;
      end
      if (!rd_tile_data_valid || rd_tile_data_ready) begin
        rd_tile_data_valid <= 1'b0;
        if (drive_q.size() > 0 && chance(cfg_in_valid_pct)) begin
          rd_tile_data_valid <= 1'b1;
          rd_tile_data <= drive_q[0];
        end
      end
    end
  end

  // Seq stub for the channel buffers: check the status, read every word,
  // sometimes write words back and read them again, then release
  typedef enum {
    SEQ_WAIT,
    SEQ_READ,
    SEQ_WRITE,
    SEQ_READBACK,
    SEQ_HOLD
  } seq_state_e;

  seq_state_e seq_state;
  bit seq_buf;
  int seq_idx;
  int seq_hold;
  int seq_writes;
  logic [255:0] written[int];
  int written_keys[$];
  bit check_valid[2];
  smo_word8_t check_data[2];
  logic [47:0] formed[$];
  int chan_tiles_done = 0;

  function automatic smo_word8_t chan_word(chan_exp_t entry, int col, int word);
    smo_word8_t value;
    for (int k = 0; k < 8; k++) begin
      int port;
      port = word * 8 + k;
      value[k] = col < int'(entry.cmd.n_layers) ? entry.hm[(col*SMO_PORTS+port)*32+:32] : '0;
    end
    return value;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_state <= SEQ_WAIT;
      seq_buf = 1'b0;
      seq_tile_chan_rd_en   <= 1'b0;
      seq_tile_chan_wr_en   <= 1'b0;
      seq_tile_chan_release <= 1'b0;
      check_valid[0] = 1'b0;
      check_valid[1] = 1'b0;
    end else begin
      if (check_valid[1] && tile_seq_chan_rd_data !== check_data[1]) begin
        fail($sformatf("channel read data %h expected %h", tile_seq_chan_rd_data, check_data[1]));
      end
      check_valid[1] = check_valid[0];
      check_data[1]  = check_data[0];
      check_valid[0] = 1'b0;
      seq_tile_chan_rd_en   <= 1'b0;
      seq_tile_chan_wr_en   <= 1'b0;
      seq_tile_chan_release <= 1'b0;
      case (seq_state)
        SEQ_WAIT: begin
          if (chan_exp_q.size() > 0 && tile_seq_chan[seq_buf].valid) begin
            if (tile_seq_chan[seq_buf].exponent !== chan_exp_q[0].exponent) begin
              fail($sformatf(
                   "channel exponent %0d expected %0d",
                   tile_seq_chan[seq_buf].exponent,
                   chan_exp_q[0].exponent
                   ));
            end
            if (tile_seq_chan[seq_buf].err !== chan_exp_q[0].err) fail("channel err");
            if (tile_seq_chan[seq_buf].cmd !== chan_exp_q[0].cmd) fail("channel command");
            seq_idx = 0;
            written.delete();
            seq_state <= SEQ_READ;
          end
        end
        SEQ_READ, SEQ_READBACK: begin
          if (chance(cfg_read_pct)) begin
            int col;
            int word;
            col  = seq_idx / 4;
            word = seq_idx % 4;
            seq_tile_chan_rd_en   <= 1'b1;
            seq_tile_chan_rd_buf  <= seq_buf;
            seq_tile_chan_rd_col  <= 3'(col);
            seq_tile_chan_rd_word <= 2'(word);
            check_valid[0] = 1'b1;
            check_data[0] = written.exists(seq_idx) ? written[seq_idx] :
                chan_word(chan_exp_q[0], col, word);
            seq_idx++;
            if (seq_idx == SMO_LAYERS * 4) begin
              if (seq_state == SEQ_READ && chance(cfg_write_pct)) begin
                seq_writes = $urandom_range(6, 1);
                seq_state <= SEQ_WRITE;
              end else begin
                seq_hold = $urandom_range(cfg_hold_max);
                formed.push_back(chan_exp_q[0].cmd.iq_addr);
                formed_version++;
                seq_state <= SEQ_HOLD;
              end
            end
          end
        end
        SEQ_WRITE: begin
          if (seq_writes == 0) begin
            seq_idx = 0;
            seq_state <= SEQ_READBACK;
          end else if (chance(60)) begin
            int key;
            logic [255:0] data;
            key = $urandom_range(SMO_LAYERS * 4 - 1);
            data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
            seq_tile_chan_wr_en   <= 1'b1;
            seq_tile_chan_wr_buf  <= seq_buf;
            seq_tile_chan_wr_col  <= 3'(key / 4);
            seq_tile_chan_wr_word <= 2'(key % 4);
            seq_tile_chan_wr_data <= data;
            written[key] = data;
            seq_writes--;
          end
        end
        SEQ_HOLD: begin
          if (seq_hold == 0) begin
            seq_tile_chan_release <= 1'b1;
            seq_tile_chan_release_buf <= seq_buf;
            seq_buf = !seq_buf;
            void'(chan_exp_q.pop_front());
            chan_tiles_done++;
            seq_state <= SEQ_WAIT;
          end else begin
            seq_hold--;
          end
        end
        default: seq_state <= SEQ_WAIT;
      endcase
    end
  end

  // IQ stream: taken only once the PRB's weights could exist, as seq does
  logic iq_ready_random;
  int   iq_word_idx = 0;
  int   iq_tiles_done = 0;
  int   eoj_done = 0;

  // The version argument makes the continuous assignment below see changes
  // of the formed list
  int   formed_version = 0;

  function automatic bit iq_allowed(smo_iq_word_t word, int version);
    if (word.eoj) return 1'b1;
    foreach (formed[i]) begin
      if (formed[i] == word.cmd.iq_addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  assign tile_seq_iq_ready = iq_ready_random && iq_allowed(tile_seq_iq, formed_version);

  // Cycles without a word inside one PRB's run of IQ tiles while the seq
  // stub is ready, kept apart for layer-symbol and IQ sample tiles
  bit prb_run = 1'b0;
  bit prb_run_lsym = 1'b0;
  longint lsym_gaps = 0;
  longint lsym_words = 0;
  longint iq_gaps = 0;
  longint iq_words = 0;
  int lsym_tiles_done = 0;
  int lsym_bad_tiles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      iq_ready_random <= 1'b0;
      iq_word_idx = 0;
      prb_run = 1'b0;
    end else begin
      if (prb_run && !tile_seq_iq_valid && iq_ready_random) begin
        if (prb_run_lsym) lsym_gaps++;
        else iq_gaps++;
      end
      if (tile_seq_iq_valid && tile_seq_iq_ready && !tile_seq_iq.eoj) begin
        if (tile_seq_iq.cmd.precode && PRECODER) lsym_words++;
        else iq_words++;
        if (tile_seq_iq.data_symbol == 0 && tile_seq_iq.re == 0 && tile_seq_iq.word == 0) begin
          prb_run = 1'b1;
          prb_run_lsym = PRECODER && tile_seq_iq.cmd.precode;
        end
        if (tile_seq_iq.last && tile_seq_iq.last_symbol) prb_run = 1'b0;
      end
      if (tile_seq_iq_valid && tile_seq_iq_ready) begin
        last_progress = cycle;
        if (iq_exp_q.size() == 0) begin
          fail("IQ word with nothing expected");
        end else begin
          iq_exp_t entry;
          entry = iq_exp_q[0];
          if (tile_seq_iq.eoj !== entry.eoj) fail("eoj flag");
          if (tile_seq_iq.cmd !== entry.cmd)
            fail($sformatf(
                 "IQ command prb %0d sym %0d eoj %0d expected prb %0d sym %0d eoj %0d word %0d",
                 tile_seq_iq.prb,
                 tile_seq_iq.symbol,
                 tile_seq_iq.eoj,
                 entry.cmd.prb,
                 entry.symbol,
                 entry.eoj,
                 iq_word_idx
                 ));
          if (entry.eoj) begin
            if (tile_seq_iq.last !== 1'b1) fail("end-of-job last");
            eoj_done++;
            void'(iq_exp_q.pop_front());
          end else begin
            int re;
            int word;
            smo_word8_t expected;
            re = iq_word_idx / 4;
            word = iq_word_idx % 4;
            expected = entry.lsym ? entry.ym[re*256+:256] : entry.ym[(re*SMO_PORTS+word*8)*32+:256];
            if (tile_seq_iq.data !== expected) begin
              fail($sformatf(
                   "IQ data RE %0d word %0d: %h expected %h", re, word, tile_seq_iq.data, expected
                   ));
            end
            if (tile_seq_iq.exponent !== entry.exponent) begin
              fail($sformatf("IQ exponent %0d expected %0d", tile_seq_iq.exponent, entry.exponent));
            end
            if (tile_seq_iq.err !== entry.err) fail("IQ err");
            if (tile_seq_iq.re !== 4'(re) || tile_seq_iq.word !== 2'(word)) fail("IQ position");
            if (tile_seq_iq.last !== (iq_word_idx == 47)) fail("IQ last");
            if (tile_seq_iq.symbol !== entry.symbol || tile_seq_iq.data_symbol !== entry.data_symbol
                || tile_seq_iq.last_symbol !== entry.last_symbol) begin
              fail("IQ symbol tags");
            end
            if (tile_seq_iq.slot !== entry.cmd.slot || tile_seq_iq.prb !== entry.cmd.prb)
              fail("IQ slot or PRB");
            iq_word_idx++;
            if (iq_word_idx == 48) begin
              iq_word_idx = 0;
              iq_tiles_done++;
              if (entry.lsym) lsym_tiles_done++;
              if (entry.lsym && entry.err) lsym_bad_tiles++;
              void'(iq_exp_q.pop_front());
            end
          end
        end
      end
      iq_ready_random <= chance(cfg_iq_ready_pct);
    end
  end


  // Stand-in for smo_idft: once every beat ahead of a phase-2 point is taken it
  // asks for the buffers, writes all 160 words in a random order with random
  // reads beside the writes, reads every word back and lets go. Expected words
  // come from its own copy of what it wrote.
  typedef enum {
    P2_IDLE,
    P2_WAIT,
    P2_WRITE,
    P2_READ,
    P2_DRAIN
  } phase2_state_e;

  typedef struct {
    longint due;
    int addr;
    smo_word8_t want;
  } word_check_t;

  localparam int unsigned TILE_WORDS = 160;

  int phase2_at[$];
  int beats_taken;
  phase2_state_e p2_state;
  smo_word8_t word_model[TILE_WORDS];
  bit word_known[TILE_WORDS];
  int word_order[$];
  int p2_index;
  word_check_t word_checks[$];
  int phase2_runs = 0;
  int word_reads_checked = 0;
  int same_word_pairs = 0;
  int owned_beats_offered = 0;
  longint own_asked_at;
  longint own_wait_max = 0;

  function automatic smo_word8_t random_word();
    smo_word8_t value;
    for (int k = 0; k < 8; k++) value[k] = 32'($urandom);
    return value;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_state = P2_IDLE;
      beats_taken = 0;
      word_checks.delete();
      idft_tile_own <= 1'b0;
      idft_tile_rd_en <= 1'b0;
      idft_tile_wr_en <= 1'b0;
      idft_tile_rd_addr <= '0;
      idft_tile_wr_addr <= '0;
      idft_tile_wr_data <= '0;
    end else begin
      if (rd_tile_data_valid && rd_tile_data_ready) beats_taken++;

      // read data one cycle after the read
      if (word_checks.size() > 0 && word_checks[0].due == cycle) begin
        automatic word_check_t c = word_checks.pop_front();
        word_reads_checked++;
        if (tile_idft_rd_data !== c.want)
          fail($sformatf("word %0d read %h, expected %h", c.addr, tile_idft_rd_data, c.want));
      end

      // nothing goes in or out while phase 2 owns the buffers
      if (idft_tile_own) begin
        if (rd_tile_data_valid) owned_beats_offered++;
        if (rd_tile_data_ready) fail("input ready while phase 2 owns the buffers");
        if (tile_idft_idle && (tile_seq_chan[0].valid || tile_seq_chan[1].valid || tile_seq_iq_valid))
          fail("tile shown to seq while phase 2 owns the buffers");
      end

      idft_tile_rd_en <= 1'b0;
      idft_tile_wr_en <= 1'b0;
      unique case (p2_state)
        P2_IDLE: begin
          if (phase2_at.size() > 0 && beats_taken >= phase2_at[0]) begin
            idft_tile_own <= 1'b1;
            own_asked_at = cycle;
            p2_state = P2_WAIT;
          end
        end
        P2_WAIT: begin
          if (idft_tile_own && tile_idft_idle) begin
            if (cycle - own_asked_at > own_wait_max) own_wait_max = cycle - own_asked_at;
            word_order.delete();
            for (int a = 0; a < int'(TILE_WORDS); a++) word_order.push_back(a);
            word_order.shuffle();
            // then rewrites of words already written, so that a read can meet a write of its own word
            for (int n = 0; n < int'(TILE_WORDS) / 2; n++)
            word_order.push_back($urandom_range(TILE_WORDS - 1));
            for (int a = 0; a < int'(TILE_WORDS); a++) word_known[a] = 1'b0;
            p2_state = P2_WRITE;
          end
        end
        P2_WRITE: begin
          if (word_order.size() == 0) begin
            p2_index = 0;
            p2_state = P2_READ;
          end else begin
            automatic bit write = chance(80);
            automatic bit read = chance(60);
            automatic int waddr = word_order[0];
            automatic int raddr = $urandom_range(TILE_WORDS - 1);
            if (write && read && chance(20)) raddr = waddr;
            if (read && word_known[raddr]) begin
              // a write of the same word in this cycle is not seen yet
              word_checks.push_back('{cycle + 2, raddr, word_model[raddr]});
              idft_tile_rd_en   <= 1'b1;
              idft_tile_rd_addr <= 8'(raddr);
              if (write && raddr == waddr) same_word_pairs++;
            end
            if (write) begin
              automatic smo_word8_t value = random_word();
              void'(word_order.pop_front());
              idft_tile_wr_en   <= 1'b1;
              idft_tile_wr_addr <= 8'(waddr);
              idft_tile_wr_data <= value;
              word_model[waddr] = value;
              word_known[waddr] = 1'b1;
            end
          end
        end
        P2_READ: begin
          if (p2_index == int'(TILE_WORDS)) begin
            p2_state = P2_DRAIN;
          end else if (chance(85)) begin
            word_checks.push_back('{cycle + 2, p2_index, word_model[p2_index]});
            idft_tile_rd_en   <= 1'b1;
            idft_tile_rd_addr <= 8'(p2_index);
            p2_index++;
          end
        end
        P2_DRAIN: begin
          if (word_checks.size() == 0) begin
            idft_tile_own <= 1'b0;
            void'(phase2_at.pop_front());
            phase2_runs++;
            p2_state = P2_IDLE;
          end
        end
        default: p2_state = P2_IDLE;
      endcase
    end
  end

  // Watchdog and phases
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && cycle - last_progress > longint'(IDLE_LIMIT)) begin
      $display("TEST FAILED: watchdog, no progress for %0d cycles", IDLE_LIMIT);
      $finish;
    end
    if (cycle > longint'(cfg_max_cycles)) begin
      $display("TEST FAILED: watchdog, cycle limit reached");
      $finish;
    end
  end

  function automatic bit done();
    return drive_q.size() == 0 && chan_exp_q.size() == 0 && iq_exp_q.size() == 0
        && !rd_tile_data_valid && phase2_at.size() == 0;
  endfunction

  initial begin
    void'($value$plusargs("JOBS=%d", cfg_jobs));
    void'($value$plusargs("MAX_PRB=%d", cfg_max_prb));
    void'($value$plusargs("IN_VALID_PCT=%d", cfg_in_valid_pct));
    void'($value$plusargs("IQ_READY_PCT=%d", cfg_iq_ready_pct));
    void'($value$plusargs("READ_PCT=%d", cfg_read_pct));
    void'($value$plusargs("WRITE_PCT=%d", cfg_write_pct));
    void'($value$plusargs("HOLD_MAX=%d", cfg_hold_max));
    void'($value$plusargs("ERR_PCT=%d", cfg_err_pct));
    void'($value$plusargs("RESET_AT=%d", cfg_reset_at));
    void'($value$plusargs("RESET_NO_FIRST=%d", cfg_reset_no_first));
    void'($value$plusargs("MAX_CYCLES=%d", cfg_max_cycles));
    void'($value$plusargs("PREC_PCT=%d", cfg_prec_pct));
    void'($value$plusargs("FULL_MASK=%d", cfg_full_mask));
    void'($value$plusargs("GAP_CHECK=%d", cfg_gap_check));
    void'($value$plusargs("PHASE2_PCT=%d", cfg_phase2_pct));
    void'($value$plusargs("PHASE2_LATE_PCT=%d", cfg_phase2_late_pct));

    for (int j = 0; j < int'(cfg_jobs); j++) make_job();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if (cfg_reset_at != 0) begin
      repeat (cfg_reset_at) @(posedge clk);
      $display("reset in mid-traffic at cycle %0d (%0d beats left)", cycle, drive_q.size());
      rst_n <= 1'b0;
      @(posedge clk);
      drive_q.delete();
      chan_exp_q.delete();
      iq_exp_q.delete();
      formed.delete();
      phase2_at.delete();
      job_count = 0;
      // Small values, so that the tile's exponent is well above 0
      if (cfg_reset_no_first != 0) begin
        chan_pattern_next = 1;
        chan_scale_next   = $urandom_range(8, 3);
      end
      for (int j = 0; j < int'(cfg_jobs); j++) make_job();

      // The first channel tile after reset comes without first on its first
      // beat. rd_dma always sets it, but a reset must leave nothing of the
      // cut tile behind, so the tile is still sized from its own beats only.
      if (cfg_reset_no_first != 0) begin
        foreach (drive_q[n]) begin
          if (drive_q[n].kind == SMO_RD_CHAN) begin
            drive_q[n].first = 1'b0;
            $display("first cleared on beat %0d, expected exponent %0d", n, chan_exp_q[0].exponent);
            break;
          end
        end
      end
      // The first beat is presented in the first cycle after reset
      preload = 1'b1;
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      if (!rd_tile_data_valid) fail("no beat presented in the first cycle after reset");
      preload = 1'b0;
    end

    while (!done()) @(posedge clk);
    repeat (20) @(posedge clk);
    if (tile_seq_iq_valid) fail("IQ word left over");
    $display("channel tiles %0d, IQ tiles %0d, end-of-job items %0d", chan_tiles_done,
             iq_tiles_done, eoj_done);
    $display("layer-symbol tiles %0d, %0d of them with a bad beat", lsym_tiles_done,
             lsym_bad_tiles);
    $display("words inside PRB runs: layer symbols %0d with %0d gaps, IQ samples %0d with %0d gaps",
             lsym_words, lsym_gaps, iq_words, iq_gaps);
    if (cfg_gap_check != 0 && lsym_words == 0) fail("no layer-symbol words to measure the rate on");
    if (cfg_gap_check != 0 && lsym_gaps != 0)
      fail($sformatf("%0d gaps inside runs of layer-symbol tiles", lsym_gaps));
    if (cfg_phase2_pct != 0) begin
      $display(
          "phase 2: %0d runs, %0d word reads checked, %0d reads beside a write of the same word",
          phase2_runs, word_reads_checked, same_word_pairs);
      $display("phase 2: %0d cycles of beats offered while owned, longest wait for idle %0d cycles",
               owned_beats_offered, own_wait_max);
      if (phase2_runs == 0 || same_word_pairs == 0 || owned_beats_offered == 0)
        fail("phase 2 never ran, never read a word it wrote in the same cycle, or met no beat");
    end
    $display("finished at cycle %0d", cycle);
    if (smo_chk_pkg::failures != 0)
      fail($sformatf("%0d checker assertions failed", smo_chk_pkg::failures));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
