// Assertions of smo_idft_phase, bound into every instance. They may multiply, because they are never
// synthesized.
module smo_idft_phase_chk
  import smo_pkg::*;
  import smo_tp_sizes_pkg::*;
  import smo_idft_tw_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       size_valid,
    input logic               [SMO_TP_SIZE_IDX_W-1:0] size_index,
    input smo_idft_phase_op_e                         op,
    input smo_idft_phase_t                            op_step,
    input smo_idft_phase_t    [SMO_IDFT_TW_LANES-1:0] lane,
    input smo_idft_phase_t                            stride,
    input smo_idft_phase_t                            unit,
    input smo_idft_phase_t                            modulus
);

  function automatic logic exact(input smo_idft_phase_t p, input smo_idft_phase_t u,
                                 input smo_idft_phase_t m);
    return p.phase < m.phase && p.angle == SMO_IDFT_ANGLE_W'(64'(p.phase) * 64'(u.angle));
  endfunction

  logic sized_q;
  logic loaded_q;

  // A size has been taken, and the lanes have been loaded since
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sized_q  <= 1'b0;
      loaded_q <= 1'b0;
    end else if (size_valid) begin
      sized_q  <= 1'b1;
      loaded_q <= 1'b0;
    end else if (op == SMO_IDFT_PHASE_LOAD) begin
      loaded_q <= 1'b1;
    end
  end

  // The keeper holds M R_M mod 2^32 in SMO_IDFT_WRAP_W bits and widens it by its sign
  initial begin
    for (int i = 0; i < 2 ** SMO_TP_SIZE_IDX_W; i++) begin
      smo_tp_size_t                        entry;
      logic         [SMO_IDFT_ANGLE_W-1:0] wrap;
      entry = smo_tp_size_at(SMO_TP_SIZE_W'(i));
      wrap  = SMO_IDFT_ANGLE_W'(64'(entry.m) * 64'(entry.angle_step));
      a_wrap_fits :
      assert (wrap == SMO_IDFT_ANGLE_W'($signed(wrap[SMO_IDFT_WRAP_W-1:0])))
      else begin
        smo_chk_pkg::failed();
        $error("smo_idft_phase: M R_M mod 2^32 of size %0d is %0d, beyond %0d bits", i,
               $signed(wrap), SMO_IDFT_WRAP_W);
      end
    end
  end

  a_op_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({op, size_valid}))
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft_phase: unknown operation");
  end

  a_size_known :
  assert property (@(posedge clk) disable iff (!rst_n) size_valid |-> 32'(size_index) < SMO_TP_SIZES)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft_phase: size index %0d past the table", size_index);
  end

  a_sized_first :
  assert property (@(posedge clk) disable iff (!rst_n) op != SMO_IDFT_PHASE_HOLD |-> sized_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft_phase: operation before any size was loaded");
  end

  a_no_size_during_op :
  assert property (@(posedge clk) disable iff (!rst_n) size_valid |-> op == SMO_IDFT_PHASE_HOLD)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft_phase: size loaded beside an operation");
  end

  a_loaded_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      op == SMO_IDFT_PHASE_STEP || op == SMO_IDFT_PHASE_STRIDE |-> loaded_q)
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft_phase: step before the lanes were loaded for the size");
  end

  // The caller's step must be an exact pair below M
  a_step_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      op == SMO_IDFT_PHASE_LOAD || op == SMO_IDFT_PHASE_STEP |-> exact(
      op_step, unit, modulus
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft_phase: step (%0d, %0d) is not below M or not j R_M", op_step.phase,
           op_step.angle);
  end

  for (genvar c = 0; c < SMO_IDFT_TW_LANES; c++) begin : g_lane
    a_lane_exact :
    assert property (@(posedge clk) disable iff (!rst_n) loaded_q |-> exact(lane[c], unit, modulus))
    else begin
      smo_chk_pkg::failed();
      $error("smo_idft_phase: lane %0d holds (%0d, %0d), not below M or not j R_M", c,
             lane[c].phase, lane[c].angle);
    end
  end

  a_stride_exact :
  assert property (@(posedge clk) disable iff (!rst_n) loaded_q |-> exact(stride, unit, modulus))
  else begin
    smo_chk_pkg::failed();
    $error("smo_idft_phase: stride (%0d, %0d) not below M or not j R_M", stride.phase,
           stride.angle);
  end

endmodule

bind smo_idft_phase smo_idft_phase_chk u_chk (.*);
