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
  localparam int WATCHDOG = 1_000_000;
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

  int errors = 0;
  int checked = 0;
  int seed = 1;
  int cycle = 0;
  int job_start = 0;

  function automatic void fail(input string what);
    errors++;
    if (errors < 20 || (errors < 100000 && $test$plusargs("all_errors")))
      $display("ERROR at cycle %0d: %s", cycle, what);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - job_start > WATCHDOG) begin
      $display("ERROR: watchdog, job not done after %0d cycles", WATCHDOG);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Stand-in for the sequencer: the array is handed over some cycles after go and taken back at done. Like
  // smo_seq it also takes the array back as soon as busy falls, so busy must stay up until done.
  logic array_held;
  int   hand_over;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      array_held <= 1'b0;
      hand_over  <= 0;
    end else begin
      if (seq_idft_go_valid && idft_seq_go_ready) hand_over <= 1 + $urandom_range(12);
      else if (hand_over > 1) hand_over <= hand_over - 1;
      else if (hand_over == 1) begin
        hand_over  <= 0;
        array_held <= idft_seq_busy;
      end
      if (idft_seq_done_valid && seq_idft_done_ready) array_held <= 1'b0;
      else if (array_held && !idft_seq_busy) begin
        array_held <= 1'b0;
        fail("busy fell before done while phase 2 held the array");
      end
      if (idft_seq_op_valid && !array_held)
        fail("array operation before the array was handed over");
    end
  end
  assign seq_idft_op_ready = array_held && idft_seq_busy;

  // smo_seq may still hold a PRB of a cancelled job, so such a job must not ask for the array
  logic go_cancel;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_cancel <= 1'b0;
    end else begin
      if (seq_idft_go_valid && idft_seq_go_ready) go_cancel <= seq_idft_go.cancel;
      else if (idft_seq_done_valid && seq_idft_done_ready) go_cancel <= 1'b0;
      if (go_cancel && idft_seq_busy) fail("busy raised for a cancelled job");
    end
  end
  assign seq_cmac_op = (idft_seq_op_valid && seq_idft_op_ready) ? idft_seq_op : '0;

  smo_cmac #(
      .PRECODER(0)
  ) u_cmac (
      .clk         (clk),
      .rst_n       (rst_n),
      .seq_cmac_op (seq_cmac_op),
      .cmac_seq_res(cmac_idft_res)
  );

  // Profile of a job at the ports: array operations by kind, idle cycles while the array is held, and the
  // cycles of the first operation, the last intermediate beat, the first sample and the done
  int ops_apply, ops_whiten, ops_wload, ops_other, held_idle;
  int first_op_at, last_write_at, first_sample_at, first_pass2_read_at;
  int ops_before_pass2_read;
  // Pass 1 by weight register: APPLY operations and the idle cycles that follow them, and the same for WHITEN
  // (index 4)
  int p1_ops[5], p1_idle_after[5], p1_last_kind;
  always @(posedge clk) begin
    if (rst_n) begin
      if (first_pass2_read_at < 0 && first_op_at >= 0 && !(idft_seq_op_valid && seq_idft_op_ready) && array_held)
        p1_idle_after[p1_last_kind]++;
      if (idft_seq_op_valid && seq_idft_op_ready && first_pass2_read_at < 0) begin
        if (idft_seq_op.mode == SMO_CMAC_APPLY) p1_last_kind = int'(idft_seq_op.reg_sel);
        else if (idft_seq_op.mode == SMO_CMAC_WHITEN) p1_last_kind = 4;
        if (idft_seq_op.mode == SMO_CMAC_APPLY || idft_seq_op.mode == SMO_CMAC_WHITEN)
          p1_ops[p1_last_kind]++;
      end
      if (idft_seq_op_valid && seq_idft_op_ready) begin
        if (first_op_at < 0) first_op_at = cycle;
        case (idft_seq_op.mode)
          SMO_CMAC_APPLY: ops_apply++;
          SMO_CMAC_WHITEN: ops_whiten++;
          SMO_CMAC_WLOAD: ops_wload++;
          default: ops_other++;
        endcase
        if (first_pass2_read_at < 0) ops_before_pass2_read++;
      end else if (array_held && first_op_at >= 0) begin
        held_idle++;
      end
      if (idft_wr_beat_valid && wr_idft_beat_ready) last_write_at = cycle;
      if (idft_seq_sample_valid && seq_idft_sample_ready && first_sample_at < 0)
        first_sample_at = cycle;
    end
  end

  // Tile buffers, 160 words
  smo_word8_t tile[TILE_WORDS];
  always @(posedge clk) begin
    if (idft_tile_rd_en) begin
      if (!idft_tile_own || idft_tile_rd_addr >= TILE_WORDS)
        fail("tile read outside the buffers or not owned");
      tile_idft_rd_data <= tile[idft_tile_rd_addr];
    end else begin
      tile_idft_rd_data <= 'x;
    end
    if (idft_tile_wr_en) begin
      if (!idft_tile_own || idft_tile_wr_addr >= TILE_WORDS)
        fail("tile write outside the buffers or not owned");
      tile[idft_tile_wr_addr] <= idft_tile_wr_data;
    end
  end
  assign tile_idft_idle = 1'b1;

  // UEs of the job under test
  localparam int UES = 2;
  int ue_count;
  int ue_prbs[UES];
  int ue_m[UES];
  int ue_m1[UES];
  int ue_m2[UES];
  int ue_h[UES];
  int ue_qm[UES];
  int ue_symbols[UES];
  longint ue_area[UES];
  longint ue_llr[UES];
  smo_mod_e ue_mod[UES];
  logic ue_bpsk[UES];
  logic [SMO_BETA_W-1:0] ue_beta[UES];
  logic [5:0] ue_report[UES];
  int exp_re[UES][14][3240];
  int exp_im[UES][14][3240];
  bit seen[UES][14][3240];
  int samples;
  bit done_seen;
  bit job_slot;

  int jobs_done;
  always @(posedge clk) begin
    if (rst_n && idft_seq_done_valid && seq_idft_done_ready) begin
      if (done_seen) fail("second done in one job");
      if (idft_seq_done !== job_slot) fail("done of another slot");
      done_seen = 1'b1;
      jobs_done++;
    end
  end

  // Memory with random latencies that checks the ordering rule
  bit [511:0] mem[longint];
  typedef struct {
    longint beat;
    int     due;
    bit     err;
    bit     slot;
    bit     last;
  } pending_t;
  pending_t writes[$];
  pending_t reads[$];
  int write_count;
  int read_count;
  int last_requests;
  int last_write_due;
  int last_read_due;
  int latency_max = 40;
  // Write responses can be given a latency of their own, so that the fence waits on them alone
  int write_latency = -1;
  longint burst_addr;
  int burst_len;
  int burst_index;
  int burst_due;
  bit burst_open;
  int bursts;
  int total_writes;
  // The write DMA keeps at most 128 bursts outstanding
  int bursts_open;
  bit latency_fixed;
  int ready_percent = 80;
  int read_ready_percent = -1;
  int write_ready_percent = -1;
  int sample_ready_percent = -1;
  // Sample and write ready dropped for 1 to this many cycles at a time, at random gaps
  int sample_hold = 0;
  int write_hold = 0;
  int sample_held_until;
  int write_held_until;
  // Write ready held low for this many cycles from the first read request of each job
  int write_stall = 0;
  bit stall_armed;
  int stall_until;
  // Write or sample ready held low for stall_length cycles from the n-th intermediate beat or sample item
  int stall_at_write = -1;
  int stall_at_sample = -1;
  int stall_length = 300;
  int sample_items;
  int sample_stall_until;
  int ack_count;
  int error_beat = -1;
  bit read_failed;
  bit req_held;
  always @(posedge clk) req_held <= idft_rd_req_valid && !rd_idft_req_ready;
  bit p1_done;

  // Pass-1 words against the model's w(k1, n2)
  function automatic void check_intermediate(input longint addr, input bit [511:0] data);
    longint offset;
    int u, symbol, beat, group, n2;
    u = -1;
    for (int i = 0; i < ue_count; i++) begin
      offset = addr - ue_area[i] - longint'(ue_symbols[i]) * ue_h[i];
      if (offset >= 0 && offset < longint'(ue_symbols[i]) * ue_h[i]) u = i;
    end
    if (u < 0) begin
      fail($sformatf("intermediate write at %0h outside every area", addr));
      return;
    end
    offset = addr - ue_area[u] - longint'(ue_symbols[u]) * ue_h[u];
    symbol = int'(offset / ue_h[u]);
    beat = int'((offset % ue_h[u]) / 64);
    group = beat / ue_m2[u];
    n2 = beat % ue_m2[u];
    for (int c = 0; c < 16; c++) begin
      int k1, k;
      k1 = 16 * group + c;
      k  = k1 + ue_m1[u] * n2;
      if (k1 < ue_m1[u]) begin
        if (data[32*c+:16] !== 16'(idft_tb_w(
                u * 14 + symbol, k, 0
            )) || data[32*c+16+:16] !== 16'(idft_tb_w(
                u * 14 + symbol, k, 1
            ))) begin
          fail($sformatf(
               "N=%0d symbol %0d w(%0d, %0d) = (%0d, %0d), model (%0d, %0d)",
               ue_prbs[u],
               symbol,
               k1,
               n2,
               $signed(
                   data[32*c+:16]
               ),
               $signed(
                   data[32*c+16+:16]
               ),
               idft_tb_w(
                   u * 14 + symbol, k, 0
               ),
               idft_tb_w(
                   u * 14 + symbol, k, 1
               )
               ));
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Write bursts: address and length on the first beat, at most 16 beats, never across 4 KiB, one
      // response for the whole burst, in order
      if (idft_wr_beat_valid && wr_idft_beat_ready) begin
        longint   beat;
        pending_t entry;
        if (idft_wr_beat.first === 1'b1) begin
          if (burst_open) fail("write burst opened before the last one closed");
          burst_addr  = longint'(idft_wr_beat.addr);
          burst_len   = int'(idft_wr_beat.len);
          burst_index = 0;
          burst_open  = 1'b1;
          if (idft_wr_beat.addr[5:0] !== 0) fail("write burst not aligned");
          if (burst_len > 15) fail("write burst longer than 16 beats");
          if (((burst_addr >>> 6) & 63) + burst_len >= 64) fail("write burst crosses 4 KiB");
          burst_due = cycle + 1 + (latency_fixed ? write_latency : $urandom_range(write_latency));
          if (burst_due <= last_write_due) burst_due = last_write_due + 1;
          last_write_due = burst_due;
          bursts++;
        end else if (idft_wr_beat.first !== 1'b0 || !burst_open) begin
          fail("write beat outside a burst");
        end
        if (idft_wr_beat.last !== (burst_index == burst_len))
          fail("write last flag off the burst length");
        beat = (burst_addr >>> 6) + burst_index;
        mem[beat] = idft_wr_beat.data;
        check_intermediate(beat << 6, idft_wr_beat.data);
        burst_index++;
        if (idft_wr_beat.last === 1'b1) burst_open = 1'b0;
        entry.beat = beat;
        entry.err  = 1'b0;
        entry.slot = job_slot;
        if (idft_wr_beat.slot !== job_slot) fail("write of another slot");
        entry.due  = burst_due;
        entry.last = idft_wr_beat.last === 1'b1;
        if (idft_wr_beat.first === 1'b1) bursts_open++;
        writes.push_back(entry);
        write_count++;
        total_writes++;
        if (write_count == stall_at_write) stall_until = cycle + stall_length;
      end
      while (writes.size() != 0 && writes[0].due <= cycle) begin
        if (writes[0].last) bursts_open--;
        void'(writes.pop_front());
        ack_count++;
      end
      // Read requests, beats in order, no read after a failed one
      if (idft_rd_req_valid && rd_idft_req_ready) begin
        if (last_requests != 0) fail("read request after the last one");
        if (!p1_done && !idft_rd_req.empty) fail("read before the phase-1 writes were done");
        if (stall_armed) begin
          stall_armed = 1'b0;
          stall_until = cycle + write_stall;
        end
        if (idft_rd_req.last) begin
          last_requests++;
          if (!idft_rd_req.empty) fail("last request expected empty");
        end else begin
          longint first;
          if (read_failed && !req_held) fail("read after a failed read");
          first = longint'(idft_rd_req.addr) >>> 6;
          if (idft_rd_req.addr[5:0] != 0) fail("read not aligned");
          if ((first & 63) + idft_rd_req.beats_m1 >= 64) fail("read crosses 4 KiB");
          for (int b = 0; b <= idft_rd_req.beats_m1; b++) begin
            pending_t entry;
            entry.beat = first + b;
            entry.err  = read_count + reads.size() == error_beat;
            entry.slot = idft_rd_req.slot;
            if (idft_rd_req.slot !== job_slot) fail("read of another slot");
            entry.due = cycle + 1 + (latency_fixed ? latency_max : $urandom_range(latency_max));
            if (entry.due <= last_read_due) entry.due = last_read_due + 1;
            last_read_due = entry.due;
            reads.push_back(entry);
          end
        end
      end
      if (rd_idft_beat_valid && idft_rd_beat_ready) begin
        if (first_pass2_read_at < 0 && ue_m2[0] > 1 &&
            (reads[0].beat << 6) >= ue_area[0] + longint'(ue_symbols[0]) * ue_h[0])
          first_pass2_read_at = cycle;
        if (reads[0].err) read_failed = 1'b1;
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
      rd_idft_beat.err  = reads[0].err;
      rd_idft_beat.slot = reads[0].slot;
    end
  end

  // A beat is read only once every write to it has its response
  always @(posedge clk) begin
    if (rst_n && rd_idft_beat_valid && idft_rd_beat_ready) begin
      foreach (writes[i]) begin
        if (writes[i].beat == reads[0].beat)
          fail($sformatf("beat %0h read before its write response", reads[0].beat << 6));
      end
    end
  end

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  always @(posedge clk) begin
    bit write_open;
    bit sample_open;
    if (sample_hold != 0 && cycle >= sample_held_until + 4 * sample_hold && $urandom_range(99) < 5)
      sample_held_until = cycle + 1 + $urandom_range(sample_hold - 1);
    if (write_hold != 0 && cycle >= write_held_until + 4 * write_hold && $urandom_range(99) < 5)
      write_held_until = cycle + 1 + $urandom_range(write_hold - 1);
    rd_idft_req_ready <= $urandom_range(99) < read_ready_percent;
    write_open = bursts_open < SMO_AXI_MAX_WRITES - 1 && cycle >= stall_until && cycle >= write_held_until;
    wr_idft_beat_ready <= chance(write_ready_percent) && write_open;
    sample_open = cycle >= sample_held_until && cycle >= sample_stall_until;
    seq_idft_sample_ready <= chance(sample_ready_percent) && sample_open;
    seq_idft_done_ready   <= $urandom_range(99) < ready_percent;
  end
  always_comb begin
    wr_idft_ack_beats = '0;
    wr_idft_ack_beats[job_slot] = SMO_TP_ACK_W'(ack_count);
    wr_idft_p1_done[job_slot] = p1_done;
  end

  // Handshakes and the tile port are never unknown after reset
  always @(posedge clk) begin
    if (rst_n && $isunknown(
            {idft_jobq_cmd_ready, idft_sinr_scal_ready, idft_seq_go_ready, idft_seq_op_valid,
                             idft_seq_busy, idft_seq_sample_valid, idft_seq_done_valid, idft_wr_beat_valid,
                             idft_rd_req_valid, idft_rd_beat_ready, idft_tile_own, idft_tile_rd_en,
                             idft_tile_wr_en}
        ))
      fail("unknown value on a handshake or the tile port");
  end

  // Runs of the write DMA: an item with tp_run_first opens a run at its address, and every later item
  // continues where the one before it ended, up to the item with tp_run_last
  bit run_open;
  longint run_next;
  int runs;
  // Each run covers one group of a panel's rows for one n1, or the whole symbol for M2 = 1: a run starts at a
  // row that is a multiple of eight, and a group has eight rows except at the end of a panel of 16
  int run_ue, run_start, run_length;
  function automatic int group_rows(input int u, input int n2);
    int panel_rows;
    panel_rows = ue_m2[u] - 16 * (n2 / 16);
    if (panel_rows > 16) panel_rows = 16;
    return panel_rows - 8 * ((n2 % 16) / 8) > 8 ? 8 : panel_rows - 8 * ((n2 % 16) / 8);
  endfunction
  function automatic void check_run(input int u, input int start, input int length);
    int n2, expected;
    if (u < 0) return;
    n2 = (start % ue_m[u]) % ue_m2[u];
    if (ue_m2[u] == 1) begin
      expected = ue_m1[u];
      if (start % ue_m[u] != 0)
        fail($sformatf("N=%0d run starts at n=%0d, not at 0", ue_prbs[u], start % ue_m[u]));
    end else begin
      expected = group_rows(u, n2);
      if (n2 % 8 != 0) fail($sformatf("N=%0d run starts at row n2=%0d", ue_prbs[u], n2));
    end
    if (length != expected)
      fail($sformatf(
           "N=%0d run from n=%0d has %0d samples, the group has %0d",
           ue_prbs[u],
           start % ue_m[u],
           length,
           expected
           ));
  endfunction
  always @(posedge clk) begin
    if (rst_n && idft_seq_sample_valid && seq_idft_sample_ready) begin
      int qm;
      qm = 1;
      for (int i = 0; i < ue_count; i++) begin
        if (longint'(idft_seq_sample.tp_addr) >= ue_llr[i] &&
            longint'(idft_seq_sample.tp_addr) < ue_llr[i] + longint'(ue_m[i]) * ue_symbols[i] * ue_qm[i])
          qm = ue_qm[i];
      end
      sample_items++;
      if (sample_items == stall_at_sample) sample_stall_until = cycle + stall_length;
      if (idft_seq_sample.tp_run_first === 1'b1) begin
        if (run_open) fail("run opened before the last one closed");
        runs++;
        run_ue = -1;
        for (int i = 0; i < ue_count; i++) begin
          if (longint'(idft_seq_sample.tp_addr) >= ue_llr[i] &&
              longint'(idft_seq_sample.tp_addr) < ue_llr[i] + longint'(ue_m[i]) * ue_symbols[i] * ue_qm[i]) begin
            run_ue = i;
            run_start = int'((longint'(idft_seq_sample.tp_addr) - ue_llr[i]) / ue_qm[i]);
          end
        end
        run_length = 0;
      end else if (!run_open || longint'(idft_seq_sample.tp_addr) != run_next) begin
        fail("item does not continue its run");
      end
      run_length += idft_seq_sample.lane[1].valid === 1'b1 ? 2 : 1;
      if (idft_seq_sample.tp_run_last === 1'b1 && error_beat < 0)
        check_run(run_ue, run_start, run_length);
      run_open = idft_seq_sample.tp_run_last !== 1'b1;
      run_next = longint'(idft_seq_sample.tp_addr) + qm * (idft_seq_sample.lane[1].valid === 1'b1 ? 2 : 1);
    end
  end

  // Samples against the model, each exactly once
  always @(posedge clk) begin
    if (rst_n && idft_seq_sample_valid && seq_idft_sample_ready) begin
      longint offset;
      int u, index, symbol, n;
      u = -1;
      for (int i = 0; i < ue_count; i++) begin
        offset = longint'(idft_seq_sample.tp_addr) - ue_llr[i];
        if (offset >= 0 && offset < longint'(ue_m[i]) * ue_symbols[i] * ue_qm[i]) u = i;
      end
      if (idft_seq_sample.slot !== job_slot) fail("sample of another slot");
      if (u < 0 || (longint'(idft_seq_sample.tp_addr) - ue_llr[u]) % ue_qm[u] != 0) begin
        fail($sformatf("sample address %0h off every LLR buffer", idft_seq_sample.tp_addr));
      end else begin
        offset = longint'(idft_seq_sample.tp_addr) - ue_llr[u];
        index = int'(offset / ue_qm[u]);
        symbol = index / ue_m[u];
        n = index % ue_m[u];
        if (idft_seq_sample.data_symbol !== symbol) fail("data_symbol differs from the address");
        if (idft_seq_sample.tp_odd !== n[0]) fail("tp_odd differs from n");
        if (idft_seq_sample.tp_sample !== 1'b1 || idft_seq_sample.tp_bpsk !== ue_bpsk[u])
          fail("item flags");
        if (idft_seq_sample.lane[0].valid !== 1'b1) fail("lane 0 not valid");
        if ($isunknown(idft_seq_sample.lane[1].valid)) fail("lane 1 valid unknown");
        for (int l = 0; l < 2; l++) begin
          if (idft_seq_sample.lane[l].valid) begin
            if (n + l >= ue_m[u]) begin
              fail("lane beyond M");
            end else begin
              if (seen[u][symbol][n+l])
                fail($sformatf("sample %0d of symbol %0d twice", n + l, symbol));
              seen[u][symbol][n+l] = 1'b1;
              samples++;
              if (idft_seq_sample.lane[l].beta !== ue_beta[u] || idft_seq_sample.lane[l].mod !== ue_mod[u] ||
                  idft_seq_sample.lane[l].report_idx !== ue_report[u] || idft_seq_sample.lane[l].tp !== 1'b0)
                fail("lane beta, mod, report index or tp");
              if (idft_seq_sample.lane[l].x_re !== exp_re[u][symbol][n+l] ||
                  idft_seq_sample.lane[l].x_im !== exp_im[u][symbol][n+l]) begin
                fail($sformatf(
                     "N=%0d symbol %0d x(%0d) = (%0d, %0d), model (%0d, %0d)",
                     ue_prbs[u],
                     symbol,
                     n + l,
                     idft_seq_sample.lane[l].x_re,
                     idft_seq_sample.lane[l].x_im,
                     exp_re[u][symbol][n+l],
                     exp_im[u][symbol][n+l]
                     ));
              end else begin
                checked++;
              end
            end
          end
        end
      end
    end
  end

  // Scalars go out in order from a queue of their own, so that a late one can outlive its job. A late one
  // waits until the done count reaches its entry in scal_after. The job tag of a slot flips with every job.
  smo_tp_scal_t scal_queue[$];
  bit scal_late[$];
  int scal_after[$];
  bit scal_tag[2];
  int late_dropped;
  // A reset empties the queue, and the item on offer is withdrawn as smo_sinr's reset would
  bit tb_in_reset;
  initial begin
    sinr_idft_scal_valid = 1'b0;
    sinr_idft_scal = '0;
    forever begin
      @(posedge clk);
      if (scal_queue.size() != 0 && !tb_in_reset) begin
        int wait_cycles;
        if (scal_late[0]) begin
          while (jobs_done < scal_after[0] && !tb_in_reset) @(posedge clk);
        end
        wait_cycles = $urandom_range(5);
        while (wait_cycles > 0 && !tb_in_reset) begin
          @(posedge clk);
          wait_cycles--;
        end
        if (!tb_in_reset && scal_queue.size() != 0) begin
          sinr_idft_scal <= scal_queue[0];
          sinr_idft_scal_valid <= 1'b1;
          do @(posedge clk); while (!idft_sinr_scal_ready && !tb_in_reset);
          sinr_idft_scal_valid <= 1'b0;
          if (!tb_in_reset) begin
            if (scal_late[0]) late_dropped++;
            void'(scal_queue.pop_front());
            void'(scal_late.pop_front());
            void'(scal_after.pop_front());
          end
        end
      end
      if (tb_in_reset) sinr_idft_scal_valid <= 1'b0;
    end
  end

  // Phase-1 words of one UE into memory and its expected samples from the model
  task automatic setup_ue(input int u, input int index, input int symbols, input int amplitude,
                          input longint area, input longint llr);
    smo_tp_size_t size;
    int qm_code;
    size = smo_tp_size_at(6'(index));
    ue_m1[u] = int'(size.m1);
    ue_m2[u] = int'(size.m2);
    ue_h[u] = int'(size.half_beats) * 64;
    ue_prbs[u] = int'(size.prbs);
    ue_m[u] = int'(size.m);
    ue_symbols[u] = symbols;
    qm_code = $urandom_range(4);
    ue_bpsk[u] = qm_code == 4;
    ue_mod[u] = ue_bpsk[u] ? SMO_MOD_QPSK : smo_mod_e'(qm_code);
    ue_qm[u] = ue_bpsk[u] ? 1 : (qm_code == 0 ? 2 : qm_code == 1 ? 4 : qm_code == 2 ? 6 : 8);
    ue_beta[u] = SMO_BETA_W'($urandom);
    ue_report[u] = 6'($urandom);
    ue_area[u] = area;
    ue_llr[u] = llr;
    for (int l = 0; l < symbols; l++) begin
      // Phase-1 words, with the places of the last group that phase 1 never writes left random
      for (int b = 0; b < ue_h[u] / 64; b++) begin
        bit [511:0] junk;
        for (int w = 0; w < 16; w++) junk[32*w+:32] = $urandom;
        mem[(area+l*ue_h[u])/64+b] = junk;
      end
      for (int k = 0; k < ue_m[u]; k++) begin
        int k1, k2, re, im;
        longint addr;
        k1 = k % ue_m1[u];
        k2 = k / ue_m1[u];
        re = $urandom_range(2 * amplitude) - amplitude;
        im = $urandom_range(2 * amplitude) - amplitude;
        if ($urandom_range(63) == 0) re = $urandom_range(1) ? 32767 : -32768;
        addr = area + l * ue_h[u] + 64 * (ue_m2[u] * (k1 / 16) + k2) + 4 * (k1 % 16);
        mem[addr/64][32*((addr%64)/4)+:32] = {16'(im), 16'(re)};
        idft_tb_word(k, re, im);
      end
    end
  endtask

  // The model's samples of every symbol of a UE, from the words now in memory
  task automatic expect_ue(input int u, input int x0, input int el);
    for (int l = 0; l < ue_symbols[u]; l++) begin
      for (int k = 0; k < ue_m[u]; k++) begin
        longint addr;
        bit [31:0] word;
        int k1, k2;
        k1   = k % ue_m1[u];
        k2   = k / ue_m1[u];
        addr = ue_area[u] + l * ue_h[u] + 64 * (ue_m2[u] * (k1 / 16) + k2) + 4 * (k1 % 16);
        word = mem[addr/64][32*((addr%64)/4)+:32];
        idft_tb_word(k, int'($signed(word[15:0])), int'($signed(word[31:16])));
      end
      if (idft_tb_run(ue_prbs[u], x0, el, u * 14 + l) == 0) fail("model has no plan");
      for (int n = 0; n < ue_m[u]; n++) begin
        exp_re[u][l][n] = idft_tb_x(u * 14 + l, n, 0);
        exp_im[u][l][n] = idft_tb_x(u * 14 + l, n, 1);
        seen[u][l][n]   = 1'b0;
      end
    end
  endtask

  // Reset of the block and its fabric in the middle of a job: the memory drops every open transfer, the
  // neighbours withdraw their items, and the unit must come out of it idle and run the next job as new
  bit reset_hit;
  int resets;
  int last_job_cycles;
  bit quiet;
  int sweeps;
  task automatic reset_unit();
    @(posedge clk);
    rst_n <= 1'b0;
    tb_in_reset = 1'b1;
    jobq_idft_cmd_valid <= 1'b0;
    seq_idft_go_valid <= 1'b0;
    p1_done <= 1'b0;
    repeat (3) @(posedge clk);
    reads.delete();
    writes.delete();
    scal_queue.delete();
    scal_late.delete();
    scal_after.delete();
    burst_open = 1'b0;
    bursts_open = 0;
    last_write_due = 0;
    last_read_due = 0;
    stall_until = 0;
    stall_armed = 1'b0;
    sample_stall_until = 0;
    run_open = 1'b0;
    read_failed = 1'b0;
    ack_count = 0;
    // Slots and job tags start again from reset, slot 0 first
    job_slot = 1'b1;
    scal_tag[0] = 1'b0;
    scal_tag[1] = 1'b0;
    rst_n <= 1'b1;
    @(posedge clk);
    tb_in_reset = 1'b0;
    resets++;
    repeat (3) begin
      @(posedge clk);
      if (idft_seq_busy !== 1'b0 || idft_tile_own !== 1'b0 || idft_seq_op_valid !== 1'b0 ||
          idft_seq_sample_valid !== 1'b0 || idft_seq_done_valid !== 1'b0 || idft_wr_beat_valid !== 1'b0 ||
          idft_rd_req_valid !== 1'b0)
        fail("unit not idle after a reset");
    end
  endtask

  // The items that start a job: the UEs' commands, their scalars, the go and the end of the phase-1 writes
  task automatic send_commands(input int count, input int index[UES], input int symbols);
    for (int u = 0; u < count; u++) begin
      repeat ($urandom_range(3)) @(posedge clk);
      jobq_idft_cmd <= '0;
      jobq_idft_cmd.slot <= job_slot;
      jobq_idft_cmd.last <= u == count - 1;
      jobq_idft_cmd.ue <= 5'(u);
      jobq_idft_cmd.report_idx <= ue_report[u];
      jobq_idft_cmd.size <= 6'(index[u]);
      jobq_idft_cmd.n_symbols <= SMO_SYM_W'(symbols);
      jobq_idft_cmd.mod <= ue_mod[u];
      jobq_idft_cmd.bpsk <= ue_bpsk[u];
      jobq_idft_cmd.area <= smo_addr_t'(ue_area[u]);
      jobq_idft_cmd.llr_base <= smo_addr_t'(ue_llr[u]);
      jobq_idft_cmd_valid <= 1'b1;
      do @(posedge clk); while (!idft_jobq_cmd_ready);
      jobq_idft_cmd_valid <= 1'b0;
    end
  endtask

  // A cancelled job sends no scalars unless late is set. With late set, the last UE's scalars of a failed or
  // cancelled job come only after its done, as smo_sinr may send them, and must be dropped.
  task automatic queue_scalars(input int count, input int x0[UES], input int el[UES],
                               input bit cancel, input bit late);
    if (!cancel || late) begin
      for (int u = 0; u < count; u++) begin
        smo_tp_scal_t scal;
        scal = '0;
        scal.slot = job_slot;
        scal.job_tag = scal_tag[job_slot];
        scal.ue = 5'(u);
        scal.x0 = 15'(x0[u]);
        scal.el = 6'(el[u]);
        scal.beta = ue_beta[u];
        scal_queue.push_back(scal);
        scal_late.push_back(late && u == count - 1);
        scal_after.push_back(jobs_done + 1);
      end
    end
  endtask

  task automatic send_go(input bit cancel);
    repeat ($urandom_range(5)) @(posedge clk);
    seq_idft_go <= '0;
    seq_idft_go.slot <= job_slot;
    seq_idft_go.cancel <= cancel;
    seq_idft_go_valid <= 1'b1;
    do @(posedge clk); while (!idft_seq_go_ready);
    seq_idft_go_valid <= 1'b0;
  endtask

  task automatic raise_p1_done();
    repeat ($urandom_range(60)) @(posedge clk);
    p1_done <= 1'b1;
  endtask

  // One job of one or two TP UEs; with cancel set phase 2 does nothing, and error_at names the read beat
  // that fails (-1 for none). With in_pass2 set the failing beat is a random one of UE 0's pass 2 instead.
  // Jobs take turns at the slots unless same_slot is set.
  task automatic run_job(input int count, input int index[UES], input int symbols,
                         input int amplitude, input bit cancel, input int error_at,
                         input bit late = 1'b0, input bit in_pass2 = 1'b0,
                         input bit same_slot = 1'b0, input int reset_at = -1);
    int x0[UES], el[UES], start;
    longint area;
    bit [1:0] sent;
    // Beats of an earlier job all come out before this one starts
    while (reads.size() != 0 || writes.size() != 0) @(posedge clk);
    if (!same_slot) job_slot = !job_slot;
    scal_tag[job_slot] = !scal_tag[job_slot];
    stall_armed = write_stall != 0;
    ack_count = 0;
    ue_count = count;
    mem.delete();
    samples = 0;
    area = AREA_BASE + 64 * longint'($urandom_range(200));
    for (int u = 0; u < count; u++) begin
      setup_ue(u, index[u], symbols, amplitude, area,
               LLR_BASE + 64'h10_0000 * u + longint'($urandom_range(4095)));
      x0[u] = $urandom_range(19897, 9949);
      el[u] = $urandom_range(13, 4);
      expect_ue(u, x0[u], el[u]);
      area = area + 2 * longint'(symbols) * ue_h[u];
    end
    write_count = 0;
    read_count = 0;
    last_requests = 0;
    error_beat = error_at;
    if (error_at >= 0) begin
      int total;
      total = 0;
      for (int u = 0; u < count; u++) total += symbols * (ue_h[u] / 64) * (ue_m2[u] > 1 ? 2 : 1);
      error_beat = error_at % total;
      // A lone pass 2 reads the phase-1 area once, and otherwise pass 1 reads it before
      if (in_pass2) begin
        int beats;
        beats = symbols * (ue_h[0] / 64);
        error_beat = (ue_m2[0] > 1 ? beats : 0) + $urandom_range(beats - 1);
      end
    end
    read_failed = 1'b0;
    sample_items = 0;
    ops_apply = 0;
    ops_whiten = 0;
    ops_wload = 0;
    ops_other = 0;
    held_idle = 0;
    first_op_at = -1;
    last_write_at = -1;
    first_sample_at = -1;
    first_pass2_read_at = -1;
    ops_before_pass2_read = 0;
    foreach (p1_ops[k]) begin
      p1_ops[k] = 0;
      p1_idle_after[k] = 0;
    end
    p1_last_kind = 4;
    start = cycle;
    job_start = cycle;
    done_seen = 1'b0;
    reset_hit = 1'b0;
    // A job with a reset runs its items beside a timer, and the rest keep the processes of the plain fork, whose
    // places seed their random delays
    if (reset_at < 0) begin
      fork
        send_commands(count, index, symbols);
        queue_scalars(count, x0, el, cancel, late);
        send_go(cancel);
        raise_p1_done();
      join
      while (!done_seen) @(posedge clk);
    end else begin
      fork
        begin
          fork
            send_commands(count, index, symbols);
            queue_scalars(count, x0, el, cancel, late);
            send_go(cancel);
            raise_p1_done();
          join
          while (!done_seen) @(posedge clk);
        end
        begin
          repeat (reset_at) @(posedge clk);
          reset_hit = 1'b1;
        end
      join_any
      disable fork;
      if (reset_hit) begin
        reset_unit();
        return;
      end
    end
    p1_done <= 1'b0;
    @(posedge clk);
    if (idft_seq_busy || idft_tile_own) fail("array or tile buffers still held after done");

    if (last_requests != 1) fail("no last read request");
    if (cancel || error_at >= 0) begin
      if (cancel && (read_count != 0 || samples != 0 || write_count != 0))
        fail("cancelled job read or wrote");
      if (error_at >= 0 && !read_failed) fail("the failing read never came");
    end else begin
      int expected;
      expected = 0;
      for (int u = 0; u < count; u++) begin
        if (ue_m2[u] > 1) expected += symbols * (ue_h[u] / 64);
      end
      if (write_count != expected)
        fail($sformatf("%0d intermediate writes, expected %0d", write_count, expected));
      for (int u = 0; u < count; u++) begin
        for (int l = 0; l < symbols; l++) begin
          for (int n = 0; n < ue_m[u]; n++) begin
            if (!seen[u][l][n]) begin
              fail($sformatf("N=%0d sample %0d of symbol %0d never handed over", ue_prbs[u], n, l));
              break;
            end
          end
        end
      end
    end
    last_job_cycles = cycle - start;
    if (quiet) return;
    // A lone pass 2 has no intermediate beats, so only its operations and idle cycles are given
    if ($test$plusargs("profile") && ue_m2[0] == 1)
      $display(
          "profile N=%0d: lone pass 2, first operation %0d, first sample %0d, done %0d cycles after the start; APPLY %0d, WHITEN %0d, WLOAD %0d, other %0d; array held idle %0d cycles",
          ue_prbs[0],
          first_op_at - start,
          first_sample_at - start,
          cycle - start,
          ops_apply,
          ops_whiten,
          ops_wload,
          ops_other,
          held_idle
      );
    if ($test$plusargs("profile") && ue_m2[0] > 1) begin
      $display(
          "profile N=%0d: first operation %0d, last intermediate beat %0d, first pass-2 beat %0d, first sample %0d, done %0d cycles after the start; APPLY %0d, WHITEN %0d, WLOAD %0d, other %0d, %0d before the first pass-2 beat; array held idle %0d cycles",
          ue_prbs[0], first_op_at - start, last_write_at - start, first_pass2_read_at - start,
          first_sample_at - start, cycle - start, ops_apply, ops_whiten, ops_wload, ops_other,
          ops_before_pass2_read, held_idle);
      $display(
          "profile N=%0d pass 1: APPLY on registers 0 to 3 %0d %0d %0d %0d, WHITEN %0d; idle after them %0d %0d %0d %0d and %0d",
          ue_prbs[0], p1_ops[0], p1_ops[1], p1_ops[2], p1_ops[3], p1_ops[4], p1_idle_after[0],
          p1_idle_after[1], p1_idle_after[2], p1_idle_after[3], p1_idle_after[4]);
    end
    for (int u = 0; u < count; u++) begin
      $display("N=%0d M=%0d %0dx%0d: %0d symbols, %0d cycles a symbol%s%s", ue_prbs[u], ue_m[u],
               ue_m1[u], ue_m2[u], symbols, (cycle - start) / (symbols * count),
               count > 1 ? " (two UEs)" : "",
               cancel ? " (cancelled)" : error_at >= 0 ? " (read error)" : "");
    end
  endtask

  string sizes;
  string job;
  int symbols = 2;
  int amplitude = 12000;
  int stride = 50;
  int ues = 2;

  // The reads a job of these UEs issues when nothing fails, intermediate writes and sample items of UE 0
  function automatic int job_reads(input int count, input int index[UES]);
    int total;
    total = 0;
    for (int u = 0; u < count; u++) begin
      smo_tp_size_t size;
      size = smo_tp_size_at(6'(index[u]));
      total += symbols * int'(size.half_beats) * (size.m2 > 1 ? 2 : 1);
    end
    return total;
  endfunction

  // Sweeps: one job for each place of the event, every stride-th read beat, intermediate beat, sample item or
  // cycle, each followed by an ordinary job that must not notice it
  task automatic sweep(input string kind, input int index[UES]);
    int places;
    int reference[UES];
    reference[0] = index[0];
    reference[1] = index[0];
    quiet = 1'b1;
    run_job(ues, index, symbols, amplitude, 1'b0, -1);
    case (kind)
      "error":  places = job_reads(ues, index);
      "write":  places = write_count;
      "sample": places = sample_items;
      default:  places = last_job_cycles;
    endcase
    for (int at = stride / 2; at < places; at += stride) begin
      case (kind)
        "error": run_job(ues, index, symbols, amplitude, 1'b0, at);
        "write": begin
          stall_at_write = at;
          run_job(ues, index, symbols, amplitude, 1'b0, -1);
          stall_at_write = -1;
        end
        "sample": begin
          stall_at_sample = at;
          run_job(ues, index, symbols, amplitude, 1'b0, -1);
          stall_at_sample = -1;
        end
        default: run_job(ues, index, symbols, amplitude, 1'b0, -1, 1'b0, 1'b0, 1'b0, at);
      endcase
      sweeps++;
      if (kind != "write" && kind != "sample") run_job(1, reference, 1, amplitude, 1'b0, -1);
    end
    quiet = 1'b0;
    $display("N=%0d and N=%0d: %0d places of a %s event over %0d, %0d errors so far",
             smo_tp_size_at(6'(index[0])).prbs, smo_tp_size_at(6'(index[1])).prbs,
             (places + stride - 1 - stride / 2) / stride, kind, places, errors);
  endtask

  initial begin
    int list  [  $];
    int value;
    int pair  [UES];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("symbols=%d", symbols));
    void'($value$plusargs("amplitude=%d", amplitude));
    void'($value$plusargs("latency=%d", latency_max));
    latency_fixed = $test$plusargs("fixed_latency");
    void'($value$plusargs("ready=%d", ready_percent));
    if (!$value$plusargs("read_ready=%d", read_ready_percent)) read_ready_percent = ready_percent;
    if (!$value$plusargs("write_ready=%d", write_ready_percent))
      write_ready_percent = ready_percent;
    if (!$value$plusargs("sample_ready=%d", sample_ready_percent))
      sample_ready_percent = ready_percent;
    if (!$value$plusargs("write_latency=%d", write_latency)) write_latency = latency_max;
    void'($value$plusargs("sample_hold=%d", sample_hold));
    void'($value$plusargs("write_hold=%d", write_hold));
    void'($value$plusargs("write_stall=%d", write_stall));
    void'($value$plusargs("stride=%d", stride));
    void'($value$plusargs("ues=%d", ues));
    void'($value$plusargs("stall_length=%d", stall_length));
    if (!$value$plusargs("job=%s", job)) job = "single";
    if (!$value$plusargs("sizes=%s", sizes)) sizes = "all";
    if (sizes == "all") begin
      for (int i = 0; i < 53; i++) list.push_back(i);
    end else begin
      value = 0;
      for (int c = 0; c <= sizes.len(); c++) begin
        if (c == sizes.len() || sizes[c] == ",") begin
          logic [6:0] found;
          found = smo_tp_size_find(16'(value));
          if (!found[6]) fail($sformatf("%0d PRBs is not a size", value));
          list.push_back(int'(found[5:0]));
          value = 0;
        end else begin
          value = value * 10 + (sizes[c] - "0");
        end
      end
    end
    jobq_idft_cmd_valid = 1'b0;
    jobq_idft_cmd = '0;
    seq_idft_go = '0;
    seq_idft_go_valid = 1'b0;
    p1_done = 1'b0;
    ack_count = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    foreach (list[i]) begin
      pair[0] = list[i];
      pair[1] = list[(i+1)%list.size()];
      case (job)
        "single": run_job(1, pair, symbols, amplitude, 1'b0, -1);
        "pair": run_job(2, pair, symbols, amplitude, 1'b0, -1);
        "cancel": run_job(2, pair, symbols, amplitude, 1'b1, -1);
        "error": run_job(2, pair, symbols, amplitude, 1'b0, $urandom_range(1 << 20));
        "error_pass2": run_job(2, pair, symbols, amplitude, 1'b0, 0, 1'b0, 1'b1);
        "late": run_job(2, pair, symbols, amplitude, 1'b0, 0, 1'b1);
        // A cancelled or failed job whose late scalar waits while the next job of its slot starts, with the
        // same UEs, and no job of the other slot between them
        "late_same_slot": begin
          run_job(2, pair, symbols, amplitude, i % 2 == 0, i % 2 == 0 ? -1 : 0, 1'b1);
          run_job(2, pair, symbols, amplitude, 1'b0, -1, 1'b0, 1'b0, 1'b1);
        end
        // Every ordered pair of the listed sizes as the two UEs of a job
        "cross": begin
          foreach (list[j]) begin
            pair[1] = list[j];
            run_job(2, pair, symbols, amplitude, 1'b0, -1);
          end
        end
        // The same UE with half the symbols and then all of them: the difference is the steady-state cost of a
        // symbol, and the rest is the start and end of the UE
        "steady": begin
          int half_cycles;
          run_job(1, pair, symbols / 2, amplitude, 1'b0, -1);
          half_cycles = last_job_cycles;
          run_job(1, pair, symbols, amplitude, 1'b0, -1);
          $display(
              "N=%0d: %0d cycles a symbol in steady state, %0d cycles to start and end a UE",
              ue_prbs[0], (last_job_cycles - half_cycles) / (symbols - symbols / 2),
              last_job_cycles - symbols * ((last_job_cycles - half_cycles) / (symbols - symbols / 2)));
        end
        "error_sweep": sweep("error", pair);
        "reset_sweep": sweep("reset", pair);
        "write_stall_sweep": sweep("write", pair);
        "sample_stall_sweep": sweep("sample", pair);
        default: fail({"unknown job ", job});
      endcase
      // Every kind of job is followed by an ordinary one, which must not notice it
      if (job != "single" && job != "pair" && job != "cross" && job != "steady" && job != "write_stall_sweep" &&
          job != "sample_stall_sweep")
        run_job(1, pair, 1, amplitude, 1'b0, -1);
    end
    if (checked == 0) fail("no sample checked");
    if (total_writes != 0 && bursts >= total_writes) fail("no write burst longer than one beat");
    $display("%0d intermediate beats in %0d bursts, %0d samples in %0d runs", total_writes, bursts,
             checked, runs);
    if (run_open) fail("a run never closed");
    if ((job == "late" || job == "late_same_slot") && late_dropped == 0)
      fail("no late scalar was sent");
    if (scal_queue.size() != 0) fail("scalars left that were never taken");
    if (smo_chk_pkg::failures != 0)
      fail($sformatf("%0d checker assertions failed", smo_chk_pkg::failures));
    if (job.len() > 6 && job.substr(job.len() - 6, job.len() - 1) == "_sweep") begin
      if (sweeps == 0) fail("the sweep placed no event");
      $display("%0d events placed, %0d resets", sweeps, resets);
    end
    $display("%0d samples checked bit-exact, %0d errors", checked, errors);
    $display("simulated %0d cycles", cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
