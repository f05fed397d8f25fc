// Random source, knobs and failure reporting shared by the testbench classes

longint unsigned smo_tb_cycle;
int unsigned smo_tb_fail_count;
string smo_tb_first_fail;
int unsigned smo_tb_fail_print_limit = 40;
bit smo_tb_verbose;

function automatic void smo_tb_fail(string message);
  if (smo_tb_fail_count == 0) smo_tb_first_fail = message;
  smo_tb_fail_count++;
  if (smo_tb_fail_count <= smo_tb_fail_print_limit)
    $display("[%0d] MISMATCH: %s", smo_tb_cycle, message);
endfunction

function automatic void smo_tb_assert_fail(string message);
  $error("%s", message);
  smo_tb_fail(message);
endfunction

function automatic void smo_tb_note(string message);
  $display("[%0d] %s", smo_tb_cycle, message);
endfunction

function automatic string smo_tb_status_name(int status);
  case (status)
    0: return "OK";
    1: return "DESC_ERR";
    2: return "FETCH_ERR";
    3: return "READ_ERR";
    4: return "WRITE_ERR";
    5: return "UNSUPPORTED";
    default: return $sformatf("STATUS_%0d", status);
  endcase
endfunction

function automatic real smo_tb_fp32_real(bit [31:0] bits);
  real mantissa = real'(bits[22:0]) / 8388608.0;
  int  exponent = int'(bits[30:23]);
  real value;
  if (exponent == 0) value = mantissa * 2.0 ** (-126);
  else value = (1.0 + mantissa) * 2.0 ** (exponent - 127);
  return bits[31] ? -value : value;
endfunction

// Positive normal real to binary32, rounded to nearest even; shortreal is avoided because Verilator lacks it
function automatic bit [31:0] smo_tb_binary32(real value);
  bit [63:0] bits = $realtobits(value);
  int exponent = int'(bits[62:52]) - 1023 + 127;
  bit [23:0] mantissa = {1'b0, bits[51:29]};
  bit [28:0] rest = bits[28:0];
  if (rest > 29'h1000_0000 || (rest == 29'h1000_0000 && mantissa[0])) mantissa++;
  if (mantissa[23]) begin
    mantissa = '0;
    exponent++;
  end
  if (exponent <= 0) return 32'h0;
  if (exponent >= 255) return 32'h7F80_0000;
  return {bits[63], 8'(exponent), mantissa[22:0]};
endfunction

// Status precedence: DESC > UNSUPPORTED > FETCH > READ > WRITE
function automatic int smo_tb_status_rank(int status);
  case (status)
    1: return 5;
    5: return 4;
    2: return 3;
    3: return 2;
    4: return 1;
    default: return 0;
  endcase
endfunction

function automatic int smo_tb_status_merge(int a, int b);
  return (smo_tb_status_rank(a) >= smo_tb_status_rank(b)) ? a : b;
endfunction

// xorshift64* so that stimulus does not depend on the simulator's generator
class smo_tb_rng;
  local bit [63:0] state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'd1;
    void'(next64());
    void'(next64());
  endfunction

  function bit [63:0] next64();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function bit [31:0] next32();
    bit [63:0] value = next64();
    return value[63:32];
  endfunction

  // Inclusive range
  function int unsigned range(int unsigned low, int unsigned high);
    bit [63:0] span;
    if (high <= low) return low;
    span = 64'(high) - 64'(low) + 64'd1;
    return low + int'(64'(next32()) % span);
  endfunction

  function bit chance(int unsigned percent);
    return range(0, 99) < percent;
  endfunction

  function smo_pkg::smo_beat_t beat();
    smo_pkg::smo_beat_t value;
    for (int w = 0; w < 8; w++) value[64*w+:64] = next64();
    return value;
  endfunction
endclass

// Knobs of one test run
class smo_tb_cfg;
  string test_name = "smoke";
  longint unsigned seed = 1;
  longint unsigned watchdog_cycles = 200_000;

  // Memory latency, AR handshake to first R beat and last W beat to B
  int unsigned rd_latency_min = 240;
  int unsigned rd_latency_max = 720;
  int unsigned wr_latency_min = 240;
  int unsigned wr_latency_max = 720;

  // Chance per burst of a latency from the second range instead, 0 for none
  int unsigned rd_latency_alt_pct = 0;
  int unsigned rd_latency_alt_min = 0;
  int unsigned rd_latency_alt_max = 0;
  int unsigned wr_latency_alt_pct = 0;
  int unsigned wr_latency_alt_min = 0;
  int unsigned wr_latency_alt_max = 0;

  // Handshake probabilities in percent per cycle
  int unsigned arready_pct = 100;
  int unsigned rvalid_pct = 100;
  int unsigned awready_pct = 100;
  int unsigned wready_pct = 100;
  int unsigned bvalid_pct = 100;
  int unsigned interleave_pct = 25;

  // Register port delays in cycles
  int unsigned axil_delay_max = 0;
  int unsigned axil_ready_delay_max = 0;

  string sinr_dump_path = "build/sinr_stat.txt";

  function void backpressure(int unsigned percent);
    arready_pct = percent;
    rvalid_pct = percent;
    awready_pct = percent;
    wready_pct = percent;
    bvalid_pct = percent;
    axil_delay_max = 4;
    axil_ready_delay_max = 4;
  endfunction

  function void fast_memory();
    rd_latency_min = 10;
    rd_latency_max = 60;
    wr_latency_min = 10;
    wr_latency_max = 60;
  endfunction
endclass
