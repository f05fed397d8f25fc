// Unit testbench of smo_cmac: every mode against a bit-exact model of the array arithmetic
module tb_smo_cmac #(
    parameter bit PRECODER = 1'b0
);
  import smo_pkg::*;
  import smo_cmac_pkg::*;

  localparam int unsigned PORTS = SMO_PORTS;
  localparam int unsigned ROWS = SMO_CMAC_ROWS;
  localparam int unsigned COLS = SMO_CMAC_COLS;
  localparam int unsigned REGS = SMO_CMAC_REGS;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  // The monitor samples a result on the edge after the cycle it appears in
  localparam int MONITOR_DELAY = 1;

  typedef struct packed {
    longint re;
    longint im;
  } cplx_t;
  typedef cplx_t [SMO_CMAC_COLS-1:0] cvec_t;

  logic           clk;
  logic           rst_n;
  smo_cmac_op_t   op;
  smo_cmac_res_t  res;

  int unsigned    errors;
  int unsigned    checks;
  int unsigned    cycle;
  int unsigned    gap_percent;
  int unsigned    ghost_percent;
  int unsigned    white_complex;
  int unsigned    white_saturated;

  // Expected results, in issue order per result kind
  cvec_t          white_expect    [              $];
  int unsigned    white_tag_expect[              $];
  cvec_t          sum_expect      [              $];
  int unsigned    sum_tag_expect  [              $];
  logic           sum_is_mark     [              $];
  int unsigned    size_tag_expect [              $];
  longint         size_row_bits   [           ROWS];
  int unsigned    size_seen;
  cvec_t          gram_rows       [              $];

  // Issue cycles of the operations that make each result, for the latency checks
  int             white_cycle     [              $];
  int             sum_cycle       [              $];
  int             gram_cycle      [              $];

  // Cycle of the last write of each weight register and its write latency
  int             write_cycle     [           REGS];
  int             write_lat       [           REGS];
  smo_cmac_mode_e write_mode      [           REGS];
  // Reads issued exactly at the write latency, by the mode of the write
  int unsigned    exact_reads     [smo_cmac_mode_e];
  // Saturated parts and shifts used by the register writes of the precoder modes
  int unsigned    saturated       [smo_cmac_mode_e];
  int unsigned    shifts_used     [smo_cmac_mode_e] [int];

  // Model state
  cplx_t          hw              [          PORTS] [ ROWS];
  cplx_t          m16             [           ROWS] [ ROWS];
  cplx_t          wm              [           ROWS] [PORTS];
  cplx_t          w16             [           ROWS] [PORTS];
  cplx_t          wc              [           ROWS] [PORTS];
  longint         wp              [          PORTS];
  int             sw              [           ROWS];

  // Weight registers: regs[i][c][k] is register k of CMAC (i, c)
  cplx_t          regs            [           ROWS] [ COLS] [REGS];
  logic           reg_known       [           REGS];

  // Precoder model state
  cplx_t          prec_h          [          PORTS] [ ROWS];
  cplx_t          prec_m16        [           ROWS] [ ROWS];
  int             tshift          [           COLS];
  longint         q               [           COLS];

  smo_cmac #(
      .PRECODER(PRECODER)
  ) dut (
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

  function automatic cplx_t cmul(input cplx_t a, input cplx_t b);
    cplx_t p;
    p.re = a.re * b.re - a.im * b.im;
    p.im = a.re * b.im + a.im * b.re;
    return p;
  endfunction

  function automatic cplx_t conj(input cplx_t a);
    cplx_t p;
    p.re = a.re;
    p.im = -a.im;
    return p;
  endfunction

  function automatic cplx_t cadd(input cplx_t a, input cplx_t b);
    cplx_t p;
    p.re = a.re + b.re;
    p.im = a.im + b.im;
    return p;
  endfunction

  function automatic cplx_t round_word(input cplx_t v, input int s);
    cplx_t p;
    p.re = sat(rnd(v.re, s), 16);
    p.im = sat(rnd(v.im, s), 16);
    return p;
  endfunction

  // round_word of a precoder write, counting what it covers
  function automatic cplx_t round_counted(input cplx_t v, input int s, input smo_cmac_mode_e mode);
    cplx_t p = round_word(v, s);
    if (p.re != rnd(v.re, s)) saturated[mode]++;
    if (p.im != rnd(v.im, s)) saturated[mode]++;
    shifts_used[mode][s]++;
    return p;
  endfunction

  function automatic cplx_t rand_cplx16();
    cplx_t p;
    p.re = rand16(0);
    p.im = rand16(0);
    return p;
  endfunction

  function automatic smo_cmac_op_t idle_op();
    smo_cmac_op_t o = '0;
    o.mode = SMO_CMAC_IDLE;
    return o;
  endfunction

  function automatic logic reads_reg(input smo_cmac_op_t o);
    return o.valid && (o.mode == SMO_CMAC_APPLY || o.mode == SMO_CMAC_WSCALE ||
        (PRECODER && (o.mode == SMO_CMAC_NORM || o.mode == SMO_CMAC_TSCALE)));
  endfunction

  // Write latency of the register write an operation makes, 0 for none
  function automatic int write_latency(input smo_cmac_op_t o);
    if (!o.valid) return 0;
    case (o.mode)
      SMO_CMAC_WSCALE: return SMO_CMAC_WSCALE_WR_LAT;
      SMO_CMAC_WLOAD:  return o.last ? SMO_CMAC_WLOAD_WR_LAT : 0;
      SMO_CMAC_TLOAD:  return (PRECODER && o.last) ? SMO_CMAC_TLOAD_WR_LAT : 0;
      SMO_CMAC_TSCALE: return PRECODER ? SMO_CMAC_TSCALE_WR_LAT : 0;
      default:         return 0;
    endcase
  endfunction

  function automatic logic uses_shift(input smo_cmac_op_t o);
    return write_latency(o) != 0 && o.mode != SMO_CMAC_WSCALE;
  endfunction

  task automatic forget_writes();
    for (int k = 0; k < REGS; k++) begin
      write_cycle[k] = -100;
      write_lat[k]   = 0;
    end
  endtask

  // Record the issue cycle of everything that is checked later
  task automatic note_issue(input smo_cmac_op_t o);
    automatic int now = int'(cycle);
    automatic int latency = write_latency(o);
    if (latency != 0) begin
      write_cycle[o.reg_sel] = now;
      write_lat[o.reg_sel]   = latency;
      write_mode[o.reg_sel]  = o.mode;
    end
    if (o.valid && o.mode == SMO_CMAC_WHITEN) white_cycle.push_back(now);
    if (o.valid && (o.mode == SMO_CMAC_MARK || (o.mode == SMO_CMAC_APPLY && o.last)))
      sum_cycle.push_back(now);
    if (o.gram_shift) gram_cycle.push_back(now);
  endtask

  // Only a register write through the accumulator uses row_shift, so every
  // other operation carries a random one. An operation that reads a register
  // waits until the register's last write has landed, and no longer.
  task automatic issue(input smo_cmac_op_t o);
    if (!uses_shift(o)) begin
      for (int i = 0; i < ROWS; i++) o.row_shift[i] = SMO_CMAC_SHIFT_W'($urandom);
    end
    if (reads_reg(o)) begin
      while (int'(cycle) - write_cycle[o.reg_sel] < write_lat[o.reg_sel]) begin
        op <= idle_op();
        @(posedge clk);
      end
      if (int'(cycle) - write_cycle[o.reg_sel] == write_lat[o.reg_sel]) begin
        exact_reads[write_mode[o.reg_sel]]++;
      end
    end
    note_issue(o);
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
          automatic int issued = white_cycle.pop_front();
          if (int'(cycle) - issued != SMO_CMAC_WHITE_LAT + MONITOR_DELAY)
            fail($sformatf("white latency %0d", int'(cycle) - issued - MONITOR_DELAY));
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
          fail($sformatf("unexpected sum result, tag %0d", res.tag));
        end else begin
          automatic cvec_t e = sum_expect.pop_front();
          automatic int unsigned t = sum_tag_expect.pop_front();
          automatic logic mark = sum_is_mark.pop_front();
          automatic int issued = sum_cycle.pop_front();
          if (int'(cycle) - issued != SMO_CMAC_SUM_LAT + MONITOR_DELAY)
            fail($sformatf("sum latency %0d", int'(cycle) - issued - MONITOR_DELAY));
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
        if (gram_cycle.size() == 0) begin
          fail("unexpected gram row");
        end else begin
          automatic int issued = gram_cycle.pop_front();
          if (int'(cycle) - issued != SMO_CMAC_GRAM_LAT + MONITOR_DELAY)
            fail($sformatf("gram latency %0d", int'(cycle) - issued - MONITOR_DELAY));
        end
        for (int c = 0; c < COLS; c++) begin
          row[c].re = longint'($signed(res.gram[c].re));
          row[c].im = longint'($signed(res.gram[c].im));
        end
        gram_rows.push_back(row);
      end
    end
  end

  // Whitening of a random word: Hw = sat16(rnd(Hm * wp, 15))
  task automatic whiten_op(input int tag, input logic shift);
    smo_cmac_op_t o = idle_op();
    cvec_t e;
    o.valid = 1'b1;
    o.mode = SMO_CMAC_WHITEN;
    o.first = 1'b1;
    o.last = 1'b1;
    o.gram_shift = shift;
    o.tag = SMO_CMAC_TAG_W'(tag);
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
    white_tag_expect.push_back(tag);
    issue(o);
  endtask

  // Whitening with a complex column operand, as a twiddle step uses it: sat16(rnd(row * col, 15)) with the
  // full complex product. The corner word puts -32768 and full scale on both buses, so that each part
  // saturates at both limits and a product of -32768 by -32768 is formed.
  localparam longint HI = 32767;
  localparam longint LO = -32768;
  localparam longint CORNER_ROW_RE[COLS] = '{LO, LO, HI, HI, LO, HI, 0, -HI};
  localparam longint CORNER_ROW_IM[COLS] = '{LO, LO, HI, LO, HI, 0, LO, HI};
  localparam longint CORNER_COL_RE[COLS] = '{LO, LO, LO, LO, LO, HI, LO, HI};
  localparam longint CORNER_COL_IM[COLS] = '{LO, HI, LO, LO, HI, LO, 0, -HI};

  // Parts of the corner word above +32767 and below -32767 before saturation: re+, re-, im+, im-
  logic [3:0] corner_limits;

  task automatic whiten_complex_op(input int tag, input logic corner);
    smo_cmac_op_t o = idle_op();
    cvec_t e;
    o.valid = 1'b1;
    o.mode  = SMO_CMAC_WHITEN;
    o.first = 1'b1;
    o.last  = 1'b1;
    o.tag   = SMO_CMAC_TAG_W'(tag);
    for (int c = 0; c < COLS; c++) begin
      cplx_t h;
      cplx_t t;
      cplx_t r;
      if (corner) begin
        h.re = CORNER_ROW_RE[c];
        h.im = CORNER_ROW_IM[c];
        t.re = CORNER_COL_RE[c];
        t.im = CORNER_COL_IM[c];
      end else begin
        h = rand_cplx16();
        t = rand_cplx16();
      end
      o.row_data[c] = pack(h);
      o.col_data[c] = pack(t);
      r.re = rnd(cmul(h, t).re, SMO_CMAC_SCALE_SHIFT);
      r.im = rnd(cmul(h, t).im, SMO_CMAC_SCALE_SHIFT);
      e[c].re = sat(r.re, 16);
      e[c].im = sat(r.im, 16);
      if (e[c] != r) white_saturated++;
      if (corner) begin
        corner_limits |= {r.im < -32767, r.im > 32767, r.re < -32767, r.re > 32767};
      end
    end
    white_expect.push_back(e);
    white_tag_expect.push_back(tag);
    white_complex++;
    issue(o);
  endtask

  task automatic run_whiten_complex(input int words);
    whiten_complex_op(6000, 1'b1);
    ghost();
    for (int n = 1; n < words; n++) begin
      whiten_complex_op(6000 + n, 1'b0);
      ghost();
    end
  endtask

  task automatic run_whiten(input int words);
    for (int n = 0; n < words; n++) begin
      whiten_op(n, 1'b0);
      ghost();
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

  // In the uplink build the precoder modes must act as IDLE, so random ones
  // are slipped into the traffic and must change no result.
  task automatic ghost();
    smo_cmac_op_t o;
    if (PRECODER || ghost_percent == 0 || $urandom_range(0, 99) >= ghost_percent) return;
    o = idle_op();
    o.valid = 1'b1;
    case ($urandom_range(
        0, 2
    ))
      0: o.mode = SMO_CMAC_TLOAD;
      1: o.mode = SMO_CMAC_NORM;
      default: o.mode = SMO_CMAC_TSCALE;
    endcase
    o.first = 1'($urandom);
    o.last = 1'($urandom);
    o.reg_sel = 2'($urandom);
    o.tag = SMO_CMAC_TAG_W'($urandom);
    for (int i = 0; i < ROWS; i++) o.row_data[i] = 32'($urandom);
    for (int c = 0; c < COLS; c++) o.col_data[c] = 32'($urandom);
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
      ghost();
      if ($urandom_range(0, 7) == 0) filler_apply(1000 + p);
      if ($urandom_range(0, 15) == 0) mark(2000 + p);
    end
    flush(4);
    for (int r = 0; r < ROWS; r++) begin
      smo_cmac_op_t o = idle_op();
      o.gram_shift = 1'b1;
      note_issue(o);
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
        ghost();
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
      ghost();
    end
    flush(SMO_CMAC_WSCALE_WR_LAT);
    for (int i = 0; i < ROWS; i++) begin
      for (int c = 0; c < COLS; c++) begin
        for (int k = 0; k < REGS; k++) regs[i][c][k] = wc[i][8*k+c];
      end
    end
    for (int k = 0; k < REGS; k++) reg_known[k] = 1'b1;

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
        ghost();
      end
    end
    flush(SMO_CMAC_SUM_LAT + 2);
  endtask

  // Apply of one RE over all four registers, checked against the register model
  task automatic checked_apply(input int tag);
    cplx_t y [PORTS];
    cvec_t e;
    for (int p = 0; p < PORTS; p++) y[p] = rand_cplx16();
    for (int i = 0; i < ROWS; i++) begin
      e[i] = '{0, 0};
      for (int k = 0; k < REGS; k++) begin
        for (int c = 0; c < COLS; c++) e[i] = cadd(e[i], cmul(regs[i][c][k], y[8*k+c]));
      end
    end
    sum_expect.push_back(e);
    sum_tag_expect.push_back(tag);
    sum_is_mark.push_back(1'b0);
    for (int k = 0; k < REGS; k++) begin
      smo_cmac_op_t o = idle_op();
      o.valid = 1'b1;
      o.mode = SMO_CMAC_APPLY;
      o.first = k == 0;
      o.last = k == REGS - 1;
      o.reg_sel = 2'(k);
      o.tag = SMO_CMAC_TAG_W'(tag);
      for (int c = 0; c < COLS; c++) o.col_data[c] = pack(y[8*k+c]);
      for (int i = 0; i < ROWS; i++) o.row_data[i] = 32'($urandom);
      issue(o);
    end
  endtask

  // Transposed apply: one word with first and last set gives eight port sums
  task automatic transposed_apply(input int k, input cvec_t symbols, input int tag,
                                  input logic shift);
    smo_cmac_op_t o = idle_op();
    cvec_t e;
    for (int r = 0; r < ROWS; r++) begin
      e[r] = '{0, 0};
      for (int c = 0; c < COLS; c++) e[r] = cadd(e[r], cmul(regs[r][c][k], symbols[c]));
    end
    sum_expect.push_back(e);
    sum_tag_expect.push_back(tag);
    sum_is_mark.push_back(1'b0);
    o.valid = 1'b1;
    o.mode = SMO_CMAC_APPLY;
    o.first = 1'b1;
    o.last = 1'b1;
    o.reg_sel = 2'(k);
    o.gram_shift = shift;
    o.tag = SMO_CMAC_TAG_W'(tag);
    for (int c = 0; c < COLS; c++) o.col_data[c] = pack(symbols[c]);
    for (int i = 0; i < ROWS; i++) o.row_data[i] = 32'($urandom);
    issue(o);
  endtask

  // Whitening, marker or apply slipped between the operations of a pass
  task automatic interleave(input int tag, input logic allow_apply);
    case ($urandom_range(
        0, 11
    ))
      0: whiten_op(tag, 1'b0);
      1: mark(tag);
      2:
      if (allow_apply && reg_known[0] && reg_known[1] && reg_known[2] && reg_known[3])
        checked_apply(tag);
      default: ;
    endcase
  endtask

  // TLOAD pass: CMAC (r, c) builds Wm[c][8k + r] from the channel on the row
  // bus and M16 on the column bus, and rounds it by the shift of column c.
  task automatic run_tload(input int layers, input logic corner);
    cplx_t  wm_t [COLS] [PORTS];
    int     shift[COLS];
    longint peak;
    for (int p = 0; p < PORTS; p++) begin
      for (int j = 0; j < ROWS; j++) begin
        prec_h[p][j] = rand_cplx16();
        if ($urandom_range(0, 3) == 0) begin
          prec_h[p][j].re = prec_h[p][j].re >>> $urandom_range(0, 15);
          prec_h[p][j].im = prec_h[p][j].im >>> $urandom_range(0, 15);
        end
      end
    end
    for (int c = 0; c < COLS; c++) begin
      for (int j = 0; j < ROWS; j++) begin
        prec_m16[c][j] = j < layers ? rand_cplx16() : '{0, 0};
        if ($urandom_range(0, 3) == 0) begin
          prec_m16[c][j].re = prec_m16[c][j].re >>> $urandom_range(0, 15);
          prec_m16[c][j].im = prec_m16[c][j].im >>> $urandom_range(0, 15);
        end
      end
    end
    if (corner) begin
      // column 0 peaks at (65535, 65535) and column 1 at (-65536, 65536), both with shift 1
      for (int j = 0; j < ROWS; j++) begin
        prec_m16[0][j] = '{0, 0};
        prec_m16[1][j] = '{0, 0};
      end
      prec_m16[0][0] = '{3, 0};
      prec_m16[1][0] = '{2, 0};
      prec_h[5][0]   = '{21845, -21845};
      prec_h[6][0]   = '{-32768, -32768};
    end
    for (int c = 0; c < COLS; c++) begin
      peak = 0;
      for (int p = 0; p < PORTS; p++) begin
        wm_t[c][p] = '{0, 0};
        for (int j = 0; j < layers; j++) begin
          wm_t[c][p] = cadd(wm_t[c][p], cmul(conj(prec_h[p][j]), prec_m16[c][j]));
        end
        if (abs64(wm_t[c][p].re) > peak) peak = abs64(wm_t[c][p].re);
        if (abs64(wm_t[c][p].im) > peak) peak = abs64(wm_t[c][p].im);
      end
      shift[c] = bit_length(peak) > 15 ? bit_length(peak) - 15 : 0;
      case ($urandom_range(
          0, 3
      ))
        0: shift[c] = $urandom_range(0, shift[c]);
        1: shift[c] = $urandom_range(0, 24);
        default: ;
      endcase
      if (corner && c < 2) shift[c] = 1;
    end
    if (corner) begin
      automatic cplx_t top = round_word(wm_t[0][5], 1);
      automatic cplx_t bottom = round_word(wm_t[1][6], 1);
      if (top.re != 32767 || top.im != 32767 || bottom.re != -32767 || bottom.im != 32767)
        fail("TLOAD corner case not set up");
    end

    for (int k = 0; k < REGS; k++) begin
      for (int j = 0; j < layers; j++) begin
        smo_cmac_op_t o = idle_op();
        o.valid = 1'b1;
        o.mode = SMO_CMAC_TLOAD;
        o.first = j == 0;
        o.last = j == layers - 1;
        o.reg_sel = 2'(k);
        o.tag = SMO_CMAC_TAG_W'($urandom);
        for (int r = 0; r < ROWS; r++) o.row_data[r] = pack(prec_h[8*k+r][j]);
        for (int c = 0; c < COLS; c++) begin
          o.col_data[c]  = pack(prec_m16[c][j]);
          o.row_shift[c] = SMO_CMAC_SHIFT_W'(shift[c]);
        end
        if (o.last) begin
          for (int r = 0; r < ROWS; r++) begin
            for (int c = 0; c < COLS; c++)
            regs[r][c][k] = round_counted(wm_t[c][8*k+r], shift[c], SMO_CMAC_TLOAD);
          end
          reg_known[k] = 1'b1;
        end
        issue(o);
        interleave(3000 + 8 * k + j, 1'b1);
      end
    end
  endtask

  // NORM over some registers, then the readout of every accumulator by
  // gram_shift, riding on idle, apply or whitening operations
  task automatic run_norm(input logic check);
    int    order[REGS];
    int    count = $urandom_range(0, 3) == 0 ? $urandom_range(1, REGS) : REGS;
    cvec_t expect_rows[ROWS];
    for (int k = 0; k < REGS; k++) order[k] = k;
    order.shuffle();
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < COLS; c++) begin
        expect_rows[r][c] = '{0, 0};
        for (int n = 0; n < count; n++) begin
          automatic cplx_t w = regs[r][c][order[n]];
          expect_rows[r][c].re += w.re * w.re + w.im * w.im;
        end
      end
    end
    for (int n = 0; n < count; n++) begin
      smo_cmac_op_t o = idle_op();
      o.valid = 1'b1;
      o.mode = SMO_CMAC_NORM;
      o.first = n == 0;
      o.last = n == count - 1;
      o.reg_sel = 2'(order[n]);
      o.tag = SMO_CMAC_TAG_W'($urandom);
      for (int r = 0; r < ROWS; r++) o.row_data[r] = 32'($urandom);
      for (int c = 0; c < COLS; c++) o.col_data[c] = 32'($urandom);
      issue(o);
      interleave(4000 + n, 1'b1);
    end
    flush($urandom_range(0, 4));
    gram_rows.delete();
    for (int r = 0; r < ROWS; r++) begin
      case ($urandom_range(
          0, 2
      ))
        0: begin
          cvec_t symbols;
          for (int c = 0; c < COLS; c++) symbols[c] = rand_cplx16();
          transposed_apply($urandom_range(0, REGS - 1), symbols, 4100 + r, 1'b1);
        end
        1: begin
          smo_cmac_op_t o = idle_op();
          o.gram_shift = 1'b1;
          issue(o);
        end
        default: whiten_op(4200 + r, 1'b1);
      endcase
    end
    flush(SMO_CMAC_GRAM_LAT + 3);
    if (!check) return;
    if (gram_rows.size() != ROWS) begin
      fail($sformatf("norm readout gave %0d rows", gram_rows.size()));
      return;
    end
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < COLS; c++) begin
        checks++;
        if (gram_rows[r][c] != expect_rows[r][c])
          fail($sformatf(
               "norm (%0d,%0d) got %0d,%0d expected %0d,%0d",
               r,
               c,
               gram_rows[r][c].re,
               gram_rows[r][c].im,
               expect_rows[r][c].re,
               expect_rows[r][c].im
               ));
      end
    end
  endtask

  // TSCALE of every register by (q_c, 0) with shift t_c
  task automatic run_tscale(input logic loose_flags);
    int    order[REGS];
    cplx_t scale[COLS];
    for (int c = 0; c < COLS; c++) begin
      case ($urandom_range(
          0, 7
      ))
        0: q[c] = 32767;
        1: q[c] = 0;
        2: q[c] = 16384;
        default: q[c] = longint'($urandom_range(0, 32767));
      endcase
      case ($urandom_range(
          0, 5
      ))
        0: tshift[c] = 0;
        1: tshift[c] = 14;
        default: tshift[c] = $urandom_range(0, 17);
      endcase
      scale[c].re = q[c];
      scale[c].im = 0;
    end
    for (int k = 0; k < REGS; k++) order[k] = k;
    order.shuffle();
    for (int n = 0; n < REGS; n++) begin
      smo_cmac_op_t o = idle_op();
      automatic int k = order[n];
      o.valid = 1'b1;
      o.mode = SMO_CMAC_TSCALE;
      o.first = loose_flags ? 1'($urandom) : 1'b1;
      o.last = loose_flags ? 1'($urandom) : 1'b1;
      o.reg_sel = 2'(k);
      o.tag = SMO_CMAC_TAG_W'($urandom);
      for (int r = 0; r < ROWS; r++) o.row_data[r] = 32'($urandom);
      for (int c = 0; c < COLS; c++) begin
        o.col_data[c].re = 16'(q[c]);
        o.col_data[c].im = '0;
        o.row_shift[c]   = SMO_CMAC_SHIFT_W'(tshift[c]);
      end
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < COLS; c++) begin
          regs[r][c][k] = round_counted(cmul(regs[r][c][k], scale[c]), tshift[c], SMO_CMAC_TSCALE);
        end
      end
      issue(o);
      interleave(5000 + n, 1'b0);
    end
  endtask

  // Transposed apply of random layer words, back to back, four words a subcarrier
  task automatic run_transposed(input int subcarriers);
    for (int n = 0; n < subcarriers; n++) begin
      cvec_t symbols;
      for (int c = 0; c < COLS; c++) symbols[c] = rand_cplx16();
      for (int k = 0; k < REGS; k++) transposed_apply(k, symbols, 6000 + 4 * n + k, 1'b0);
      if ($urandom_range(0, 7) == 0) mark(7000 + n);
    end
  endtask

  // One precoding PRB: load, norm and readout, scaling, apply, and a second
  // norm and scaling on the scaled registers
  task automatic run_precode(input int layers, input logic corner, input logic loose_flags);
    run_tload(layers, corner);
    run_norm(1'b1);
    run_tscale(loose_flags);
    run_transposed(6);
    run_norm(1'b1);
    run_tscale(loose_flags);
    run_transposed(3);
    if (reg_known[0]) checked_apply(8000);
    flush(SMO_CMAC_SUM_LAT + 2);
  endtask

  task automatic clear_expected();
    white_expect.delete();
    white_tag_expect.delete();
    white_cycle.delete();
    sum_expect.delete();
    sum_tag_expect.delete();
    sum_is_mark.delete();
    sum_cycle.delete();
    size_tag_expect.delete();
    gram_cycle.delete();
    forget_writes();
    for (int k = 0; k < REGS; k++) reg_known[k] = 1'b0;
  endtask

  task automatic expect_drained(input string where);
    if (white_tag_expect.size() != 0 || sum_tag_expect.size() != 0 || size_tag_expect.size() != 0 ||
        gram_cycle.size() != 0)
      fail($sformatf("results missing after %s", where));
  endtask

  initial begin
    int seed;
    int rounds;
    errors = 0;
    checks = 0;
    white_complex = 0;
    white_saturated = 0;
    corner_limits = '0;
    cycle = 0;
    gap_percent = 0;
    op = '0;
    rst_n = 1'b0;
    clear_expected();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    if (!$value$plusargs("ghost=%d", ghost_percent)) ghost_percent = 0;
    $display("cmac testbench: precoder %0d, seed %0d, rounds %0d, ghost %0d%%", PRECODER, seed,
             rounds, ghost_percent);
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
      run_whiten_complex(16);
      run_gram(layers, r == 1);
      run_weights(layers, 12, r == 2);
      if (PRECODER) run_precode($urandom_range(1, 8), r == 1, r == 3);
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
    clear_expected();
    rst_n <= 1'b1;
    run_gram(8, 1'b0);
    run_weights(8, 6, 1'b0);
    flush(10);
    expect_drained("after reset");

    // reset in the middle of a precoding PRB, then a TLOAD in the first cycle after it
    if (PRECODER) begin
      fork
        begin
          run_tload(8, 1'b0);
          run_norm(1'b0);
          run_tscale(1'b0);
          run_transposed(4);
          flush(1);
        end
        begin
          repeat ($urandom_range(10, 120)) @(posedge clk);
          rst_n <= 1'b0;
        end
      join
      op <= idle_op();
      @(posedge clk);
      clear_expected();
      rst_n <= 1'b1;
      run_precode(8, 1'b1, 1'b0);
      flush(10);
      expect_drained("after the precoder reset");
    end

    if (PRECODER && (!exact_reads.exists(SMO_CMAC_TLOAD) || !exact_reads.exists(SMO_CMAC_TSCALE)))
      fail("no read exactly at the TLOAD and TSCALE write latencies");
    foreach (exact_reads[mode]) begin
      $display("reads at the %s write latency: %0d", mode.name(), exact_reads[mode]);
    end

    if (PRECODER) begin
      for (int s = 0; s <= 17; s++) begin
        if (!shifts_used[SMO_CMAC_TSCALE].exists(s)) fail($sformatf("no TSCALE with shift %0d", s));
      end
      if (!saturated.exists(SMO_CMAC_TLOAD) || !saturated.exists(SMO_CMAC_TSCALE))
        fail("no saturating TLOAD or TSCALE");
      foreach (saturated[mode]) begin
        $display("%s: %0d saturated parts, %0d shifts", mode.name(), saturated[mode],
                 shifts_used[mode].num());
      end
    end

    if (corner_limits != '1)
      fail($sformatf("corner whitening word reached limits %4b only", corner_limits));
    if (white_complex == 0 || white_saturated == 0)
      fail($sformatf(
           "%0d complex whitening words, %0d of them saturating", white_complex, white_saturated));
    $display("complex whitening: %0d words, %0d lanes with a saturated part", white_complex,
             white_saturated);

    if (smo_chk_pkg::failures != 0)
      fail($sformatf("%0d checker assertions failed", smo_chk_pkg::failures));
    if (errors == 0 && checks > 0) begin
      $display("cmac: %0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
