// Assertions of smo_cmac, bound into every instance
module smo_cmac_chk
  import smo_pkg::*;
  import smo_cmac_pkg::*;
#(
    parameter bit PRECODER = 1'b0
) (
    input logic          clk,
    input logic          rst_n,
    input smo_cmac_op_t  seq_cmac_op,
    input smo_cmac_res_t cmac_seq_res
);

  localparam int unsigned AGE_W = 3;

  logic op_valid;
  smo_cmac_mode_e op_mode;
  logic op_scale;
  logic op_load_write;
  logic op_accumulates;
  logic op_reads_reg;
  logic [AGE_W-1:0] op_write_lat;

  assign op_valid = seq_cmac_op.valid;
  assign op_mode = seq_cmac_op.mode;

  assign op_scale = op_valid && op_mode == SMO_CMAC_WSCALE;

  // Writes through the accumulator, which land a stage after a WSCALE write
  assign op_load_write = op_valid && ((op_mode == SMO_CMAC_WLOAD && seq_cmac_op.last) ||
      (PRECODER && op_mode == SMO_CMAC_TLOAD && seq_cmac_op.last) ||
      (PRECODER && op_mode == SMO_CMAC_TSCALE));

  assign op_reads_reg = op_valid && (op_mode == SMO_CMAC_APPLY || op_mode == SMO_CMAC_WSCALE ||
      (PRECODER && (op_mode == SMO_CMAC_NORM || op_mode == SMO_CMAC_TSCALE)));

  assign op_accumulates = op_valid && (op_mode == SMO_CMAC_GRAM || op_mode == SMO_CMAC_WSIZE ||
      op_mode == SMO_CMAC_WLOAD || (PRECODER && (op_mode == SMO_CMAC_TLOAD ||
      op_mode == SMO_CMAC_NORM || op_mode == SMO_CMAC_TSCALE)));

  always_comb begin
    case (op_mode)
      SMO_CMAC_WSCALE: op_write_lat = AGE_W'(SMO_CMAC_WSCALE_WR_LAT);
      SMO_CMAC_TLOAD:  op_write_lat = AGE_W'(SMO_CMAC_TLOAD_WR_LAT);
      SMO_CMAC_TSCALE: op_write_lat = AGE_W'(SMO_CMAC_TSCALE_WR_LAT);
      default:         op_write_lat = AGE_W'(SMO_CMAC_WLOAD_WR_LAT);
    endcase
  end

  // A scale write and a load write land one stage apart, so they must not meet in one register
  a_no_write_clash :
  assert property (@(posedge clk) disable iff (!rst_n) op_scale |-> !($past(
      op_load_write
  ) && $past(
      seq_cmac_op.reg_sel
  ) == seq_cmac_op.reg_sel))
  else begin
    smo_chk_pkg::failed();
    $error("smo_cmac: WSCALE one cycle after a load write of the same register");
  end

  // An operation that reads a weight register comes no sooner than the write latency of its last write
  for (genvar k = 0; k < SMO_CMAC_REGS; k++) begin : g_load_age
    logic [AGE_W-1:0] age_q;
    logic [AGE_W-1:0] lat_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q <= '1;
        lat_q <= '0;
      end else if ((op_load_write || op_scale) && seq_cmac_op.reg_sel == k) begin
        age_q <= '0;
        lat_q <= op_write_lat;
      end else if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end

    a_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        op_reads_reg && seq_cmac_op.reg_sel == k |-> 32'(age_q) + 1 >= 32'(lat_q))
    else begin
      smo_chk_pkg::failed();
      $error("smo_cmac: weight register %0d read before its last write landed", k);
    end
  end

  // The readout chain and the accumulators share the CMAC accumulator
  a_no_shift_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cmac_op.gram_shift |-> !op_accumulates)
  else begin
    smo_chk_pkg::failed();
    $error("smo_cmac: Gram readout shift beside an accumulating operation");
  end

  a_mode_known :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> !$isunknown(op_mode))
  else begin
    smo_chk_pkg::failed();
    $error("smo_cmac: operation with an unknown mode");
  end

endmodule

bind smo_cmac smo_cmac_chk #(.PRECODER(PRECODER)) u_chk (.*);
