// Assertions of smo_seq, bound into every instance
module smo_seq_chk
  import smo_pkg::*;
  import smo_cmac_pkg::*;
  import smo_seq_pkg::*;
#(
    parameter int unsigned SSOR_PRBS = 2,
    parameter bit PRECODER = 1'b0
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              seq_ldl_gram_valid,
    input logic                                              seq_ldl_gram_ready,
    input smo_gram_t                                         seq_ldl_gram,
    input logic                                              seq_demap_valid,
    input logic                                              seq_demap_ready,
    input smo_dm_in_t                                        seq_demap,
    input logic                                              seq_wr_cmd_valid,
    input logic                                              seq_wr_cmd_ready,
    input smo_prb_cmd_t                                      seq_wr_cmd,
    input logic                                              ldl_seq_minv_valid,
    input logic                                              ldl_seq_minv_ready,
    input smo_minv_row_t                                     ldl_seq_minv,
    input logic                                              seq_ssor_gram_valid,
    input logic                                              seq_ssor_gram_ready,
    input smo_gram_t                                         seq_ssor_gram,
    input logic                                              ssor_seq_minv_valid,
    input logic                                              ssor_seq_minv_ready,
    input smo_minv_row_t                                     ssor_seq_minv,
    input logic                                              ssor_seq_op_valid,
    input logic                                              seq_ssor_op_ready,
    input smo_ssor_op_t                                      ssor_seq_op,
    input logic                                              seq_jobq_array_busy,
    input logic                                              tile_seq_iq_valid,
    input logic                                              tile_seq_iq_ready,
    input smo_iq_word_t                                      tile_seq_iq,
    input smo_cmac_op_t                                      seq_cmac_op,
    input smo_cmac_op_t                                      idft_seq_op,
    input logic                                              idft_grant,
    input logic                                              issue_idle,
    input logic                                              idft_seq_busy,
    input logic                                              eng_idle,
    input logic                                              seq_idft_go_valid,
    input logic                                              idft_seq_go_ready,
    input smo_tp_go_t                                        seq_idft_go,
    input logic                                              idft_seq_sample_valid,
    input logic                                              seq_idft_sample_ready,
    input logic                                              idft_seq_done_valid,
    input logic                                              seq_idft_done_ready,
    input smo_slot_t                                         idft_seq_done,
    input smo_cmac_res_t                                     cmac_seq_res,
    input logic                                              iq_apply,
    input logic                                              apply_active_q,
    input logic            [                  SMO_PRB_W-1:0] apply_prb_q,
    input smo_slot_t                                         apply_slot_q,
    input logic            [$clog2(SMO_SEQ_OUT_DEPTH+1)-1:0] free_items,
    input logic                                              out_res_valid,
    input logic                                              seq_prec_norm_valid,
    input logic                                              seq_prec_norm_ready,
    input smo_prec_norm_t                                    seq_prec_norm,
    input logic                                              prec_seq_scale_valid,
    input logic                                              prec_seq_scale_ready,
    input smo_prec_scale_t                                   prec_seq_scale,
    input logic                                              seq_prec_out_valid,
    input smo_prec_out_t                                     seq_prec_out,
    input logic                                              prec_seq_credit,
    input logic                                              prec_seq_eoj_done,
    input logic            [ $clog2(SMO_PREC_CREDITS+1)-1:0] credits_q,
    input logic                                              credit_spend,
    input logic                                              ldl_seq_whiten_valid,
    input logic                                              ldl_seq_whiten_ready,
    input smo_whiten_t                                       ldl_seq_whiten
);

  localparam int unsigned OPEN_W = 16;

  // Operations of phase 2 belong to smo_idft, so the rules below see only our own
  smo_cmac_op_t own_op;
  assign own_op = idft_grant ? '0 : seq_cmac_op;

  logic                                  weights_ready_q;
  logic         [              2:0]      scale_age_q;
  logic                                  scale_seen_q;
  logic         [    SMO_SLOTS-1:0][1:0] grams_q;
  logic         [    SMO_SLOTS-1:0]      gram_start;
  logic         [    SMO_SLOTS-1:0]      gram_end;
  logic         [    SMO_SLOTS-1:0]      gram_open;
  logic         [    SMO_SLOTS-1:0]      white_held_q;
  logic                                  ldl_busy_q;
  logic         [              1:0]      ssor_prbs_q;
  logic                                  ldl_end;
  logic                                  ssor_end;
  logic                                  ldl_start;
  logic                                  ssor_start;
  logic                                  ssor_take;
  logic                                  ssor_acc_take;
  logic                                  ssor_shift_take;
  logic                                  ssor_pass_q;
  logic                                  cmac_accumulates;
  logic                                  eng_acc_op;
  logic                                  eng_shift;
  logic                                  eng_gram_ops_q;
  logic                                  eng_gram_wait_q;
  logic                                  eng_gram_readout_q;
  logic                                  eng_gram_touched_q;
  logic                                  eng_weight_pass_q;
  logic         [              3:0]      eng_shifts_q;
  logic                                  acc_intrusion;
  logic                                  prec_weights_q;
  logic         [SMO_CMAC_REGS-1:0]      tscaled_q;
  logic         [SMO_CMAC_REGS-1:0][2:0] tscale_age_q;
  logic                                  prec_apply_ok;
  smo_seq_tag_t                          op_tag;
  logic                                  prec_item_op;
  logic         [       OPEN_W-1:0]      prec_open_q;
  logic                                  norm_open_q;
  smo_slot_t                             norm_slot_q;
  logic         [    SMO_PRB_W-1:0]      norm_prb_q;
  logic         [SMO_CMAC_REGS-1:0][2:0] load_age_q;
  logic         [    SMO_SLOTS-1:0][3:0] prec_eoj_out_q;
  logic         [       OPEN_W-1:0]      eoj_done_q;
  logic         [       OPEN_W-1:0]      eoj_pass_q;
  logic                                  demap_prec_eoj;

  // Handshakes: valid held and payload stable until taken
  a_gram_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ldl_gram_valid && !seq_ldl_gram_ready |=> seq_ldl_gram_valid && $stable(
      seq_ldl_gram
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: Gram entry dropped or changed before it was taken");
  end

  a_ssor_gram_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ssor_gram_valid && !seq_ssor_gram_ready |=> seq_ssor_gram_valid && $stable(
      seq_ssor_gram
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: SSOR Gram entry dropped or changed before it was taken");
  end

  a_demap_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_demap_valid && !seq_demap_ready |=> seq_demap_valid && $stable(
      seq_demap
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: demap item dropped or changed before it was taken");
  end

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_wr_cmd_valid && !seq_wr_cmd_ready |=> seq_wr_cmd_valid && $stable(
      seq_wr_cmd
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: write command dropped or changed before it was taken");
  end

  // Weights-valid scoreboard kept from the operations alone: the last column
  // scaling must have landed, and no weight load may have started since.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weights_ready_q <= 1'b0;
      scale_seen_q <= 1'b0;
      scale_age_q <= '0;
    end else if (own_op.valid &&
                 (own_op.mode == SMO_CMAC_WLOAD || own_op.mode == SMO_CMAC_TLOAD)) begin
      weights_ready_q <= 1'b0;
      scale_seen_q <= 1'b0;
    end else if (own_op.valid && own_op.mode == SMO_CMAC_WSCALE &&
                 own_op.reg_sel == 2'(SMO_CMAC_REGS - 1)) begin
      scale_seen_q <= 1'b1;
      scale_age_q  <= '0;
    end else if (scale_seen_q && !weights_ready_q) begin
      scale_age_q <= scale_age_q + 1'b1;
      weights_ready_q <= scale_age_q + 1'b1 >= 3'(SMO_CMAC_WSCALE_WR_LAT - 1);
    end
  end

  // Transposed weights are read word by word, so each register needs only its
  // own TSCALE to have landed, once all four were scaled after the last TLOAD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prec_weights_q <= 1'b0;
      tscaled_q <= '0;
    end else if (own_op.valid && own_op.mode == SMO_CMAC_TLOAD) begin
      prec_weights_q <= 1'b1;
      tscaled_q <= '0;
    end else if (own_op.valid && own_op.mode == SMO_CMAC_WLOAD) begin
      prec_weights_q <= 1'b0;
    end else if (own_op.valid && own_op.mode == SMO_CMAC_TSCALE) begin
      tscaled_q[own_op.reg_sel] <= 1'b1;
    end
  end

  for (genvar k = 0; k < SMO_CMAC_REGS; k++) begin : g_tscale_age
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tscale_age_q[k] <= '0;
      end else if (own_op.valid && own_op.mode == SMO_CMAC_TSCALE && own_op.reg_sel == k) begin
        tscale_age_q[k] <= '0;
      end else if (tscale_age_q[k] != '1) begin
        tscale_age_q[k] <= tscale_age_q[k] + 1'b1;
      end
    end
  end

  assign prec_apply_ok = tscaled_q == '1 &&
      32'(tscale_age_q[own_op.reg_sel]) + 1 >= SMO_CMAC_TSCALE_WR_LAT;

  // No IQ word enters the array before its PRB's weights are complete
  a_weights_before_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_op.valid && own_op.mode == SMO_CMAC_APPLY |->
      (prec_weights_q ? prec_apply_ok : weights_ready_q))
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: IQ word issued before the weights of its PRB were complete");
  end

  a_apply_matches_weights :
  assert property (@(posedge clk) disable iff (!rst_n)
      iq_apply |-> apply_active_q && tile_seq_iq.prb == apply_prb_q && tile_seq_iq.slot == apply_slot_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: IQ word applied with the weights of another PRB");
  end

  a_iq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_seq_iq_valid && !tile_seq_iq_ready |=> tile_seq_iq_valid && $stable(
      tile_seq_iq
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: input IQ stream broke the handshake rule");
  end

  // The output stage holds each sum result for four cycles. Port sums of a
  // precoding PRB bypass it and may come every cycle.
  a_sum_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) out_res_valid |=> !out_res_valid [* 3])
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: two array results closer than four cycles");
  end

  // Output space is never reserved beyond the FIFO
  a_space :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_items) <= SMO_SEQ_OUT_DEPTH)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: output FIFO space overbooked");
  end

  // Grams of a slot open from the first entry taken to the last M row taken,
  // in smo_ldl or in smo_ssor. A slot can have two in smo_ssor.
  assign ldl_start = seq_ldl_gram_valid && seq_ldl_gram_ready && seq_ldl_gram.row == '0 &&
      seq_ldl_gram.col == '0;
  assign ssor_start = seq_ssor_gram_valid && seq_ssor_gram_ready && seq_ssor_gram.row == '0 &&
      seq_ssor_gram.col == '0;
  assign ldl_end = ldl_seq_minv_valid && ldl_seq_minv_ready && ldl_seq_minv.last;
  assign ssor_end = ssor_seq_minv_valid && ssor_seq_minv_ready && ssor_seq_minv.last;

  for (genvar s = 0; s < SMO_SLOTS; s++) begin : g_slot
    logic [1:0] grams_next;
    assign gram_start[s] = (ldl_start && seq_ldl_gram.slot == s) ||
        (ssor_start && seq_ssor_gram.slot == s);
    assign gram_end[s] = (ldl_end && ldl_seq_minv.slot == s) ||
        (ssor_end && ssor_seq_minv.slot == s);
    assign grams_next = grams_q[s] + 2'(gram_start[s]) - 2'(gram_end[s]);
    assign gram_open[s] = grams_next != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        grams_q[s] <= '0;
      end else begin
        grams_q[s] <= grams_next;
      end
    end
  end

  // smo_ldl and smo_ssor send a PRB's statistics before its last M row, so an end-of-job
  // item that waits for that row follows every statistic of its job
  a_eoj_after_last_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_seq_iq_valid && tile_seq_iq_ready && tile_seq_iq.eoj |-> !gram_open[tile_seq_iq.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: end-of-job item taken while a Gram of its slot waits for M");
  end

  // Whitening items and end-of-job items of a slot alternate, an item first.
  // smo_ldl sends one item for each job that reaches the datapath, so the
  // factors a slot holds are always those of the job holding the slot.
  logic white_take;
  logic eoj_take;

  assign white_take = ldl_seq_whiten_valid && ldl_seq_whiten_ready;
  assign eoj_take   = tile_seq_iq_valid && tile_seq_iq_ready && tile_seq_iq.eoj;

  for (genvar s = 0; s < SMO_SLOTS; s++) begin : g_white
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        white_held_q[s] <= 1'b0;
      end else if (white_take && ldl_seq_whiten.slot == s) begin
        white_held_q[s] <= 1'b1;
      end else if (eoj_take && tile_seq_iq.slot == s) begin
        white_held_q[s] <= 1'b0;
      end
    end
  end

  a_whiten_before_eoj :
  assert property (@(posedge clk) disable iff (!rst_n) eoj_take |-> white_held_q[tile_seq_iq.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: end-of-job item taken before its job's whitening factors");
  end

  a_whiten_once :
  assert property (@(posedge clk) disable iff (!rst_n) white_take |-> !white_held_q[ldl_seq_whiten.slot])
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: second whitening item for a slot before its job ended");
  end

  a_gram_with_factors :
  assert property (@(posedge clk) disable iff (!rst_n)
      gram_start != '0 |-> (gram_start & ~white_held_q) == '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: Gram sent for a slot that holds no whitening factors of its job");
  end

  // Every demap item's lanes at or above the layer count are invalid and eoj items carry no lane
  a_eoj_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_demap_valid && seq_demap.eoj |-> !seq_demap.lane[0].valid && !seq_demap.lane[1].valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: end-of-job item with a valid lane");
  end

  // Mode change: one of smo_ldl and smo_ssor has PRBs in flight at a time.
  // smo_ldl holds one PRB, smo_ssor up to SSOR_PRBS.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldl_busy_q  <= 1'b0;
      ssor_prbs_q <= '0;
    end else begin
      if (ldl_start) begin
        ldl_busy_q <= 1'b1;
      end else if (ldl_end) begin
        ldl_busy_q <= 1'b0;
      end
      ssor_prbs_q <= ssor_prbs_q + 2'(ssor_start) - 2'(ssor_end);
    end
  end

  a_modes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ldl_start && ssor_prbs_q != '0) && !(ssor_start && ldl_busy_q) && !(ldl_start && ssor_start))
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: Gram sent to one weight unit while the other holds a PRB");
  end

  a_ldl_one_prb :
  assert property (@(posedge clk) disable iff (!rst_n) ldl_start |-> !ldl_busy_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: Gram sent to smo_ldl while it holds a PRB");
  end

  a_ssor_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ssor_start |-> 32'(ssor_prbs_q) - 32'(ssor_end) < SSOR_PRBS)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: more PRBs sent to smo_ssor than it can hold");
  end

  a_minv_from_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(ldl_seq_minv_ready && ssor_seq_minv_ready))
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: M rows taken from both weight units at once");
  end

  // Array operations of smo_ssor, in the cycle of their grant
  assign ssor_take = ssor_seq_op_valid && seq_ssor_op_ready;
  assign ssor_acc_take = ssor_take && ssor_seq_op.accumulate;
  assign ssor_shift_take = ssor_take && !ssor_seq_op.accumulate && ssor_seq_op.shift;
  assign cmac_accumulates = own_op.valid && (own_op.mode == SMO_CMAC_GRAM ||
      own_op.mode == SMO_CMAC_WSIZE || own_op.mode == SMO_CMAC_WLOAD ||
      own_op.mode == SMO_CMAC_TLOAD || own_op.mode == SMO_CMAC_NORM);
  assign eng_acc_op = cmac_accumulates && !ssor_acc_take;
  assign eng_shift = own_op.gram_shift && !ssor_shift_take;

  a_ssor_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ssor_seq_op_valid && !seq_ssor_op_ready |=> ssor_seq_op_valid && $stable(
      ssor_seq_op
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: smo_ssor withdrew or changed an operation before its grant");
  end

  a_ssor_op_on_array :
  assert property (@(posedge clk) disable iff (!rst_n)
      ssor_acc_take |-> own_op.valid && own_op.mode == SMO_CMAC_GRAM &&
      own_op.first == ssor_seq_op.first && own_op.last == ssor_seq_op.last &&
      own_op.row_data == ssor_seq_op.row_data && own_op.col_data == ssor_seq_op.col_data &&
      !own_op.gram_shift)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: granted SSOR operation is not the array operation of its cycle");
  end

  a_ssor_shift_on_array :
  assert property (@(posedge clk) disable iff (!rst_n)
      ssor_shift_take |-> own_op.gram_shift && !cmac_accumulates)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: granted SSOR shift is not on the array in its cycle");
  end

  // A shift never rides on an operation that accumulates, as the shift would win
  a_shift_alone :
  assert property (@(posedge clk) disable iff (!rst_n) own_op.gram_shift |-> !cmac_accumulates)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: Gram shift on an accumulating operation");
  end

  // Accumulator ownership. smo_ssor holds the accumulators from its first
  // granted operation to the grant of its free shift. The engine holds them
  // through each sizing and load pass, and through a Gram pass from its first
  // operation to its eighth readout shift.
  //
  // A Gram pass whose PRB drops before its readout is abandoned after its
  // last operation and never read out, so the ports alone cannot tell that
  // wait from the wait of a pass that will be read. Between the last Gram
  // operation and the first readout shift we therefore only note any other
  // use of the accumulators, and fail it when the readout does follow.
  assign acc_intrusion = ssor_acc_take || ssor_shift_take ||
      (eng_acc_op && own_op.mode != SMO_CMAC_GRAM);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ssor_pass_q <= 1'b0;
      eng_gram_ops_q <= 1'b0;
      eng_gram_wait_q <= 1'b0;
      eng_gram_readout_q <= 1'b0;
      eng_gram_touched_q <= 1'b0;
      eng_weight_pass_q <= 1'b0;
      eng_shifts_q <= '0;
    end else begin
      if (ssor_take && ssor_seq_op.free) begin
        ssor_pass_q <= 1'b0;
      end else if (ssor_acc_take) begin
        ssor_pass_q <= 1'b1;
      end

      // Gram pass: operations, wait, readout
      if (eng_acc_op && own_op.mode == SMO_CMAC_GRAM) begin
        eng_gram_ops_q <= !own_op.last;
        eng_gram_wait_q <= own_op.last;
        eng_gram_readout_q <= 1'b0;
        eng_gram_touched_q <= 1'b0;
        eng_shifts_q <= '0;
      end else if (eng_shift && (eng_gram_wait_q || eng_gram_readout_q)) begin
        eng_gram_wait_q <= 1'b0;
        eng_gram_readout_q <= eng_shifts_q != 4'(SMO_LAYERS - 1);
        eng_shifts_q <= eng_shifts_q + 1'b1;
      end else if (eng_gram_wait_q && acc_intrusion) begin
        eng_gram_touched_q <= 1'b1;
      end

      if (eng_acc_op && own_op.mode != SMO_CMAC_GRAM) begin
        eng_weight_pass_q <= !own_op.last;
      end
    end
  end

  a_engine_outside_ssor_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (eng_acc_op || eng_shift) |-> !ssor_pass_q && !ssor_acc_take && !ssor_shift_take)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: engine used the accumulators while smo_ssor held them");
  end

  a_ssor_outside_engine_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ssor_acc_take || ssor_shift_take) |->
      !eng_gram_ops_q && !eng_gram_readout_q && !eng_weight_pass_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: smo_ssor used the accumulators during an engine pass");
  end

  a_gram_readout_intact :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_shift && eng_gram_wait_q |-> !eng_gram_touched_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: accumulators used between a Gram pass and its readout");
  end

  // The engine's Gram pass and its weight passes never overlap
  a_engine_passes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_acc_op |-> (own_op.mode == SMO_CMAC_GRAM ? !eng_weight_pass_q :
                      !eng_gram_ops_q && !eng_gram_readout_q))
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: engine Gram pass and weight pass overlap");
  end

  logic      [SMO_LAYERS-1:0][ SMO_IQ_W-2:0] pass_changes_q;
  logic      [SMO_LAYERS-1:0][ SMO_IQ_W-2:0] pass_changes;
  logic                                      gram_offered_q;
  logic      [SMO_LAYERS-1:0][SMO_EXP_W-1:0] gram_shift_q;
  logic                                      gram_item_valid;
  logic                                      gram_item_take;
  smo_gram_t                                 gram_item;
  logic                                      gram_first_offer;
  logic      [SMO_LAYERS-1:0][SMO_EXP_W-1:0] rule_shift;

  // Column shifts. The engine's Gram pass reads every port of every layer
  // once, unshifted, so the rule applied to its row operands gives the shifts
  // that the next Gram sent must carry on all of its entries. A Gram's first
  // entry is offered well before the next PRB's Gram pass can end.
  always_comb begin
    for (int j = 0; j < SMO_LAYERS; j++) begin
      // A part times 2^n leaves 16 bits where its bits 15 to 15 - n are not all equal
      pass_changes[j] = '0;
      for (int n = 1; n < SMO_IQ_W; n++) begin
        if (own_op.row_data[j].re[SMO_IQ_W-1-n] != own_op.row_data[j].re[SMO_IQ_W-1] ||
            own_op.row_data[j].im[SMO_IQ_W-1-n] != own_op.row_data[j].im[SMO_IQ_W-1])
          pass_changes[j][SMO_IQ_W-1-n] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_changes_q <= '0;
    end else if (eng_acc_op && own_op.mode == SMO_CMAC_GRAM) begin
      for (int j = 0; j < SMO_LAYERS; j++) begin
        pass_changes_q[j] <= (own_op.first ? '0 : pass_changes_q[j]) | pass_changes[j];
      end
    end
  end

  assign gram_item_valid = seq_ldl_gram_valid || seq_ssor_gram_valid;
  assign gram_item = seq_ldl_gram_valid ? seq_ldl_gram : seq_ssor_gram;
  assign gram_item_take = (seq_ldl_gram_valid && seq_ldl_gram_ready) ||
      (seq_ssor_gram_valid && seq_ssor_gram_ready);
  assign gram_first_offer = gram_item_valid && gram_item.row == '0 && gram_item.col == '0 &&
      !gram_offered_q;

  always_comb begin
    for (int j = 0; j < SMO_LAYERS; j++) begin
      rule_shift[j] = '0;
      if (j < int'(gram_item.n_layers)) begin
        rule_shift[j] = SMO_EXP_W'(SMO_IQ_W - 1);
        for (int n = SMO_IQ_W - 1; n >= 1; n--) begin
          if (pass_changes_q[j][SMO_IQ_W-1-n]) rule_shift[j] = SMO_EXP_W'(n - 1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_offered_q <= 1'b0;
    end else if (gram_item_take) begin
      gram_offered_q <= 1'b0;
    end else if (gram_first_offer) begin
      gram_offered_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (gram_first_offer) begin
      gram_shift_q <= gram_item.col_shift;
    end
  end

  a_gram_shift_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      gram_first_offer |-> gram_item.col_shift == rule_shift)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: column shifts of a Gram differ from the rule on its Gram pass");
  end

  a_gram_shift_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      gram_item_valid && !gram_first_offer |-> gram_item.col_shift == gram_shift_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: column shifts changed within the entries of a Gram");
  end

  a_ssor_shift_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) ssor_shift_take |-> ssor_pass_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: SSOR shift granted outside an SSOR pass");
  end

  // Array busy counts every cycle with a multiply, SSOR operations included
  a_array_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_jobq_array_busy == (seq_cmac_op.valid && seq_cmac_op.mode != SMO_CMAC_MARK))
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: array busy flag does not match the array operation");
  end

  // Precoding modes and streams belong to the precoder build
  if (!PRECODER) begin : g_uplink
    a_prec_modes :
    assert property (@(posedge clk) disable iff (!rst_n)
        own_op.valid |-> own_op.mode != SMO_CMAC_TLOAD &&
        own_op.mode != SMO_CMAC_NORM && own_op.mode != SMO_CMAC_TSCALE)
    else begin
      smo_chk_pkg::failed();
      $error("smo_seq: precoding array mode in the uplink build");
    end

    a_prec_streams :
    assert property (@(posedge clk) disable iff (!rst_n)
        !seq_prec_out_valid && !seq_prec_norm_valid && !prec_seq_scale_ready)
    else begin
      smo_chk_pkg::failed();
      $error("smo_seq: precoding stream active in the uplink build");
    end
  end

  // Framing: NORM reads registers 0 to 3 as one pass, TSCALE is one operation a register
  a_norm_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_op.valid && own_op.mode == SMO_CMAC_NORM |->
      own_op.first == (own_op.reg_sel == '0) &&
      own_op.last == (own_op.reg_sel == 2'(SMO_CMAC_REGS - 1)))
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: NORM operation framed wrongly");
  end

  a_tscale_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_op.valid && own_op.mode == SMO_CMAC_TSCALE |-> own_op.first &&
      own_op.last)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: TSCALE operation without first and last");
  end

  // A register is read by NORM or TSCALE only once its TLOAD write has landed
  for (genvar k = 0; k < SMO_CMAC_REGS; k++) begin : g_load_age
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        load_age_q[k] <= '1;
      end else if (own_op.valid && own_op.mode == SMO_CMAC_TLOAD && own_op.last &&
                   own_op.reg_sel == k) begin
        load_age_q[k] <= '0;
      end else if (load_age_q[k] != '1) begin
        load_age_q[k] <= load_age_q[k] + 1'b1;
      end
    end
  end

  a_norm_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_op.valid && (own_op.mode == SMO_CMAC_NORM ||
      own_op.mode == SMO_CMAC_TSCALE) |->
      32'(load_age_q[own_op.reg_sel]) + 1 >= SMO_CMAC_TLOAD_WR_LAT)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: register read before its transposed load landed");
  end

  // Credits: never spent without one, never more than the start value, and
  // the operations that make items for smo_prec, counted on the array, never
  // exceed the credits given back plus the start value
  assign op_tag = smo_seq_tag_t'(own_op.tag);
  assign prec_item_op = own_op.valid && op_tag.prec &&
      (own_op.mode == SMO_CMAC_APPLY || own_op.mode == SMO_CMAC_MARK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prec_open_q <= '0;
    end else begin
      prec_open_q <= prec_open_q + OPEN_W'(prec_item_op) - OPEN_W'(prec_seq_credit);
    end
  end

  a_credit_spend :
  assert property (@(posedge clk) disable iff (!rst_n) credit_spend |-> credits_q != '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: precoding operation issued without a credit");
  end

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credits_q) <= SMO_PREC_CREDITS)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: more credits than smo_prec has");
  end

  a_credit_items :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prec_open_q[OPEN_W-1] && 32'(prec_open_q) <= SMO_PREC_CREDITS)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: more precoding items in flight than credits");
  end

  // Norm and scale items: handshakes, one scale item for each norm item, in order
  a_norm_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_prec_norm_valid && !seq_prec_norm_ready |=> seq_prec_norm_valid && $stable(
      seq_prec_norm
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: norm item dropped or changed before it was taken");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_open_q <= 1'b0;
    end else if (seq_prec_norm_valid && seq_prec_norm_ready) begin
      norm_open_q <= 1'b1;
    end else if (prec_seq_scale_valid && prec_seq_scale_ready) begin
      norm_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_prec_norm_valid && seq_prec_norm_ready) begin
      norm_slot_q <= seq_prec_norm.slot;
      norm_prb_q  <= seq_prec_norm.prb;
    end
  end

  a_norm_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) seq_prec_norm_valid |-> !norm_open_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: norm item sent before the previous one was answered");
  end

  a_scale_after_norm :
  assert property (@(posedge clk) disable iff (!rst_n) prec_seq_scale_ready |-> norm_open_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: scale item taken with no norm item open");
  end

  a_scale_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      prec_seq_scale_valid && prec_seq_scale_ready |-> prec_seq_scale.slot == norm_slot_q &&
      prec_seq_scale.prb == norm_prb_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: scale item of another PRB than the open norm item");
  end

  // End-of-job hold: a job's end-of-job item reaches smo_demap only after
  // smo_prec's pulse when the job sent a precoding end-of-job item
  assign demap_prec_eoj = seq_demap_valid && seq_demap_ready && seq_demap.eoj &&
      prec_eoj_out_q[seq_demap.slot] != '0;

  for (genvar s = 0; s < SMO_SLOTS; s++) begin : g_prec_eoj
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prec_eoj_out_q[s] <= '0;
      end else begin
        prec_eoj_out_q[s] <= prec_eoj_out_q[s] +
            4'(seq_prec_out_valid && seq_prec_out.eoj && seq_prec_out.slot == s) -
            4'(demap_prec_eoj && seq_demap.slot == s);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eoj_done_q <= '0;
      eoj_pass_q <= '0;
    end else begin
      eoj_done_q <= eoj_done_q + OPEN_W'(prec_seq_eoj_done);
      eoj_pass_q <= eoj_pass_q + OPEN_W'(demap_prec_eoj);
    end
  end

  a_eoj_hold :
  assert property (@(posedge clk) disable iff (!rst_n) demap_prec_eoj |-> eoj_pass_q < eoj_done_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: precoding end-of-job item passed before smo_prec's pulse");
  end

  // A precoding job's end-of-job item reaches smo_prec before smo_demap, also
  // when the job issued no PRB
  logic [SMO_SLOTS-1:0] prec_eoj_taken_q;

  for (genvar s = 0; s < SMO_SLOTS; s++) begin : g_prec_eoj_taken
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prec_eoj_taken_q[s] <= 1'b0;
      end else if (tile_seq_iq_valid && tile_seq_iq_ready && tile_seq_iq.eoj && tile_seq_iq.slot == s) begin
        prec_eoj_taken_q[s] <= tile_seq_iq.cmd.precode;
      end else if (seq_demap_valid && seq_demap_ready && seq_demap.eoj && seq_demap.slot == smo_slot_t'(s)) begin
        prec_eoj_taken_q[s] <= 1'b0;
      end
    end
  end

  a_eoj_prec_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_demap_valid && seq_demap_ready && seq_demap.eoj && prec_eoj_taken_q[seq_demap.slot]
      |-> prec_eoj_out_q[seq_demap.slot] != '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: precoding end-of-job item left without an eoj item to smo_prec");
  end

  a_no_prec_write_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) seq_wr_cmd_valid |-> !seq_wr_cmd.precode)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: write command for a precoding PRB");
  end

  // Phase 2
  logic [SMO_SLOTS-1:0] go_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      go_sent_q <= '0;
    end else begin
      for (int s = 0; s < SMO_SLOTS; s++) begin
        if (seq_idft_go_valid && idft_seq_go_ready && seq_idft_go.slot == smo_slot_t'(s)) begin
          go_sent_q[s] <= 1'b1;
        end else if (seq_demap_valid && seq_demap_ready && seq_demap.eoj && seq_demap.slot == smo_slot_t'(s)) begin
          go_sent_q[s] <= 1'b0;
        end
      end
    end
  end

  a_idft_op_passed :
  assert property (@(posedge clk) disable iff (!rst_n) idft_grant |-> seq_cmac_op == idft_seq_op)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: phase-2 operation changed on its way to the array");
  end

  a_idft_grant_alone :
  assert property (@(posedge clk) disable iff (!rst_n) idft_grant |-> issue_idle && !seq_ssor_op_ready)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: own operation in flight while phase 2 holds the array");
  end

  // The next job's first channel tile comes after phase 2's scratch reads, so
  // the engine and the apply hold nothing when phase 2 asks for the array
  a_busy_rise_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      idft_seq_busy
  ) |-> eng_idle && !apply_active_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: phase 2 asked for the array while a PRB was in the engine or the apply");
  end

  a_go_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_idft_go_valid && !idft_seq_go_ready |=> seq_idft_go_valid && $stable(
      seq_idft_go
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: go item dropped or changed before it was taken");
  end

  a_p1_end_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_demap_valid && seq_demap.p1_end |-> !seq_demap.eoj && !seq_demap.lane[0].valid &&
      !seq_demap.lane[1].valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: phase-1 end item with a valid lane or eoj");
  end

  a_done_after_go :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_seq_done_valid && seq_idft_done_ready |-> go_sent_q[idft_seq_done])
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: phase-2 done item of a slot without a go item");
  end

  a_sample_in_phase2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_seq_sample_valid && seq_idft_sample_ready |-> go_sent_q != '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: phase-2 sample while no job is in phase 2");
  end

  a_busy_after_go :
  assert property (@(posedge clk) disable iff (!rst_n) idft_grant |-> go_sent_q != '0)
  else begin
    smo_chk_pkg::failed();
    $error("smo_seq: array granted to phase 2 while no job is in phase 2");
  end

endmodule


bind smo_seq smo_seq_chk #(
    .SSOR_PRBS(SSOR_PRBS),
    .PRECODER (PRECODER)
) u_chk (.*);
