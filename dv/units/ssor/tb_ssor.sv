// Unit testbench of smo_ssor with the real array, against cases and expected values written by gen_ssor_cases.py
module tb_ssor;
  import smo_pkg::*;
  import smo_cmac_pkg::*;
  import smo_ldl_pkg::*;

  import "DPI-C" function int ssor_scalar_model(
    input int op,
    input int a,
    input int b
  );

  localparam int MAX_PRBS = 400;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int SERVICE_QUEUE = 64;

  logic clk = 1'b0;
  // rst_n starts high and falls at time 0, so that asynchronous resets see an edge in a two-state simulator
  logic rst_n = 1'b1;
  always #1 clk = ~clk;
  initial #0 rst_n = 1'b0;

  logic jobq_ldl_cfg_valid;
  logic jobq_ldl_cfg_ready;
  smo_job_cfg_t jobq_ldl_cfg;
  logic seq_ssor_gram_valid;
  logic seq_ssor_gram_ready;
  smo_gram_t seq_ssor_gram;
  logic ssor_seq_op_valid;
  logic seq_ssor_op_ready;
  smo_ssor_op_t ssor_seq_op;
  smo_cmac_res_t cmac_seq_res;
  logic ssor_ldl_req_valid;
  logic ssor_ldl_req_ready;
  smo_scalar_req_t ssor_ldl_req;
  logic ldl_ssor_rsp_valid;
  smo_scalar_rsp_t ldl_ssor_rsp;
  logic ssor_seq_minv_valid;
  logic ssor_seq_minv_ready;
  smo_minv_row_t ssor_seq_minv;
  logic ssor_sinr_stat_valid;
  logic ssor_sinr_stat_ready;
  smo_layer_stat_t ssor_sinr_stat;
  smo_cmac_op_t seq_cmac_op;

  smo_ssor dut (.*);

  smo_cmac u_cmac (
      .clk         (clk),
      .rst_n       (rst_n),
      .seq_cmac_op (seq_cmac_op),
      .cmac_seq_res(cmac_seq_res)
  );

  // Cases
  int prbs;
  int check_values;
  int perf_mode;
  int grant_percent;
  int foreign_percent;
  int ready_percent;
  int service_min;
  int service_max;
  int cfg_before[MAX_PRBS];
  int cfg_sweeps[MAX_PRBS];
  int cfg_omega[MAX_PRBS];
  int cfg_scale[MAX_PRBS];
  int reset_before[MAX_PRBS];
  int prb_slot[MAX_PRBS];
  int prb_num[MAX_PRBS];
  int prb_layers[MAX_PRBS];
  int prb_exp[MAX_PRBS];
  int prb_mod[MAX_PRBS][8];
  int prb_report[MAX_PRBS][8];
  int prb_tp[MAX_PRBS];
  logic [SMO_LAYERS-1:0][SMO_EXP_W-1:0] prb_col_shift[MAX_PRBS];
  longint gram_re[MAX_PRBS][36];
  longint gram_im[MAX_PRBS][36];
  int exp_em[MAX_PRBS][8];
  int exp_erased[MAX_PRBS][8];
  int exp_beta[MAX_PRBS][8];
  int exp_m[MAX_PRBS][8][16];
  int exp_gain[MAX_PRBS][8];
  int exp_inv[MAX_PRBS][8];
  int exp_sinr[MAX_PRBS][8];
  int exp_noise[MAX_PRBS][8];

  int errors = 0;
  longint cycle = 0;

  task automatic fail(input string message);
    errors++;
    $display("ERROR: %s", message);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  task automatic read_cases(input string path);
    int fd;
    int count;
    string word;
    int index;
    int value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open case file %s", path);
      $finish;
    end
    prbs  = 0;
    index = -1;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%s", word);
      if (count != 1) break;
      if (word == "options") begin
        count = $fscanf(
            fd,
            "%d %d %d %d %d %d %d",
            check_values,
            perf_mode,
            grant_percent,
            foreign_percent,
            ready_percent,
            service_min,
            service_max
        );
        if (count != 7) fail("options line");
      end else if (word == "prb") begin
        index = prbs;
        prbs++;
        if (prbs > MAX_PRBS) begin
          $display("TEST FAILED: more than %0d PRBs", MAX_PRBS);
          $finish;
        end
        count = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d",
            cfg_before[index],
            cfg_sweeps[index],
            cfg_omega[index],
            cfg_scale[index],
            reset_before[index],
            prb_slot[index],
            prb_num[index],
            prb_layers[index],
            prb_exp[index]
        );
        if (count != 9) fail("prb line");
        prb_tp[index] = 0;
        for (int l = 0; l < 8; l++) begin
          count = $fscanf(fd, "%d %d", prb_mod[index][l], prb_report[index][l]);
          if (count != 2) fail("prb layer context");
        end
      end else if (word == "t") begin
        count = $fscanf(fd, "%h", prb_tp[index]);
        if (count != 1) fail("TP line");
      end else if (word == "c") begin
        count = $fscanf(fd, "%h", prb_col_shift[index]);
        if (count != 1) fail("column shift line");
      end else if (word == "g") begin
        count = $fscanf(fd, "%d", value);
        count += $fscanf(fd, "%d %d", gram_re[index][value], gram_im[index][value]);
        if (count != 3) fail("gram line");
      end else if (word == "m") begin
        count = $fscanf(fd, "%d", value);
        count += $fscanf(
            fd, "%d %d %d", exp_erased[index][value], exp_beta[index][value], exp_em[index][value]
        );
        for (int k = 0; k < 16; k++) count += $fscanf(fd, "%d", exp_m[index][value][k]);
        if (count != 20) fail("row line");
      end else if (word == "s") begin
        count = $fscanf(fd, "%d", value);
        count += $fscanf(
            fd,
            "%h %h %h %h",
            exp_gain[index][value],
            exp_inv[index][value],
            exp_sinr[index][value],
            exp_noise[index][value]
        );
        if (count != 5) fail("statistic line");
      end else begin
        fail($sformatf("unknown word '%s' in the case file", word));
        break;
      end
    end
    $fclose(fd);
    $display("read %0d PRBs from %s (values %0s)", prbs, path,
             check_values ? "checked" : "not checked");
  endtask

  // Progress shared by the processes
  int sent_prbs;
  int done_rows_prbs;
  int done_stats_prbs;
  int reset_pending;

  initial begin
    string path;
    int seed;
    if (!$value$plusargs("cases=%s", path)) begin
      $display("TEST FAILED: +cases=FILE is missing");
      $finish;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_cases(path);
    if (prbs == 0) begin
      $display("TEST FAILED: no PRB in the case file");
      $finish;
    end
  end

  function automatic bit chance(input int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // Reset: at time 0, and once more in mid-traffic when a case asks for it
  int reset_cycles;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 4) rst_n <= 1'b1;
    if (reset_pending == 1 && reset_cycles == 0) begin
      rst_n <= 1'b0;
      reset_cycles <= 3;
    end else if (reset_cycles > 0) begin
      reset_cycles <= reset_cycles - 1;
      if (reset_cycles == 1) rst_n <= 1'b1;
    end
  end

  // Configuration and Gram driver
  int gram_entry;
  int cfg_sent;
  int gap;
  int reset_entry;
  int cfg_forced;

  function automatic int tri_row(input int index);
    int base = 0;
    for (int r = 0; r < 8; r++) begin
      if (index < base + 8 - r) return r;
      base += 8 - r;
    end
    return 7;
  endfunction

  function automatic int tri_col(input int index);
    int base = 0;
    for (int r = 0; r < 8; r++) begin
      if (index < base + 8 - r) return r + index - base;
      base += 8 - r;
    end
    return 7;
  endfunction

  always @(posedge clk) begin
    automatic int i = sent_prbs;
    automatic int next_entry = gram_entry;
    automatic bit load = 1'b0;
    jobq_ldl_cfg_ready <= chance(70);
    if (cycle < 5) begin
      sent_prbs <= 0;
      gram_entry <= 0;
      cfg_sent <= 0;
      gap <= 0;
      reset_pending <= 0;
      reset_entry <= -1;
      cfg_forced <= 0;
      jobq_ldl_cfg_valid <= 1'b0;
      seq_ssor_gram_valid <= 1'b0;
    end else if (reset_pending != 0) begin
      jobq_ldl_cfg_valid  <= 1'b0;
      seq_ssor_gram_valid <= 1'b0;
      // rst_n rises at this edge, so what is driven now is seen in the first cycle after the reset
      if (reset_pending == 1 && reset_cycles == 1) begin
        // PRBs in flight are lost with the reset, and the PRB being sent starts again with its configuration,
        // offered in the first cycle after the reset
        reset_pending <= 0;
        gram_entry <= 0;
        cfg_sent <= 0;
        cfg_forced <= 1;
        reset_entry <= -2;
        jobq_ldl_cfg_valid <= 1'b1;
        jobq_ldl_cfg <= '0;
        jobq_ldl_cfg.slot <= smo_slot_t'(prb_slot[i]);
        jobq_ldl_cfg.ssor <= 1'b1;
        jobq_ldl_cfg.sweeps <= 3'(cfg_sweeps[i]);
        jobq_ldl_cfg.omega <= 8'(cfg_omega[i]);
        jobq_ldl_cfg.llr_scale <= 16'(cfg_scale[i]);
        $display("first transfer offered at cycle %0d, the first cycle after the reset", cycle);
      end
    end else if (sent_prbs < prbs) begin
      // A reset flagged on the next PRB falls while this one is being sent
      if (i + 1 < prbs && reset_before[i+1] && reset_entry == -1 && gram_entry == 0) begin
        reset_entry <= int'($urandom_range(35));
      end
      if ((cfg_before[i] || cfg_forced) && !cfg_sent) begin
        // A slot's next job starts only after the slot's PRBs are done
        if (jobq_ldl_cfg_valid && jobq_ldl_cfg_ready) begin
          jobq_ldl_cfg_valid <= 1'b0;
          cfg_sent <= 1;
          cfg_forced <= 0;
        end else if (!jobq_ldl_cfg_valid && (done_rows_prbs == sent_prbs || cfg_forced)) begin
          jobq_ldl_cfg_valid <= 1'b1;
          jobq_ldl_cfg <= '0;
          jobq_ldl_cfg.slot <= smo_slot_t'(prb_slot[i]);
          jobq_ldl_cfg.ssor <= 1'b1;
          jobq_ldl_cfg.sweeps <= 3'(cfg_sweeps[i]);
          jobq_ldl_cfg.omega <= 8'(cfg_omega[i]);
          jobq_ldl_cfg.llr_scale <= 16'(cfg_scale[i]);
        end
      end else begin
        if (seq_ssor_gram_valid && seq_ssor_gram_ready) begin
          seq_ssor_gram_valid <= 1'b0;
          if (seq_ssor_gram.last) begin
            sent_prbs  <= sent_prbs + 1;
            gram_entry <= 0;
            cfg_sent   <= 0;
            if (reset_entry != -2 || !reset_before[i+1]) reset_entry <= -1;
          end else begin
            next_entry = gram_entry + 1;
            gram_entry <= next_entry;
            if (!perf_mode && chance(30)) gap <= int'($urandom_range(4));
            else load = 1'b1;
          end
        end else if (!seq_ssor_gram_valid) begin
          if (gap > 0) gap <= gap - 1;
          else load = 1'b1;
        end
        if (reset_entry >= 0 && next_entry == reset_entry && load) begin
          load = 1'b0;
          reset_pending <= 1;
          $display("reset in mid-traffic at cycle %0d: PRB %0d entry %0d, %0d PRBs done", cycle, i,
                   next_entry, done_rows_prbs);
        end
        if (load) begin
          seq_ssor_gram_valid <= 1'b1;
          seq_ssor_gram <= '0;
          seq_ssor_gram.slot <= smo_slot_t'(prb_slot[i]);
          seq_ssor_gram.prb <= SMO_PRB_W'(prb_num[i]);
          seq_ssor_gram.n_layers <= SMO_LAYER_CNT_W'(prb_layers[i]);
          for (int l = 0; l < 8; l++) begin
            seq_ssor_gram.layer[l].mod <= smo_mod_e'(prb_mod[i][l]);
            seq_ssor_gram.layer[l].report_idx <= SMO_REPORT_W'(prb_report[i][l]);
            seq_ssor_gram.layer[l].tp <= prb_tp[i][l];
          end
          seq_ssor_gram.exponent <= (SMO_EXP_W + 1)'(prb_exp[i]);
          seq_ssor_gram.col_shift <= prb_col_shift[i];
          seq_ssor_gram.row <= 3'(tri_row(next_entry));
          seq_ssor_gram.col <= 3'(tri_col(next_entry));
          seq_ssor_gram.last <= next_entry == 35;
          seq_ssor_gram.value.re <= SMO_ACC_W'(gram_re[i][next_entry]);
          seq_ssor_gram.value.im <= SMO_ACC_W'(gram_im[i][next_entry]);
        end
      end
    end else begin
      seq_ssor_gram_valid <= 1'b0;
    end
  end

  // Stand-in for the sequencer: grants with gaps, lets apply operations carry the shifts, and runs passes
  // of its own between SSOR passes, whose readout rows smo_ssor must ignore.
  int foreign_ops;
  bit holding;
  longint granted_ops;
  longint busy_cycles;

  function automatic smo_cint16_t random_sample();
    smo_cint16_t sample;
    sample.re = 16'($urandom_range(65534)) - 16'sd32767;
    sample.im = 16'($urandom_range(65534)) - 16'sd32767;
    return sample;
  endfunction

  bit grant_now;
  bit apply_now;

  always_comb begin
    seq_ssor_op_ready = 1'b0;
    if (rst_n && foreign_ops == 0) seq_ssor_op_ready = grant_now;
  end

  always @(negedge clk) begin
    grant_now = perf_mode ? 1'b1 : chance(grant_percent);
    apply_now = chance(50);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      foreign_ops <= 0;
      holding <= 1'b0;
    end else if (foreign_ops > 0) begin
      foreign_ops <= foreign_ops - 1;
    end else if (!holding && ssor_seq_op_valid && !seq_ssor_op_ready && ssor_seq_op.first && !perf_mode &&
                 chance(
            foreign_percent
        )) begin
      foreign_ops <= 4 + 8;
    end
    if (rst_n && ssor_seq_op_valid && seq_ssor_op_ready) begin
      granted_ops <= granted_ops + 1;
      if (ssor_seq_op.first) holding <= 1'b1;
      if (ssor_seq_op.free) holding <= 1'b0;
    end
    if (cycle < 5) begin
      granted_ops <= 0;
      busy_cycles <= 0;
    end
  end

  always_comb begin
    seq_cmac_op = '0;
    seq_cmac_op.tag = '0;
    if (foreign_ops > 8) begin
      seq_cmac_op.valid = 1'b1;
      seq_cmac_op.mode  = SMO_CMAC_GRAM;
      seq_cmac_op.first = foreign_ops == 12;
      seq_cmac_op.last  = foreign_ops == 9;
      for (int r = 0; r < 8; r++)
      seq_cmac_op.row_data[r] = '{re: 16'(1000 * r + 7), im: 16'(-3 * r)};
      for (int c = 0; c < 8; c++)
      seq_cmac_op.col_data[c] = '{re: 16'(-500 * c - 1), im: 16'(11 * c)};
    end else if (foreign_ops > 0) begin
      seq_cmac_op.gram_shift = 1'b1;
    end else if (ssor_seq_op_valid && seq_ssor_op_ready) begin
      if (ssor_seq_op.accumulate) begin
        seq_cmac_op.valid = 1'b1;
        seq_cmac_op.mode = SMO_CMAC_GRAM;
        seq_cmac_op.first = ssor_seq_op.first;
        seq_cmac_op.last = ssor_seq_op.last;
        seq_cmac_op.row_data = ssor_seq_op.row_data;
        seq_cmac_op.col_data = ssor_seq_op.col_data;
      end
      if (ssor_seq_op.shift) begin
        seq_cmac_op.gram_shift = 1'b1;
        if (apply_now && !perf_mode) begin
          seq_cmac_op.valid = 1'b1;
          seq_cmac_op.mode = SMO_CMAC_APPLY;
          seq_cmac_op.first = 1'b1;
          seq_cmac_op.last = 1'b1;
          seq_cmac_op.col_data[0] = '{re: 16'sd123, im: -16'sd77};
        end
      end
    end
  end

  // Operation rules
  always @(posedge clk) begin
    if (rst_n && ssor_seq_op_valid) begin
      if (ssor_seq_op.accumulate && ssor_seq_op.shift)
        fail("an operation both accumulates and shifts");
      if (!ssor_seq_op.accumulate && !ssor_seq_op.shift)
        fail("an operation neither accumulates nor shifts");
      for (int r = 0; r < 8; r++) begin
        if (ssor_seq_op.row_data[r].re == -16'sd32768 || ssor_seq_op.row_data[r].im == -16'sd32768 ||
            ssor_seq_op.col_data[r].re == -16'sd32768 || ssor_seq_op.col_data[r].im == -16'sd32768)
          fail("an operand is -32768");
      end
    end
    if (rst_n && ssor_seq_op_valid && seq_ssor_op_ready) busy_cycles <= busy_cycles + 1;
  end

  // Scalar service stub: random ready, random latency, results in request order
  int service_op[SERVICE_QUEUE];
  int service_tag[SERVICE_QUEUE];
  int service_result[SERVICE_QUEUE];
  longint service_due[SERVICE_QUEUE];
  int service_head;
  int service_tail;
  longint service_last_due;

  always @(negedge clk) begin
    ssor_ldl_req_ready = rst_n && (perf_mode ? 1'b1 : chance(ready_percent));
    if (service_tail - service_head >= SERVICE_QUEUE - 1) ssor_ldl_req_ready = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      service_head <= 0;
      service_tail <= 0;
      service_last_due <= 0;
      ldl_ssor_rsp_valid <= 1'b0;
    end else begin
      automatic int head = service_head;
      if (ssor_ldl_req_valid && ssor_ldl_req_ready) begin
        automatic longint due = cycle + longint'($urandom_range(service_max, service_min));
        if (due <= service_last_due) due = service_last_due + 1;
        service_due[service_tail%SERVICE_QUEUE] <= due;
        service_last_due <= due;
        service_tag[service_tail%SERVICE_QUEUE] <= ssor_ldl_req.tag;
        service_result[service_tail%SERVICE_QUEUE] <= ssor_scalar_model(
            ssor_ldl_req.op, ssor_ldl_req.a, ssor_ldl_req.b
        );
        service_tail <= service_tail + 1;
      end
      ldl_ssor_rsp_valid <= 1'b0;
      if (head != service_tail && service_due[head%SERVICE_QUEUE] <= cycle) begin
        ldl_ssor_rsp_valid <= 1'b1;
        ldl_ssor_rsp.tag <= 4'(service_tag[head%SERVICE_QUEUE]);
        ldl_ssor_rsp.result <= service_result[head%SERVICE_QUEUE];
        service_head <= head + 1;
      end
    end
  end

  // Output monitors
  int row_next;
  int stat_next;
  int stats_of_rows_prb;
  longint first_done_cycle;
  longint last_done_cycle;
  int done_count;

  always @(negedge clk) begin
    ssor_seq_minv_ready  = perf_mode ? 1'b1 : chance(ready_percent);
    ssor_sinr_stat_ready = perf_mode ? 1'b1 : chance(ready_percent);
  end

  always @(posedge clk) begin
    if (cycle < 5) begin
      done_rows_prbs <= 0;
      done_stats_prbs <= 0;
      row_next <= 0;
      stat_next <= 0;
      stats_of_rows_prb <= 0;
      done_count <= 0;
    end else if (!rst_n) begin
      done_rows_prbs <= sent_prbs;
      done_stats_prbs <= sent_prbs;
      row_next <= 0;
      stat_next <= 0;
      stats_of_rows_prb <= 0;
    end else begin
      if (ssor_sinr_stat_valid && ssor_sinr_stat_ready) begin
        automatic int p = done_stats_prbs;
        automatic int l = stat_next;
        if (p >= sent_prbs) fail("a statistic before its PRB was sent");
        else begin
          if (ssor_sinr_stat.slot != smo_slot_t'(prb_slot[p]) || ssor_sinr_stat.prb != SMO_PRB_W'(prb_num[p]) ||
              ssor_sinr_stat.layer != 3'(l) || ssor_sinr_stat.report_idx != SMO_REPORT_W'(prb_report[p][l]) ||
              ssor_sinr_stat.last != (l == prb_layers[p] - 1))
            fail($sformatf("PRB %0d statistic %0d: wrong tags", p, l));
          if (check_values && (ssor_sinr_stat.erased != exp_erased[p][l][0] ||
                               ssor_sinr_stat.gain != exp_gain[p][l] ||
                               ssor_sinr_stat.inv_diag != exp_inv[p][l] ||
                               ssor_sinr_stat.sinr != exp_sinr[p][l] ||
                               ssor_sinr_stat.noise != exp_noise[p][l]))
            fail($sformatf(
                 "PRB %0d layer %0d: statistic %0d %h %h %h %h, expected %0d %h %h %h %h",
                 p,
                 l,
                 ssor_sinr_stat.erased,
                 ssor_sinr_stat.gain,
                 ssor_sinr_stat.inv_diag,
                 ssor_sinr_stat.sinr,
                 ssor_sinr_stat.noise,
                 exp_erased[p][l],
                 exp_gain[p][l],
                 exp_inv[p][l],
                 exp_sinr[p][l],
                 exp_noise[p][l]
                 ));
          if (l == prb_layers[p] - 1) begin
            stat_next <= 0;
            done_stats_prbs <= p + 1;
          end else begin
            stat_next <= l + 1;
          end
        end
      end
      if (ssor_seq_minv_valid && ssor_seq_minv.last && done_stats_prbs <= done_rows_prbs)
        fail("row 7 is valid before every statistic of its PRB was taken");
      if (ssor_seq_minv_valid && ssor_seq_minv_ready) begin
        automatic int p = done_rows_prbs;
        automatic int r = row_next;
        if (p >= sent_prbs) fail("a row before its PRB was sent");
        else begin
          if (ssor_seq_minv.slot != smo_slot_t'(prb_slot[p]) || ssor_seq_minv.prb != SMO_PRB_W'(prb_num[p]) ||
              ssor_seq_minv.row != 3'(r) || ssor_seq_minv.last != (r == 7))
            fail($sformatf("PRB %0d row %0d: wrong tags", p, r));
          if (r >= prb_layers[p] && (ssor_seq_minv.value != '0 || ssor_seq_minv.beta != '0 ||
                                     ssor_seq_minv.erased))
            fail($sformatf("PRB %0d row %0d: a row above the layer count is not zero", p, r));
          if (check_values) begin
            automatic
            bit
            same = ssor_seq_minv.exponent == SMO_MEXP_W'(exp_em[p][r]) &&
                ssor_seq_minv.erased == exp_erased[p][r][0] && ssor_seq_minv.beta == SMO_BETA_W'(exp_beta[p][r]);
            for (int c = 0; c < 8; c++) begin
              if (ssor_seq_minv.value[c].re != 16'(exp_m[p][r][2*c]) ||
                  ssor_seq_minv.value[c].im != 16'(exp_m[p][r][2*c+1]))
                same = 1'b0;
            end
            if (!same) begin
              fail($sformatf(
                   "PRB %0d row %0d: em %0d erased %0d beta %0d, expected %0d %0d %0d",
                   p,
                   r,
                   $signed(
                       ssor_seq_minv.exponent
                   ),
                   ssor_seq_minv.erased,
                   ssor_seq_minv.beta,
                   exp_em[p][r],
                   exp_erased[p][r],
                   exp_beta[p][r]
                   ));
              for (int c = 0; c < 8; c++)
              $display(
                  "  col %0d: %0d %0d, expected %0d %0d",
                  c,
                  ssor_seq_minv.value[c].re,
                  ssor_seq_minv.value[c].im,
                  exp_m[p][r][2*c],
                  exp_m[p][r][2*c+1]
              );
            end
          end
          if (r == 7) begin
            row_next <= 0;
            done_rows_prbs <= p + 1;
            done_count <= done_count + 1;
            if (done_count == 0) first_done_cycle <= cycle;
            last_done_cycle <= cycle;
          end else begin
            row_next <= r + 1;
          end
        end
      end
    end
  end

  // Trace of the passes for debugging, with +trace
  int trace;
  int trace_pass;
  initial begin
    trace = $test$plusargs("trace");
    trace_pass = 0;
  end

  always @(posedge clk) begin
    if (trace && rst_n && dut.fmt_wr_valid) begin
      if (dut.fmt_wr_row == 0) begin
        $display("trace pass %0d pc %0d %0d dst %0d", trace_pass, dut.pc_q[0], dut.pc_q[1],
                 dut.fmt_wr_mat);
        trace_pass <= trace_pass + 1;
      end
      $write("trace  row %0d e %0d:", dut.fmt_wr_row, dut.fmt_wr_exp);
      for (int c = 0; c < 8; c++) $write(" %0d,%0d", dut.fmt_wr_data[c].re, dut.fmt_wr_data[c].im);
      $write("\n");
    end
    if (trace && rst_n && ssor_seq_op_valid && seq_ssor_op_ready && cycle < 3000)
      $display(
          "trace op %0d acc %0d first %0d last %0d shift %0d free %0d row0 %0d,%0d col0 %0d,%0d col1 %0d,%0d",
          cycle,
          ssor_seq_op.accumulate,
          ssor_seq_op.first,
          ssor_seq_op.last,
          ssor_seq_op.shift,
          ssor_seq_op.free,
          ssor_seq_op.row_data[0].re,
          ssor_seq_op.row_data[0].im,
          ssor_seq_op.col_data[0].re,
          ssor_seq_op.col_data[0].im,
          ssor_seq_op.col_data[1].re,
          ssor_seq_op.col_data[1].im
      );
    if (trace && rst_n && dut.load_wr_valid && cycle < 3000) begin
      $write("trace load row %0d shift %0d %0d:", dut.load_wr_row, $signed(dut.u_load.shift_q[0]),
             $signed(dut.u_load.shift_q[1]));
      for (int c = 0; c < 8; c++)
      $write(" %0d,%0d", dut.load_wr_data[c].re, dut.load_wr_data[c].im);
      $write("\n");
    end
    if (trace && rst_n && ssor_ldl_req_valid && ssor_ldl_req_ready && cycle < 3000)
      $display(
          "trace req op %0d tag %0d a %h b %h",
          ssor_ldl_req.op,
          ssor_ldl_req.tag,
          ssor_ldl_req.a,
          ssor_ldl_req.b
      );
    if (trace && rst_n && ldl_ssor_rsp_valid && cycle < 3000)
      $display("trace rsp tag %0d %h", ldl_ssor_rsp.tag, ldl_ssor_rsp.result);
    if (trace && rst_n && dut.scalar_early) begin
      $write("trace early r:");
      for (int c = 0; c < 8; c++) $write(" %0d", dut.scalar_vec[c].re);
      $write("\n");
    end
    if (trace && rst_n && dut.scalar_late) begin
      for (int c = 0; c < 8; c++)
      $display(
          "trace late %0d: g %h sinr %h erased %0d capz %h/%0d capv %h/%0d",
          c,
          dut.u_scalar.sreg_q[c][smo_ssor_pkg::SSOR_SR_G],
          dut.u_scalar.sreg_q[c][smo_ssor_pkg::SSOR_SR_SINR],
          dut.u_scalar.erased_q[c],
          dut.cap_q[0][c],
          dut.cap_exp_q[0][c],
          dut.cap_q[1][c],
          dut.cap_exp_q[1][c]
      );
    end
  end

  // Where the array cycles go, for the cycles-per-PRB figure
  longint idle_add;
  longint idle_wait;
  longint idle_scalar;
  always @(posedge clk) begin
    if (cycle < 5) begin
      idle_add <= 0;
      idle_wait <= 0;
      idle_scalar <= 0;
    end else if (rst_n && done_rows_prbs < prbs && !(ssor_seq_op_valid && seq_ssor_op_ready)) begin
      if (dut.u_issue.add_state_q != 2'd0) idle_add <= idle_add + 1;
      else if (dut.scalar_busy) idle_scalar <= idle_scalar + 1;
      else idle_wait <= idle_wait + 1;
    end
  end

  // End of the run
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles, %0d of %0d PRBs done", cycle,
               done_rows_prbs, prbs);
      $finish;
    end
    if (cycle > 10 && prbs > 0 && done_rows_prbs == prbs && done_stats_prbs == prbs && rst_n) begin
      if (done_count > 1)
        $display(
            "cycles per PRB: %0.1f over %0d PRBs, array granted %0d operations in %0d cycles",
            real'(last_done_cycle - first_done_cycle) / real'(done_count - 1),
            done_count,
            granted_ops,
            cycle
        );
      $display("array idle cycles: %0d in add steps, %0d during a scalar run, %0d otherwise",
               idle_add, idle_scalar, idle_wait);
      if (smo_chk_pkg::failures != 0)
        fail($sformatf("%0d checker assertions failed", smo_chk_pkg::failures));
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  end

endmodule
