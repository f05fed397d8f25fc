Known issues
============

This is the one list of what does not yet meet the specification or the requirements: failing tests, missed
targets, features not built and weaknesses found by reasoning, review or a probe. Each entry gives the reason and,
where there is one, the figure, the make target that measured it and the commit it was measured on. A test that
fails and is listed here is marked ``expect=known-fail`` in its ``tests.list``, so it runs in every ``make test``
and is counted apart. There are 48 such tests, and all of them ran among the 48 known failures of ``.ci/run`` on
71c2d85. Where an entry names no commit, its figures are those recorded with the entry and were not measured
again on this tree.

Failing tests
-------------

* ``top_ssor_speed_2sym`` and ``top_ssor_speed_2sym_precoder``: SSOR mode is slower than exact mode, see
  "Performance and sizes" below.
* ``top_case_ssor_unit_directions_3layer`` (and its ``_precoder`` and ``model_case_`` twins),
  ``gen_ssor_unit_directions_mmse``: with unit directions ``h1 = (0, 1)``, ``h2 = (1, 0)``, ``h3 = (0.954, 0.3)``
  at equal power, layer 0 reaches about 10 dB against 13.3 dB for MMSE and layer 1 about -10 dB against 0.8 dB
  (``make test T='*ssor_unit_directions*'``). The reported SINR is at most 0.81 dB above the SINR the weights
  deliver, within the test's 1 dB, so the LLRs are at most a little overconfident, but the 1 dB target is missed.
  One eigenvalue of the scaled A lies about 2^15 below the rest, and six squarings do not resolve it. More
  squarings make it worse. One exponent per row of P does not help either (10.05 and -10.11 dB with six squarings,
  ``python3 dv/gen/ssor_row_exponents.py``), so the error is already in the squarings.
* ``top_case_ssor_zero_port_beside_full_scale`` (and its ``_precoder`` and ``model_case_`` twins): the case
  clips three IQ samples of its full-scale port 1 (12 dB above the others at half of full scale) in PRB 0, and the
  clipped sample of data symbol 1, subcarrier 9 gives one LLR at +-127 with the wrong sign on layers 0 and 2. The
  confident sign check fails on those two LLRs. The weights are within 0.009 dB of MMSE and the reported SINR
  within 0.006 dB, so only the case's own clipping is at fault (``make test T='*ssor_zero_port_beside_full_scale*'``).
* ``top_case_weak_layer_60db_below`` (with its ``_dead_port``, ``_snr60`` and ``_snr60_dead_port`` variants, their
  ``ssor_`` twins but ``ssor_weak_layer_60db_below`` itself, their ``_precoder`` twins and their ``model_case_``
  runs, 21 tests): one layer 60 dB below three others. The whitened channel is rounded to 16 bits under the tile's
  one exponent before its column shift is applied, so the weak column keeps about 4 LSB RMS (``c_j`` of 10 to 12)
  and the Gram matrix sees that rounding. The reported SINR of the weak layer is 0.58 dB from double-precision MMSE
  (-15.55 against -14.98 dB, PRB 200, lane 3), with its weights within 0.028 dB, and 2.13 dB with a dead port
  beside it (weights 0.53 dB). The SSOR twins with a dead port or at 60 dB miss their 1 dB by 2.11 and 2.36 dB
  (``make test T='*weak_layer_60db*'``). The ``_snr60`` variants have no LLR at +-127 against the transmitted
  bit (0 of 5,616 in each, ``make test T='*_snr60*'``). They fail for the weak layer and for the 16-bit weights at
  about 75 dB. Their worst SINR statistic, weight SINR and report above the weight SINR are 0.58, 0.40 and 0.45 dB,
  with a dead port 1.16, 1.09 and 1.72 dB, under SSOR 2.36, 2.65 and 1.52 dB, and under SSOR with a dead port 1.71,
  2.62 and 2.00 dB. ``python3 dv/gen/whitened_rounding.py`` puts the cost of the rounding alone at 0.03, 0.11, 0.18
  and 0.39 dB for gaps of 40, 50, 55 and 60 dB (200 PRBs a gap), so the specified 0 to 30 dB range is not touched.
  One exponent per channel column in smo_tile would keep the weak column's bits. It was not built. Every RTL output
  of these cases equals the reference model's bit for bit.
* ``top_case_llr_signs_30to80db_scale1`` and its ``ssor_``, ``_precoder`` and ``model_case_`` twins: 33 LLRs of
  256-QAM layers near 40 dB, where ``beta`` is only 1.4 to 2.5, have the sign opposite to the max-log LLR of the
  unrounded x and beta (reference values up to 2.55). The cap on lambda is not the cause. ``beta`` is an integer,
  so its rounding moves the breakpoint ``j * beta`` by up to ``j/2`` LSB, 3.5 LSB at ``7 * beta``. Over nine values
  of ``llr_scale`` and SINR from -20 to 81 dB, 886 of 224,312 256-QAM LLRs are affected, the largest reference
  value 4.44, and some lie inside 0 to 30 dB at ``llr_scale`` 256 (284 LLRs, and 58 in the passing
  ``ssor_noise_quiet_port_20db``). QPSK, 16-QAM and 64-QAM have none (``python3 dv/gen/scaling_signs_sweep.py``).
  A fix needs fraction bits on ``beta`` between smo_ldl, smo_ssor, smo_seq and smo_demap. It was not built.
* ``top_case_ssor_llr_signs_30to80db_scale256`` and ``_scale65535``, their ``_precoder`` and ``model_case_``
  twins: SSOR reports the 80 dB layers up to 4.5 dB below MMSE (7.6 dB at ``llr_scale`` 1), past its 1 dB, far
  outside the specified 0 to 30 dB. The 70 dB layers are within 0.83 dB, and every LLR sign passes.
* ``model_case_ssor_noise_quiet_port_20db``: one port with noise 20 dB below the others, eight layers at 20 dB,
  rho 0.7, SSOR with two sweeps. The weights deliver up to 42.9 dB below MMSE, and the reported SINR is as low
  as what they deliver (within 0.21 dB, ``make test T=model_case_ssor_noise_quiet_port_20db``), so the LLRs are
  under-confident rather than wrong. The quiet port is up to eight times the others in amplitude after whitening,
  the scaled A has an eigenvalue far below the rest, and six squarings do not resolve it, as in the
  unit-directions case above. Exact mode passes the same case (0.055 dB over its 6 PRBs,
  ``make test T=model_case_noise_quiet_port_20db``) but is close to its limit, see "Precision" below.
* ``ldl_precoder_tiny_alpha`` and ``ldl_prec_model_xcheck_tiny_alpha``: smo_ldl given a precoding alpha of 2^-20
  or less on near-dependent layers overflows binary32 (floored pivots with reciprocals near 2^20 and above). The RTL
  saturates the exponent and goes on with the value, the unit model keeps IEEE infinities and NaNs, and the job
  model reads a NaN pivot as unreliable, so the three disagree (66 errors on seed 6 and 126 of 5,000 PRBs,
  ``make test T='ldl_prec*_tiny_alpha'``). Rule 18 requires ``1 <= alpha < 2^64``, so the block never gives smo_ldl
  such an alpha. The same near-dependent cases at alpha 1, the smallest value allowed, pass bit-exact. The tests
  stay as a record of the unit's behaviour outside the range.
* ``top_tp_full_carrier`` and ``top_tp_full_carrier_precoder``: the full-carrier TP job (one 1-layer 256-QAM TP
  UE over 270 PRBs, 12 data symbols, exact mode) completes bit-exact with the model but takes 250,262 cycles from
  doorbell to interrupt against the specification's 240,000, with PERF_ARRAY 225,544 (90.1%)
  (``make test T=top_tp_full_carrier`` on 084e9f2, 249,876 in the precoder build). The tests
  ``top_tp_full_carrier_listed*`` hold the same job to the 252,415 cycles that this miss is listed at, and pass.
  See "Transform precoding" below.
* ``idft_planted_bug_group_wait``: the deliberate test bug in a copy of smo_idft that lets the last step of a
  pass-2 row run before its group is the one being collected is not caught by the unit's tests
  (``make test T=idft_planted_bug_group_wait``). With two pair slots a row of the next group reaches its last
  step only after the rows before it are done, so the case it removes does not arise in any test we ran. The wait
  stays in the unit as a guard. The other ten deliberate test bugs of ``idft_planted_bugs`` are caught.

Precision
---------

These were found with the bit-accurate model on cases outside the specified conditions. None is a failing test.

* A port whose noise is 20 dB or more below the others and which carries channel costs exact mode more than its
  0.25 dB. With layers over 0 to 30 dB at rho 0.7 the weights deliver 0.45, 1.43 and 1.43 dB below MMSE with
  the port 20, 25 and 30 dB quieter, and 0.18 and 0.50 dB with eight layers at 20 dB and the port 20 and 30 dB
  quieter (20 to 40 PRBs a point, cases made from ``layer_spread_corr07_0to30db`` and ``noise_quiet_port_10db``
  by changing the port's offset and run through ``dv/gen/run_case.py --target model``). The reported SINR stays
  within 0.04 dB of MMSE, so these LLRs are a little over-confident. ``python3 dv/model/test/rounding_budget.py
  --odd-port-db -30`` puts the loss in the 16-bit rows of M: the quiet port is up to eight times the others after
  whitening and gives every column a common strong direction, which each row of M must cancel to better than its
  16 bits. Real-valued column scales in double precision still leave 0.42 to 0.58 dB at -30 dB, and a noise floor
  two powers of four below the median instead of three trades this loss for the floor's own (0.99 dB with the port
  20 dB quieter), so no change was made.
* Layers spread over more than 40 dB lose more than 0.25 dB on the weights: 0.031, 0.29 and 2.4 dB at 0 to 40,
  0 to 50 and 0 to 60 dB at rho 0.7 (40 PRBs each, the same script), again in the rows of M.
* The lowest row exponent a kept detection row can take, ``em_i = -13``, is reached by no test. The testbenches of
  smo_ldl reach 0 to 39, and the checker asserts the range on every row.

Timing
------

Synthesis at 480 MHz on the ASAP7 slow corner gives two figures: the synthesis tool's layout estimate, and the
timing of the unplaced netlist under ideal clocks, in which high-fanout nets are not yet buffered. Neither is a
sign-off figure. Every unit meets the clock after layout (see "Layout"), which decides, so the
synthesis slack of a laid-out unit is not listed here. The designs below are the whole top, which is not laid out,
and smo_idft with its two generators, which miss under ideal clocks.

.. list-table::
   :header-rows: 1
   :widths: 30 16 16 38

   * - Design
     - Layout estimate
     - Ideal clocks
     - Measured by
   * - smo_top, uplink build
     - -64 ps
     - -427 ps
     - ``make synth`` on c12b8fa
   * - smo_top, precoder build
     - -67 ps
     - -423 ps
     - ``make synth BUILD=precoder`` on c12b8fa
   * - smo_idft
     - +3 ps
     - -435 ps
     - ``make synth UNIT=smo_idft`` on 9e7f2bb
   * - smo_idft_tw, inside smo_idft
     - +52 ps
     - -75 ps
     - ``make synth UNIT=smo_idft_tw`` on 686839a
   * - smo_idft_phase, inside smo_idft
     - +2 ps
     - -100 ps
     - ``make synth UNIT=smo_idft_phase`` on 364d369

* The whole top's worst path by the layout estimate runs from ``s_axil_rready`` to ``s_axil_arready`` through
  smo_jobq, which has 0.1 T between the budgets given to the bus outside smo_top. Under ideal clocks the uplink
  build's worst path runs inside smo_idft's twiddle generator (``z_s`` to ``xy_s``), and the precoder build's from
  smo_wr_dma's LLR skid buffer into its packing stage. The top's netlist is flat, so its worst paths move by tens
  of ps between runs of nearly the same RTL and are not a figure of any one unit. The top is not laid out whole.
* smo_idft meets by the layout estimate and misses under ideal clocks by 435 ps inside the twiddle generator's
  rotation stages, where X and Y adds built as ripple chains follow a step direction's unbuffered fan-out. Its
  layout meets (see "Layout").

* smo_idft_tw misses under ideal clocks on the two X and Y adds of a stage, which synthesis sizes against its
  layout estimate, after three attempts. Both ways of a stage's second step and one step a stage at latency 17
  came first, and the step directions settled a stage ahead of X and Y are built (:doc:`units/idft`, "Twiddle
  generator").
* smo_idft_phase misses under ideal clocks from its ports, which the port budget gives half the period, into its
  lanes. Its load formed the multiples of the step by a tree of modular adds, and now forms them side by side from
  their wrap counts. Inside smo_idft both ports come straight from registers.
* smo_idft's reads of ``panel_sigma_q`` and ``sym_min_q`` (14 entries) are held to entry 0 where the symbol count
  passes the last entry, so that no read leaves the arrays. Those counts are believed unreachable by reasoning
  only, and no test checks that a TP job of no data symbols is refused. The log of ``make synth UNIT=smo_idft`` on
  9e7f2bb holds no warning.
* smo_wr_dma misses its port budget in synthesis by 65 ps under ideal clocks with its port latency given back, from
  ``idft_wr_grid_valid`` into ``p1_wait_q`` with 0.7 T (``make synth UNIT=smo_wr_dma`` on the RTL of dcb171e,
  read as :doc:`signoff`, "Port budgets", describes). It met by the layout estimate, and its layout meets. The
  write DMA's RTL has changed since that run (the token held on offer), and the synthesis was not repeated.
* The synthesis report of the paths through a unit (``ports.txt``) gives the worst path per output and per input
  bus. That is enough to show that every path through a unit meets its window, since the worst one does, but a
  path hidden behind a worse one at the same output is not named in it.
* The fast-corner Liberty files of the XOR2x2 and XNOR2x2 cells hold a non-unate timing group that the slow-corner
  files lack. The timer drops it with a warning and times those cells at the fast corner by their positive and
  negative unate groups alone.

Equivalence
-----------

The verdicts of every netlist are in :doc:`signoff`, "Equivalence". These are the gaps.

* smo_ldl's netlists are proved only with its local reset stage cut out of the check, because the stage's flop
  clears some 4,600 bits asynchronously, which the checker takes as a control hazard and which left every earlier
  check without an answer. The cut flop is proved against its own RTL in a second job (``tools/README.rst``,
  "Reset stages"). Both routed netlists of the sign-off table are proved that way (200 s, 5.8 GB and 212 s,
  4.6 GB).
* smo_idft's routed netlist is proved in 293 s, but the check takes 12.2 GB. Beside layouts it can be killed for
  memory, which the checker reports as its guide having passed its share, and it then starts again unguided and
  gives no answer.
* ``make eq`` proves the synthesized netlists of smo_jobq on this tree's RTL (77,073 and 78,406 cells, 47 s and
  46 s with two threads, ``make eq UNIT=smo_jobq`` with and without ``BUILD=precoder`` on 3cec637), and smo_prec's
  RTL has not changed since its proof was recorded (8,907 cells, 5 s, ``make eq UNIT=smo_prec``, a040e57). The
  other units' ``make eq`` runs (``tools/README.rst``) were made on earlier RTL or have no recorded commit, and were
  not repeated. Every routed netlist in the sign-off table is proved by the check in ``make pnr`` of its layout
  run (:doc:`signoff`).
* The equivalence check of the whole top (``make eq``) has no answer. It was stopped at 19 GiB of the machine's
  24 GiB after a few minutes and not run again. The units are checked one by one instead, and their results do not
  prove the top, whose netlist is synthesized flat and can differ from the units' netlists across their borders.
* The proofs leave the start state free, so reset values rest on simulation. All of them but smo_demap's and
  smo_stat_mux's take an x of the RTL as any value, because the RTL holds x constants or reads that can pass the
  end of an array: smo_rd_dma's reorder buffer (320 entries), smo_tile's IQ bank select (three banks),
  smo_seq's Gram buffer (36 entries) and its output FIFO (20 entries), smo_ldl's banks, and x constants in
  smo_idft. What the netlist does
  on such a read is therefore not proved.

Layout
------

``make pnr`` lays out every unit of both builds, one unit at a time (the top is far too large to lay out whole),
and fails unless every layout meets. The figures of record are in :doc:`signoff`, "Sign-off of release 1.1".
Every unit meets setup and hold at both corners in both builds, routed with no DRC or antenna violation, under
``syn/smo.sdc`` as it stands. What is weak or missing:

* smo_idft meets with little margin. Its layout of c51e90e under its present port latency of 233 ps met setup at
  WC by 6.2 ps and hold at BC by 10.9 ps (``make pnr UNIT=smo_idft``), and its tree came to 235.7 ps at BC. The
  layout before, of the same RTL under 255 ps, missed hold at BC by 6.7 ps, and the same layout timed again under
  233 ps missed setup at WC by 20.9 ps, on the busy flag, which has 0.15 T after the edge to reach smo_seq while
  the unit's tree at WC is about 160 ps later than the BC figure. A tree that moves by 20 ps can take either
  margin, so the unit's verdict rests on its port latency being that of its own tree.
* A unit's clock tree moves between layouts, because placement follows the constraints that count the tree's
  latency. The port latencies of ``syn/smo.sdc`` come from ``make pnr-latency`` runs made before the figures went
  in, and the clock-tree stage of each sign-off layout gives the figures below at BC. A figure above the tree's
  times the unit's inputs that much generously for hold and its outputs that much generously for setup, and one
  below it the other way round. The widest gaps are smo_rd_dma's (158 ps against 146.6 and 143.0 ps) and
  smo_jobq's (145 ps against 134.8 and 137.2 ps). smo_idft's tree gave 230.6, 254.9 and 232.5 ps in three layouts
  of nearly the same netlist. The routed trees (``6_clock_latency.rpt``) come out up to 22 ps faster again, and
  were not used.

  ==================  ==========  ==================================
  Unit                Figure      Clock-tree stage, uplink / precoder
  ==================  ==========  ==================================
  smo_cmac            231         237.5 / 234.4
  smo_demap           104         103.6
  smo_jobq            145         134.8 / 137.2
  smo_ldl             175         173.6 / 176.1
  smo_prec            80          82.8 (precoder build)
  smo_rd_dma          158         146.6 / 143.0
  smo_seq             156         149.5 / 151.7
  smo_sinr            152         147.2
  smo_ssor            197         191.7
  smo_tile            119         122.2 / 125.8
  smo_wr_dma          141         140.0 / 140.5
  smo_idft            233         232.5
  ==================  ==========  ==================================

* smo_seq's core is set by its pins, not its cells. Its 12,189 ports need 12,200 pin places, so the uplink build is
  laid out at 45.16% utilization (:doc:`signoff`, "Layout"), and its routed core is 20,648 um2, 21.0% of the
  array's routed core, where its cells are 18.6% of the array's. Most of the ports carry smo_idft's operations and
  samples through smo_seq, and taking them to the array beside smo_seq would remove them.
* The thinnest margins are +2.0 ps of setup at WC (smo_ldl) and +3.6 ps (smo_ssor), and +4.6 ps (smo_rd_dma of the
  precoder build) and +5.6 ps (smo_cmac of the precoder build) of hold at BC. The hold repairs aim 20 ps past zero
  on global-route estimates, and routing took up to 11.3 ps of that back at BC under the earlier margin of 10 ps.
* The clock trees are built with their skew bounded to 40 ps (``tools/README.rst``, "Layout"). Unbounded, smo_seq's
  tree came to 206 ps of skew and its hold could not be repaired. The bound changed every unit's tree, so every
  unit was laid out again and its port latency taken again.
* The port latency is the fast corner's, applied at both corners as the constraint allows one figure. At the slow
  corner the registers' tree is 60 to 160 ps later, so an input is timed there as launched that much early, and a
  registered output as leaving that much late. An input path whose setup slack at WC is smaller than that
  difference would miss against a neighbour whose tree is as slow.
* smo_stat_mux has no port latency figure. Its two registers have a tree of 9.3 ps at BC.
* The budgets leave some things uncovered (:doc:`signoff`, "What the budgets do not cover"): the wires between
  units, up to 30 ps of a join at WC from the spread of the clock trees between the corners, the units without a
  latency figure, and the bus outside smo_top.
* The synthesis figures are under ideal clocks, where a unit's own registers have no latency. Its inputs are
  then timed L too early and its outputs L too late against layout, and :doc:`signoff` gives both figures.

Performance and sizes
---------------------

* SSOR mode is slower than exact mode. For a 273-PRB job, one 8-layer UE, 256-QAM, the cycles from doorbell to
  interrupt are below (``make test T='top_ssor_speed_*'`` in ``.ci/run`` on dbcb94c, whose RTL differs from this
  tree's in smo_idft alone). The budget is exact mode's figure at two data symbols. The pass list of :doc:`ssor`
  holds the array's accumulators for at least 632 cycles a PRB, so this design cannot meet the budget. With one PRB
  context, as the specification requires, smo_ssor itself takes 1,246 cycles per 8-layer PRB at full rate
  (``make test T=ssor_perf_alder``), so SSOR jobs are bound by smo_ssor at both symbol counts.

  .. list-table::
     :header-rows: 1
     :widths: 40 30 30

     * - Data symbols
       - Exact mode
       - SSOR mode, two sweeps
     * - 2
       - 173,899 cycles
       - 393,561 cycles
     * - 4
       - 174,016 cycles
       - 384,179 cycles

* An exact job queued right behind an SSOR job waits for the whole SSOR job. With the 4-symbol jobs above on one
  doorbell, in the two job slots, the SSOR job completes after 384,677 cycles and the exact job after 552,160,
  against 171,904 for the exact job alone (``make test T=top_ssor_pair_4sym``, a run of the one-context smo_ssor
  whose commit was not recorded). The two jobs run one after the other: PRBs pass the sequencer in ring order, and
  no exact Gram is sent while smo_ssor holds a PRB. Every exact PRB still gets through once the SSOR PRBs ahead of
  it are done, but it waits up to the SSOR job's length, 2.2 times its own job's.
* smo_ssor's area is 28,127 um2 (``make synth UNIT=smo_ssor`` on 2bfc5d7, the first step of its ``make pnr``),
  above the specification's limit of half of smo_cmac's 49,877 um2 (24,938 um2), after two attempts at its area.
  Its state is 40,014 bits of flops by the RTL count (4.88 KiB, within the specification's 6 KiB,
  :doc:`units/ssor`), and synthesis counts 37,391 registers. By reading, the largest part left is the write enable
  of each of the 18,432 flops of the matrix store, which synthesis builds as a multiplexer because the flow
  excludes clock gating cells. We estimate it at about 2,000 um2, which was not measured.
* smo_ldl keeps about 2,200 flops (the job's noise variances, ``f_p``, ``k_p`` and the prefix count of the noise
  floor) that serve only the whitening of a job, some 70 cycles a job, and no PRB. They are listed in
  :doc:`units/ldl` and not cut.
* The sequencer takes 711 cycles per 8-layer PRB with 12 data symbols (``make test T=seq_full_rate_alder``),
  against about 650 in the plan, because the weights are formed in two passes and whitening reads one tile word
  per cycle. The full-slot target holds (``make test T='top_full_slot_*'``).
* The write DMA has 2 cycles per PRB of margin at eight single-layer 256-QAM UEs (648 of 650,
  ``make test T=wr_dma_rate``).
* The full-slot precoding job meets the specification's 240,000-cycle limit by about 4%
  (``make test T='top_precoder_full_slot*'``), on one seed of the test memory. A precoding PRB takes 831 cycles at
  full rate, 672 of them apply words, and 95 cycles on average pass between two applies for the load, the norm, the
  normalization round trip through smo_ldl's scalar service and the scaling
  (``make test T=seq_prec_full_rate_linden``).
* A change of direction (a detection job after a precoding job, or the reverse) waits for the previous job's whole
  drain, up to its last write response, before the next job's first PRB, as the specification requires. Its cost
  has not been measured at the top level.
* The full-slot read stream reaches 0.464 beats per cycle, a little under the plan's 0.47 (``make test
  T=rd_dma_perf_full_slot`` on 5defa48, :doc:`units/rd_dma`).
* The LLR staging is 2 KiB, not the plan's 1 KiB, and the tile buffers come out at 5.39 KiB by macro granularity. The
  uplink build holds 29.445 KiB of SRAM against the specification's 32 KiB limit, and the precoder build 33.445 KiB
  with smo_prec's 4 KiB of grid staging, for which the specification sets no limit (``make synth`` and ``make synth
  BUILD=precoder`` on 084e9f2).

Verification
------------

* Many joins between units never stall in any top-level test, so their hold assertions are never put to work:
  the demapper's input, smo_idft's samples and done items, smo_seq's go, Gram, write-command and norm items,
  smo_ldl's and smo_ssor's results and statistics, smo_stat_mux's output, the EVM items and smo_jobq's
  configuration and completion streams (counted over 33 tests weighted to stalls, errors and resets, where
  heavy backpressure adds only the demapper's input). smo_idft's grid writes stalled in 3 of those 33 tests. A
  backpressure knob inside the block, for example a random ready on each join in simulation, was not built.
* The memory model returns write responses in AW order, because every write of the block uses ID 0, and holds
  each until the one ahead of it has gone. A write's latency is then the largest of its own draw and those of the
  writes ahead of it, not independent per burst as in the test memory of :doc:`interface`, so its mean lies above
  480 cycles (by how much was not measured).
* R beats of ready bursts of different IDs interleave at 25% a beat in every top-level test but
  ``top_tp_full_carrier_listed_whole_bursts*``, which the test memory of :doc:`interface` allows. On seed 1011 the
  full-carrier TP job takes 250,262 cycles with interleaving and 249,363 with every burst whole and every port at
  25 dB SNR (``make test T='top_tp_full_carrier*'`` on 084e9f2).
* The full-carrier TP tests count their cycles from the response to the AXI-lite write of DESC_TAIL, a few cycles
  after the block takes the doorbell, to the rise of ``irq``.
* The ``page_end`` cover bins count every burst that ends on a 4 KiB boundary, so they do not tell a burst the
  block cut at the page from one whose run simply ends there. ``write_grid_16_beats`` likewise counts every
  16-beat grid burst. No cover bin is a hole (:doc:`signoff`).
* A unit's busy state at a reset is judged from signals its checker reads (queues, counts, valids), picked by name
  and from the unit documents without reading the RTL, so a unit counted busy may have been waiting on another.
* The block has one clock and one reset, so every reset test drives ``rst_n`` alone. smo_ldl's later release
  behind its own register cannot be reset apart from the rest from the ports, and no test does so.
* ``top_tp_reset_*`` place the reset at a transfer seen at the manager port plus a short random delay, so a state
  inside a unit with no transfer open, such as smo_idft between two panels, is hit only where the delay happens to
  land. They use one job shape (TP UEs of 6 and 3 PRBs, two data symbols), in SSOR mode in two of them, on one
  seed each.
* The memory model raises no R or B beat while the block is in reset, because the fabric is reset with it. RREADY
  and BREADY are checked low in reset, but never while a beat is offered.
* ``smo_tb_env::reset_block`` drops the scoreboard's jobs in the time step in which ``rst_n`` falls. A transfer
  of that rising edge that the memory model handles afterwards would be reported against no job. No run has shown
  it, and ``top_tp_reset_*`` drop their jobs half a cycle later.
* A random-start run (``random_init=``) never begins with the output flop of ``smo_top``'s reset synchronizer at
  0, because ``tb_top`` sets that flop to 1 at time 0 when it starts at 0, and prints so, before ``rst_n`` falls at
  time 1 (``make test T=top_random_init_reset_at_time_zero``). From a start at 0 the fall of ``rst_n`` gives the
  units no edge, and the simulator leaves their flops at random values up to the first rising edge of ``clk``,
  where ``irq`` and AXI valids were high in reset on seeds 20301, 20302 and 30201. In hardware the synchronizer's
  level holds the units in reset. Gate-level runs leave this out.
* The covergroups compile and run under the simulator of ``make test``, but only Verilator's counts are read.
  Verilator stops finding the built-in ``semaphore`` once a class with a covergroup has been read, so
  ``smo_tb_cover.svh`` is included after the register driver.
* smo_wr_dma counts an end-of-job item, report-done item or byte count of a slot's next job from the cycle in which
  the previous job is decided done, and the write DMA's proof assumes nothing of the next job comes earlier. The job
  queue hands a slot over only after the done pulse (read from the RTL, not proved). ``wr_dma_finish_cycle``
  drives the report-done item in that cycle. The end-of-job item and the byte count cannot reach it from the
  unit's inputs and are covered by the proof only (``make formal``).
* The reorder buffer and the write DMA are proved at reduced sizes only (8 slots and 4 read IDs, 4 writes
  outstanding, 8-bit beats). The reorder buffer's proof is the longest SymbiYosys job of ``make formal`` and could
  time out on a heavily loaded machine.
* smo_stat_mux's group lock is never exercised, because the two weight units never offer statistics at once.
* The sequencer's unit tests answer the norm items with factors from a double-precision rule or at random, not
  through smo_ldl's RSQRT, so the bit-exact factors are checked at the top level and in smo_prec's own tests only.
* ``seq_verilator`` compiles the sequencer testbench's Verilator model without C++ optimization, because the
  compiler had not finished its largest file after 45 minutes at the default level.
* The write DMA takes the first beat of a grid burst as the burst's start without reading ``first`` and relies on
  its checker's ``a_grid_first`` (:doc:`units/wr_dma` gives the reason). The assertion was seen to fire on a
  deliberate test bug (mutant row m39), but a framing fault of smo_prec would be caught only where the checker
  runs, in simulation.
* ``noise_floor.seed_value`` takes only the first eight characters of a seed name, so every point of
  ``gen_noise_floor_dead_port`` (names beginning ``noise-fl``) draws the same channels. The figures are still
  worst cases over 300 PRBs, but the points are not independent draws. It was left as it is because a fix changes
  the figures that chose the noise floor.
* ``ssor_corrections.seed_value`` reads only the first eight characters of a seed name, as ``noise_floor`` does,
  so ``ssor_corrections.py --points`` with several points draws the same channels at every point.
  ``gen_ssor_squarings_corr07_30db`` runs one point and is not affected.
* The upper clamp of ``a_i`` at ``recip(alpha)`` is reached only by the directed unit case
  ``ldl_precoder_upper_clamp``, which gives smo_ldl Hermitian inputs with a zero or small diagonal that are not
  Gram matrices. A Gram matrix of the block is positive semidefinite, so there ``a_i'`` exceeds ``1 / alpha`` by
  rounding at most, and no top-level test reaches the clamp (a search of 200,000 model PRBs found none).
* A ``TSCALE`` clears every CMAC accumulator, so it must not fall between a ``NORM`` pass and the end of its
  readout. The sequencer keeps that order by construction. The array does not check it.
* The ldl unit testbench drops the scalar-service requests in flight at its mid-run reset (3 to 5 per port) and
  checks that every other request on both ports was answered.
* The cmac, seq and tile testbenches draw different random sequences under Verilator than under the simulator of
  ``make test``, so a seed does not give the same run in both.
* smo_seq_chk cannot see that the front dropped a Gram pass. It fails any other use of the accumulators at once
  during a Gram pass's 32 operations and its eight readout shifts, and a use in the wait between them only at the
  readout that follows (``a_gram_readout_intact``), so a run that ends in that wait reports nothing.
* Under Verilator the first failed check stops the run at its ``$error`` with no verdict line unless
  ``+verilator+error+limit+N`` is given. The test runner fails such a run. ``make gate`` and ``make gate-unit``
  have not been run since the gate stand-ins gained the shared failure count.
* The scoreboard does not compare the report values of a job cut short by a read or fetch error, since their
  means cover fewer PRBs, so a stale report accumulator would show only in the jobs after it.

Mutants
~~~~~~~

* Two mutants are waived, m78 and m86, which is the most ``make mutants`` allows (``dv/mutants/waived.tsv``). Both
  change a reset value and are equivalent by reading, but neither has a proof. m78 sets ``walk_size_q`` of the job
  queue's validator walk to ones. That field reaches only the UE record's write data, and every record write
  follows the load that sets it, but with the record RAM boxed eqy compares its write data in every cycle, and the
  RAM's macro model does not elaborate in eqy's frontend. m86 sets ``own_op_line_q`` of smo_seq to ones, which only
  delays the array grant to phase 2 in the first cycles after reset, when smo_idft cannot yet be busy. eqy on
  smo_seq, where that busy flag is a free input, finds a difference.
* The fourteen survivors m14, m20, m42, m51, m53, m56, m68, m71, m76, m79, m80, m84, m92 and m105 are proved
  equivalent with eqy, each with a control that the same job refutes (``dv/mutants/proved_equivalent.tsv``,
  :doc:`formal`). ``make mutants`` skips the tests of the proved rows. When they are run (``python3
  dv/mutants/run_mutants.py --simulate-proved m20``), m20 is killed all the same, by ``seq_verilator``, as in
  ``.ci/run`` on dbcb94c. The proof shows the change equal under the language's rule that a write to an index out
  of range does nothing, and the sequencer's Verilator build evidently does not ignore that write. The cause was
  not analysed further, and the proof row stays.
* The equivalence proofs read only part of each unit. Submodules that a row does not touch are black boxes with
  free outputs, so a PASS holds whatever they contain, and m56 is proved on smo_ldl_out alone. Both copies start
  from zeroed registers, so a difference that could show only from another start state before the first reset is
  not covered. The controls only show that each job can fail. m16, m54 and m55 reach a compared net within four
  cycles of the start (PDR frames 3, 2 and 0), so they do not show that a difference hidden for many cycles would
  be found. The control runs in the detection build only, so the precoder build's job is not itself shown to be
  able to fail.
* Mutant m38 (smo_prec's reset value of the scale factors) is killed by ``prec_random_aspen`` but passes every
  top-level test tried, which is expected if the factors are always written before they are used.
* The RTL that release 1.0.1 changed (smo_ldl's banked register file, the cap in smo_ldl and smo_ssor) carries no
  mutant rows of its own. The existing rows on moved lines were kept valid, and the table's run passes.
* The lines that the repairs to release 1.1 changed in smo_rd_dma carry no mutant rows: the scratch hold and close
  states of smo_rd_dma_plan (:doc:`mutants`). Its repair tests are not measured by any deliberate test bug there.
  smo_idft's repaired lines carry m107 to m109.
* The proofs of m92, m104 and m108 run on scopes cut out of their units, with the rest of the unit compared as a
  netlist (:doc:`formal`). The controls of m104 and m108, m103 and m107, lie outside the scopes and fail at that
  compare, so only m92's control m91 shows in ``make formal`` that eqy on a scope can fail. For smo_idft that was
  shown only by hand, with a deliberate test bug inside m104's scope. For m108 the two copies elaborate to the same netlist, so its proof rests on the
  compare and on the frontend, and its eqy step compares two identical scopes. The compare is exact, so a row that
  adds or removes a cell fails it even when the change is equivalent, and it relies on read_slang naming the same
  design alike in two runs. The m104 scope is chosen by wire names and the m108 scope by the text of two lines of
  ``rtl/smo_idft.sv``. A job whose scope is no longer found fails.
* eqy does not compare a port that a constant drives, so a mutant that only changed such a constant would pass its
  equivalence proof. By their reasons in ``dv/mutants/proved_equivalent.tsv`` no proved row is of that kind, but the
  proofs themselves do not exclude it (:doc:`formal`).
* The eight rows drawn on smo_idft's later rework sample thinly: 255 candidate lines changed in smo_idft since
  31f87f1 and 19 in smo_idft_rd carry five rows between them, at the units' own shares.

Run time and limits
~~~~~~~~~~~~~~~~~~~

* ``.ci/run`` took 2,643 s (44 minutes 3 seconds) on a clean clone with an empty HOME and 8 free cores (71c2d85,
  :doc:`signoff`, "CI run time"), past the requirement's 40 minutes by 4 minutes, where it took 1,762 s on
  cd48e9d. Every test that both runs share took 44% longer, and a model-only test alone on the idle machine took
  a quarter longer than in the loaded run of 747d65c, so most of the rise is this machine's slower cores. The 34
  ``top_tp_plan_*`` tests added since take 1,032 s of test time, about 2 minutes of the run. The machine is busy
  on every core for nearly the whole run, and the test step alone takes 2,471 s, so only less work would bring
  the run under 40 minutes here. Nothing was taken out of CI to make it.
* Every wall-clock limit makes a verdict depend on the machine's load: the time-out of each test in its
  ``tests.list`` (300 s unless set), the ``timeout`` of each SymbiYosys job and the 30 minutes that ``make formal``
  gives each equivalence proof. A limit that is reached fails the check and never passes it, and in ``make mutants``
  it gives ``timeout``, which is no kill. ``make ci`` runs its six steps side by side under one ``make -j``, so under
  load these limits also count the time spent waiting for a slot. At a load average of 30 to 60, one ``make ci
  JOBS=8`` failed formal on such time-outs (``rd_dma_rob_prove`` and the equivalence proofs). The test closest to
  its limit is ``ldl_precoder_verilator`` (900 s), which took 724 s in one ``make test JOBS=3`` beside other jobs.
  The limits were left as they are. Apart from them, reading the scripts of every ``tests.list`` line found no check
  that depends on the host's timing, since the testbenches count cycles and their watchdogs are cycle counts.
* ``seq_verilator`` builds its two models at once, so its peak memory is about 1.9 GB for each compiler. In one
  ``make test JOBS=3`` beside other jobs its compiler was killed for lack of memory.
* On a fresh clone ``make test`` orders the tests by the times of one full run committed in
  ``dv/tests/cases/test_seconds.txt`` (``make test-order`` writes it from the last results). A test that is not in
  that file starts as if it needed its whole time-out, and the file goes stale as tests change, which can only
  make the run longer, never change a verdict.
* The test runner and the mutant runner tell a program that could not start only by the shell's exit code 126 or
  127 and by the words of the shell, the loader or Python. A program that is overwritten while it runs rather than
  while it starts can crash with a signal instead, and the mutant runner counts that as a kill. What keeps it from
  happening is the rule that a test writes only to paths of its own (``dv/tests/README.rst``), which was checked by
  reading every ``tests.list`` line and the scripts it calls, and not by a tool.

Probes
~~~~~~

* The probes (``top_probe_*``, ``soak_probe_*``) use one small job shape, nine PRBs and two data symbols, so they
  do not fill the block's queues, reach 128 writes or 32 reads outstanding, or run long jobs. Only the slow-write
  latency backs the writes up. A job gets at most one error, and errors in two jobs of a round hit the same slot,
  so two errors in one job, or jobs failing in both slots at once, are not probed.
* Each of the ten ``top_probe_*`` rows of ``make test`` runs in one build only, so as to keep them within about
  200 CPU-seconds. The full matrix of job types, errors, points and channels in both builds is in the soak list
  only, and there the errors with a stall opened by the failing burst and the errors on a detection job beside a
  TP job run in the uplink build only.
* A probe's stall window must hold a transfer, or the test fails. A window on a channel with nothing waiting at
  that phase (B while tables are read, AR for 300 cycles after a table read) holds nothing, so the soak rows pair
  read phases with AR, R or all channels for 1,500 cycles or more, and write phases with AW, W, B or all.

Sign-off steps not yet run
--------------------------

* The sign-off layouts come from one run of ``make pnr`` on 16ced73, which laid out every unit of both builds but
  smo_idft, whose run was stopped because its RTL was being changed, and from ``make pnr UNIT=smo_ldl`` (both
  builds, 300bfe7) and ``make pnr UNIT=smo_idft`` (c51e90e). ``make pnr`` was not run again in one call on this
  tree. Only smo_idft's RTL, its port latency and the equivalence script's handling of smo_ldl's reset stage have
  changed since those runs.
* No layout covers the wiring between the units or smo_top's own logic (its reset synchronizer), so the paths
  between units are timed by synthesis only.
* The layout is checked by the router's own DRC and antenna checks. KLayout's DRC of the merged GDS and an LVS
  were not run.
* The whole top's netlist is flat, so its synthesis gives no area by unit, and the unit areas of :doc:`signoff`
  leave out the top's own logic and the optimization across unit borders. ``make synth`` of the whole top takes
  about 9.5 to 9.7 GB and 9 to 14 minutes a build beside other jobs (c12b8fa, ``JOBS=3``).
* ``make gate`` runs five short tests on the synthesized top, two in the uplink build and three in the precoder
  build (:doc:`signoff`, "Gate-level runs", last run on c12b8fa). Longer tests, the SINR statistics inside the
  block (checked only through the report records in memory) and the cell timing are not checked at gate level.
* The routed netlist of the top does not exist, because the layout goes unit by unit, so no gate-level run covers
  the routed top. Two units have run their own tests on their routed netlists (below).
* The formal proofs of ``make formal`` cover the parts listed in :doc:`formal`. The rest of the block, SSOR mode
  included, is checked by simulation only.

Gate-level runs of routed unit netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-unit`` was run on smo_prec and on both builds of smo_tile only, on layouts made before those of the
sign-off table (:doc:`signoff`, "Gate-level runs"). ``prec_random_init_lark`` was not run, because its random
start state has no meaning in a run from x. The other units' routed netlists, the cell timing and the checks of
the bound RTL checkers are not covered at gate level.

Transform precoding
-------------------

Transform precoding (DFT-s-OFDM) is built in both builds, and every top-level TP test passes but those of the
full-carrier cycle target (under "Failing tests" above). These are its misses and weaknesses.

* The full-carrier TP job misses the specification's 240,000 cycles by 10,262 (250,262 cycles, ``make test
  T=top_tp_full_carrier`` on 084e9f2, 249,876 in the precoder build). It meets the 252,415 cycles the miss is
  listed at, on the seeds of ``make test`` and on the seven other draws of each build in ``make soak
  T='soak_*_juniper_*'`` (at most 251,510 cycles, ab3ffd9). Phase 1 takes about 176,800 cycles (the cycle model gives
  170,100), and phase 2 about 69,400, against the model's 56,730. smo_idft runs 5,685 cycles a symbol at N = 270 in
  steady state at 720 cycles of latency, and takes 1,197 more to start and end the UE (``make test
  T=idft_full_carrier_steady_walnut``), against the model's 4,640. By the unit's own count the array needs 4,752
  operations a symbol at N = 270, and in pass 1 it sits idle about 860 cycles a symbol, most of them while the
  panels turn and while the 5-point step waits on its results (:doc:`units/idft`).
* ``make test`` holds the full-carrier TP job to its listed figure on one memory draw a build. The draws of the
  juniper soak rows spread over about 1,850 cycles, and their worst is 905 cycles under the listed figure
  (``make soak T='soak_*_juniper_*'`` on ab3ffd9).
* smo_idft holds more state than the plan. Its vector, sample and turn banks are flops, each an array of its own of
  at most 4,096 bits, the flow's limit for one inferred memory, and the unit has 64,702 registers, past the
  plan's 35 Kibit, where the plan put the panels in the idle tile buffers. Its area is 47,629 um2, 95.5% of the
  array's 49,877 um2, with no multiplier and no SRAM (``make synth UNIT=smo_idft`` on 9e7f2bb), since each bank
  takes one write and the operation's gather and the results' positions are decoded once. Its routed core is
  95,641 um2, 97.3% of the array's. The unit's area moves by a few hundred um2 between synthesis runs of RTL that
  differs by a few lines, so small changes of area are not a figure of the design.
* smo_idft meets 480 MHz after layout by 6.2 ps of setup at WC (see "Layout").
* The plan's storage table has no row for the state that transform precoding adds to smo_sinr, smo_wr_dma,
  smo_jobq, smo_demap and smo_tile, so their areas are judged against no budget. Each stays below the array's
  (README, "Area").
* For M2 above 1 smo_idft hands over LLR runs of at most eight samples, 5,184 runs for the full carrier against the
  model's 2,592, so the write DMA writes about twice the bursts the cycle model assumed. Sixteen-sample runs would
  need about 45 Kibit more sample banks.
* At the noise the other top-level TP tests draw (16 to 4,096 against channel and IQ parts of about 2^13), almost
  every TP LLR sits at +-127 (12,665 of 12,720 bytes for sizes 4, 9 and 81 with ``+test=tp_plan`` on seed 1501), so
  an error of a few LSB in one time sample changes no LLR byte. When ``M2 = 1`` only the record's mse can then show
  it at the ports. A deliberate test bug in a copy of the model, one LSB of one time sample of N = 4 flipped, passed
  ``top_tp_plan_m2_one``, ``top_tp_plan_small_m1_random_memory`` and ``top_tp_ring_wrap_precoder`` and failed
  ``top_tp_plan_unsaturated_c`` (a copy of eefe5c7, :doc:`test_plan`). The ``top_tp_plan_unsaturated_*`` tests run
  every size at a noise of 2^24 to 2^25, with 0.9% to 7.0% of the TP LLRs at +-127 and 2% to 4% at 0. The other TP
  tests were not moved to that noise.
* The formal proof of smo_idft's read fences (``make formal``, job ``idft``) is bounded, not full. It covers one
  TP UE of N = 6 with one data symbol, on a model whose step engine and fixed waits are cut to free values
  (:doc:`formal`). Its bound counts cycles of that model and covers no real trace as long as the unit's first
  pass-2 read. The rule is also asserted on smo_idft's ports by its checker in every unit and top-level test, and
  at the memory by the top-level scoreboard in every TP test.
* smo_idft's pass-1 panel turns beside the drain of the panel before, one word behind it, and copies the first
  four vectors into the vector banks as it writes them. These orders are checked only by the bit-exact
  comparisons of the unit and top-level tests and the checker's ``a_tile_no_collision``, with no assertion of
  their own, and the formal job cuts the step engine, so the step end at the last write and the twiddle walk ahead
  of its leaf are not proved either.
* Found by reasoning: a pass-1 twiddle walk that starts ahead of its leaf has one cycle of margin, from the
  twiddle generator's latency of nine against the array's eight, with no stall of the array. The checker asserts
  both (``a_twiddle_after_leaf``, ``a_twiddle_latency``) in simulation only. The pass-2 sample read follows the
  last write of its row with no spare cycle.
* Faults of the panel turn can depend on the stimulus to be seen: one that left a failed job's beat count to the
  next job's first panel showed in one size pair of one seed only (``idft_read_error_slow_acks_holly``). No other
  seeds of that test are run.
* The unit testbench of smo_idft ends with a count of the samples that matched, which reads as a pass even when
  every sample of a symbol was wrong (the errors are counted and fail the test all the same). It starts a job only
  once every read and write of the one before is done, so the tail of a job never overlaps the start of the next.
* The unit's review sweeps (``idft_reset_sweep_laurel``, ``idft_read_error_sweep_myrtle``,
  ``idft_write_stall_sweep_olive``, ``idft_sample_stall_sweep_medlar`` and their soak rows) place one event every
  so many cycles, beats or items under random latencies, so they do not try every cycle alignment. They were
  written without the RTL and were shown to fail only on copies of the testbench with deliberate test bugs, not
  on planted bugs in the RTL. After a reset they check the unit idle for three cycles only.
* Pass 2 of a TP UE takes its first beat 29 cycles after the last intermediate beat of pass 1, at either memory
  latency, so the last drain of pass 1 is not overlapped with anything. That costs a few hundred cycles a UE and
  is not described in :doc:`units/idft`.
* The phase split of the full-carrier job given above (about 176,800 and 69,400 cycles) is approximate. With the
  model's start (4,866) and end (1,540) of the job it adds up to about 252,600 cycles against the 250,262 measured, and it was
  not measured again on this tree.
* Found by reasoning: after a failed or cancelled job, smo_idft reports done without waiting for the responses of
  intermediate writes it already issued. The job itself completes only after every write response, but a later job
  in the other slot that reuses the same scratch bytes could read them before those writes land. No test or proof
  covers it.
* When jobs share their channel and IQ tables (the TP accuracy cases), the scoreboard cannot tell a later job's
  channel or IQ read made before the TP job's first scratch read from the TP job's own. Only the TP tests with their
  own tables check that part of the ordering rule.
* The top-level scoreboard does not compare the padding places ``k1 >= M1`` of intermediate-area beats, whose
  values the specification leaves open, and does not check that a PRB's phase-1 words go out in at most three
  pieces, only that each burst writes one run of bytes.
* The random TP stress (``top_tp_stress_*`` and the quince soak runs) reaches smo_idft only through the ports
  of smo_top, so whether a twiddle walk started ahead of its leaf's results, a panel's first rows came in during
  the last step or a group's rows ran while the group before went out in those runs is not measured, and no
  cover point inside smo_idft counts it. The order of ARs and AWs at the port cannot show them either, because
  with fast write responses the block issues a TP UE's pass-2 scratch reads well ahead of its first LLR write.
* The bound of each ``top_tp_stress_*`` job is a hang check of our own, because the specification bounds only the
  full-carrier TP job. The slowest job of each test takes 15% to 25% of its bound
  (``make test T='top_tp_stress_*'``), so a TP job several times slower than it should be would pass.
* ``dv/gen/tp_case.py`` missed a twiddle one phase step off, planted in a copy of the model, because 2 pi / M is too
  small a loss to see in the SINR. A block fault of that kind is left to the bit-exact LLR checks.
* The C models give a TP row a beta of ``round(T1 * gain * e_Q)``, while the block sends 0, as the specification
  makes the TP row's beta unused. The unit tests expect 0, and ``smo_model_beta`` still returns the model's value
  for a TP layer.
* smo_sinr sends no TP scalar item for the first TP UE whose statistics a read error cut short, or for any after
  it, and a statistic of a later job waits while a cut-short TP job still owns smo_sinr's TP path until that job's
  end-of-job item arrives. Both are argued deadlock-free, and the top-level read-error tests pass, but no test
  targets the second.
* Found by reasoning: smo_idft and smo_sinr_tp each count the TP jobs of a slot for the job tag of the TP scalar
  items, one at every go and one at every configuration with TP records. A job that brought one and not the other
  would leave the two tags of its slot apart for good, and every later TP job of that slot would wait for its
  scalars. Every job with a TP UE should bring both, because smo_jobq sends even a stopped TP job's commands and
  smo_idft takes them only after that job's go, and the top-level TP error tests pass. The assertion
  ``a_tp_tags_agree`` of smo_top_chk compares the two tags of the slot after every go, so a test that reaches
  such a job fails at once, but nothing proves that no job can.
* Found by reasoning: when a TP job stops at a read error of its group table after a TP UE's PRBs have all run,
  smo_idft ends its cancelled path a few cycles after the go item, while smo_sinr gives up the job's TP chains
  only when the job's end-of-job item reaches it, some tens of cycles later. A chain that ends in between sends
  its scalar item after smo_idft's done, and only smo_idft's pairing of scalars with their job keeps it from a
  later job. In 17 runs of the reported job shape (FETCH_ERROR on the group table's second beat, uplink,
  precoder and SSOR), made with test variants and a probe on smo_idft's scalar port that were not committed, no
  scalar came that late: each was dropped by the cancelled job or never sent.
* smo_sinr runs the TP scalar chains one at a time, about 250 cycles each in exact mode and 400 in SSOR mode. eL is
  sent in six bits, and its checker fails above 63 (``lam_m`` below 2^-49), which no specified case reaches.
* smo_jobq checks rule 24 only when every UE-table beat was read without error, so a job whose UE table has a read
  error completes FETCH_ERROR even if its scratch area is too small. A stopped TP job still sends all its TP
  commands, which smo_idft takes without running them. The sinr configuration of a job with a TP UE waits for a
  scan of the UE records, at most 64 cycles.
* After a bad data beat, smo_rd_dma raises no AR of the job from the edge that takes the beat, but bursts that
  already held a read ID and reorder-buffer space are filled by the unit with bad beats, one burst at a time and
  only in cycles with no beat on R. While the memory returns R beats of other jobs in every cycle, the failed job
  and the bursts queued behind it wait. Its flags of failed jobs are kept per slot and two-bit generation, so,
  like its drop window, they would take a late bad beat of the fourth job before on a slot for one of the job
  now in the slot. smo_jobq reuses a slot only after its job has completed, so this is not reached at the top
  level.
* smo_wr_dma keeps four bits of each intermediate burst's length in its acknowledged-beat count, so a burst
  over 16 beats would be miscounted (its checker fires on one). It serves LLR runs after intermediate bursts, and
  ``make test T=wr_dma_tp_rate`` offers the samples only after the last intermediate beat, so the cost of LLR
  beats waiting behind intermediate bursts is not measured.
* The error budget of the TP IDFT assumes frequency-domain blocks of a Gaussian-like spread. A strongly peaked or
  sparse spectrum loses more bits in the leaf steps, and no test measures such signals. The rule that no step
  saturates is derived on paper and checked on random, corner and constant words only
  (``make test T=gen_tp_model_idft_no_saturation``).
* ``model_tp`` alone misses a wrong 2-point leaf guard, a wrong start value of the unit twiddle and a missing cap
  on ``x0``, each planted in a copy of the C model. Only ``model_tp_numpy``, the bit-for-bit comparison with the
  NumPy model, catches them, and both models were written from the same text. In ``model_tp_numpy`` the exact-mode
  ``a(p)`` of both models comes from the C model's factorization.
* TP cases must be drawn at a full scale of 0.125 or less and fail on any clipped part. At the generator's
  default of 0.25 a faded port clips now and then, which moved the delivered TP SINR by 0.48 dB in one trial at
  30 dB (169 of 5.8 million parts).
* SSOR-mode erasure of a TP layer by ``v_i <= 0`` is never triggered by a test. ``ssor_tp_rows_aspen`` erases TP
  layers by the gain test only.

Features not yet built
----------------------

The requirements' later work goes on one feature at a time after transform precoding, each from its own
specification. None of it is in this tree.
