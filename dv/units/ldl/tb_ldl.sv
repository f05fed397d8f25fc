// Unit testbench of smo_ldl against the model of doc/ldl.rst (ldl_model.c)
module tb_ldl #(
    parameter bit PRECODER = 1'b0
);
  import smo_pkg::*;
  import smo_ldl_pkg::*;

  import "DPI-C" function void ldl_gen_prb(
    input int seed,
    input int kind,
    input int n,
    input int snr_db,
    output longint gram[72],
    output int e,
    output int col_shift[8]
  );
  import "DPI-C" function void ldl_model_prb(
    input int n,
    input int e,
    input longint gram[72],
    input int col_shift[8],
    input int mods[8],
    input int llr_scale,
    output int m16[128],
    output int em[8],
    output int beta[8],
    output int erased[8],
    output int sinr_bits[8],
    output int gain_bits[8],
    output int invd_bits[8],
    output real residual,
    output real min_pivot,
    output real g_max
  );
  import "DPI-C" function void ldl_model_prec_prb(
    input int n,
    input int e,
    input longint gram[72],
    input int col_shift[8],
    input int alpha_bits,
    output int m16[128],
    output int em[8],
    output int erased[8],
    output real residual,
    output real g_max
  );
  import "DPI-C" function void ldl_tp_model_prb(
    input int n,
    input int e,
    input longint gram[72],
    input int col_shift[8],
    input int mods[8],
    input int llr_scale,
    input int tp_rows,
    output int m16[128],
    output int em[8],
    output int beta[8],
    output int erased[8],
    output int sinr_bits[8],
    output int gain_bits[8],
    output int invd_bits[8],
    output int lambda_bits[8]
  );
  import "DPI-C" function int ldl_model_int_to_fp(input longint value);
  import "DPI-C" function int ldl_model_fp_of_db(
    input real level_db,
    input int  low_bits
  );
  import "DPI-C" function real ldl_model_recip_error();
  import "DPI-C" function void ldl_model_whiten(
    input int variance[32],
    input int mask,
    output int wp[32],
    output int kmin
  );
  import "DPI-C" function int ldl_model_scalar(
    input int op,
    input int a,
    input int b
  );
  import "DPI-C" function real ldl_model_sinr_error_db(
    input int n,
    input int e,
    input longint gram[72]
  );

  localparam int WATCHDOG_CYCLES = 400000;
  // Residual bound of doc/ldl.rst: r <= (EPS + 4 n u) g_max, with g_max <= 2^12 (1 + EPS) for a PRB with no
  // erased layer. The cap test compares a' with recip(A_ii) * 2^12, and recip can be high by up to EPS.
  localparam real RECIP_EPS = 3.86e-6;
  localparam real UNIT_ROUND = 5.9604644775390625e-8;
  localparam real G_CAP = 4096.0 * (1.0 + RECIP_EPS);
  localparam real SINR_ERROR_DB = 0.05;
  localparam int PRB_BUDGET_CYCLES = 576;
  localparam int RECIP_PAIRS = 12;
  localparam int RSQRT_PAIRS = 12;
  localparam int PORT_SINR = 0;
  localparam int PORT_SSOR = 1;
  localparam int PORT_PREC = 2;
  localparam int PORTS = PRECODER ? 3 : 2;
  localparam int VAR_DEAD_PORT = 3;
  localparam int VAR_LOUD_PORT = 4;
  localparam int VAR_QUIET_PORT = 5;

  logic clk = 1'b0;
  // rst_n starts high and falls at time 0, so that asynchronous resets see an edge in a two-state simulator
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  logic jobq_ldl_cfg_valid;
  logic jobq_ldl_cfg_ready;
  smo_job_cfg_t jobq_ldl_cfg;
  logic ldl_seq_whiten_valid;
  logic ldl_seq_whiten_ready;
  smo_whiten_t ldl_seq_whiten;
  logic seq_ldl_gram_valid = 1'b0;
  logic seq_ldl_gram_ready;
  smo_gram_t seq_ldl_gram;
  logic ldl_seq_minv_valid;
  logic ldl_seq_minv_ready;
  smo_minv_row_t ldl_seq_minv;
  logic ldl_sinr_stat_valid;
  logic ldl_sinr_stat_ready;
  smo_layer_stat_t ldl_sinr_stat;
  logic sinr_ldl_req_valid;
  logic sinr_ldl_req_ready;
  smo_scalar_req_t sinr_ldl_req;
  logic ldl_sinr_rsp_valid;
  smo_scalar_rsp_t ldl_sinr_rsp;
  logic ssor_ldl_req_valid;
  logic ssor_ldl_req_ready;
  smo_scalar_req_t ssor_ldl_req;
  logic ldl_ssor_rsp_valid;
  smo_scalar_rsp_t ldl_ssor_rsp;
  logic prec_ldl_req_valid;
  logic prec_ldl_req_ready;
  smo_scalar_req_t prec_ldl_req;
  logic ldl_prec_rsp_valid;
  smo_scalar_rsp_t ldl_prec_rsp;

  smo_ldl #(.PRECODER(PRECODER)) dut (.*);

  // Test state
  int seed_base;
  int last_kmin;
  int last_wp[32];
  int spread_rows = 0;
  int slot_scale[2];
  int slot_alpha[2];
  int last_cycles = 0;
  int prec_prbs = 0;
  int prec_cycles = 0;
  int prec_erased_layers = 0;
  real prec_worst_residual = 0.0;
  int errors = 0;
  int cycle = 0;
  int gap_percent = 30;
  int stall_percent = 30;
  bit service_on = 1'b0;
  bit service_flood = 1'b0;
  // 0 any operation, 1 reciprocals only, 2 multiplies and adds only
  int service_only = 0;
  bit service_window = 1'b0;
  int srv_window[3] = '{0, 0, 0};
  bit directed_only = 1'b0;
  smo_minv_row_t exp_rows[$];
  smo_layer_stat_t exp_stats[$];
  smo_whiten_t exp_whiten[$];
  int prb_start_cycle[$];
  int worst_cycles = 0;
  int prb_count = 0;
  int erased_layers = 0;
  int kept_prbs = 0;
  int erased_prbs = 0;
  real worst_residual = 0.0;
  real worst_residual_ratio = 0.0;
  real worst_g_max = 0.0;
  real worst_sinr_db = 0.0;

  // Column shifts of the next PRB. Random shifts come from a generator of their own, seeded from the test's
  // seed, so that the rest of the stimulus is drawn as before.
  typedef enum int {
    SHIFT_RANDOM,
    SHIFT_TILE,
    SHIFT_ZERO,
    SHIFT_FULL,
    SHIFT_SPREAD,
    SHIFT_LAST_ZERO
  } shift_mode_e;
  shift_mode_e shift_mode = SHIFT_RANDOM;
  int unsigned shift_state;
  int shift_driven[16];
  int fixed_mod = -1;
  int last_em[8];
  int last_m16[128];
  int kept_em_min = 127;
  int kept_em_max = -128;

  // Transform-precoded rows: the spec's range of em for a kept row, and the outcomes seen
  localparam int TP_EM_LOW = 1;
  localparam int TP_EM_HIGH = 52;
  localparam int TP_SCALE_BITS = 32'h4600_0000;
  int tp_em_min = 127;
  int tp_em_max = -128;
  int tp_kept_rows = 0;
  int tp_kept_beside_erased = 0;
  int tp_erased_pivot = 0;
  int tp_erased_whole = 0;
  int tp_scale_zero_rows = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string reason);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, reason);
  endtask

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // Random ready on every output
  always @(posedge clk) begin
    ldl_seq_minv_ready   <= ($urandom_range(0, 99) >= stall_percent);
    ldl_sinr_stat_ready  <= ($urandom_range(0, 99) >= stall_percent);
    ldl_seq_whiten_ready <= ($urandom_range(0, 99) >= stall_percent);
  end

  // Output checks
  always @(posedge clk) begin
    if (rst_n && ldl_seq_minv_valid && ldl_seq_minv_ready) begin
      if (exp_rows.size() == 0) begin
        fail("unexpected M row");
      end else begin
        automatic smo_minv_row_t expected = exp_rows.pop_front();
        if (ldl_seq_minv !== expected) begin
          fail($sformatf(
               "row %0d of PRB %0d: got em %0d beta %0d erased %0d v0 %h, expected em %0d beta %0d erased %0d v0 %h",
               ldl_seq_minv.row,
               ldl_seq_minv.prb,
               ldl_seq_minv.exponent,
               ldl_seq_minv.beta,
               ldl_seq_minv.erased,
               ldl_seq_minv.value,
               expected.exponent,
               expected.beta,
               expected.erased,
               expected.value
               ));
        end
        if (expected.last && prb_start_cycle.size() > 0) begin
          automatic int spent = cycle - prb_start_cycle.pop_front();
          last_cycles = spent;
          if (spent > worst_cycles && stall_percent == 0 && gap_percent == 0) worst_cycles = spent;
        end
      end
    end
    if (rst_n && ldl_sinr_stat_valid && ldl_sinr_stat_ready) begin
      if (exp_stats.size() == 0) begin
        fail("unexpected statistic");
      end else begin
        automatic smo_layer_stat_t expected = exp_stats.pop_front();
        if (ldl_sinr_stat !== expected) begin
          fail($sformatf(
               "stat layer %0d PRB %0d: got %h expected %h",
               ldl_sinr_stat.layer,
               ldl_sinr_stat.prb,
               ldl_sinr_stat,
               expected
               ));
        end
      end
    end
    if (rst_n && ldl_seq_whiten_valid && ldl_seq_whiten_ready) begin
      if (exp_whiten.size() == 0) begin
        fail("unexpected whitening factors");
      end else begin
        automatic smo_whiten_t expected = exp_whiten.pop_front();
        if (ldl_seq_whiten !== expected) begin
          for (int port = 0; port < 32; port++) begin
            if (ldl_seq_whiten.wp[port] !== expected.wp[port]) begin
              fail($sformatf(
                   "whitening port %0d: got kmin %0d wp %0d, expected kmin %0d wp %0d",
                   port,
                   ldl_seq_whiten.kmin,
                   ldl_seq_whiten.wp[port],
                   expected.kmin,
                   expected.wp[port]
                   ));
            end
          end
          if (ldl_seq_whiten.kmin !== expected.kmin || ldl_seq_whiten.slot !== expected.slot) begin
            fail("whitening kmin or slot");
          end
        end
      end
    end
  end

  // Scalar service traffic on both ports. Each port keeps its expected results by tag and the order of its
  // requests, because responses must come back in request order for each port.
  int srv_expected[3][16];
  bit srv_pending[3][16];
  bit srv_directed_tag[3][16];
  int srv_order_sinr[$];
  int srv_order_ssor[$];
  int srv_order_prec[$];
  int srv_sent[3] = '{0, 0, 0};
  int srv_checked[3] = '{0, 0, 0};
  int srv_dropped[3] = '{0, 0, 0};
  int srv_prec_rsqrt = 0;
  int srv_directed_checked = 0;
  smo_scalar_req_t srv_directed_sinr[$];
  smo_scalar_req_t srv_directed_ssor[$];

  function automatic bit random_req();
    return service_flood || $urandom_range(0, 3) == 0;
  endfunction

  function automatic int random_float(input int low_exp, input int high_exp, input bit positive);
    int unsigned value = $urandom();
    value[30:23] = 8'($urandom_range(low_exp, high_exp));
    if (positive) value[31] = 1'b0;
    return int'(value);
  endfunction

  // Operand of a reciprocal square root: mostly positive normal over the whole exponent range
  function automatic int random_rsqrt_operand();
    int unsigned value = $urandom();
    unique case ($urandom_range(
        0, 9
    ))
      0: value[30:23] = 8'd0;
      1: value[31] = 1'b1;
      default: begin
        value[31] = 1'b0;
        value[30:23] = 8'($urandom_range(1, 254));
      end
    endcase
    return int'(value);
  endfunction

  // Operand of smo_prec: a norm, the binary32 value of an integer from 1 to 2^36
  function automatic int random_norm_operand();
    longint unsigned value;
    unique case ($urandom_range(
        0, 3
    ))
      0: value = longint'($urandom_range(1, 65536));
      1: value = 64'd1 << $urandom_range(0, 36);
      default: value = ({32'd0, $urandom()} << 4) | 64'($urandom_range(0, 15));
    endcase
    if (value == 0) value = 1;
    if (value > (64'd1 << 36)) value = 64'd1 << 36;
    return ldl_model_int_to_fp(longint'(value));
  endfunction

  function automatic bit directed_waiting(input int port);
    if (port == PORT_PREC) return 1'b0;
    return port == PORT_SINR ? srv_directed_sinr.size() != 0 : srv_directed_ssor.size() != 0;
  endfunction

  function automatic void reset_port(input int port);
    for (int tag = 0; tag < 16; tag++) begin
      if (srv_pending[port][tag]) srv_dropped[port]++;
      srv_pending[port][tag] = 1'b0;
    end
    if (port == PORT_SINR) srv_order_sinr.delete();
    else if (port == PORT_SSOR) srv_order_ssor.delete();
    else srv_order_prec.delete();
  endfunction

  task automatic check_rsp(input int port, input smo_scalar_rsp_t rsp);
    int expected_tag;
    string name = port == PORT_SINR ? "sinr" : port == PORT_SSOR ? "ssor" : "prec";
    if (port == PORT_SINR)
      expected_tag = srv_order_sinr.size() != 0 ? srv_order_sinr.pop_front() : -1;
    else if (port == PORT_SSOR)
      expected_tag = srv_order_ssor.size() != 0 ? srv_order_ssor.pop_front() : -1;
    else expected_tag = srv_order_prec.size() != 0 ? srv_order_prec.pop_front() : -1;
    if (!srv_pending[port][rsp.tag]) begin
      fail($sformatf("%s service response with unknown tag %0d", name, rsp.tag));
      return;
    end
    if (int'(rsp.tag) != expected_tag) begin
      fail($sformatf(
           "%s service response tag %0d out of order, expected tag %0d", name, rsp.tag, expected_tag
           ));
    end
    if (rsp.result !== srv_expected[port][rsp.tag]) begin
      fail($sformatf(
           "%s service tag %0d: got %h expected %h",
           name,
           rsp.tag,
           rsp.result,
           srv_expected[port][rsp.tag]
           ));
    end
    if (srv_directed_tag[port][rsp.tag]) srv_directed_checked++;
    if (service_window) srv_window[port]++;
    srv_pending[port][rsp.tag] = 1'b0;
    srv_checked[port]++;
  endtask

  // Next request of a port, or 0 when the port has nothing to send this cycle
  function automatic bit next_req(input int port, output smo_scalar_req_t req);
    int tag = srv_sent[port] % 16;
    req = '0;
    if (!directed_waiting(port) && !(service_on && random_req())) return 1'b0;
    if (srv_pending[port][tag]) return 1'b0;
    srv_directed_tag[port][tag] = directed_waiting(port);
    if (directed_waiting(port)) begin
      req = port == PORT_SINR ? srv_directed_sinr.pop_front() : srv_directed_ssor.pop_front();
    end else begin
      req.op = 3'($urandom_range(0, 3));
      if (service_only == 1) req.op = 3'($urandom_range(2, 3));
      if (service_only == 2) req.op = 3'($urandom_range(0, 1));
      req.a = random_float(100, 150, req.op == SMO_SCALAR_RECIP);
      req.b = random_float(100, 150, 1'b0);
      if (req.op == SMO_SCALAR_RSQRT) req.a = random_rsqrt_operand();
      // smo_prec asks mostly for reciprocal square roots of norms
      if (port == PORT_PREC && service_only != 2 && $urandom_range(0, 3) != 0) begin
        req.op = SMO_SCALAR_RSQRT;
        req.a  = random_norm_operand();
        srv_prec_rsqrt++;
      end
    end
    req.tag = 4'(tag);
    srv_expected[port][tag] = ldl_model_scalar(int'(req.op), int'(req.a), int'(req.b));
    srv_pending[port][tag] = 1'b1;
    if (port == PORT_SINR) srv_order_sinr.push_back(tag);
    else if (port == PORT_SSOR) srv_order_ssor.push_back(tag);
    else srv_order_prec.push_back(tag);
    srv_sent[port]++;
    return 1'b1;
  endfunction

  // A port may present a new request in the cycle after a transfer
  always @(posedge clk) begin
    if (!rst_n) begin
      sinr_ldl_req_valid <= 1'b0;
      reset_port(PORT_SINR);
    end else begin
      if (ldl_sinr_rsp_valid) check_rsp(PORT_SINR, ldl_sinr_rsp);
      if (!sinr_ldl_req_valid || sinr_ldl_req_ready) begin
        smo_scalar_req_t req;
        if (next_req(PORT_SINR, req)) begin
          sinr_ldl_req <= req;
          sinr_ldl_req_valid <= 1'b1;
        end else begin
          sinr_ldl_req_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ssor_ldl_req_valid <= 1'b0;
      reset_port(PORT_SSOR);
    end else begin
      if (ldl_ssor_rsp_valid) check_rsp(PORT_SSOR, ldl_ssor_rsp);
      if (!ssor_ldl_req_valid || ssor_ldl_req_ready) begin
        smo_scalar_req_t req;
        if (next_req(PORT_SSOR, req)) begin
          ssor_ldl_req <= req;
          ssor_ldl_req_valid <= 1'b1;
        end else begin
          ssor_ldl_req_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prec_ldl_req_valid <= 1'b0;
      reset_port(PORT_PREC);
    end else if (!PRECODER) begin
      // Random requests that the unit must ignore
      prec_ldl_req_valid <= 1'($urandom_range(0, 1));
      prec_ldl_req <= smo_scalar_req_t'({$urandom(), $urandom(), $urandom()});
    end else begin
      if (ldl_prec_rsp_valid) check_rsp(PORT_PREC, ldl_prec_rsp);
      if (!prec_ldl_req_valid || prec_ldl_req_ready) begin
        smo_scalar_req_t req;
        if (next_req(PORT_PREC, req)) begin
          prec_ldl_req <= req;
          prec_ldl_req_valid <= 1'b1;
        end else begin
          prec_ldl_req_valid <= 1'b0;
        end
      end
    end
  end

  // Without the precoder the third port must stay silent
  always @(posedge clk) begin
    if (rst_n && !PRECODER && (prec_ldl_req_ready || ldl_prec_rsp_valid))
      fail("smo_prec port active without the precoder");
  end

  // Gram driver
  //
  // Entries are driven from this block, which writes valid once a cycle. A stimulus task that drops valid after
  // a transfer and raises it again for the next entry in the same time step loses the second write when built
  // with --timing in Verilator 5.052 (the first nonblocking write of the step wins there), so the entry was
  // counted as sent while valid stayed low.
  smo_gram_t gram_queue[$];
  int gram_taken = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_ldl_gram_valid <= 1'b0;
    end else begin
      if (seq_ldl_gram_valid && seq_ldl_gram_ready) begin
        if (seq_ldl_gram.row == '0 && seq_ldl_gram.col == '0) prb_start_cycle.push_back(cycle);
        gram_taken <= gram_taken + 1;
      end
      if (!seq_ldl_gram_valid || seq_ldl_gram_ready) begin
        if (gram_queue.size() != 0 && $urandom_range(0, 99) >= gap_percent) begin
          seq_ldl_gram <= gram_queue.pop_front();
          seq_ldl_gram_valid <= 1'b1;
        end else begin
          seq_ldl_gram_valid <= 1'b0;
        end
      end
    end
  end

  // Stimulus
  task automatic random_gap();
    while ($urandom_range(0, 99) < gap_percent) @(posedge clk);
  endtask

  task automatic send_cfg(input smo_slot_t slot, input int mask, input int llr_scale,
                          input int var_kind);
    int variance[32];
    int wp[32];
    int kmin;
    smo_whiten_t expected;
    smo_job_cfg_t cfg;
    cfg = '0;
    for (int port = 0; port < 32; port++) begin
      unique case (var_kind)
        0: variance[port] = int'($urandom_range(1, 4000));
        1: variance[port] = int'($urandom() >> $urandom_range(0, 31));
        2: variance[port] = (port % 5 == 0) ? 0 : int'(32'hFFFF_FFF0 - port);
        // Ports near 12000 beside one dead port, one port 36 dB louder or one port 10 dB quieter
        VAR_DEAD_PORT: variance[port] = (port == 5) ? 0 : int'($urandom_range(11000, 13000));
        VAR_LOUD_PORT:
        variance[port] = (port == 9) ? 47_772_000 : int'($urandom_range(11000, 13000));
        default: variance[port] = (port == 20) ? 1200 : int'($urandom_range(11000, 13000));
      endcase
      cfg.noise_var[port] = variance[port];
    end
    cfg.slot = slot;
    cfg.port_mask = mask;
    cfg.llr_scale = 16'(llr_scale);
    slot_scale[slot] = llr_scale;
    ldl_model_whiten(variance, mask, wp, kmin);
    last_kmin = kmin;
    last_wp = wp;
    expected.slot = slot;
    expected.kmin = 4'(kmin);
    for (int port = 0; port < 32; port++) expected.wp[port] = 16'(wp[port]);
    exp_whiten.push_back(expected);
    random_gap();
    jobq_ldl_cfg <= cfg;
    jobq_ldl_cfg_valid <= 1'b1;
    do @(posedge clk); while (!jobq_ldl_cfg_ready);
    jobq_ldl_cfg_valid <= 1'b0;
  endtask

  function automatic int next_random_shift();
    shift_state ^= shift_state << 13;
    shift_state ^= shift_state >> 17;
    shift_state ^= shift_state << 5;
    return int'(shift_state % 16);
  endfunction

  // Shifts of the layers of a PRB by the current mode, zero at and above n
  function automatic void pick_shifts(input int n, input int tile_shift[8], output int shift[8]);
    for (int col = 0; col < 8; col++) begin
      unique case (shift_mode)
        SHIFT_TILE: shift[col] = tile_shift[col];
        SHIFT_ZERO: shift[col] = 0;
        SHIFT_FULL: shift[col] = 15;
        SHIFT_SPREAD: shift[col] = 15 - 2 * col;
        SHIFT_LAST_ZERO: shift[col] = (col == n - 1) ? 0 : 15;
        default: shift[col] = next_random_shift();
      endcase
      if (col >= n) shift[col] = 0;
      else shift_driven[shift[col]]++;
    end
  endfunction

  // Every row of M that is not zero peaks in [2^14, 2^15) against its own exponent, whatever the other rows
  task automatic check_row_peaks(input int n, input int m16[128], input int em[8],
                                 input string what);
    for (int row = 0; row < 8; row++) begin
      int peak = 0;
      for (int part = 0; part < 16; part++) begin
        int value = m16[row*16+part];
        if (value < 0) value = -value;
        if (value > peak) peak = value;
      end
      if (peak == 0 && em[row] != 0)
        fail($sformatf("%s: zero row %0d with exponent %0d", what, row, em[row]));
      if (peak != 0 && (peak < 16384 || row >= n))
        fail($sformatf("%s: row %0d of %0d peaks at %0d", what, row, n, peak));
    end
  endtask

  // A PRB with transform-precoded rows takes its expected values from the block's C model. Its other rows and
  // every statistic must also match the testbench's own model, which knows nothing of TP.
  task automatic expect_tp_rows(input int n, input int e, input longint gram[72],
                                input int shift[8], input int mods[8], input int llr_scale,
                                input int tp_rows, inout int m16[128], inout int em[8],
                                inout int beta[8], inout int erased[8], inout int sinr_bits[8],
                                inout int gain_bits[8], inout int invd_bits[8]);
    int c_m16[128];
    int c_em[8];
    int c_beta[8];
    int c_erased[8];
    int c_sinr[8];
    int c_gain[8];
    int c_invd[8];
    int c_lambda[8];
    bit whole;
    ldl_tp_model_prb(n, e, gram, shift, mods, llr_scale, tp_rows, c_m16, c_em, c_beta, c_erased,
                     c_sinr, c_gain, c_invd, c_lambda);
    whole = n > 0;
    for (int layer = 0; layer < n; layer++) whole &= (c_erased[layer] != 0);
    for (int row = 0; row < 8; row++) begin
      automatic bit tp = tp_rows[row];
      automatic
      bit
      same = c_erased[row] == erased[row] && c_sinr[row] == sinr_bits[row] &&
          c_gain[row] == gain_bits[row] && c_invd[row] == invd_bits[row];
      if (!tp) begin
        same &= c_em[row] == em[row] && c_beta[row] == beta[row];
        for (int part = 0; part < 16; part++) same &= c_m16[row*16+part] == m16[row*16+part];
      end
      if (!same) fail($sformatf("row %0d: the C model and the testbench model differ", row));
      if (tp && row < n) begin
        automatic bit zero_row = 1'b1;
        for (int part = 0; part < 16; part++) zero_row &= c_m16[row*16+part] == 0;
        if (c_lambda[row] != (c_erased[row] != 0 ? 0 : TP_SCALE_BITS))
          fail($sformatf("TP row %0d: model lambda %h", row, c_lambda[row]));
        if (c_erased[row] != 0) begin
          if (!zero_row || c_em[row] != 0) fail($sformatf("erased TP row %0d is not zero", row));
          if (whole) tp_erased_whole++;
          else tp_erased_pivot++;
        end else begin
          tp_kept_rows++;
          if (erased[0] != 0) tp_kept_beside_erased++;
          if (llr_scale == 0) tp_scale_zero_rows++;
          if (c_em[row] < tp_em_min) tp_em_min = c_em[row];
          if (c_em[row] > tp_em_max) tp_em_max = c_em[row];
          if (c_em[row] < TP_EM_LOW || c_em[row] > TP_EM_HIGH)
            fail($sformatf(
                 "TP row %0d: em %0d outside %0d to %0d", row, c_em[row], TP_EM_LOW, TP_EM_HIGH));
        end
      end
    end
    m16 = c_m16;
    em = c_em;
    erased = c_erased;
    sinr_bits = c_sinr;
    gain_bits = c_gain;
    invd_bits = c_invd;
    for (int row = 0; row < 8; row++) beta[row] = tp_rows[row] ? 0 : c_beta[row];
  endtask

  task automatic send_prb(input smo_slot_t slot, input int prb, input int n, input int kind,
                          input int snr_db, input int seed, input int llr_scale,
                          input int tp_rows = 0);
    longint gram[72];
    int e;
    int mods[8];
    int m16[128];
    int em[8];
    int beta[8];
    int erased[8];
    int sinr_bits[8];
    int gain_bits[8];
    int invd_bits[8];
    real residual;
    real min_pivot;
    real g_max;
    real rounding;
    smo_layer_ctx_t [SMO_LAYERS-1:0] ctx;
    int index;
    int target;
    bit any_erased;
    int tile_shift[8];
    int shift[8];

    ldl_gen_prb(seed, kind, n, snr_db, gram, e, tile_shift);
    pick_shifts(n, tile_shift, shift);
    for (int layer = 0; layer < 8; layer++) begin
      mods[layer] = $urandom_range(0, 3);
      if (fixed_mod >= 0) mods[layer] = fixed_mod;
      ctx[layer] = '0;
      ctx[layer].tp = tp_rows[layer];
      ctx[layer].mod = smo_mod_e'(mods[layer]);
      ctx[layer].report_idx = 6'($urandom_range(0, 63));
    end
    ldl_model_prb(n, e, gram, shift, mods, slot_scale[slot], m16, em, beta, erased, sinr_bits,
                  gain_bits, invd_bits, residual, min_pivot, g_max);
    if (tp_rows != 0) begin
      expect_tp_rows(n, e, gram, shift, mods, slot_scale[slot], tp_rows, m16, em, beta, erased,
                     sinr_bits, gain_bits, invd_bits);
    end
    check_row_peaks(n, m16, em, $sformatf("PRB %0d kind %0d", prb, kind));
    last_em  = em;
    last_m16 = m16;
    for (int row = 0; row < n; row++) begin
      if (erased[row] == 0 && em[row] < kept_em_min) kept_em_min = em[row];
      if (erased[row] == 0 && em[row] > kept_em_max) kept_em_max = em[row];
    end
    if (kind == 5) spread_rows += n;

    // Checks on the model's own arithmetic
    any_erased = 1'b0;
    for (int layer = 0; layer < n; layer++) any_erased |= (erased[layer] != 0);
    if (!any_erased) begin
      rounding = RECIP_EPS + 4.0 * n * UNIT_ROUND;
      if (residual > worst_residual) worst_residual = residual;
      if (residual / (rounding * g_max) > worst_residual_ratio)
        worst_residual_ratio = residual / (rounding * g_max);
      if (g_max > worst_g_max) worst_g_max = g_max;
      if (g_max > G_CAP) begin
        fail($sformatf(
             "kept PRB with g_max %g above 2^12, kind %0d n %0d snr %0d", g_max, kind, n, snr_db));
      end
      if (residual > rounding * g_max) begin
        fail($sformatf(
             "residual %g above (eps + 4nu) g_max = %g, kind %0d n %0d snr %0d",
             residual,
             rounding * g_max,
             kind,
             n,
             snr_db
             ));
      end
      if (residual > rounding * G_CAP) begin
        fail($sformatf(
             "residual %g above the bound %g, kind %0d n %0d snr %0d",
             residual,
             rounding * G_CAP,
             kind,
             n,
             snr_db
             ));
      end
      if (min_pivot <= 0.0) fail("non-positive pivot without erasure");
    end
    if ((kind == 3 || (kind == 2 && snr_db >= 30)) && n >= 2 && !(erased[0] != 0 && erased[1] != 0)) begin
      fail($sformatf("identical columns not erased: kind %0d n %0d snr %0d", kind, n, snr_db));
    end
    begin
      real sinr_db = ldl_model_sinr_error_db(n, e, gram);
      if (sinr_db > worst_sinr_db) worst_sinr_db = sinr_db;
      if (sinr_db > SINR_ERROR_DB)
        fail($sformatf("SINR of a kept layer off by %g dB, kind %0d", sinr_db, kind));
    end
    if ((kind == 0 || kind == 1) && any_erased)
      fail($sformatf("erasure on a regular channel, kind %0d", kind));
    for (int layer = 0; layer < n; layer++) erased_layers += erased[layer];
    if (!any_erased) kept_prbs++;
    else if (erased[0] != 0 && erased[n-1] != 0) erased_prbs++;

    for (int row = 0; row < 8; row++) begin
      smo_minv_row_t expected;
      expected = '0;
      expected.slot = slot;
      expected.prb = 9'(prb);
      expected.row = 3'(row);
      expected.last = (row == 7);
      expected.exponent = 8'(em[row]);
      expected.erased = erased[row][0];
      expected.beta = 18'(beta[row]);
      for (int col = 0; col < 8; col++) begin
        expected.value[col].re = 16'(m16[(row*8+col)*2]);
        expected.value[col].im = 16'(m16[(row*8+col)*2+1]);
      end
      exp_rows.push_back(expected);
    end
    for (int layer = 0; layer < n; layer++) begin
      smo_layer_stat_t stat;
      stat.slot = slot;
      stat.prb = 9'(prb);
      stat.layer = 3'(layer);
      stat.report_idx = ctx[layer].report_idx;
      stat.last = (layer == n - 1);
      stat.erased = erased[layer][0];
      stat.gain = gain_bits[layer];
      stat.inv_diag = invd_bits[layer];
      stat.noise = '0;
      stat.sinr = sinr_bits[layer];
      exp_stats.push_back(stat);
    end

    index  = 0;
    target = gram_taken + 36;
    for (int row = 0; row < 8; row++) begin
      for (int col = row; col < 8; col++) begin
        smo_gram_t item;
        item = '0;
        item.slot = slot;
        item.prb = 9'(prb);
        item.n_layers = 4'(n);
        item.layer = ctx;
        item.exponent = 5'(e);
        for (int col_index = 0; col_index < 8; col_index++)
        item.col_shift[col_index] = 4'(shift[col_index]);
        item.row = 3'(row);
        item.col = 3'(col);
        item.last = (index == 35);
        item.value.re = 40'(gram[2*index]);
        item.value.im = 40'(gram[2*index+1]);
        gram_queue.push_back(item);
        index++;
      end
    end
    do @(posedge clk); while (gram_taken != target);
    prb_count++;
  endtask

  // Precoding job: alpha instead of the noise table, and a whitening item of zeros
  task automatic send_prec_cfg(input smo_slot_t slot, input int mask, input int alpha_bits);
    smo_whiten_t  expected;
    smo_job_cfg_t cfg;
    cfg = '0;
    for (int port = 0; port < 32; port++) cfg.noise_var[port] = $urandom();
    cfg.slot = slot;
    cfg.job_type = SMO_JOB_PRECODE;
    cfg.alpha = alpha_bits;
    cfg.port_mask = mask;
    cfg.llr_scale = 16'($urandom());
    slot_alpha[slot] = alpha_bits;
    expected = '0;
    expected.slot = slot;
    exp_whiten.push_back(expected);
    random_gap();
    jobq_ldl_cfg <= cfg;
    jobq_ldl_cfg_valid <= 1'b1;
    do @(posedge clk); while (!jobq_ldl_cfg_ready);
    jobq_ldl_cfg_valid <= 1'b0;
  endtask

  // Alpha as binary32 from its level in dB, with random low mantissa bits so that it is rarely a round value
  function automatic int alpha_of_db(input real alpha_db);
    return ldl_model_fp_of_db(alpha_db, int'($urandom_range(0, 4095)));
  endfunction

  // One precoding PRB: rows only, with beta 0 and the erasures of the pivots
  task automatic send_prec_prb(input smo_slot_t slot, input int prb, input int n, input int kind,
                               input int snr_db, input int seed);
    longint gram[72];
    int e;
    int m16[128];
    int em[8];
    int erased[8];
    real residual;
    real g_max;
    smo_layer_ctx_t [SMO_LAYERS-1:0] ctx;
    int index;
    int target;
    bit any_erased;
    int tile_shift[8];
    int shift[8];

    ldl_gen_prb(seed, kind, n, snr_db, gram, e, tile_shift);
    pick_shifts(n, tile_shift, shift);
    for (int layer = 0; layer < 8; layer++) begin
      ctx[layer] = '0;
      ctx[layer].mod = smo_mod_e'($urandom_range(0, 3));
      ctx[layer].report_idx = 6'($urandom_range(0, 63));
    end
    ldl_model_prec_prb(n, e, gram, shift, slot_alpha[slot], m16, em, erased, residual, g_max);
    check_row_peaks(n, m16, em, $sformatf("precoding PRB %0d kind %0d", prb, kind));
    if (kind == 5) spread_rows += n;

    any_erased = 1'b0;
    for (int layer = 0; layer < n; layer++) any_erased |= (erased[layer] != 0);
    if (kind == 3 && n >= 2 && !(erased[0] != 0 && erased[1] != 0)) begin
      fail($sformatf("precoding: identical columns not erased, n %0d alpha %h", n, slot_alpha[slot]
           ));
    end
    if ((kind == 0 || kind == 1) && any_erased)
      fail($sformatf("precoding: erasure on a regular channel, kind %0d snr %0d", kind, snr_db));
    if ((kind == 0 || kind == 1) && residual > prec_worst_residual) prec_worst_residual = residual;
    for (int layer = 0; layer < n; layer++) prec_erased_layers += erased[layer];

    for (int row = 0; row < 8; row++) begin
      smo_minv_row_t expected;
      expected = '0;
      expected.slot = slot;
      expected.prb = 9'(prb);
      expected.row = 3'(row);
      expected.last = (row == 7);
      expected.exponent = 8'(em[row]);
      expected.erased = erased[row][0];
      for (int col = 0; col < 8; col++) begin
        expected.value[col].re = 16'(m16[(row*8+col)*2]);
        expected.value[col].im = 16'(m16[(row*8+col)*2+1]);
      end
      exp_rows.push_back(expected);
    end

    index  = 0;
    target = gram_taken + 36;
    for (int row = 0; row < 8; row++) begin
      for (int col = row; col < 8; col++) begin
        smo_gram_t item;
        item = '0;
        item.slot = slot;
        item.prb = 9'(prb);
        item.n_layers = 4'(n);
        item.layer = ctx;
        item.exponent = 5'(e);
        for (int col_index = 0; col_index < 8; col_index++)
        item.col_shift[col_index] = 4'(shift[col_index]);
        item.row = 3'(row);
        item.col = 3'(col);
        item.last = (index == 35);
        item.value.re = 40'(gram[2*index]);
        item.value.im = 40'(gram[2*index+1]);
        gram_queue.push_back(item);
        index++;
      end
    end
    do @(posedge clk); while (gram_taken != target);
    prb_count++;
    prec_prbs++;
  endtask

  // Reciprocals on the smo_sinr port and reciprocal square roots on the smo_ssor port, both of zero, negative
  // and subnormal operands (result +0), each followed by a valid one so that a flag that lands on the wrong
  // operation shows on either side
  task automatic service_recip_directed();
    localparam logic [31:0] INVALID[RECIP_PAIRS] = '{
        32'h0000_0000,
        32'h8000_0000,
        32'h0000_0001,
        32'h007F_FFFF,
        32'h8000_0001,
        32'h807F_FFFF,
        32'hBF80_0000,
        32'hC020_0000,
        32'h8080_0000,
        32'hFF7F_FFFF,
        32'hFF80_0000,
        32'h0040_0000
    };
    localparam logic [31:0] VALID[RECIP_PAIRS] = '{
        32'h3F80_0000,
        32'h0080_0000,
        32'h4040_0000,
        32'h3F7F_FFFF,
        32'h7E00_0000,
        32'h7E80_0000,
        32'h7F7F_FFFF,
        32'h0080_0001,
        32'h3FFF_FFFF,
        32'h4B80_0000,
        32'h3400_0000,
        32'h3F80_0001
    };
    // Edges of the reciprocal square root: f at 1, just below 2 and 4, and the ends of the exponent range
    localparam logic [31:0] RSQRT_VALID[RSQRT_PAIRS] = '{
        32'h3F80_0000,
        32'h4080_0000,
        32'h407F_FFFF,
        32'h3FFF_FFFF,
        32'h0080_0000,
        32'h0100_0000,
        32'h7F7F_FFFF,
        32'h7F00_0000,
        32'h3E80_0001,
        32'h4F80_0000,
        32'h0000_0001,
        32'h3F7F_FFFF
    };
    int first_count = srv_directed_checked;
    int guard = 0;
    for (int pair = 0; pair < RECIP_PAIRS; pair++) begin
      smo_scalar_req_t req;
      req = '0;
      req.op = SMO_SCALAR_RECIP;
      req.b = random_float(100, 150, 1'b0);
      req.a = INVALID[pair];
      srv_directed_sinr.push_back(req);
      req.a = VALID[pair];
      srv_directed_sinr.push_back(req);
    end
    for (int pair = 0; pair < RSQRT_PAIRS; pair++) begin
      smo_scalar_req_t req;
      req = '0;
      req.op = SMO_SCALAR_RSQRT;
      req.b = random_float(100, 150, 1'b0);
      req.a = INVALID[pair];
      srv_directed_ssor.push_back(req);
      req.a = RSQRT_VALID[pair];
      srv_directed_ssor.push_back(req);
    end
    while (srv_directed_checked - first_count < 2 * (RECIP_PAIRS + RSQRT_PAIRS) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 20000) fail("directed reciprocals not answered");
  endtask

  task automatic finish_test();
    repeat (100) @(posedge clk);
    $display("PRBs %0d, erased layers %0d, worst residual %g (bound %g for 8 layers)", prb_count,
             erased_layers, worst_residual, (RECIP_EPS + 32.0 * UNIT_ROUND) * G_CAP);
    $display(
        "worst residual / ((eps + 4nu) g_max): %g, worst g_max of a PRB with no erased layer: %g",
        worst_residual_ratio, worst_g_max);
    $display("service: smo_sinr port %0d of %0d checked, smo_ssor port %0d of %0d checked",
             srv_checked[0], srv_sent[0], srv_checked[1], srv_sent[1]);
    if (PRECODER) begin
      $display("service: smo_prec port %0d of %0d checked, %0d of them RSQRT of a norm",
               srv_checked[2], srv_sent[2], srv_prec_rsqrt);
      $display(
          "precoding PRBs %0d, erased layers %0d, worst residual of an i.i.d. or correlated PRB %g",
          prec_prbs, prec_erased_layers, prec_worst_residual);
      $display("cycles from first Gram entry to last M row, precoding, 8 layers, no stalls: %0d",
               prec_cycles);
    end
    $display(
        "worst SINR difference of kept layers from a double-precision inverse: %g dB (bound %g)",
        worst_sinr_db, SINR_ERROR_DB);
    $display("directed reciprocals checked: %0d", srv_directed_checked);
    $display("rows of PRBs with layers spread over 30 dB: %0d", spread_rows);
    begin
      string counts = "";
      foreach (shift_driven[value]) counts = {counts, $sformatf(" %0d", shift_driven[value])};
      $display("column shifts driven, by value 0 to 15:%s", counts);
    end
    $display("em of kept rows of detection PRBs: %0d to %0d (range -13 to 39)", kept_em_min,
             kept_em_max);
    if (!directed_only) begin
      foreach (shift_driven[value]) begin
        if (shift_driven[value] == 0) fail($sformatf("column shift %0d never driven", value));
      end
    end
    if (!directed_only && spread_rows == 0) fail("no PRB with layers spread over 30 dB");
    $display("cycles from first Gram entry to last M row, 8 layers, no stalls: %0d", worst_cycles);
    if (srv_checked[PORT_SINR] == 0 || srv_checked[PORT_SSOR] == 0)
      fail("a service port had no response checked");
    if (PRECODER && !directed_only && (srv_prec_rsqrt == 0 || prec_prbs == 0))
      fail("no precoding PRB or no smo_prec request checked");
    if (srv_checked[PORT_PREC] + srv_dropped[PORT_PREC] != srv_sent[PORT_PREC])
      fail("smo_prec requests left unanswered");
    if (srv_checked[PORT_SINR] + srv_dropped[PORT_SINR] != srv_sent[PORT_SINR] ||
        srv_checked[PORT_SSOR] + srv_dropped[PORT_SSOR] != srv_sent[PORT_SSOR])
      fail("service requests left unanswered");
    if (!directed_only && (worst_cycles == 0 || worst_cycles > PRB_BUDGET_CYCLES))
      fail($sformatf("PRB took %0d cycles, budget %0d", worst_cycles, PRB_BUDGET_CYCLES));
    if (PRECODER && !directed_only && (prec_cycles == 0 || prec_cycles > PRB_BUDGET_CYCLES))
      fail($sformatf("precoding PRB took %0d cycles, budget %0d", prec_cycles, PRB_BUDGET_CYCLES));
    if (smo_chk_pkg::failures != 0)
      fail($sformatf("%0d checker assertions failed", smo_chk_pkg::failures));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  task automatic wait_idle();
    int guard = 0;
    while ((exp_rows.size() != 0 || exp_stats.size() != 0 || exp_whiten.size() != 0) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 20000) fail("outputs did not drain");
  endtask

  initial begin
    rst_n = 1'b0;
    jobq_ldl_cfg_valid = 1'b0;
    jobq_ldl_cfg = '0;
    if (!$value$plusargs("seed=%d", seed_base)) seed_base = 1;
    shift_state = 32'h9E37_79B9 ^ (32'(seed_base) * 32'd2_654_435_761);
    if (shift_state == 0) shift_state = 1;
    if ($test$plusargs("service_recip")) directed_only = 1'b1;
    begin
      real recip_error;
      recip_error = ldl_model_recip_error();
      $display("largest relative error of recip: %g (bound %g)", recip_error, RECIP_EPS);
      if (recip_error > RECIP_EPS) fail("recip error above the figure of doc/ldl.rst");
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Three layers close to dependent. Every pivot passes the reliability test, and from about 25 dB the gain
    // cap erases the PRB. Both outcomes must occur, so that the checks of kept PRBs run near the cap.
    if ($test$plusargs("three_layer_dependence")) begin
      directed_only = 1'b1;
      service_on = 1'b1;
      send_cfg(1'b0, 32'hFFFF_FFFF, 256, 0);
      for (int snr = 10; snr <= 50; snr += 5) begin
        for (int rep = 0; rep < 3; rep++)
        send_prb(1'b0, 400 + snr + rep, 3, 4, snr, seed_base + rep, 256);
      end
      wait_idle();
      service_on = 1'b0;
      $display("three-layer PRBs: %0d kept, %0d erased whole", kept_prbs, erased_prbs);
      if (kept_prbs == 0 || erased_prbs == 0) fail("three-layer cases missed either outcome");
      finish_test();
    end

    // Transform-precoded rows in exact mode: one TP layer, or two, at every position beside up to seven others,
    // erasure by an unreliable pivot and by the gain cap, a job of LLR scale 0, and the cycles of an eight-layer
    // PRB with and without a TP row
    if ($test$plusargs("tp")) begin
      directed_only = 1'b1;
      service_on = 1'b1;
      send_cfg(1'b0, 32'hFFFF_FFFF, 256, 0);
      send_cfg(1'b1, int'($urandom()), int'($urandom_range(1, 65535)), 1);
      for (int n = 1; n <= 8; n++) begin
        for (int rep = 0; rep < 4; rep++) begin
          automatic int kind = (rep == 3 && n >= 2) ? 5 : rep % 2;
          automatic int tp_layer = (n + 3 * rep) % n;
          automatic int tp_rows = 1 << tp_layer;
          if (rep == 2 && n >= 2) tp_rows |= 1 << ((tp_layer + 1) % n);
          send_prb(smo_slot_t'(rep % 2), 200 + 4 * n + rep, n, kind, int'($urandom_range(0, 30)),
                   seed_base * 31 + 4 * n + rep, slot_scale[rep%2], tp_rows);
        end
      end
      wait_idle();

      // Column shifts all 0, all 15 and spread, with the TP layer alone at 0 and 30 dB and beside others
      send_cfg(1'b0, 32'hFFFF_FFFF, 256, 0);
      for (int mode = SHIFT_ZERO; mode <= SHIFT_SPREAD; mode++) begin
        shift_mode = shift_mode_e'(mode);
        for (int snr = 0; snr <= 30; snr += 30) begin
          send_prb(1'b0, 240 + mode * 4 + snr / 15, 1, 0, snr, seed_base * 37 + mode * 4 + snr, 256,
                   1);
          send_prb(1'b0, 241 + mode * 4 + snr / 15, 6, 1, snr, seed_base * 37 + mode * 4 + snr + 1,
                   256, 1 << 5);
        end
      end
      shift_mode = SHIFT_RANDOM;
      wait_idle();

      // Layers 0 and 1 identical with tiny noise: their pivots erase them, so a TP layer at 0 or 1 gets a
      // zero row and one at 2 is kept beside them
      for (int n = 2; n <= 8; n += 2) begin
        for (int snr = 30; snr <= 40; snr += 10) begin
          send_prb(1'b0, 260 + n + snr / 10, n, 2, snr, seed_base * 41 + n + snr, 256,
                   1 << (snr == 30 ? 0 : 1));
          if (n >= 3)
            send_prb(1'b0, 280 + n + snr / 10, n, 2, snr, seed_base * 43 + n + snr, 256, 1 << 2);
        end
      end
      for (int n = 2; n <= 8; n += 3)
      send_prb(1'b0, 300 + n, n, 3, 0, seed_base * 47 + n, 256, 1 << (n - 1));
      wait_idle();

      // Three layers close to dependent: from about 25 dB the gain cap erases the whole PRB, whatever the row
      for (int snr = 20; snr <= 50; snr += 10) begin
        for (int n = 3; n <= 5; n++) begin
          send_prb(1'b0, 320 + snr + n, n, 4, snr, seed_base * 53 + snr + n, 256, 1 << (n - 1));
        end
      end
      wait_idle();

      // LLR scale 0 zeroes every other row, and the TP row keeps its scale
      send_cfg(1'b1, 32'hFFFF_FFFF, 0, 0);
      for (int n = 1; n <= 8; n += 3)
      send_prb(1'b1, 380 + n, n, 1, 15, seed_base * 59 + n, 0, 1 << (n / 2));
      wait_idle();
      $display(
          "TP rows: %0d kept (%0d beside erased layers, %0d at LLR scale 0), %0d erased by a pivot,",
          tp_kept_rows, tp_kept_beside_erased, tp_scale_zero_rows, tp_erased_pivot);
      $display("%0d erased with the whole PRB, em of kept TP rows %0d to %0d (range %0d to %0d)",
               tp_erased_whole, tp_em_min, tp_em_max, TP_EM_LOW, TP_EM_HIGH);
      if (tp_kept_beside_erased == 0 || tp_scale_zero_rows == 0 || tp_erased_pivot == 0 ||
          tp_erased_whole == 0)
        fail("a TP outcome did not occur");

      // The TP row adds no cycle
      service_on = 1'b0;
      gap_percent = 0;
      stall_percent = 0;
      send_cfg(1'b1, 32'hFFFF_FFFF, 1000, 0);
      wait_idle();
      repeat (10) @(posedge clk);
      for (int rep = 0; rep < 2; rep++) begin
        int plain_cycles;
        send_prb(1'b1, 390 + rep, 8, rep, 30, seed_base * 61 + rep, 1000);
        wait_idle();
        plain_cycles = last_cycles;
        send_prb(1'b1, 392 + rep, 8, rep, 30, seed_base * 61 + rep, 1000, 1 << (3 + 4 * rep));
        wait_idle();
        $display("cycles of an eight-layer PRB, no stalls: %0d without a TP row, %0d with one",
                 plain_cycles, last_cycles);
        if (last_cycles != plain_cycles || last_cycles > PRB_BUDGET_CYCLES)
          fail($sformatf("PRB with a TP row took %0d cycles, %0d without", last_cycles, plain_cycles
               ));
      end
      gap_percent   = 30;
      stall_percent = 30;
      finish_test();
    end

    // Precoding on near-dependent layers with alpha far below the valid range of 1 to 2^64 (2^-20 and the
    // smallest normal number), or with the same cases at alpha 1.0, the smallest valid value. Below the range
    // the floored pivots make reciprocals of up to 2^126, and binary32 intermediates can overflow, for which the
    // arithmetic defines no result.
    if (PRECODER && ($test$plusargs("prec_tiny_alpha") || $test$plusargs("prec_alpha_one"))) begin
      automatic bit alpha_one = $test$plusargs("prec_alpha_one");
      directed_only = 1'b1;
      service_on = 1'b1;
      for (int job = 0; job < 2; job++) begin
        send_prec_cfg(smo_slot_t'(job), 32'hFFFF_FFFF,
                      alpha_one ? 32'h3F80_0000 : job == 0 ? 32'h3580_0000 : 32'h0080_0000);
        for (int rep = 0; rep < 12; rep++) begin
          send_prec_prb(smo_slot_t'(job), 800 + 20 * job + rep, 3 + rep % 6, (rep % 2 != 0) ? 4 : 2,
                        5 + 3 * rep, seed_base * 4000 + 20 * job + rep);
        end
        wait_idle();
      end
      service_on = 1'b0;
      finish_test();
    end

    if (PRECODER && $test$plusargs("prec_upper_clamp")) prec_upper_clamp_directed();

    // Directed: invalid reciprocals alone, then beside the whitening and the program's reciprocals
    service_recip_directed();
    fork
      send_cfg(1'b0, 32'hFFFF_FFFF, 256, 1);
      service_recip_directed();
    join
    fork
      begin
        send_prb(1'b0, 300, 8, 0, 20, seed_base + 300, 256);
        send_prb(1'b0, 301, 3, 1, 10, seed_base + 301, 256);
      end
      begin
        service_recip_directed();
        service_recip_directed();
      end
    join
    wait_idle();
    if (srv_directed_checked != 4 * 2 * (RECIP_PAIRS + RSQRT_PAIRS))
      fail($sformatf("directed reciprocals: %0d answered", srv_directed_checked));

    // Both ports at full rate on an idle unit, then beside a job's whitening
    service_on = 1'b1;
    service_flood = 1'b1;
    repeat (2000) @(posedge clk);
    send_cfg(1'b0, 32'hFFFF_FFFF, 256, 1);
    wait_idle();
    service_on = 1'b0;
    service_flood = 1'b0;
    repeat (40) @(posedge clk);

    // Fairness: every port at full rate on one unit, the reciprocal unit and then lane 3. Each port can hand
    // over a request every second cycle, so with three ports a unit that favoured some would starve another.
    for (int unit = 1; unit <= 2; unit++) begin
      int total;
      service_only = unit;
      service_on = 1'b1;
      service_flood = 1'b1;
      repeat (50) @(posedge clk);
      srv_window = '{0, 0, 0};
      service_window = 1'b1;
      repeat (1000) @(posedge clk);
      service_window = 1'b0;
      service_on = 1'b0;
      service_flood = 1'b0;
      repeat (40) @(posedge clk);
      total = srv_window[0] + srv_window[1] + srv_window[2];
      $display("%s at full rate: responses per port %0d %0d %0d",
               unit == 1 ? "reciprocals" : "lane operations", srv_window[0], srv_window[1],
               srv_window[2]);
      for (int port = 0; port < PORTS; port++) begin
        if (srv_window[port] * (PORTS + 1) < total)
          fail($sformatf(
               "port %0d got %0d of %0d responses at full rate", port, srv_window[port], total));
      end
    end
    service_only = 0;

    if (directed_only) finish_test();

    // Directed: the noise floor. The bulk of the ports is near 12000 (k = 6), so the floor is k = 3. A dead port
    // is raised to it, a port 36 dB louder (k = 12) or 10 dB quieter (k = 5) keeps its own variance, one enabled
    // port sets kmin alone, and with no enabled port kmin is 0.
    begin
      int dead_wp_min;
      send_cfg(1'b0, 32'hFFFF_FFFF, 256, VAR_DEAD_PORT);
      dead_wp_min = 32767;
      for (int port = 0; port < 32; port++) begin
        if (port != 5 && last_wp[port] < dead_wp_min) dead_wp_min = last_wp[port];
      end
      if (last_kmin != 3 || last_wp[5] != 32767 || dead_wp_min < 2048)
        fail($sformatf(
             "dead port: kmin %0d, its wp %0d, smallest other wp %0d",
             last_kmin,
             last_wp[5],
             dead_wp_min
             ));
      send_prb(1'b0, 20, 8, 1, 20, seed_base + 20, 256);
      send_cfg(1'b1, 32'hFFFF_FFFF, 256, VAR_LOUD_PORT);
      if (last_kmin != 6) fail($sformatf("loud port: kmin %0d, expected 6", last_kmin));
      send_prb(1'b1, 21, 4, 0, 20, seed_base + 21, 256);
      send_cfg(1'b0, 32'hFFFF_FFFF, 256, VAR_QUIET_PORT);
      if (last_kmin != 5) fail($sformatf("quiet port: kmin %0d, expected 5", last_kmin));
      send_cfg(1'b1, 32'h0000_0020, 256, VAR_DEAD_PORT);
      if (last_kmin != 0 || last_wp[5] != 32767)
        fail($sformatf("dead port alone: kmin %0d wp %0d", last_kmin, last_wp[5]));
      send_cfg(1'b0, 32'h0010_0000, 256, VAR_QUIET_PORT);
      if (last_kmin != 5) fail($sformatf("quiet port alone: kmin %0d, expected 5", last_kmin));
      send_cfg(1'b1, 32'h0000_0000, 256, VAR_DEAD_PORT);
      if (last_kmin != 0) fail($sformatf("no enabled port: kmin %0d", last_kmin));
      send_cfg(1'b0, 32'hFFFF_FFDF, 256, VAR_DEAD_PORT);
      if (last_kmin != 6) fail($sformatf("dead port disabled: kmin %0d, expected 6", last_kmin));
      wait_idle();
    end

    // Directed: layers spread evenly over 30 dB on correlated channels, 2 to 8 layers, the strongest at 30 and
    // 40 dB. Each row must keep its own exponent.
    send_cfg(1'b1, 32'hFFFF_FFFF, 256, 0);
    for (int n = 2; n <= 8; n++) begin
      send_prb(1'b1, 40 + n, n, 5, 30, seed_base * 9 + n, 256);
      send_prb(1'b1, 50 + n, n, 5, 40, seed_base * 9 + 10 + n, 256);
    end
    wait_idle();

    // Directed: column shifts all 0, all 15, spread from 15 down to 1 and those of the generated columns, on
    // i.i.d., correlated and spread layers
    send_cfg(1'b0, 32'hFFFF_FFFF, 256, 0);
    for (int mode = SHIFT_TILE; mode <= SHIFT_SPREAD; mode++) begin
      shift_mode = shift_mode_e'(mode);
      for (int size = 0; size < 3; size++) begin
        send_prb(1'b0, 60 + 10 * mode + size, 1 + 3 * size + (size / 2), 0, 20,
                 seed_base * 17 + 10 * mode + size, 256);
        send_prb(1'b0, 63 + 10 * mode + size, 1 + 3 * size + (size / 2), 1, 25,
                 seed_base * 17 + 10 * mode + 3 + size, 256);
        send_prb(1'b0, 66 + 10 * mode + size, 2 + 3 * size, 5, 30,
                 seed_base * 17 + 10 * mode + 6 + size, 256);
      end
    end
    wait_idle();

    // Directed: c_(n-1) = 0 and every other shift 15, so the last used column holds the largest parts of most
    // rows. Rows where its imaginary part alone reaches 2^14 must occur both below eight layers and at eight,
    // where the column is the last of the row.
    begin
      automatic int last_im_rows[2] = '{0, 0};
      send_cfg(1'b1, 32'hFFFF_FFFF, 256, 0);
      shift_mode = SHIFT_LAST_ZERO;
      for (int n = 2; n <= 8; n++) begin
        for (int rep = 0; rep < 3; rep++) begin
          send_prb(1'b1, 130 + 3 * n + rep, n, rep % 2, 20 + 5 * rep, seed_base * 23 + 3 * n + rep,
                   256);
          for (int row = 0; row < n; row++) begin
            automatic int top_parts = 0;
            automatic bit last_im_top = 1'b0;
            for (int part = 0; part < 16; part++) begin
              automatic int value = last_m16[row*16+part];
              if (value < 0) value = -value;
              if (value >= 16384) top_parts++;
              if (value >= 16384 && part == 2 * (n - 1) + 1) last_im_top = 1'b1;
            end
            if (last_im_top && top_parts == 1) last_im_rows[n==8]++;
          end
        end
      end
      wait_idle();
      shift_mode = SHIFT_RANDOM;
      $display(
          "rows peaking in the imaginary part of the last column: %0d below eight layers, %0d at eight",
          last_im_rows[0], last_im_rows[1]);
      if (last_im_rows[0] == 0 || last_im_rows[1] == 0)
        fail("no row peaking in the imaginary part of the last column");
    end

    // One 256-QAM layer at LLR scale 1 with c_0 = 15: M_00 is about 2^-9.7, so em_0 = 24 + 15 = 39, the top
    // of its range
    send_cfg(1'b1, 32'hFFFF_FFFF, 1, 0);
    fixed_mod  = 3;
    shift_mode = SHIFT_FULL;
    send_prb(1'b1, 59, 1, 0, 20, seed_base * 17 + 59, 1);
    if (last_em[0] != 39)
      fail($sformatf("one 256-QAM layer with c_0 = 15: em %0d, expected 39", last_em[0]));
    wait_idle();
    fixed_mod  = -1;
    shift_mode = SHIFT_RANDOM;

    // Directed: review case of identical columns at 2^30, and identical columns with tiny noise
    send_cfg(1'b0, 32'hFFFF_FFFF, 256, 0);
    for (int n = 2; n <= 8; n += 3) send_prb(1'b0, n, n, 3, 0, seed_base + n, 256);
    for (int snr = 0; snr <= 40; snr += 10)
    send_prb(1'b0, 10 + snr, 2 + snr / 10, 2, snr, seed_base + snr, 256);
    wait_idle();

    // Cycle count at full rate, eight layers, each PRB once with the service idle and once with every service
    // port at full rate. The service takes only what the program leaves free, so the two counts must be equal.
    gap_percent   = 0;
    stall_percent = 0;
    send_cfg(1'b1, 32'hFFFF_FFFF, 1000, 0);
    wait_idle();
    repeat (10) @(posedge clk);
    for (int rep = 0; rep < 4; rep++) begin
      int quiet_cycles;
      service_on = 1'b0;
      service_flood = 1'b0;
      send_prb(1'b1, 100 + rep, 8, rep % 2, 30, seed_base * 7 + rep, 1000);
      wait_idle();
      quiet_cycles = last_cycles;
      service_on = 1'b1;
      service_flood = 1'b1;
      send_prb(1'b1, 110 + rep, 8, rep % 2, 30, seed_base * 7 + rep, 1000);
      wait_idle();
      if (last_cycles != quiet_cycles)
        fail($sformatf(
             "PRB took %0d cycles beside the service, %0d alone", last_cycles, quiet_cycles));
    end
    if (PRECODER) begin
      send_prec_cfg(1'b0, 32'hFFFF_FFFF, alpha_of_db(0.0));
      wait_idle();
      for (int rep = 0; rep < 4; rep++) begin
        int quiet_cycles;
        service_on = 1'b0;
        service_flood = 1'b0;
        send_prec_prb(1'b0, 120 + rep, 8, rep % 2, 20, seed_base * 11 + rep);
        wait_idle();
        quiet_cycles = last_cycles;
        service_on = 1'b1;
        service_flood = 1'b1;
        send_prec_prb(1'b0, 130 + rep, 8, rep % 2, 20, seed_base * 11 + rep);
        wait_idle();
        if (last_cycles != quiet_cycles) begin
          fail($sformatf(
               "precoding PRB took %0d cycles beside the service, %0d alone",
               last_cycles,
               quiet_cycles
               ));
        end
        if (last_cycles > prec_cycles) prec_cycles = last_cycles;
      end
      send_cfg(1'b0, 32'hFFFF_FFFF, 256, 0);
      wait_idle();
    end
    service_flood = 1'b0;
    gap_percent = 30;
    stall_percent = 30;

    // Random: 1 to 8 layers, i.i.d. and correlated, 0 to 30 dB, with service traffic
    service_on = 1'b1;
    send_cfg(1'b1, int'($urandom()), int'($urandom_range(1, 65535)), 1);
    for (int rep = 0; rep < 60; rep++) begin
      send_prb(smo_slot_t'(rep % 2), rep, $urandom_range(1, 8), $urandom_range(0, 1),
               $urandom_range(0, 30), seed_base * 1000 + rep, int'($urandom_range(1, 65535)));
      if (rep % 20 == 7) wait_idle();
      if (rep % 20 == 7)
        send_cfg(smo_slot_t'(rep % 2), int'($urandom()), int'($urandom_range(1, 65535)), rep % 3);
    end
    wait_idle();

    if (PRECODER) begin
      // Precoding: 1 to 8 layers, i.i.d. and correlated, alpha 0 to 20 dB and channel power 0 to 30 dB above it
      for (int job = 0; job < 4; job++) begin
        automatic int alpha_db = int'($urandom_range(0, 20));
        send_prec_cfg(smo_slot_t'(job % 2), int'($urandom()), alpha_of_db(real'(alpha_db)));
        for (int rep = 0; rep < 15; rep++) begin
          send_prec_prb(smo_slot_t'(job % 2), 500 + 20 * job + rep, $urandom_range(1, 8),
                        $urandom_range(0, 1), alpha_db + int'($urandom_range(0, 30)),
                        seed_base * 2000 + 20 * job + rep);
        end
        wait_idle();
      end

      // Rows of very unequal size: layers spread over 30 dB on correlated channels, the strongest 40 dB above
      // alpha
      send_prec_cfg(1'b0, 32'hFFFF_FFFF, alpha_of_db(10.0));
      for (int n = 2; n <= 8; n++) send_prec_prb(1'b0, 560 + n, n, 5, 50, seed_base * 13 + n);
      wait_idle();

      // Column shifts all 0, all 15, spread and generated, on i.i.d., correlated and spread layers
      send_prec_cfg(1'b0, 32'hFFFF_FFFF, alpha_of_db(10.0));
      for (int mode = SHIFT_TILE; mode <= SHIFT_SPREAD; mode++) begin
        shift_mode = shift_mode_e'(mode);
        for (int size = 0; size < 3; size++) begin
          send_prec_prb(1'b0, 580 + 10 * mode + size, 1 + 3 * size + (size / 2), 0, 30,
                        seed_base * 19 + 10 * mode + size);
          send_prec_prb(1'b0, 583 + 10 * mode + size, 1 + 3 * size + (size / 2), 1, 30,
                        seed_base * 19 + 10 * mode + 3 + size);
          send_prec_prb(1'b0, 586 + 10 * mode + size, 2 + 3 * size, 5, 40,
                        seed_base * 19 + 10 * mode + 6 + size);
        end
      end
      wait_idle();
      shift_mode = SHIFT_RANDOM;

      // Identical columns (every Gram entry 2^30) with alpha 1 and 256 must erase layers 0 and 1
      send_prec_cfg(1'b0, 32'hFFFF_FFFF, 32'h3F80_0000);
      for (int n = 2; n <= 8; n += 3) send_prec_prb(1'b0, 600 + n, n, 3, 0, seed_base + n);
      wait_idle();
      send_prec_cfg(1'b1, 32'hFFFF_FFFF, 32'h4380_0000);
      for (int n = 2; n <= 8; n += 3) send_prec_prb(1'b1, 610 + n, n, 3, 0, seed_base + n);
      wait_idle();

      // Near-singular: two layers one LSB apart, and three layers close to dependent, with alpha from 0 to
      // 30 dB and the channel 0 to 40 dB above it. With the diagonal 15 to 35 dB above alpha the second pivot
      // lies within rounding of alpha and still passes the reliability test, so the floor at alpha is reached.
      for (int job = 0; job < 4; job++) begin
        send_prec_cfg(smo_slot_t'(job % 2), 32'hFFFF_FFFF, alpha_of_db(real'(10 * job)));
        for (int offset = 0; offset <= 40; offset += 5) begin
          send_prec_prb(smo_slot_t'(job % 2), 620 + 50 * job + offset, 2 + offset / 10, 2,
                        10 * job + offset, seed_base + 50 * job + offset);
          send_prec_prb(smo_slot_t'(job % 2), 621 + 50 * job + offset, 3, 4, 10 * job + offset,
                        seed_base + 50 * job + offset);
        end
        wait_idle();
      end

      // Layers 0 and 1 one LSB apart at 70 dB with alpha 10 dB: the second pivot is rounding error of the order
      // of alpha, about one in ten falls below alpha, it is erased, and the later layers are kept with a Schur
      // complement formed through the floored pivot
      send_prec_cfg(1'b0, 32'hFFFF_FFFF, alpha_of_db(10.0));
      for (int rep = 0; rep < 40; rep++) begin
        send_prec_prb(1'b0, 820 + rep, 3 + rep % 6, 2, 70, seed_base * 5000 + rep);
      end
      wait_idle();

      // Detection and precoding jobs on the two slots, PRB after PRB
      send_cfg(1'b0, int'($urandom()), int'($urandom_range(1, 65535)), 0);
      send_prec_cfg(1'b1, int'($urandom()), alpha_of_db(real'($urandom_range(0, 20))));
      for (int rep = 0; rep < 16; rep++) begin
        if (rep % 2 == 0) begin
          send_prb(1'b0, 700 + rep, $urandom_range(1, 8), $urandom_range(0, 1), $urandom_range(0, 30
                   ), seed_base * 3000 + rep, slot_scale[0]);
        end else begin
          send_prec_prb(1'b1, 700 + rep, $urandom_range(1, 8), $urandom_range(0, 1), $urandom_range(
                        10, 40), seed_base * 3000 + rep);
        end
      end
      wait_idle();
    end

    // Reset in the middle of a PRB, then a transfer in the first cycle after reset
    fork
      send_prb(1'b0, 200, 8, 0, 20, seed_base + 200, 256);
    join_none
    repeat (40) @(posedge clk);
    rst_n <= 1'b0;
    disable fork;
    gram_queue.delete();
    jobq_ldl_cfg_valid <= 1'b0;
    repeat (3) @(posedge clk);
    exp_rows.delete();
    exp_stats.delete();
    exp_whiten.delete();
    prb_start_cycle.delete();
    slot_scale[0] = 0;
    slot_scale[1] = 0;
    rst_n <= 1'b1;
    gap_percent = 0;
    send_cfg(1'b0, 32'h0000_FFFF, 512, 2);
    send_prb(1'b0, 201, 4, 1, 25, seed_base + 201, 512);
    gap_percent = 30;
    send_prb(1'b1, 202, 1, 0, 5, seed_base + 202, 100);
    wait_idle();
    send_cfg(1'b1, 0, 300, 0);
    send_prb(1'b1, 203, 3, 0, 15, seed_base + 203, 300);
    wait_idle();
    if (PRECODER) begin
      send_prec_cfg(1'b0, 32'hFFFF_FFFF, alpha_of_db(3.0));
      send_prec_prb(1'b0, 204, 5, 0, 15, seed_base + 204);
      send_prb(1'b1, 205, 4, 1, 15, seed_base + 205, 300);
      wait_idle();
    end
    service_on = 1'b0;
    finish_test();
  end

  // Upper clamp of a_i at recip(alpha). A Gram matrix of the block is positive semidefinite, so a_i' stays at
  // or below 1 / alpha there up to rounding and no generated case reaches the clamp. smo_ldl takes any Hermitian
  // input, and a zero or small diagonal under larger off-diagonal entries gives a_i' above recip(alpha) in
  // layers that are kept. The clamp is seen at the clamp stage, and every M row is checked against the model.
  int prec_ceiling_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_clamp.recip_pre_q == LDL_PRE_CLAMP && dut.u_clamp.prb_precode_q &&
        ldl_fp_less(
            dut.u_clamp.prb_ceiling_q, dut.u_clamp.recip_src_q
        ))
      prec_ceiling_cycles++;
  end

  task automatic send_prec_gram(input smo_slot_t slot, input int prb, input int n, input int e,
                                input longint gram[72], inout int kept);
    int m16[128];
    int em[8];
    int erased[8];
    real residual;
    real g_max;
    int index;
    int target;
    int shift[8];

    pick_shifts(n, '{8{0}}, shift);
    ldl_model_prec_prb(n, e, gram, shift, slot_alpha[slot], m16, em, erased, residual, g_max);
    for (int layer = 0; layer < n; layer++) kept += (erased[layer] == 0);
    for (int row = 0; row < 8; row++) begin
      smo_minv_row_t expected;
      expected = '0;
      expected.slot = slot;
      expected.prb = 9'(prb);
      expected.row = 3'(row);
      expected.last = (row == 7);
      expected.exponent = 8'(em[row]);
      expected.erased = erased[row][0];
      for (int col = 0; col < 8; col++) begin
        expected.value[col].re = 16'(m16[(row*8+col)*2]);
        expected.value[col].im = 16'(m16[(row*8+col)*2+1]);
      end
      exp_rows.push_back(expected);
    end

    index  = 0;
    target = gram_taken + 36;
    for (int row = 0; row < 8; row++) begin
      for (int col = row; col < 8; col++) begin
        smo_gram_t item;
        item = '0;
        item.slot = slot;
        item.prb = 9'(prb);
        item.n_layers = 4'(n);
        item.exponent = 5'(e);
        for (int col_index = 0; col_index < 8; col_index++)
        item.col_shift[col_index] = 4'(shift[col_index]);
        item.row = 3'(row);
        item.col = 3'(col);
        item.last = (index == 35);
        item.value.re = 40'(gram[2*index]);
        item.value.im = 40'(gram[2*index+1]);
        gram_queue.push_back(item);
        index++;
      end
    end
    do @(posedge clk); while (gram_taken != target);
    prb_count++;
    prec_prbs++;
  endtask

  task automatic prec_upper_clamp_directed();
    int kept = 0;
    int case_count = 0;
    int parts[3] = '{256, 512, 717};
    directed_only = 1'b1;
    service_on = 1'b1;

    // Alpha 2^20 LSB^2; off-diagonal 1/4, 1/2 and 0.7 of alpha, at channel exponents 0 and 3
    send_prec_cfg(1'b0, 32'hFFFF_FFFF, 32'h4980_0000);
    foreach (parts[k]) begin
      for (int e = 0; e <= 3; e += 3) begin
        for (int n = 2; n <= 8; n += 3) begin
          longint gram[72];
          int index = 0;
          longint scale = longint'(1) << (2 * e);
          int part = parts[k];
          for (int row = 0; row < 8; row++) begin
            for (int col = row; col < 8; col++) begin
              gram[2*index]   = 0;
              gram[2*index+1] = 0;
              // Diagonal alpha/16 on odd cases, a phase of 90 degrees on every second pair
              if (row < n && col == row && case_count % 2 == 1) gram[2*index] = scale * 65536;
              if (row < n && col < n && col == row + 1) begin
                if (row % 2 == 0) gram[2*index] = scale * part * 1024;
                else gram[2*index+1] = scale * part * 1024;
              end
              index++;
            end
          end
          send_prec_gram(1'b0, 900 + case_count, n, e, gram, kept);
          case_count++;
        end
      end
    end
    wait_idle();
    service_on = 1'b0;
    $display("upper clamp: %0d PRBs, %0d kept layers, %0d cycles with the clamp at recip(alpha)",
             case_count, kept, prec_ceiling_cycles);
    if (kept == 0 || prec_ceiling_cycles == 0)
      fail("the upper clamp of a_i was not reached in a kept layer");
    finish_test();
  endtask

endmodule
