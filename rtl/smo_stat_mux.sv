// Merges the per-layer statistics of smo_ldl and smo_ssor into smo_sinr. A
// PRB's statistics pass as one group, from the first item up to the one with
// last set, and only then may the other source win. The sequencer keeps the
// two modes apart, so both sources are never busy at once in practice. The
// source is picked one cycle ahead into a register, so the unit is only a
// 2:1 mux and two AND gates between its neighbours (see syn/smo.sdc).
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
  logic pick_ssor_q;
  logic take;
  logic pick_free;
  logic pick_ssor_next;

  assign take = mux_sinr_stat_valid && mux_sinr_stat_ready;

  // Group of the item now offered, kept open until its last item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_open_q <= 1'b0;
    end else if (take) begin
      group_open_q <= !mux_sinr_stat.last;
    end
  end

  // Source pick for the next cycle. We may pick again only when no group is
  // open and no item waits, and then smo_ldl goes first. The pick reads the
  // inputs but drives the outputs only from the register, to keep the unit's
  // paths from input to output down to the mux.
  assign pick_free = take ? mux_sinr_stat.last : !group_open_q && !mux_sinr_stat_valid;

  always_comb begin
    pick_ssor_next = pick_ssor_q;
    if (ldl_sinr_stat_valid) pick_ssor_next = 1'b0;
    else if (ssor_sinr_stat_valid) pick_ssor_next = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_ssor_q <= 1'b0;
    end else if (pick_free) begin
      pick_ssor_q <= pick_ssor_next;
    end
  end

  assign mux_sinr_stat_valid = pick_ssor_q ? ssor_sinr_stat_valid : ldl_sinr_stat_valid;
  assign mux_sinr_stat = pick_ssor_q ? ssor_sinr_stat : ldl_sinr_stat;
  assign ldl_sinr_stat_ready = !pick_ssor_q && mux_sinr_stat_ready;
  assign ssor_sinr_stat_ready = pick_ssor_q && mux_sinr_stat_ready;

endmodule
