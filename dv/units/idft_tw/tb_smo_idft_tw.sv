// Unit testbench of the twiddle generator and the phase keeper against smo_tp_twiddle of the C model
module tb_smo_idft_tw;
  import smo_pkg::*;
  import smo_idft_tw_pkg::*;

  import "DPI-C" function int smo_tp_size_at(
    input  int index,
    output int prbs,
    output int m1,
    output int m2
  );
  import "DPI-C" function int unsigned smo_tp_angle_step(input int m);
  import "DPI-C" function void smo_tp_twiddle(
    input  int m,
    input  int start,
    input  int j,
    output int re,
    output int im
  );
  import "DPI-C" function longint unsigned smo_range_error_count();

  localparam int LANES = SMO_IDFT_TW_LANES;
  localparam int TAG_W = 32;
  localparam int SIZES = 53;
  localparam int LAT = SMO_IDFT_TW_LAT;

  logic clk = 1'b0;
  // rst_n falls at time 1, so the first rising edge waits until time 2
  logic rst_n = 1'b1;
  always #1 if ($time > 1) clk = ~clk;

  logic                                                             size_valid = 1'b0;
  logic               [SMO_TP_SIZE_IDX_W-1:0]                       size_index = '0;
  smo_idft_phase_op_e                                               op = SMO_IDFT_PHASE_HOLD;
  smo_idft_phase_t                                                  op_step = '0;
  smo_idft_phase_t    [            LANES-1:0]                       lane;
  smo_idft_phase_t                                                  stride;
  smo_idft_phase_t                                                  unit;
  smo_idft_phase_t                                                  modulus;

  logic                                                             req_valid = 1'b0;
  logic                                                             use_keeper = 1'b1;
  logic               [            LANES-1:0][SMO_IDFT_ANGLE_W-1:0] direct_angle = '0;
  logic               [            LANES-1:0][SMO_IDFT_ANGLE_W-1:0] angle;
  logic               [ SMO_IDFT_START_W-1:0]                       start = '0;
  logic               [            LANES-1:0]                       lane_valid = '0;
  logic               [            TAG_W-1:0]                       req_tag = '0;
  logic                                                             res_valid;
  smo_cint16_t        [            LANES-1:0]                       twiddle;
  logic               [            TAG_W-1:0]                       res_tag;

  for (genvar c = 0; c < LANES; c++) begin : g_angle
    assign angle[c] = use_keeper ? lane[c].angle : direct_angle[c];
  end

  smo_idft_phase u_phase (
      .clk(clk),
      .rst_n(rst_n),
      .size_valid(size_valid),
      .size_index(size_index),
      .op(op),
      .op_step(op_step),
      .lane(lane),
      .stride(stride),
      .unit(unit),
      .modulus(modulus)
  );

  smo_idft_tw #(
      .TAG_W(TAG_W)
  ) u_tw (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .angle(angle),
      .start(start),
      .lane_valid(lane_valid),
      .req_tag(req_tag),
      .res_valid(res_valid),
      .twiddle(twiddle),
      .res_tag(res_tag)
  );

  // Knobs
  string mode = "sweep";
  int first_size = 0;
  int last_size = SIZES - 1;
  int gap = 0;
  int ops = 20000;
  int reset_at = 0;

  // Test state
  int errors = 0;
  int cycle = 0;
  int requests = 0;
  int results = 0;
  int lanes_checked = 0;
  int lanes_zero = 0;
  int keeper_checks = 0;
  int named_checked = 0;
  int dropped = 0;
  int resets = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string reason);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, reason);
  endfunction

  // -----------------------------------------------------------------------------------------------------------
  // Reference: the size table and the twiddles of the C model, and the lanes' phase indices kept here

  typedef struct {
    int prbs;
    int m;
    int unsigned step;
  } size_info_t;

  size_info_t sizes[SIZES];

  typedef struct {
    int unsigned tag;
    int issued;
    logic [LANES-1:0] valid;
    int re[LANES];
    int im[LANES];
    int start;
    int j[LANES];
  } expect_t;

  expect_t expect_q[$];

  int cur_size = 0;
  int lane_j[LANES];
  int stride_j = 0;

  bit loaded = 1'b0;

  function automatic logic [31:0] angle_of(input int j, input int m);
    return 32'(longint'(j) * longint'(smo_tp_angle_step(m)));
  endfunction

  function automatic smo_idft_phase_t pair(input int j, input int m);
    smo_idft_phase_t p;
    p.phase = SMO_IDFT_PHASE_W'(j);
    p.angle = angle_of(j, m);
    return p;
  endfunction

  // -----------------------------------------------------------------------------------------------------------
  // Driver

  task automatic idle_cycle();
    @(negedge clk);
    req_valid  = 1'b0;
    op         = SMO_IDFT_PHASE_HOLD;
    size_valid = 1'b0;
  endtask

  task automatic random_gap();
    while ($urandom_range(99) < gap) idle_cycle();
  endtask

  task automatic load_size(input int index);
    @(negedge clk);
    req_valid  = 1'b0;
    op         = SMO_IDFT_PHASE_HOLD;
    size_valid = 1'b1;
    size_index = SMO_TP_SIZE_IDX_W'(index);
    cur_size   = index;
    loaded     = 1'b0;
    @(negedge clk);
    size_valid = 1'b0;
    if (modulus.phase != SMO_IDFT_PHASE_W'(sizes[index].m) || modulus.angle != angle_of(
            sizes[index].m, sizes[index].m
        ) || unit.phase != 1 || unit.angle != sizes[index].step)
      fail($sformatf(
           "size %0d: modulus (%0d, %0d) and unit (%0d, %0d) after the load",
           sizes[index].prbs,
           modulus.phase,
           modulus.angle,
           unit.phase,
           unit.angle
           ));
    keeper_checks++;
  endtask

  // The keeper's lanes against the indices kept here, once its last operation has landed
  function automatic void check_keeper();
    int m = sizes[cur_size].m;
    if (!loaded) return;
    for (int c = 0; c < LANES; c++) begin
      if (lane[c].phase != SMO_IDFT_PHASE_W'(lane_j[c]) || lane[c].angle != angle_of(lane_j[c], m))
        fail($sformatf(
             "M %0d lane %0d holds (%0d, %0d), expected (%0d, %0d)",
             m,
             c,
             lane[c].phase,
             lane[c].angle,
             lane_j[c],
             angle_of(
                 lane_j[c], m
             )
             ));
    end
    if (stride.phase != SMO_IDFT_PHASE_W'(stride_j) || stride.angle != angle_of(stride_j, m))
      fail($sformatf(
           "M %0d stride (%0d, %0d), expected %0d", m, stride.phase, stride.angle, stride_j));
    keeper_checks++;
  endfunction

  // Drives one keeper operation (and optionally a request from the lanes as they are) in this cycle
  task automatic keeper_op(input smo_idft_phase_op_e kind, input int d, input bit request,
                           input logic [LANES-1:0] valid, input int start_value);
    int m = sizes[cur_size].m;
    @(negedge clk);
    check_keeper();
    size_valid = 1'b0;
    req_valid  = 1'b0;
    if (request) issue(valid, start_value);
    op = kind;
    op_step = pair(d, m);
    case (kind)
      SMO_IDFT_PHASE_LOAD: begin
        loaded = 1'b1;
        for (int c = 0; c < LANES; c++) lane_j[c] = int'((longint'(c) * d) % m);
        stride_j = int'((longint'(LANES) * d) % m);
      end
      SMO_IDFT_PHASE_STEP: for (int c = 0; c < LANES; c++) lane_j[c] = (lane_j[c] + d) % m;
      SMO_IDFT_PHASE_STRIDE: for (int c = 0; c < LANES; c++) lane_j[c] = (lane_j[c] + stride_j) % m;
      default: ;
    endcase
  endtask

  // A request from the keeper's lanes as they stand, with its expected twiddles. Call after the negedge.
  function automatic void issue(input logic [LANES-1:0] valid, input int start_value);
    expect_t e;
    int m = sizes[cur_size].m;
    req_valid = 1'b1;
    use_keeper = 1'b1;
    lane_valid = valid;
    start = SMO_IDFT_START_W'(start_value);
    req_tag = TAG_W'(requests);
    e.tag = requests;
    e.issued = cycle;
    e.valid = valid;
    e.start = start_value;
    for (int c = 0; c < LANES; c++) begin
      e.j[c] = lane_j[c];
      if (valid[c]) smo_tp_twiddle(m, start_value, lane_j[c], e.re[c], e.im[c]);
      else begin
        e.re[c] = 0;
        e.im[c] = 0;
      end
    end
    expect_q.push_back(e);
    requests++;
  endfunction

  // -----------------------------------------------------------------------------------------------------------
  // Monitor

  smo_cint16_t last_twiddle[LANES];

  always @(negedge clk) begin
    if (rst_n && res_valid) begin
      for (int c = 0; c < LANES; c++) last_twiddle[c] = twiddle[c];
      if (expect_q.size() == 0) begin
        fail($sformatf("result with tag %0d and none expected", res_tag));
      end else begin
        automatic expect_t e = expect_q.pop_front();
        if (res_tag != TAG_W'(e.tag)) fail($sformatf("tag %0d, expected %0d", res_tag, e.tag));
        if (cycle - e.issued != LAT)
          fail($sformatf("tag %0d after %0d cycles, expected %0d", e.tag, cycle - e.issued, LAT));
        for (int c = 0; c < LANES; c++) begin
          if (twiddle[c].re != 16'(e.re[c]) || twiddle[c].im != 16'(e.im[c]))
            fail($sformatf(
                 "M %0d start %0d lane %0d j %0d: (%0d, %0d), expected (%0d, %0d)",
                 sizes[cur_size].m,
                 e.start,
                 c,
                 e.j[c],
                 twiddle[c].re,
                 twiddle[c].im,
                 e.re[c],
                 e.im[c]
                 ));
          if (e.valid[c]) lanes_checked++;
          else lanes_zero++;
        end
        results++;
      end
    end
  end

  // -----------------------------------------------------------------------------------------------------------
  // Modes

  // Every phase index of one size with one start: lanes c, c + 8, ... by the keeper's stride
  task automatic sweep_size(input int index, input int start_value);
    int m = sizes[index].m;
    int words = (m + LANES - 1) / LANES;
    keeper_op(SMO_IDFT_PHASE_LOAD, 1, 1'b0, '0, 0);
    for (int w = 0; w < words; w++) begin
      logic [LANES-1:0] valid;
      for (int c = 0; c < LANES; c++) valid[c] = LANES * w + c < m;
      random_gap();
      keeper_op(SMO_IDFT_PHASE_STRIDE, 0, 1'b1, valid, start_value);
    end
  endtask

  task automatic run_sweep();
    int starts[4] = '{SMO_IDFT_UNIT_START, 9949, 13972, 17465};
    for (int index = first_size; index <= last_size; index++) begin
      load_size(index);
      foreach (starts[s]) sweep_size(index, starts[s]);
    end
  endtask

  // Random loads, steps and strides with random requests on random sizes and starts
  task automatic run_random();
    for (int n = 0; n < ops; n++) begin
      int m;
      int pick;
      int start_value;
      logic [LANES-1:0] valid;
      if (n % 500 == 0) begin
        load_size($urandom_range(SIZES - 1));
        keeper_op(SMO_IDFT_PHASE_LOAD, $urandom_range(sizes[cur_size].m - 1), 1'b0, '0, 0);
      end
      if (reset_at > 0 && n == reset_at) mid_reset();
      m = sizes[cur_size].m;
      pick = $urandom_range(99);
      start_value = pick < 5 ? 0 :
          pick < 10 ? SMO_IDFT_UNIT_START : $urandom_range(SMO_IDFT_UNIT_START, 9949);
      valid = $urandom_range(3) == 0 ? LANES'($urandom) : '1;
      random_gap();
      pick = $urandom_range(99);
      if (pick < 10)
        keeper_op(SMO_IDFT_PHASE_LOAD, $urandom_range(m - 1), $urandom_range(1), valid,
                  start_value);
      else if (pick < 55)
        keeper_op(SMO_IDFT_PHASE_STEP, $urandom_range(m - 1), $urandom_range(3) != 0, valid,
                  start_value);
      else keeper_op(SMO_IDFT_PHASE_STRIDE, 0, $urandom_range(3) != 0, valid, start_value);
    end
  endtask

  // Reset with requests in flight: none of them may come out, and the keeper starts afresh
  task automatic mid_reset();
    int flight;
    @(negedge clk);
    issue('1, SMO_IDFT_UNIT_START);
    op = SMO_IDFT_PHASE_HOLD;
    repeat (LAT / 2) begin
      @(negedge clk);
      issue('1, SMO_IDFT_UNIT_START);
    end
    rst_n = 1'b0;
    loaded = 1'b0;
    lane_j = '{default: 0};
    stride_j = 0;
    flight = expect_q.size();
    dropped += flight;
    expect_q.delete();
    @(negedge clk);
    req_valid = 1'b0;
    repeat (3) @(negedge clk);
    if (res_valid) fail("result during reset");
    if (lane != '0 || stride != '0 || modulus != '0) fail("keeper not cleared by reset");
    rst_n = 1'b1;
    resets++;
    $display("reset with %0d requests in flight", flight);
    repeat (LAT + 2) begin
      @(negedge clk);
      if (res_valid) fail("result after reset from a request before it");
    end
    load_size(cur_size);
    keeper_op(SMO_IDFT_PHASE_LOAD, 1, 1'b0, '0, 0);
  endtask

  // The worked examples of the specification, with the values it gives
  task automatic run_named();
    int index = -1;
    int got_re;
    int got_im;
    for (int i = 0; i < SIZES; i++) if (sizes[i].m == 3240) index = i;
    if (index < 0) begin
      fail("no size of M = 3240 in the model");
      return;
    end
    load_size(index);
    if (sizes[index].step != 1325607) fail($sformatf("R_M of M = 3240 is %0d", sizes[index].step));

    // j = 1000 in lane 1 and j = 0 in lane 0, x0 = 13972
    keeper_op(SMO_IDFT_PHASE_LOAD, 1000, 1'b0, '0, 0);
    keeper_op(SMO_IDFT_PHASE_HOLD, 0, 1'b1, 8'h03, 13972);
    if (lane[1].angle != 32'd1325607000) fail($sformatf("angle of j = 1000 is %0d", lane[1].angle));
    wait_result(got_re, got_im, 1);
    named("TW(1000), M 3240, x0 13972", got_re, got_im, -8287, 21464);
    wait_result(got_re, got_im, 0, 1'b0);
    named("TW(0), M 3240, x0 13972", got_re, got_im, 23009, 0);

    // TW1(180) of M = 3240
    keeper_op(SMO_IDFT_PHASE_LOAD, 180, 1'b0, '0, 0);
    keeper_op(SMO_IDFT_PHASE_HOLD, 0, 1'b1, 8'h02, SMO_IDFT_UNIT_START);
    wait_result(got_re, got_im, 1);
    named("TW1(180), M 3240", got_re, got_im, 30790, 11206);

    // TW(0) of the N = 1 example, x0 = 17465
    load_size(0);
    keeper_op(SMO_IDFT_PHASE_LOAD, 0, 1'b0, '0, 0);
    keeper_op(SMO_IDFT_PHASE_HOLD, 0, 1'b1, 8'h01, 17465);
    wait_result(got_re, got_im, 0);
    named("TW(0), M 12, x0 17465", got_re, got_im, 28761, 0);
  endtask

  // A lane of the last result, once every request has come out
  task automatic wait_result(output int re, output int im, input int lane_index,
                             input bit wait_out = 1'b1);
    if (wait_out) begin
      idle_cycle();
      while (expect_q.size() != 0) idle_cycle();
      idle_cycle();
    end
    re = last_twiddle[lane_index].re;
    im = last_twiddle[lane_index].im;
  endtask

  function automatic void named(input string what, input int re, input int im, input int exp_re,
                                input int exp_im);
    if (re != exp_re || im != exp_im)
      fail($sformatf("%s: (%0d, %0d), expected (%0d, %0d)", what, re, im, exp_re, exp_im));
    else $display("%s = (%0d, %0d)", what, re, im);
    named_checked++;
  endfunction

  // -----------------------------------------------------------------------------------------------------------
  // Main

  initial begin
    int seed;
    for (int i = 0; i < SIZES; i++) begin
      int m1;
      int m2;
      if (smo_tp_size_at(i, sizes[i].prbs, m1, m2) == 0)
        fail($sformatf("model has no size %0d", i));
      sizes[i].m = 12 * sizes[i].prbs;
      sizes[i].step = smo_tp_angle_step(sizes[i].m);
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("first=%d", first_size));
    void'($value$plusargs("last=%d", last_size));
    void'($value$plusargs("gap=%d", gap));
    void'($value$plusargs("ops=%d", ops));
    void'($value$plusargs("reset_at=%d", reset_at));
    $display("idft_tw testbench: mode %s, seed %0d, sizes %0d to %0d, gap %0d%%, latency %0d",
             mode, seed, first_size, last_size, gap, LAT);

    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (mode)
      "sweep":  run_sweep();
      "random": run_random();
      "named":  run_named();
      default:  fail($sformatf("unknown mode %s", mode));
    endcase
    idle_cycle();
    check_keeper();
    repeat (LAT + 4) idle_cycle();

    if (expect_q.size() != 0) fail($sformatf("%0d results missing", expect_q.size()));
    if (results == 0) fail("no result checked");
    if (mode == "named" && named_checked != 4)
      fail($sformatf("%0d of 4 named cases checked", named_checked));
    if (reset_at > 0 && resets == 0) fail("the reset in mid-stream never happened");
    if (smo_range_error_count() != 0)
      fail($sformatf("the model reported %0d range errors", smo_range_error_count()));
    $display(
        "requests %0d, results %0d, lanes checked %0d, zero lanes %0d, keeper checks %0d, dropped by reset %0d",
        requests, results, lanes_checked, lanes_zero, keeper_checks, dropped);
    if (smo_chk_pkg::failures != 0)
      fail($sformatf("%0d checker assertions failed", smo_chk_pkg::failures));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    int limit;
    limit = 2000000;
    void'($value$plusargs("watchdog=%d", limit));
    repeat (limit) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", limit);
    $finish;
  end

endmodule
