Known issues
============

This is the one list of what does not yet meet the specification or the requirements: failing tests, missed
targets, features not built and weaknesses found by reasoning or review. Each line gives the reason and, where
there is one, the figure and the make target that measured it. No test in the suite is marked known-fail at the
time of writing.

Features not built
------------------

* The precoder unit (smo_prec) is not built. The precoder build (``PRECODER = 1``) holds the same units as the
  uplink build and differs only in the BUILD register, and a precoding job completes UNSUPPORTED with detail 1
  in both builds. The descriptor's alpha and output shift are not passed to any unit.
* SSOR mode is not built. It is specified in :doc:`ssor`, with the correction steps and the gain estimate settled
  in NumPy, and an SSOR job completes UNSUPPORTED with detail 2.

Timing
------

Synthesis at 480 MHz on the ASAP7 slow corner gives two figures: the synthesis tool's layout estimate, and a
timing of the unplaced netlist under ideal clocks, in which high-fanout nets are not yet buffered. Each unit had two
attempts at its failing paths. The best figures are below; layout (``make pnr``) has not been run, so no figure
here is a sign-off figure.

.. list-table::
   :header-rows: 1
   :widths: 22 20 20 38

   * - Design
     - Layout estimate
     - Ideal clocks
     - Measured by
   * - smo_top, uplink build
     - 0 ps
     - -1,627 ps
     - ``make synth``
   * - smo_cmac
     - +6 ps
     - -186 ps
     - ``make synth UNIT=smo_cmac``
   * - smo_ldl
     - +35 ps
     - -141 ps
     - ``make synth UNIT=smo_ldl``
   * - smo_sinr
     - +2 ps
     - -120 ps
     - ``make synth UNIT=smo_sinr``
   * - smo_rd_dma
     - +3 ps
     - -1,253 ps
     - ``make synth UNIT=smo_rd_dma``
   * - smo_tile
     - +10 ps
     - -51 ps
     - ``make synth UNIT=smo_tile``
   * - smo_jobq
     - +107 ps
     - +39 ps
     - ``make synth UNIT=smo_jobq``

* The top-level and smo_rd_dma misses under ideal clocks are one path: an R beat's ID selects its reorder-buffer
  pointer (32 to 1) straight into the RAM write address, through a net of fanout 46. It meets the layout estimate
  only with buffering. The fix is a pipeline stage on the pointer lookup with a bypass for back-to-back beats of one
  ID; it is not built.
* smo_ldl's worst paths are the multiplier's first stage from the lane operand fanout, the issue decision into the
  scoreboard, the block exponent into the output rows and the program loop bounds. Both attempts (a four-stage
  adder, then a five-stage adder with partial products) were bit-exact but slower after synthesis, so the unit is
  kept as it was.
* smo_sinr's worst path is the normalize-and-round stage of the binary32 adder it shares with smo_ldl. A five-stage
  adder of its own is the likely fix; it was not tried within the two attempts.
* The array meets the estimate only because synthesis retimes one register of each two-stage multiplier into the
  multiply. The equivalence check that retiming needs (with the synthesis hints) has not been run.
* smo_seq, smo_demap and smo_wr_dma have not been synthesized as units; their paths are inside the smo_top figure.

Performance and sizes
---------------------

* The sequencer takes 711 cycles per 8-layer PRB with 12 data symbols, against about 650 in the plan, because the
  weights are formed in two passes (the row exponent needs all 32 ports before any value is rounded) and whitening
  reads one tile word per cycle. The full-slot target holds (199,718 cycles, ``make test T=top_full_slot_one_ue``).
* The write DMA has 2 cycles per PRB of margin at eight single-layer 256-QAM UEs (648 of 650,
  ``make test T=wr_dma_rate``). The full slot as eight UEs takes 210,957 cycles, 4.1% under the limit.
* The full-slot read stream reaches 0.465 to 0.470 beats per cycle over seeds, against the plan's 0.47
  (``make test T=rd_dma_perf_full_slot``).
* The LLR staging is 2 KiB (a (PRB, symbol) of word-aligned runs needs up to 19 beats), not the plan's 1 KiB, and the
  tile buffers come out at 5.39 KiB by macro granularity. The uplink build's SRAM is 28.625 KiB against the 32 KiB
  limit (``make synth``).

Verification
------------

* The SINR accuracy target is checked two ways: the SINR the block reports for each PRB and layer against
  double-precision MMSE on the same quantized channel (``top_case_accuracy_*``), and the effective SINR measured from
  the LLRs of QPSK layers (``top_case_effective_sinr_*``). The effective-SINR cases are named by the SINR after
  equalization, not the port SNR, because an 8-bit QPSK LLR cannot carry the SINR a 30 dB port SNR gives; their
  reference includes the rounding of x to whole LSBs, without which the rho 0.7 case at 30 dB would sit at 0.34 dB.
* The test plan's functional cover points (covergroups) are not written; ``make coverage`` measures line and
  branch coverage of ``rtl/`` only.
* ``make coverage`` runs eleven top-level tests under Verilator. Verilator counts procedural lines only, so
  continuous assignments carry no line points.
* Two mutants are waived as equivalent changes, which uses both waivers the requirements allow: m14 (the reset
  value of the job queue's first-command flag, proved by a SymbiYosys miter of ``smo_jobq_gen``) and m20 (an
  out-of-range pass of a loop in the sequencer, proved by eqy). The proofs are named in ``dv/mutants/waivers.tsv``.
* The cmac, seq and tile testbenches draw different random sequences under Verilator than under the simulator of
  ``make test``, so a seed does not give the same run in both.
* The ldl unit testbench leaves 2 to 4 scalar-service results per run unchecked (requests in flight at its mid-run
  reset).
* smo_wr_dma drops a slot's end-of-job item, report-done item or LLR byte count that arrives in the cycle the
  slot's previous job finishes. Going by the job queue's slot phases, a slot is handed to a new job only after the
  previous job's done pulse, so this is not expected in the block. That was read from the RTL, not proved, and the
  write DMA's proof assumes it (:doc:`formal`).
* The reorder buffer and the write DMA are proved at reduced sizes only (8 slots and 4 read IDs, 4 writes
  outstanding, 8-bit beats); their full sizes are checked by simulation (:doc:`formal`).

Sign-off steps not yet run
--------------------------

* ``make pnr`` (layout of each block at the slow and fast corners, equivalence of the routed netlists, a
  gate-level top-level test from X) is not written, and there is no layout ``syn/config.mk``.
* The formal proofs of ``make formal`` cover the parts listed in :doc:`formal`; the rest of the block is checked by
  simulation only.
