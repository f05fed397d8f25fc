# Sotkamo-MIMO

Soft-output MMSE MIMO detector for a 32-port, 8-layer 5G NR uplink, in hand-written SystemVerilog. One array of
64 complex MACs (256 real 16x16 multipliers) forms the MMSE weights of each PRB and applies them to the PRB's data
symbols, and a max-log demapper writes 8-bit LLRs in NR codeword order, ready for the LDPC decoder. The block is
driven by 64-byte job descriptors in a ring in memory, a doorbell register over AXI4-Lite, and one 512-bit AXI4
manager for all data.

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
| Array busy during the full-slot job | at least 65% | 96.6% (one UE), 91.7% (eight UEs) | the same tests, PERF_ARRAY / cycles |
| Reported per-layer SINR against double-precision MMSE, 0 to 30 dB, i.i.d. and rho 0.7 | within 0.25 dB | within 0.0005 dB | `make test T='top_case_accuracy_*'` |
| Effective SINR of QPSK layers measured from the LLRs, 0 to 30 dB after equalization, both channel models | within 0.25 dB | within 0.082 dB | `make test T='top_case_effective_sinr_*'` |
| SSOR, two sweeps, per-layer SINR (reported and delivered by the weights) against double-precision MMSE, 0 to 30 dB, both channel models | within 1 dB of exact mode | within 0.034 dB of MMSE (exact mode is within 0.0005 dB) | `make test T='top_case_ssor_accuracy_*'` |
| SSOR with one and four sweeps, omega 0.5 to 1.5 | within 1 dB of exact mode | within 0.034 dB of MMSE | `make test T='top_case_ssor_sweeps*'` |
| 273 PRBs, one 8-layer UE, 256-QAM, 2 data symbols: exact / SSOR | SSOR not slower than exact | 171,572 / 297,425 cycles (missed) | `make test T=top_ssor_speed_2sym` |
| The same job with 4 data symbols: exact / SSOR | measured | 171,501 / 313,110 cycles | `make test T=top_ssor_speed_4sym` |
| Full-slot precoding job, 273 PRBs, one 8-layer group, 14 symbols, doorbell to interrupt | at most 240,000 cycles | 230,969 cycles, array busy 91.7% | `make test T=top_precoder_full_slot` |
| Same job as eight 1-layer UEs | at most 240,000 cycles | 231,881 cycles, array busy 91.4% | `make test T=top_precoder_full_slot_eight_ues` |
| Precoding: per-layer SINR at each UE from the output grid against double-precision RZF, 0 to 30 dB, i.i.d. and rho 0.7 | within 0.25 dB | within 0.0111 dB, grid bit-exact with the model | `make test T='top_case_precoder_accuracy_*'` |
| SRAM of the uplink build | at most 32 KiB | 28.547 KiB (42 fakeregfile_64x64, 42 fakeregfile_32x46) | `make synth` |
| Real 16x16 multipliers in the array | exactly 256 | 256, each built as a 16x8 and a 16x9 partial product (the factorization unit adds 38 of 24x12) | `make synth` |
| Multipliers of the precoder build | equal to the uplink build's | 256 pairs and 38 of 24x12, the same as the uplink build | `make synth BUILD=precoder` |
| SRAM of the precoder build | reported beside the uplink build's | 32.547 KiB (42 fakeregfile_32x46, 50 fakeregfile_64x64), the uplink build's plus smo_prec's grid staging | `make synth BUILD=precoder` |
| Line and branch coverage of `rtl/`, from top-level tests of both builds | 90% each | 97.3% of lines, 95.3% of branches | `make coverage` |
| Worst setup slack at 480 MHz, slow corner, before layout, uplink build | no negative slack after layout | +49 ps by the synthesis layout estimate, -307 ps unbuffered under ideal clocks | `make synth` |
| The same, precoder build | no negative slack after layout | +60 ps by the synthesis layout estimate, -247 ps unbuffered under ideal clocks | `make synth BUILD=precoder` |

The full-slot figures are against the test memory of `doc/interface.rst` (read and write-response latency uniform
from 240 to 720 cycles).

## Using it

The specification is `doc/interface.rst` with `doc/arithmetic.rst`, `doc/ldl.rst`, `doc/ssor.rst` and, for the
precoder build, `doc/precoder.rst`; the design is described in `doc/architecture.rst` and `doc/units/`. Software sees the block through `sw/include/smo_regs.h`.

| Command | What it does |
|---|---|
| `make lint` | the Verible format check of every RTL and testbench file, then Verilator `-Wall` and slang on both builds |
| `make test` | every unit and top-level test; `make test T='glob'` selects |
| `make elab` | design-rule check of both builds (latches, loops, undriven and multiply driven nets) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its test |
| `make synth` | synthesis at 480 MHz on ASAP7, slow corner; `UNIT=` selects a unit, `BUILD=precoder` the other build |
| `make synth-units` | every unit synthesized alone, one line of figures each |
| `make eq` | equivalence of the synthesized netlist with its RTL; `UNIT=` selects a unit (outside CI) |
| `make gate` | short top-level tests on the netlist of `make synth` from unknown values; `BUILD=precoder` the other build (outside CI, `dv/gate/README.rst`) |
| `make coverage` | line and branch coverage of `rtl/` from top-level tests of both builds under Verilator |
| `make formal` | SymbiYosys proofs of the FIFO, the read reorder buffer and the write DMA's job accounting at small sizes (`doc/formal.rst`) |
| `make ci` | lint, test, elab, mutants, coverage and formal: the test command of `.ci/run` |

`.ci/run` installs what the checks need and runs `make ci`. The tools that run each step, and their versions, are
listed in `tools/README.rst`. Python packages (numpy, py3gpp) are installed into a venv under `build/`.
