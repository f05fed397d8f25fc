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
     - 200,059 cycles
     - ``make test T=top_full_slot_one_ue``
   * - Same job as eight 1-layer UEs
     - at most 220,000 cycles
     - 210,723 cycles
     - ``make test T=top_full_slot_eight_ues``
   * - Array busy during the full-slot job
     - at least 65%
     - 96.6% (one UE), 91.7% (eight UEs), PERF_ARRAY over the job's cycles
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
     - 171,572 / 393,936 cycles (missed)
     - ``make test T=top_ssor_speed_2sym``
   * - The same job with 4 data symbols: exact / SSOR
     - measured
     - 171,501 / 385,516 cycles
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
     - 230,969 cycles, array busy 91.7%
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
     - 28.547 KiB (42 fakeregfile_64x64, 42 fakeregfile_32x46)
     - ``make synth`` on cb48699
   * - Real 16x16 multipliers in the array
     - exactly 256
     - 256, each built as a 16x8 and a 16x9 partial product (the factorization unit adds 38 of 24x12)
     - ``make synth`` on cb48699
   * - Multipliers of the precoder build
     - equal to the uplink build's
     - 256 pairs and 38 of 24x12, the same as the uplink build
     - ``make synth BUILD=precoder`` on cb48699
   * - SRAM of the precoder build
     - reported beside the uplink build's
     - 32.547 KiB (42 fakeregfile_32x46, 50 fakeregfile_64x64), the uplink build's plus smo_prec's grid staging
     - ``make synth BUILD=precoder`` on cb48699
   * - Line, branch and functional coverage, from top-level tests of both builds
     - 90% each, and every cover bin of ``doc/test_plan.rst``
     - 97.7% of lines, 96.6% of branches, 224 of 225 bins. ``rule_17`` was not hit, because
       ``top_desc_rule_17`` chose job type 2, which release 1.1 accepts
     - ``make coverage``
   * - Worst setup slack at 480 MHz, slow corner, synthesis only, uplink build
     - no negative slack after layout
     - +21 ps by the synthesis layout estimate, -198 ps unbuffered under ideal clocks
     - ``make synth`` on cb48699
   * - The same, synthesis only, precoder build
     - no negative slack after layout
     - +2 ps by the synthesis layout estimate, -270 ps unbuffered under ideal clocks
     - ``make synth BUILD=precoder`` on cb48699
   * - Layout of each unit at 480 MHz: setup and hold at the slow and fast corners, every net routed, no router DRC or antenna violation (table below)
     - no negative slack, no violation
     - met by every unit of both builds but smo_ldl (smo_cmac, smo_ssor, smo_seq, smo_rd_dma, smo_jobq, smo_sinr, smo_wr_dma, smo_tile, smo_demap and smo_stat_mux, and the precoder build's smo_cmac, smo_seq, smo_rd_dma, smo_jobq, smo_wr_dma, smo_tile and smo_prec); smo_ldl missed after two attempts: every net routed, no DRC or antenna violation and hold met, but setup at WC -117.7 ps (uplink, reset recovery from rst_n) and -33.5 ps (precoder build, from the input seq_ldl_gram)
     - ``make pnr UNIT=<unit>`` (``BUILD=precoder``)

Area by unit
------------

Cell and macro area of each unit synthesized alone at the slow corner, and its share of all the units of the same
build. smo_ldl, smo_ssor and smo_jobq were synthesized on the RTL of release 1.0.1 (the banked register file of
smo_ldl, the cap on lambda, RELEASE_PATCH), and smo_seq on its RTL with the column shifts. The other rows were run
by ``make synth-units`` or alone on RTL that has not changed since. smo_ssor's RTL of release 1.0 synthesized again
beside the cap gave 28,047 um2 against the 27,931 of its earlier run, so differences of that size come from the
run, not the RTL. The whole top came to 171,077 um2 in the uplink build (``make synth`` on cb48699) and 175,591 um2
in the precoder build (``make synth BUILD=precoder`` on cb48699), before the banked smo_ldl. Its netlist is flat,
so the report gives no area by unit. The units alone leave out the top's own logic and the optimization across
unit boundaries. Banking smo_ldl's register file took it from 32,722 um2 to 21,913 um2 (uplink) and from
32,969 um2 to 22,154 um2 (precoder build). smo_ssor, now the second largest unit, stays above the specification's
limit of half the array's area (:doc:`known_issues`).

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
configuration (``syn/config.mk``) and the synthesis constraints (``syn/smo.sdc``: 480 MHz, 50 ps uncertainty, input
delays of 5% / 30% and output delays of 2% / 30% of the period as minimum / maximum). The core of every unit is sized
for 50% utilization of the synthesized area (the flow has no default). smo_ldl once needed a core for 30% and a
placement density of 0.45, because at 50% its global routing asked for 89% of every layer's tracks and found 78%
of the die over capacity. The cause was the operand network of its register file (:doc:`ldl`, "Wiring of the
factorization unit"). With the register file banked by lane it is laid out on the same configuration as every
other unit, and that override is gone. The register files are placed as macros. Timing is signed off on extracted
parasitics at the slow corner (WC: SS libraries, 0.63 V, 100 C) and the fast corner (BC: FF libraries, 0.77 V,
25 C), both for setup and for hold, and rst_n is timed (recovery and removal) from the clock tree on, once placement
has buffered it. The wiring between the units and smo_top's own reset synchronizer are not laid out. The tools that
run the flow are listed in ``tools/README.rst``.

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

Each row below is one run of ``make pnr UNIT=<unit>`` (``BUILD=precoder`` where given) under the configuration of
the commit in the last column: 654fc68 is the first configuration, 2a4fa4e adds a second hold repair after the clock
tree (``syn/hold_first.tcl``), aff9743 adds the port latency and 7c3b6ee the 10 ps hold margin; fc2a302 and 7e8a181
only add the latency figures of smo_ssor and smo_seq, 940c314 gives smo_ldl its smaller utilization, and 3b10009
takes that back, so every unit is laid out on one configuration from then on. The units
of the earlier configurations were signed off before the port latency and are not run again, because their RTL has
not changed since. Slacks are the worst over all endpoints, with the total negative slack after the slash where
there is one. Power is the flow's estimate at its default switching activity. Run time and peak memory are those of
``/usr/bin/time -v make pnr UNIT=...`` with 3 or 4 cores on a machine shared with other jobs, and include the
equivalence check of the routed netlist. ``make pnr`` over a whole build has not been run in one call. Setup at the
fast corner is met by every unit.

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

Where a unit misses, its worst paths are listed in :doc:`known_issues`.

CI run time
-----------

``make ci`` runs its six steps side by side under one ``make -j``. On a clean clone with an empty HOME, on 8 cores
that also ran a layout and an equivalence check of smo_ldl, ``.ci/run`` passed in 1,763 s on 7e403dc, within the
half hour that the requirements aim at. The steps of that run, in seconds from the start of ``make ci``:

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
