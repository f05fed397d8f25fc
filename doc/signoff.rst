Sign-off
========

Release 1.1 is signed off unit by unit. Each unit of both builds is synthesized alone at the slow corner, laid out
from its own netlist with one flow configuration and one set of constraints (``syn/smo.sdc``), timed at both
corners and proved equal to its RTL, and the whole top of each build is synthesized and timed once. Every figure
below names the make target that measured it and the commit it was measured on. The misses are listed in
:doc:`known_issues`, and the tools that run each step in ``tools/README.rst``.

Targets and results
-------------------

Each target of the requirements and the specification with its figure. The cycle counts are against the test
memory of :doc:`interface` (read and write-response latency uniform from 240 to 720 cycles).

The last column is the commit the figure was measured on. Where the record of the run does not name that commit,
it gives the commit that entered the figure in the documents, marked "recorded". Those figures were not measured
again on this tree, but every test named here ran in ``.ci/run`` on cd48e9d against its target, and each passed
but ``top_ssor_speed_2sym`` and ``top_tp_full_carrier`` (with its precoder twin among ``top_tp_*``), which are
listed as known failures.

.. list-table::
   :header-rows: 1
   :widths: 30 14 26 20 10

   * - Figure
     - Target
     - Measured
     - Make target
     - Commit
   * - Full-slot job, one 8-layer UE, 256-QAM, doorbell to interrupt
     - at most 220,000 cycles
     - 199,771 cycles
     - ``make test T=top_full_slot_one_ue``
     - dbcb94c
   * - Same job as eight 1-layer UEs
     - at most 220,000 cycles
     - 210,340 cycles
     - ``make test T=top_full_slot_eight_ues``
     - dbcb94c
   * - Array busy during the full-slot job (PERF_ARRAY over the job's cycles)
     - at least 65%
     - 96.8% (one UE), 91.9% (eight UEs)
     - the two tests above
     - dbcb94c
   * - Reported per-layer SINR against double-precision MMSE, 0 to 30 dB, i.i.d. and rho 0.7
     - within 0.25 dB
     - within 0.0005 dB
     - ``make test T='top_case_accuracy_*'``
     - 7907049 (recorded)
   * - Effective SINR of QPSK layers measured from the LLRs, 0 to 30 dB after equalization, both channel models
     - within 0.25 dB
     - within 0.082 dB
     - ``make test T='top_case_effective_sinr_*'``
     - 7907049 (recorded)
   * - Eight layers of one PRB spread over 0 to 30 dB, SINR the weights deliver against double-precision MMSE
     - within 0.25 dB
     - 0.001 dB (i.i.d.), 0.002 dB (rho 0.7)
     - ``make test T='top_case_layer_spread_*0to30db'``
     - 7907049 (recorded)
   * - The same spread at rho 0.7 beside one port 20 dB or 40 dB louder in noise, exact and SSOR
     - the mode's target
     - 0.001 dB exact, 0.012 dB SSOR
     - ``make test T='top_case_*layer_spread_corr07_loud_port_*'``
     - 7907049 (recorded)
   * - One layer of each modulation per PRB with kmin above 0, LLRs against the reference model
     - bit-exact, within 0.25 dB
     - bit-exact, met
     - ``make test T='top_case_single_layer_each_modulation*'``
     - 7907049 (recorded)
   * - Two 4-layer UEs 20 dB apart, and a 1-layer QPSK group beside an 8-layer 256-QAM group 25 dB apart
     - within 0.25 dB
     - met
     - ``make test T='top_case_two_ues_20db_apart*,top_case_groups_25db_apart*'``
     - c2fda7f (recorded)
   * - A dead port (zero samples, zero variance) beside 31 ports, delivered SINR, exact and SSOR, 0 to 30 dB
     - within 0.25 dB
     - worst 0.109 dB over 300 PRBs a point
     - ``make test T=gen_noise_floor_dead_port``
     - 7907049 (recorded)
   * - One port 36 dB louder in noise, one port 10 dB quieter, exact and SSOR
     - the mode's target
     - met
     - ``make test T='top_case_noise_*,top_case_ssor_noise_*'``
     - c2fda7f (recorded)
   * - SSOR, two sweeps, per-layer SINR (reported and delivered by the weights) against double-precision MMSE,
       0 to 30 dB, both channel models
     - within 1 dB of exact mode
     - within 0.023 dB of MMSE (exact mode is within 0.0005 dB)
     - ``make test T='top_case_ssor_accuracy_*'``
     - 7907049 (recorded)
   * - SSOR with one and four sweeps, omega 0.5 to 1.5
     - within 1 dB of exact mode
     - within 0.017 dB of MMSE
     - ``make test T='top_case_ssor_sweeps*'``
     - 7907049 (recorded)
   * - 273 PRBs, one 8-layer UE, 256-QAM, 2 data symbols: exact / SSOR
     - SSOR not slower than exact
     - 173,899 / 393,561 cycles (missed)
     - ``make test T=top_ssor_speed_2sym``
     - dbcb94c
   * - The same job with 4 data symbols: exact / SSOR
     - measured
     - 174,016 / 384,179 cycles
     - ``make test T=top_ssor_speed_4sym``
     - dbcb94c
   * - An exact job behind a 4-symbol SSOR job in the other slot
     - measured
     - done at 552,160 cycles, against 171,904 alone
     - ``make test T=top_ssor_pair_4sym``
     - c2fda7f (recorded)
   * - smo_ssor state
     - at most 6 KiB of flops, in arrays of at most 4,096 bits
     - 40,014 bits by the RTL count (:doc:`units/ssor`), 37,391 registers
     - the count by reading, ``make synth UNIT=smo_ssor`` for the registers
     - 0ef7409 (count), 2bfc5d7
   * - smo_ssor area
     - at most half of smo_cmac's (24,938 um2)
     - 28,127 um2 (missed)
     - ``make synth UNIT=smo_ssor``
     - 2bfc5d7
   * - Full-slot precoding job, 273 PRBs, one 8-layer group, 14 symbols, doorbell to interrupt
     - at most 240,000 cycles
     - 231,390 cycles, array busy 91.6%
     - ``make test T=top_precoder_full_slot``
     - dbcb94c
   * - Same job as eight 1-layer UEs
     - at most 240,000 cycles
     - 231,881 cycles, array busy 91.4%
     - ``make test T=top_precoder_full_slot_eight_ues``
     - 4a90868 (recorded)
   * - Precoding: per-layer SINR at each UE from the output grid against double-precision RZF, 0 to 30 dB, i.i.d.
       and rho 0.7
     - within 0.25 dB
     - within 0.0053 dB, grid bit-exact with the model
     - ``make test T='top_case_precoder_accuracy_*'``
     - 7907049 (recorded)
   * - Precoding with the UEs' channel gains spread over 30 dB, SINR at each UE against double-precision RZF
     - within 0.25 dB
     - 0.0026 dB (i.i.d.), 0.0035 dB (rho 0.7)
     - ``make test T='top_case_precoder_ue_gain_spread_*'``
     - 7907049 (recorded)
   * - Precoding to eight UEs whose column shifts run from 0 to 15
     - within 0.25 dB
     - 0.0023 dB
     - ``make test T=top_case_precoder_ue_column_shifts_0to15``
     - 7907049 (recorded)
   * - Full-carrier TP job, one 1-layer 256-QAM TP UE over 270 PRBs, 12 data symbols, exact mode
     - at most 240,000 cycles
     - 250,262 cycles, array busy 90.1% (missed), 249,876 in the precoder build
     - ``make test T=top_tp_full_carrier``
     - 084e9f2
   * - TP SINR delivered and reported against the double-precision reference, 0 to 30 dB, i.i.d. and rho 0.7,
       exact mode
     - within 0.25 dB
     - reported within 0.0005 dB, delivered within 0.115 dB, the block bit-exact with the model
     - ``make test T='model_case_tp_accuracy_*'``, ``make test T='top_case_tp_accuracy_*'``
     - 3c575ef (recorded)
   * - TP, SSOR with two sweeps against exact mode
     - within 1 dB
     - delivered within 0.054 dB, reported within 0.018 dB
     - ``make test T='model_case_tp_accuracy_*'``
     - 3c575ef (recorded)
   * - TP LLRs, every size of the IDFT path
     - bit-exact with the model
     - 53 of 53 sizes (unit), 11 sizes and every modulation at the top, both builds
     - ``make test T='idft_all_sizes_*'``, ``make test T='top_tp_*'``
     - 3c575ef (recorded)
   * - SRAM of the uplink build
     - at most 32 KiB
     - 29.445 KiB: 42 fakeregfile_64x64 and 47 fakeregfile_32x46
     - ``make synth``
     - 084e9f2
   * - SRAM of the precoder build
     - reported beside the uplink build's
     - 33.445 KiB: 47 fakeregfile_32x46 and 50 fakeregfile_64x64, the uplink build's plus smo_prec's grid
       staging
     - ``make synth BUILD=precoder``
     - 084e9f2
   * - Real 16x16 multipliers in the array
     - exactly 256
     - 256, each built as a 16x8 and a 16x9 partial product (the factorization unit adds 38 of 24x12)
     - ``make synth``
     - 084e9f2
   * - Multipliers of the precoder build
     - equal to the uplink build's
     - 256 pairs and 38 of 24x12, the same as the uplink build
     - ``make synth BUILD=precoder``
     - 084e9f2
   * - Worst setup slack at 480 MHz, slow corner, whole top synthesized, uplink build
     - no negative slack after layout
     - -64 ps by the synthesis layout estimate, -427 ps unbuffered under ideal clocks
     - ``make synth``
     - c12b8fa
   * - The same, precoder build
     - no negative slack after layout
     - -67 ps by the synthesis layout estimate, -423 ps unbuffered under ideal clocks
     - ``make synth BUILD=precoder``
     - c12b8fa
   * - Layout of each unit at 480 MHz: setup and hold at the slow and fast corners, every net routed, no router
       DRC or antenna violation
     - no negative slack, no violation
     - met by every unit of both builds ("Sign-off of release 1.1")
     - ``make pnr``, ``make pnr UNIT=<unit>``
     - 16ced73, per unit in that table
   * - Routed netlists equal to their RTL
     - proved
     - proved for every routed netlist of the table of record ("Equivalence")
     - ``make pnr``, ``make pnr UNIT=<unit>``
     - per unit
   * - Synthesized netlist of the top from X in the simulator: one top-level test passes and every control output
       is known from reset on
     - passes
     - passed in both builds ("Gate-level runs")
     - ``make gate``, ``make gate BUILD=precoder``
     - c12b8fa
   * - Line, branch and functional coverage, from top-level tests of both builds
     - 90% each, and every cover bin of :doc:`test_plan`
     - 97.7% of lines (8,872 of 9,085), 96.4% of branches (4,677 of 4,853), 225 of 225 bins
     - ``make coverage`` in ``.ci/run``
     - cd48e9d
   * - ``.ci/run`` on a clean clone, 8 cores
     - about half an hour, never over 40 minutes
     - 1,762 s ("CI run time")
     - ``make ci``
     - cd48e9d

Area by unit
------------

Cell and macro area of each unit synthesized alone at the slow corner with ``make synth UNIT=<unit>``
(``BUILD=precoder`` for the second column). These are the figures of the README, and the routed core of each
unit is in the layout table below.

.. list-table::
   :header-rows: 1
   :widths: 22 18 22 38

   * - Unit
     - Uplink build (um2)
     - Precoder build (um2)
     - Commit
   * - smo_cmac
     - 49,877
     - 49,694
     - f37d354 (recorded)
   * - smo_ssor
     - 28,127
     - 28,127 (no ``PRECODER`` parameter)
     - 2bfc5d7
   * - smo_ldl
     - 21,862
     - 22,710
     - 2bfc5d7
   * - smo_rd_dma
     - 14,995
     - 14,981
     - 5defa48
   * - smo_sinr
     - 14,444
     - not run
     - 58a0843 (recorded)
   * - smo_wr_dma
     - 13,183
     - not run
     - 58a0843 (recorded)
   * - smo_jobq
     - 12,467
     - 12,622
     - 3cec637
   * - smo_seq
     - 9,272
     - 10,296
     - 648893b
   * - smo_tile
     - 7,715
     - not run
     - f10eb50
   * - smo_demap
     - 4,873
     - not run
     - 2bfc5d7
   * - smo_idft
     - 47,629
     - the same RTL
     - 9e7f2bb
   * - smo_prec
     - not in this build
     - 3,145
     - f37d354 (recorded)
   * - smo_stat_mux
     - 19
     - 19
     - 58a0843 (recorded)

We checked each row with ``git log`` over the unit's files and the packages it reads, from the commit of the row
on. No unit's RTL has changed since its figure but in three places. f650380 added a field to ``smo_tp_scal_t`` in
``smo_pkg``, which only smo_sinr and smo_idft read. ae850ec has smo_idft's ``panel_count`` take the row count as
an argument rather than read it from the module. The netlist already followed the row count, so the change brings
the simulation in line with it. ``make synth UNIT=smo_idft`` on 084e9f2, after that change, gives the same figures. The third is smo_idft's twiddle
generator and phase keeper, which changed after 084e9f2. Alone they now take 4,520 um2 and 918 um2 (``make
synth UNIT=smo_idft_tw`` on 686839a and ``make synth UNIT=smo_idft_phase`` on 364d369), where they took 5,056 um2
and 764 um2 in the same runs on d48e022.

The whole top comes to 221,278 um2 (uplink) and 227,162 um2 (precoder build), ``make synth`` and ``make synth
BUILD=precoder`` on c12b8fa, where 084e9f2 gave 250,211 um2 and 255,389 um2. Its netlist is flat, so that run gives
no area by unit, and the units alone leave out the top's own logic and the optimization across unit borders. Two
runs of the same smo_ssor RTL gave areas 116 um2 apart (:doc:`units/ssor`), so differences of that size between
runs are not a figure of the design.

Layout
------

The uplink top holds about 1.44 million cells (``make synth`` on c12b8fa), far past the 40,000 up to which a block
is laid out whole, so ``make pnr`` lays out the units one at a time: every unit of the uplink build, and in the
precoder build smo_prec and each unit whose RTL takes the ``PRECODER`` parameter (smo_cmac, smo_jobq, smo_ldl,
smo_rd_dma, smo_seq, smo_tile and smo_wr_dma). The other units are the same RTL in both builds and are laid out
once. That is 20 layouts, ``PNR_PARALLEL`` (2) at a time on ``PNR_CORES`` (4) cores each. Each unit is placed and
routed from its own netlist of ``make synth UNIT=<unit>`` with one flow configuration (``syn/config.mk``, the
hooks it names and the clock tree options of ``tools/tools.mk``) and the synthesis constraints (``syn/smo.sdc``:
480 MHz, 50 ps uncertainty and the port budgets below), and its routed netlist is proved equal to its RTL. Each
layout leaves a verdict, and ``make pnr`` ends with the table of them (``make pnr-table``) and fails unless every
one is met. The register files are placed as macros. The wiring between the units and smo_top's own reset
synchronizer are not laid out.

The core of a unit is sized for 50% utilization of its synthesized area. A unit with many ports for its area can
need more die edge for its pins than that gives, so ``syn/core_for_pins.tcl`` sizes such a core for the pins
instead. It gives every signal port one track of the pin layers (M4 on the left and right edges, M5 on the top and
bottom, both at 0.048 um) and keeps the pin placer's corner clearance of 15 tracks, plus one, free at each end of
an edge. Where that core is wider than the one for 50%, it lowers the utilization until the two are equal. Only
the uplink build of smo_seq needs it, and it is laid out at 45.16% (12,200 pin places for its 12,189 ports). The
widths are those the script prints in the layouts of the table of record, for smo_idft in its layout on 9e7f2bb.

=====================================  ======  ========================  ========================  ===========
Unit                                   Ports   Core width for 50% (um)   Core width for pins (um)  Utilization
=====================================  ======  ========================  ========================  ===========
smo_cmac                               2,616   313.78                    28.93                     50
smo_idft                               4,741   308.64                    54.44                     50
smo_ssor                               4,510   236.76                    51.66                     50
smo_ldl                                2,726   209.11                    30.25                     50
smo_sinr                               1,962   169.97                    21.08                     50
smo_wr_dma, uplink / precoder build    4,427   163.82 / 164.34           50.67                     50
smo_jobq                               4,695   157.78                    53.89                     50
smo_tile, uplink / precoder build      6,316   128.90 / 129.20           73.33                     50
smo_demap                              501     98.72                     3.56                      50
smo_prec, precoder build               3,023   79.81                     33.82                     50
smo_stat_mux                           455     6.22                      3.01                      50
smo_seq, precoder build                12,189  144.19                    143.82                    50
smo_seq                                12,189  136.69                    143.82                    45.16
=====================================  ======  ========================  ========================  ===========

Timing is signed off on extracted parasitics at the slow corner (WC: SS libraries, 0.63 V, 100 C) and the fast
corner (BC: FF libraries, 0.77 V, 25 C), for setup and for hold, and rst_n is timed (recovery and removal) from
the clock tree on, once placement has buffered it. The clock tree's skew is bounded to 40 ps, because unbounded
the tree builder gave smo_seq 206 ps of skew and 11,677 hold ends that no repair closed. Every hold repair of the
flow times both corners. The last one works on global-route estimates, and routing took up to 11.3 ps of hold
back at BC after it (smo_cmac of the precoder build, under a margin of 10 ps), so hold is repaired to a margin of
20 ps (``HOLD_SLACK_MARGIN``). The repair after the clock tree (``syn/hold_first.tcl``) may add hold buffers up to
half the cell count.

Sign-off of release 1.1
~~~~~~~~~~~~~~~~~~~~~~~

This is the table of record. Every row but three comes from one run of ``make pnr`` on 16ced73, and is timed by
that run against ``syn/smo.sdc`` of 48d0821, whose figures for these units are those of this tree. smo_ldl's rows
come from ``make pnr UNIT=smo_ldl`` (``BUILD=precoder``) on 300bfe7, with the same configuration and constraints
and the equivalence check that cuts out its reset stage. smo_idft's row is ``make pnr UNIT=smo_idft`` on
c51e90e, under this tree's port latency of 233 ps, whose tree came to 235.7 ps at BC. Its layout before, of the
same RTL under 255 ps, missed hold at BC by 6.7 ps, and timed again under 233 ps missed setup at WC by 20.9 ps.
Core, power, routing, DRC, antennas and the check of the routed netlist are the layout runs' own. Slacks are the
worst over all endpoints, and setup at BC is met by every row. Power is the flow's estimate at its default
switching activity. The last column is the mean latency at the registers of the routed tree.

.. list-table::
   :header-rows: 1
   :widths: 13 15 7 7 7 11 9 8 12 11

   * - Unit
     - Laid out on
     - Setup, WC (ps)
     - Hold, BC (ps)
     - Hold, WC (ps)
     - Core (um2), utilization
     - Power WC / BC (mW)
     - Routed, DRC, antennas
     - Routed netlist equal to RTL
     - Clock latency WC / BC (ps)
   * - smo_cmac
     - 16ced73
     - +29.3
     - +8.8
     - +44.9
     - 98,314, 58.9%
     - 169 / 281
     - all, 0, 0
     - proved
     - 346.7 / 210.8
   * - smo_cmac, precoder build
     - 16ced73
     - +21.8
     - +5.6
     - +49.7
     - 98,840, 58.7%
     - 177 / 293
     - all, 0, 0
     - proved
     - 350.3 / 210.4
   * - smo_ssor
     - 16ced73
     - +3.6
     - +12.5
     - +71.0
     - 56,108, 62.6%
     - 39.9 / 65
     - all, 0, 0
     - proved
     - 310.8 / 186.3
   * - smo_ldl
     - 300bfe7
     - +2.0
     - +13.2
     - +56.8
     - 43,616, 60.8%
     - 56.6 / 93.6
     - all, 0, 0
     - proved
     - 285.8 / 168.0
   * - smo_ldl, precoder build
     - 300bfe7
     - +60.5
     - +11.0
     - +57.5
     - 45,428, 61.0%
     - 56.5 / 93.3
     - all, 0, 0
     - proved
     - 290.4 / 171.9
   * - smo_seq
     - 16ced73
     - +114.0
     - +7.7
     - +48.3
     - 20,648, 71.6%
     - 30.3 / 40.8
     - all, 0, 0
     - proved
     - 217.9 / 134.0
   * - smo_seq, precoder build
     - 16ced73
     - +51.2
     - +13.5
     - +34.8
     - 20,679, 78.9%
     - 32 / 43.4
     - all, 0, 0
     - proved
     - 235.4 / 139.8
   * - smo_rd_dma
     - 16ced73
     - +72.2
     - +14.8
     - +51.8
     - 30,291, 61.3%
     - 124 / 134
     - all, 0, 0
     - proved
     - 231.9 / 139.0
   * - smo_rd_dma, precoder build
     - 16ced73
     - +78.2
     - +4.6
     - +37.8
     - 30,272, 60.1%
     - 123 / 132
     - all, 0, 0
     - proved
     - 216.8 / 126.6
   * - smo_jobq
     - 16ced73
     - +81.1
     - +9.5
     - +34.8
     - 24,880, 62.0%
     - 17.9 / 25.6
     - all, 0, 0
     - proved
     - 206.1 / 124.9
   * - smo_jobq, precoder build
     - 16ced73
     - +80.5
     - +15.4
     - +47.0
     - 25,145, 62.1%
     - 18 / 25.8
     - all, 0, 0
     - proved
     - 206.5 / 126.8
   * - smo_sinr
     - 16ced73
     - +65.7
     - +16.6
     - +49.7
     - 28,806, 65.8%
     - 19.7 / 32
     - all, 0, 0
     - proved
     - 223.3 / 136.5
   * - smo_wr_dma
     - 16ced73
     - +179.2
     - +13.4
     - +50.2
     - 26,736, 66.1%
     - 61.5 / 79.5
     - all, 0, 0
     - proved
     - 216.1 / 132.4
   * - smo_wr_dma, precoder build
     - 16ced73
     - +168.9
     - +16.7
     - +46.0
     - 26,913, 66.4%
     - 51.6 / 63.2
     - all, 0, 0
     - proved
     - 219.7 / 132.1
   * - smo_tile
     - 16ced73
     - +63.5
     - +11.9
     - +31.2
     - 16,559, 68.7%
     - 90.8 / 96.5
     - all, 0, 0
     - proved
     - 197.6 / 115.4
   * - smo_tile, precoder build
     - 16ced73
     - +53.5
     - +13.7
     - +45.3
     - 16,601, 69.8%
     - 92.9 / 99.9
     - all, 0, 0
     - proved
     - 206.2 / 119.2
   * - smo_demap
     - 16ced73
     - +107.7
     - +15.2
     - +57.8
     - 9,723, 64.5%
     - 5.03 / 8.08
     - all, 0, 0
     - proved
     - 153.3 / 94.3
   * - smo_prec, precoder build
     - 16ced73
     - +153.5
     - +17.6
     - +49.1
     - 6,327, 61.6%
     - 24.6 / 26.4
     - all, 0, 0
     - proved
     - 128.5 / 76.4
   * - smo_stat_mux
     - 16ced73
     - +54.4
     - +20.0
     - +54.8
     - 37, 91.0%
     - 0.118 / 0.191
     - all, 0, 0
     - proved
     - 18.3 / 9.6
   * - smo_idft
     - c51e90e
     - +6.2
     - +10.9
     - +71.7
     - 95,641, 66.8%
     - 70.1 / 113
     - all, 0, 0
     - proved
     - 378.1 / 222.0

Every unit meets setup and hold at both corners in both builds, with every net routed and no DRC or antenna
violation, and every routed netlist is proved equal to its RTL. smo_idft meets by 6.2 ps of setup at WC, on a
margin that its tree's movement between layouts can take (:doc:`known_issues`, "Layout").

``git log`` over each laid-out unit's files and the packages it reads shows no change since the commit of its
layout, so every routed netlist of the table is of this tree's RTL. Since 16ced73, ``syn/smo.sdc`` has changed
only in smo_idft's figure, and the equivalence script only in its handling of smo_ldl's reset stage. ``make pnr``
was not run again in one call on this tree. No ECO
script or patch stays in the tree.

Port budgets
~~~~~~~~~~~~

Release 1.1 has no timing of the whole top after layout, so a path from one unit's register to another's is timed
only by the two units' own checks against their port delays. The budgets are therefore complementary. On every
join the driving unit and the receiving unit share the period, and what the receiver assumes about an input is
exactly what the driver proves about its output. With the period T (2,083 ps) and the unit's latency figure L,
every data port gets:

=================  =============  ============================================================================
Delay              Value          What it means
=================  =============  ============================================================================
input, maximum     T/2 + L        the driving unit used at most half the period from its edge
output, maximum    T/2 - L        the receiving unit needs at most half the period to its register
input, minimum     L              an input may change from the neighbour's clock edge on
output, minimum    0.02 T - L     an output holds until about 8 ps after the unit's own clock edge
=================  =============  ============================================================================

L is the clock latency of the neighbouring register on the same tree. A neighbour's register launches and
captures as late as the unit's own, so a unit's port delays count it, with the same figure on the minimum and
maximum delays. The figure is the mean latency at the unit's own registers at the fast corner, taken from the
unit's own clock-tree report (``make pnr-latency UNIT=<unit>``, ``4_clock_latency.rpt``), and ``syn/smo.sdc``
states it per unit with its reason. We take the fast corner's figure because hold at BC is where the ports bind.
L cancels in each unit's own check as long as the unit's tree in layout has the latency of its figure.

Both checks also take the 50 ps uncertainty. For setup, a register-to-register join is checked as at most T/2 - 50
ps in the driver and T/2 - 50 ps in the receiver, so the whole path fits T with the uncertainty counted twice.
For hold, the receiver shows that its registers hold, with the uncertainty, for an input that changes right at
the driver's edge, and the driver shows that its output changes no earlier than that edge. A direct join is
therefore checked against hold plus the uncertainty once. For example, ``ldl_sinr_rsp`` leaves a register in
smo_ldl and is registered again in smo_sinr. smo_ldl proves that it is out by T/2 - 50 ps and does not change
before its own edge, and smo_sinr proves that it captures the bit in the other half and holds for a change right
at the edge.

Synthesis times the ports under ideal clocks, where the unit's own registers have no latency. An input path is
then timed L too early and an output path L too late, so a port figure of ``make synth`` (``ports.txt``,
``tools/README.rst``) is read with L given back on the inputs and taken off the outputs. Paths straight through a
unit need no correction. The layout decides.

Paths that cross a unit
~~~~~~~~~~~~~~~~~~~~~~~

A path from an input straight to an output of the same unit has no time at all under these budgets, so each must
either be removed in the RTL or get a window of its own. A window moves the port delays on both ends of the path
and on the neighbours' ports of the same joins, so that every chain of units still adds up to T. ``syn/smo.sdc``
writes each port's share as a fraction f of the period: an input arrives f T after the edge (plus L) and an
output is due f T before the next edge (less L). For example smo_ldl's statistics leave a register and are due
by 0.25 T (f = 0.75 on its outputs), smo_stat_mux takes them at 0.25 T and must pass them on by 0.35 T (f = 0.25
on its inputs, 0.65 on its outputs), and smo_sinr takes them at 0.35 T (f = 0.35), which leaves smo_stat_mux
0.1 T and smo_sinr 0.65 T for its checks behind the statistic.

``make synth`` lists the paths through a unit in ``ports.txt`` and its summary (``tools/README.rst``). The table
gives every one found in the synthesis of each unit, and what was done with it.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Unit
     - Path
     - Treatment
   * - smo_sinr
     - ``ldl_sinr_stat*`` to ``ldl_sinr_stat_ready``: the hazard check and the TP owner of the statistic offered.
       With smo_stat_mux's pick it closed a loop from smo_ldl's registers back to them in one cycle.
     - removed: the ready comes from a skid register (:doc:`units/sinr`)
   * - smo_stat_mux
     - the pick of the source from both valids, into both readies and the output
     - removed: the pick is registered one cycle ahead (:doc:`units/seq`)
   * - smo_stat_mux
     - ``*_sinr_stat*`` to ``mux_sinr_stat*`` (2:1 mux) and ``mux_sinr_stat_ready`` to ``*_sinr_stat_ready``
       (AND)
     - window 0.1 T. The senders (from registers) get 0.25 T, the receivers 0.65 T
   * - smo_sinr
     - ``demap_sinr_evm.eoj`` to ``demap_sinr_evm_ready``
     - removed: the ready does not look at the item
   * - smo_sinr
     - ``jobq_sinr_cfg.slot`` to ``jobq_sinr_cfg_ready``, one 2:1 mux of the slots' report flags
     - window 0.1 T, smo_jobq 0.45 T on both ports
   * - smo_seq
     - the array grant: ``ssor_seq_op*``, ``idft_seq_op`` and ``idft_seq_busy`` to ``seq_cmac_op``,
       ``seq_ssor_op_ready``, ``seq_idft_op_ready`` and ``seq_jobq_array_busy``; ``tile_seq_iq*`` to
       ``tile_seq_iq_ready``; ``idft_seq_sample*`` and ``seq_demap_ready`` to ``seq_demap*`` and
       ``seq_idft_sample_ready``; ``idft_seq_done`` to ``seq_idft_done_ready``; ``ldl_seq_whiten`` to
       ``ldl_seq_whiten_ready``; ``cmac_seq_res`` to ``seq_tile_chan_wr_*`` (up to 370 ps)
     - the neighbours get 0.375 T on those ports, with these exceptions. smo_ssor's request leaves a register by
       0.22 T and smo_idft's by 0.2 T (its busy by 0.15 T). smo_ssor gets 0.58 T behind its grant and 0.55 T
       behind the Gram, smo_cmac 0.4 T behind the operation and smo_jobq 0.6 T behind the busy flag. smo_tile
       gets 0.475 T on its write port, which leaves smo_seq 0.15 T there
   * - smo_wr_dma
     - ``sinr_wr_rpt_valid``, ``jobq_wr_cpl_valid``, ``idft_wr_grid_valid`` and ``prec_wr_grid_valid`` (and the
       report payload) to the readies of all four (up to 260 ps)
     - window at least 0.2 T. The valids leave registers in 0.3 T, smo_wr_dma has 0.7 T behind them, and the
       readies' receivers 0.425 T (smo_prec 0.5 T)
   * - smo_tile
     - ``idft_tile_own`` to ``rd_tile_data_ready``, one gate
     - window 0.1 T, smo_idft and smo_rd_dma 0.45 T
   * - smo_idft
     - ``jobq_idft_cmd*``, ``sinr_idft_scal*`` and ``rd_idft_beat*`` to its three readies (up to 150 ps)
     - window 0.15 T, smo_jobq, smo_sinr and smo_rd_dma 0.425 T
   * - smo_idft
     - ``cmac_idft_res`` and ``rd_idft_beat*`` to the tile's write port
     - removed: the tile write leaves registers (:doc:`units/idft`)
   * - smo_rd_dma
     - ``jobq_rd_cmd`` (slot and end-of-job flag) to ``jobq_rd_cmd_ready``, the drop of a failed slot's commands
     - window 0.1 T. smo_jobq sends the command by 0.3 T and has 0.6 T behind the ready
   * - smo_rd_dma
     - ``jobq_rd_ctl_req_valid`` to ``idft_rd_scr_req_ready``: the scratch ready followed the issue side's ready,
       which gives way to a control read
     - removed: the scratch ready waits for an empty request register (:doc:`units/rd_dma`)
   * - smo_jobq
     - ``s_axil_rready`` to ``s_axil_arready``, one gate, on the bus outside smo_top
     - window 0.1 T, and the bus is given 0.45 T on each side

smo_cmac, smo_demap, smo_ldl, smo_ssor and smo_prec have no path from an input to an output.

What the budgets do not cover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The wires between units are not laid out, and the budgets give them no share. The only room they have is the
  uncertainty counted on both sides of a join (50 ps on setup).
* L is the fast corner's figure, applied at both corners. At WC the trees are 70 to 150 ps slower, so each unit's
  inputs get that much more time at WC and its outputs that much less. A join is still covered when the receiver's
  tree gains no more than 50 ps over the driver's between the corners, and the spread of 70 to 150 ps allows up
  to 80 ps, so up to 30 ps of a WC join is not checked. The sign-off report prints setup from the inputs beside
  both latencies.
* A unit with no figure (smo_stat_mux) has L = 0, while its own tree in layout still delays its registers. Its
  inputs' setup and its outputs' hold are then checked too leniently by that latency, and its inputs' hold and
  outputs' setup too strictly. smo_stat_mux has two registers, whose tree has 9.3 ps at BC.
* Hold counts the uncertainty once per join, in the receiver's check, and the driver proves only that its output
  changes no earlier than its own edge. A receiver whose tree at BC is faster than its figure L therefore sees its
  inputs as launched later than they are, by the difference (up to about 20 ps between runs, :doc:`known_issues`).
* The AXI4 and AXI4-Lite ports of smo_top are budgeted as if the outside were a unit of this scheme. Nothing
  checks that the system around smo_top keeps to it.

Equivalence
-----------

The last step of ``make pnr`` proves the routed netlist (``6_final.v``) equal to the unit's RTL, and ``make
pnr-eq UNIT=<unit>`` runs that check alone. The check is in the default mode, which leaves every register's start
state free, so reset values rest on simulation (``tools/README.rst``). Every routed netlist of the table of record
is proved, smo_ldl's with its reset stage cut out as below. The whole top, which has no routed counterpart, has no
proof.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Netlist
     - Result
     - Make target, commit
   * - smo_top, synthesized
     - no answer, stopped for memory (:doc:`known_issues`)
     - ``make eq``

smo_ldl's synthesized netlists are proved on the RTL of d48e022 with the check of 9d563c1, which cuts the
unit's local reset stage out as a black box and proves its flop in a job of its own (``tools/README.rst``,
"Reset stages"). Both jobs passed with two threads:

=========================================  ========  ================  ==========  ==========
Make target                                Cells     Result            Wall time   Memory
=========================================  ========  ================  ==========  ==========
``make eq UNIT=smo_ldl``                   150,179   proved (exit 0)   417 s       5.8 GB
``make eq UNIT=smo_ldl BUILD=precoder``    157,552   proved (exit 0)   214 s       4.8 GB
=========================================  ========  ================  ==========  ==========

The memory is the checker's own peak, and the stage's job took about 2 s of each time. The box is compared at
its pins alone, so the main job holds whatever the stage puts out, and the stage's job proves what it does put
out.

The routed netlists of smo_ldl's rows in the table of record are proved with the cut in the same way (200 s at
5.8 GB and 212 s at 4.6 GB, ``make pnr UNIT=smo_ldl`` and ``BUILD=precoder`` on 300bfe7). The layout's tie cells
that carry the flop's name stay in the netlist and go into the stage's job with the flop.

smo_idft's synthesized netlist is proved on the RTL of 7b639b6, whose symbol counters no longer read past the
end of the panel scale arrays. On the RTL before it those reads gave x in the reference, and in a check stopped
after eight minutes the induction step kept failing on the registers that they load (``sigma_q`` and
``fill_align_q``). The check below ran with two threads on the default wall budget:

=========================================  ========  ================  ==========  ==========
Make target                                Cells     Result            Wall time   Memory
=========================================  ========  ================  ==========  ==========
``make eq UNIT=smo_idft``                  341,572   proved (exit 0)   559 s       12.0 GB
=========================================  ========  ================  ==========  ==========

Its routed netlist, of the layout on c51e90e, is proved by the check of that ``make pnr UNIT=smo_idft`` run (245 s
at 13.8 GB, eight threads).

Gate-level runs
---------------

``make gate`` runs short top-level tests on the synthesized netlist of ``make synth`` from unknown values, without
timing (``dv/gate/README.rst``). The runs below were made on c12b8fa with ``make gate`` and ``make gate
BUILD=precoder``, on the netlists that ``make synth`` and ``make synth BUILD=precoder`` wrote from the same commit,
so transform precoding is in both. Every test passed and ran for the same number of cycles as its RTL run (``make
test T=<RTL test>`` on the same commit and seeds), with each job completed in the same cycle. No valid, ready or
interrupt output was unknown at any clock edge from the first reset on. The checker looked at every cycle of a run
but the first, 4 of them in reset.

=====================================================  ========  ========  ==================  ==================
Test (RTL test)                                        Build     Gate run  Cycles, gate / RTL  Job entries seen
                                                                                               at cycle
=====================================================  ========  ========  ==================  ==================
``smoke`` (``top_smoke``)                              uplink    47 s      4,898 / 4,898       4,093
``ssor_smoke`` (``top_ssor_smoke``)                    uplink    86 s      11,655 / 11,655     8,347 and 11,111
``smoke`` (``top_smoke_precoder``)                     precoder  32 s      5,024 / 5,024       4,236
``ssor_smoke`` (``top_ssor_smoke_precoder``)           precoder  93 s      11,322 / 11,322     8,186 and 10,837
``precoder_smoke`` (``top_precoder_smoke``)            precoder  29 s      4,737 / 4,737       4,006
=====================================================  ========  ========  ==================  ==================

``make gate-unit`` runs a unit's own tests on the routed netlist of ``make pnr`` in the same way, with the
register-file macros on their RTL models. It was run on smo_prec and on both builds of smo_tile, on layouts made
before those of the table of record and recorded at a2f0c7f. Every test passed, ended on the same cycle with the
same closing figures as its RTL run, and kept every valid, ready, credit and end-of-job output known from the
first reset on.

=========  ========  ======  =====  =============  ===========  ===============================================
Unit       Build     Cells   Tests  Cycles         Time a test  Make target
=========  ========  ======  =====  =============  ===========  ===============================================
smo_prec   precoder  12,601  11     3,252-65,287   3-6 s        ``make gate-unit UNIT=smo_prec BUILD=precoder``
smo_tile   uplink    49,866  6      7,792-43,735   2-5 s        ``make gate-unit UNIT=smo_tile``
smo_tile   precoder  46,330  4      7,718-30,394   2-3 s        ``make gate-unit UNIT=smo_tile BUILD=precoder``
=========  ========  ======  =====  =============  ===========  ===============================================

CI run time
-----------

``make ci`` runs its six steps side by side under one ``make -j``, and the mutants start once the tests have
given their results. On a clean clone with an empty HOME, on 8 cores with no other job, ``.ci/run`` took 2,643 s
(44 minutes 3 seconds) on 71c2d85, past the requirements' 40 minutes, and every step passed: 864 tests passed, 0
failed and 48 known to fail, coverage 97.7% of lines, 96.3% of branches and 225 of 225 bins, formal ``16 passed, 0
failed``, and mutants ``106 passed, 0 failed`` (90 killed, 16 proved equivalent, 2 waived). Its steps, in seconds
from the start of ``make ci``:

=========  =====  =====  ===========
Step       Start  End    CPU-seconds
=========  =====  =====  ===========
lint       0      56     89
elab       0      3      5
test       0      2,471  14,016
coverage   0      1,100  2,165
formal     0      901    3,338
mutants    2,471  2,625  978
=========  =====  =====  ===========

The run on cd48e9d took 1,762 s with 8,336 CPU-seconds of tests. The 878 tests that both runs share took 44% more
time each on this run, and a model-only test took 10.2 s alone on an idle machine against the 8.1 s it took in
the full run of 747d65c, so this machine runs the same work about a third slower. The 34 tests added since
(``top_tp_plan_*``) took 1,032 s of it.
