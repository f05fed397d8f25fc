// Assertions of smo_stat_mux, bound into every instance
module smo_stat_mux_chk
  import smo_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            ldl_sinr_stat_valid,
    input logic            ldl_sinr_stat_ready,
    input smo_layer_stat_t ldl_sinr_stat,
    input logic            ssor_sinr_stat_valid,
    input logic            ssor_sinr_stat_ready,
    input smo_layer_stat_t ssor_sinr_stat,
    input logic            mux_sinr_stat_valid,
    input logic            mux_sinr_stat_ready,
    input smo_layer_stat_t mux_sinr_stat
);

  logic ldl_take;
  logic ssor_take;
  logic out_take;
  logic ldl_open_q;
  logic ssor_open_q;

  assign ldl_take  = ldl_sinr_stat_valid && ldl_sinr_stat_ready;
  assign ssor_take = ssor_sinr_stat_valid && ssor_sinr_stat_ready;
  assign out_take  = mux_sinr_stat_valid && mux_sinr_stat_ready;

  // Groups of each source, from its first item taken to its last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldl_open_q  <= 1'b0;
      ssor_open_q <= 1'b0;
    end else begin
      if (ldl_take) ldl_open_q <= !ldl_sinr_stat.last;
      if (ssor_take) ssor_open_q <= !ssor_sinr_stat.last;
    end
  end

  // Every item out is exactly one item in, unchanged
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take == (ldl_take || ssor_take) && !(ldl_take && ssor_take))
  else begin
    smo_chk_pkg::failed();
    $error("smo_stat_mux: output transfer without exactly one source transfer");
  end

  a_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_take |-> mux_sinr_stat == (ldl_take ? ldl_sinr_stat : ssor_sinr_stat))
  else begin
    smo_chk_pkg::failed();
    $error("smo_stat_mux: statistic changed on its way to smo_sinr");
  end

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mux_sinr_stat_valid && !mux_sinr_stat_ready |=> mux_sinr_stat_valid && $stable(
      mux_sinr_stat
  ))
  else begin
    smo_chk_pkg::failed();
    $error("smo_stat_mux: statistic dropped or changed before smo_sinr took it");
  end

  // A group of one source is never cut by an item of the other
  a_group_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ldl_open_q && ssor_take) && !(ssor_open_q && ldl_take))
  else begin
    smo_chk_pkg::failed();
    $error("smo_stat_mux: statistics of the two sources interleaved");
  end

  // The sequencer finishes one mode's PRBs before it starts the other's
  a_modes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ldl_sinr_stat_valid && ssor_sinr_stat_valid))
  else begin
    smo_chk_pkg::failed();
    $error("smo_stat_mux: smo_ldl and smo_ssor offer statistics at the same time");
  end

endmodule

bind smo_stat_mux smo_stat_mux_chk u_chk (.*);
