// Job description and expected results for the job queue testbench
package smo_jobq_tb_pkg;
  import smo_pkg::*;

  localparam int MAX_GROUPS = 64;
  localparam int MAX_UES = 32;

  // Transform-precoding sizes from the scratch-area table of the interface specification:
  // N, M1, M2 and H, the bytes of one data symbol
  localparam int TP_SIZES = 53;
  localparam int TP_SIZE_TABLE[TP_SIZES][4] = '{
      '{1, 12, 1, 64},
      '{2, 24, 1, 128},
      '{3, 36, 1, 192},
      '{4, 48, 1, 192},
      '{5, 60, 1, 256},
      '{6, 12, 6, 384},
      '{8, 16, 6, 384},
      '{9, 9, 12, 768},
      '{10, 15, 8, 512},
      '{12, 12, 12, 768},
      '{15, 15, 12, 768},
      '{16, 16, 12, 768},
      '{18, 9, 24, 1536},
      '{20, 15, 16, 1024},
      '{24, 12, 24, 1536},
      '{25, 15, 20, 1280},
      '{27, 9, 36, 2304},
      '{30, 15, 24, 1536},
      '{32, 48, 8, 1536},
      '{36, 36, 12, 2304},
      '{40, 30, 16, 2048},
      '{45, 36, 15, 2880},
      '{48, 36, 16, 3072},
      '{50, 40, 15, 2880},
      '{54, 54, 12, 3072},
      '{60, 48, 15, 2880},
      '{64, 48, 16, 3072},
      '{72, 36, 24, 4608},
      '{75, 60, 15, 3840},
      '{80, 60, 16, 4096},
      '{81, 36, 27, 5184},
      '{90, 36, 30, 5760},
      '{96, 48, 24, 4608},
      '{100, 30, 40, 5120},
      '{108, 54, 24, 6144},
      '{120, 48, 30, 5760},
      '{125, 50, 30, 7680},
      '{128, 64, 24, 6144},
      '{135, 54, 30, 7680},
      '{144, 36, 48, 9216},
      '{150, 60, 30, 7680},
      '{160, 48, 40, 7680},
      '{162, 54, 36, 9216},
      '{180, 36, 60, 11520},
      '{192, 48, 48, 9216},
      '{200, 60, 40, 10240},
      '{216, 54, 48, 12288},
      '{225, 45, 60, 11520},
      '{240, 60, 48, 12288},
      '{243, 54, 54, 13824},
      '{250, 50, 60, 15360},
      '{256, 48, 64, 12288},
      '{270, 54, 60, 15360}
  };

  // Row of a PRB count in the table, -1 when it is not 2^a 3^b 5^c
  function automatic int tp_size_index(int prbs);
    for (int k = 0; k < TP_SIZES; k++) if (TP_SIZE_TABLE[k][0] == prbs) return k;
    return -1;
  endfunction

  class job_c;
    int id;
    // Descriptor
    longint iq_base;
    longint chan_base;
    longint noise_base;
    longint group_base;
    longint ue_base;
    longint report_base;
    int unsigned iq_stride;
    int unsigned port_mask;
    int symbol_mask;
    int n_groups;
    int n_ues;
    int job_type;
    int ssor;
    int sweeps;
    int omega;
    int llr_scale;
    // Precoding jobs: noise_base holds alpha in bits 31:0 and the output shift in 35:32
    int unsigned alpha;
    int out_shift;
    int noise_ignored;
    // Tables
    int g_first[MAX_GROUPS];
    int g_count[MAX_GROUPS];
    int g_nue[MAX_GROUPS];
    int g_ue[MAX_GROUPS][8];
    longint u_llr[MAX_UES];
    int u_prb_total[MAX_UES];
    int u_layers[MAX_UES];
    int u_qm[MAX_UES][8];
    // TP jobs: the whole tp byte of each UE entry, and the scratch entry
    int u_tp[MAX_UES];
    longint scratch_base;
    longint scratch_size;
    int unsigned noise[32];
    // Injected faults (beat addresses with a read error live in the testbench)
    int abort_after;
    bit write_error;
    bit cpl_error;
    int llr_bytes;
    // Expected outcome
    int exp_status;
    int exp_details[$];
    bit exp_datapath;
    bit exp_reads[8];
    smo_prb_cmd_t exp_cmds[$];
    smo_tp_cmd_t exp_tp_cmds[$];
    bit exp_phase2;
    smo_prb_cmd_t got_cmds[$];
    bit [7:0] exp_mod_free[$];
    int report_count;
    // Seen
    int desc_index;
    longint t_desc;
    bit reads_seen[8];
    int cmds_seen;
    int tp_cmds_seen;
    bit eoj_seen;
    int eoj_status;
    bit ldl_seen;
    bit sinr_seen;
    smo_rpt_cfg_t got_sinr;
    longint ldl_valid_cyc;
    longint sinr_gap;
    bit done_sent;
    bit done_seen;
    bit direction_checked;
    bit aborted;
    int cmds_after_abort;

    function new(int id);
      this.id = id;
      abort_after = -1;
      iq_base = 64'h0000_1000_0000_0000 + longint'(id) * 64'h100_0000;
      chan_base = 64'h0000_2000_0000_0000 + longint'(id) * 64'h100_0000;
      noise_base = 64'h0000_3000_0000_0000 + longint'(id) * 64'h1000;
      group_base = 64'h0000_3100_0000_0000 + longint'(id) * 64'h1000;
      ue_base = 64'h0000_3200_0000_0000 + longint'(id) * 64'h1000;
      report_base = 64'h0000_3300_0000_0000 + longint'(id) * 64'h1000;
      iq_stride = 32'h0006_6640;
      port_mask = $urandom;
      symbol_mask = 14'h3FFF;
      job_type = 0;
      ssor = 0;
      sweeps = 0;
      omega = 0;
      llr_scale = $urandom_range(1, 16'hFFFF);
      alpha = 32'h4080_0000;
      out_shift = 4'hA;
      noise_ignored = 0;
      llr_bytes = $urandom;
      scratch_base = 64'h0000_5000_0000_0000 + longint'(id) * 64'h100_0000;
      scratch_size = 0;
      for (int u = 0; u < MAX_UES; u++) u_tp[u] = 2 * $urandom_range(0, 127);
      for (int p = 0; p < 32; p++) begin
        noise[p] = $urandom;
      end
    endfunction

    // A valid job with random groups and UEs
    function void randomize_valid(int max_groups, int max_ues, int max_prb_per_group);
      int prb;
      int layers_total;
      n_ues = $urandom_range(1, max_ues);
      layers_total = 0;
      for (int u = 0; u < n_ues; u++) begin
        u_layers[u] = $urandom_range(1, 4);
        if (layers_total + u_layers[u] > 64) u_layers[u] = 64 - layers_total;
        if (u_layers[u] == 0) begin
          n_ues = u;
          break;
        end
        layers_total += u_layers[u];
        for (int v = 0; v < 8; v++) begin
          u_qm[u][v] = (v < u_layers[u]) ? 2 * $urandom_range(1, 4) : $urandom_range(0, 15);
        end
        u_llr[u] = 64'h0000_4000_0000_0000 + longint'(id) * 64'h100_0000 + longint'(u) * 64'h10_0000 +
            64 * $urandom_range(0, 100);
        u_prb_total[u] = 0;
      end
      n_groups = $urandom_range(1, max_groups);
      prb = $urandom_range(0, 3);
      for (int g = 0; g < n_groups; g++) begin
        int tries;
        int layer_sum;
        g_first[g] = prb;
        g_count[g] = $urandom_range(1, max_prb_per_group);
        if (g_first[g] + g_count[g] > 273) begin
          n_groups = g;
          break;
        end
        prb = g_first[g] + g_count[g] + ($urandom_range(0, 3) == 0 ? $urandom_range(1, 3) : 0);
        g_nue[g] = 0;
        layer_sum = 0;
        tries = $urandom_range(1, 8);
        for (int t = 0; t < tries; t++) begin
          int u;
          bit dup;
          u   = $urandom_range(0, n_ues - 1);
          dup = 0;
          for (int e = 0; e < g_nue[g]; e++) if (g_ue[g][e] == u) dup = 1;
          if (!dup && layer_sum + u_layers[u] <= 8) begin
            g_ue[g][g_nue[g]] = u;
            g_nue[g]++;
            layer_sum += u_layers[u];
          end
        end
        if (g_nue[g] == 0) begin
          g_ue[g][0] = 0;
          g_nue[g]   = 1;
          // UE 0 alone always fits: at most 4 layers
        end
        for (int e = g_nue[g]; e < 8; e++) g_ue[g][e] = $urandom_range(0, 255);
        for (int e = 0; e < g_nue[g]; e++) u_prb_total[g_ue[g][e]] += g_count[g];
      end
      if (n_groups == 0) begin
        n_groups   = 1;
        g_first[0] = 0;
        g_count[0] = 1;
        g_nue[0]   = 1;
        g_ue[0][0] = 0;
        u_prb_total[0] += 1;
      end
      symbol_mask = $urandom_range(1, 14'h3FFF);
      if ($urandom_range(0, 3) == 0) symbol_mask |= 16'hC000;
    endfunction
  endclass

endpackage
