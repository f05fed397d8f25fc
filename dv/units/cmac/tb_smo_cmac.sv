// Unit testbench of smo_cmac: every mode against a bit-exact model of the array arithmetic
module tb_smo_cmac;
  import smo_pkg::*;
  import smo_cmac_pkg::*;

  localparam int unsigned PORTS = SMO_PORTS;
  localparam int unsigned ROWS = SMO_CMAC_ROWS;
  localparam int unsigned COLS = SMO_CMAC_COLS;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  typedef struct packed {
    longint re;
    longint im;
  } cplx_t;
  typedef cplx_t [SMO_CMAC_COLS-1:0] cvec_t;

  logic          clk;
  logic          rst_n;
  smo_cmac_op_t  op;
  smo_cmac_res_t res;

  int unsigned   errors;
  int unsigned   checks;
  int unsigned   cycle;
  int unsigned   gap_percent;

  // Expected results, in issue order per result kind
  cvec_t         white_expect    [    $];
  int unsigned   white_tag_expect[    $];
  cvec_t         sum_expect      [    $];
  int unsigned   sum_tag_expect  [    $];
  logic          sum_is_mark     [    $];
  int unsigned   size_tag_expect [    $];
  longint        size_row_bits   [ ROWS];
  int unsigned   size_seen;
  cvec_t         gram_rows       [    $];

  // Model state
  cplx_t         hw              [PORTS] [ ROWS];
  cplx_t         m16             [ ROWS] [ ROWS];
  cplx_t         wm              [ ROWS] [PORTS];
  cplx_t         w16             [ ROWS] [PORTS];
  cplx_t         wc              [ ROWS] [PORTS];
  longint        wp              [PORTS];
  int            sw              [ ROWS];

  smo_cmac dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .seq_cmac_op (op),
      .cmac_seq_res(res)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // Spec arithmetic
  function automatic longint rnd(input longint v, input int s);
    if (s <= 0) return v;
    return (v + (longint'(1) <<< (s - 1))) >>> s;
  endfunction

  function automatic longint sat(input longint v, input int n);
    longint limit = (longint'(1) <<< (n - 1)) - 1;
    if (v > limit) return limit;
    if (v < -limit) return -limit;
    return v;
  endfunction

  function automatic int bit_length(input longint v);
    int n = 0;
    while (v > 0) begin
      n++;
      v = v >>> 1;
    end
    return n;
  endfunction

  function automatic longint abs64(input longint v);
    return v < 0 ? -v : v;
  endfunction

  function automatic longint rand16(input int mode);
    case ($urandom_range(
        0, 9
    ))
      0: return -32768;
      1: return 32767;
      2: return -32767;
      3: return 0;
      default: return longint'($signed(16'($urandom)));
    endcase
  endfunction

  function automatic longint rand_sym16();
    longint v = rand16(0);
    return v == -32768 ? -32767 : v;
  endfunction

  function automatic smo_cint16_t pack(input cplx_t v);
    smo_cint16_t p;
    p.re = 16'(v.re);
    p.im = 16'(v.im);
    return p;
  endfunction

  function automatic smo_cmac_op_t idle_op();
    smo_cmac_op_t o = '0;
    o.mode = SMO_CMAC_IDLE;
    return o;
  endfunction

  // Only a WLOAD with last uses row_shift, so every other operation carries a random one
  task automatic issue(input smo_cmac_op_t o);
    if (!(o.mode == SMO_CMAC_WLOAD && o.last)) begin
      for (int i = 0; i < ROWS; i++) o.row_shift[i] = SMO_CMAC_SHIFT_W'($urandom);
    end
    op <= o;
    @(posedge clk);
    while ($urandom_range(
        0, 99
    ) < gap_percent) begin
      op <= idle_op();
      @(posedge clk);
    end
  endtask

  task automatic flush(input int n);
    op <= idle_op();
    repeat (n) @(posedge clk);
  endtask

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR: %s (cycle %0d)", what, cycle);
  endtask

  // Result monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (res.white_valid) begin
        if (white_tag_expect.size() == 0) begin
          fail("unexpected whitening result");
        end else begin
          automatic cvec_t e = white_expect.pop_front();
          automatic int unsigned t = white_tag_expect.pop_front();
          if (res.white_tag != SMO_CMAC_TAG_W'(t))
            fail($sformatf("white tag %0d, expected %0d", res.white_tag, t));
          for (int c = 0; c < COLS; c++) begin
            checks++;
            if (res.white[c].re != 16'(e[c].re) || res.white[c].im != 16'(e[c].im))
              fail($sformatf(
                   "white col %0d got %0d,%0d expected %0d,%0d",
                   c,
                   res.white[c].re,
                   res.white[c].im,
                   e[c].re,
                   e[c].im
                   ));
          end
        end
      end
      if (res.valid) begin
        if (sum_tag_expect.size() == 0) begin
          fail("unexpected sum result");
        end else begin
          automatic cvec_t e = sum_expect.pop_front();
          automatic int unsigned t = sum_tag_expect.pop_front();
          automatic logic mark = sum_is_mark.pop_front();
          if (res.tag != SMO_CMAC_TAG_W'(t))
            fail($sformatf("sum tag %0d, expected %0d", res.tag, t));
          if (!mark) begin
            for (int i = 0; i < ROWS; i++) begin
              checks++;
              if (res.row_sum[i].re != 40'(e[i].re) || res.row_sum[i].im != 40'(e[i].im))
                fail($sformatf(
                     "apply row %0d got %0d,%0d expected %0d,%0d",
                     i,
                     $signed(
                         res.row_sum[i].re
                     ),
                     $signed(
                         res.row_sum[i].im
                     ),
                     e[i].re,
                     e[i].im
                     ));
            end
          end
        end
      end
      if (res.size_valid) begin
        if (size_tag_expect.size() == 0) begin
          fail("unexpected size result");
        end else begin
          automatic int unsigned t = size_tag_expect.pop_front();
          if (res.size_tag != SMO_CMAC_TAG_W'(t)) fail("size tag");
          for (int i = 0; i < ROWS; i++) begin
            size_row_bits[i] = size_row_bits[i] | longint'(res.row_mag[i]);
          end
          size_seen++;
        end
      end
      if (res.gram_valid) begin
        cvec_t row;
        for (int c = 0; c < COLS; c++) begin
          row[c].re = longint'($signed(res.gram[c].re));
          row[c].im = longint'($signed(res.gram[c].im));
        end
        gram_rows.push_back(row);
      end
    end
  end

  // Whitening of random words: Hw = sat16(rnd(Hm * wp, 15))
  task automatic run_whiten(input int words);
    for (int n = 0; n < words; n++) begin
      smo_cmac_op_t o = idle_op();
      cvec_t e;
      o.valid = 1'b1;
      o.mode  = SMO_CMAC_WHITEN;
      o.first = 1'b1;
      o.last  = 1'b1;
      o.tag   = SMO_CMAC_TAG_W'(n);
      for (int c = 0; c < COLS; c++) begin
        cplx_t  h;
        longint scale = $urandom_range(0, 3) == 0 ? 32767 : longint'($urandom_range(0, 32767));
        h.re = rand16(0);
        h.im = rand16(0);
        o.row_data[c] = pack(h);
        o.col_data[c].re = 16'(scale);
        o.col_data[c].im = '0;
        e[c].re = sat(rnd(h.re * scale, 15), 16);
        e[c].im = sat(rnd(h.im * scale, 15), 16);
      end
      white_expect.push_back(e);
      white_tag_expect.push_back(n);
      issue(o);
    end
  endtask

  // Apply ops on stale weights, results unchecked, interleaved with accumulating passes
  task automatic filler_apply(input int tag);
    cvec_t none = '0;
    sum_expect.push_back(none);
    sum_tag_expect.push_back(tag);
    sum_is_mark.push_back(1'b1);
    for (int t = 0; t < 4; t++) begin
      smo_cmac_op_t o = idle_op();
      o.valid = 1'b1;
      o.mode = SMO_CMAC_APPLY;
      o.first = t == 0;
      o.last = t == 3;
      o.reg_sel = 2'(t);
      o.tag = SMO_CMAC_TAG_W'(tag);
      for (int c = 0; c < COLS; c++) o.col_data[c] = 32'($urandom);
      issue(o);
    end
  endtask

  // Marker that follows the apply path
  task automatic mark(input int tag);
    cvec_t none = '0;
    smo_cmac_op_t o = idle_op();
    sum_expect.push_back(none);
    sum_tag_expect.push_back(tag);
    sum_is_mark.push_back(1'b1);
    o.valid = 1'b1;
    o.mode  = SMO_CMAC_MARK;
    o.tag   = SMO_CMAC_TAG_W'(tag);
    issue(o);
  endtask

  // Gram of a random whitened channel, 32 outer products then readout
  task automatic run_gram(input int layers, input bit full_scale);
    cplx_t g[ROWS][COLS];
    for (int p = 0; p < PORTS; p++) begin
      for (int j = 0; j < ROWS; j++) begin
        if (j >= layers) begin
          hw[p][j].re = 0;
          hw[p][j].im = 0;
        end else if (full_scale) begin
          hw[p][j].re = ($urandom_range(0, 1) == 0) ? 32767 : -32767;
          hw[p][j].im = ($urandom_range(0, 1) == 0) ? 32767 : -32767;
        end else begin
          hw[p][j].re = rand_sym16();
          hw[p][j].im = rand_sym16();
        end
      end
    end
    for (int i = 0; i < ROWS; i++) begin
      for (int c = 0; c < COLS; c++) begin
        g[i][c].re = 0;
        g[i][c].im = 0;
        for (int p = 0; p < PORTS; p++) begin
          g[i][c].re += hw[p][i].re * hw[p][c].re + hw[p][i].im * hw[p][c].im;
          g[i][c].im += hw[p][i].re * hw[p][c].im - hw[p][i].im * hw[p][c].re;
        end
      end
    end
    gram_rows.delete();
    for (int p = 0; p < PORTS; p++) begin
      smo_cmac_op_t o = idle_op();
      o.valid = 1'b1;
      o.mode  = SMO_CMAC_GRAM;
      o.first = p == 0;
      o.last  = p == PORTS - 1;
      for (int i = 0; i < ROWS; i++) begin
        o.row_data[i] = pack(hw[p][i]);
        o.col_data[i] = pack(hw[p][i]);
      end
      issue(o);
      if ($urandom_range(0, 7) == 0) filler_apply(1000 + p);
      if ($urandom_range(0, 15) == 0) mark(2000 + p);
    end
    flush(4);
    for (int r = 0; r < ROWS; r++) begin
      smo_cmac_op_t o = idle_op();
      o.gram_shift = 1'b1;
      op <= o;
      @(posedge clk);
    end
    flush(8);
    if (gram_rows.size() != ROWS) begin
      fail($sformatf("gram readout gave %0d rows", gram_rows.size()));
    end else begin
      for (int i = 0; i < ROWS; i++) begin
        for (int c = 0; c < COLS; c++) begin
          checks++;
          if (gram_rows[i][c].re != g[i][c].re || gram_rows[i][c].im != g[i][c].im)
            fail($sformatf(
                 "gram (%0d,%0d) got %0d,%0d expected %0d,%0d",
                 i,
                 c,
                 gram_rows[i][c].re,
                 gram_rows[i][c].im,
                 g[i][c].re,
                 g[i][c].im
                 ));
        end
      end
    end
  endtask

  // Weight formation pass: WSIZE or WLOAD over the layer columns of each word block
  task automatic w_pass(input smo_cmac_mode_e mode, input int layers);
    for (int k = 0; k < 4; k++) begin
      for (int j = 0; j < layers; j++) begin
        smo_cmac_op_t o = idle_op();
        o.valid = 1'b1;
        o.mode = mode;
        o.first = j == 0;
        o.last = j == layers - 1;
        o.reg_sel = 2'(k);
        o.tag = SMO_CMAC_TAG_W'(k);
        for (int i = 0; i < ROWS; i++) begin
          o.row_data[i]  = pack(m16[i][j]);
          o.row_shift[i] = SMO_CMAC_SHIFT_W'(sw[i]);
        end
        for (int c = 0; c < COLS; c++) begin
          o.col_data[c] = pack(hw[8*k+c][j]);
        end
        if (mode == SMO_CMAC_WSIZE && j == layers - 1) size_tag_expect.push_back(k);
        issue(o);
      end
    end
  endtask

  // Weight formation, column scaling and apply of random REs
  task automatic run_weights(input int layers, input int res_count, input bit saturate);
    int p_bits[ROWS];
    for (int i = 0; i < ROWS; i++) begin
      for (int j = 0; j < ROWS; j++) begin
        m16[i][j].re = (j < layers) ? rand_sym16() : 0;
        m16[i][j].im = (j < layers) ? rand_sym16() : 0;
        if ($urandom_range(0, 3) == 0) begin
          m16[i][j].re = m16[i][j].re >>> $urandom_range(0, 15);
          m16[i][j].im = m16[i][j].im >>> $urandom_range(0, 15);
        end
      end
      if ($urandom_range(0, 5) == 0) begin
        for (int j = 0; j < ROWS; j++) m16[i][j] = '{0, 0};
      end
    end
    if (saturate) begin
      // row 0: Wm = 3 * conj(Hw) with a peak of 65535, which rounds to 32768 and saturates
      for (int j = 0; j < ROWS; j++) m16[0][j] = '{0, 0};
      m16[0][0] = '{3, 0};
      hw[5][0]  = '{21845, 0};
      for (int p = 0; p < PORTS; p++) begin
        if (p != 5) hw[p][0] = '{longint'($urandom_range(0, 21845)) - 10922, 0};
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      wp[p] = $urandom_range(0, 4) == 0 ? 32767 : longint'($urandom_range(0, 32767));
    end
    for (int i = 0; i < ROWS; i++) begin
      longint peak = 0;
      for (int p = 0; p < PORTS; p++) begin
        wm[i][p] = '{0, 0};
        for (int j = 0; j < layers; j++) begin
          wm[i][p].re += m16[i][j].re * hw[p][j].re + m16[i][j].im * hw[p][j].im;
          wm[i][p].im += m16[i][j].im * hw[p][j].re - m16[i][j].re * hw[p][j].im;
        end
        if (abs64(wm[i][p].re) > peak) peak = abs64(wm[i][p].re);
        if (abs64(wm[i][p].im) > peak) peak = abs64(wm[i][p].im);
      end
      p_bits[i] = bit_length(peak);
      sw[i] = p_bits[i] > 15 ? p_bits[i] - 15 : 0;
      for (int p = 0; p < PORTS; p++) begin
        w16[i][p].re = sat(rnd(wm[i][p].re, sw[i]), 16);
        w16[i][p].im = sat(rnd(wm[i][p].im, sw[i]), 16);
        wc[i][p].re  = sat(rnd(w16[i][p].re * wp[p], 15), 16);
        wc[i][p].im  = sat(rnd(w16[i][p].im * wp[p], 15), 16);
      end
    end
    if (saturate && w16[0][5].re != 32767) fail("saturation case not set up");

    // size pass
    for (int i = 0; i < ROWS; i++) size_row_bits[i] = 0;
    size_seen = 0;
    w_pass(SMO_CMAC_WSIZE, layers);
    flush(SMO_CMAC_SIZE_LAT + 2);
    if (size_seen != 4) fail($sformatf("size pass gave %0d results", size_seen));
    for (int i = 0; i < ROWS; i++) begin
      checks++;
      if (bit_length(size_row_bits[i]) != p_bits[i])
        fail($sformatf("row %0d size %0d expected %0d", i, bit_length(size_row_bits[i]), p_bits[i]
             ));
    end

    // load pass and column scaling
    w_pass(SMO_CMAC_WLOAD, layers);
    flush(SMO_CMAC_WLOAD_WR_LAT);
    for (int k = 0; k < 4; k++) begin
      smo_cmac_op_t o = idle_op();
      o.valid = 1'b1;
      o.mode = SMO_CMAC_WSCALE;
      o.first = 1'b1;
      o.last = 1'b1;
      o.reg_sel = 2'(k);
      for (int c = 0; c < COLS; c++) begin
        o.col_data[c].re = 16'(wp[8*k+c]);
        o.col_data[c].im = '0;
      end
      issue(o);
    end
    flush(SMO_CMAC_WSCALE_WR_LAT);

    // apply, four words an RE
    for (int n = 0; n < res_count; n++) begin
      cplx_t y [PORTS];
      cvec_t e;
      for (int p = 0; p < PORTS; p++) begin
        y[p].re = rand16(0);
        y[p].im = rand16(0);
      end
      for (int i = 0; i < ROWS; i++) begin
        e[i] = '{0, 0};
        for (int p = 0; p < PORTS; p++) begin
          e[i].re += wc[i][p].re * y[p].re - wc[i][p].im * y[p].im;
          e[i].im += wc[i][p].re * y[p].im + wc[i][p].im * y[p].re;
        end
      end
      sum_expect.push_back(e);
      sum_tag_expect.push_back(n);
      sum_is_mark.push_back(1'b0);
      for (int t = 0; t < 4; t++) begin
        smo_cmac_op_t o = idle_op();
        o.valid = 1'b1;
        o.mode = SMO_CMAC_APPLY;
        o.first = t == 0;
        o.last = t == 3;
        o.reg_sel = 2'(t);
        o.tag = SMO_CMAC_TAG_W'(n);
        for (int c = 0; c < COLS; c++) o.col_data[c] = pack(y[8*t+c]);
        // the row bus carries junk in apply, which must not matter
        for (int i = 0; i < ROWS; i++) o.row_data[i] = 32'($urandom);
        issue(o);
      end
    end
    flush(SMO_CMAC_SUM_LAT + 2);
  endtask

  task automatic expect_drained(input string where);
    if (white_tag_expect.size() != 0 || sum_tag_expect.size() != 0 || size_tag_expect.size() != 0)
      fail($sformatf("results missing after %s", where));
  endtask

  initial begin
    int seed;
    int rounds;
    errors = 0;
    checks = 0;
    cycle = 0;
    gap_percent = 0;
    op = '0;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    // an operation in the first cycle after reset
    run_whiten(1);
    flush(8);
    expect_drained("first whitening");

    for (int r = 0; r < rounds; r++) begin
      automatic int layers = $urandom_range(1, 8);
      gap_percent = (r % 2 == 0) ? 0 : 30;
      run_whiten(16);
      run_gram(layers, r == 1);
      run_weights(layers, 12, r == 2);
      flush(10);
      expect_drained($sformatf("round %0d", r));
    end

    // reset in mid-traffic, then an apply right after it
    gap_percent = 0;
    fork
      run_whiten(8);
      begin
        repeat (3) @(posedge clk);
        rst_n <= 1'b0;
      end
    join
    op <= idle_op();
    @(posedge clk);
    white_expect.delete();
    white_tag_expect.delete();
    rst_n <= 1'b1;
    run_gram(8, 1'b0);
    run_weights(8, 6, 1'b0);
    flush(10);
    expect_drained("after reset");

    if (errors == 0 && checks > 0) begin
      $display("cmac: %0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
