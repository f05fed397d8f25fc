// Unit testbench of smo_sinr against the report arithmetic of doc/ldl.rst (sinr_model.c)
module tb_smo_sinr;
  import smo_pkg::*;
  import smo_ldl_pkg::*;

  import "DPI-C" function int sinr_model_mul(
    input int a,
    input int b
  );
  import "DPI-C" function int sinr_model_add(
    input int a,
    input int b
  );
  import "DPI-C" function int sinr_model_recip(input int a);
  import "DPI-C" function int sinr_model_rsqrt(input int a);
  import "DPI-C" function void sinr_tp_clear();
  import "DPI-C" function void sinr_tp_push(
    input int a,
    input int g,
    input int v,
    input int erased
  );
  import "DPI-C" function int sinr_tp_expect(
    input  int ssor,
    input  int qm,
    input  int llr_scale,
    output int sinr,
    output int lambda,
    output int beta,
    output int x0,
    output int el
  );
  import "DPI-C" function void sinr_model_record(
    input  int sum,
    input  int prbs,
    input  int err,
    input  int res,
    input  int modulation,
    output int sinr,
    output int mse
  );

  localparam int RECORDS = SMO_MAX_UE_LAYERS;

  logic clk = 1'b0;
  // rst_n falls at time 1, so the first rising edge waits until time 2
  logic rst_n = 1'b1;
  always #1 if ($time > 1) clk = ~clk;

  logic jobq_sinr_cfg_valid = 1'b0;
  logic jobq_sinr_cfg_ready;
  smo_rpt_cfg_t jobq_sinr_cfg = '0;
  logic ldl_sinr_stat_valid = 1'b0;
  logic ldl_sinr_stat_ready;
  smo_layer_stat_t ldl_sinr_stat = '0;
  logic demap_sinr_evm_valid = 1'b0;
  logic demap_sinr_evm_ready;
  smo_evm_t demap_sinr_evm = '0;
  logic sinr_ldl_req_valid;
  logic sinr_ldl_req_ready = 1'b0;
  smo_scalar_req_t sinr_ldl_req;
  logic ldl_sinr_rsp_valid = 1'b0;
  smo_scalar_rsp_t ldl_sinr_rsp = '0;
  logic sinr_wr_rpt_valid;
  logic sinr_wr_rpt_ready = 1'b0;
  smo_rpt_wr_t sinr_wr_rpt;
  logic sinr_idft_scal_valid;
  logic idft_sinr_scal_ready = 1'b0;
  smo_tp_scal_t sinr_idft_scal;

  smo_sinr dut (.*);

  // Knobs
  string mode = "random";
  int jobs = 16;
  int gap = 30;
  int stall = 30;
  int srv_stall = 30;
  int reset_at = 0;
  int max_prbs = 4;
  int max_symbols = 2;
  int watchdog = 2000000;
  int srv_latency_min = 2;
  int srv_latency_max = 40;

  // Test state
  int errors = 0;
  int cycle = 0;
  bit flush = 1'b0;
  bit slot_free[SMO_SLOTS] = '{1'b1, 1'b1};
  int jobs_made = 0;
  int jobs_done = 0;
  int jobs_dropped = 0;
  int beats_checked = 0;
  int records_checked = 0;
  int zero_records = 0;
  int evm_stalls = 0;
  int srv_requests = 0;
  int report_cycles_worst = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string reason);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, reason);
  endtask

  // ---------------------------------------------------------------------------------------------------------
  // Jobs and the expected report

  typedef struct {
    int job;
    smo_layer_stat_t stat;
  } stat_item_t;

  typedef struct {
    int job;
    int stats_before;
    int scal_before;
    smo_evm_t evm;
  } evm_item_t;

  typedef struct {
    int job;
    smo_tp_scal_t scal;
  } scal_item_t;

  typedef struct {
    int job;
    smo_rpt_wr_t item;
  } out_item_t;

  smo_rpt_cfg_t cfg_q[$];
  int cfg_job_q[$];
  stat_item_t stat_q[$];
  evm_item_t evm_q[$];
  out_item_t exp_q[$];
  bit cfg_taken[int];
  int stats_total[int];
  int stats_taken[int];
  int eoj_cycle[int];
  scal_item_t scal_exp_q[$];
  int scal_taken[int];
  int scal_checked = 0;
  int tp_records_checked = 0;
  int last_stat_cycle[int];
  int stat_spacing = 0;
  bit paced_check = 1'b0;
  int stat_hold_until = 0;
  int tp_latency_worst = 0;
  int tp_stat_stalls = 0;

  // Record mapping of a PRB: how each layer picks its record
  typedef enum int {
    PICK_DISTINCT,
    PICK_ANY,
    PICK_SAME
  } pick_e;

  function automatic int random_sinr();
    int unsigned value = $urandom();
    value[31] = 1'b0;
    value[30:23] = 8'($urandom_range(112, 140));
    return int'(value);
  endfunction

  function automatic int random_err_sq();
    int q_re = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 63) : $urandom_range(0, 8);
    int q_im = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 63) : $urandom_range(0, 8);
    return q_re * q_re + q_im * q_im;
  endfunction

  // Builds one job: configuration, statistics, EVM items, end-of-job item, expected beats and done item.
  // evm_only and stat_only name records that get samples without statistics and the reverse.
  task automatic make_job(input smo_slot_t slot, input int count, input smo_status_e status,
                          input int n_prbs, input int symbols_max, input int evm_only,
                          input int stat_only);
    int id = jobs_made;
    smo_rpt_cfg_t cfg;
    int sum[RECORDS];
    int prbs[RECORDS];
    int err[RECORDS];
    int res[RECORDS];
    int stats = 0;
    smo_addr_t base;

    jobs_made++;
    if (evm_only >= count) evm_only = -1;
    if (stat_only >= count) stat_only = -1;
    cfg = '0;
    cfg.slot = slot;
    base = 48'({$urandom(), $urandom()});
    base[5:0] = 6'($urandom());
    cfg.report_base = base;
    cfg.report_count = 7'(count);
    for (int record = 0; record < RECORDS; record++) begin
      cfg.report_mod[record] = smo_mod_e'($urandom_range(0, 3));
      sum[record] = 0;
      prbs[record] = 0;
      err[record] = 0;
      res[record] = 0;
    end
    cfg_q.push_back(cfg);
    cfg_job_q.push_back(id);
    cfg_taken[id]  = 1'b0;
    scal_taken[id] = 0;

    for (int prb = 0; prb < n_prbs && count > 0; prb++) begin
      int n = $urandom_range(1, 8);
      int record_of[8];
      bit erased[8];
      pick_e pick;
      int symbols = $urandom_range(1, symbols_max);
      bit drop_evm = ($urandom_range(0, 9) == 0);
      unique case ($urandom_range(
          0, 9
      ))
        0, 1: pick = PICK_ANY;
        2: pick = PICK_SAME;
        default: pick = PICK_DISTINCT;
      endcase
      for (int layer = 0; layer < n; layer++) begin
        unique case (pick)
          PICK_SAME: record_of[layer] = (layer == 0) ? $urandom_range(0, count - 1) : record_of[0];
          PICK_ANY:  record_of[layer] = $urandom_range(0, count - 1);
          default:   record_of[layer] = (prb * 8 + layer * 3 + id) % count;
        endcase
        if (record_of[layer] == evm_only || record_of[layer] == stat_only) record_of[layer] = 0;
        erased[layer] = ($urandom_range(0, 9) == 0);
      end
      if (stat_only >= 0 && prb == 0) begin
        record_of[0] = stat_only;
        erased[0] = 1'b0;
      end

      // Statistics of the PRB
      for (int layer = 0; layer < n; layer++) begin
        stat_item_t item;
        item.job = id;
        item.stat = '0;
        item.stat.slot = slot;
        item.stat.prb = 9'(prb);
        item.stat.layer = 3'(layer);
        item.stat.report_idx = 6'(record_of[layer]);
        item.stat.last = (layer == n - 1);
        item.stat.erased = erased[layer];
        if (!erased[layer]) begin
          item.stat.sinr = random_sinr();
          item.stat.gain = $urandom();
          item.stat.inv_diag = $urandom();
          sum[record_of[layer]] = sinr_model_add(sum[record_of[layer]], item.stat.sinr);
          prbs[record_of[layer]]++;
        end
        stat_q.push_back(item);
        stats++;
      end

      // EVM items: per symbol and RE, lanes (2q, 2q+1)
      for (int symbol = 0; symbol < symbols && !drop_evm; symbol++) begin
        for (int re = 0; re < 12; re++) begin
          for (int pair = 0; pair < (n + 1) / 2; pair++) begin
            evm_item_t item;
            bit any = 1'b0;
            item.job = id;
            item.stats_before = stats;
            item.evm = '0;
            item.evm.slot = slot;
            for (int lane = 0; lane < 2; lane++) begin
              int layer = 2 * pair + lane;
              int record = (layer < n) ? record_of[layer] : 0;
              if (layer < n && !erased[layer] && record != stat_only) begin
                item.evm.lane[lane].valid = 1'b1;
                item.evm.lane[lane].report_idx = 6'(record);
                item.evm.lane[lane].err_sq = 13'(random_err_sq());
                err[record] += int'(item.evm.lane[lane].err_sq);
                res[record]++;
                any = 1'b1;
              end
            end
            if (any || $urandom_range(0, 19) == 0) evm_q.push_back(item);
          end
        end
      end
    end

    // Samples for a record that has no statistics
    if (evm_only >= 0 && evm_only < count) begin
      for (int sample = 0; sample < 30; sample ++) begin
        evm_item_t item;
        item.job = id;
        item.stats_before = stats;
        item.evm = '0;
        item.evm.slot = slot;
        item.evm.lane[0].valid = 1'b1;
        item.evm.lane[0].report_idx = 6'(evm_only);
        item.evm.lane[0].err_sq = 13'(random_err_sq());
        err[evm_only] += int'(item.evm.lane[0].err_sq);
        res[evm_only]++;
        evm_q.push_back(item);
      end
    end

    // End of job
    begin
      evm_item_t item;
      item.job = id;
      item.stats_before = stats;
      item.evm = '0;
      item.evm.eoj = 1'b1;
      item.evm.eoj_status = status;
      item.evm.slot = slot;
      item.evm.lane[0].valid = 1'($urandom_range(0, 1));
      evm_q.push_back(item);
    end
    stats_total[id] = stats;
    stats_taken[id] = 0;

    // Expected beats, then the done item
    if (status != SMO_ST_FETCH_ERROR && count > 0) begin
      for (int beat = 0; beat < (count + 3) / 4; beat++) begin
        out_item_t out;
        out.job = id;
        out.item = '0;
        out.item.slot = slot;
        out.item.addr = {base[47:6], 6'd0} + 48'(64 * beat);
        for (int index = 0; index < 4; index++) begin
          int record = 4 * beat + index;
          if (record < count) begin
            int sinr_bits;
            int mse_bits;
            smo_report_t rec;
            sinr_model_record(sum[record], prbs[record], err[record], res[record],
                              int'(cfg.report_mod[record]), sinr_bits, mse_bits);
            rec.sinr = sinr_bits;
            rec.mse = mse_bits;
            rec.re_count = res[record];
            rec.prb_count = prbs[record];
            if (prbs[record] == 0 || res[record] == 0) zero_records++;
            out.item.data[128*index+:128] = rec;
            out.item.strb[16*index+:16]   = '1;
          end
        end
        exp_q.push_back(out);
      end
    end
    begin
      out_item_t out;
      out.job = id;
      out.item = '0;
      out.item.done = 1'b1;
      out.item.slot = slot;
      exp_q.push_back(out);
    end
  endtask

  // ---------------------------------------------------------------------------------------------------------
  // TP jobs: n_tp TP records among ordinary ones, each on its own run of PRBs. The expected scalars and SINR
  // come from smo_tp_model.c. erase_mode 0 erases a PRB now and then, 1 every PRB, 2 PRBs 0 to 9 and 3 PRBs 40
  // to 49 of the run, the last two with a(p) = 0x3A83126F as in the worked case. erase_mode 4 erases nothing
  // and gives a(p) = v(p) = 2^-20, which takes lambda above its cap. erase_mode 5 erases nothing and gives every
  // PRB g = 0x3E217C74, whose spread over 160 PRBs rounds below zero. cut_prb > 0 ends the statistics there, as
  // a read error in phase 1 does.

  localparam int TP_MAX = 8;

  int tp_size_knob = -1;
  int tp_ssor_knob = -1;
  int tp_mod_knob = -1;
  int tp_ues_knob = -1;

  function automatic int random_fp(input int low, input int high);
    int unsigned value = $urandom();
    value[31] = 1'b0;
    value[30:23] = 8'($urandom_range(low, high));
    return int'(value);
  endfunction

  task automatic make_tp_job(input smo_slot_t slot, input int n_tp, input bit ssor,
                             input smo_status_e status, input int size_index, input int erase_mode,
                             input int modulation, input int llr_scale, input int cut_prb,
                             input bit bpsk_all);
    int id = jobs_made;
    smo_rpt_cfg_t cfg;
    int count;
    int tp_record[TP_MAX];
    int tp_prbs[TP_MAX];
    int tp_start[TP_MAX];
    int tp_seen[TP_MAX];
    int tp_kept[TP_MAX];
    int tp_sinr[TP_MAX];
    bit tp_complete[TP_MAX];
    bit tp_bpsk[TP_MAX];
    int a_val[TP_MAX][$];
    int g_val[TP_MAX][$];
    int v_val[TP_MAX][$];
    bit e_val[TP_MAX][$];
    int sum[RECORDS];
    int prbs[RECORDS];
    int err[RECORDS];
    int res[RECORDS];
    int tp_of[RECORDS];
    int stats = 0;
    int scal_count = 0;
    int last_prb = 0;
    smo_addr_t base;

    jobs_made++;
    count = n_tp + $urandom_range(0, 6);
    if (count > RECORDS) count = RECORDS;
    cfg = '0;
    cfg.slot = slot;
    base = 48'({$urandom(), $urandom()});
    cfg.report_base = base;
    cfg.report_count = 7'(count);
    cfg.ssor = ssor;
    cfg.llr_scale = 16'(llr_scale);
    for (int record = 0; record < RECORDS; record++) begin
      cfg.report_mod[record] = smo_mod_e'((modulation >= 0) ? modulation : $urandom_range(0, 3));
      sum[record] = 0;
      prbs[record] = 0;
      err[record] = 0;
      res[record] = 0;
      tp_of[record] = -1;
    end

    // TP records in ascending order, with ascending UE indices
    begin
      int picked = 0;
      int ue = $urandom_range(0, 3);
      for (int record = 0; record < count && picked < n_tp; record++) begin
        if (count - record == n_tp - picked || $urandom_range(0, 2) == 0) begin
          int index = (size_index >= 0) ? size_index : $urandom_range(0, 52);
          smo_tp_sizes_pkg::smo_tp_size_t size = smo_tp_sizes_pkg::smo_tp_size_at(6'(index));
          tp_record[picked] = record;
          tp_of[record] = picked;
          tp_prbs[picked] = int'(size.prbs);
          tp_start[picked] = $urandom_range(0, 40);
          tp_seen[picked] = 0;
          tp_kept[picked] = 0;
          tp_bpsk[picked] = bpsk_all ||
              (cfg.report_mod[record] == SMO_MOD_QPSK && $urandom_range(0, 1) == 1);
          if (tp_bpsk[picked]) cfg.report_mod[record] = SMO_MOD_QPSK;
          cfg.report_tp[record]   = 1'b1;
          cfg.report_ue[record]   = 5'(ue);
          cfg.report_size[record] = 6'(index);
          ue += $urandom_range(1, 3);
          if (tp_start[picked] + tp_prbs[picked] > last_prb)
            last_prb = tp_start[picked] + tp_prbs[picked];
          picked++;
        end
      end
    end
    cfg_q.push_back(cfg);
    cfg_job_q.push_back(id);
    cfg_taken[id]  = 1'b0;
    scal_taken[id] = 0;

    // Statistics, PRB by PRB
    for (int prb = 0; prb < last_prb; prb++) begin
      int layer_record[8];
      int layers = 0;
      if (cut_prb > 0 && prb >= cut_prb) break;
      for (int tp = 0; tp < n_tp; tp++) begin
        if (prb >= tp_start[tp] && prb < tp_start[tp] + tp_prbs[tp] && layers < 8) begin
          layer_record[layers] = tp_record[tp];
          layers++;
        end
      end
      if (count > n_tp) begin
        int extra = $urandom_range(0, 8 - layers);
        for (int index = 0; index < extra; index++) begin
          int record = $urandom_range(0, count - 1);
          if (tp_of[record] < 0) begin
            layer_record[layers] = record;
            layers++;
          end
        end
      end
      // Shuffle the layers of the PRB
      for (int index = layers - 1; index > 0; index--) begin
        int other = $urandom_range(0, index);
        int keep = layer_record[index];
        layer_record[index] = layer_record[other];
        layer_record[other] = keep;
      end
      for (int layer = 0; layer < layers; layer++) begin
        stat_item_t item;
        int record = layer_record[layer];
        int tp = tp_of[record];
        bit erased;
        item.job = id;
        item.stat = '0;
        item.stat.slot = slot;
        item.stat.prb = 9'(prb);
        item.stat.layer = 3'(layer);
        item.stat.report_idx = 6'(record);
        item.stat.last = (layer == layers - 1);
        if (tp >= 0) begin
          int run = prb - tp_start[tp];
          unique case (erase_mode)
            1: erased = 1'b1;
            2: erased = run < 10;
            3: erased = run >= 40 && run < 50;
            4, 5: erased = 1'b0;
            default: erased = ($urandom_range(0, 9) == 0);
          endcase
          item.stat.erased = erased;
          if (!erased) begin
            item.stat.sinr = random_sinr();
            if (ssor) begin
              item.stat.gain = (erase_mode == 5) ? 32'h3E21_7C74 : random_fp(117, 127);
              item.stat.inv_diag = random_fp(100, 126);
              item.stat.noise = (erase_mode == 4) ? 32'h3580_0000 : random_fp(100, 126);
            end else begin
              item.stat.gain = random_fp(120, 126);
              unique case (erase_mode)
                2, 3: item.stat.inv_diag = 32'h3A83_126F;
                4: item.stat.inv_diag = 32'h3580_0000;
                default: item.stat.inv_diag = random_fp(105, 126);
              endcase
            end
            tp_kept[tp]++;
            prbs[record]++;
          end
          a_val[tp].push_back(int'(item.stat.inv_diag));
          g_val[tp].push_back(int'(item.stat.gain));
          v_val[tp].push_back(int'(item.stat.noise));
          e_val[tp].push_back(erased);
          tp_seen[tp]++;
        end else begin
          erased = ($urandom_range(0, 9) == 0);
          item.stat.erased = erased;
          if (!erased) begin
            item.stat.sinr = random_sinr();
            item.stat.gain = $urandom();
            item.stat.inv_diag = $urandom();
            sum[record] = sinr_model_add(sum[record], item.stat.sinr);
            prbs[record]++;
          end
        end
        stat_q.push_back(item);
        stats++;

        // One sample per kept ordinary layer
        if (tp < 0 && !erased && $urandom_range(0, 1) == 1) begin
          evm_item_t sample;
          sample.job = id;
          sample.stats_before = stats;
          sample.scal_before = 0;
          sample.evm = '0;
          sample.evm.slot = slot;
          sample.evm.lane[0].valid = 1'b1;
          sample.evm.lane[0].report_idx = 6'(record);
          sample.evm.lane[0].err_sq = 13'(random_err_sq());
          err[record] += int'(sample.evm.lane[0].err_sq);
          res[record]++;
          evm_q.push_back(sample);
        end
      end
    end

    // Expected scalars: records in UE order up to the first one whose statistics were cut short
    for (int tp = 0; tp < n_tp; tp++) begin
      int sinr_bits, lambda_bits, beta, x0, el;
      tp_complete[tp] = tp_seen[tp] == tp_prbs[tp];
      tp_sinr[tp] = 0;
      if (!tp_complete[tp]) break;
      sinr_tp_clear();
      for (int index = 0; index < tp_prbs[tp]; index++) begin
        sinr_tp_push(a_val[tp][index], g_val[tp][index], v_val[tp][index], int'(e_val[tp][index]));
      end
      if (sinr_tp_expect(
              int'(ssor),
              tp_bpsk[tp] ? 1 : 2 * (int'(cfg.report_mod[tp_record[tp]]) + 1),
              llr_scale,
              sinr_bits,
              lambda_bits,
              beta,
              x0,
              el
          ) == 0) begin
        fail($sformatf("job %0d: the model has no size of %0d PRBs", id, tp_prbs[tp]));
      end
      tp_sinr[tp] = sinr_bits;
      begin
        scal_item_t want;
        want.job = id;
        want.scal = '0;
        want.scal.slot = slot;
        want.scal.ue = cfg.report_ue[tp_record[tp]];
        want.scal.x0 = 15'(x0);
        want.scal.el = 6'(el);
        want.scal.beta = 18'(beta);
        if (el < 0 || el > 63) fail($sformatf("job %0d: model eL %0d outside six bits", id, el));
        scal_exp_q.push_back(want);
        scal_count++;
      end

      // Worked cases of the specification
      if (erase_mode inside {2, 3} && tp_prbs[tp] == 100 && !ssor && llr_scale == 4096
          && cfg.report_mod[tp_record[tp]] == SMO_MOD_256QAM) begin
        if (beta != 7 || x0 != 13972 || el != 14)
          fail($sformatf("worked case: model beta %0d x0 %0d eL %0d", beta, x0, el));
        if (lambda_bits != ((erase_mode == 2) ? 32'h4242_975D : 32'h4242_9771))
          fail($sformatf("worked case: model lambda %h", lambda_bits));
      end

      // Phase 2 samples: one data symbol of M samples, two a cycle, when beta is nonzero
      if (beta != 0) begin
        for (int pair = 0; pair < 6 * tp_prbs[tp]; pair++) begin
          evm_item_t sample;
          sample.job = id;
          sample.stats_before = stats;
          sample.scal_before = scal_count;
          sample.evm = '0;
          sample.evm.slot = slot;
          for (int lane = 0; lane < 2; lane++) begin
            sample.evm.lane[lane].valid = 1'b1;
            sample.evm.lane[lane].report_idx = 6'(tp_record[tp]);
            sample.evm.lane[lane].err_sq = 13'(random_err_sq());
            err[tp_record[tp]] += int'(sample.evm.lane[lane].err_sq);
            res[tp_record[tp]]++;
          end
          evm_q.push_back(sample);
        end
      end
    end

    // End of job, once the scalars have been taken
    begin
      evm_item_t item;
      item.job = id;
      item.stats_before = stats;
      item.scal_before = scal_count;
      item.evm = '0;
      item.evm.eoj = 1'b1;
      item.evm.eoj_status = status;
      item.evm.slot = slot;
      evm_q.push_back(item);
    end
    stats_total[id] = stats;
    stats_taken[id] = 0;

    // Expected beats, then the done item
    if (status != SMO_ST_FETCH_ERROR && count > 0) begin
      for (int beat = 0; beat < (count + 3) / 4; beat++) begin
        out_item_t out;
        out.job = id;
        out.item = '0;
        out.item.slot = slot;
        out.item.addr = {base[47:6], 6'd0} + 48'(64 * beat);
        for (int index = 0; index < 4; index++) begin
          int record = 4 * beat + index;
          if (record < count) begin
            int sinr_bits;
            int mse_bits;
            smo_report_t rec;
            if (tp_of[record] >= 0) begin
              sinr_model_record(0, 0, err[record], res[record], int'(cfg.report_mod[record]),
                                sinr_bits, mse_bits);
              rec.sinr = tp_sinr[tp_of[record]];
              rec.mse = mse_bits;
              rec.re_count = res[record];
              if (status == SMO_ST_READ_ERROR) begin
                rec.sinr = 0;
                rec.mse = 0;
                rec.re_count = 0;
              end
              tp_records_checked++;
            end else begin
              sinr_model_record(sum[record], prbs[record], err[record], res[record],
                                int'(cfg.report_mod[record]), sinr_bits, mse_bits);
              rec.sinr = sinr_bits;
              rec.mse = mse_bits;
              rec.re_count = res[record];
            end
            rec.prb_count = prbs[record];
            out.item.data[128*index+:128] = rec;
            out.item.strb[16*index+:16] = '1;
          end
        end
        exp_q.push_back(out);
      end
    end
    begin
      out_item_t out;
      out.job = id;
      out.item = '0;
      out.item.done = 1'b1;
      out.item.slot = slot;
      exp_q.push_back(out);
    end
  endtask

  // ---------------------------------------------------------------------------------------------------------
  // Drivers with random gaps; statistics and samples of a job wait for its configuration, and the end-of-job
  // item waits for every statistic of the job. With paced_check a job's statistics also wait for the TP scalars
  // of the jobs before it, as phase 2 of a job comes before the next job's PRBs.

  int cfg_job_now;
  int stat_job_now;
  int evm_job_now;

  // Job tag of each slot, which every configuration with TP records flips
  bit job_tag_model[SMO_SLOTS];
  bit job_tag_of[int];

  always @(negedge rst_n) job_tag_model = '{default: 1'b0};

  always @(posedge clk) begin
    if (rst_n && jobq_sinr_cfg_valid && jobq_sinr_cfg_ready && jobq_sinr_cfg.report_tp != '0) begin
      job_tag_model[jobq_sinr_cfg.slot] = !job_tag_model[jobq_sinr_cfg.slot];
      job_tag_of[cfg_job_now] = job_tag_model[jobq_sinr_cfg.slot];
    end
    if (rst_n && jobq_sinr_cfg_valid && jobq_sinr_cfg_ready) cfg_taken[cfg_job_now] = 1'b1;
    if (flush) begin
      jobq_sinr_cfg_valid <= 1'b0;
    end else if (!jobq_sinr_cfg_valid || (rst_n && jobq_sinr_cfg_ready)) begin
      if (cfg_q.size() > 0 && $urandom_range(0, 99) >= gap) begin
        jobq_sinr_cfg <= cfg_q.pop_front();
        cfg_job_now <= cfg_job_q.pop_front();
        jobq_sinr_cfg_valid <= 1'b1;
      end else begin
        jobq_sinr_cfg_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && ldl_sinr_stat_valid && ldl_sinr_stat_ready) begin
      stats_taken[stat_job_now]++;
      last_stat_cycle[stat_job_now] = cycle;
      if (ldl_sinr_stat.last) stat_hold_until = cycle + stat_spacing;
    end
    if (rst_n && dut.tp_stat_valid && !dut.tp_stat_ready) tp_stat_stalls++;
    if (flush) begin
      ldl_sinr_stat_valid <= 1'b0;
    end else if (!ldl_sinr_stat_valid || (rst_n && ldl_sinr_stat_ready)) begin
      if (stat_q.size() > 0 && cfg_taken[stat_q[0].job] && cycle >= stat_hold_until
          && !(paced_check && scal_exp_q.size() > 0 && scal_exp_q[0].job < stat_q[0].job)
          && $urandom_range(
              0, 99
          ) >= gap) begin
        automatic stat_item_t item = stat_q.pop_front();
        ldl_sinr_stat <= item.stat;
        stat_job_now <= item.job;
        ldl_sinr_stat_valid <= 1'b1;
      end else begin
        ldl_sinr_stat_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && demap_sinr_evm_valid && !demap_sinr_evm_ready && !demap_sinr_evm.eoj) evm_stalls++;
    if (rst_n && demap_sinr_evm_valid && demap_sinr_evm_ready && demap_sinr_evm.eoj)
      eoj_cycle[evm_job_now] = cycle;
    if (flush) begin
      demap_sinr_evm_valid <= 1'b0;
    end else if (!demap_sinr_evm_valid || (rst_n && demap_sinr_evm_ready)) begin
      if (evm_q.size() > 0 && cfg_taken[evm_q[0].job] && stats_taken[evm_q[0].job] >= evm_q[0].stats_before
          && scal_taken[evm_q[0].job] >= evm_q[0].scal_before && $urandom_range(
              0, 99
          ) >= gap) begin
        automatic evm_item_t item = evm_q.pop_front();
        demap_sinr_evm <= item.evm;
        evm_job_now <= item.job;
        demap_sinr_evm_valid <= 1'b1;
      end else begin
        demap_sinr_evm_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Report output: random ready, in-order comparison

  always @(posedge clk) sinr_wr_rpt_ready <= ($urandom_range(0, 99) >= stall);

  always @(posedge clk) begin
    if (rst_n && sinr_wr_rpt_valid && sinr_wr_rpt_ready) begin
      if (exp_q.size() == 0) begin
        fail("report item without a job");
      end else begin
        automatic out_item_t   expected = exp_q.pop_front();
        automatic smo_rpt_wr_t got = sinr_wr_rpt;
        if (got.done !== expected.item.done || got.slot !== expected.item.slot) begin
          fail($sformatf(
               "job %0d: got done %0d slot %0d, expected done %0d slot %0d",
               expected.job,
               got.done,
               got.slot,
               expected.item.done,
               expected.item.slot
               ));
        end else if (got.done) begin
          automatic int spent = cycle - eoj_cycle[expected.job];
          if (spent > report_cycles_worst) report_cycles_worst = spent;
          slot_free[got.slot] = 1'b1;
          jobs_done++;
        end else begin
          if (got.addr !== expected.item.addr || got.strb !== expected.item.strb) begin
            fail($sformatf(
                 "job %0d: beat at %h strobes %h, expected %h strobes %h",
                 expected.job,
                 got.addr,
                 got.strb,
                 expected.item.addr,
                 expected.item.strb
                 ));
          end
          for (int index = 0; index < 4; index++) begin
            if (expected.item.strb[16*index]) begin
              automatic smo_report_t want = expected.item.data[128*index+:128];
              automatic smo_report_t have = got.data[128*index+:128];
              records_checked++;
              if (have !== want) begin
                fail($sformatf(
                     "job %0d record %0d: got sinr %h mse %h res %0d prbs %0d, expected %h %h %0d %0d",
                     expected.job,
                     int'((got.addr - expected.item.addr) >> 4) + index,
                     have.sinr,
                     have.mse,
                     have.re_count,
                     have.prb_count,
                     want.sinr,
                     want.mse,
                     want.re_count,
                     want.prb_count
                     ));
              end
            end
          end
          beats_checked++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // TP scalars: random ready, in-order comparison

  always @(posedge clk) idft_sinr_scal_ready <= ($urandom_range(0, 99) >= stall);

  always @(posedge clk) begin
    if (rst_n && sinr_idft_scal_valid && idft_sinr_scal_ready) begin
      if (scal_exp_q.size() == 0) begin
        fail("TP scalars without a TP record");
      end else begin
        automatic scal_item_t want = scal_exp_q.pop_front();
        want.scal.job_tag = job_tag_of.exists(want.job) ? job_tag_of[want.job] : 1'bx;
        scal_taken[want.job]++;
        scal_checked++;
        if (stats_taken[want.job] == stats_total[want.job]
            && cycle - last_stat_cycle[want.job] > tp_latency_worst)
          tp_latency_worst = cycle - last_stat_cycle[want.job];
        if (sinr_idft_scal !== want.scal) begin
          fail($sformatf(
               "job %0d: TP scalars tag %0d slot %0d ue %0d x0 %0d eL %0d beta %0d, expected %0d %0d %0d %0d %0d %0d",
               want.job,
               sinr_idft_scal.job_tag,
               sinr_idft_scal.slot,
               sinr_idft_scal.ue,
               sinr_idft_scal.x0,
               sinr_idft_scal.el,
               sinr_idft_scal.beta,
               want.scal.job_tag,
               want.scal.slot,
               want.scal.ue,
               want.scal.x0,
               want.scal.el,
               want.scal.beta
               ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Scalar service stub: random ready, each result after a random latency (2 to 40 cycles unless set), out of
  // order

  typedef struct {
    logic [3:0] tag;
    int result;
    int due;
  } pending_t;

  pending_t srv_pending[$];
  bit srv_busy[16];

  always @(posedge clk) begin
    if (flush || !rst_n) begin
      srv_pending.delete();
      for (int tag = 0; tag < 16; tag++) srv_busy[tag] = 1'b0;
      sinr_ldl_req_ready <= 1'b0;
      ldl_sinr_rsp_valid <= 1'b0;
    end else begin
      ldl_sinr_rsp_valid <= 1'b0;
      if (srv_pending.size() > 0) begin
        automatic int pick = -1;
        for (int index = 0; index < srv_pending.size(); index++) begin
          if (srv_pending[index].due <= cycle && (pick < 0 || srv_pending[index].due < srv_pending[pick].due)) begin
            pick = index;
          end
        end
        if (pick >= 0) begin
          ldl_sinr_rsp_valid <= 1'b1;
          ldl_sinr_rsp.tag <= srv_pending[pick].tag;
          ldl_sinr_rsp.result <= srv_pending[pick].result;
          srv_busy[srv_pending[pick].tag] = 1'b0;
          srv_pending.delete(pick);
        end
      end
      if (sinr_ldl_req_valid && sinr_ldl_req_ready) begin
        automatic pending_t entry;
        srv_requests++;
        if (srv_busy[sinr_ldl_req.tag])
          fail($sformatf("service tag %0d reused while in flight", sinr_ldl_req.tag));
        entry.tag = sinr_ldl_req.tag;
        unique case (sinr_ldl_req.op)
          SMO_SCALAR_MUL:   entry.result = sinr_model_mul(sinr_ldl_req.a, sinr_ldl_req.b);
          SMO_SCALAR_ADD:   entry.result = sinr_model_add(sinr_ldl_req.a, sinr_ldl_req.b);
          SMO_SCALAR_RECIP: entry.result = sinr_model_recip(sinr_ldl_req.a);
          SMO_SCALAR_RSQRT: entry.result = sinr_model_rsqrt(sinr_ldl_req.a);
          default: begin
            fail($sformatf("service op %0d", sinr_ldl_req.op));
            entry.result = 0;
          end
        endcase
        entry.due = cycle + $urandom_range(srv_latency_min, srv_latency_max);
        srv_busy[entry.tag] = 1'b1;
        srv_pending.push_back(entry);
      end
      sinr_ldl_req_ready <= ($urandom_range(0, 99) >= srv_stall);
    end
  end

  // ---------------------------------------------------------------------------------------------------------
  // Sequences

  // Emulates the job queue: a slot is reused once its done item has been seen
  task automatic next_job(input int count, input smo_status_e status, input int n_prbs,
                          input int symbols_max, input int evm_only, input int stat_only);
    smo_slot_t slot = smo_slot_t'(jobs_made % SMO_SLOTS);
    while (!slot_free[slot]) @(posedge clk);
    slot_free[slot] = 1'b0;
    make_job(slot, count, status, n_prbs, symbols_max, evm_only, stat_only);
  endtask

  task automatic next_tp_job(input int n_tp, input bit ssor, input smo_status_e status,
                             input int size_index, input int erase_mode, input int modulation,
                             input int llr_scale, input int cut_prb, input bit bpsk_all);
    smo_slot_t slot = smo_slot_t'(jobs_made % SMO_SLOTS);
    while (!slot_free[slot]) @(posedge clk);
    slot_free[slot] = 1'b0;
    make_tp_job(slot, n_tp, ssor, status, size_index, erase_mode, modulation, llr_scale, cut_prb,
                bpsk_all);
  endtask

  task automatic random_tp_job();
    int n_tp = (tp_ues_knob > 0) ? tp_ues_knob : $urandom_range(1, 4);
    bit ssor = (tp_ssor_knob >= 0) ? 1'(tp_ssor_knob) : 1'($urandom_range(0, 1));
    int erase_mode = ($urandom_range(0, 9) == 0) ? 1 : 0;
    int llr_scale;
    smo_status_e status = SMO_ST_OK;
    int cut_prb = 0;
    unique case ($urandom_range(
        0, 3
    ))
      0: llr_scale = 256;
      1: llr_scale = 4096;
      2: llr_scale = 1024;
      default: llr_scale = $urandom_range(1, 65535);
    endcase
    if ($urandom_range(0, 7) == 0) begin
      status = SMO_ST_READ_ERROR;
      if ($urandom_range(0, 1) == 1) cut_prb = $urandom_range(1, 60);
    end
    next_tp_job(n_tp, ssor, status, tp_size_knob, erase_mode, tp_mod_knob, llr_scale, cut_prb,
                $urandom_range(0, 7) == 0);
  endtask

  task automatic random_job();
    int count;
    smo_status_e status;
    unique case ($urandom_range(
        0, 19
    ))
      0: count = 0;
      1, 2: count = 64;
      default: count = $urandom_range(1, 64);
    endcase
    unique case ($urandom_range(
        0, 9
    ))
      0: status = SMO_ST_READ_ERROR;
      1: status = SMO_ST_FETCH_ERROR;
      default: status = SMO_ST_OK;
    endcase
    next_job(count, status, $urandom_range(1, max_prbs), max_symbols, ($urandom_range(0, 3
             ) == 0) ? 1 : -1, ($urandom_range(0, 3) == 0) ? 2 : -1);
  endtask

  task automatic wait_drained();
    int guard = 0;
    while ((jobs_done + jobs_dropped < jobs_made || exp_q.size() != 0) && guard < watchdog) begin
      @(posedge clk);
      guard++;
    end
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    jobs_dropped = jobs_made - jobs_done;
    cfg_q.delete();
    cfg_job_q.delete();
    stat_q.delete();
    evm_q.delete();
    exp_q.delete();
    scal_exp_q.delete();
    slot_free[0] = 1'b1;
    slot_free[1] = 1'b1;
    repeat (3) @(negedge clk);
  endtask

  initial begin
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("jobs=%d", jobs));
    void'($value$plusargs("gap=%d", gap));
    void'($value$plusargs("stall=%d", stall));
    void'($value$plusargs("srv_stall=%d", srv_stall));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("max_prbs=%d", max_prbs));
    void'($value$plusargs("max_symbols=%d", max_symbols));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("srv_latency_min=%d", srv_latency_min));
    void'($value$plusargs("srv_latency_max=%d", srv_latency_max));
    void'($value$plusargs("tp_size=%d", tp_size_knob));
    void'($value$plusargs("tp_ssor=%d", tp_ssor_knob));
    void'($value$plusargs("tp_mod=%d", tp_mod_knob));
    void'($value$plusargs("tp_ues=%d", tp_ues_knob));
    void'($value$plusargs("stat_spacing=%d", stat_spacing));
    paced_check = $test$plusargs("paced_check");
    if (mode == "full_rate") begin
      gap = 0;
      stall = 0;
      srv_stall = 0;
    end
    // A fall at time 0 is lost after a random start
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    unique case (mode)
      "directed": begin
        // Back-to-back jobs on both slots with the same records, then the special cases
        next_job(64, SMO_ST_OK, 3, 2, -1, -1);
        next_job(64, SMO_ST_OK, 3, 2, -1, -1);
        next_job(64, SMO_ST_OK, 2, 1, 5, 6);
        next_job(0, SMO_ST_OK, 0, 1, -1, -1);
        next_job(5, SMO_ST_READ_ERROR, 2, 2, -1, -1);
        next_job(8, SMO_ST_FETCH_ERROR, 2, 1, -1, -1);
        next_job(3, SMO_ST_OK, 1, 1, 1, 2);
        next_job(1, SMO_ST_OK, 1, 1, -1, -1);
      end
      "tp_directed": begin
        // Worked cases of the specification, then the special cases in both modes
        next_tp_job(1, 1'b0, SMO_ST_OK, 33, 2, 3, 4096, 0, 1'b0);
        next_tp_job(1, 1'b0, SMO_ST_OK, 33, 3, 3, 4096, 0, 1'b0);
        next_tp_job(1, 1'b0, SMO_ST_OK, 17, 1, 2, 4096, 0, 1'b0);
        next_tp_job(1, 1'b1, SMO_ST_OK, 17, 1, 1, 4096, 0, 1'b0);
        next_tp_job(2, 1'b0, SMO_ST_OK, -1, 0, -1, 2048, 0, 1'b0);
        next_tp_job(2, 1'b1, SMO_ST_OK, -1, 0, -1, 2048, 0, 1'b0);
        next_tp_job(1, 1'b0, SMO_ST_OK, 52, 0, 3, 256, 0, 1'b0);
        next_tp_job(1, 1'b1, SMO_ST_OK, 0, 0, 0, 256, 0, 1'b0);
        for (int modulation = 0; modulation < 4; modulation++) begin
          next_tp_job(1, 1'b0, SMO_ST_OK, -1, 0, modulation, 1024, 0, 1'b0);
          next_tp_job(1, 1'b1, SMO_ST_OK, -1, 0, modulation, 1024, 0, 1'b0);
        end
        next_tp_job(2, 1'b0, SMO_ST_OK, -1, 0, 0, 512, 0, 1'b1);
        next_tp_job(2, 1'b1, SMO_ST_OK, -1, 0, 0, 512, 0, 1'b1);
        next_tp_job(3, 1'b0, SMO_ST_READ_ERROR, 20, 0, -1, 4096, 0, 1'b0);
        next_tp_job(3, 1'b1, SMO_ST_READ_ERROR, 20, 0, -1, 4096, 25, 1'b0);
        next_tp_job(1, 1'b0, SMO_ST_OK, 1, 0, -1, 4096, 0, 1'b0);
        next_tp_job(1, 1'b0, SMO_ST_OK, -1, 4, 3, 65535, 0, 1'b0);
        next_tp_job(1, 1'b1, SMO_ST_OK, -1, 4, 2, 65535, 0, 1'b0);
        next_tp_job(1, 1'b0, SMO_ST_OK, -1, 4, 0, 65535, 0, 1'b1);
        next_tp_job(1, 1'b1, SMO_ST_OK, 41, 5, -1, 1024, 0, 1'b0);
      end
      "tp": begin
        for (int job = 0; job < jobs; job++) begin
          if ($urandom_range(0, 2) == 0) random_job();
          else random_tp_job();
          if (reset_at > 0 && job == jobs / 2) begin
            while (cycle < reset_at) @(posedge clk);
            apply_reset();
            random_tp_job();
            while (!jobq_sinr_cfg_valid) @(negedge clk);
            rst_n = 1'b1;
          end
        end
      end
      "full_rate": begin
        for (int job = 0; job < jobs; job++) next_job(64, SMO_ST_OK, max_prbs, max_symbols, -1, -1);
      end
      default: begin
        for (int job = 0; job < jobs; job++) begin
          random_job();
          if (reset_at > 0 && job == jobs / 2) begin
            while (cycle < reset_at) @(posedge clk);
            apply_reset();
            // A configuration waits at the input when reset is released
            random_job();
            while (!jobq_sinr_cfg_valid) @(negedge clk);
            rst_n = 1'b1;
          end
        end
      end
    endcase

    wait_drained();
    repeat (50) @(posedge clk);
    if (jobs_done + jobs_dropped != jobs_made)
      fail($sformatf("%0d of %0d jobs done", jobs_done, jobs_made - jobs_dropped));
    if (exp_q.size() != 0) fail($sformatf("%0d report items missing", exp_q.size()));
    if (srv_pending.size() != 0) fail("service responses still pending");
    if (sinr_wr_rpt_valid) fail("report item left at the output");
    if (records_checked == 0) fail("no record checked");
    if (scal_exp_q.size() != 0) fail($sformatf("%0d TP scalar items missing", scal_exp_q.size()));
    if (mode inside {"tp", "tp_directed"} && (scal_checked == 0 || tp_records_checked == 0))
      fail("no TP scalars or TP record checked");
    // At the PRB rate a statistic waits only while its job takes the unit, two cycles at most
    if (paced_check && tp_stat_stalls > 2 * jobs_made)
      fail(
          $sformatf(
          "TP statistics stalled %0d cycles at one PRB per %0d cycles", tp_stat_stalls, stat_spacing
          ));
    if (mode == "full_rate" && evm_stalls != 0)
      fail($sformatf("EVM input stalled %0d cycles at full rate", evm_stalls));
    $display(
        "jobs %0d done, %0d dropped by reset; beats %0d, records %0d (%0d with a zero count), service requests %0d",
        jobs_done, jobs_dropped, beats_checked, records_checked, zero_records, srv_requests);
    $display("EVM input stalls %0d; worst cycles from end-of-job item to done item %0d",
             evm_stalls, report_cycles_worst);
    $display("TP scalar items %0d, TP records %0d", scal_checked, tp_records_checked);
    $display(
        "worst cycles from a job's last statistic to a TP scalar item taken %0d; TP statistic stalls %0d",
        tp_latency_worst, tp_stat_stalls);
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
