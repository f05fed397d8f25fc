// Unit testbench of smo_idft: sizes through both passes on the real array against the C model
`timescale 1ns / 1ps
module tb_smo_idft;
  import smo_pkg::*;
  import smo_cmac_pkg::*;
  import smo_tp_sizes_pkg::*;

  import "DPI-C" function void idft_tb_word(
    int k,
    int re,
    int im
  );
  import "DPI-C" function int idft_tb_run(
    int prbs,
    int x0,
    int el,
    int symbol
  );
  import "DPI-C" function int idft_tb_w(
    int symbol,
    int index,
    int part
  );
  import "DPI-C" function int idft_tb_x(
    int symbol,
    int n,
    int part
  );

  localparam longint AREA_BASE = 64'h0010_0000;
  localparam longint LLR_BASE = 64'h0800_0000;
  localparam int WATCHDOG = 4_000_000;
  localparam int TILE_WORDS = 160;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic jobq_idft_cmd_valid;
  logic idft_jobq_cmd_ready;
  smo_tp_cmd_t jobq_idft_cmd;
  logic sinr_idft_scal_valid;
  logic idft_sinr_scal_ready;
  smo_tp_scal_t sinr_idft_scal;
  logic seq_idft_go_valid;
  logic idft_seq_go_ready;
  smo_tp_go_t seq_idft_go;
  logic idft_seq_op_valid;
  logic seq_idft_op_ready;
  smo_cmac_op_t idft_seq_op;
  smo_cmac_op_t seq_cmac_op;
  smo_cmac_res_t cmac_idft_res;
  logic idft_seq_busy;
  logic idft_seq_sample_valid;
  logic seq_idft_sample_ready;
  smo_dm_in_t idft_seq_sample;
  logic idft_seq_done_valid;
  logic seq_idft_done_ready;
  smo_slot_t idft_seq_done;
  logic [SMO_SLOTS-1:0] wr_idft_p1_done;
  logic [SMO_SLOTS-1:0][SMO_TP_ACK_W-1:0] wr_idft_ack_beats;
  logic idft_wr_beat_valid;
  logic wr_idft_beat_ready;
  smo_grid_beat_t idft_wr_beat;
  logic idft_rd_req_valid;
  logic rd_idft_req_ready;
  smo_scr_rd_req_t idft_rd_req;
  logic rd_idft_beat_valid;
  logic idft_rd_beat_ready;
  smo_scr_rd_beat_t rd_idft_beat;
  logic idft_tile_own;
  logic tile_idft_idle;
  logic idft_tile_rd_en;
  logic [7:0] idft_tile_rd_addr;
  smo_word8_t tile_idft_rd_data;
  logic idft_tile_wr_en;
  logic [7:0] idft_tile_wr_addr;
  smo_word8_t idft_tile_wr_data;

  smo_idft u_dut (.*);

  // Stand-in for the sequencer's pass-through
  assign seq_idft_op_ready = 1'b1;
  assign seq_cmac_op = (idft_seq_op_valid && seq_idft_op_ready) ? idft_seq_op : '0;

  smo_cmac #(
      .PRECODER(0)
  ) u_cmac (
      .clk         (clk),
      .rst_n       (rst_n),
      .seq_cmac_op (seq_cmac_op),
      .cmac_seq_res(cmac_idft_res)
  );

  // Tile buffers
  smo_word8_t tile[TILE_WORDS];
  always @(posedge clk) begin
    if (idft_tile_rd_en) begin
      if (!idft_tile_own || idft_tile_rd_addr >= TILE_WORDS) fail("tile read outside the buffers or not owned");
      tile_idft_rd_data <= tile[idft_tile_rd_addr];
    end else begin
      tile_idft_rd_data <= 'x;
    end
    if (idft_tile_wr_en) begin
      if (!idft_tile_own || idft_tile_wr_addr >= TILE_WORDS) fail("tile write outside the buffers or not owned");
      tile[idft_tile_wr_addr] <= idft_tile_wr_data;
    end
  end
  assign tile_idft_idle = 1'b1;

  int errors = 0;
  int checked = 0;
  int seed = 1;
  int cycle = 0;

  function automatic void fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, what);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("ERROR: watchdog after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Memory with random latencies that checks the ordering rule
  bit [511:0] mem[longint];
  typedef struct {
    longint beat;
    int     due;
  } pending_t;
  pending_t writes[$];
  pending_t reads[$];
  int write_count;
  int read_count;
  int last_requests;
  int last_write_due;
  int last_read_due;
  int latency_max = 40;
  int ready_percent = 80;
  int ack_count;

  always @(posedge clk) begin
    if (rst_n) begin
      // Write beats, responses in order
      if (idft_wr_beat_valid && wr_idft_beat_ready) begin
        longint beat;
        pending_t entry;
        beat = longint'(idft_wr_beat.addr) >>> 6;
        if (!idft_wr_beat.first || !idft_wr_beat.last || idft_wr_beat.len != 0)
          fail("write burst is not one beat");
        if (idft_wr_beat.addr[5:0] != 0) fail("write beat not aligned");
        mem[beat] = idft_wr_beat.data;
        check_intermediate(idft_wr_beat.addr, idft_wr_beat.data);
        entry.beat = beat;
        entry.due = cycle + 1 + $urandom_range(latency_max);
        if (entry.due <= last_write_due) entry.due = last_write_due + 1;
        last_write_due = entry.due;
        writes.push_back(entry);
        write_count++;
      end
      while (writes.size() != 0 && writes[0].due <= cycle) begin
        void'(writes.pop_front());
        ack_count++;
      end
      // Read requests, beats in order
      if (idft_rd_req_valid && rd_idft_req_ready) begin
        if (last_requests != 0) fail("read request after the last one");
        if (idft_rd_req.last) begin
          last_requests++;
          if (!idft_rd_req.empty) fail("last request expected empty");
        end else begin
          longint first;
          first = longint'(idft_rd_req.addr) >>> 6;
          if (idft_rd_req.addr[5:0] != 0) fail("read not aligned");
          if ((first & 63) + idft_rd_req.beats_m1 >= 64) fail("read crosses 4 KiB");
          for (int b = 0; b <= idft_rd_req.beats_m1; b++) begin
            pending_t entry;
            entry.beat = first + b;
            entry.due = cycle + 1 + $urandom_range(latency_max);
            if (entry.due <= last_read_due) entry.due = last_read_due + 1;
            last_read_due = entry.due;
            reads.push_back(entry);
          end
        end
      end
      if (rd_idft_beat_valid && idft_rd_beat_ready) begin
        void'(reads.pop_front());
        read_count++;
      end
    end
  end

  always_comb begin
    rd_idft_beat_valid = reads.size() != 0 && reads[0].due <= cycle;
    rd_idft_beat = '0;
    if (rd_idft_beat_valid) begin
      rd_idft_beat.data = mem.exists(reads[0].beat) ? mem[reads[0].beat] : '0;
    end
  end

  // A beat is read only once every write to it has its response
  always @(posedge clk) begin
    if (rst_n && rd_idft_beat_valid && idft_rd_beat_ready) begin
      foreach (writes[i]) begin
        if (writes[i].beat == reads[0].beat) fail($sformatf("beat %0h read before its write response",
                                                           reads[0].beat << 6));
      end
    end
  end

  always @(posedge clk) begin
    rd_idft_req_ready <= $urandom_range(99) < ready_percent;
    wr_idft_beat_ready <= $urandom_range(99) < ready_percent;
    seq_idft_sample_ready <= $urandom_range(99) < ready_percent;
  end
  assign seq_idft_done_ready = 1'b1;
  always_comb begin
    wr_idft_ack_beats = '0;
    wr_idft_ack_beats[0] = SMO_TP_ACK_W'(ack_count);
  end

  // Expected samples of the UE under test
  int exp_re[14][3240];
  int exp_im[14][3240];
  bit seen[14][3240];
  int ue_prbs;
  int ue_m;
  int ue_qm;
  int ue_symbols;
  longint ue_llr;
  smo_mod_e ue_mod;
  logic ue_bpsk;
  logic [SMO_BETA_W-1:0] ue_beta;
  int samples;

  always @(posedge clk) begin
    if (rst_n && idft_seq_sample_valid && seq_idft_sample_ready) begin
      longint offset;
      int index, symbol, n;
      offset = longint'(idft_seq_sample.tp_addr) - ue_llr;
      if (offset < 0 || offset % ue_qm != 0) begin
        fail($sformatf("sample address %0h off the LLR buffer", idft_seq_sample.tp_addr));
      end else begin
        index = int'(offset / ue_qm);
        symbol = index / ue_m;
        n = index % ue_m;
        if (symbol >= ue_symbols) fail("sample beyond the last symbol");
        if (idft_seq_sample.data_symbol != symbol) fail("data_symbol differs from the address");
        if (idft_seq_sample.tp_odd != n[0]) fail("tp_odd differs from n");
        if (!idft_seq_sample.tp_sample || idft_seq_sample.tp_bpsk != ue_bpsk) fail("item flags");
        for (int l = 0; l < 2; l++) begin
          if (idft_seq_sample.lane[l].valid && symbol < ue_symbols) begin
            if (n + l >= ue_m) begin
              fail("lane beyond M");
            end else begin
              if (seen[symbol][n+l]) fail($sformatf("sample %0d of symbol %0d twice", n + l, symbol));
              seen[symbol][n+l] = 1'b1;
              samples++;
              if (idft_seq_sample.lane[l].beta != ue_beta || idft_seq_sample.lane[l].mod != ue_mod)
                fail("lane beta or mod");
              if (idft_seq_sample.lane[l].x_re != exp_re[symbol][n+l] ||
                  idft_seq_sample.lane[l].x_im != exp_im[symbol][n+l]) begin
                fail($sformatf("N=%0d symbol %0d x(%0d) = (%0d, %0d), model (%0d, %0d)", ue_prbs, symbol,
                               n + l, idft_seq_sample.lane[l].x_re, idft_seq_sample.lane[l].x_im,
                               exp_re[symbol][n+l], exp_im[symbol][n+l]));
              end else begin
                checked++;
              end
            end
          end
        end
      end
    end
  end

  // Pass-1 words against the model's w(k1, n2)
  longint ue_area;
  int ue_m1;
  int ue_m2;
  int ue_h;
  function automatic void check_intermediate(input longint addr, input bit [511:0] data);
    longint offset;
    int symbol, beat, group, n2;
    offset = addr - ue_area - longint'(ue_symbols) * ue_h;
    if (offset < 0 || offset >= longint'(ue_symbols) * ue_h) begin
      fail($sformatf("intermediate write at %0h outside the area", addr));
      return;
    end
    symbol = int'(offset / ue_h);
    beat = int'((offset % ue_h) / 64);
    group = beat / ue_m2;
    n2 = beat % ue_m2;
    for (int c = 0; c < 16; c++) begin
      int k1;
      k1 = 16 * group + c;
      if (k1 < ue_m1) begin
        if (data[32*c+:16] != 16'(idft_tb_w(symbol, k1 + ue_m1 * n2, 0)) ||
            data[32*c+16+:16] != 16'(idft_tb_w(symbol, k1 + ue_m1 * n2, 1))) begin
          fail($sformatf("N=%0d symbol %0d w(%0d, %0d) = (%0d, %0d), model (%0d, %0d)", ue_prbs, symbol, k1, n2,
                         $signed(data[32*c+:16]), $signed(data[32*c+16+:16]),
                         idft_tb_w(symbol, k1 + ue_m1 * n2, 0), idft_tb_w(symbol, k1 + ue_m1 * n2, 1)));
        end
      end
    end
  endfunction

  // One job with one TP UE of a size
  task automatic run_size(input int index, input int symbols, input int amplitude);
    smo_tp_size_t size;
    int x0, el, m1, m2, groups, h, start_cycle, qm_code;
    longint area;
    size = smo_tp_size_at(6'(index));
    m1 = int'(size.m1);
    m2 = int'(size.m2);
    groups = int'(size.groups);
    h = int'(size.half_beats) * 64;
    ue_prbs = int'(size.prbs);
    ue_m = int'(size.m);
    ue_symbols = symbols;
    x0 = $urandom_range(19897, 9949);
    el = $urandom_range(13, 4);
    qm_code = $urandom_range(4);
    ue_bpsk = qm_code == 4;
    ue_mod = ue_bpsk ? SMO_MOD_QPSK : smo_mod_e'(qm_code);
    ue_qm = ue_bpsk ? 1 : (qm_code == 0 ? 2 : qm_code == 1 ? 4 : qm_code == 2 ? 6 : 8);
    ue_beta = SMO_BETA_W'($urandom);
    area = AREA_BASE + 64 * longint'($urandom_range(200));
    ue_llr = LLR_BASE + longint'($urandom_range(4095));
    mem.delete();
    samples = 0;
    ue_area = area;
    ue_m1 = m1;
    ue_m2 = m2;
    ue_h = h;

    // Phase-1 words, the unwritten places of the last group left random
    for (int l = 0; l < symbols; l++) begin
      for (int b = 0; b < h / 64; b++) begin
        bit [511:0] junk;
        for (int w = 0; w < 16; w++) junk[32*w+:32] = $urandom;
        mem[(area+l*h)/64+b] = junk;
      end
      for (int k = 0; k < ue_m; k++) begin
        int k1, k2, re, im;
        longint addr;
        k1 = k % m1;
        k2 = k / m1;
        re = $urandom_range(2 * amplitude) - amplitude;
        im = $urandom_range(2 * amplitude) - amplitude;
        if ($urandom_range(63) == 0) re = $urandom_range(1) ? 32767 : -32768;
        addr = area + l * h + 64 * (m2 * (k1 / 16) + k2) + 4 * (k1 % 16);
        mem[addr/64][32*((addr%64)/4)+:32] = {16'(im), 16'(re)};
        idft_tb_word(k, re, im);
      end
      if (idft_tb_run(ue_prbs, x0, el, l) == 0) fail("model has no plan");
      for (int n = 0; n < ue_m; n++) begin
        exp_re[l][n] = idft_tb_x(l, n, 0);
        exp_im[l][n] = idft_tb_x(l, n, 1);
        seen[l][n] = 1'b0;
      end
    end

    write_count = 0;
    read_count = 0;
    last_requests = 0;
    start_cycle = cycle;
    fork
      begin
        jobq_idft_cmd <= '0;
        jobq_idft_cmd.slot <= '0;
        jobq_idft_cmd.last <= 1'b1;
        jobq_idft_cmd.report_idx <= 6'd5;
        jobq_idft_cmd.size <= 6'(index);
        jobq_idft_cmd.n_symbols <= SMO_SYM_W'(symbols);
        jobq_idft_cmd.mod <= ue_mod;
        jobq_idft_cmd.bpsk <= ue_bpsk;
        jobq_idft_cmd.area <= smo_addr_t'(area);
        jobq_idft_cmd.llr_base <= smo_addr_t'(ue_llr);
        jobq_idft_cmd_valid <= 1'b1;
        do @(posedge clk); while (!idft_jobq_cmd_ready);
        jobq_idft_cmd_valid <= 1'b0;
      end
      begin
        repeat ($urandom_range(5)) @(posedge clk);
        sinr_idft_scal <= '0;
        sinr_idft_scal.x0 <= 15'(x0);
        sinr_idft_scal.el <= 6'(el);
        sinr_idft_scal.beta <= ue_beta;
        sinr_idft_scal_valid <= 1'b1;
        do @(posedge clk); while (!idft_sinr_scal_ready);
        sinr_idft_scal_valid <= 1'b0;
      end
      begin
        repeat ($urandom_range(5)) @(posedge clk);
        seq_idft_go <= '0;
        seq_idft_go_valid <= 1'b1;
        do @(posedge clk); while (!idft_seq_go_ready);
        seq_idft_go_valid <= 1'b0;
      end
      begin
        repeat ($urandom_range(20)) @(posedge clk);
        wr_idft_p1_done <= 2'b01;
      end
    join
    do @(posedge clk); while (!(idft_seq_done_valid && seq_idft_done_ready));
    wr_idft_p1_done <= '0;
    @(posedge clk);

    if (last_requests != 1) fail("no last read request");
    if (write_count != (m2 > 1 ? symbols * groups * m2 : 0))
      fail($sformatf("%0d intermediate writes, expected %0d", write_count, symbols * groups * m2));
    for (int l = 0; l < symbols; l++) begin
      for (int n = 0; n < ue_m; n++) begin
        if (!seen[l][n]) begin
          fail($sformatf("N=%0d sample %0d of symbol %0d never handed over", ue_prbs, n, l));
          break;
        end
      end
    end
    $display("N=%0d M=%0d %0dx%0d: %0d symbols, %0d samples, %0d cycles, %0d cycles a symbol", ue_prbs, ue_m, m1,
             m2, symbols, samples, cycle - start_cycle, (cycle - start_cycle) / symbols);
  endtask

  string sizes;
  int symbols = 2;
  int amplitude = 12000;

  initial begin
    int list[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("symbols=%d", symbols));
    void'($value$plusargs("amplitude=%d", amplitude));
    void'($value$plusargs("latency=%d", latency_max));
    void'($value$plusargs("ready=%d", ready_percent));
    if (!$value$plusargs("sizes=%s", sizes)) sizes = "all";
    if (sizes == "all") begin
      for (int i = 0; i < 53; i++) list.push_back(i);
    end else begin
      int value = 0;
      for (int c = 0; c <= sizes.len(); c++) begin
        if (c == sizes.len() || sizes[c] == ",") begin
          list.push_back(int'(smo_tp_size_find(16'(value))) & 63);
          value = 0;
        end else begin
          value = value * 10 + (sizes[c] - "0");
        end
      end
    end
    jobq_idft_cmd_valid = 1'b0;
    sinr_idft_scal_valid = 1'b0;
    seq_idft_go_valid = 1'b0;
    wr_idft_p1_done = '0;
    ack_count = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    foreach (list[i]) run_size(list[i], symbols, amplitude);
    if (checked == 0) fail("no sample checked");
    if (smo_chk_pkg::failures != 0) fail($sformatf("%0d checker assertions failed", smo_chk_pkg::failures));
    $display("%0d samples checked bit-exact, %0d errors", checked, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
