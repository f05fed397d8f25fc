// Job description, its memory image and the random job builder

typedef enum int {
  SMO_TB_REGION_NONE,
  SMO_TB_REGION_DESC,
  SMO_TB_REGION_UE,
  SMO_TB_REGION_GROUP,
  SMO_TB_REGION_NOISE,
  SMO_TB_REGION_CHAN,
  SMO_TB_REGION_IQ,
  SMO_TB_REGION_LLR,
  SMO_TB_REGION_REPORT,
  SMO_TB_REGION_CPL,
  SMO_TB_REGION_GRID,
  SMO_TB_REGION_SCRATCH
} smo_tb_region_e;

localparam int SMO_TB_REGIONS = 12;

localparam longint unsigned SMO_TB_ADDR_MASK = 64'h0000_FFFF_FFFF_FFC0;

function automatic longint unsigned smo_tb_rd_mem(longint unsigned addr, int bytes);
  longint unsigned value = 0;
  for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | 64'(smo_mem_rd8(addr + i));
  return value;
endfunction

function automatic void smo_tb_wr_mem(longint unsigned addr, longint unsigned value, int bytes);
  for (int i = 0; i < bytes; i++) smo_mem_wr8(addr + i, 8'(value >> (8 * i)));
endfunction

function automatic int smo_tb_popcount(longint unsigned value);
  int count = 0;
  for (int i = 0; i < 64; i++) count += int'(value[i]);
  return count;
endfunction

// Transform-precoding sizes of the interface specification: N, M1 and M2
localparam int SMO_TB_TP_SIZES = 53;
localparam int SMO_TB_TP_PRBS[SMO_TB_TP_SIZES] = '{
    1, 2, 3, 4, 5, 6, 8, 9, 10, 12, 15, 16, 18, 20, 24, 25, 27, 30, 32, 36, 40, 45, 48, 50, 54, 60, 64,
    72, 75, 80, 81, 90, 96, 100, 108, 120, 125, 128, 135, 144, 150, 160, 162, 180, 192, 200, 216, 225,
    240, 243, 250, 256, 270
};
localparam int SMO_TB_TP_M1[SMO_TB_TP_SIZES] = '{
    12, 24, 36, 48, 60, 12, 16, 9, 15, 12, 15, 16, 9, 15, 12, 15, 9, 15, 48, 36, 30, 36, 36, 40, 54, 48,
    48, 36, 60, 60, 36, 36, 48, 30, 54, 48, 50, 64, 54, 36, 60, 48, 54, 36, 48, 60, 54, 45, 60, 54, 50,
    48, 54
};
localparam int SMO_TB_TP_M2[SMO_TB_TP_SIZES] = '{
    1, 1, 1, 1, 1, 6, 6, 12, 8, 12, 12, 12, 24, 16, 24, 20, 36, 24, 8, 12, 16, 15, 16, 15, 12, 15, 16,
    24, 15, 16, 27, 30, 24, 40, 24, 30, 30, 24, 30, 48, 30, 40, 36, 60, 48, 40, 48, 60, 48, 54, 60, 64,
    60
};

function automatic int smo_tb_tp_index(int prbs);
  for (int i = 0; i < SMO_TB_TP_SIZES; i++) if (SMO_TB_TP_PRBS[i] == prbs) return i;
  return -1;
endfunction

// Bytes of one data symbol in a scratch half (H), 0 for a size outside the table
function automatic longint unsigned smo_tb_tp_symbol_bytes(int prbs);
  int i = smo_tb_tp_index(prbs);
  if (i < 0) return 0;
  return 64 * 64'(SMO_TB_TP_M2[i]) * 64'((SMO_TB_TP_M1[i] + 15) / 16);
endfunction

// Byte offset of allocation subcarrier k within a scratch half of one data symbol
function automatic longint unsigned smo_tb_tp_sample_offset(int prbs, int k);
  int i = smo_tb_tp_index(prbs);
  int m1 = SMO_TB_TP_M1[i];
  int m2 = SMO_TB_TP_M2[i];
  int k1 = k % m1;
  int k2 = k / m1;
  return 64 * 64'(m2 * (k1 / 16) + k2) + 4 * 64'(k1 % 16);
endfunction

class smo_tb_ue;
  longint unsigned llr_base;
  int prb_total;
  int n_layers;
  int qm[8];
  byte unsigned reserved;
  bit tp;

  function int bytes_per_re();
    int total = 0;
    if (n_layers < 1 || n_layers > 8) return 0;
    for (int v = 0; v < n_layers; v++) total += qm[v];
    return total;
  endfunction
endclass

class smo_tb_group;
  int first_prb;
  int prb_count;
  int n_ue;
  int ue[8];
  byte unsigned reserved[3];
endclass

// One detection or precode job as software writes it
class smo_tb_job;
  // Descriptor fields, raw as written
  longint unsigned iq_base;
  longint unsigned chan_base;
  longint unsigned noise_base;
  longint unsigned group_base;
  longint unsigned ue_base;
  longint unsigned report_base;
  int unsigned iq_stride;
  bit [31:0] port_mask = '1;
  bit [15:0] symbol_mask = 16'h0001;
  int n_groups;
  int n_ues;
  bit [7:0] mode;
  bit [7:0] omega;
  bit [15:0] llr_scale = 16'h0100;

  smo_tb_ue ues[$];
  smo_tb_group groups[$];
  bit [31:0] noise[32];

  // Scratch entry of a TP job (entry n_ues of the UE table)
  longint unsigned scratch_base;
  int unsigned scratch_size;
  int unsigned scratch_reserved;

  // Data generation
  int chan_shift[32];
  int iq_shift[32];
  bit [31:0] zero_ports;
  bit [31:0] full_ports;
  int identical_columns;
  bit write_data = 1;
  int symbol_shift = 2;

  // Addresses of the layout as the block must use them
  function longint unsigned base(longint unsigned raw);
    return raw & SMO_TB_ADDR_MASK;
  endfunction

  // SSOR mode with its sweeps and omega (value/128); bits 3 and 7 of mode stay as they are
  function void set_ssor(int sweeps, int omega_value);
    mode[2] = 1'b1;
    mode[6:4] = 3'(sweeps);
    omega = 8'(omega_value);
  endfunction

  function void set_exact();
    mode[2] = 1'b0;
    mode[6:4] = 3'd0;
    omega = 8'd0;
  endfunction

  function bit is_ssor();
    return mode[2];
  endfunction

  // Precoding job: alpha and output shift live in noise_base, grid_stride in llr_scale
  function bit is_precode();
    return mode[1:0] == 2'd1;
  endfunction

  function void set_precode(bit [31:0] alpha_bits, int out_shift, int grid_stride_units);
    mode[1:0] = 2'd1;
    mode[2] = 1'b0;
    noise_base = {noise_base[63:36], 4'(out_shift), alpha_bits};
    llr_scale = 16'(grid_stride_units);
  endfunction

  // Transform-precoded detection job (job type 2)
  function bit is_tp_job();
    return mode[1:0] == 2'd2;
  endfunction

  function void set_tp_job();
    mode[1:0] = 2'd2;
  endfunction

  function bit is_tp_ue(int u);
    return is_tp_job() && ues[u].tp;
  endfunction

  function int ue_table_beats();
    return (n_ues + (is_tp_job() ? 1 : 0) + 3) / 4;
  endfunction

  // Scratch area of a TP UE: 2 L H bytes, one after the other in UE order
  function longint unsigned scratch_area_bytes(int u);
    if (!is_tp_ue(u)) return 0;
    return 2 * 64'(data_symbols()) * smo_tb_tp_symbol_bytes(ues[u].prb_total);
  endfunction

  function longint unsigned scratch_offset(int u);
    longint unsigned offset = 0;
    for (int i = 0; i < u; i++) offset += scratch_area_bytes(i);
    return offset;
  endfunction

  function longint unsigned scratch_total();
    return scratch_offset(ues.size());
  endfunction

  // Scratch bytes an OK job writes: every phase-1 word, and the first pass's output when M2 > 1
  function longint unsigned scratch_written_bytes(int u);
    int i;
    if (!is_tp_ue(u)) return 0;
    i = smo_tb_tp_index(ues[u].prb_total);
    if (i < 0) return 0;
    return 64'(data_symbols()) * 48 * 64'(ues[u].prb_total) * ((SMO_TB_TP_M2[i] > 1) ? 2 : 1);
  endfunction

  function bit [31:0] alpha_bits();
    return noise_base[31:0];
  endfunction

  function int out_shift();
    return int'(noise_base[35:32]);
  endfunction

  function longint unsigned grid_stride_bytes();
    return 64 * 64'(llr_scale);
  endfunction

  // End of the last group's PRBs
  function int prb_end();
    if (groups.size() == 0) return 0;
    return groups[groups.size()-1].first_prb + groups[groups.size()-1].prb_count;
  endfunction

  function longint unsigned grid_symbol_base(int symbol);
    return base(report_base) + 64'(symbol) * grid_stride_bytes();
  endfunction

  function longint unsigned grid_span();
    return 13 * grid_stride_bytes() + 64'(SMO_MAX_PRB) * SMO_GRID_RUN_BYTES;
  endfunction

  function int data_symbols();
    return smo_tb_popcount(64'(symbol_mask[13:0]));
  endfunction

  function int total_layers();
    int total = 0;
    foreach (ues[u]) total += ues[u].n_layers;
    return total;
  endfunction

  function int group_layers(int g);
    int total = 0;
    for (int i = 0; i < groups[g].n_ue && i < 8; i++)
    if (groups[g].ue[i] >= 0 && groups[g].ue[i] < ues.size())
      total += ues[groups[g].ue[i]].n_layers;
    return total;
  endfunction

  function longint unsigned llr_length(int u);
    return 64'(data_symbols()) * 12 * 64'(ues[u].prb_total) * 64'(ues[u].bytes_per_re());
  endfunction

  function longint unsigned iq_span();
    longint unsigned stride = 64'(iq_stride) & ~64'h3F;
    longint unsigned grid = 64'(SMO_MAX_PRB) * (is_precode() ? SMO_LSYM_TILE_BYTES : SMO_IQ_TILE_BYTES);
    return (stride * 13 + grid > 14 * grid) ? stride * 13 + grid : 14 * grid;
  endfunction

  function int prb_count_total();
    int total = 0;
    foreach (groups[g]) total += groups[g].prb_count;
    return total;
  endfunction

  // Descriptor image
  function void desc_image(ref byte unsigned image[64]);
    longint unsigned fields[6];
    fields = '{iq_base, chan_base, noise_base, group_base, ue_base, report_base};
    for (int f = 0; f < 6; f++) for (int i = 0; i < 8; i++) image[8*f+i] = 8'(fields[f] >> (8 * i));
    for (int i = 0; i < 4; i++) image[48+i] = 8'(iq_stride >> (8 * i));
    for (int i = 0; i < 4; i++) image[52+i] = 8'(port_mask >> (8 * i));
    image[56] = symbol_mask[7:0];
    image[57] = symbol_mask[15:8];
    image[58] = 8'(n_groups);
    image[59] = 8'(n_ues);
    image[60] = mode;
    image[61] = omega;
    image[62] = llr_scale[7:0];
    image[63] = llr_scale[15:8];
  endfunction

  function void write_desc(longint unsigned addr);
    byte unsigned image[64];
    desc_image(image);
    for (int i = 0; i < 64; i++) smo_mem_wr8(addr + i, image[i]);
  endfunction

  // Tables and noise as software writes them
  function void write_tables();
    foreach (ues[u]) begin
      longint unsigned entry = base(ue_base) + 16 * u;
      bit [31:0] qm_word = '0;
      for (int v = 0; v < 8; v++) qm_word[4*v+:4] = 4'(ues[u].qm[v]);
      smo_tb_wr_mem(entry, ues[u].llr_base, 8);
      smo_tb_wr_mem(entry + 8, 64'(ues[u].prb_total), 2);
      smo_tb_wr_mem(entry + 10, 64'(ues[u].n_layers), 1);
      smo_tb_wr_mem(entry + 11, 64'(ues[u].reserved | 8'(ues[u].tp)), 1);
      smo_tb_wr_mem(entry + 12, 64'(qm_word), 4);
    end
    if (is_tp_job()) begin
      longint unsigned entry = base(ue_base) + 16 * ues.size();
      smo_tb_wr_mem(entry, scratch_base, 8);
      smo_tb_wr_mem(entry + 8, 64'(scratch_size), 4);
      smo_tb_wr_mem(entry + 12, 64'(scratch_reserved), 4);
    end
    foreach (groups[g]) begin
      longint unsigned entry = base(group_base) + 16 * g;
      smo_tb_wr_mem(entry, 64'(groups[g].first_prb), 2);
      smo_tb_wr_mem(entry + 2, 64'(groups[g].prb_count), 2);
      smo_tb_wr_mem(entry + 4, 64'(groups[g].n_ue), 1);
      for (int i = 0; i < 3; i++) smo_tb_wr_mem(entry + 5 + i, 64'(groups[g].reserved[i]), 1);
      for (int i = 0; i < 8; i++) smo_tb_wr_mem(entry + 8 + i, 64'(groups[g].ue[i]), 1);
    end
    if (!is_precode())
      for (int p = 0; p < 32; p++) smo_tb_wr_mem(base(noise_base) + 4 * p, 64'(noise[p]), 4);
  endfunction

  // One beat of 16 port samples
  function smo_beat_t sample_beat(smo_tb_rng rng, int half, ref int shift[32]);
    smo_beat_t value = '0;
    for (int k = 0; k < 16; k++) begin
      int port = 16 * half + k;
      bit [31:0] r = rng.next32();
      logic signed [15:0] re = r[15:0];
      logic signed [15:0] im = r[31:16];
      if (zero_ports[port]) begin
        re = 0;
        im = 0;
      end else if (full_ports[port]) begin
        re = r[0] ? 16'sh7FFF : 16'sh8000;
        im = r[1] ? 16'sh7FFF : 16'sh8001;
      end else begin
        re = re >>> shift[port];
        im = im >>> shift[port];
      end
      value[32*k+:32] = {im, re};
    end
    return value;
  endfunction

  // Two subcarriers of eight layer symbol slots
  function smo_beat_t layer_symbol_beat(smo_tb_rng rng);
    smo_beat_t value = '0;
    for (int k = 0; k < 16; k++) begin
      bit [31:0] r = rng.next32();
      logic signed [15:0] re = r[15:0];
      logic signed [15:0] im = r[31:16];
      re = re >>> symbol_shift;
      im = im >>> symbol_shift;
      value[32*k+:32] = {im, re};
    end
    return value;
  endfunction

  // Channel columns of every PRB in the groups and IQ tiles of every data symbol
  function void write_samples(smo_tb_rng rng);
    bit [63:0] strb_all = '1;
    if (!write_data) return;
    foreach (groups[g]) begin
      int layers = group_layers(g);
      if (layers > 8) layers = 8;
      for (
          int prb = groups[g].first_prb;
          prb < groups[g].first_prb + groups[g].prb_count && prb < SMO_MAX_PRB;
          prb++
      ) begin
        smo_beat_t column[2];
        for (int j = 0; j < layers; j++) begin
          longint unsigned addr = base(
              chan_base
          ) + 64'(prb) * SMO_CHAN_PRB_BYTES + 64'(j) * SMO_CHAN_COL_BYTES;
          if (j == 0 || j >= identical_columns) begin
            column[0] = sample_beat(rng, 0, chan_shift);
            column[1] = sample_beat(rng, 1, chan_shift);
          end
          smo_mem_wr_beat(addr, column[0], strb_all);
          smo_mem_wr_beat(addr + 64, column[1], strb_all);
        end
        for (int l = 0; l < 14; l++) begin
          if (!symbol_mask[l]) continue;
          if (is_precode()) begin
            for (int b = 0; b < SMO_LSYM_TILE_BEATS; b++) begin
              longint unsigned addr = base(
                  iq_base
              ) + 64'(l) * (64'(iq_stride) & ~64'h3F) + 64'(prb) * SMO_LSYM_TILE_BYTES + 64'(b) * 64;
              smo_mem_wr_beat(addr, layer_symbol_beat(rng), strb_all);
            end
            continue;
          end
          for (int b = 0; b < SMO_IQ_TILE_BEATS; b++) begin
            longint unsigned addr = base(
                iq_base
            ) + 64'(l) * (64'(iq_stride) & ~64'h3F) + 64'(prb) * SMO_IQ_TILE_BYTES + 64'(b) * 64;
            smo_mem_wr_beat(addr, sample_beat(rng, b % 2, iq_shift), strb_all);
          end
        end
      end
    end
  endfunction

  // Read a job back from memory (also used for case images)
  function void read_from(longint unsigned desc_addr);
    iq_base = smo_tb_rd_mem(desc_addr + 0, 8);
    chan_base = smo_tb_rd_mem(desc_addr + 8, 8);
    noise_base = smo_tb_rd_mem(desc_addr + 16, 8);
    group_base = smo_tb_rd_mem(desc_addr + 24, 8);
    ue_base = smo_tb_rd_mem(desc_addr + 32, 8);
    report_base = smo_tb_rd_mem(desc_addr + 40, 8);
    iq_stride = 32'(smo_tb_rd_mem(desc_addr + 48, 4));
    port_mask = 32'(smo_tb_rd_mem(desc_addr + 52, 4));
    symbol_mask = 16'(smo_tb_rd_mem(desc_addr + 56, 2));
    n_groups = int'(smo_tb_rd_mem(desc_addr + 58, 1));
    n_ues = int'(smo_tb_rd_mem(desc_addr + 59, 1));
    mode = 8'(smo_tb_rd_mem(desc_addr + 60, 1));
    omega = 8'(smo_tb_rd_mem(desc_addr + 61, 1));
    llr_scale = 16'(smo_tb_rd_mem(desc_addr + 62, 2));
    ues.delete();
    groups.delete();
    for (int u = 0; u < n_ues && u < SMO_MAX_UES; u++) begin
      smo_tb_ue ue = new();
      longint unsigned entry = base(ue_base) + 16 * u;
      bit [31:0] qm_word = 32'(smo_tb_rd_mem(entry + 12, 4));
      ue.llr_base  = smo_tb_rd_mem(entry, 8);
      ue.prb_total = int'(smo_tb_rd_mem(entry + 8, 2));
      ue.n_layers  = int'(smo_tb_rd_mem(entry + 10, 1));
      ue.reserved  = 8'(smo_tb_rd_mem(entry + 11, 1));
      ue.tp        = ue.reserved[0];
      for (int v = 0; v < 8; v++) ue.qm[v] = int'(qm_word[4*v+:4]);
      ues.push_back(ue);
    end
    if (is_tp_job() && n_ues <= SMO_MAX_UES) begin
      longint unsigned entry = base(ue_base) + 16 * n_ues;
      scratch_base = smo_tb_rd_mem(entry, 8);
      scratch_size = 32'(smo_tb_rd_mem(entry + 8, 4));
      scratch_reserved = 32'(smo_tb_rd_mem(entry + 12, 4));
    end
    for (int g = 0; g < n_groups && g < SMO_MAX_GROUPS; g++) begin
      smo_tb_group group = new();
      longint unsigned entry = base(group_base) + 16 * g;
      group.first_prb = int'(smo_tb_rd_mem(entry, 2));
      group.prb_count = int'(smo_tb_rd_mem(entry + 2, 2));
      group.n_ue = int'(smo_tb_rd_mem(entry + 4, 1));
      for (int i = 0; i < 8; i++) group.ue[i] = int'(smo_tb_rd_mem(entry + 8 + i, 1));
      groups.push_back(group);
    end
    if (!is_precode())
      for (int p = 0; p < 32; p++) noise[p] = 32'(smo_tb_rd_mem(base(noise_base) + 4 * p, 4));
  endfunction
endclass

// Shape of a random job; the tables themselves are filled in after randomize()
class smo_tb_job_shape;
  rand int unsigned n_ues;
  rand int unsigned n_groups;
  rand int unsigned max_layers;
  rand int unsigned n_symbols;
  rand int unsigned prb_span;
  rand int unsigned amp_shift;
  rand int unsigned noise_log2;
  rand int unsigned llr_scale;
  rand int unsigned mod_choice;
  rand bit all_ports;
  rand bit junk_fields;

  int unsigned ues_max = 4;
  int unsigned groups_min = 1;
  int unsigned groups_max = 4;
  int unsigned prb_max = 12;
  int unsigned symbols_max = 3;
  int unsigned layers_max = 8;

  constraint c_size {
    n_ues inside {[1 : ues_max]};
    n_groups inside {[groups_min : groups_max]};
    max_layers inside {[1 : layers_max]};
    n_symbols inside {[1 : symbols_max]};
    prb_span inside {[n_groups : prb_max]};
  }
  constraint c_data {
    amp_shift inside {[0 : 9]};
    noise_log2 inside {[0 : 28]};
    llr_scale inside {[64 : 2048]};
    mod_choice inside {[0 : 4]};
    all_ports dist {
      1 := 4,
      0 := 1
    };
    junk_fields dist {
      1 := 1,
      0 := 1
    };
  }
endclass

// Places jobs in memory and fills them
class smo_tb_job_builder;
  smo_tb_rng rng;
  longint unsigned next_free;

  function new(smo_tb_rng rng);
    this.rng = rng;
    reset_heap();
  endfunction

  // Data lives above 4 GiB so that address bits 47:32 are exercised
  function void reset_heap();
    next_free = 64'h0000_5A00_0000_0000;
  endfunction

  function longint unsigned alloc(longint unsigned bytes, bit near_page_end = 0);
    longint unsigned addr;
    next_free = (next_free + 63) & ~64'h3F;
    next_free += 64 * 64'(rng.range(0, 3));
    if (near_page_end) begin
      longint unsigned page_left = 4096 - (next_free & 64'hFFF);
      if (page_left > 192) next_free += page_left - 64 * 64'(rng.range(1, 3));
    end
    addr = next_free;
    next_free += (bytes == 0) ? 64 : bytes;
    return addr;
  endfunction

  function int random_qm(int choice);
    int table_qm[4] = '{2, 4, 6, 8};
    if (choice < 4) return table_qm[choice];
    return table_qm[rng.range(0, 3)];
  endfunction

  // Empty job with one group of one UE
  function smo_tb_job simple_job(int first_prb, int prb_count, int layers, int qm,
                                 bit [15:0] symbol_mask);
    smo_tb_job job = new();
    smo_tb_ue ue = new();
    smo_tb_group group = new();
    ue.n_layers = layers;
    for (int v = 0; v < 8; v++) ue.qm[v] = (v < layers) ? qm : 0;
    group.first_prb = first_prb;
    group.prb_count = prb_count;
    group.n_ue = 1;
    group.ue = '{0, 0, 0, 0, 0, 0, 0, 0};
    job.ues.push_back(ue);
    job.groups.push_back(group);
    job.symbol_mask = symbol_mask;
    for (int p = 0; p < 32; p++) begin
      job.noise[p] = 32'(rng.range(16, 4096));
      job.chan_shift[p] = 2;
      job.iq_shift[p] = 2;
    end
    job.llr_scale = 16'h0100;
    return job;
  endfunction

  // Random job from a randomized shape
  function smo_tb_job random_job(smo_tb_job_shape shape);
    smo_tb_job job = new();
    int total_layers = 0;
    int sizes[$];
    int spare;
    int start;
    for (int u = 0; u < int'(shape.n_ues); u++) begin
      smo_tb_ue ue = new();
      ue.n_layers = rng.range(1, shape.max_layers);
      if (total_layers + ue.n_layers > SMO_MAX_UE_LAYERS) ue.n_layers = 1;
      total_layers += ue.n_layers;
      for (int v = 0; v < 8; v++) ue.qm[v] = (v < ue.n_layers) ? random_qm(shape.mod_choice) : 0;
      if (shape.junk_fields) begin
        ue.reserved = 8'(rng.range(0, 255));
        for (int v = ue.n_layers; v < 8; v++) ue.qm[v] = rng.range(0, 15);
      end
      job.ues.push_back(ue);
    end

    // Group PRB ranges, ascending and disjoint
    for (int g = 0; g < int'(shape.n_groups); g++) sizes.push_back(1);
    for (int k = int'(shape.n_groups); k < int'(shape.prb_span); k++)
    sizes[rng.range(0, shape.n_groups-1)]++;
    spare = SMO_MAX_PRB - int'(shape.prb_span);
    start = rng.range(0, (spare < 40) ? spare : 40);
    spare -= start;
    foreach (sizes[g]) begin
      smo_tb_group group = new();
      int gap = (g == 0) ? 0 : rng.range(0, (spare < 3) ? spare : 3);
      spare -= gap;
      start += gap;
      group.first_prb = start;
      group.prb_count = sizes[g];
      start += sizes[g];
      job.groups.push_back(group);
    end

    // UEs of each group, at most eight layers together
    foreach (job.groups[g]) begin
      int order[$];
      int want = rng.range(1, (shape.n_ues < 8) ? shape.n_ues : 8);
      int layers = 0;
      for (int u = 0; u < int'(shape.n_ues); u++) order.push_back(u);
      order.shuffle();
      job.groups[g].n_ue = 0;
      foreach (order[k]) begin
        int u = order[k];
        if (job.groups[g].n_ue == want) break;
        if (layers + job.ues[u].n_layers > 8) continue;
        job.groups[g].ue[job.groups[g].n_ue] = u;
        job.groups[g].n_ue++;
        layers += job.ues[u].n_layers;
      end
      for (int i = job.groups[g].n_ue; i < 8; i++)
      job.groups[g].ue[i] = shape.junk_fields ? rng.range(0, 255) : 0;
      if (shape.junk_fields)
        for (int i = 0; i < 3; i++) job.groups[g].reserved[i] = 8'(rng.range(0, 255));
    end

    // Data symbols
    job.symbol_mask = '0;
    while (job.data_symbols() < int'(shape.n_symbols)) job.symbol_mask[rng.range(0, 13)] = 1'b1;
    if (shape.junk_fields) job.symbol_mask[15:14] = 2'(rng.range(0, 3));

    job.port_mask = shape.all_ports ? '1 : rng.next32();
    job.llr_scale = 16'(shape.llr_scale);
    for (int p = 0; p < 32; p++) begin
      job.noise[p] = (rng.range(0, 15) == 0) ? 0 : rng.range(0, 32'd1 << shape.noise_log2);
      job.chan_shift[p] = shape.amp_shift + rng.range(0, 2);
      job.iq_shift[p] = shape.amp_shift + rng.range(0, 2);
    end
    if (shape.junk_fields) job.mode[7] = 1'b1;
    return job;
  endfunction

  // Totals, buffers and descriptor fields from the tables
  function void finalize(smo_tb_job job, bit junk_fields = 0);
    if (job.is_precode()) begin
      finalize_precode(job, junk_fields);
      return;
    end
    foreach (job.ues[u]) job.ues[u].prb_total = 0;
    foreach (job.groups[g])
    for (int i = 0; i < job.groups[g].n_ue; i++)
    job.ues[job.groups[g].ue[i]].prb_total += job.groups[g].prb_count;
    job.n_ues = job.ues.size();
    job.n_groups = job.groups.size();
    foreach (job.ues[u]) job.ues[u].llr_base = alloc(job.llr_length(u), rng.chance(30));
    job.report_base = alloc(16 * job.total_layers());
    job.ue_base = alloc(16 * (job.n_ues + (job.is_tp_job() ? 1 : 0)));
    job.group_base = alloc(16 * job.n_groups);
    if (job.is_tp_job()) place_scratch(job);
    job.noise_base = alloc(128);
    job.chan_base = alloc(64'(SMO_MAX_PRB) * SMO_CHAN_PRB_BYTES);
    job.iq_stride = SMO_MAX_PRB * SMO_IQ_TILE_BYTES + 64 * rng.range(0, 8);
    job.iq_base = alloc(14 * 64'(job.iq_stride));
    if (junk_fields) begin
      job.iq_stride |= 32'(rng.range(1, 63));
      job.iq_base |= {16'(rng.range(1, 65535)), 42'd0, 6'(rng.range(0, 63))};
      job.chan_base |= {16'(rng.range(0, 65535)), 48'd0};
      job.report_base |= {16'(rng.range(0, 65535)), 42'd0, 6'(rng.range(0, 63))};
      foreach (job.ues[u])
      job.ues[u].llr_base |= {16'(rng.range(0, 65535)), 42'd0, 6'(rng.range(0, 63))};
    end
  endfunction

  // Scratch areas of every TP UE back to back; scratch_spare adds room after them (negative takes it away)
  function void place_scratch(smo_tb_job job, int scratch_spare = 0);
    longint unsigned total = job.scratch_total();
    job.scratch_base = alloc(total + 64);
    job.scratch_size = 32'(longint'(total) + scratch_spare);
  endfunction

  // A precoding job ignores llr_base, prb_total and qm, so they hold whatever the test left there
  function void finalize_precode(smo_tb_job job, bit junk_fields);
    job.n_ues = job.ues.size();
    job.n_groups = job.groups.size();
    job.ue_base = alloc(16 * job.n_ues);
    job.group_base = alloc(16 * job.n_groups);
    job.chan_base = alloc(64'(SMO_MAX_PRB) * SMO_CHAN_PRB_BYTES);
    if (job.iq_stride == 0)
      job.iq_stride = SMO_MAX_PRB * SMO_LSYM_TILE_BYTES + 64 * rng.range(0, 8);
    job.iq_base = alloc(14 * 64'(job.iq_stride));
    if (job.data_symbols() > 1 && job.llr_scale * 64 < job.prb_end() * SMO_GRID_RUN_BYTES)
      job.llr_scale = 16'((job.prb_end() * SMO_GRID_RUN_BYTES + 63) / 64);
    job.report_base = alloc(job.grid_span(), 0);
    if (junk_fields) begin
      job.iq_stride |= 32'(rng.range(1, 63));
      job.iq_base |= {16'(rng.range(1, 65535)), 42'd0, 6'(rng.range(0, 63))};
      job.chan_base |= {16'(rng.range(0, 65535)), 48'd0};
      job.report_base |= {16'(rng.range(0, 65535)), 42'd0, 6'(rng.range(0, 63))};
      job.noise_base[63:36] = 28'(rng.next32());
      foreach (job.ues[u]) begin
        job.ues[u].llr_base = rng.next64();
        job.ues[u].prb_total = rng.range(0, 65535);
        for (int v = 0; v < 8; v++) job.ues[u].qm[v] = rng.range(0, 15);
      end
    end
  endfunction

  // Tables, noise and samples into memory (the descriptor goes into the ring at submit time)
  function void write(smo_tb_job job);
    job.write_tables();
    job.write_samples(rng);
  endfunction
endclass
