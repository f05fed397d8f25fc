# Sotkamo-MIMO

Soft-output MMSE MIMO detector for a 32-port, 8-layer 5G NR uplink, in hand-written SystemVerilog. One array of
64 complex MACs (256 real 16x16 multipliers) forms the MMSE weights of each PRB and applies them to the PRB's data
symbols, and a max-log demapper writes 8-bit LLRs in NR codeword order, ready for the LDPC decoder. The block is
driven by 64-byte job descriptors in a ring in memory, a doorbell register over AXI4-Lite, and one 512-bit AXI4
manager for all data.

This tree is release 1.0, which the BUILD register reports (RELEASE_MAJOR 1, RELEASE_MINOR 0, so 0x00010000 in
the uplink build and 0x00010001 in the precoder build). Both builds are complete, every feature below is built, and
the accuracy targets are met on the specified channel models. Every unit of both builds but smo_ldl meets setup and
hold at 480 MHz at both corners after routing (`make pnr UNIT=<unit>`). smo_ldl is routed in both builds with no
DRC violation and hold met, but after two attempts it misses setup at the slow
corner, by 117.7 ps on its reset input in the uplink build and by 33.5 ps on a Gram input in the precoder build.
That miss, the SSOR speed and area targets, which are missed, and the cases outside the specified conditions that
miss their limits are in the known issues below and in `doc/release_notes.rst`.

```
 AXI4-Lite --> smo_jobq --PRB commands--> smo_rd_dma ==AR/R==> memory
                  ^   |                       |  in-order reorder buffer, 320 beats
                  |   +--job config--+        v
                  |                  |     smo_tile --> smo_seq <==> smo_cmac (8 x 8 CMAC)
                  |                  +---> smo_ldl <------'  |  <==> smo_ssor (SSOR inverse on the array)
                  |                    (LDL^H, binary32)     v
                  |                          |           smo_demap --> smo_sinr (reports)
                  +-- done / completion -- smo_wr_dma <-------'-------------'
                                             ^   ==AW/W/B==> memory
                                             '-- grid bursts -- smo_prec <-- port sums of smo_seq
                                                                (precoder build)
```

## Features

- Exact-mode MMSE detection per PRB: noise whitening, Gram matrix, LDL^H factorization of G + I in binary32,
  bias removal and SINR scaling folded into the weights, weight apply at four array cycles per subcarrier for any
  layer count from 1 to 8.
- QPSK, 16-QAM, 64-QAM and 256-QAM per layer, mixed in one PRB; exact max-log LLRs saturated to 8 bits.
- Up to 64 PRB groups, 32 UEs and 64 UE layers per job; per-UE LLR addressing in NR layer-mapping and
  frequency-first order; per-layer SINR and EVM report records; completion ring and level interrupt.
- Weights kept precise across unequal layers and ports: each column of the whitened channel is read at full scale
  through its own left shift, column j of M = diag(lambda) A^-1 is scaled back by the same power of two, and each
  row of M has its own exponent, so a layer 30 dB below the others in the same PRB, or a near UE of the precoder
  beside far ones, keeps its 16 bits. The noise variances are floored at 2^-6 of the median port's, so a dead
  antenna costs the other ports nothing while a port with a blocker keeps its own, smaller weight.
- Two job slots, read reorder buffer for 32 outstanding reads in any order, 128 outstanding writes, 4 KiB burst
  splitting, read and write errors confined to their own job.
- SSOR mode for short jobs, in both builds: the job's one to four symmetric sweeps with its relaxation factor give
  the starting point, a fixed symmetric Gauss-Seidel operator squared six times refines it into an approximate
  inverse on the same array, and gain, noise and interference are measured on the filter that is used. Exact and
  SSOR jobs may share the two job slots.
- Two builds from one top, `smo_top #(.PRECODER(0|1))`. The precoder build adds a reciprocity-based RZF downlink
  precoder on the same array and factorization unit: per PRB it factors `H^H H + alpha I`, forms the weights with
  each layer's column normalized to unit power, and applies them transposed to the downlink layer symbols of every
  symbol in the job's mask, writing the 32-port output grid at 32 bytes a cycle (`doc/precoder.rst`). Detection
  and precoding jobs share the descriptor ring and the two job slots. The uplink build completes precoding jobs
  UNSUPPORTED and contains none of the precoder's logic.

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Full-slot job, one 8-layer UE, 256-QAM, doorbell to interrupt | at most 220,000 cycles | 200,059 cycles | `make test T=top_full_slot_one_ue` |
| Same job as eight 1-layer UEs | at most 220,000 cycles | 210,723 cycles | `make test T=top_full_slot_eight_ues` |
| Array busy during the full-slot job | at least 65% | 96.6% (one UE), 91.7% (eight UEs), PERF_ARRAY over the job's cycles | `make test T=top_full_slot_one_ue`, `make test T=top_full_slot_eight_ues` |
| Reported per-layer SINR against double-precision MMSE, 0 to 30 dB, i.i.d. and rho 0.7 | within 0.25 dB | within 0.0005 dB | `make test T='top_case_accuracy_*'` |
| Effective SINR of QPSK layers measured from the LLRs, 0 to 30 dB after equalization, both channel models | within 0.25 dB | within 0.082 dB | `make test T='top_case_effective_sinr_*'` |
| Eight layers of one PRB spread over 0 to 30 dB, SINR the weights deliver against double-precision MMSE | within 0.25 dB | 0.001 dB (i.i.d.), 0.002 dB (rho 0.7) | `make test T='top_case_layer_spread_*0to30db'` |
| The same spread at rho 0.7 beside one port 20 dB or 40 dB louder in noise, exact and SSOR | the mode's target | 0.001 dB exact, 0.012 dB SSOR | `make test T='top_case_*layer_spread_corr07_loud_port_*'` |
| One layer of each modulation per PRB with kmin above 0, LLRs against the reference model | bit-exact, within 0.25 dB | bit-exact, met | `make test T='top_case_single_layer_each_modulation*'` |
| Two 4-layer UEs 20 dB apart; a 1-layer QPSK group beside an 8-layer 256-QAM group 25 dB apart | within 0.25 dB | met | `make test T='top_case_two_ues_20db_apart*,top_case_groups_25db_apart*'` |
| A dead port (zero samples, zero variance) beside 31 ports, delivered SINR, exact and SSOR, 0 to 30 dB | within 0.25 dB | worst 0.109 dB over 300 PRBs a point | `make test T=gen_noise_floor_dead_port` |
| One port 36 dB louder in noise, one port 10 dB quieter, exact and SSOR | the mode's target | met | `make test T='top_case_noise_*,top_case_ssor_noise_*'` |
| SSOR, two sweeps, per-layer SINR (reported and delivered by the weights) against double-precision MMSE, 0 to 30 dB, both channel models | within 1 dB of exact mode | within 0.023 dB of MMSE (exact mode is within 0.0005 dB) | `make test T='top_case_ssor_accuracy_*'` |
| SSOR with one and four sweeps, omega 0.5 to 1.5 | within 1 dB of exact mode | within 0.017 dB of MMSE | `make test T='top_case_ssor_sweeps*'` |
| 273 PRBs, one 8-layer UE, 256-QAM, 2 data symbols: exact / SSOR | SSOR not slower than exact | 171,572 / 393,936 cycles (missed) | `make test T=top_ssor_speed_2sym` |
| The same job with 4 data symbols: exact / SSOR | measured | 171,501 / 385,516 cycles | `make test T=top_ssor_speed_4sym` |
| An exact job behind a 4-symbol SSOR job in the other slot | measured | done at 552,160 cycles, against 171,904 alone | `make test T=top_ssor_pair_4sym` |
| smo_ssor state | at most 6 KiB of flops, in arrays of at most 4,096 bits | 39,982 bits by the RTL count (`doc/units/ssor.rst`), 37,343 registers | the count by reading, `make synth UNIT=smo_ssor` for the registers |
| smo_ssor area | at most half of smo_cmac's (24,938 um2) | 27,931 um2 (missed) | `make synth UNIT=smo_ssor` |
| Full-slot precoding job, 273 PRBs, one 8-layer group, 14 symbols, doorbell to interrupt | at most 240,000 cycles | 230,969 cycles, array busy 91.7% | `make test T=top_precoder_full_slot` |
| Same job as eight 1-layer UEs | at most 240,000 cycles | 231,881 cycles, array busy 91.4% | `make test T=top_precoder_full_slot_eight_ues` |
| Precoding: per-layer SINR at each UE from the output grid against double-precision RZF, 0 to 30 dB, i.i.d. and rho 0.7 | within 0.25 dB | within 0.0053 dB, grid bit-exact with the model | `make test T='top_case_precoder_accuracy_*'` |
| Precoding with the UEs' channel gains spread over 30 dB, SINR at each UE against double-precision RZF | within 0.25 dB | 0.0026 dB (i.i.d.), 0.0035 dB (rho 0.7) | `make test T='top_case_precoder_ue_gain_spread_*'` |
| Precoding to eight UEs whose column shifts run from 0 to 15 | within 0.25 dB | 0.0023 dB | `make test T=top_case_precoder_ue_column_shifts_0to15` |
| SRAM of the uplink build | at most 32 KiB | 28.547 KiB (42 fakeregfile_64x64, 42 fakeregfile_32x46) | `make synth` on cb48699 |
| Real 16x16 multipliers in the array | exactly 256 | 256, each built as a 16x8 and a 16x9 partial product (the factorization unit adds 38 of 24x12) | `make synth` on cb48699 |
| Multipliers of the precoder build | equal to the uplink build's | 256 pairs and 38 of 24x12, the same as the uplink build | `make synth BUILD=precoder` on cb48699 |
| SRAM of the precoder build | reported beside the uplink build's | 32.547 KiB (42 fakeregfile_32x46, 50 fakeregfile_64x64), the uplink build's plus smo_prec's grid staging | `make synth BUILD=precoder` on cb48699 |
| Line, branch and functional coverage, from top-level tests of both builds | 90% each, and every cover bin of `doc/test_plan.rst` | 97.5% of lines, 95.8% of branches, 187 of 187 bins | `make coverage` |
| Worst setup slack at 480 MHz, slow corner, synthesis only, uplink build | no negative slack after layout | +21 ps by the synthesis layout estimate, -198 ps unbuffered under ideal clocks | `make synth` on cb48699 |
| The same, synthesis only, precoder build | no negative slack after layout | +2 ps by the synthesis layout estimate, -270 ps unbuffered under ideal clocks | `make synth BUILD=precoder` on cb48699 |
| Layout of each unit at 480 MHz: setup and hold at the slow and fast corners, every net routed, no router DRC or antenna violation (table below) | no negative slack, no violation | met by every unit of both builds but smo_ldl (smo_cmac, smo_ssor, smo_seq, smo_rd_dma, smo_jobq, smo_sinr, smo_wr_dma, smo_tile, smo_demap and smo_stat_mux, and the precoder build's smo_cmac, smo_seq, smo_rd_dma, smo_jobq, smo_wr_dma, smo_tile and smo_prec); smo_ldl missed after two attempts: every net routed, no DRC or antenna violation and hold met, but setup at WC -117.7 ps (uplink, reset recovery from rst_n) and -33.5 ps (precoder build, from the input seq_ldl_gram) | `make pnr UNIT=<unit>` (`BUILD=precoder`) |
| The array (smo_cmac) after layout | measured | +123 ps setup at WC, +3.6 ps hold at BC, core 99,554 um2 at 57.4% utilization, 161 mW (WC) and 267 mW (BC), no macros | `make pnr UNIT=smo_cmac` |
| Routed netlists equal to their RTL | every unit proved | proved for every routed unit in the table below, macros compared at their pins. smo_ldl of the precoder build was proved on a second run of its layout, after the first run's check gave no answer | `make pnr UNIT=<unit>`, `make pnr-eq UNIT=smo_ldl BUILD=precoder` |
| Synthesized netlist of each unit equal to its RTL | every unit proved | proved for every unit: smo_cmac, smo_demap, smo_jobq, smo_ldl, smo_prec, smo_rd_dma, smo_seq, smo_sinr, smo_ssor, smo_stat_mux, smo_tile and smo_wr_dma, in both builds where the unit differs, and smo_seq, smo_ldl and smo_ssor again on their RTL with the column shifts; the whole top gave no answer | `make eq UNIT=<unit>` (`BUILD=precoder`) |
| Top-level tests on the synthesized netlist from unknown values | pass, every control output known after reset | smoke and ssor_smoke (uplink), smoke, ssor_smoke and precoder_smoke (precoder build) pass with the RTL run's cycle counts | `make gate`, `make gate BUILD=precoder` on b0b111a (RTL of cb48699) |

The full-slot figures are against the test memory of `doc/interface.rst` (read and write-response latency uniform
from 240 to 720 cycles).

### Layout

The uplink top holds about 1.33 million cells, far past the 40,000 up to which a block is laid out whole, so
`make pnr` lays out the units one at a time, each from its own netlist of `make synth UNIT=...`, with one flow
configuration (`syn/config.mk`) and the synthesis constraints (`syn/smo.sdc`: 480 MHz, 50 ps uncertainty, input
delays of 5% / 30% and output delays of 2% / 30% of the period as minimum / maximum). The core is sized for 50%
utilization of the synthesized area (the flow has no default), except smo_ldl's: at 50% its global routing asked
for 89% of every layer's tracks and found 78% of the die over capacity, so it gets a core for 30% and a placement
density of 0.45 (`syn/config.mk`). The register files are placed as macros. Timing is signed off on extracted
parasitics at the slow corner (WC: SS libraries, 0.63 V, 100 C) and the fast corner (BC: FF libraries, 0.77 V,
25 C), both for setup and for hold, and rst_n is timed (recovery and removal) from the clock tree on, once placement
has buffered it. The wiring between the units and smo_top's own reset synchronizer are not laid out. The tools that
run the flow are listed in `tools/README.rst`.

Since the column shifts the port delays of a unit also count the clock latency of the registers beside it on the
same tree, because a neighbouring unit's register launches and captures as late as the unit's own. The figure is the
mean latency at the unit's registers at the fast corner, taken from the unit's own clock-tree report
(`make pnr-latency UNIT=...`, `4_clock_latency.rpt`), and `syn/smo.sdc` states it per unit with the reason. It is
added to the minimum and maximum input delays and taken off the output delays alike. The slow corner's latency is
70 to 150 ps larger, so inputs are timed at WC as launched that much early, and the sign-off report prints setup
from the inputs beside both latencies (`doc/known_issues.rst` lists the one unit whose input margin is smaller than
that difference). Every hold repair of the flow times both corners. The last one works on
global-route estimates, and on one unit routing took 6.6 ps of hold back at BC after that repair had met it by
0.1 ps, so hold is now repaired to a margin of 10 ps (`HOLD_SLACK_MARGIN`).

Each row below is one run of `make pnr UNIT=<unit>` (`BUILD=precoder` where given) under the configuration of the
commit in the last column: 654fc68 is the first configuration, 2a4fa4e adds a second hold repair after the clock
tree (`syn/hold_first.tcl`), aff9743 adds the port latency and 7c3b6ee the 10 ps hold margin; fc2a302 and 7e8a181
only add the latency figures of smo_ssor and smo_seq, and 940c314 gives smo_ldl its smaller utilization. The units of the earlier configurations were signed off
before the port latency and are not run again, because their RTL has not changed since. Slacks are the worst over
all endpoints, with the total negative slack after the slash where there is one; power is the flow's estimate at
its default switching activity. Run time and peak memory are those of `/usr/bin/time -v make pnr UNIT=...` with
3 or 4 cores on a machine shared with other jobs, and include the equivalence check of the routed netlist.
`make pnr` over a whole build has not been run in one call. Setup at the fast corner is met by every unit.

| Unit | Setup, WC (ps) | Hold, BC (ps) | Hold, WC (ps) | Core (um2), utilization | Cells, macros | Power WC / BC (mW) | Routed, DRC, antennas | Routed netlist equal to RTL | Time, peak memory | Config |
|---|---|---|---|---|---|---|---|---|---|---|
| smo_cmac | +123 | +3.6 | +63 | 99,554, 57.4% | 432,896, 0 | 161 / 267 | all, 0, 0 | proved | 55:28, 5.6 GB | 2a4fa4e |
| smo_ssor | +123.8 | +4.9 | +40.2 | 55,980, 58.3% | 261,254, 0 | 29.7 / 47.9 | all, 0, 0 | proved | 32:15, 5.85 GB | fc2a302 |
| smo_ldl (first attempt) | stopped at global routing: congestion over 78% of the die | | | core for 50% of the synthesized area, 59.7% after the clock tree | | | not routed | not reached | 57:45, 3.79 GB | a3729c5 |
| smo_ldl (second attempt) | -117.7 / -1,071.6 | +0.3 | +48.7 | 108,950, 38.6% | 341,574, 0 | 48.6 / 78.9 | all, 0, 0 | proved | 1:34:25, 12.9 GB | 940c314 |
| smo_seq | +341.3 | +8.2 | +34.7 | 20,055, 64.0% | 98,420, 0 | 23 / 37.7 | all, 0, 0 | proved | 13:05, 2.08 GB | 7e8a181 |
| smo_rd_dma | +388.5 | +5.8 | +27.4 | 28,962, 55.8% | 55,786, 40 | 121 / 128 | all, 0, 0 | proved, macros as black boxes | 6:25, 1.07 GB | aff9743 |
| smo_jobq | +220.4 | +4.0 | +24.5 | 20,424, 57.8% | 81,717, 2 | 16.6 / 23.6 | all, 0, 0 | proved, macros as black boxes | 8:29, 1.87 GB | aff9743 |
| smo_sinr | +264 | +6.4 | +37 | 18,188, 60.8% | 86,423, 0 | 12.2 / 19.8 | all, 0, 0 | proved | 19:52, 2.2 GB | 2a4fa4e |
| smo_wr_dma | +348 | +3.1 | +19 | 17,304, 63.9% | 78,436, 12 | 46 / 54.5 | all, 0, 0 | proved, macros as black boxes | 6:14, 2.1 GB | 2a4fa4e |
| smo_tile | +651.5 | +2.5 | +32.4 | 14,795, 59.5% | 46,334, 30 | 93.2 / 101 | all, 0, 0 | proved, macros as black boxes | 5:11, 0.96 GB | aff9743 |
| smo_demap | +536 | +6.5 | +32 | 8,002, 59.0% | 35,735, 0 | 4.62 / 7.43 | all, 0, 0 | proved | 6:07, 0.9 GB | 654fc68 |
| smo_stat_mux | +535 | +9.9 | +30 | 28, 57.6% | 142, 0 | 0.047 / 0.075 | all, 0, 0 | proved | 1:01, 0.4 GB | 2a4fa4e |
| smo_cmac, precoder build | +63.2 | +5.2 | +47.8 | 99,163, 56.2% | 419,652, 0 | 190 / 316 | all, 0, 0 | proved | 31:34, 5.51 GB | 7c3b6ee |
| smo_ldl, precoder build (first attempt) | stopped at global routing: congestion over 85% of the die | | | core for 50% of the synthesized area | | | not routed | not reached | 56:36, 3.88 GB | a3729c5 |
| smo_ldl, precoder build (second attempt) | -33.5 / -51.7 | +0.3 | +38.0 | 109,664, 39.3% | 334,864, 0 | 40.7 / 65.9 | all, 0, 0 | proved on a second run with the same figures (41:48, 12.9 GB). The first run's check found no partner for 768 registers and gave no answer after 32 minutes | 1:54:12, 13.6 GB | 940c314 |
| smo_seq, precoder build | +248.7 | +8.8 | +30.8 | 22,390, 67.3% | 119,142, 0 | 17.7 / 28.7 | all, 0, 0 | proved | 8:10, 2.59 GB | 7e8a181 |
| smo_rd_dma, precoder build | +404.2 | +3.0 | +35.4 | 29,044, 56.1% | 57,021, 40 | 121 / 129 | all, 0, 0 | proved, macros as black boxes | 3:35, 1.08 GB | 1bb5876 |
| smo_jobq, precoder build (first attempt) | +355.8 | -6.6 / -16.0 | +28.4 | 20,656, 58.0% | 83,345, 2 | 19.7 / 28.7 | all, 0, 0 | proved, macros as black boxes | 8:18, 1.94 GB | 98a9325 |
| smo_jobq, precoder build (second attempt) | +344.0 | +5.6 | +36.0 | 20,656, 58.4% | 84,214, 2 | 19.7 / 28.7 | all, 0, 0 | proved, macros as black boxes | 4:36, 2.01 GB | 98a9325 and a 10 ps hold margin, as 7c3b6ee |
| smo_wr_dma, precoder build | +325.3 | +4.2 | +21.6 | 17,403, 60.1% | 71,158, 12 | 47.1 / 56.3 | all, 0, 0 | proved, macros as black boxes | 5:15, 1.98 GB | 7c3b6ee |
| smo_tile, precoder build | +730.0 | +0.7 | +26.5 | 14,802, 59.2% | 46,330, 30 | 94.5 / 102 | all, 0, 0 | proved, macros as black boxes | 3:28, 0.94 GB | 7c3b6ee |
| smo_prec, precoder build | +354.0 | +1.7 | +18.5 | 6,327, 54.6% | 12,276, 8 | 24.4 / 26 | all, 0, 0 | proved, macros as black boxes | 3:26, 0.46 GB | aff9743 |

Every row is by `make pnr UNIT=<unit>`. Where a unit misses, its worst paths are listed in `doc/known_issues.rst`.

### Area by unit

Cell and macro area of each unit synthesized alone at the slow corner, and its share of all the units of the same
build. smo_seq, smo_ldl and smo_ssor were synthesized on their RTL with the column shifts. The other rows were run
by `make synth-units` or alone on RTL that has not changed since. The whole top comes to 171,077 um2 in the uplink
build (`make synth` on cb48699) and 175,591 um2 in the precoder build (`make synth BUILD=precoder` on cb48699).
Its netlist is flat, so the report gives no area by unit. Before the smo_ssor rebuild the whole uplink top came to
201,943 um2, of which the old smo_ssor was 59,071 um2. The units alone leave out the top's own logic and the
optimization across unit boundaries. The array is 28.7% of the uplink build's units, and smo_ssor is third at
16.1%, above the specification's limit of half the array's area (`doc/known_issues.rst`).

| Unit | Uplink build (um2, share) | Precoder build (um2, share) | Measured by |
|---|---|---|---|
| smo_cmac | 49,877 (28.7%) | 49,694 (27.9%) | `make synth UNIT=smo_cmac`, `make synth UNIT=smo_cmac BUILD=precoder` |
| smo_ldl | 32,655 (18.8%) | 32,969 (18.5%) | `make synth UNIT=smo_ldl`, `make synth UNIT=smo_ldl BUILD=precoder` |
| smo_ssor | 27,931 (16.1%) | 27,931 (15.7%) | `make synth UNIT=smo_ssor` (no `PRECODER` parameter, the same in both builds) |
| smo_rd_dma | 14,351 (8.3%) | 14,354 (8.1%) | `make synth UNIT=smo_rd_dma`, `make synth UNIT=smo_rd_dma BUILD=precoder` |
| smo_jobq | 10,221 (5.9%) | 10,342 (5.8%) | `make synth UNIT=smo_jobq`, `make synth UNIT=smo_jobq BUILD=precoder` |
| smo_seq | 10,070 (5.8%) | 11,184 (6.3%) | `make synth UNIT=smo_seq`, `make synth UNIT=smo_seq BUILD=precoder` |
| smo_sinr | 9,123 (5.3%) | 9,123 (5.1%) | `make synth UNIT=smo_sinr` (no `PRECODER` parameter, the same in both builds) |
| smo_wr_dma | 8,434 (4.9%) | 8,471 (4.8%) | `make synth UNIT=smo_wr_dma`, `make synth UNIT=smo_wr_dma BUILD=precoder` |
| smo_tile | 6,836 (3.9%) | 6,842 (3.8%) | `make synth UNIT=smo_tile`, `make synth UNIT=smo_tile BUILD=precoder` |
| smo_demap | 4,014 (2.3%) | 4,014 (2.3%) | `make synth UNIT=smo_demap` (no `PRECODER` parameter, the same in both builds) |
| smo_prec | not in this build | 3,145 (1.8%) | `make synth UNIT=smo_prec` |
| smo_stat_mux | 15 (under 0.1%) | 15 (under 0.1%) | `make synth UNIT=smo_stat_mux` (no `PRECODER` parameter, the same in both builds) |
| All units | 173,527 (100%) | 178,084 (100%) | the sum of the rows above |

The column shifts changed three units. Before them (the specification's commit 67febaf, synthesized again for
this comparison) and after:

| Unit | Uplink, before / after (um2) | Precoder build, before / after (um2) | Measured by |
|---|---|---|---|
| smo_seq | 9,845 / 10,070 (+2.3%) | 10,872 / 11,184 (+2.9%) | `make synth UNIT=smo_seq` (`BUILD=precoder`) |
| smo_ldl | 32,733 / 32,655 | 33,109 / 32,969 | `make synth UNIT=smo_ldl` (`BUILD=precoder`) |
| smo_ssor | 28,897 / 27,931 (-3.3%) | the same | `make synth UNIT=smo_ssor` |

smo_seq grew by a shifter on one operand bus and eight 4-bit shifts per channel buffer. smo_ldl lost a little with
its rounding stage rebuilt around the shifted exponents. smo_ssor gave up area in its readout beside the change.

## Using it

The specification is `doc/interface.rst` with `doc/arithmetic.rst`, `doc/ldl.rst`, `doc/ssor.rst` and, for the
precoder build, `doc/precoder.rst`; the design is described in `doc/architecture.rst` and `doc/units/`. Software sees the block through `sw/include/smo_regs.h`.
What release 1.0 contains and misses, and how to tell its builds apart, is summed up in `doc/release_notes.rst`.

The tests need numpy and py3gpp 0.6.0. On a fresh clone we set up a venv under `build/` as `.ci/run` does, and
then run the quick checks:

```
python3 -m venv build/venv
build/venv/bin/pip install numpy py3gpp==0.6.0
export PATH=$PWD/build/venv/bin:$PATH
make lint
make elab
make test T=top_smoke
```

| Command | What it does |
|---|---|
| `make all` | lint, test and elab, the default target |
| `make lint` | the Verible format check of every RTL and testbench file, then Verilator `-Wall` and slang on both builds |
| `make format` | rewrites every RTL and testbench file in place in the Verible format |
| `make format-check` | the Verible format check alone, the first step of `make lint` |
| `make test` | every unit and top-level test; `make test T='glob'` selects |
| `make soak` | the named random seeds of both builds in `dv/tests/cases/soak.list`, two simulations at a time, with the cycles and time of each run (outside CI, `doc/test_plan.rst`) |
| `make elab` | design-rule check of both builds (latches, loops, undriven and multiply driven nets) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its test |
| `make synth` | synthesis at 480 MHz on ASAP7, slow corner; `UNIT=` selects a unit, `BUILD=precoder` the other build |
| `make synth-units` | every unit synthesized alone, one line of figures each |
| `make eq` | equivalence of the synthesized netlist with its RTL; `UNIT=` selects a unit (outside CI) |
| `make pnr` | layout of every unit of the uplink build at both corners, its sign-off figures and the equivalence of each routed netlist with its RTL; `BUILD=precoder` the units of the other build, `UNIT=` one unit (outside CI) |
| `make pnr-unit` | the layout of the one unit named by `UNIT=` (`BUILD=` as above), the step that `make pnr` repeats for each unit (outside CI) |
| `make pnr-eq` | the equivalence check that ends `make pnr-unit`, alone, on the routed netlist an earlier `make pnr` left (`UNIT=`, `BUILD=`); `EQ_MODE=reset EQ_RESET_CYCLES=N` compares only after `rst_n` has been held low for N cycles (outside CI, `tools/README.rst`) |
| `make pnr-latency` | the flow of `make pnr` up to the clock tree for one unit (`UNIT=`, `BUILD=`), and the clock latency at its registers at each corner, the figure that `syn/smo.sdc` takes for the unit's port delays (outside CI) |
| `make gate` | short top-level tests on the netlist of `make synth` from unknown values; `BUILD=precoder` the other build (outside CI, `dv/gate/README.rst`) |
| `make gate-unit` | the unit tests of one unit (`UNIT=smo_prec BUILD=precoder` or `UNIT=smo_tile`, either build) on its routed netlist of `make pnr` from unknown values, each beside its RTL run (outside CI, `dv/gate/README.rst`) |
| `make coverage` | line, branch and functional coverage (the cover bins of `doc/test_plan.rst`) from top-level tests of both builds under Verilator, with the two builds and the tests side by side on `JOBS` cores |
| `make coverage-report` | the work of `make coverage` under a make without `-j`, which runs it one step at a time |
| `make formal` | SymbiYosys proofs of the FIFO, the read reorder buffer and the write DMA's job accounting at small sizes (`doc/formal.rst`), and the eqy proof of each mutant proved equivalent |
| `make ci` | lint, test, elab, mutants, coverage and formal: the test command of `.ci/run`. On a clean clone with an empty HOME (8 cores, beside other jobs) `.ci/run` passed in 2,807 s on 6463c11 (test 21 minutes, mutants 8.5, coverage 9, formal 7.5, the rest 3) and in 2,895 s on bc02fbd |
| `make tool-versions` | prints the versions of the synthesis, simulation, equivalence and layout tools |
| `make clean` | removes `build/`, the venv above included |

`.ci/run` installs what the checks need, sets up the same venv and runs `make ci`. The tools that run each step,
and their versions, are listed in `tools/README.rst`.

## Known issues

The full list, with figures and the make target that measured each, is `doc/known_issues.rst`. In short:

- Layout: smo_ldl misses setup at the slow corner after two attempts, by 117.7 ps in the uplink build (reset
  recovery from rst_n, and -21.2 ps between registers) and by 33.5 ps in the precoder build (from its Gram input),
  though it routes with no DRC violation (`make pnr UNIT=smo_ldl`). Its routed netlists of both builds are proved
  equal to the RTL, the precoder build's on a second run, and a check of that netlist from a reset held for two
  cycles gave no answer. Every other unit of both builds meets setup and hold at both corners after routing, with
  its routed netlist proved equal to its RTL. The wiring between units is timed by synthesis only, the whole top has no equivalence
  verdict, and no gate-level run covers the routed top, because the layout goes unit by unit. Only smo_prec
  and smo_tile have had their unit tests run on their routed netlists (`make gate-unit`).
- Accuracy, outside the specified conditions: a layer 60 dB below the others is limited by the 16-bit whitened
  channel under one tile exponent (its reported SINR 0.58 dB off), beta's 18-bit limit, reached near 65 dB SINR
  at llr_scale 512, turns 256-QAM LLRs at +-127 to the wrong sign, and a port 20 dB or more quieter in noise than the rest costs exact mode
  0.18 to 1.4 dB and SSOR far more. SSOR misses its 1 dB on a rank-deficient three-layer channel, and reports a
  SINR up to 0.81 dB above what its weights deliver on the unit-directions case.
- SSOR: slower than exact mode (393,936 against 171,572 cycles on the 2-symbol job), an exact job in the other slot
  waits for a whole SSOR job, and smo_ssor is 27,931 um2 against the specification's limit of half the array
  (24,938 um2).
- Timing before layout: both builds miss 480 MHz under ideal clocks (-198 ps and -270 ps by `make synth` and
  `make synth BUILD=precoder`) and meet it by the synthesis layout estimate (+21 ps and +2 ps).
- Verification: the lowest row exponent of M is reached by no test, the netlist equivalence proofs leave the
  start state free and take reads past the end of an array as free, and a random-start run never begins with the
  reset synchronizer at 0, because the testbench sets it to 1 then so that the units see the reset's edge. In one
  sequencer unit case (`seq_release_wait_passes_lime`, known-fail) smo_seq's checker and the engine disagree on
  when a dropped Gram pass ends, with no data wrong.

