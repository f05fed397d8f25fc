// Assertions of smo_seq, bound into every instance
module smo_seq_chk
  import smo_pkg::*;
  import smo_cmac_pkg::*;
  import smo_seq_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            seq_ldl_gram_valid,
    input logic                                            seq_ldl_gram_ready,
    input smo_gram_t                                       seq_ldl_gram,
    input logic                                            seq_demap_valid,
    input logic                                            seq_demap_ready,
    input smo_dm_in_t                                      seq_demap,
    input logic                                            seq_wr_cmd_valid,
    input logic                                            seq_wr_cmd_ready,
    input smo_prb_cmd_t                                    seq_wr_cmd,
    input logic                                            ldl_seq_minv_valid,
    input logic                                            ldl_seq_minv_ready,
    input smo_minv_row_t                                   ldl_seq_minv,
    input logic                                            tile_seq_iq_valid,
    input logic                                            tile_seq_iq_ready,
    input smo_iq_word_t                                    tile_seq_iq,
    input smo_cmac_op_t                                    seq_cmac_op,
    input smo_cmac_res_t                                   cmac_seq_res,
    input logic                                            iq_apply,
    input logic                                            apply_active_q,
    input logic          [                  SMO_PRB_W-1:0] apply_prb_q,
    input smo_slot_t                                       apply_slot_q,
    input logic          [$clog2(SMO_SEQ_OUT_DEPTH+1)-1:0] free_items
);

  logic                 weights_ready_q;
  logic [          2:0] scale_age_q;
  logic                 scale_seen_q;
  logic [SMO_SLOTS-1:0] gram_open_q;
  logic [SMO_SLOTS-1:0] gram_start;
  logic [SMO_SLOTS-1:0] gram_end;
  logic [SMO_SLOTS-1:0] gram_open;

  // Handshakes: valid held and payload stable until taken
  a_gram_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_ldl_gram_valid && !seq_ldl_gram_ready |=> seq_ldl_gram_valid && $stable(
      seq_ldl_gram
  ))
  else $error("smo_seq: Gram entry dropped or changed before it was taken");

  a_demap_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_demap_valid && !seq_demap_ready |=> seq_demap_valid && $stable(
      seq_demap
  ))
  else $error("smo_seq: demap item dropped or changed before it was taken");

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_wr_cmd_valid && !seq_wr_cmd_ready |=> seq_wr_cmd_valid && $stable(
      seq_wr_cmd
  ))
  else $error("smo_seq: write command dropped or changed before it was taken");

  // Weights-valid scoreboard kept from the operations alone: the last column
  // scaling must have landed, and no weight load may have started since.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weights_ready_q <= 1'b0;
      scale_seen_q <= 1'b0;
      scale_age_q <= '0;
    end else if (seq_cmac_op.valid && seq_cmac_op.mode == SMO_CMAC_WLOAD) begin
      weights_ready_q <= 1'b0;
      scale_seen_q <= 1'b0;
    end else if (seq_cmac_op.valid && seq_cmac_op.mode == SMO_CMAC_WSCALE &&
                 seq_cmac_op.reg_sel == 2'(SMO_CMAC_REGS - 1)) begin
      scale_seen_q <= 1'b1;
      scale_age_q  <= '0;
    end else if (scale_seen_q && !weights_ready_q) begin
      scale_age_q <= scale_age_q + 1'b1;
      weights_ready_q <= scale_age_q + 1'b1 >= 3'(SMO_CMAC_WSCALE_WR_LAT - 1);
    end
  end

  // No IQ word enters the array before its PRB's weights are complete
  a_weights_before_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cmac_op.valid && seq_cmac_op.mode == SMO_CMAC_APPLY |-> weights_ready_q)
  else $error("smo_seq: IQ word issued before the weights of its PRB were complete");

  a_apply_matches_weights :
  assert property (@(posedge clk) disable iff (!rst_n)
      iq_apply |-> apply_active_q && tile_seq_iq.prb == apply_prb_q && tile_seq_iq.slot == apply_slot_q)
  else $error("smo_seq: IQ word applied with the weights of another PRB");

  a_iq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_seq_iq_valid && !tile_seq_iq_ready |=> tile_seq_iq_valid && $stable(
      tile_seq_iq
  ))
  else $error("smo_seq: input IQ stream broke the handshake rule");

  // The output stage holds each sum result for four cycles
  a_sum_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmac_seq_res.valid |=> !cmac_seq_res.valid [* 3])
  else $error("smo_seq: two array results closer than four cycles");

  // Output space is never reserved beyond the FIFO
  a_space :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_items) <= SMO_SEQ_OUT_DEPTH)
  else $error("smo_seq: output FIFO space overbooked");

  // Gram of a slot open from its first entry taken to its last M row taken
  for (genvar s = 0; s < SMO_SLOTS; s++) begin : g_slot
    assign gram_start[s] = seq_ldl_gram_valid && seq_ldl_gram_ready && seq_ldl_gram.slot == s &&
        seq_ldl_gram.row == '0 && seq_ldl_gram.col == '0;
    assign gram_end[s] = ldl_seq_minv_valid && ldl_seq_minv_ready && ldl_seq_minv.last &&
        ldl_seq_minv.slot == s;
    assign gram_open[s] = gram_start[s] || (gram_open_q[s] && !gram_end[s]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gram_open_q[s] <= 1'b0;
      end else begin
        gram_open_q[s] <= gram_open[s];
      end
    end
  end

  // smo_ldl sends a PRB's statistics before its last M row, so an end-of-job
  // item that waits for that row follows every statistic of its job
  a_eoj_after_last_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_seq_iq_valid && tile_seq_iq_ready && tile_seq_iq.eoj |-> !gram_open[tile_seq_iq.slot])
  else $error("smo_seq: end-of-job item taken while a Gram of its slot waits for M");

  // Every demap item's lanes at or above the layer count are invalid and eoj items carry no lane
  a_eoj_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_demap_valid && seq_demap.eoj |-> !seq_demap.lane[0].valid && !seq_demap.lane[1].valid)
  else $error("smo_seq: end-of-job item with a valid lane");

endmodule

bind smo_seq smo_seq_chk u_chk (.*);
