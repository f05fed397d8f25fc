// Merges the per-layer statistics of smo_ldl and smo_ssor into smo_sinr. A
// PRB's statistics pass as one group, from the first item up to the one with
// last set, and only then may the other source win. The sequencer keeps the
// two modes apart, so both sources are never busy at once in practice.
module smo_stat_mux
  import smo_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            ldl_sinr_stat_valid,
    output logic            ldl_sinr_stat_ready,
    input  smo_layer_stat_t ldl_sinr_stat,
    input  logic            ssor_sinr_stat_valid,
    output logic            ssor_sinr_stat_ready,
    input  smo_layer_stat_t ssor_sinr_stat,
    output logic            mux_sinr_stat_valid,
    input  logic            mux_sinr_stat_ready,
    output smo_layer_stat_t mux_sinr_stat
);

  logic group_open_q;
  logic group_ssor_q;
  logic pick_ssor;
  logic take;

  // Source pick, held for the rest of an open group
  assign pick_ssor = group_open_q ? group_ssor_q : !ldl_sinr_stat_valid && ssor_sinr_stat_valid;
  assign take = mux_sinr_stat_valid && mux_sinr_stat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_open_q <= 1'b0;
      group_ssor_q <= 1'b0;
    end else if (take) begin
      group_open_q <= !mux_sinr_stat.last;
      group_ssor_q <= pick_ssor;
    end
  end

  assign mux_sinr_stat_valid = pick_ssor ? ssor_sinr_stat_valid : ldl_sinr_stat_valid;
  assign mux_sinr_stat = pick_ssor ? ssor_sinr_stat : ldl_sinr_stat;
  assign ldl_sinr_stat_ready = !pick_ssor && mux_sinr_stat_ready;
  assign ssor_sinr_stat_ready = pick_ssor && mux_sinr_stat_ready;

endmodule
