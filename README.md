# Sotkamo-MIMO

Soft-output MMSE MIMO detector for a 32-port, 8-layer 5G NR uplink, in hand-written SystemVerilog. One array of
64 complex MACs (256 real 16x16 multipliers) forms the MMSE weights of each PRB and applies them to the PRB's data
symbols, and a max-log demapper writes 8-bit LLRs in NR codeword order, ready for the LDPC decoder. The block is
driven by 64-byte job descriptors in a ring in memory, a doorbell register over AXI4-Lite, and one 512-bit AXI4
manager for all data.

This tree is release 1.1 with its repairs, which the BUILD register reports as 1.1 (0x00010100 in the uplink
build, 0x00010101 in the precoder build). Release 1.1 adds transform precoding (DFT-s-OFDM) to detection. What
each release contains and misses is in `doc/release_notes.rst`, and the sign-off figures of every unit (synthesis,
area, layout at both corners, equivalence, gate-level runs) are in `doc/signoff.rst`.

```
 AXI4-Lite --> smo_jobq --PRB commands--> smo_rd_dma ==AR/R==> memory
                  ^   |                       |  in-order reorder buffer, 320 beats
                  |   +--job config--+        v
                  |                  |     smo_tile --> smo_seq <==> smo_cmac (8 x 8 CMAC)
                  |                  +---> smo_ldl <------'  |  <==> smo_ssor (SSOR inverse on the array)
                  |                    (LDL^H, binary32)     |  <==> smo_idft (IDFT of TP UEs, phase 2)
                  |                          |               v
                  |                          |           smo_demap --> smo_sinr (reports)
                  +-- done / completion -- smo_wr_dma <-------'-------------'
                                             ^   ==AW/W/B==> memory
                                             '-- grid bursts -- smo_prec <-- port sums of smo_seq
                                                                (precoder build)
```

## Features

- Exact-mode MMSE detection per PRB: noise whitening, Gram matrix, LDL^H factorization of G + I in binary32, bias
  removal and SINR scaling folded into the weights, and a weight apply at four array cycles per subcarrier for any
  layer count from 1 to 8.
- QPSK to 256-QAM per layer, mixed in one PRB, with exact max-log LLRs saturated to 8 bits and written in NR
  codeword order per UE.
- Up to 64 PRB groups, 32 UEs and 64 UE layers per job, per-layer SINR and EVM reports, a completion ring and a
  level interrupt, two job slots, and read and write errors confined to their own job.
- Per-column shifts of the whitened channel, per-row exponents of the weights and a noise floor at 2^-6 of the
  median port's, so a weak layer, a near UE or a dead port costs the others no precision.
- SSOR mode for short jobs, with one to four sweeps and a relaxation factor, in both builds.
- Transform precoding (DFT-s-OFDM) in job type 2: single-layer TP UEs on any of the 53 sizes from 1 to 270 PRBs,
  QPSK to 256-QAM or pi/2-BPSK, equalized per subcarrier beside other UEs and then taken through an M-point IDFT
  on the same array in two passes through a scratch area in memory, with no multiplier and no SRAM added
  (`doc/units/idft.rst`).
- Two builds from one top, `smo_top #(.PRECODER(0|1))`. The precoder build adds a reciprocity-based RZF downlink
  precoder on the same array and factorization unit, writing a 32-port output grid (`doc/precoder.rst`). The
  uplink build completes precoding jobs UNSUPPORTED and contains none of the precoder's logic.

## Measured results

Each figure gives the make target and the commit it was measured on. Where the record of a run does not name its
commit, the commit that entered the figure is given as "recorded". Every test named here ran again in `.ci/run` on
71c2d85 and passed against its target, except the two listed as missed.

| Figure | Target | Measured | Measured by | Commit |
|---|---|---|---|---|
| Full-slot job, one 8-layer UE, 256-QAM, doorbell to interrupt | at most 220,000 cycles | 199,771 cycles, array busy 96.8% | `make test T=top_full_slot_one_ue` | dbcb94c |
| Same job as eight 1-layer UEs | at most 220,000 cycles | 210,340 cycles, array busy 91.9% | `make test T=top_full_slot_eight_ues` | dbcb94c |
| Reported per-layer SINR against double-precision MMSE, 0 to 30 dB, i.i.d. and rho 0.7 | within 0.25 dB | within 0.0005 dB | `make test T='top_case_accuracy_*'` | 7907049 (recorded) |
| Effective SINR of QPSK layers measured from the LLRs, 0 to 30 dB, both channel models | within 0.25 dB | within 0.082 dB | `make test T='top_case_effective_sinr_*'` | 7907049 (recorded) |
| SSOR, two sweeps, per-layer SINR against double-precision MMSE, 0 to 30 dB, both channel models | within 1 dB of exact mode | within 0.023 dB of MMSE | `make test T='top_case_ssor_accuracy_*'` | 7907049 (recorded) |
| SSOR speed, 273 PRBs, 8 layers, 2 data symbols: exact / SSOR | SSOR not slower than exact | 173,899 / 393,561 cycles (missed) | `make test T=top_ssor_speed_2sym` | dbcb94c |
| Full-slot precoding job, 273 PRBs, one 8-layer group, 14 symbols | at most 240,000 cycles | 231,390 cycles, array busy 91.6% | `make test T=top_precoder_full_slot` | dbcb94c |
| Precoding: per-layer SINR at each UE against double-precision RZF, 0 to 30 dB, i.i.d. and rho 0.7 | within 0.25 dB | within 0.0053 dB | `make test T='top_case_precoder_accuracy_*'` | 7907049 (recorded) |
| Full-carrier TP job, one 1-layer 256-QAM TP UE over 270 PRBs, 12 data symbols, exact mode | at most 240,000 cycles | 250,262 cycles, array busy 90.1% (missed), 249,876 in the precoder build | `make test T=top_tp_full_carrier` | 084e9f2 |
| TP SINR delivered and reported against the double-precision reference, 0 to 30 dB, i.i.d. and rho 0.7, exact mode | within 0.25 dB | reported within 0.0005 dB, delivered within 0.115 dB, the block bit-exact with the model | `make test T='model_case_tp_accuracy_*'`, `make test T='top_case_tp_accuracy_*'` | 3c575ef (recorded) |
| TP, SSOR with two sweeps against exact mode | within 1 dB | delivered within 0.054 dB, reported within 0.018 dB | `make test T='model_case_tp_accuracy_*'` | 3c575ef (recorded) |
| TP LLRs, every size of the IDFT path | bit-exact with the model | 53 of 53 sizes at the unit and at the top, every modulation at the top, both builds | `make test T='idft_all_sizes_*'`, `make test T='top_tp_*'` | 3c575ef (recorded), `top_tp_plan_*` on 71c2d85 |
| SRAM of the uplink build / precoder build | at most 32 KiB (uplink) | 29.445 KiB (47 fakeregfile_32x46, 42 fakeregfile_64x64) / 33.445 KiB (50 fakeregfile_64x64) | `make synth`, `make synth BUILD=precoder` | 084e9f2 |
| Real 16x16 multipliers in the array, both builds | exactly 256 | 256 in both builds, each a 16x8 and a 16x9 partial product, and 38 of 24x12 in the factorization unit | `make synth`, `make synth BUILD=precoder` | 084e9f2 |
| Line, branch and functional coverage, top-level tests of both builds | 90% each, every cover bin | 97.7% of lines, 96.3% of branches, 225 of 225 bins | `make coverage` in `.ci/run` | 71c2d85 |
| Layout of every unit at 480 MHz, setup and hold at WC and BC, routed with no DRC or antenna violation, one configuration | no negative slack, no violation | met by every unit of both builds, smo_idft by 6.2 ps of setup at WC | `make pnr` (16ced73), `make pnr UNIT=smo_ldl` (300bfe7), `make pnr UNIT=smo_idft` (c51e90e) | per unit, `doc/signoff.rst` ("Sign-off of release 1.1") |
| Routed netlists equal to their RTL | proved | every routed netlist of the sign-off table, smo_ldl's with its reset stage cut out and proved apart | `make pnr`, `make pnr UNIT=<unit>` | per unit, `doc/signoff.rst` ("Equivalence") |

Every target with its figure, the corner cases among them, and the synthesis, layout and equivalence rows of every
unit are in `doc/signoff.rst`.

### Area

Cell and macro area of each unit synthesized alone at the slow corner, beside the array's (smo_cmac), and the core
of its layout beside the array's routed core. No unit's own RTL has changed in logic since the commits of its
figures. The first commit of a row is that of the synthesis, the second that of the layout.

| Unit | Cells, uplink (um2) | Share of the array's | Cells, precoder build (um2) | Share of the array's | Routed core, uplink (um2) | Share of the array's | Commits |
|---|---|---|---|---|---|---|---|
| smo_cmac | 49,877 | 100.0% | 49,694 | 100.0% | 98,314 | 100.0% | f37d354 (recorded), 16ced73 |
| smo_ssor | 28,127 | 56.4% | 28,127 | 56.6% | 56,108 | 57.1% | 2bfc5d7, 16ced73 |
| smo_ldl | 21,862 | 43.8% | 22,710 | 45.7% | 43,616 | 44.4% | 2bfc5d7, 300bfe7 |
| smo_rd_dma | 14,995 | 30.1% | 14,981 | 30.1% | 30,291 | 30.8% | 5defa48, 16ced73 |
| smo_sinr | 14,444 | 29.0% | not run | | 28,806 | 29.3% | 58a0843 (recorded), 16ced73 |
| smo_wr_dma | 13,183 | 26.4% | not run | | 26,736 | 27.2% | 58a0843 (recorded), 16ced73 |
| smo_jobq | 12,467 | 25.0% | 12,622 | 25.4% | 24,880 | 25.3% | 3cec637, 16ced73 |
| smo_seq | 9,272 | 18.6% | 10,296 | 20.7% | 20,648 (core sized for its pins) | 21.0% | 648893b, 16ced73 |
| smo_tile | 7,715 | 15.5% | not run | | 16,559 | 16.8% | f10eb50, 16ced73 |
| smo_demap | 4,873 | 9.8% | not run | | 9,723 | 9.9% | 2bfc5d7, 16ced73 |
| smo_idft | 47,629 | 95.5% | same RTL in both builds | | 95,641 | 97.3% | 9e7f2bb, c51e90e |
| smo_prec | not in this build | | 3,145 | 6.3% | 6,327 (precoder build) | 6.4% of the precoder build's (98,840) | f37d354 (recorded), 16ced73 |
| smo_stat_mux | 19 | 0.0% | 19 | 0.0% | 37 | 0.0% | 58a0843 (recorded), 16ced73 |

Cell areas are by `make synth UNIT=<unit>` (`BUILD=precoder`), routed cores by the layout runs of the sign-off
table (`make pnr`, `doc/signoff.rst`, "Sign-off of release 1.1"). smo_idft includes its twiddle generator (4,520
um2 alone, `make synth UNIT=smo_idft_tw` on 686839a) and phase keeper (918 um2, `make synth UNIT=smo_idft_phase` on
364d369).

### Layout

The top is far past the 40,000 cells up to which the requirements lay a block out whole, so `make pnr` lays it
out unit by unit at full size: every unit of the uplink build, and again in the precoder build smo_prec and each
unit that takes the `PRECODER` parameter. The other units are the same RTL in both builds and are laid out once.
Each of the 20 layouts synthesizes its unit alone, places and routes it on the one configuration of
`syn/config.mk` and `syn/smo.sdc`, checks setup and hold at both corners, routing, DRC and antennas, and proves
the routed netlist equal to the unit's RTL. `make pnr` runs `PNR_PARALLEL` layouts at a time (2) on `PNR_CORES`
cores each (4), prints a verdict per layout (`make pnr-table` prints them again) and fails unless every one is
met. `make pnr UNIT=<unit>` (`BUILD=precoder`) lays out one unit. On 16ced73 the 19 layouts other than smo_idft
took 2 h 36 min of wall time on 8 cores shared with other runs, and smo_idft took about 20 minutes on its own.
Every unit meets, smo_idft by 6.2 ps (`doc/known_issues.rst`, "Layout"). The wiring between the units and the
top's reset synchronizer are not laid out (`doc/signoff.rst`, "Layout").

## Using it

The specification is `doc/interface.rst` with `doc/arithmetic.rst`, `doc/ldl.rst`, `doc/ssor.rst` and, for the
precoder build, `doc/precoder.rst`. The design is described in `doc/architecture.rst` and `doc/units/`. Software sees the block through `sw/include/smo_regs.h`.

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
| `make lint` | the Verible format check, then Verilator `-Wall` and slang on both builds |
| `make format` / `make format-check` | rewrites / checks every RTL and testbench file in the Verible format |
| `make test` | every unit and top-level test, or those that `T='glob'` selects |
| `make test-order` | rewrites `dv/tests/cases/test_seconds.txt`, the test times by which a clean clone starts its longest tests first, from the last full `make test` |
| `make soak` | the named random seeds of `dv/tests/cases/soak.list` (outside CI) |
| `make elab` | design-rule check of both builds (latches, loops, undriven and multiply driven nets) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its test |
| `make coverage` | line, branch and cover-bin coverage from top-level tests of both builds |
| `make formal` | the proofs of `doc/formal.rst` and the eqy proof of each mutant proved equivalent |
| `make ci` | lint, elab, test, coverage, formal and mutants side by side under one `make -j`, the test command of `.ci/run`: 2,643 s (44 min 3 s) on a clean clone with an empty HOME on 8 free cores, every step passing, past the 40 minutes (71c2d85, `doc/signoff.rst`, `doc/known_issues.rst`) |
| `make synth`, `make synth-units` | synthesis at 480 MHz on ASAP7 (`UNIT=` one unit, `BUILD=precoder` the other build) |
| `make eq` | equivalence of the synthesized netlist with its RTL (`UNIT=`, `BUILD=`, outside CI) |
| `make pnr`, `make pnr-unit`, `make pnr-eq`, `make pnr-latency`, `make pnr-table` | layout of every unit of both builds at both corners with their sign-off figures and routed-netlist proofs, and its steps alone (outside CI, see "Layout" below) |
| `make gate`, `make gate-unit` | gate-level runs from unknown values of the synthesized top and of routed units (outside CI, `dv/gate/README.rst`) |
| `make tool-versions`, `make clean` | the tools' versions, and removing `build/` |

`.ci/run` installs what the checks need, sets up the same venv and runs `make ci`. The tools that run each step,
and their versions, are listed in `tools/README.rst`.

## Known issues

Every failing test, missed target and known weakness is in `doc/known_issues.rst`, the one list of them. The
headline misses are the full-carrier TP job (250,262 of 240,000 cycles), the CI run time on this machine (44 minutes),
smo_idft's state (64,702 registers, past the plan's) and its thin layout margin, SSOR's speed
and area, and LLR signs near a decision boundary when `beta` is small at the lowest `llr_scale` values.
