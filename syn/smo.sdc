# Timing constraints for smo_top and its units: one 480 MHz clock, times in ps

set clock_period 2083

# Port delays count the clock latency of the neighbouring registers on the
# same tree: inputs launch and outputs are captured that much after the
# ideal edge, on minimum and maximum delays alike. The figure is the mean
# latency at the unit's own registers at the fast corner, from the clock-tree
# report of make pnr-latency (4_clock_latency.rpt).
# We take the fast corner's figure because hold there is where the ports
# bind. The slow corner's would make every registered output buffered for
# hold at the fast corner. At the slow corner the inputs are then timed as
# launched earlier than they are, by the difference of the two latencies,
# so pnr_report.py prints setup from the inputs beside both latencies.
# smo_top and units with no figure get none.
array set register_latency {
  smo_cmac 231
  smo_demap 104
  smo_idft 233
  smo_jobq 145
  smo_ldl 175
  smo_prec 80
  smo_rd_dma 158
  smo_seq 156
  smo_sinr 152
  smo_ssor 197
  smo_tile 119
  smo_wr_dma 141
}

# Every figure was taken with make pnr-latency under the clock tree settings of
# 77d1c50, which bound the tree to 40 ps of skew. The figures of the earlier
# trees, unbounded, were off by up to 58 ps. A unit that is laid out in both
# builds takes the figure of one: smo_cmac, smo_prec and smo_wr_dma that of
# the precoder build, every other unit that of the uplink build. smo_seq's is
# that of its die sized for the pins.
# smo_idft's figure is the clock-tree report of its layout on cb76726
# (BC 232.5 ps). Its tree has moved by up to 24 ps between layouts of
# nearly the same netlist (230.6, 254.9 and 232.5 ps). Without a figure,
# every input bit took hold buffers for the whole latency.

# smo_demap needs its figure under the half-period budgets. Their input
# minimum does not cover its tree, so without one every input bit took hold
# buffers for the whole latency (3,831 of them at the clock tree).

# Synthesis returns the design as an object, the layout tools by its name
set design [current_design]
if { ![string match smo_* $design] } {
  set design [get_name $design]
}
set latency 0
if { [info exists register_latency($design)] } {
  set latency $register_latency($design)
}

# Port budgets add up across every join between units, because release 1.1
# has no whole-top timing to time the joins themselves. A driving unit gets
# half the period from its launching edge to its output and the receiving
# unit the other half from its input, so a join is timed against T (less the
# uncertainty on both sides).
#
# For hold, the receiver takes its inputs to change right at the driver's
# edge (input_min = L) and carries the uncertainty in its own check. The
# driver's check keeps the minimum output delay of 2% of T, so with the
# uncertainty it proves that its outputs change no earlier than about 8 ps
# after its edge. A join is then timed against hold plus the uncertainty
# once. Counting the uncertainty on the driver's side as well asked 50 ps of
# every registered output and of every path through a unit for nothing.
set half_period [expr {0.5 * $clock_period}]
set hold_output [expr {0.02 * $clock_period}]

set input_max [expr {$half_period + $latency}]
set input_min $latency
set output_max [expr {$half_period - $latency}]
set output_min [expr {$hold_output - $latency}]

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Joins that cross a unit in the same cycle. An input arrives f T after the
# edge (plus L) and an output is due f T before the next edge (less L), so a
# unit on such a path keeps 1 - f of the period on that port and the unit in
# the middle the rest.
#
# smo_stat_mux carries the statistics from smo_ldl and smo_ssor to smo_sinr and
# smo_sinr's ready back. It is a 2:1 mux on a registered pick and two AND
# gates, so it gets 0.1 T. The statistics and the ready leave registers, so
# the sending units get 0.25 T, and the receiving ones 0.65 T for the hazard
# and TP checks behind a statistic in smo_sinr and the load of the next
# statistic in smo_ldl. smo_stat_mux's register inputs get 0.75 T.
#
# smo_sinr's ready for a configuration is the report flag of the slot that the
# configuration names, one 2:1 mux. It gets 0.1 T, and smo_jobq, whose
# configuration comes from a register and whose ready loads one flop, 0.45 T
# on each side. The other paths from the configuration in smo_sinr get 0.55 T.
#
# smo_seq grants the array to one of its own engine, smo_ssor and smo_idft in
# the cycle that they ask, and passes some handshakes straight on (the IQ
# tile's ready, IDFT samples into the demapper, a product row into the tile's
# write port). These paths take up to 370 ps in synthesis. smo_seq gets
# 0.25 T between the ports of such paths and its neighbours 0.375 T, but for
# these joins:
# - The requests of smo_ssor and smo_idft and smo_idft's busy leave registers
#   and are due at 0.2 T (the busy at 0.15 T). smo_ssor's request gets 0.22 T,
#   because its operation leaves a wide mux behind the register (its layout
#   missed by 17 ps at 0.2 T).
# - smo_ssor's issue logic behind its grant takes some 900 ps, so the grant is
#   due at 0.42 T (its layout missed by 22 ps at 0.45 T).
# - smo_ssor loads the Gram matrix into some 600 registers from one valid, so
#   the Gram is due at 0.45 T (its layout missed by 50 ps at 0.5 T). It leaves
#   a register in smo_seq.
# - smo_cmac spreads each bit of an operation to all 64 cells, so the
#   operation is due at 0.6 T (its layouts missed by 25 and 21 ps at 0.625 T,
#   and met by 121 ps at 0.5 T).
# - smo_jobq counts the array's busy cycles into a 32-bit register and gets
#   0.6 T for it. Only the requests reach the busy output, which is due at
#   0.4 T, 0.2 T after them.
# - The product row into the tile's write port takes under 100 ps in smo_seq
#   and goes straight to the register file's pins in smo_tile, so smo_tile
#   gets 0.475 T and smo_seq 0.15 T there.
# - smo_tile's channel word leaves a register, so it is due at 0.3 T and
#   smo_seq has 0.7 T for its PRB control behind it.
#
# smo_cmac's results leave a register and are due at 0.375 T for smo_seq and
# smo_idft, and at 0.36 T for smo_ssor's format stage (its layout missed by
# 8 ps at 0.375 T), so smo_cmac keeps 0.36 T. smo_ldl's scalar results to
# smo_ssor leave a register and are due at 0.35 T, for smo_ssor's logic
# behind them, and its ready for smo_ssor's scalar requests at 0.48 T (smo_ssor
# missed by 11 ps at 0.5 T).
#
# smo_wr_dma's readies for the report, the completion and the two grids look
# at all the valids (up to 260 ps), and its arbitration behind those valids
# takes some 1,250 ps to its registers. The valids and their payloads leave
# registers in smo_sinr, smo_jobq, smo_idft and smo_prec, so those get 0.3 T,
# smo_wr_dma 0.7 T into its registers and at least 0.2 T to its readies, and
# the units that take the readies 0.425 T (smo_prec 0.5 T).
#
# smo_rd_dma's ready for a PRB command drops commands of a failed slot, so it
# looks at the slot and end-of-job flag offered: 0.1 T. smo_jobq sends the
# command from a register in 0.3 T and takes 0.6 T from the ready into its
# generator. It is the unit's only path from an input to an output.
#
# smo_tile's ready to smo_rd_dma waits while smo_idft owns the tile, one gate:
# 0.1 T. smo_idft's readies for its command and its scalars, and for the read
# beats, take up to 150 ps: 0.15 T. smo_jobq's AXI4-Lite arready follows
# rready, one gate, and the bus outside smo_top is given 0.45 T on each side.
#
# smo_idft's tile write leaves registers, so no path crosses smo_idft into the
# tile's write port.
set join_fractions {
  smo_ldl      output {ldl_sinr_stat_valid ldl_sinr_stat}                                     0.75
  smo_ldl      input  {ldl_sinr_stat_ready}                                                   0.35
  smo_ssor     output {ssor_sinr_stat_valid ssor_sinr_stat}                                   0.75
  smo_ssor     input  {ssor_sinr_stat_ready}                                                  0.35
  smo_stat_mux input  {ldl_sinr_stat_valid ldl_sinr_stat ssor_sinr_stat_valid ssor_sinr_stat} 0.25
  smo_stat_mux input  {mux_sinr_stat_ready}                                                   0.25
  smo_stat_mux output {mux_sinr_stat_valid mux_sinr_stat ldl_sinr_stat_ready}                 0.65
  smo_stat_mux output {ssor_sinr_stat_ready}                                                  0.65
  smo_sinr     input  {ldl_sinr_stat_valid ldl_sinr_stat}                                     0.35
  smo_sinr     output {ldl_sinr_stat_ready}                                                   0.75
  smo_jobq     output {jobq_sinr_cfg}                                                         0.55
  smo_jobq     input  {jobq_sinr_cfg_ready}                                                   0.55
  smo_sinr     input  {jobq_sinr_cfg}                                                         0.45
  smo_sinr     output {jobq_sinr_cfg_ready}                                                   0.45

  smo_seq      input  {ssor_seq_op_valid ssor_seq_op}                                        0.22
  smo_seq      input  {idft_seq_op}                                                          0.2
  smo_seq      input  {tile_seq_iq_valid tile_seq_iq idft_seq_sample_valid idft_seq_sample}  0.375
  smo_seq      input  {seq_demap_ready idft_seq_done_valid idft_seq_done}                    0.375
  smo_seq      input  {ldl_seq_whiten_valid ldl_seq_whiten cmac_seq_res}                     0.375
  smo_seq      input  {idft_seq_busy}                                                        0.15
  smo_seq      output {seq_cmac_op}                                                          0.4
  smo_seq      output {seq_idft_op_ready tile_seq_iq_ready}                                  0.375
  smo_seq      output {seq_ssor_op_ready}                                                    0.58
  smo_seq      output {seq_ssor_gram_valid seq_ssor_gram}                                    0.55
  smo_seq      output {seq_demap_valid seq_demap seq_idft_sample_ready seq_idft_done_ready}  0.375
  smo_seq      output {ldl_seq_whiten_ready}                                                 0.375
  smo_seq      output {seq_tile_chan_wr_en seq_tile_chan_wr_col}                             0.475
  smo_seq      output {seq_tile_chan_wr_word seq_tile_chan_wr_data}                          0.475
  smo_seq      output {seq_jobq_array_busy}                                                  0.6
  smo_jobq     input  {seq_jobq_array_busy}                                                  0.4
  smo_ssor     output {ssor_seq_op_valid ssor_seq_op}                                        0.78
  smo_ssor     input  {seq_ssor_op_ready}                                                    0.42
  smo_ssor     input  {seq_ssor_gram_valid seq_ssor_gram}                                    0.45
  smo_ssor     input  {ssor_ldl_req_ready}                                                   0.48
  smo_ldl      output {ssor_ldl_req_ready}                                                   0.52
  smo_ssor     input  {cmac_seq_res}                                                         0.36
  smo_ssor     input  {ldl_ssor_rsp_valid ldl_ssor_rsp}                                      0.35
  smo_ldl      output {ldl_ssor_rsp_valid ldl_ssor_rsp}                                      0.65
  smo_idft     output {idft_seq_op}                                                          0.8
  smo_idft     output {idft_seq_sample_valid idft_seq_sample}                                0.625
  smo_idft     output {idft_seq_done_valid idft_seq_done}                                    0.625
  smo_idft     output {idft_seq_busy}                                                        0.85
  smo_idft     input  {cmac_idft_res}                                                        0.375
  smo_idft     input  {seq_idft_op_ready seq_idft_sample_ready seq_idft_done_ready}          0.625
  smo_tile     output {tile_seq_iq_valid tile_seq_iq}                                        0.625
  smo_tile     output {tile_seq_chan}                                                        0.7
  smo_seq      input  {tile_seq_chan}                                                        0.3
  smo_tile     input  {tile_seq_iq_ready}                                                    0.625
  smo_tile     input  {seq_tile_chan_wr_en seq_tile_chan_wr_col}                             0.525
  smo_tile     input  {seq_tile_chan_wr_word seq_tile_chan_wr_data}                          0.525
  smo_demap    output {seq_demap_ready}                                                      0.625
  smo_demap    input  {seq_demap_valid seq_demap}                                            0.625
  smo_ldl      output {ldl_seq_whiten_valid ldl_seq_whiten}                                  0.625
  smo_ldl      input  {ldl_seq_whiten_ready}                                                 0.625
  smo_cmac     output {cmac_seq_res}                                                         0.64
  smo_cmac     input  {seq_cmac_op}                                                          0.6

  smo_wr_dma   input  {sinr_wr_rpt_valid sinr_wr_rpt jobq_wr_cpl_valid jobq_wr_cpl}          0.3
  smo_wr_dma   input  {idft_wr_grid_valid idft_wr_grid prec_wr_grid_valid prec_wr_grid}      0.3
  smo_wr_dma   output {sinr_wr_rpt_ready jobq_wr_cpl_ready idft_wr_grid_ready}               0.425
  smo_wr_dma   output {prec_wr_grid_ready}                                                   0.5
  smo_sinr     output {sinr_wr_rpt_valid sinr_wr_rpt}                                        0.7
  smo_sinr     input  {sinr_wr_rpt_ready}                                                    0.575
  smo_jobq     output {jobq_wr_cpl_valid jobq_wr_cpl}                                        0.7
  smo_jobq     input  {jobq_wr_cpl_ready}                                                    0.575
  smo_idft     output {idft_wr_beat_valid idft_wr_beat}                                      0.7
  smo_prec     output {prec_wr_grid_valid prec_wr_grid}                                      0.7
  smo_idft     input  {wr_idft_beat_ready}                                                   0.575

  smo_tile     input  {idft_tile_own}                                                        0.45
  smo_tile     output {rd_tile_data_ready}                                                   0.45
  smo_idft     output {idft_tile_own}                                                        0.55
  smo_rd_dma   input  {rd_tile_data_ready}                                                   0.55

  smo_idft     input  {jobq_idft_cmd_valid jobq_idft_cmd sinr_idft_scal_valid sinr_idft_scal} 0.425
  smo_idft     input  {rd_idft_beat_valid rd_idft_beat}                                      0.425
  smo_idft     output {idft_jobq_cmd_ready idft_sinr_scal_ready idft_rd_beat_ready}          0.425
  smo_jobq     output {jobq_idft_cmd_valid jobq_idft_cmd}                                    0.575
  smo_jobq     input  {idft_jobq_cmd_ready}                                                  0.575
  smo_sinr     output {sinr_idft_scal_valid sinr_idft_scal}                                  0.575
  smo_sinr     input  {idft_sinr_scal_ready}                                                 0.575
  smo_rd_dma   output {rd_idft_scr_beat_valid rd_idft_scr_beat}                              0.575
  smo_rd_dma   input  {rd_idft_scr_beat_ready}                                               0.575

  smo_rd_dma   input  {jobq_rd_cmd_valid jobq_rd_cmd}                                        0.3
  smo_rd_dma   output {jobq_rd_cmd_ready}                                                    0.6
  smo_jobq     output {jobq_rd_cmd_valid jobq_rd_cmd}                                        0.7
  smo_jobq     input  {jobq_rd_cmd_ready}                                                    0.4

  smo_jobq     input  {s_axil_rready}                                                        0.45
  smo_jobq     output {s_axil_arready}                                                       0.45
}
foreach {unit direction names fraction} $join_fractions {
  if {$unit ne $design} {
    continue
  }
  set ports [get_ports $names]
  if {$direction eq "input"} {
    set_input_delay -max [expr {$fraction * $clock_period + $latency}] -clock clk $ports
  } else {
    set_output_delay -max [expr {$fraction * $clock_period - $latency}] -clock clk $ports
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The reset tree is only buffered in layout, so rst_n is left untimed until
# then. Its delays above stay for the layout flow, which times it after CTS.
set_false_path -from [get_ports rst_n]
