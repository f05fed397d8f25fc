// Assertions bound into smo_demap
module smo_demap_chk
  import smo_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic seq_demap_valid,
    input logic seq_demap_ready,
    input smo_dm_in_t seq_demap,
    input logic demap_wr_llr_valid,
    input logic demap_wr_llr_ready,
    input smo_llr_t demap_wr_llr,
    input logic demap_sinr_evm_valid,
    input logic demap_sinr_evm_ready,
    input smo_evm_t demap_sinr_evm,
    input logic [4:0] llr_credit_q,
    input logic [4:0] evm_credit_q,
    input logic [10:1] stage_valid_q,
    input logic [10:1] stage_evm_q,
    input logic llr_push,
    input logic llr_fifo_ready,
    input logic [4:0] llr_count,
    input logic evm_push,
    input logic evm_fifo_ready,
    input logic [4:0] evm_count
);

  localparam int unsigned LLR_DEPTH = 16;
  localparam int unsigned EVM_DEPTH = 16;
  localparam int unsigned EVM_SQ_MAX = 2 * 63 * 63;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Handshakes
  a_in_valid_held :
  assert property (seq_demap_valid && !seq_demap_ready |=> seq_demap_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end
  a_in_payload_stable :
  assert property (seq_demap_valid && !seq_demap_ready |=> $stable(seq_demap))
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end
  a_llr_valid_held :
  assert property (demap_wr_llr_valid && !demap_wr_llr_ready |=> demap_wr_llr_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end
  a_llr_payload_stable :
  assert property (demap_wr_llr_valid && !demap_wr_llr_ready |=> $stable(demap_wr_llr))
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end
  a_evm_valid_held :
  assert property (demap_sinr_evm_valid && !demap_sinr_evm_ready |=> demap_sinr_evm_valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end
  a_evm_payload_stable :
  assert property (demap_sinr_evm_valid && !demap_sinr_evm_ready |=> $stable(demap_sinr_evm))
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end

  // The pipeline never stalls, so a push must always find room
  a_llr_fifo_room :
  assert property (llr_push |-> llr_fifo_ready)
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end
  a_evm_fifo_room :
  assert property (evm_push |-> evm_fifo_ready)
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end

  // Credits count exactly what is in flight and queued
  a_llr_credit :
  assert property (llr_credit_q == 5'($countones(stage_valid_q[6:1])) + llr_count)
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end
  a_evm_credit :
  assert property (evm_credit_q == 5'($countones(stage_evm_q)) + evm_count)
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end
  a_llr_credit_max :
  assert property (llr_credit_q <= 5'(LLR_DEPTH))
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end
  a_evm_credit_max :
  assert property (evm_credit_q <= 5'(EVM_DEPTH))
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end

  // LLR bytes: symmetric range, zero beyond Qm and in invalid lanes. A phase-1 word takes four
  // bytes of any value, a pi/2-BPSK sample one byte.
  function automatic logic llr_item_ok(smo_llr_t item);
    for (int lane = 0; lane < 2; lane++) begin
      int bits;
      bits = 2 * (int'(item.lane[lane].mod) + 1);
      if (item.lane[lane].tp) begin
        bits = 4;
      end else if (item.tp_sample && item.tp_bpsk) begin
        bits = 1;
      end
      for (int b = 0; b < 8; b++) begin
        if (!item.lane[lane].tp && item.lane[lane].llr[b] == 8'h80) return 1'b0;
        if ((!item.lane[lane].valid || b >= bits) && item.lane[lane].llr[b] != '0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_llr_bytes :
  assert property (demap_wr_llr_valid |-> llr_item_ok(demap_wr_llr))
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end

  // The end of phase 1 carries no value, and a time sample is no phase-1 estimate
  a_p1_end_empty :
  assert property (seq_demap_valid && seq_demap.p1_end |-> !seq_demap.lane[0].valid
                   && !seq_demap.lane[1].valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end
  a_sample_not_phase1 :
  assert property (seq_demap_valid && seq_demap.tp_sample |-> !seq_demap.lane[0].tp
                   && !seq_demap.lane[1].tp)
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end

  // EVM samples within 2 * 63^2 and only on valid lanes
  for (genvar lane = 0; lane < 2; lane++) begin : g_evm_lane
    a_evm_range :
    assert property (demap_sinr_evm_valid |-> demap_sinr_evm.lane[lane].err_sq <= SMO_EVM_SQ_W'(EVM_SQ_MAX))
    else begin
      smo_chk_pkg::failed();
      $error("smo_demap: assertion failed");
    end
    a_evm_invalid_zero :
    assert property (demap_sinr_evm_valid && !demap_sinr_evm.lane[lane].valid
                     |-> demap_sinr_evm.lane[lane].err_sq == '0)
    else begin
      smo_chk_pkg::failed();
      $error("smo_demap: assertion failed");
    end
  end

  // An EVM item carries a sample or is an end-of-job item
  a_evm_not_empty :
  assert property (demap_sinr_evm_valid |-> demap_sinr_evm.eoj || demap_sinr_evm.lane[0].valid
                   || demap_sinr_evm.lane[1].valid)
  else begin
    smo_chk_pkg::failed();
    $error("smo_demap: assertion failed");
  end

endmodule

bind smo_demap smo_demap_chk u_chk (.*);
