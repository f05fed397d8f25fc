Known issues
============

This is the one list of what does not yet meet the specification or the requirements: failing tests, missed
targets, features not built and weaknesses found by reasoning or review. Each line gives the reason and, where
there is one, the figure and the make target that measured it. A test that fails and is listed here is marked
``expect=known-fail`` in its ``tests.list``, so it runs in every ``make test`` and is counted apart.

Failing tests
-------------

* ``top_ssor_speed_2sym`` and ``top_ssor_speed_2sym_precoder``: SSOR mode is slower than exact mode, see
  "Performance" below.
* ``top_case_ssor_unit_directions_3layer`` (and its ``_precoder`` and ``model_case_`` twins),
  ``gen_ssor_unit_directions_mmse``: with unit directions ``h1 = (0, 1)``, ``h2 = (1, 0)``, ``h3 = (0.954, 0.3)``
  at equal power, layer 0 reaches about 10 dB against 13.3 dB for MMSE and layer 1 about -10 dB against 0.8 dB.
  The reported SINR matches the SINR the weights deliver, so no LLR is overconfident, but the 1 dB target is
  missed. One eigenvalue of the scaled A lies about 2^15 below the rest, and six squarings do not resolve it;
  more squarings make it worse, because P's single exponent is then taken by the null direction.
* ``top_case_ssor_zero_port_beside_full_scale`` (and its ``_precoder`` and ``model_case_`` twins),
  ``model_case_zero_port_beside_full_scale_weights``: when an enabled port has noise variance 0 (read as 1),
  kmin drops to 0 and every other port's whitening factor and column weight keep only about 9 bits. The weights
  then deliver up to 1.63 dB less than the reported SINR (32.98 dB against 34.61 dB for MMSE), in SSOR mode and
  in exact mode alike. The reported SINR itself is within 0.07 dB.
* ``gen_ssor_weak_strong_mmse``: the 16-bit M with one exponent ``em`` loses up to 16.1 dB on the weakest layer
  when layers from 0 to 30 dB share a PRB, because the quantum of M (set by its largest entry) times a strong
  layer's Gram diagonal leaks into the weak layer's row. SSOR's P before this rounding is within 0.02 dB. The
  format is shared with exact mode, whose M loses 15.4 dB on the same channels in a double-precision emulation.
  No exact-mode test varies layer power across a PRB.
* ``ldl_precoder_tiny_alpha`` and ``ldl_prec_model_xcheck_tiny_alpha``: smo_ldl given a precoding alpha of 2^-20
  or less on near-dependent layers overflows binary32 (floored pivots with reciprocals near 2^20 and above). The RTL
  saturates the exponent and goes on with the value, the unit model keeps IEEE infinities and NaNs, and the job
  model reads a NaN pivot as unreliable, so the three disagree (40 errors in 24 PRBs, 108 of 5,000 PRBs). Rule 18
  now requires ``1 <= alpha < 2^64``, so the block never gives smo_ldl such an alpha; the same near-dependent cases
  at alpha 1, the smallest value allowed, pass bit-exact. The tests stay as a record of the unit's behaviour
  outside the range.

Timing
------

Synthesis at 480 MHz on the ASAP7 slow corner gives two figures: the synthesis tool's layout estimate, and a
timing of the unplaced netlist under ideal clocks, in which high-fanout nets are not yet buffered. Synthesis no
longer retimes: the array multipliers are pipelined by hand (two byte partial products, then their sum), so that
the netlist can be proved equal to the RTL. Each unit had two attempts at its failing paths. Layout
(``make pnr``) has not been run, so no figure here is a sign-off figure.

.. list-table::
   :header-rows: 1
   :widths: 30 16 16 38

   * - Design
     - Layout estimate
     - Ideal clocks
     - Measured by
   * - smo_top, uplink build
     - +4 ps
     - -501 ps
     - ``make synth``
   * - smo_top, precoder build
     - +16 ps
     - -309 ps
     - ``make synth BUILD=precoder``
   * - smo_ssor
     - +50 ps
     - -346 ps
     - ``make synth UNIT=smo_ssor``
   * - smo_ldl, uplink / precoder
     - +63 / +48 ps
     - -201 / -172 ps
     - ``make synth UNIT=smo_ldl`` (``BUILD=precoder``)
   * - smo_cmac, uplink / precoder
     - +31 / +5 ps
     - -160 / -122 ps
     - ``make synth UNIT=smo_cmac`` (``BUILD=precoder``)
   * - smo_sinr
     - +2 ps
     - -120 ps
     - ``make synth UNIT=smo_sinr``
   * - smo_seq, uplink / precoder
     - +7 / +28 ps
     - -89 / -231 ps
     - ``make synth UNIT=smo_seq`` (``BUILD=precoder``)
   * - smo_wr_dma, uplink / precoder
     - +90 / +9 ps
     - +41 / -86 ps
     - ``make synth UNIT=smo_wr_dma`` (``BUILD=precoder``)
   * - smo_tile, uplink / precoder
     - +10 / +18 ps
     - -127 / -95 ps
     - ``make synth UNIT=smo_tile`` (``BUILD=precoder``)
   * - smo_demap
     - +24 ps
     - -31 ps
     - ``make synth UNIT=smo_demap``
   * - smo_jobq, uplink / precoder
     - +80 / +72 ps
     - -20 / +54 ps
     - ``make synth UNIT=smo_jobq`` (``BUILD=precoder``)
   * - smo_rd_dma, uplink / precoder
     - +39 / +5 ps
     - -14 / +112 ps
     - ``make synth UNIT=smo_rd_dma`` (``BUILD=precoder``)
   * - smo_prec
     - +23 ps
     - +46 ps
     - ``make synth UNIT=smo_prec``
   * - smo_stat_mux
     - +115 ps
     - +95 ps
     - ``make synth UNIT=smo_stat_mux``

The two smo_top rows are from one run each on the final RTL of the precoder work (main at the merge that
froze it). The unit rows of the precoder
build and the uplink rows of smo_cmac, smo_wr_dma, smo_tile and smo_jobq were run alone by each unit's designer
during that work; the other uplink rows come from the earlier ``make synth-units`` run, on RTL whose uplink netlist
the precoder work leaves alone behind its ``PRECODER`` parameter. The smo_seq precoder row is its second run. The first
(-277 ps) failed on the sum of the norm readout rows, which now takes its rows from a register; alone, the unit's
worst path is then the detection output stage, but inside the precoder build the norm sum is still the worst
path (see below).

* Both builds meet 480 MHz by the layout estimate (uplink +4 ps on an array row tree's first-word flag into its
  accumulator, precoder +16 ps on a multiplier of smo_ldl's lanes), by margins within the estimate's own error,
  and miss it under ideal clocks. The uplink build's worst ideal-clock path (-501 ps, was -260 ps) runs between
  units, from the sequencer engine's back-buffer select into the tile unit's channel read shift, and 540 ps of it
  is one unbuffered net with a fanout of 24, which layout would buffer. The precoder build's twenty worst
  ideal-clock paths (-309 ps) all end in the sequencer's norm sums, which add the eight registered readout rows of
  each column in one cycle, after a row-count select with a fanout of 32 and no buffering. The first run of the
  precoder build, before the readout rows were registered, gave +20 ps and -225 ps (then in smo_sinr's adder).
  The uplink netlist is the same after the last changes (1,329,568 cells in both runs) and holds no cell of
  smo_prec. No further attempt was made on either path. The reorder-buffer pointer lookup, which set the top's
  worst path before (-1,627 ps), has a pipeline stage of its own.
* The precoder build's units meet their own runs except smo_seq (-231 ps on its output stage, after the norm
  readout sum was registered in a second attempt), smo_wr_dma (-86 ps on the writer's run address, which holds no grid logic, after two attempts),
  smo_tile (-95 ps, the IQ fill flag into the input ready, as in the uplink build) and smo_cmac and smo_ldl, whose
  worst paths are those of the uplink build.
* smo_cmac's worst ideal-clock paths are the column operand into the partial products and the sign carry into the
  complex add, which synthesis builds as a ripple chain. These stand as the figures to beat after layout.
* smo_ssor's worst path is a row's rounding into its output register (-346 ps without retiming). With retiming,
  which synthesis no longer does, the unit reached -146 ps after two attempts at its pipeline, and a split of the
  diagonal's binary32 conversion synthesized worse and was dropped.
* smo_ldl went from -141 ps to -246 ps under ideal clocks when it was split into files, because synthesis built
  the program's group chain differently. A table lookup of the upper-triangle index was tried and dropped
  (-383 ps); computing the four lanes' positions in parallel was kept (-201 ps). The worst path is now the issue
  decision into the in-flight counter.
* smo_seq's worst path alone is the output stage into its FIFO, in both builds. It had no attempt of its own.
* smo_wr_dma meets the clock alone in the uplink build (+41 ps). In the precoder build the writer's run address
  misses by 86 ps under ideal clocks after two attempts, which moved the grid handshake off the byte counters.
* smo_jobq misses by 20 ps alone in the uplink build, from the input ``seq_jobq_array_busy`` (given 30% of the
  period as input delay) into the PERF_ARRAY counter; at the top level that input comes from a register of
  smo_seq. Two other paths of about 50 ps were fixed during the precoder work.
* smo_rd_dma misses by 14 ps in the issue stage's address into the free count; its own run gave +41 ps.
* smo_sinr's worst path is inside the binary32 adder it shares with smo_ldl.
* The hand-pipelined smo_cmac, precoder modes included, is proved equal to its netlist by the equivalence checker in
  both builds (``make eq UNIT=smo_cmac`` and ``make eq UNIT=smo_cmac BUILD=precoder``). The proof leaves the start
  state free, so reset values rest on simulation. The retimed array of before gave no answer within 2,400 s.
* The equivalence check of the whole top (``make eq``) has not given an answer. Its first run stopped because
  synthesis removed two macros of smo_jobq's UE record RAM that held a per-layer byte offset nothing read; that
  field is gone now and the RAM shrank from eight macros to two. A second run, on a netlist with the smaller RAM,
  was stopped after a few minutes because it took 19 GiB of the machine's 24 GiB. The top is therefore proved equal
  to its RTL nowhere but in smo_cmac.
* Paths from smo_ssor's output registers through the sequencer's grant logic into the array's operand enable,
  and from the SSOR offer to ``tile_seq_iq_ready``, are combinational and were not timed on their own.

Performance and sizes
---------------------

* SSOR mode is slower than exact mode. For a 273-PRB job, one 8-layer UE, 256-QAM, the cycles from doorbell to
  interrupt are below (``make test T='top_ssor_speed_*'``). The budget is exact mode's figure at two data symbols.
  The pass list of :doc:`ssor` holds the array's accumulators for at least 632 cycles a PRB, so this design cannot
  meet the budget. Of the rest, about 290 cycles a PRB are smo_ssor's own idle time with two PRBs in it, and
  about 190 cycles a PRB it holds only one, because the two channel buffers of smo_tile let the sequencer run
  only one PRB ahead of the one being loaded.

  .. list-table::
     :header-rows: 1
     :widths: 40 30 30

     * - Data symbols
       - Exact mode
       - SSOR mode, two sweeps
     * - 2
       - 171,572 cycles
       - 297,425 cycles
     * - 4
       - 171,501 cycles
       - 313,110 cycles

* smo_ssor alone takes 954 cycles per 8-layer PRB at full rate (``make test T=ssor_perf_alder``); a third PRB
  context gives 813 for about 26 Kbit more flops and is not built.
* smo_ssor keeps about 85 Kbit of flops (45 Kbit of matrix store), because its operands are read by row and by
  column in the same cycle. This is far above the plan's 3 KiB of SSOR state, and it is area the SRAM count does
  not show.
* The sequencer takes 711 cycles per 8-layer PRB with 12 data symbols, against about 650 in the plan, because the
  weights are formed in two passes and whitening reads one tile word per cycle. The full-slot target holds
  (``make test T='top_full_slot_*'``).
* The write DMA has 2 cycles per PRB of margin at eight single-layer 256-QAM UEs (648 of 650,
  ``make test T=wr_dma_rate``).
* The full-slot precoding job meets its 240,000-cycle limit by about 4% (``make test T='top_precoder_full_slot*'``),
  on one seed of the test memory. A precoding PRB takes 828 cycles at full rate, 672 of them apply words, and
  about 92 cycles pass between two applies for the load, the norm, the normalization round trip through smo_ldl's
  scalar service and the scaling (``make test T=seq_prec_full_rate_linden``).
* A change of direction (a detection job after a precoding job, or the reverse) waits for the previous job's whole
  drain, up to its last write response, before the next job's first PRB, as the specification requires. Its cost
  has not been measured at the top level.
* The full-slot read stream reaches 0.467 to 0.473 beats per cycle over seeds, against the plan's 0.47
  (``make test T=rd_dma_perf_full_slot``).
* The LLR staging is 2 KiB, not the plan's 1 KiB, and the tile buffers come out at 5.39 KiB by macro granularity.
  The uplink build's SRAM is 28.547 KiB against the 32 KiB limit (``make synth``); the precoder build adds 4 KiB of
  macros for smo_prec's grid staging (32.547 KiB, ``make synth BUILD=precoder``), for which the specification sets
  no limit.

Verification
------------

* ``make coverage`` runs 37 top-level tests of the uplink build and 13 of the precoder build under Verilator and
  gives 97.5% of the lines and 95.8% of the branches of ``rtl/``, and 187 of the test plan's 187 cover bins, so no
  bin is listed as a hole. Its last run took 13 minutes of wall time on the shared machine (two builds of 4.3 and
  5.1 minutes, the tests about 4 minutes), and an earlier run under a heavier load took 28. Before the cover
  points it ran 20 tests, and its time then was not measured here.
* The ``page_end`` cover bins count every burst that ends on a 4 KiB boundary, so they do not tell a burst the
  block cut at the page from one whose run simply ends there. ``write_grid_16_beats`` likewise counts every
  16-beat grid burst.
* A unit's busy state at a reset is judged from signals its checker reads (queues, counts, valids), picked by name
  and from the unit documents without reading the RTL, so a unit counted busy may have been waiting on another.
* The covergroups compile and run under the simulator of ``make test``, but only Verilator's counts are read.
  Verilator stops finding the built-in ``semaphore`` once a class with a covergroup has been read, so
  ``smo_tb_cover.svh`` is included after the register driver.
* smo_wr_dma counts an end-of-job item, report-done item or byte count of a slot's next job from the cycle in which
  the previous job is decided done, and the write DMA's proof assumes nothing of the next job comes earlier. The job
  queue hands a slot over only after the done pulse (read from the RTL, not proved). ``wr_dma_finish_cycle``
  drives the report-done item in that cycle; the end-of-job item and the byte count cannot reach it from the
  unit's inputs and are covered by the proof only (``make formal``).
* The reorder buffer and the write DMA are proved at reduced sizes only (8 slots and 4 read IDs, 4 writes
  outstanding, 8-bit beats). The reorder buffer's proof takes 210 to 270 s of processor time and could time out on
  a heavily loaded machine.
* No sequencer test catches the loss of the front's wait for a channel-buffer release in flight. The sequencer
  testbench was not rebuilt under Verilator after the run-ahead change.
* smo_stat_mux's group lock is never exercised, because the two weight units never offer statistics at once.
* The sequencer's unit tests answer the norm items with factors from a double-precision rule or at random, not
  through smo_ldl's RSQRT, so the bit-exact factors are checked at the top level and in smo_prec's own tests only.
  The sequencer testbench was last built under Verilator before its last two RTL changes (the registered norm
  readout and the earlier apply start), and the proof that waives m20 was not run again after smo_seq_eng was
  split into three files.
* A precoding job that issues no PRB command (stopped by a fetch error before its first PRB) ends in the
  sequencer as a detection job, because the end-of-job command carries no job type, so smo_prec sees no
  end-of-job item for it. It has no grid runs, so nothing is lost, but no test covers the case.
* The write DMA takes the first beat of a grid burst as the burst's start without reading ``first``; only its
  checker's framing assertion would catch a framing fault of smo_prec.
* The AXI checker's assertions on write bursts over 16 beats and across 4 KiB were read, not seen to fire on a
  planted burst. The scoreboard's own check of the grid bursts is exercised by
  ``top_precoder_scoreboard_selftest``.
* Mutant m38 (smo_prec's reset value of the scale factors) is killed by ``prec_random_aspen`` but passes every
  top-level test tried, which is expected if the factors are always written before they are used.
* No test reaches the upper clamp of ``a_i`` at ``recip(alpha)`` in a kept layer (a search of 200,000 model PRBs
  found none), so a fault there would go unnoticed; the floor at ``recip(A_ii)`` and the pivot floor at alpha are
  reached and checked.
* A ``TSCALE`` clears every CMAC accumulator, so it must not fall between a ``NORM`` pass and the end of its
  readout. The sequencer keeps that order by construction; the array does not check it.
* ``make format-check`` fails on three RTL files that predate the precoder work (smo_pkg.sv, smo_ldl_recip.sv and
  smo_ldl_table.sv).
* The ldl unit testbench drops the scalar-service requests in flight at its mid-run reset (3 to 5 per port) and
  checks that every other request on both ports was answered.
* The cmac, seq and tile testbenches draw different random sequences under Verilator than under the simulator of
  ``make test``, so a seed does not give the same run in both.
* Two mutants are waived as equivalent changes, which uses both waivers the requirements allow: m14 and m20 (see
  ``dv/mutants/waivers.tsv``). The lines of m09 and m22 were rewritten, so those rows left the table.
* Mutant m31 (smo_ssor) survives ``ssor_*``. By reading, it is an equivalent change: it widens the select of a
  vector index that only matrix operands, which never read the vector exponent, take above 3. No proof was run,
  and it cannot be waived because m14 and m20 use both waivers, so ``make mutants`` counts it apart as a known
  survivor (``dv/mutants/known_survivors.tsv``).

Sign-off steps not yet run
--------------------------

* ``make pnr`` (layout of each block at the slow and fast corners, equivalence of the routed netlists, a gate-level
  top-level test from X) is not written, and there is no layout ``syn/config.mk``.
* The formal proofs of ``make formal`` cover the parts listed in :doc:`formal`; the rest of the block, SSOR mode
  included, is checked by simulation only.
