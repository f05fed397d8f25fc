Sign-off
========

This document holds the figures that a release is signed off on: every target with its measured figure, the area
of every unit, the layout of every unit at both corners, the equivalence proofs and the gate-level runs. Each figure names
the make target that measured it and, where the run was made on an earlier commit, that commit. The README keeps
the headline figures, and :doc:`known_issues` lists every miss.

Targets and results
-------------------

Every target of the requirements and the specification with its measured figure. The full-slot figures are against
the test memory of :doc:`interface` (read and write-response latency uniform from 240 to 720 cycles).

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Measured by
   * - Full-slot job, one 8-layer UE, 256-QAM, doorbell to interrupt
     - at most 220,000 cycles
     - 199,771 cycles
     - ``make test T=top_full_slot_one_ue``
   * - Same job as eight 1-layer UEs
     - at most 220,000 cycles
     - 210,340 cycles
     - ``make test T=top_full_slot_eight_ues``
   * - Array busy during the full-slot job
     - at least 65%
     - 96.8% (one UE), 91.9% (eight UEs), PERF_ARRAY over the job's cycles
     - ``make test T=top_full_slot_one_ue``, ``make test T=top_full_slot_eight_ues``
   * - Reported per-layer SINR against double-precision MMSE, 0 to 30 dB, i.i.d. and rho 0.7
     - within 0.25 dB
     - within 0.0005 dB
     - ``make test T='top_case_accuracy_*'``
   * - Effective SINR of QPSK layers measured from the LLRs, 0 to 30 dB after equalization, both channel models
     - within 0.25 dB
     - within 0.082 dB
     - ``make test T='top_case_effective_sinr_*'``
   * - Eight layers of one PRB spread over 0 to 30 dB, SINR the weights deliver against double-precision MMSE
     - within 0.25 dB
     - 0.001 dB (i.i.d.), 0.002 dB (rho 0.7)
     - ``make test T='top_case_layer_spread_*0to30db'``
   * - The same spread at rho 0.7 beside one port 20 dB or 40 dB louder in noise, exact and SSOR
     - the mode's target
     - 0.001 dB exact, 0.012 dB SSOR
     - ``make test T='top_case_*layer_spread_corr07_loud_port_*'``
   * - One layer of each modulation per PRB with kmin above 0, LLRs against the reference model
     - bit-exact, within 0.25 dB
     - bit-exact, met
     - ``make test T='top_case_single_layer_each_modulation*'``
   * - Two 4-layer UEs 20 dB apart; a 1-layer QPSK group beside an 8-layer 256-QAM group 25 dB apart
     - within 0.25 dB
     - met
     - ``make test T='top_case_two_ues_20db_apart*,top_case_groups_25db_apart*'``
   * - A dead port (zero samples, zero variance) beside 31 ports, delivered SINR, exact and SSOR, 0 to 30 dB
     - within 0.25 dB
     - worst 0.109 dB over 300 PRBs a point
     - ``make test T=gen_noise_floor_dead_port``
   * - One port 36 dB louder in noise, one port 10 dB quieter, exact and SSOR
     - the mode's target
     - met
     - ``make test T='top_case_noise_*,top_case_ssor_noise_*'``
   * - SSOR, two sweeps, per-layer SINR (reported and delivered by the weights) against double-precision MMSE, 0 to 30 dB, both channel models
     - within 1 dB of exact mode
     - within 0.023 dB of MMSE (exact mode is within 0.0005 dB)
     - ``make test T='top_case_ssor_accuracy_*'``
   * - SSOR with one and four sweeps, omega 0.5 to 1.5
     - within 1 dB of exact mode
     - within 0.017 dB of MMSE
     - ``make test T='top_case_ssor_sweeps*'``
   * - 273 PRBs, one 8-layer UE, 256-QAM, 2 data symbols: exact / SSOR
     - SSOR not slower than exact
     - 173,899 / 393,561 cycles (missed)
     - ``make test T=top_ssor_speed_2sym``
   * - The same job with 4 data symbols: exact / SSOR
     - measured
     - 174,016 / 384,179 cycles
     - ``make test T=top_ssor_speed_4sym``
   * - An exact job behind a 4-symbol SSOR job in the other slot
     - measured
     - done at 552,160 cycles, against 171,904 alone
     - ``make test T=top_ssor_pair_4sym``
   * - smo_ssor state
     - at most 6 KiB of flops, in arrays of at most 4,096 bits
     - 39,982 bits by the RTL count (``doc/units/ssor.rst``), 37,343 registers
     - the count by reading, ``make synth UNIT=smo_ssor`` for the registers
   * - smo_ssor area
     - at most half of smo_cmac's (24,938 um2)
     - 27,931 um2 (missed)
     - ``make synth UNIT=smo_ssor``
   * - Full-slot precoding job, 273 PRBs, one 8-layer group, 14 symbols, doorbell to interrupt
     - at most 240,000 cycles
     - 231,390 cycles, array busy 91.6%
     - ``make test T=top_precoder_full_slot``
   * - Same job as eight 1-layer UEs
     - at most 240,000 cycles
     - 231,881 cycles, array busy 91.4%
     - ``make test T=top_precoder_full_slot_eight_ues``
   * - Precoding: per-layer SINR at each UE from the output grid against double-precision RZF, 0 to 30 dB, i.i.d. and rho 0.7
     - within 0.25 dB
     - within 0.0053 dB, grid bit-exact with the model
     - ``make test T='top_case_precoder_accuracy_*'``
   * - Precoding with the UEs' channel gains spread over 30 dB, SINR at each UE against double-precision RZF
     - within 0.25 dB
     - 0.0026 dB (i.i.d.), 0.0035 dB (rho 0.7)
     - ``make test T='top_case_precoder_ue_gain_spread_*'``
   * - Precoding to eight UEs whose column shifts run from 0 to 15
     - within 0.25 dB
     - 0.0023 dB
     - ``make test T=top_case_precoder_ue_column_shifts_0to15``
   * - SRAM of the uplink build
     - at most 32 KiB
     - 29.445 KiB: 42 fakeregfile_64x64 and 47 fakeregfile_32x46 (release 1.0.1's 28.547 KiB and smo_seq's five
       fakeregfile_32x46)
     - ``make synth`` on dad201c
   * - Real 16x16 multipliers in the array
     - exactly 256
     - 256, each built as a 16x8 and a 16x9 partial product (the factorization unit adds 38 of 24x12)
     - ``make synth`` on dad201c
   * - Multipliers of the precoder build
     - equal to the uplink build's
     - 256 pairs and 38 of 24x12, the same as the uplink build
     - ``make synth BUILD=precoder`` on dad201c
   * - SRAM of the precoder build
     - reported beside the uplink build's
     - 33.445 KiB: 47 fakeregfile_32x46 and 50 fakeregfile_64x64, the uplink build's plus smo_prec's grid staging
     - ``make synth BUILD=precoder`` on dad201c
   * - Line, branch and functional coverage, from top-level tests of both builds
     - 90% each, and every cover bin of ``doc/test_plan.rst``
     - 97.7% of lines (8,872 of 9,085), 96.4% of branches (4,677 of 4,853), 225 of 225 bins
     - ``make coverage`` in ``.ci/run`` on 89c2174
   * - Worst setup slack at 480 MHz, slow corner, synthesis only, uplink build
     - no negative slack after layout
     - -69 ps by the synthesis layout estimate, -444 ps unbuffered under ideal clocks
     - ``make synth`` on a06d284
   * - The same, synthesis only, precoder build
     - no negative slack after layout
     - -71 ps by the synthesis layout estimate, -456 ps unbuffered under ideal clocks
     - ``make synth BUILD=precoder`` on a06d284
   * - Layout of each unit at 480 MHz: setup and hold at the slow and fast corners, every net routed, no router DRC or antenna violation (table below)
     - no negative slack, no violation
     - met by every unit in both builds but smo_idft, which is not laid out (misses 480 MHz in synthesis, listed in :doc:`known_issues`)
     - ``make pnr UNIT=<unit>`` (``BUILD=precoder``)

Area by unit
------------

Cell and macro area of each unit synthesized alone at the slow corner, and its share of all the units of the same
build. smo_ldl, smo_ssor and smo_jobq were synthesized on the RTL of release 1.0.1 (the banked register file of
smo_ldl, the cap on lambda, RELEASE_PATCH), and smo_seq on its RTL with the column shifts. The other rows were run
by ``make synth-units`` or alone on RTL that has not changed since. smo_ssor's RTL of release 1.0 synthesized again
beside the cap gave 28,047 um2 against the 27,931 of its earlier run, so differences of that size come from the run,
not the RTL. The units of this tree, smo_idft among them, are in the README's area table. The whole top comes to
250,211 um2 (uplink) and 255,389 um2 (precoder build), ``make synth`` and ``make synth BUILD=precoder`` on a06d284,
of which smo_idft alone is some 75,000 um2. Its netlist is flat, so the report gives no area by unit. The units
alone leave out the top's own logic and the optimization across unit boundaries. Banking smo_ldl's register file
took it from 32,722 um2 to 21,913 um2 (uplink) and from 32,969 um2 to 22,154 um2 (precoder build). smo_ssor, now the
second largest unit, stays above the specification's limit of half the array's area (:doc:`known_issues`).

.. list-table::
   :header-rows: 1

   * - Unit
     - Uplink build (um2, share)
     - Precoder build (um2, share)
     - Measured by
   * - smo_cmac
     - 49,877 (30.6%)
     - 49,694 (29.7%)
     - ``make synth UNIT=smo_cmac``, ``make synth UNIT=smo_cmac BUILD=precoder``
   * - smo_ssor
     - 28,025 (17.2%)
     - 28,025 (16.7%)
     - ``make synth UNIT=smo_ssor`` (no ``PRECODER`` parameter, the same in both builds)
   * - smo_ldl
     - 21,913 (13.5%)
     - 22,154 (13.2%)
     - ``make synth UNIT=smo_ldl``, ``make synth UNIT=smo_ldl BUILD=precoder``
   * - smo_rd_dma
     - 14,351 (8.8%)
     - 14,354 (8.6%)
     - ``make synth UNIT=smo_rd_dma``, ``make synth UNIT=smo_rd_dma BUILD=precoder``
   * - smo_jobq
     - 10,222 (6.3%)
     - 10,342 (6.2%)
     - ``make synth UNIT=smo_jobq``, ``make synth UNIT=smo_jobq BUILD=precoder``
   * - smo_seq
     - 10,070 (6.2%)
     - 11,184 (6.7%)
     - ``make synth UNIT=smo_seq``, ``make synth UNIT=smo_seq BUILD=precoder``
   * - smo_sinr
     - 9,123 (5.6%)
     - 9,123 (5.5%)
     - ``make synth UNIT=smo_sinr`` (no ``PRECODER`` parameter, the same in both builds)
   * - smo_wr_dma
     - 8,434 (5.2%)
     - 8,471 (5.1%)
     - ``make synth UNIT=smo_wr_dma``, ``make synth UNIT=smo_wr_dma BUILD=precoder``
   * - smo_tile
     - 6,836 (4.2%)
     - 6,842 (4.1%)
     - ``make synth UNIT=smo_tile``, ``make synth UNIT=smo_tile BUILD=precoder``
   * - smo_demap
     - 4,014 (2.5%)
     - 4,014 (2.4%)
     - ``make synth UNIT=smo_demap`` (no ``PRECODER`` parameter, the same in both builds)
   * - smo_prec
     - not in this build
     - 3,145 (1.9%)
     - ``make synth UNIT=smo_prec``
   * - smo_stat_mux
     - 15 (under 0.1%)
     - 15 (under 0.1%)
     - ``make synth UNIT=smo_stat_mux`` (no ``PRECODER`` parameter, the same in both builds)
   * - All units
     - 162,880 (100%)
     - 167,363 (100%)
     - the sum of the rows above

The column shifts changed three units. Before them (the specification's commit 67febaf, synthesized again for
this comparison) and after:

.. list-table::
   :header-rows: 1

   * - Unit
     - Uplink, before / after (um2)
     - Precoder build, before / after (um2)
     - Measured by
   * - smo_seq
     - 9,845 / 10,070 (+2.3%)
     - 10,872 / 11,184 (+2.9%)
     - ``make synth UNIT=smo_seq`` (``BUILD=precoder``)
   * - smo_ldl
     - 32,733 / 32,655
     - 33,109 / 32,969
     - ``make synth UNIT=smo_ldl`` (``BUILD=precoder``)
   * - smo_ssor
     - 28,897 / 27,931 (-3.3%)
     - the same
     - ``make synth UNIT=smo_ssor``

smo_seq grew by a shifter on one operand bus and eight 4-bit shifts per channel buffer. smo_ldl lost a little with
its rounding stage rebuilt around the shifted exponents. smo_ssor gave up area in its readout beside the change.

Layout
------

The uplink top holds about 1.33 million cells, far past the 40,000 up to which a block is laid out whole, so
``make pnr`` lays out the units one at a time, each from its own netlist of ``make synth UNIT=...``, with one flow
configuration (``syn/config.mk``) and the synthesis constraints (``syn/smo.sdc``: 480 MHz, 50 ps uncertainty and
the port budgets below). Up to 07f6cfb the budgets were 30% of the period for the maximum input and output delays,
and 5% (inputs) and 2% (outputs) for the minimum, and the rows of the layout table before those marked
"half-period budgets" are under them. The core of every unit is sized
for 50% utilization of the synthesized area (the flow has no default). smo_ldl once needed a core for 30% and a
placement density of 0.45, because at 50% its global routing asked for 89% of every layer's tracks and found 78%
of the die over capacity. The cause was the operand network of its register file (:doc:`ldl`, "Wiring of the
factorization unit"). With the register file banked by lane it is laid out on the same configuration as every
other unit, and that override is gone. The register files are placed as macros.

A unit with many ports for its area can need more die edge for its pins than that core gives, so the floorplan
sizes such a core for the pins instead. ``syn/core_for_pins.tcl`` runs before the floorplan and counts the unit's
signal ports and its cell and macro area as the floorplan does. It gives every pin one track of the pin layers (M4
on the left and right edges, M5 on the top and bottom, both at 0.048 um) and keeps the pin placer's corner
clearance of 15 tracks, plus one, free at each end of an edge. Where the core this needs is wider than the one for
50%, it lowers the utilization until the two are equal. Of the units laid out so far, only smo_seq's uplink build
needs it. Its 12,189 ports ask for a core 143.82 um wide, where 50% of its 9,342 um2 gives 136.69 um, so it is
laid out at 45.16% (12,200 pin places for 12,189 pins). Every other unit keeps 50%, as the table shows, so its
layout stands as it was made. The widths are those that the script prints in ``make pnr UNIT=smo_seq``
(``BUILD=precoder``), and for the other units those of the same script read alone on the floorplan input
(``1_synth.odb``) of each unit's latest layout run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Ports
     - Core width for 50% of the area (um)
     - Core width for the pins (um)
     - Utilization
   * - smo_cmac
     - 2,616
     - 313.78
     - 28.93
     - 50
   * - smo_ssor
     - 4,510
     - 236.76
     - 51.66
     - 50
   * - smo_ldl
     - 2,726
     - 209.11
     - 30.25
     - 50
   * - smo_sinr
     - 1,962
     - 169.97
     - 21.08
     - 50
   * - smo_wr_dma, uplink / precoder build
     - 4,427
     - 163.82 / 164.34
     - 50.67
     - 50
   * - smo_jobq
     - 4,695
     - 157.78
     - 53.89
     - 50
   * - smo_tile, uplink / precoder build
     - 6,316
     - 128.90 / 129.20
     - 73.33
     - 50
   * - smo_demap
     - 501
     - 98.72
     - 3.56
     - 50
   * - smo_prec, precoder build
     - 3,023
     - 79.81
     - 33.82
     - 50
   * - smo_stat_mux
     - 455
     - 6.22
     - 3.01
     - 50
   * - smo_seq, precoder build
     - 12,189
     - 144.19
     - 143.82
     - 50
   * - smo_seq
     - 12,189
     - 136.69
     - 143.82
     - 45.16

smo_seq's precoder build has 1,053 um2 more cells than its uplink build, which is just enough for its pins at 50%.

Timing is signed off on extracted parasitics at the slow corner (WC: SS libraries, 0.63 V, 100 C) and the fast
corner (BC: FF libraries, 0.77 V, 25 C), both for setup and for hold, and rst_n is timed (recovery and removal)
from the clock tree on, once placement has buffered it. The wiring between the units and smo_top's own reset
synchronizer are not laid out. The tools that run the flow are listed in ``tools/README.rst``.

The port delays of a unit also count the clock latency of the registers beside it on the same tree, because a
neighbouring unit's register launches and captures as late as the unit's own. The figure is the mean latency at
the unit's registers at the fast corner, taken from the unit's own clock-tree report (``make pnr-latency
UNIT=...``, ``4_clock_latency.rpt``), and ``syn/smo.sdc`` states it per unit with the reason. It is added to the
minimum and maximum input delays and taken off the output delays alike. The slow corner's latency is 70 to 150 ps
larger, so inputs are timed at WC as launched that much early, and the sign-off report prints setup from the inputs
beside both latencies (:doc:`known_issues` lists the one unit whose input margin is smaller than that difference).
Every hold repair of the flow times both corners. The last one works on global-route estimates, and on one unit
routing took 6.6 ps of hold back at BC after that repair had met it by 0.1 ps, so hold is repaired to a margin of
10 ps (``HOLD_SLACK_MARGIN``).

The repair after the clock tree (``syn/hold_first.tcl``) may add hold buffers up to half the cell count. At the
repair's default of a fifth, smo_seq ran out of buffers with some 10,000 ends still short of hold, because most of
its registers are short hops between its own stages. The cap only matters where a repair reaches it. Of the
standing layouts, that repair reached a fifth in smo_tile and smo_prec of the precoder build and in smo_rd_dma, and
those were laid out again on this configuration.

Sign-off of release 1.1
~~~~~~~~~~~~~~~~~~~~~~~

This is the table of record. Each row is the latest layout of the unit, timed against ``syn/smo.sdc`` as it stands
(56f933e). Where the layout run was made under earlier constraints, ``make pnr-sta UNIT=<unit>`` (``BUILD=precoder``)
timed the routed database again, and nothing was placed, routed or extracted again; otherwise the figures are those
of ``make pnr UNIT=<unit>`` itself. "Layout run" is the commit of the run, and its row in the history tables below
gives its core, cells, power and run time. Slacks are the worst over all endpoints, and setup at BC is met by every
row. Routing, DRC and antenna counts and the equivalence check of the routed netlist are those of the layout run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Layout run
     - Setup, WC (ps)
     - Hold, BC (ps)
     - Hold, WC (ps)
     - Routed, DRC, antennas
     - Routed netlist equal to RTL
     - Timed by
   * - smo_cmac
     - 16f4a29
     - +27.1
     - +7.2
     - +30.2
     - all, 0, 0
     - proved
     - ``make pnr-sta``
   * - smo_cmac, precoder build
     - 31f87f1
     - +31.3
     - +5.1
     - +50.7
     - all, 0, 0
     - proved
     - ``make pnr-sta``
   * - smo_ssor
     - dd71337
     - +20.9
     - +6.5
     - +61.4
     - all, 0, 0
     - no answer (two earlier runs of the same RTL proved)
     - ``make pnr-sta``
   * - smo_ldl
     - ca7e05d
     - +105.5
     - +4.5
     - +43.2
     - all, 0, 0
     - no answer
     - ``make pnr-sta``
   * - smo_ldl, precoder build
     - 31f87f1
     - +29.2
     - +3.2
     - +49.9
     - all, 0, 0
     - no answer
     - ``make pnr-sta``
   * - smo_seq
     - bbc96a8
     - +44.7
     - +5.2
     - +28.3
     - all, 0, 0
     - proved
     - ``make pnr-sta``
   * - smo_seq, precoder build
     - 8212ed9
     - +7.8
     - +7.3
     - +24.0
     - all, 0, 0
     - proved
     - ``make pnr-sta``
   * - smo_rd_dma
     - 5defa48
     - +76.0
     - +1.2
     - +43.2
     - all, 0, 0
     - proved
     - ``make pnr``
   * - smo_rd_dma, precoder build
     - 5defa48
     - +78.7
     - +7.4
     - +34.7
     - all, 0, 0
     - proved
     - ``make pnr``
   * - smo_jobq
     - 3cec637
     - +108.4
     - +5.8
     - +32.6
     - all, 0, 0
     - proved
     - ``make pnr``
   * - smo_jobq, precoder build
     - 3cec637
     - +104.8
     - +5.7
     - +37.6
     - all, 0, 0
     - proved
     - ``make pnr``
   * - smo_sinr
     - a985369
     - +13.7
     - +8.0
     - +50.6
     - all, 0, 0
     - proved
     - ``make pnr-sta``
   * - smo_wr_dma
     - e419d33
     - +174.4
     - +7.3
     - +28.6
     - all, 0, 0
     - proved
     - ``make pnr-sta``
   * - smo_wr_dma, precoder build
     - 06aa3be
     - +138.2
     - +4.5
     - +36.9
     - all, 0, 0
     - proved
     - ``make pnr-sta``
   * - smo_tile
     - a985369
     - +17.1
     - +3.7
     - +35.6
     - all, 0, 0
     - proved
     - ``make pnr-sta``
   * - smo_tile, precoder build
     - bbc96a8
     - +54.4
     - +5.9
     - +25.4
     - all, 0, 0
     - proved
     - ``make pnr``
   * - smo_demap
     - 7084384
     - +93.7
     - +8.6
     - +37.5
     - all, 0, 0
     - proved
     - ``make pnr-sta``
   * - smo_prec, precoder build
     - 8212ed9
     - +180.7
     - +3.7
     - +17.2
     - all, 0, 0
     - proved
     - ``make pnr``
   * - smo_stat_mux
     - a985369
     - +3.9
     - +10.3
     - +32.1
     - all, 0, 0
     - proved
     - ``make pnr-sta``
   * - smo_idft
     - not laid out
     -
     -
     -
     -
     -
     - misses 480 MHz in synthesis (-38 ps by the layout estimate, -431 ps under ideal clocks, ``make synth
       UNIT=smo_idft`` on a06d284)

Every unit but smo_idft meets setup and hold at both corners, with every net routed and no DRC or antenna
violation. smo_cmac and smo_ssor meet because 0c92c42 moved time on six joins to them from neighbours with
time to spare, and every join still adds up to the period ("Paths that cross a unit"). Under the windows before it,
smo_cmac missed setup at WC by 25.0 ps (uplink) and 20.7 ps (precoder build) from ``seq_cmac_op``, and smo_ssor by
50.0 ps from ``seq_ssor_gram``. smo_seq's two rows come from its second attempt on its core for the pins, with the
hold repair's larger cap. The first, under the default cap, missed hold at BC by 30.7 ps (uplink) and 4.8 ps
(precoder build). Three routed netlists are not proved equal to their RTL (:doc:`known_issues`).

The table below it ("Routed units under the hold budget of 188a63e") and the layout tables that follow are the
history of each run under the constraints of its day.

Port budgets
~~~~~~~~~~~~

Release 1.1 has no whole-top synthesis or timing (:doc:`known_issues`), so a path from one unit's register to
another's is timed only by the two units' own checks against their port delays. The budgets are therefore
complementary: on every join the driving unit and the receiving unit share the period, and what the receiver
assumes about an input is exactly what the driver proves about its output. With the period T
(2,083 ps) and the unit's latency figure L, every data port gets:

=================  =============  ============================================================================
Delay              Value          What it means
=================  =============  ============================================================================
input, maximum     T/2 + L        the driving unit used at most half the period from its edge
output, maximum    T/2 - L        the receiving unit needs at most half the period to its register
input, minimum     L              an input may change from the neighbour's clock edge on
output, minimum    0.02 T - L     an output holds until about 8 ps after the unit's own clock edge
=================  =============  ============================================================================

Both checks also take the 50 ps uncertainty. For setup, a register-to-register join is checked as at most
T/2 - 50 ps in the driver and T/2 - 50 ps in the receiver, so the whole path fits T with the uncertainty counted
twice. For hold, the receiver shows that its registers hold, with the uncertainty, for an input that changes right
at the driver's edge, and the driver shows that its output changes no earlier than that edge (about 8 ps after
it, with the uncertainty against its 2% minimum output delay). A direct join is therefore checked against hold
plus the uncertainty once. The first complementary budgets (07f6cfb) set the minimum output delay to -L, which
counted the uncertainty on the driver's side as well and asked every registered output and every path through a
unit to hold 50 ps past the edge. For example, ``ldl_sinr_rsp`` leaves a register in smo_ldl and is registered again at the
input of smo_sinr. Under the old budgets (inputs at 5% of the period plus L, outputs at 2% less L) smo_sinr took
that input as changing 104 ps after the edge while smo_ldl only proved its bare clock-to-Q, so about 96 ps of hold
went unchecked. Now smo_sinr must hold for an input that changes at the edge.

L counts for the neighbouring register on the same tree. It cancels in each unit's own check as long as the
unit's tree in layout has the latency of its figure, which holds at BC, where the figure is measured.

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
     - window 0.1 T; the senders (from registers) 0.25 T, the receivers 0.65 T
   * - smo_sinr
     - ``demap_sinr_evm.eoj`` to ``demap_sinr_evm_ready``
     - removed: the ready does not look at the item
   * - smo_sinr
     - ``jobq_sinr_cfg.slot`` to ``jobq_sinr_cfg_ready``, one 2:1 mux of the slots' report flags
     - window 0.1 T; smo_jobq 0.45 T on both ports
   * - smo_seq
     - the array grant: ``ssor_seq_op*``, ``idft_seq_op`` and ``idft_seq_busy`` to ``seq_cmac_op``,
       ``seq_ssor_op_ready``, ``seq_idft_op_ready`` and ``seq_jobq_array_busy``; ``tile_seq_iq*`` to
       ``tile_seq_iq_ready``; ``idft_seq_sample*`` and ``seq_demap_ready`` to ``seq_demap*`` and
       ``seq_idft_sample_ready``; ``idft_seq_done`` to ``seq_idft_done_ready``; ``ldl_seq_whiten`` to
       ``ldl_seq_whiten_ready``; ``cmac_seq_res`` to ``seq_tile_chan_wr_*`` (up to 370 ps)
     - window at least 0.2 T; the neighbours 0.375 T on those ports, with these exceptions: smo_ssor's and
       smo_idft's requests leave registers by 0.2 T (smo_idft's busy by 0.15 T), smo_ssor gets 0.55 T behind its
       grant and smo_jobq 0.6 T behind the busy flag, and smo_tile gets 0.475 T on its write port (0.15 T in
       smo_seq)
   * - smo_wr_dma
     - ``sinr_wr_rpt_valid``, ``jobq_wr_cpl_valid``, ``idft_wr_grid_valid`` and ``prec_wr_grid_valid`` (and the
       report payload) to the readies of all four (up to 260 ps)
     - window at least 0.2 T; the valids leave registers in 0.3 T, smo_wr_dma has 0.7 T behind them, and the
       readies' receivers 0.425 T (smo_prec 0.5 T)
   * - smo_tile
     - ``idft_tile_own`` to ``rd_tile_data_ready``, one gate
     - window 0.1 T; smo_idft and smo_rd_dma 0.45 T
   * - smo_idft
     - ``jobq_idft_cmd*``, ``sinr_idft_scal*`` and ``rd_idft_beat*`` to its three readies (up to 150 ps)
     - window 0.15 T; smo_jobq, smo_sinr and smo_rd_dma 0.425 T
   * - smo_idft
     - ``cmac_idft_res`` and ``rd_idft_beat*`` to the tile's write port
     - removed: the tile write leaves registers (:doc:`units/idft`)
   * - smo_rd_dma
     - ``jobq_rd_cmd`` (slot and end-of-job flag) to ``jobq_rd_cmd_ready``, the drop of a failed slot's commands
     - window 0.1 T; smo_jobq sends the command by 0.3 T and has 0.6 T behind the ready
   * - smo_rd_dma
     - ``jobq_rd_ctl_req_valid`` to ``idft_rd_scr_req_ready``: the scratch ready followed the issue side's ready,
       which gives way to a control read (-90.7 ps)
     - removed: the scratch ready waits for an empty request register (:doc:`units/rd_dma`)
   * - smo_jobq
     - ``s_axil_rready`` to ``s_axil_arready``, one gate, on the bus outside smo_top
     - window 0.1 T; the bus is given 0.45 T on each side

smo_cmac, smo_demap, smo_ldl, smo_ssor and smo_prec have no path from an input to an output.

What the budgets do not cover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The wires between units are not laid out, and the budgets give them no share. The only room they have is the
  uncertainty counted on both sides of a join (50 ps on setup).
* L is the fast corner's figure, applied at both corners. At WC the trees are 70 to 150 ps slower, so each unit's
  inputs get that much more time at WC and its outputs that much less. A join is still covered when the receiver's
  tree gains no more than 50 ps over the driver's between the corners, and the spread of 70 to 150 ps allows up
  to 80 ps, so up to 30 ps of a WC join is not checked.
* A unit with no figure (smo_stat_mux, smo_idft) has L = 0, while its own tree in layout still delays its
  registers. Its inputs' setup and its outputs' hold are then checked too leniently by that latency, and its
  inputs' hold and outputs' setup too strictly. The figures come from ``make pnr-latency UNIT=...``, which has
  not been run for these units. smo_stat_mux has two registers, whose tree has 9.2 ps at BC.
* Hold counts the uncertainty once per join, in the receiver's check, and the driver proves only that its output
  changes no earlier than its own edge. A receiver whose tree at BC is faster than its figure L therefore sees its
  inputs as launched later than they are, by the difference (up to about 20 ps between runs, :doc:`known_issues`).
* The AXI4 and AXI4-Lite ports of smo_top are budgeted as if the outside were a unit of this scheme. Nothing
  checks that the system around smo_top keeps to it.

Budgets in synthesis
~~~~~~~~~~~~~~~~~~~~

``make synth UNIT=<unit>`` (``BUILD=precoder`` for the second build) on the RTL of dcb171e and the constraints of
4948e51 gives these figures at the slow corner. Synthesis times the ports under ideal clocks, where the unit's
registers have no latency, so an input path is timed L too early and an output path L too late. Each port
column therefore gives the ideal figure and, after the slash, the figure with L given back (inputs) or taken
off (outputs), which is what the layout at BC sees. The layout estimate is the synthesis tool's own figure for
the whole unit, inner paths included, and paths straight through need no correction. "Into registers" and "from
registers" are the worst paths that start or end at a port; a path through the unit counts only in the last
figure. A unit meets the budgets when the corrected port figures and the path through are not negative.

.. list-table::
   :header-rows: 1
   :widths: 20 9 9 15 15 9 23

   * - Unit
     - Area (um2)
     - Layout estimate (ps)
     - Inputs into registers (ps)
     - Registers to outputs (ps)
     - Straight through (ps)
     - Meets the budgets
   * - smo_cmac
     - 49,251
     - -29
     - -165 / +63
     - +520 / +292
     - none
     - yes
   * - smo_cmac, precoder build
     - 49,489
     - -32
     - -212 / +16
     - +645 / +417
     - none
     - yes
   * - smo_demap
     - 4,880
     - +3
     - +106 (no L)
     - +250 (no L)
     - none
     - yes
   * - smo_jobq (3cec637)
     - 12,467
     - +21
     - -10 / +116
     - +549 / +423
     - +107
     - yes
   * - smo_jobq, precoder build (3cec637)
     - 12,622
     - +13
     - -72 / +54
     - +546 / +420
     - +105
     - yes
   * - smo_ldl
     - 21,864
     - -4
     - -20 / +170
     - +524 / +334
     - none
     - yes
   * - smo_ldl, precoder build
     - 22,706
     - +18
     - -36 / +154
     - +509 / +319
     - none
     - yes
   * - smo_seq
     - 9,243
     - -10
     - -9 / +120
     - +305 / +176
     - +96
     - yes
   * - smo_seq, precoder build
     - 10,308
     - -2
     - +80 / +209
     - +312 / +183
     - +158
     - yes
   * - smo_sinr
     - 14,442
     - -6
     - -66 / +72
     - +442 / +304
     - +86
     - yes
   * - smo_tile
     - 7,716
     - +5
     - -79 / +98
     - +258 / +81
     - +111
     - yes
   * - smo_tile, precoder build
     - 7,755
     - +8
     - -67 / +110
     - +355 / +178
     - +113
     - yes
   * - smo_wr_dma
     - 13,184
     - +20
     - -201 / -65
     - +596 / +460
     - +196
     - no: ``idft_wr_grid_valid`` into ``p1_wait_q``
   * - smo_wr_dma, precoder build
     - 13,217
     - +12
     - -84 / +52
     - +622 / +486
     - +80
     - yes
   * - smo_ssor
     - 28,114
     - +71
     - -130 / +53
     - +401 / +218
     - none
     - yes
   * - smo_stat_mux
     - 19
     - 0
     - +1,258 (no L)
     - none
     - +88
     - yes
   * - smo_prec, precoder build
     - 3,147
     - +4
     - -101 / +29
     - +290 / +160
     - none
     - yes
   * - smo_idft (a06d284)
     - 75,032
     - -38
     - +27 (no L), the written netlist timed again
     - +146 (no L)
     - +72
     - no: misses inside, -431 ps under ideal clocks
   * - smo_rd_dma, on 5defa48
     - 14,995
     - -17
     - -88 / +91
     - +394 / +215
     - +72
     - yes
   * - smo_rd_dma, precoder build, on 5defa48
     - 14,981
     - -12
     - -69 / +110
     - +407 / +228
     - +76
     - yes

smo_sinr grew by 157 um2 (1.1%) with the skid register, the response register and the held end-of-job item, and
smo_stat_mux lost 1 um2. The units' areas move by a few percent from run to run as synthesis trades time for
area under the new port delays, so the area table above is not run again. smo_wr_dma misses by the corrected
figures, but meets by the layout estimate, whose clock tree differs from L. Its layout decides. The smo_jobq rows
were run on 3cec637 under the constraints as they stand. There the array's busy flag is registered on entry,
and the worst input path runs from ``jobq_rd_ctl_req_ready`` into the UE walk (:doc:`units/jobq`, "Synthesis").

Every row below was run under the earlier port budgets (inputs at 30% of the period plus L and outputs at 30%
less L on the maximum, 5% and 2% on the minimum), so none of them covers the joins between units. Each row is one
run of ``make pnr UNIT=<unit>`` (``BUILD=precoder`` where given) under the configuration of
the commit in the last column: 654fc68 is the first configuration, 2a4fa4e adds a second hold repair after the clock
tree (``syn/hold_first.tcl``), aff9743 adds the port latency and 7c3b6ee the 10 ps hold margin; fc2a302 and 7e8a181
only add the latency figures of smo_ssor and smo_seq, 940c314 gives smo_ldl its smaller utilization, and 3b10009
takes that back, so every unit is laid out on one configuration from then on. 07f6cfb brings the half-period
budgets, which change the constraints of every unit, and 7ed01fa gives smo_demap its port latency (105 ps, from
``make pnr-latency UNIT=smo_demap``). 16f4a29 adds the first join windows, which move the budgets of every unit
but smo_prec, and 7084384 takes smo_ssor's latency again (175 ps). a985369 brings the windows of today ("Paths
that cross a unit" above), which move those of smo_jobq, smo_ldl, smo_prec, smo_sinr, smo_ssor, smo_stat_mux,
smo_tile and smo_wr_dma once more and leave smo_cmac and smo_demap as they were, and 188a63e sets the minimum output
delay to 2% of the period less L. The rows marked "half-period budgets" are the runs under 07f6cfb to 7ed01fa, those
marked "join windows" the runs under 16f4a29 to 1af1077, those marked "join windows of a985369" the runs under the
constraints of a985369, and those marked "hold budget of 188a63e" the runs under today's. The rows before the
half-period budgets are kept as the history of each unit and no longer stand for sign-off. Slacks are the worst over all endpoints,
with the total negative slack after the slash where there is one. Power is the flow's estimate at its default
switching activity. Run time and peak memory are those of ``/usr/bin/time -v make pnr UNIT=...`` with 2 to 4 cores
on a machine shared with other jobs, and include the synthesis and the equivalence check of the routed netlist.
``make pnr`` over a whole build has not been run in one call.

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup, WC (ps)
     - Hold, BC (ps)
     - Hold, WC (ps)
     - Core (um2), utilization
     - Cells, macros
     - Power WC / BC (mW)
     - Routed, DRC, antennas
     - Routed netlist equal to RTL
     - Time, peak memory
     - Config
   * - smo_cmac
     - +123
     - +3.6
     - +63
     - 99,554, 57.4%
     - 432,896, 0
     - 161 / 267
     - all, 0, 0
     - proved
     - 55:28, 5.6 GB
     - 2a4fa4e
   * - smo_ssor
     - +123.8
     - +4.9
     - +40.2
     - 55,980, 58.3%
     - 261,254, 0
     - 29.7 / 47.9
     - all, 0, 0
     - proved
     - 32:15, 5.85 GB
     - fc2a302
   * - smo_ldl (first attempt)
     - stopped at global routing: congestion over 78% of the die
     - 
     - 
     - core for 50% of the synthesized area, 59.7% after the clock tree
     - 
     - 
     - not routed
     - not reached
     - 57:45, 3.79 GB
     - a3729c5
   * - smo_ldl (second attempt)
     - -117.7 / -1,071.6
     - +0.3
     - +48.7
     - 108,950, 38.6%
     - 341,574, 0
     - 48.6 / 78.9
     - all, 0, 0
     - proved
     - 1:34:25, 12.9 GB
     - 940c314
   * - smo_ldl (third attempt, banked register file, RTL of c57362c)
     - +103.8
     - +6.4
     - +46.8
     - 43,706, 57.4%
     - 189,763, 0
     - 44.7 / 73.6
     - all, 0, 0
     - no answer (exit 2), see :doc:`known_issues`
     - 2:09:32, 5.55 GB
     - 3b10009
   * - smo_ldl (fourth run, final RTL)
     - +150.6
     - +6.8
     - +6.8WC
     - 43,729, 58.1%
     - 192,050, 0
     - 49.9 / 82.4
     - all, 0, 0
     - no answer (exit 2) in the default mode and with ``rst_n`` held for three cycles, see :doc:`known_issues`
     - 37:43, 5.7 GB for synthesis, layout and check, beside the CI run
     - 6a34061
   * - smo_ssor (cap on lambda)
     - +141.0
     - +5.5
     - +57.9
     - 55,891, 58.6%
     - 261,807, 0
     - 29.3 / 47.3
     - all, 0, 0
     - proved by ``make pnr-eq UNIT=smo_ssor`` in 2:39, after the check of the layout run was stopped for memory
     - layout steps 68 minutes under load
     - 85714d2
   * - smo_jobq (RELEASE_PATCH)
     - +307.2
     - +7.3
     - +34.1
     - 20,424, 58.3%
     - 81,839, 2
     - 16.7 / 23.7
     - all, 0, 0
     - proved, macros as black boxes
     - 6:37, 1.89 GB
     - bcdbfd0
   * - smo_seq
     - +341.3
     - +8.2
     - +34.7
     - 20,055, 64.0%
     - 98,420, 0
     - 23 / 37.7
     - all, 0, 0
     - proved
     - 13:05, 2.08 GB
     - 7e8a181
   * - smo_rd_dma
     - +388.5
     - +5.8
     - +27.4
     - 28,962, 55.8%
     - 55,786, 40
     - 121 / 128
     - all, 0, 0
     - proved, macros as black boxes
     - 6:25, 1.07 GB
     - aff9743
   * - smo_jobq
     - +220.4
     - +4.0
     - +24.5
     - 20,424, 57.8%
     - 81,717, 2
     - 16.6 / 23.6
     - all, 0, 0
     - proved, macros as black boxes
     - 8:29, 1.87 GB
     - aff9743
   * - smo_sinr
     - +264
     - +6.4
     - +37
     - 18,188, 60.8%
     - 86,423, 0
     - 12.2 / 19.8
     - all, 0, 0
     - proved
     - 19:52, 2.2 GB
     - 2a4fa4e
   * - smo_wr_dma
     - +348
     - +3.1
     - +19
     - 17,304, 63.9%
     - 78,436, 12
     - 46 / 54.5
     - all, 0, 0
     - proved, macros as black boxes
     - 6:14, 2.1 GB
     - 2a4fa4e
   * - smo_tile
     - +651.5
     - +2.5
     - +32.4
     - 14,795, 59.5%
     - 46,334, 30
     - 93.2 / 101
     - all, 0, 0
     - proved, macros as black boxes
     - 5:11, 0.96 GB
     - aff9743
   * - smo_demap
     - +536
     - +6.5
     - +32
     - 8,002, 59.0%
     - 35,735, 0
     - 4.62 / 7.43
     - all, 0, 0
     - proved
     - 6:07, 0.9 GB
     - 654fc68
   * - smo_stat_mux
     - +535
     - +9.9
     - +30
     - 28, 57.6%
     - 142, 0
     - 0.047 / 0.075
     - all, 0, 0
     - proved
     - 1:01, 0.4 GB
     - 2a4fa4e
   * - smo_cmac, precoder build
     - +63.2
     - +5.2
     - +47.8
     - 99,163, 56.2%
     - 419,652, 0
     - 190 / 316
     - all, 0, 0
     - proved
     - 31:34, 5.51 GB
     - 7c3b6ee
   * - smo_ldl, precoder build (first attempt)
     - stopped at global routing: congestion over 85% of the die
     - 
     - 
     - core for 50% of the synthesized area
     - 
     - 
     - not routed
     - not reached
     - 56:36, 3.88 GB
     - a3729c5
   * - smo_ldl, precoder build (second attempt)
     - -33.5 / -51.7
     - +0.3
     - +38.0
     - 109,664, 39.3%
     - 334,864, 0
     - 40.7 / 65.9
     - all, 0, 0
     - proved on a second run with the same figures (41:48, 12.9 GB). The first run's check found no partner for 768 registers and gave no answer after 32 minutes
     - 1:54:12, 13.6 GB
     - 940c314
   * - smo_seq, precoder build
     - +248.7
     - +8.8
     - +30.8
     - 22,390, 67.3%
     - 119,142, 0
     - 17.7 / 28.7
     - all, 0, 0
     - proved
     - 8:10, 2.59 GB
     - 7e8a181
   * - smo_rd_dma, precoder build
     - +404.2
     - +3.0
     - +35.4
     - 29,044, 56.1%
     - 57,021, 40
     - 121 / 129
     - all, 0, 0
     - proved, macros as black boxes
     - 3:35, 1.08 GB
     - 1bb5876
   * - smo_jobq, precoder build (first attempt)
     - +355.8
     - -6.6 / -16.0
     - +28.4
     - 20,656, 58.0%
     - 83,345, 2
     - 19.7 / 28.7
     - all, 0, 0
     - proved, macros as black boxes
     - 8:18, 1.94 GB
     - 98a9325
   * - smo_jobq, precoder build (second attempt)
     - +344.0
     - +5.6
     - +36.0
     - 20,656, 58.4%
     - 84,214, 2
     - 19.7 / 28.7
     - all, 0, 0
     - proved, macros as black boxes
     - 4:36, 2.01 GB
     - 98a9325 and a 10 ps hold margin, as 7c3b6ee
   * - smo_ldl, precoder build (third attempt, final RTL)
     - +141.4
     - +5.5
     - +42.2
     - 44,261, 57.8%
     - 194,224, 0
     - 49.2 / 81.2
     - all, 0, 0
     - no answer (exit 2) in the default mode and with ``rst_n`` held for three cycles, see :doc:`known_issues`
     - the check alone (``make pnr-eq``) 33:34, 4.4 GB
     - e6be44e
   * - smo_jobq, precoder build (RELEASE_PATCH)
     - +239.6
     - +7.7
     - +38.7
     - 20,656, 58.4%
     - 83,700, 2
     - 20.0 / 29.2
     - all, 0, 0
     - proved, macros as black boxes
     - 14:57, 1.99 GB
     - bcdbfd0
   * - smo_wr_dma, precoder build
     - +325.3
     - +4.2
     - +21.6
     - 17,403, 60.1%
     - 71,158, 12
     - 47.1 / 56.3
     - all, 0, 0
     - proved, macros as black boxes
     - 5:15, 1.98 GB
     - 7c3b6ee
   * - smo_tile, precoder build
     - +730.0
     - +0.7
     - +26.5
     - 14,802, 59.2%
     - 46,330, 30
     - 94.5 / 102
     - all, 0, 0
     - proved, macros as black boxes
     - 3:28, 0.94 GB
     - 7c3b6ee
   * - smo_prec, precoder build
     - +354.0
     - +1.7
     - +18.5
     - 6,327, 54.6%
     - 12,276, 8
     - 24.4 / 26
     - all, 0, 0
     - proved, macros as black boxes
     - 3:26, 0.46 GB
     - aff9743
   * - smo_demap (half-period budgets)
     - +314.8
     - +7.1
     - +32.5
     - 9,723, 59.9%
     - 45,204, 0
     - 5.01 / 8.07
     - all, 0, 0
     - proved
     - 3:50, 0.86 GB
     - 7ed01fa
   * - smo_tile (half-period budgets)
     - -84.2 / -84.2
     - -36.9 / -36.9
     - -23.0 / -23.0
     - 16,615, 67.3%
     - 70,155, 30
     - 94.9 / 103
     - all, 0, 0
     - proved, macros as black boxes
     - 9:15, 1.18 GB
     - 7ed01fa
   * - smo_prec, precoder build (half-period budgets)
     - +210.6
     - +2.7
     - +26.6
     - 6,353, 58.6%
     - 15,521, 8
     - 24.6 / 26.4
     - all, 0, 0
     - proved, macros as black boxes
     - 3:02, 0.46 GB
     - 7ed01fa
   * - smo_cmac (half-period budgets)
     - +121.5
     - -15.1 / -6,189.9
     - +35.7
     - 99,844, 56.7%
     - 427,558, 0
     - 162 / 270
     - all, 0, 0
     - proved
     - 26:02, 5.58 GB
     - 2b43d66 (smo_cmac's constraints as 7ed01fa)
   * - smo_ssor (join windows, port latency 183 ps)
     - +59.5
     - -6.5 / -30.7
     - +31.5
     - 56,146, 58.6%
     - 261,547, 0
     - 36.9 / 59.9
     - all, 0, 0
     - proved
     - 15:21, 5.83 GB
     - 16f4a29
   * - smo_cmac (join windows, second attempt)
     - -25.0 / -531.4
     - -17.9 / -9,514.3
     - +30.2
     - 98,331, 56.4%
     - 417,289, 0
     - 153 / 253
     - all, 0, 0
     - proved
     - 18:30, 5.50 GB
     - 16f4a29
   * - smo_tile (join windows, second attempt)
     - +23.1
     - -9.4 / -1,823.0
     - +21.1
     - 16,601, 67.7%
     - 72,274, 30
     - 90.3 / 95.7
     - all, 0, 0
     - proved, macros as black boxes
     - 3:45, 1.11 GB
     - 7084384
   * - smo_demap (join windows)
     - +93.7
     - +8.6
     - +37.5
     - 9,723, 59.9%
     - 44,998, 0
     - 5.01 / 8.07
     - all, 0, 0
     - proved
     - 1:34, 0.86 GB
     - 7084384
   * - smo_ssor (join windows, second attempt, port latency 175 ps)
     - +12.9
     - -1.8 / -5.7
     - +37.9
     - 56,146, 59.1%
     - 263,510, 0
     - 34.6 / 56.2
     - all, 0, 0
     - proved
     - 12:01, 5.54 GB
     - 7084384
   * - smo_stat_mux (join windows)
     - +5.5
     - -31.8 / -3,231.0
     - -10.2 / -796.4
     - 36, 96.1%
     - 363, 0
     - 0.107 / 0.175
     - all, 0, 0
     - proved
     - 0:23, 0.39 GB
     - ec64683
   * - smo_sinr (join windows)
     - -10.0 / -12.0
     - -1.3 / -2.7
     - +37.8
     - 28,888, 61.0%
     - 137,359, 0
     - 20.0 / 32.4
     - all, 0, 0
     - proved
     - 4:02, 3.31 GB
     - 7296f75
   * - smo_jobq (join windows)
     - +6.0
     - -2.4 / -263.9
     - +49.0
     - 24,820, 59.3%
     - 104,897, 2
     - 18.3 / 26.2
     - all, 0, 0
     - proved, macros as black boxes
     - 4:24, 2.35 GB
     - 604c8da
   * - smo_wr_dma (join windows)
     - +218.6
     - +8.0
     - +29.1
     - 26,825, 64.1%
     - 127,016, 12
     - 58.1 / 74.0
     - all, 0, 0
     - proved, macros as black boxes
     - 5:53, 3.79 GB
     - 196e765
   * - smo_tile, precoder build (join windows)
     - +18.8
     - -4.7 / -51.9
     - +40.1
     - 16,629, 69.4%
     - 74,638, 30
     - 90.2 / 95.6
     - all, 0, 0
     - proved, macros as black boxes
     - 2:52, 1.13 GB
     - 1092f37
   * - smo_ldl (join windows)
     - +108.4
     - +4.4
     - +50.2
     - 43,515, 59.6%
     - 197,523, 0
     - 50.4 / 83.2
     - all, 0, 0
     - no answer (exit 2) after 1,480 s at 6.1 GB, see :doc:`known_issues`
     - 30:31, 5.91 GB
     - 7084384
   * - smo_wr_dma, precoder build (join windows)
     - -100.8 / -120.2
     - -27.5 / -27.5
     - -4.2 / -4.2
     - 26,895, 62.0%
     - 123,947, 12
     - 56.1 / 70.8
     - all, 0, 0
     - proved, macros as black boxes
     - 5:55, 3.71 GB
     - 1af1077
   * - smo_stat_mux (join windows of a985369)
     - +3.9
     - -31.3 / -2,921.0
     - -9.6 / -690.7
     - 37, 96.1%
     - 360, 0
     - 0.116 / 0.189
     - all, 0, 0
     - proved
     - 0:26, 0.39 GB
     - a985369
   * - smo_tile (join windows of a985369)
     - +17.1
     - -9.3 / -3,990.7
     - +35.6
     - 16,559, 66.3%
     - 66,495, 30
     - 91.8 / 98.2
     - all, 0, 0
     - proved, macros as black boxes
     - 1:44, 1.07 GB
     - a985369
   * - smo_sinr (join windows of a985369)
     - +13.7
     - -1.6 / -1.8
     - +50.6
     - 28,806, 62.9%
     - 142,267, 0
     - 19.9 / 32.2
     - all, 0, 0
     - proved
     - 3:37, 3.37 GB
     - a985369
   * - smo_prec, precoder build (join windows of a985369)
     - +187.7
     - +3.7
     - +16.9
     - 6,327, 59.4%
     - 15,913, 8
     - 24.6 / 26.4
     - all, 0, 0
     - proved, macros as black boxes
     - 0:51, 0.46 GB
     - dd71337 (constraints as a985369)
   * - smo_jobq (join windows of a985369)
     - +16.4
     - -1.5 / -16.3
     - +31.6
     - 24,820, 58.4%
     - 103,098, 2
     - 19.5 / 28.3
     - all, 0, 0
     - proved, macros as black boxes
     - 2:42, 2.44 GB
     - dd71337 (constraints as a985369)
   * - smo_ssor (join windows of a985369)
     - -50.0 / -359.5
     - +6.0
     - +61.4
     - 55,980, 60.4%
     - 273,966, 0
     - 45.9 / 75.1
     - all, 0, 0
     - not finished when this table was written
     - layout steps 7 minutes
     - dd71337 (constraints as a985369)
   * - smo_ldl (join windows of a985369)
     - +105.5
     - +3.3
     - +43.2
     - 43,628, 58.8%
     - 196,332, 0
     - 45.3 / 74.6
     - all, 0, 0
     - no answer (exit 2) after 2,023 s, see :doc:`known_issues`
     - 44:25, 5.58 GB
     - ca7e05d (constraints as a985369)
   * - smo_wr_dma (join windows of a985369)
     - +174.4
     - +7.3
     - +28.6
     - 26,789, 62.8%
     - 124,875, 12
     - 57.0 / 72.3
     - all, 0, 0
     - proved, macros as black boxes
     - 7:28, 3.68 GB
     - e419d33 (constraints as a985369)
   * - smo_tile, precoder build (join windows of a985369)
     - +5.3
     - -5.0 / -31.9
     - +39.8
     - 16,629, 68.8%
     - 73,356, 30
     - 90.3 / 95.7
     - all, 0, 0
     - proved, macros as black boxes
     - 3:34, 1.16 GB
     - e419d33 (constraints as a985369)
   * - smo_wr_dma, precoder build (join windows of a985369)
     - +138.2
     - +1.1
     - +36.9
     - 26,966, 63.0%
     - 126,787, 12
     - 57.5 / 73.0
     - all, 0, 0
     - proved, macros as black boxes
     - 8:16, 3.72 GB
     - 06aa3be (constraints as a985369)
   * - smo_seq (core for its pins, port latency 165 ps)
     - +59.4
     - -30.7 / -29,171.7
     - -10.6 / -114.7
     - 20,648, 67.3%
     - 113,675, 5
     - 29.7 / 39.8
     - all, 0, 0
     - proved, macros as black boxes
     - 6:06, 1.93 GB
     - 648893b
   * - smo_seq, precoder build (core for its pins, port latency 165 ps)
     - +56.4
     - -4.8 / -1,456.8
     - +4.2
     - 20,741, 75.0%
     - 127,585, 5
     - 29.9 / 40.0
     - all, 0, 0
     - proved, macros as black boxes
     - 8:57, 2.27 GB
     - 648893b
   * - smo_jobq (hold budget of 188a63e)
     - +108.4
     - +5.8
     - +32.6
     - 24,897, 59.8%
     - 106,994, 2
     - 17.9 / 25.6
     - all, 0, 0
     - proved, macros as black boxes
     - 6:08, 2.86 GB, layout and check with 2 cores from the netlist of ``make synth``
     - 3cec637
   * - smo_jobq, precoder build (hold budget of 188a63e)
     - +104.8
     - +5.7
     - +37.6
     - 25,222, 59.8%
     - 108,141, 2
     - 18.0 / 25.7
     - all, 0, 0
     - proved, macros as black boxes
     - 8:26, 2.80 GB, layout and check with 2 cores from the netlist of ``make synth``
     - 3cec637
   * - smo_rd_dma (RTL of 5defa48, constraints of 89651b7)
     - +76.0
     - +1.2
     - +43.2
     - 30,291, 58.7%
     - 70,824, 40
     - 124 / 133
     - all, 0, 0
     - proved, macros as black boxes
     - 4:09, 1.18 GB
     - 5defa48
   * - smo_rd_dma, precoder build (RTL of 5defa48, constraints of 89651b7)
     - +78.7
     - +7.4
     - +34.7
     - 30,272, 58.6%
     - 70,406, 40
     - 125 / 136
     - all, 0, 0
     - proved, macros as black boxes
     - 2:52, 1.18 GB
     - 5defa48

   * - smo_ldl, precoder build (hold budget of 188a63e)
     - +29.2
     - +3.2
     - +49.9
     - 45,324, 58.6%
     - 204,954, 0
     - 44.9 / 74.0
     - all, 0, 0
     - no answer (exit 2) after 1,828 s at 5.7 GB, see :doc:`known_issues`
     - 56:31, 5.44 GB
     - 31f87f1 (constraints as 188a63e)
   * - smo_cmac, precoder build (hold budget of 188a63e)
     - -20.7 / -49.5
     - +5.1
     - +50.7
     - 98,823, 56.1%
     - 414,341, 0
     - 155 / 257
     - all, 0, 0
     - proved
     - 49:02 in three parts (below), 5.5 GB
     - 31f87f1 (constraints as 188a63e)
   * - smo_seq (core for its pins, hold repair capped at half the cells)
     - +105.8
     - +5.2
     - +28.3
     - 20,648, 67.7%
     - 117,086, 5
     - 29.9 / 40.2
     - all, 0, 0
     - proved, macros as black boxes
     - 6:19, 2.16 GB
     - bbc96a8
   * - smo_seq, precoder build (core for its pins, hold repair capped at half the cells)
     - +95.9
     - +7.3
     - +24.0
     - 20,741, 75.4%
     - 129,640, 5
     - 29.8 / 39.9
     - all, 0, 0
     - proved, macros as black boxes
     - 5:57, 2.43 GB
     - 8212ed9
   * - smo_tile, precoder build (hold repair capped at half the cells)
     - +54.4
     - +5.9
     - +25.4
     - 16,629, 65.3%
     - 66,342, 30
     - 90.2 / 95.5
     - all, 0, 0
     - proved, macros as black boxes
     - 6:17, 1.33 GB
     - bbc96a8
   * - smo_prec, precoder build (hold repair capped at half the cells)
     - +180.7
     - +3.7
     - +17.2
     - 6,327, 58.2%
     - 15,089, 8
     - 24.5 / 26.2
     - all, 0, 0
     - proved, macros as black boxes
     - 2:54, 0.53 GB
     - 8212ed9

The smo_rd_dma runs were made with ``PNR_CORES=2`` and ``JOBS=2``. Their time is the wall time of ``make pnr``
and their memory the largest peak of the flow's stages, not of ``/usr/bin/time``. Their constraints are those of
188a63e with smo_rd_dma's port latency taken again (179 ps, from ``make pnr-latency UNIT=smo_rd_dma`` on 89c0e36),
and no constraint of the unit has changed since 89651b7. They were run on 5defa48, whose RTL stops the reads of a
job at its first bad beat. Their trees came out at 157.3 ps (uplink) and 152.7 ps (precoder build) at BC, 22 to
26 ps below that figure. Setup at BC is met by +119.4 and +119.9 ps. The worst hold path at BC goes from the
reorder buffer's write stage (``u_rob.r_data_s1``) into a data pin of one of its RAM macros in the uplink run
(+1.2 ps) and from its output stage into the output queue in the precoder run (+7.4 ps).

Setup at BC is met by both precoder-build runs of 31f87f1, by +364.9 ps in smo_ldl and +269.4 ps in smo_cmac.
smo_cmac's run stopped at the GDS merge when the disk it shared with other jobs filled up, and that also cost the
record of ``/usr/bin/time``. Its synthesis, layout and failed merge took 30:27 from the start of ``make pnr`` to the
last line of its log, with a peak of 5.4 GB in detailed routing by the flow's own table. The merge was then run
again from the routed database (4:33, 2.1 GB) and the check of the routed netlist with ``make pnr-eq UNIT=smo_cmac
BUILD=precoder`` (14:02, 5.5 GB by the checker). No stage before the merge was run again.

Where a unit misses, its worst paths are listed in :doc:`known_issues`.

Both runs of smo_seq route every net with no DRC or antenna violation, and both routed netlists are proved equal to
the RTL, but both miss hold. The uplink build misses at BC by 30.7 ps over 6,196 endpoints, nearly all between its
own registers (``idft_op_line_q[2]`` to ``idft_op_line_q[3]``, with no hold buffer on the path), and at WC by 10.6
ps over 18 endpoints from the input ``cmac_seq_res[1082]`` into ``u_eng.trans_q``. The precoder build misses at BC
by 4.8 ps over 779 endpoints (``u_issue.issue_q[314]`` to ``u_issue.op_q[306]``). The hold check asks some 60 ps of
every path between registers (the 50 ps uncertainty and the hold time), so nearly every register of the unit needs
hold buffers (the repair at the clock tree of the uplink build found 15,666 endpoints short of hold). Each of the
three hold repairs of both runs stopped at its limit of buffers, a fifth of the cells it starts from, and the repair
after global routing in the uplink build took back its buffers at 6,413 endpoints, because they cost setup that it
could not win back. The precoder build's repair there reports rows too packed for the buffers that hold asks (75.0%
after routing). No second attempt was made. The port latency, the only figure that may change between attempts, does
not reach paths between the unit's own registers, and the clock-tree stages of these runs give 156.5 ps (uplink) and
159.8 ps (precoder build), against the 165 ps of the constraints, a lower figure that would ask more hold of every
input.

Sign-off under the budgets of a985369
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The state of each unit under the constraints of a985369, from the rows above. These are the constraints that the
latest runs were laid out on. 188a63e eases the minimum output delay since, and the next section times the same
routed units again under it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Result
     - Worst path where it misses
   * - smo_demap
     - met, proved (7084384, whose budgets for smo_demap are those of a985369)
     - 
   * - smo_prec, precoder build
     - met, proved
     - 
   * - smo_wr_dma
     - met, proved
     - 
   * - smo_ldl
     - met, its check gave no answer (exit 2)
     - 
   * - smo_sinr
     - hold missed at BC by 1.6 ps
     - ``u_tp.sinr_idft_scal[30]`` to the output ``sinr_idft_scal[30]``
   * - smo_jobq
     - hold missed at BC by 1.5 ps
     - ``u_cpl.cpl_q[524]`` to the output ``jobq_wr_cpl[524]``
   * - smo_tile
     - hold missed at BC by 9.3 ps
     - ``chan_cmd_q[1][900]`` to the output ``tile_seq_chan[2012]``
   * - smo_ssor
     - setup missed at WC by 50.0 ps
     - the input ``seq_ssor_gram[83]`` into ``u_load.gram_q[33]``, also ``seq_ssor_op_ready`` into
       ``u_issue.ssor_seq_op[40]`` (-21.9 ps) and ``u_issue.ssor_seq_op[359]`` to its output (-17.2 ps)
   * - smo_cmac
     - setup missed at WC by 25.0 ps and hold at BC by 17.9 ps (16f4a29, whose budgets for smo_cmac are those of
       a985369)
     - the input ``seq_cmac_op[608]`` into ``g_row[4].g_col[2].u_cell.a_s1[18]``, and
       ``g_row[6].g_col[6].u_cell.g_white.white_q[28]`` to the output ``cmac_seq_res[1230]``
   * - smo_stat_mux
     - hold missed by 31.3 ps at BC and by 9.6 ps at WC
     - the input ``ldl_sinr_stat[92]`` straight to ``mux_sinr_stat[92]``
   * - smo_tile, precoder build
     - hold missed at BC by 5.0 ps
     - ``iq_meta_q[1][319]`` to the output ``tile_seq_iq[575]``
   * - smo_wr_dma, precoder build
     - met, proved
     - 
   * - smo_seq
     - laid out under the budgets of 188a63e on a core sized for its pins (648893b, next section)
     - 
   * - smo_rd_dma, both builds
     - met, proved, laid out on 5defa48 under the constraints of 89651b7 (rows above and below)
     - 
   * - smo_idft
     - not laid out
     - misses 480 MHz by synthesis, -38 ps by the layout estimate and -431 ps under ideal clocks (``make synth
       UNIT=smo_idft`` on a06d284, :doc:`known_issues`)
   * - smo_jobq, precoder build
     - not laid out under the new budgets
     - no time was left for it

Every run routed every net with no DRC or antenna violation. Every routed netlist whose check ended is proved equal
to its RTL but smo_ldl's, whose checks gave no answer in both runs (:doc:`known_issues`). The check of the last
smo_ssor run (dd71337) gave no answer (exit 2), and so did ``make pnr-eq UNIT=smo_ssor EQ_MODE=reset
EQ_RESET_CYCLES=3`` on it (1,200 s budget); its two earlier runs were proved. The misses fall into three kinds.

Hold at the fast corner on a registered output is the most common one. An output must now hold until L plus the
uncertainty after the edge, where it had 42 ps more under the old minimum of 2% of the period, so every output bit
takes hold buffers (41,768 at the clock tree in smo_cmac alone). The last repair meets hold with 10 ps to spare on
global-route estimates, and the routed, extracted tree comes out faster at BC than that estimate (from the clock-tree
stage to the routed tree, smo_cmac went from 228.5 ps to 205.5 ps and smo_jobq from 142.4 ps to 130.9 ps), so the
outputs launch earlier and lose more than the margin. The tree of a unit also moves by 10 to 30 ps at BC from one
run to the next as the budgets change (smo_tile gave 174.6, 161.7 and 188.8 ps on the same RTL), so the SDC's L,
which the output check takes as the launch time, is off by as much. smo_wr_dma keeps 136 ps where its tree gave
158.8 ps, which helps its outputs.

Setup from an input that fans out widely is the second: ``seq_cmac_op`` into the 64 cells of the array, and
``seq_ssor_gram`` into smo_ssor's load registers. Those are for the RTL or the windows.

A path from an input straight to an output must be at least 50 ps long for hold at both corners. smo_stat_mux,
whose core is sized for its 35 um2 of cells, ran out of room for those buffers (96.1% utilization) in both runs.

Only the port latency may change between attempts. It was taken again for smo_ssor (175 ps), and the next run
still missed by 1.8 ps at BC with a tree of 185.9 ps. The other units were run again only because their budgets
changed. Setup from the inputs is timed with the fast corner's latency at both corners, so at WC an input launches
later than timed by the difference of the two latencies (59 to 132 ps).

Routed units under the hold budget of 188a63e
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units below but smo_seq were laid out under the first complementary budgets (07f6cfb, with the join windows up
to a985369), whose minimum output delay was -L, so the hold repair of every run aimed at outputs that hold 50 ps
past the unit's own edge. 188a63e sets the minimum output delay back to 0.02 T - L and keeps the minimum input
delay at L. That change only eases hold checks, so a routed netlist that was valid before is still valid, and we
time it again rather than lay it out again.
The routed netlists are the ones of the layout runs, and so is each one's proof of equivalence with its RTL.

``make pnr-sta UNIT=<unit>`` (``BUILD=precoder`` for the second build) does this. It loads the unit's ``6_final.odb``,
the libraries of both corners and ``syn/smo.sdc``, propagates the clock and times rst_n as the flow does from the
clock tree on, reads the SPEF that the flow extracted (one file for both corners, as in the flow's final report) and
runs ``syn/signoff_report.tcl``. It writes the summary of ``make pnr-unit`` to ``build/pnr/<unit>.sta.txt``. Nothing
is placed, routed or extracted again, so the routing, DRC, antenna and power lines of that summary are the layout
run's own. It also prints the worst hold path to an output at BC, which shows the minimum output delay that was read
(41.66 ps for smo_stat_mux, which has no L).

We checked the method against the constraints that the runs themselves were made under. With the ``syn/smo.sdc`` of
a985369, ``make pnr-sta`` gives every figure of the smo_stat_mux and smo_jobq runs unchanged. With the SDC of
07f6cfb it does not, because 07f6cfb has none of the join windows (smo_stat_mux then misses setup by 204.4 ps on its
paths through).

The table gives ``make pnr-sta`` (f7d4fcf) on the latest layout run of each unit against ``syn/smo.sdc`` as it
stands: 188a63e with the port latencies of smo_demap (105 ps, from its own clock-tree report), smo_ssor (175 ps,
taken again under the join windows) and smo_seq (165 ps, 648893b). "Run on" is the commit of the layout run, whose
row is in the layout table above. Slacks are the worst over all endpoints, with the total negative slack after the
slash where there is one. Setup at BC is met by every unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Run on
     - Setup, WC (ps)
     - Hold, BC (ps)
     - Hold, WC (ps)
     - Met
   * - smo_demap
     - 7084384
     - +93.7
     - +8.6
     - +37.5
     - yes
   * - smo_wr_dma
     - e419d33
     - +174.4
     - +7.3
     - +28.6
     - yes
   * - smo_ldl
     - ca7e05d
     - +105.5
     - +4.5
     - +43.2
     - yes
   * - smo_sinr
     - a985369
     - +13.7
     - +8.0
     - +50.6
     - yes
   * - smo_stat_mux
     - a985369
     - +3.9
     - +10.3
     - +32.1
     - yes
   * - smo_tile
     - a985369
     - +17.1
     - +3.7
     - +35.6
     - yes
   * - smo_tile, precoder build
     - e419d33
     - +5.3
     - +7.9
     - +39.8
     - yes
   * - smo_wr_dma, precoder build
     - 06aa3be
     - +138.2
     - +4.5
     - +36.9
     - yes
   * - smo_prec, precoder build
     - dd71337
     - +187.7
     - +6.6
     - +16.9
     - yes
   * - smo_rd_dma
     - 5defa48
     - +76.0
     - +1.2
     - +43.2
     - yes
   * - smo_rd_dma, precoder build
     - 5defa48
     - +78.7
     - +7.4
     - +34.7
     - yes
   * - smo_jobq
     - 3cec637
     - +108.4
     - +5.8
     - +32.6
     - yes
   * - smo_jobq, precoder build
     - 3cec637
     - +104.8
     - +5.7
     - +37.6
     - yes
   * - smo_ssor
     - dd71337
     - -50.0 / -359.5
     - +6.5
     - +61.4
     - no: setup from the input ``seq_ssor_gram[83]`` into ``u_load.gram_q[33]``
   * - smo_cmac
     - 16f4a29
     - -25.0 / -531.4
     - +7.2
     - +30.2
     - no: setup from the input ``seq_cmac_op[608]``, which reaches all 64 cells
   * - smo_ldl, precoder build
     - 31f87f1
     - +29.2
     - +3.2
     - +49.9
     - yes
   * - smo_cmac, precoder build
     - 31f87f1
     - -20.7 / -49.5
     - +5.1
     - +50.7
     - no: setup from the input ``seq_cmac_op[607]``, the same kind of path
   * - smo_seq
     - 648893b
     - +59.4
     - -30.7 / -29,171.7
     - -10.6 / -114.7
     - no: hold between its own registers (``idft_op_line_q[2]`` to ``idft_op_line_q[3]``) and from the input
       ``cmac_seq_res[1082]``
   * - smo_seq, precoder build
     - 648893b
     - +56.4
     - -4.8 / -1,456.8
     - +4.2
     - no: hold between its own registers (``u_issue.issue_q[314]`` to ``u_issue.op_q[306]``)

Every output hold miss of the layout runs is met under these constraints. smo_wr_dma of the precoder build missed
setup by 100.8 ps on ``prec_wr_grid_valid`` to ``prec_wr_grid_ready`` in its run of 1af1077, when that path had no
window yet, and its run of 06aa3be, with the window, meets. smo_cmac's and smo_ssor's setup misses are those of
their runs, and their maximum port delays have not changed since. Each has had two layout attempts under the
complementary budgets, so they stand as misses (:doc:`known_issues`). Only smo_jobq and smo_rd_dma were laid
out again for this table. smo_rd_dma's rows are the figures of its own layout runs, which were made under these
constraints with its latency of 179 ps, so ``make pnr-sta`` was not run on them.

These units have no layout under the complementary budgets and were not timed again: smo_seq and smo_idft, and
the precoder builds of smo_cmac, smo_ldl and smo_seq.

smo_jobq was laid out again in both builds on 3cec637, because its RTL changed, under the constraints as they
stand, so ``make pnr-sta`` gives the figures of those runs unchanged. The worst hold path at BC of both runs is the
feedback of a held register to its own input (``u_gen.ldl_q``), at +5.8 and +5.7 ps, and no path into the data
pins of the macro that holds its per-UE records is among the ten worst.

Transform precoding in release 1.1
----------------------------------

Transform precoding changed the RTL of smo_ldl and smo_ssor, which form the row of a TP layer at the fixed scale,
of smo_sinr, which holds smo_sinr_tp for the TP scalars and records, and of smo_demap, which takes the phase-1
words and the time samples, pi/2-BPSK among them. It also changed smo_jobq, smo_rd_dma, smo_seq, smo_tile and
smo_wr_dma, and it added smo_idft. Each unit below was synthesized, laid out at both corners and checked against
its RTL by one run of ``make pnr UNIT=<unit>`` (``BUILD=precoder`` where given), with ``PNR_CORES=3`` and
``JOBS=3``. The first four units were run on the RTL and the flow configuration of 2bfc5d7, and the others on
f10eb50, on which their RTL is that of release 1.1. smo_sinr was laid out once more with its port latency (01c917d,
see below).

At these runs neither build of the whole top synthesized, and neither did smo_idft alone. ``make synth`` and
``make synth BUILD=precoder`` stopped at the sample banks of smo_idft (``x_q``, 27,648 bits), and ``make synth
UNIT=smo_idft`` at its turn register (``turn_q``, 16,384 bits), because synthesis refuses an array of flops over
4,096 bits, which the design keeps in a RAM wrapper (:doc:`architecture`, "Storage"). Each run names only the
first such array it meets. ``make pnr UNIT=smo_rd_dma`` stopped the same way at its command store (four commands
of 1,106 bits, 4,424 bits in all).

After these runs each bank of smo_idft became an array of its own, below the limit, with the same bits and cycles,
and smo_idft synthesizes alone. smo_rd_dma now keeps the UE contexts of its stored commands in an array apart
from the rest of each command (3,232 and 1,192 bits), and it synthesizes and is laid out in both builds (layout
table above). The whole top has not been synthesized since (:doc:`known_issues`).

=============  ==========  =========  ===========  ===========  ===========================
Unit           Area (um2)  Registers  Layout est.  Ideal        Make target
=============  ==========  =========  ===========  ===========  ===========================
smo_idft       75,032      64,500     -38 ps       -431 ps      ``make synth UNIT=smo_idft`` on a06d284
smo_rd_dma     14,995      10,087     -17 ps       -88 ps       ``make synth UNIT=smo_rd_dma`` on 5defa48
=============  ==========  =========  ===========  ===========  ===========================

smo_idft has no multiplier and no SRAM, and 20 flop memories of at most 4,096 bits. Its area is 150% of the
array's, past the plan's share for it (:doc:`known_issues`).

Synthesis
~~~~~~~~~

Each unit alone at the slow corner, synthesized as the first step of its ``make pnr`` run. The earlier area is the
one of the table "Area by unit", and the earlier registers are those of the unit documents.

.. list-table::
   :header-rows: 1

   * - Unit
     - Area before / now (um2)
     - Registers before / now
     - Cells
     - Multipliers, SRAM
     - Slack, layout estimate / ideal clocks (ps)
     - Measured by
   * - smo_ldl
     - 21,913 / 21,862 (-0.2%)
     - 26,652 / 26,668
     - 150,550
     - 38 of 24x12, none
     - +25 / -338
     - ``make synth UNIT=smo_ldl``
   * - smo_ldl, precoder build
     - 22,154 / 22,710 (+2.5%)
     - not recorded / 27,006
     - 157,098
     - 38 of 24x12, none
     - -115 / -371
     - ``make synth UNIT=smo_ldl BUILD=precoder``
   * - smo_ssor
     - 28,025 / 28,127 (+0.4%)
     - 37,343 / 37,391
     - 205,095
     - none, none
     - +87 / -84
     - ``make synth UNIT=smo_ssor``
   * - smo_sinr
     - 9,123 / 14,345 (+57.2%)
     - 13,984 / 21,270
     - 97,106
     - none, none
     - +6 / -297
     - ``make synth UNIT=smo_sinr``
   * - smo_sinr, with its port latency
     - 14,344
     - 21,270
     - 97,463
     - none, none
     - +4 / -297
     - ``make synth UNIT=smo_sinr`` on 01c917d
   * - smo_demap
     - 4,014 / 4,873 (+21.4%)
     - 6,219 / 7,797
     - 33,522
     - none, none
     - +5 / -83
     - ``make synth UNIT=smo_demap``
   * - smo_jobq
     - 10,222 / 12,462 (+21.9%)
     - 13,076 / 15,622
     - 76,956
     - none, 1 KiB (2 fakeregfile_64x64)
     - +39 / -98
     - ``make synth UNIT=smo_jobq``
   * - smo_wr_dma
     - 8,434 / 13,190 (+56.4%)
     - not recorded / 17,648
     - 82,910
     - none, 2.156 KiB (12 fakeregfile_32x46)
     - +17 / -158
     - ``make synth UNIT=smo_wr_dma``
   * - smo_seq
     - 10,070 / 9,261 (-8.0%)
     - 17,889 / 15,424
     - 61,103
     - none, 0.898 KiB (5 fakeregfile_32x46)
     - +15 / -90
     - ``make synth UNIT=smo_seq``
   * - smo_rd_dma
     - 14,351 / 14,995 (+4.5%)
     - not recorded / 10,087
     - 40,103
     - none, 20 KiB (40 fakeregfile_64x64)
     - -17 / -88
     - ``make synth UNIT=smo_rd_dma`` on 5defa48
   * - smo_tile
     - 6,836 / 7,715 (+12.9%)
     - 7,596 / 8,953
     - 37,268
     - none, 5.391 KiB (30 fakeregfile_32x46)
     - +26 / -115
     - ``make synth UNIT=smo_tile``

smo_ldl and smo_ssor moved by less than the spread between two runs of the same RTL, except smo_ldl of the precoder
build, which grew by 556 um2. smo_sinr grew by 5,222 um2 with smo_sinr_tp, whose 7,286 registers are mostly the TP
sums, counts and statistic queue of :doc:`units/sinr`. smo_wr_dma grew by 4,756 um2, smo_jobq by 2,240 um2, smo_tile
by 879 um2, smo_demap by 859 um2 and smo_rd_dma by 644 um2. smo_seq came out 809 um2 smaller, with five
register-file macros that it did not have before. Every unit stays below the array's 49,877 um2, the largest of the
changed ones being smo_ssor (56.4% of it), smo_ldl (43.8%), smo_rd_dma (30.0%), smo_sinr (28.8%), smo_wr_dma (26.4%)
and smo_jobq (25.0%). The storage table of :doc:`architecture` has no row for the state that transform precoding
adds to these units, so their growth has no planned figure to be held against. smo_ssor stays above the
specification's limit of half the array (:doc:`known_issues`).

The precoder build of smo_ldl missed the clock by 115 ps by the synthesis estimate, on a lane multiplier
(``u_lanes.lane_b_q[0]`` into ``prod_low_s1`` of ``u_mul_rr``). The same build of release 1.0.1 had -11 ps. The
layout met that path (below), so the estimate is not a sign-off figure.

Layout
~~~~~~

The columns are those of the layout table above. These runs were made under the budgets before 07f6cfb, and
their sign-off no longer stands (see "Sign-off under the budgets of a985369").

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup, WC (ps)
     - Hold, BC (ps)
     - Hold, WC (ps)
     - Core (um2), utilization
     - Cells, macros
     - Power WC / BC (mW)
     - Routed, DRC, antennas
     - Routed netlist equal to RTL
     - Time, peak memory
     - Config
   * - smo_ldl
     - +101.6
     - +5.1
     - +61.0
     - 43,627, 57.5%
     - 189,406, 0
     - 56.1 / 92.7
     - all, 0, 0
     - no answer (exit 2) after 1,818 s, see below
     - 38:06, 5.76 GB
     - 2bfc5d7
   * - smo_ldl, precoder build
     - +157.6
     - +6.1
     - +48.3
     - 45,324, 57.5%
     - 195,781, 0
     - 52.7 / 87.0
     - all, 0, 0
     - no answer (exit 2) after 1,966 s, see below
     - 49:19, 4.63 GB
     - 2bfc5d7
   * - smo_ssor
     - +142.4
     - +4.8
     - +50.5
     - 56,121, 58.6%
     - 262,420, 0
     - 38.4 / 62.6
     - all, 0, 0
     - proved
     - 11:08, 5.61 GB
     - 2bfc5d7
   * - smo_sinr (first run, no port latency)
     - +163.1
     - +6.7
     - +58.5
     - 28,613, 63.2%
     - 141,643, 0
     - 18.2 / 29.6
     - all, 0, 0
     - proved
     - 5:17, 3.28 GB
     - 2bfc5d7
   * - smo_sinr (second run, port latency 138 ps)
     - +137.0
     - +8.1
     - +36.0
     - 28,613, 58.6%
     - 128,226, 0
     - 19.3 / 31.4
     - all, 0, 0
     - proved
     - 11:28, 3.48 GB
     - 01c917d
   * - smo_demap
     - +520.4
     - +9.2
     - +71.2
     - 9,691, 59.9%
     - 45,113, 0
     - 5.01 / 8.07
     - all, 0, 0
     - proved
     - 1:25, 0.91 GB
     - 2bfc5d7
   * - smo_jobq
     - +382.7
     - +5.2
     - +30.3
     - 24,889, 58.1%
     - 101,194, 2
     - 19.5 / 28.3
     - all, 0, 0
     - proved, macros as black boxes
     - 14:36, 2.39 GB
     - f10eb50
   * - smo_wr_dma
     - +252.6
     - +5.8
     - +30.1
     - 26,798, 61.0%
     - 117,157, 12
     - 55.5 / 69.8
     - all, 0, 0
     - proved, macros as black boxes
     - 15:22, 3.65 GB
     - f10eb50
   * - smo_seq
     - stopped at pin placement: 12,189 pins for 11,616 places
     - 
     - 
     - core for 50% of the synthesized area
     - 
     - 
     - not routed
     - not reached
     - 0:32, 0.56 GB
     - f10eb50
   * - smo_tile
     - +691.4
     - +2.7
     - +27.9
     - 16,552, 59.1%
     - 54,843, 30
     - 93.0 / 100
     - all, 0, 0
     - proved, macros as black boxes
     - 2:28, 1.11 GB
     - f10eb50

Under those budgets every unit that was routed met setup and hold at both corners, with every net routed and no
DRC or antenna violation. smo_seq was not routed: pin placement needs 12,189 places for its ports, and the die that the common
core utilization gives its 9,261 um2 has 11,616 on its 563 um perimeter (585 um would be needed). The port latency
cannot change that, and the configuration has no override by unit, so it was not laid out again then. The
configuration now sizes such a core for its pins ("Layout" above).

Against the last layouts, setup at WC went from +150.6 ps to +101.6 ps in smo_ldl (now inside a lane adder, from
``shift_s1`` to ``sum_s2`` of ``g_lane[1].u_cmac.u_add_im``) and from +141.4 ps to +157.6 ps in its precoder build
(``u_lanes.lane_b_q[2]`` into ``prod_high_s1`` of ``g_lane[2].u_cmac.u_mul_ri``). smo_ssor went from +141.0 ps to
+142.4 ps, smo_sinr from +264 ps to +137.0 ps, smo_demap from +536 ps to +520.4 ps, smo_jobq from +307.2 ps to
+382.7 ps, smo_wr_dma from +348 ps to +252.6 ps (``u_out.ue_q`` into ``u_out.run_addr_q``) and smo_tile from
+651.5 ps to +691.4 ps. The routed cores grew with the cells. smo_sinr went from 18,188 um2 to 28,613 um2 (+57.3%),
smo_wr_dma from 17,304 um2 to 26,798 um2 (+54.9%), smo_jobq from 20,424 um2 to 24,889 um2 (+21.9%), smo_demap
from 8,002 um2 to 9,691 um2 (+21.1%), smo_tile from 14,795 um2 to 16,552 um2 (+11.9%) and smo_ldl's precoder build
from 44,261 um2 to 45,324 um2 (+2.4%), while smo_ldl (43,729 um2 before) and smo_ssor (55,891 um2 before) stayed
within 0.4%. Every core is below the array's 99,554 um2. The time is that of ``/usr/bin/time -v make pnr UNIT=...`` on a
machine shared with other jobs, at most two runs of ours at a time.

smo_sinr had no port latency, because it was signed off before the port delays counted it. In its first run the
worst setup path ran from the input ``ldl_sinr_rsp[28]`` into ``u_tp.beta_q[5]`` with +163.1 ps, which is less
than the latency of its own tree at WC (224.7 ps by ``4_clock_latency.rpt``). A neighbour on the same tree would
launch that input about as late, so the first run overstates that path's margin. We gave smo_sinr the fast
corner's mean latency of that report, 138 ps, as ``syn/smo.sdc`` does for the other units, and laid it out again.
Its worst setup path is then inside the binary32 adder (``u_sum_add``, +137.0 ps), and its worst input path is
``ldl_sinr_stat[148]`` to ``ldl_sinr_stat_ready`` with +156.4 ps. Its tree is 89.9 ps later at WC than at BC, so
that path keeps +66.5 ps even with the slow corner's latency. smo_demap has no figure either, and its worst input
path (+682.3 ps) is far larger than its tree's latency (166.8 ps at WC), so it was not laid out again.

smo_ssor's input ``seq_ssor_op_ready`` into ``u_issue.ssor_seq_op[57]`` now sets its worst setup at +142.4 ps. Its
tree is 126.7 ps later at WC than at BC, so counted with the slow corner's latency that path keeps about +15.7 ps,
where release 1.0.1's layout came out about 5 ps short. smo_ldl keeps 190 ps as its port latency, and its trees now
give 178.7 ps (uplink) and 168.3 ps (precoder build) at BC, so its inputs are timed 11 to 22 ps generously for
hold.

Equivalence
~~~~~~~~~~~

The routed netlists of smo_ssor, smo_sinr (both runs), smo_demap, smo_jobq, smo_wr_dma and smo_tile were proved
equal to their RTL in the default mode, with the macros of smo_jobq, smo_wr_dma and smo_tile compared at their
pins. No check of smo_ldl gave an answer, neither on the synthesized netlists nor on the routed ones. Each ended
with exit 2 because no relation between its registers was found, and none found a difference. Wall time and
memory are the check's own figures.

.. list-table::
   :header-rows: 1
   :widths: 46 30 12 12

   * - Run
     - Verdict
     - Wall
     - Memory
   * - ``make pnr UNIT=smo_ldl``, its last step
     - no answer (exit 2)
     - 1,818 s
     - 5.9 GB
   * - ``make pnr UNIT=smo_ldl BUILD=precoder``, its last step
     - no answer (exit 2)
     - 1,966 s
     - 4.8 GB
   * - ``make eq UNIT=smo_ldl``
     - no answer (exit 2)
     - 1,876 s
     - 6.0 GB
   * - ``make eq UNIT=smo_ldl BUILD=precoder``
     - no answer (exit 2)
     - 2,022 s
     - 4.8 GB
   * - ``make pnr-eq UNIT=smo_ldl EQ_MODE=reset EQ_RESET_CYCLES=3 EQ_BUDGET=1800``
     - no verdict, stopped by hand after 10 minutes to free memory for synthesis of the top
     - 
     - 

The checker asked each time for the reset to be named. The check with ``rst_n`` held for three cycles gave no
answer on release 1.0.1 (:doc:`known_issues`), and this time it was stopped before its end, so it gives no result.

CI run time
-----------

``make ci`` runs its six steps side by side under one ``make -j``. On a clean clone with an empty HOME, on 8 cores
with no other job, ``.ci/run`` took 1,403 s (23 minutes 23 seconds) on 89c2174 and failed in ``make mutants`` alone:
794 tests passed, 0 failed and 48 known to fail, coverage 97.7% of lines, 96.4% of branches and 225 of 225 bins,
formal passed, and mutants 104 passed and 2 failed (90 killed, 14 proved equivalent, 2 waived, and m104 and m108
of smo_idft surviving with no proof, :doc:`known_issues`). Its steps, in seconds from the start of ``make ci``:

.. list-table::
   :header-rows: 1

   * - Step
     - Start
     - End
     - CPU-seconds
   * - lint
     - 0
     - 35
     - 57
   * - elab
     - 0
     - 2
     - 3
   * - test
     - 0
     - 1,267
     - 5,883
   * - coverage
     - 0
     - 615
     - 1,352
   * - formal
     - 0
     - 941
     - 2,605
   * - mutants
     - 1,267
     - 1,392
     - 834

Three changes brought it under the 40 minutes. Each simulation builds its model on one thread, which saves a fifth
to a third of the processor time of a test when eight run at once. ``make mutants`` no longer runs the tests of
the rows proved equivalent, and each copy runs its tests shortest first, so that a row killed by a short test
does not wait for a long one. Before them, on dbcb94c, the run took 2,880 s (test 1,913 s and mutants 951 s
after it); that run also re-ran the mutants' baseline, because a log file beside the clone made its tree differ
from HEAD. The earlier runs below are kept for comparison.

On the same kind of clean clone ``.ci/run`` of release 1.1 passed in 2,486 s (41 minutes 26 seconds) on e8c6c07, over the
specification's 40 minutes. The tree with the repairs to release 1.1 passed ``.ci/run`` on a clean clone with an
empty HOME in 3,447 s on 188a63e (764 passed, 0 failed, 48 known to fail; coverage 97.7% of lines, 96.3% of
branches, 225 of 225 bins; formal 12 of 12; mutants 85 passed: 74 killed, 11 proved equivalent, 2 waived), with the
steps lint 104 s, elab 5 s, test 2,467 s, coverage 1,868 s, formal 1,796 s and mutants 962 s after the tests. That
run shared the 8 cores with unit layouts, equivalence checks and other simulations for most of its time, so it does
not give the time on free cores. The steps of the release 1.1 run, in seconds from the start of ``make ci``:

.. list-table::
   :header-rows: 1

   * - Step
     - Start
     - End
     - CPU-seconds
   * - lint
     - 0
     - 43
     - 65
   * - elab
     - 0
     - 2
     - 5
   * - test (717 passed, 0 failed, 48 known to fail)
     - 0
     - 1,322
     - 6,943
   * - coverage
     - 0
     - 753
     - 1,586
   * - formal
     - 0
     - 709
     - 1,791
   * - mutants (85 passed, 0 failed: 74 killed, 11 proved equivalent, 2 waived)
     - 1,322
     - 2,471
     - 5,381

The mutants wait for the test step's results, so the two run one after the other, and both grew with transform
precoding: about 190 more tests and 25 more mutant rows, whose surviving rows run their whole test lists, the
full-carrier IDFT runs among them. Release 1.0.1's run, on 8 cores that also ran a layout and an equivalence check
of smo_ldl, passed in 1,763 s on 7e403dc:

.. list-table::
   :header-rows: 1

   * - Step
     - Start
     - End
     - CPU-seconds
   * - lint
     - 0
     - 60
     - 45
   * - elab
     - 0
     - 2
     - 1
   * - test (530 passed, 0 failed, 45 known to fail)
     - 0
     - 1,062
     - 4,046
   * - coverage
     - 0
     - 742
     - 1,002
   * - formal
     - 0
     - 703
     - 1,031
   * - mutants (62 passed, 0 failed)
     - 1,062
     - 1,750
     - 3,271

Before, with the steps one after another, ``.ci/run`` passed in 2,807 s on 6463c11 (test 21 minutes, mutants
8.5, coverage 9, formal 7.5, the rest 3) and in 2,895 s on bc02fbd.
