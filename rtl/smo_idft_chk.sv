// Assertions for smo_idft, attached by the bind statement at the end
module smo_idft_chk
  import smo_pkg::*;
  import smo_cmac_pkg::*;
  import smo_idft_plans_pkg::*;
  import smo_idft_pkg::*;
(
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic                                                       idft_seq_op_valid,
    input logic                                                       seq_idft_op_ready,
    input logic                                                       idft_seq_busy,
    input logic                                                       idft_rd_req_valid,
    input logic                                                       rd_idft_req_ready,
    input smo_scr_rd_req_t                                            idft_rd_req,
    input logic                                                       idft_wr_beat_valid,
    input logic                                                       wr_idft_beat_ready,
    input smo_grid_beat_t                                             idft_wr_beat,
    input logic                                                       idft_seq_sample_valid,
    input logic                                                       seq_idft_sample_ready,
    input smo_dm_in_t                                                 idft_seq_sample,
    input logic                                                       jobq_idft_cmd_valid,
    input logic                                                       idft_jobq_cmd_ready,
    input smo_tp_cmd_t                                                jobq_idft_cmd,
    input logic                                                       sinr_idft_scal_valid,
    input logic                                                       idft_sinr_scal_ready,
    input smo_tp_scal_t                                               sinr_idft_scal,
    input logic                                                       seq_idft_go_valid,
    input logic                                                       idft_seq_go_ready,
    input smo_tp_go_t                                                 seq_idft_go,
    input logic                                                       idft_seq_done_valid,
    input logic                                                       seq_idft_done_ready,
    input smo_slot_t                                                  idft_seq_done,
    input logic                [     SMO_SLOTS-1:0]                   wr_idft_p1_done,
    input logic                [     SMO_SLOTS-1:0][SMO_TP_ACK_W-1:0] wr_idft_ack_beats,
    input logic                                                       idft_tile_own,
    input logic                                                       idft_tile_rd_en,
    input logic                                                       idft_tile_wr_en,
    input logic                [               7:0]                   idft_tile_rd_addr,
    input logic                [               7:0]                   idft_tile_wr_addr,
    input smo_slot_t                                                  slot_q,
    input logic                [  SMO_TP_ACK_W-1:0]                   fence_mark_q,
    input smo_idft_size_plan_t                                        plan_q,
    input smo_addr_t                                                  mid_base_q,
    input logic                                                       failed_q,
    input logic                                                       cancel_q,
    input logic                                                       drain_on_q,
    input logic                                                       drain_rd_on_q,
    input logic                [               3:0]                   coll_bank_q,
    input logic                [               3:0]                   emit_bank_q,
    input logic                                                       leaf_issue,
    input logic                                                       leaf_big,
    input logic                [               1:0]                   quarter_q,
    input logic                                                       eng_write,
    input logic                                                       ue_store,
    input logic                                                       go_held_q,
    input logic                                                       busy_q,
    input logic                                                       tw_res_valid,
    input logic                [SMO_IDFT_TAG_W-1:0]                   tw_res_tag,
    input smo_idft_run_e                                              kind_q               [4],
    input logic                [               2:0]                   step_q               [4],
    input logic                                                       pass2_q,
    input logic                                                       sum_in,
    input logic                                                       white_in,
    input smo_idft_tag_t                                              sum_tag,
    input smo_idft_tag_t                                              white_tag,
    input logic                [SMO_IDFT_POS_W-1:0]                   sum_pos              [8],
    input logic                [SMO_IDFT_POS_W-1:0]                   white_pos            [8]
);

  localparam int unsigned TILE_WORDS = 160;

  logic rd_req_take;
  logic intermediate_read;
  assign rd_req_take = idft_rd_req_valid && rd_idft_req_ready;
  assign intermediate_read = idft_rd_req_valid && !idft_rd_req.empty && plan_q.pass1_used &&
      idft_rd_req.addr >= mid_base_q;

  // Array operations only while phase 2 holds the array, which takes each one
  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n) idft_seq_op_valid |-> idft_seq_busy && seq_idft_op_ready)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: array operation while phase 2 does not hold the array");
  end

  // Ordering rule: phase-1 words after their write responses, and the pass-2 reads of a symbol after the
  // responses of its intermediate beats
  a_p1_fenced :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_rd_req_valid && !idft_rd_req.empty |-> wr_idft_p1_done[idft_rd_req.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: scratch read before the phase-1 writes have their responses");
  end

  a_intermediate_fenced :
  assert property (@(posedge clk) disable iff (!rst_n) intermediate_read |-> $signed(
      wr_idft_ack_beats[slot_q] - fence_mark_q
  ) >= 0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: intermediate read before the pass-1 writes have their responses");
  end

  // The same rule from the ports alone. We keep the job's own record of the beats it wrote, each with the
  // count of beats sent up to its last write, which the acknowledgements of its slot must reach before it is
  // read. The record is cleared at go, as the write DMA clears its count before a job can start in the slot.
  int unsigned wr_sent;
  longint unsigned wr_next;
  int unsigned wr_index[longint unsigned];
  logic read_unacked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_sent = 0;
      wr_next = 0;
      wr_index.delete();
    end else if (seq_idft_go_valid && idft_seq_go_ready) begin
      wr_sent = 0;
      wr_index.delete();
    end else if (idft_wr_beat_valid && wr_idft_beat_ready) begin
      longint unsigned beat;
      beat = idft_wr_beat.first ? 64'(idft_wr_beat.addr[SMO_AXI_ADDR_W-1:6]) : wr_next;
      wr_sent = wr_sent + 1;
      wr_index[beat] = wr_sent;
      wr_next = beat + 1;
    end
  end

  always_comb begin
    longint unsigned beat;
    read_unacked = 1'b0;
    beat = 64'(idft_rd_req.addr[SMO_AXI_ADDR_W-1:6]);
    if (idft_rd_req_valid && !idft_rd_req.empty) begin
      for (int b = 0; b <= int'(idft_rd_req.beats_m1); b++) begin
        if (wr_index.exists(
                beat
            ) && wr_index[beat] > int'(wr_idft_ack_beats[idft_rd_req.slot])) begin
          read_unacked = 1'b1;
        end
        beat = beat + 1;
      end
    end
  end

  a_read_after_write_ack :
  assert property (@(posedge clk) disable iff (!rst_n) !read_unacked)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: scratch read of a beat whose intermediate write has no response yet");
  end

  // No read after a failed one but the closing request and one that was already offered
  a_no_read_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_take && failed_q && !(($past(
      idft_rd_req_valid
  ) && !$past(
      rd_idft_req_ready
  ))) |-> idft_rd_req.last)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: scratch read after a failed read");
  end

  // Once phase 2 holds the array, busy stays up until done. smo_seq takes the array back when busy falls, which
  // would strand the operations still to issue.
  a_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_seq_busy && seq_idft_op_ready && !(idft_seq_done_valid && seq_idft_done_ready) |=> idft_seq_busy)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: busy fell before done while phase 2 held the array");
  end

  // The busy register is the flag that the job's state gives
  a_busy_flag :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q == (go_held_q && (!cancel_q || failed_q)))
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: busy differs from the job's flags");
  end

  // Tile port only while owned, inside the 160 words
  a_tile_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (idft_tile_rd_en || idft_tile_wr_en) |-> idft_tile_own)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: tile buffer access without ownership");
  end

  a_tile_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!idft_tile_rd_en || 32'(idft_tile_rd_addr) < TILE_WORDS) && (!idft_tile_wr_en || 32'(idft_tile_wr_addr) < TILE_WORDS))
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: tile word address beyond the buffers");
  end

  // A twiddle result of the UE goes to the tile buffers only while no swap stores
  a_ue_store_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(eng_write && ue_store))
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: UE twiddle result and swap store in the same cycle");
  end

  // A word is never read in the cycle it is written, because the read would give its old value
  a_tile_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_tile_rd_en && idft_tile_wr_en |-> idft_tile_rd_addr != idft_tile_wr_addr)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: tile word read in the cycle it is written");
  end

  // A twiddle result is applied only once its vector's leaf has ended, because a walk may start before the
  // leaf's last result is in
  smo_idft_tag_t tw_tag_in;
  assign tw_tag_in = smo_idft_tag_t'(tw_res_tag);

  // A walk may start the cycle after its leaf's last operation only because the twiddle generator's latency is
  // at least the array's
  initial begin
    a_twiddle_latency :
    assert (smo_idft_tw_pkg::SMO_IDFT_TW_LAT >= SMO_CMAC_SUM_LAT)
    else begin
      smo_chk_pkg::failed();
      $error("smo_idft: twiddle latency below the array's");
    end
  end

  a_twiddle_after_leaf :
  assert property (@(posedge clk) disable iff (!rst_n) tw_res_valid |-> kind_q[tw_tag_in.ctx] != SMO_IDFT_RUN_LEAF)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: twiddle result for a vector whose leaf has not ended");
  end

  // The four operations of a leaf above 8 points go out back to back, because each reads its inputs from
  // positions that the first results overwrite eight cycles later
  a_big_leaf_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_issue && leaf_big && quarter_q != 2'd3 |=> leaf_issue)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: operations of a leaf above 8 points not back to back");
  end

  // Scalars and commands of one job. We keep our own job tag of each slot, flipped at every go, and the slot
  // of the job between its go and its done.
  logic [SMO_SLOTS-1:0] go_tag_q;
  logic job_on_q;
  logic cmd_take;
  logic scal_take;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_tag_q <= '0;
      job_on_q <= 1'b0;
    end else begin
      if (seq_idft_go_valid && idft_seq_go_ready) begin
        go_tag_q[seq_idft_go.slot] <= !go_tag_q[seq_idft_go.slot];
        job_on_q <= 1'b1;
      end else if (idft_seq_done_valid && seq_idft_done_ready) begin
        job_on_q <= 1'b0;
      end
    end
  end
  assign cmd_take  = jobq_idft_cmd_valid && idft_jobq_cmd_ready;
  assign scal_take = sinr_idft_scal_valid && idft_sinr_scal_ready;

  a_cmd_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take |-> job_on_q && jobq_idft_cmd.slot == slot_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: TP command taken outside its job");
  end

  // A command of a running job is taken together with the scalar of the same job and UE
  a_scal_own_job :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take && !cancel_q |-> scal_take &&
      sinr_idft_scal.slot == slot_q && sinr_idft_scal.job_tag == go_tag_q[slot_q] &&
      sinr_idft_scal.ue == jobq_idft_cmd.ue)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: TP command taken with a scalar of another job or UE");
  end

  // A scalar taken alone belongs to a job that has gone by here: a late one of the last job of its slot, or
  // one of the running job once it is cancelled
  a_scal_drop_gone :
  assert property (@(posedge clk) disable iff (!rst_n) scal_take && !(cmd_take && !cancel_q) |->
      sinr_idft_scal.job_tag == go_tag_q[sinr_idft_scal.slot] &&
      (cancel_q || !job_on_q || sinr_idft_scal.slot != slot_q))
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: scalar dropped that a job still needs");
  end

  // The drain of a panel starts only once the drain before it has sent its last beat
  a_drain_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(drain_rd_on_q) |-> !$past(drain_on_q))
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: drain started while a beat of the last one waits");
  end

  // Every result is written to the position that its list entry has in its context's step. The unit takes the
  // positions from the line kept since the operation's gather, and this looks them up again from the tag.
  function automatic logic [SMO_IDFT_POS_W-1:0] entry_position(
      input logic [1:0] ctx, input logic [SMO_IDFT_LIST_W-1:0] index);
    if (kind_q[ctx] == SMO_IDFT_RUN_UE0) begin
      return index[SMO_IDFT_POS_W-1:0];
    end
    return smo_idft_position(
        pass2_q ? plan_q.pass2.plan : plan_q.pass1.plan, step_q[ctx], index[SMO_IDFT_POS_W-1:0]
    );
  endfunction

  logic [7:0] result_misplaced;
  always_comb begin
    for (int r = 0; r < 8; r++) begin
      result_misplaced[r] = (sum_in && sum_tag.mask[r] && sum_pos[r] !=
                             entry_position(sum_tag.ctx, sum_tag.base + SMO_IDFT_LIST_W'(r))) ||
          (white_in && white_tag.mask[r] &&
           white_pos[r] != entry_position(white_tag.ctx, white_tag.base + SMO_IDFT_LIST_W'(r)));
    end
  end

  a_result_position :
  assert property (@(posedge clk) disable iff (!rst_n) result_misplaced == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: result written to another position than its list entry's");
  end

  // A group of samples starts at a bank that is a multiple of four, so that the two lanes of a sample item
  // read the two banks of one pair
  a_sample_bank_pair :
  assert property (@(posedge clk) disable iff (!rst_n) coll_bank_q[1:0] == '0 && emit_bank_q[1:0] == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: sample group starts at a bank that is not a multiple of four");
  end

  // Handshakes hold
  a_rd_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_rd_req_valid && !rd_idft_req_ready |=> idft_rd_req_valid && $stable(
      idft_rd_req
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: read request dropped or changed before it was taken");
  end

  a_wr_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_wr_beat_valid && !wr_idft_beat_ready |=> idft_wr_beat_valid && $stable(
      idft_wr_beat
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: write beat dropped or changed before it was taken");
  end

  a_sample_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_seq_sample_valid && !seq_idft_sample_ready |=> idft_seq_sample_valid && $stable(
      idft_seq_sample
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: sample dropped or changed before it was taken");
  end

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_seq_done_valid && !seq_idft_done_ready |=> idft_seq_done_valid && $stable(
      idft_seq_done
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft: done dropped or changed before it was taken");
  end

endmodule

bind smo_idft smo_idft_chk u_chk (.*);
