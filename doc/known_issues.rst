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
  at equal power, layer 0 reaches about 10 dB against 13.3 dB for MMSE and layer 1 about -10 dB against 0.8 dB
  (``make test T='*ssor_unit_directions*'``). The reported SINR is at most 0.81 dB above the SINR the weights
  deliver, within the test's 1 dB, so the LLRs are at most a little overconfident, but the 1 dB target is missed.
  One eigenvalue of the scaled A lies about 2^15 below the rest, and six squarings do not resolve it. More
  squarings make it worse. One exponent per row of P does not help (10.05 and -10.11 dB with six squarings,
  ``python3 dv/gen/ssor_row_exponents.py``), so the error is already in the squarings.
* ``top_case_ssor_zero_port_beside_full_scale`` (and its ``_precoder`` and ``model_case_`` twins): the case
  clips three IQ samples of its full-scale port 1 (12 dB above the others at half of full scale) in PRB 0, and the
  clipped sample of data symbol 1, subcarrier 9 gives one LLR at +-127 with the wrong sign on layers 0 and 2. The
  confident sign check fails on those two LLRs. Since the median noise floor the weights are within 0.009 dB of
  MMSE and the reported SINR within 0.006 dB, so only the case's own clipping is left
  (``make test T='*ssor_zero_port_beside_full_scale*'``).
* ``top_case_weak_layer_60db_below`` (with its ``_dead_port``, ``_snr60`` and ``_snr60_dead_port`` variants, their
  ``ssor_`` twins but ``ssor_weak_layer_60db_below`` itself, their ``_precoder`` twins and their ``model_case_``
  runs, 21 tests): one layer 60 dB below three others. The whitened channel is rounded to 16 bits under the tile's
  one exponent before its column shift is applied, so the weak column keeps about 4 LSB RMS (``c_j`` of 10 to 12)
  and the Gram matrix sees that rounding. The reported SINR of the weak layer is 0.58 dB from double-precision MMSE
  (-15.55 against -14.98 dB, PRB 200, lane 3), with its weights within 0.028 dB, and 2.13 dB with a dead port
  beside it (weights 0.53 dB). The SSOR twins with a dead port or at 60 dB miss their 1 dB by 2.11 and 2.36 dB
  (``make test T='*weak_layer_60db*'``).
  ``python3 dv/gen/whitened_rounding.py`` puts the cost of that rounding alone at 0.03, 0.11, 0.18 and 0.39 dB
  for gaps of 40, 50, 55 and 60 dB (200 PRBs a gap), so the specified 0 to 30 dB range is not touched. One
  exponent per channel column in smo_tile would keep the weak column's bits. It was not built. Every RTL output
  of these cases equals the reference model's bit for bit.
* With the cap on lambda the ``_snr60`` variants above have no LLR at +-127 against the transmitted bit (0 of
  5,616 in each, against 1,948 and 1,896 before the cap, ``make test T='*_snr60*'``). They still fail for the weak
  layer above and for the 16-bit weights at about 75 dB. Worst SINR statistic, weight SINR and report above the
  weight SINR: 0.58, 0.40 and 0.45 dB, with a dead port 1.16, 1.09 and 1.72 dB, SSOR 2.36, 2.65 and 1.52 dB, SSOR
  with a dead port 1.71, 2.62 and 2.00 dB.
* ``top_case_llr_signs_30to80db_scale1`` and its ``ssor_``, ``_precoder`` and ``model_case_`` twins: 33 LLRs of
  256-QAM layers near 40 dB, where ``beta`` is only 1.4 to 2.5, have the sign opposite to the max-log LLR of the
  unrounded x and beta (reference values up to 2.55). The cap is not the cause. ``beta`` is an integer, so its
  rounding moves the breakpoint ``j * beta`` by up to ``j/2`` LSB, 3.5 LSB at ``7 * beta``. Over nine values of
  ``llr_scale`` and SINR from -20 to 81 dB, 886 of 224,312 256-QAM LLRs are affected, the largest reference value
  4.44, and some lie inside 0 to 30 dB at ``llr_scale`` 256 (284 LLRs, and 58 in the existing
  ``ssor_noise_quiet_port_20db``). QPSK, 16-QAM and 64-QAM have none (``python3 dv/gen/scaling_signs_sweep.py``).
  A fix needs fraction bits on ``beta`` between smo_ldl, smo_ssor, smo_seq and smo_demap. It was not built.
* ``top_case_ssor_llr_signs_30to80db_scale256`` and ``_scale65535``, their ``_precoder`` and ``model_case_``
  twins: SSOR reports the 80 dB layers up to 4.5 dB below MMSE (7.6 dB at ``llr_scale`` 1), past its 1 dB, far
  outside the specified 0 to 30 dB. The 70 dB layers are within 0.83 dB, and every LLR sign passes.
* ``model_case_ssor_noise_quiet_port_20db``: one port with noise 20 dB below the others, eight layers at 20 dB,
  rho 0.7, SSOR with two sweeps. The weights deliver up to 42.9 dB below MMSE, and the reported SINR is as low
  as what they deliver (within 0.21 dB, ``make test T=model_case_ssor_noise_quiet_port_20db``), so the LLRs are
  under-confident rather than wrong. The quiet port is
  up to eight times the others in amplitude after whitening, the scaled A has an eigenvalue far below the rest, and
  six squarings do not resolve it, as in the unit-directions case above. The figure was the same before the
  column shifts. Exact mode passes the same case (0.055 dB over its 6 PRBs,
  ``make test T=model_case_noise_quiet_port_20db``)
  but is close to its limit, see "Precision" below.
* ``ldl_precoder_tiny_alpha`` and ``ldl_prec_model_xcheck_tiny_alpha``: smo_ldl given a precoding alpha of 2^-20
  or less on near-dependent layers overflows binary32 (floored pivots with reciprocals near 2^20 and above). The RTL
  saturates the exponent and goes on with the value, the unit model keeps IEEE infinities and NaNs, and the job
  model reads a NaN pivot as unreliable, so the three disagree (66 errors on seed 6 and 126 of 5,000 PRBs,
  ``make test T='ldl_prec*_tiny_alpha'``). Rule 18 now requires ``1 <= alpha < 2^64``, so the block never gives
  smo_ldl such an alpha. The same near-dependent cases at alpha 1, the smallest value allowed, pass bit-exact. The
  tests stay as a record of the unit's behaviour outside the range.

* ``top_tp_full_carrier`` and ``top_tp_full_carrier_precoder``: the full-carrier TP job (one 1-layer 256-QAM TP
  UE over 270 PRBs, 12 data symbols, exact mode) completes bit-exact with the model but takes 250,262 cycles from
  doorbell to interrupt against the specification's 240,000, with PERF_ARRAY 225,544 (90.1%)
  (``make test T=top_tp_full_carrier`` on a06d284, 249,876 in the precoder build). The tests
  ``top_tp_full_carrier_listed*`` hold the same job to the 252,415 cycles that this miss is listed at, and pass.
  See "Transform precoding" below.
* ``idft_planted_bug_group_wait``: the deliberate test bug in a copy of smo_idft that lets the last step of a
  pass-2 row run before its group is the one being collected is not caught by the unit's tests
  (``make test T=idft_planted_bug_group_wait``). With two pair slots a row of the next group reaches its last
  step only after the rows before it are done, so the case it removes did not arise in any test we ran. The wait
  stays in the unit as a guard. The other ten deliberate test bugs of ``idft_planted_bugs`` are caught.

Precision
---------

These were found with the bit-accurate model on cases outside the specified conditions. None is a failing test.

* A port whose noise is 20 dB or more below the others and which carries channel costs exact mode more than its
  0.25 dB. With layers over 0 to 30 dB at rho 0.7 the weights deliver 0.45, 1.43 and 1.43 dB below MMSE with
  the port 20, 25 and 30 dB quieter, and 0.18 and 0.50 dB with eight layers at 20 dB and the port 20 and 30 dB
  quieter (20 to 40 PRBs a point, cases made from ``layer_spread_corr07_0to30db`` and ``noise_quiet_port_10db``
  by changing the port's offset and run through ``dv/gen/run_case.py --target model``). Before the column shifts
  the same points gave 8.9 to 12.5 dB. The reported SINR stays within 0.04 dB of MMSE, so these LLRs are a little
  over-confident. ``python3 dv/model/test/rounding_budget.py --odd-port-db -30`` puts the loss in the 16-bit rows
  of M: the quiet port is up to eight times the others after whitening and gives every column a common strong
  direction, which each row of M must cancel to better than its 16 bits. Real-valued column scales in double
  precision still leave 0.42 to 0.58 dB at -30 dB, and a noise floor two powers of four below the median instead of
  three trades this loss for the floor's own (0.99 dB with the port 20 dB quieter), so no change was made.
* Layers spread over more than 40 dB lose more than 0.25 dB on the weights: 0.031, 0.29 and 2.4 dB at 0 to 40,
  0 to 50 and 0 to 60 dB at rho 0.7 (40 PRBs each, the same script), again in the rows of M.
* The lowest row exponent a kept detection row can take, ``em_i = -13``, is reached by no test. The testbenches of
  smo_ldl reach 0 to 39, and the checker asserts the range on every row.

Timing
------

Synthesis at 480 MHz on the ASAP7 slow corner gives two figures: the synthesis tool's layout estimate, and a
timing of the unplaced netlist under ideal clocks, in which high-fanout nets are not yet buffered. Synthesis no
longer retimes: the array multipliers are pipelined by hand (two byte partial products, then their sum), so that
the netlist can be proved equal to the RTL. Each unit had two attempts at its failing paths. These synthesis
figures are not sign-off figures. The units laid out so far are listed under "Layout" below.

.. list-table::
   :header-rows: 1
   :widths: 30 16 16 38

   * - Design
     - Layout estimate
     - Ideal clocks
     - Measured by
   * - smo_top, uplink build
     - -69 ps
     - -444 ps
     - ``make synth`` on a06d284
   * - smo_top, precoder build
     - -71 ps
     - -456 ps
     - ``make synth BUILD=precoder`` on a06d284
   * - smo_ssor
     - +44 ps
     - -150 ps
     - ``make synth UNIT=smo_ssor``
   * - smo_ldl, uplink / precoder
     - +8 / +5 ps
     - -224 / -198 ps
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
     - +19 / -15 ps
     - -217 / -38 ps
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
     - +21 / +13 ps
     - -49 / -89 ps
     - ``make synth UNIT=smo_jobq`` (``BUILD=precoder``) on 3cec637
   * - smo_rd_dma, uplink / precoder
     - -17 / -12 ps
     - -88 / -69 ps
     - ``make synth UNIT=smo_rd_dma`` (``BUILD=precoder``) on 5defa48
   * - smo_prec
     - +23 ps
     - +46 ps
     - ``make synth UNIT=smo_prec``
   * - smo_stat_mux
     - +115 ps
     - +95 ps
     - ``make synth UNIT=smo_stat_mux``

The smo_seq, smo_ldl and smo_ssor rows are from runs on the RTL with the column shifts, and the two smo_top rows
from this tree's whole top (a06d284, its paths below under "Transform precoding"). The unit rows of the precoder
build (but smo_jobq's, which gives its commit) and the uplink rows of smo_cmac, smo_wr_dma and smo_tile were run
alone for each unit during that work. The other uplink rows come from the earlier ``make synth-units`` run, on RTL
whose uplink netlist the precoder work leaves alone behind its ``PRECODER`` parameter.

* The uplink build's worst ideal-clock path was -501 ps, from the sequencer engine's back-buffer select through
  the whitening grant and the tile read address into the tile unit's channel read shift, with 540 ps on one
  unbuffered address net of fanout 24. The address is now chosen by the back's own read decision, which comes
  early in the cycle, instead of the grant. The same path then has +156 ps (uplink) and +121 ps
  (precoder). Neither sequencer change moves a cycle: the logs and SINR dumps of the smo_seq, smo_tile and
  small top-level tests are the same as before them, and ``top_full_slot_one_ue`` still takes 200,059 cycles
  (``make test T='seq_*,tile_*,top_smoke*,top_random_small_a,top_precoder_random*,top_full_slot_one_ue'``).
* The precoder build's twenty worst ideal-clock paths were -309 ps, all into the sequencer's norm sums after a
  row-count select with a fanout of 32. The first attempt registers a readout row as zero when it is not counted,
  so the sums add in every cycle with no select in front. That left a plain 37-bit add at -80 ps, and the
  build at +60 ps and -247 ps. The second attempt adds the low and high halves of each sum in separate cycles,
  with the carry registered between them. The norm sums then had +666 ps, but the build gave -6 ps by the
  layout estimate and -434 ps under ideal clocks, with its twenty worst paths in the sequencer's output stage
  (nets of fanout 75 to 90 from a stage register), which neither attempt touched and which the first run had
  not shown. The first attempt's RTL is kept, because it gave the better figures, and the norm sums' -80 ps
  stands.
* Before the column shifts the uplink build's worst ideal-clock paths were in smo_wr_dma's pack stage (-307 ps,
  from the LLR input slice into the pack registers through unbuffered nets of fanout 23, 31 and 193), and the
  precoder build's in smo_ldl's reciprocal seed (-247 ps) and smo_cmac's partial products (-177 ps).
* On cb48699 the uplink build's worst ideal-clock path ran from a register of the sequencer's output stage into
  its output FIFO (-198 ps, through two unbuffered nets of fanout 86). Close behind are smo_cmac's partial
  products (-193 ps), smo_ssor's format stage (-193 ps from the shift select into the write data, -177 ps from
  the program counter into the queue), a multiplier of smo_ldl's lanes (-192 ps) and smo_wr_dma's pack stage
  (-181 ps). In the precoder build nineteen of the twenty worst paths run from smo_ssor's shift select into its
  write data (-270 ps, against -150 ps for smo_ssor synthesized alone), behind a select register of fanout 38,
  and the next are smo_cmac's partial products (-240 ps). The whole top had no attempt at these paths.
* Paths from smo_ssor's registers, timed on their own in the same runs (``paths.txt`` of ``make synth`` and
  ``make synth BUILD=precoder`` on cb48699): into the array's operand registers +862 ps (uplink) and +991 ps
  (precoder), into the tile unit +935 ps and +1,084 ps, and into the sequencer +604 ps and +768 ps. Before the
  column shifts they were +775 / +691 ps, +1,039 / +754 ps and +498 / +444 ps.
  None needs a change on the sequencer side.
* The precoder build's units meet their own runs (``make synth UNIT=<unit> BUILD=precoder``) except smo_wr_dma
  (-86 ps on the writer's run address, which holds no grid logic, after two attempts), smo_tile (-95 ps, the IQ fill flag into the input ready, as in the uplink build) and smo_cmac and smo_ldl, whose
  worst paths are those of the uplink build.
* smo_cmac's worst ideal-clock paths are the column operand into the partial products and the sign carry into the
  complex add, which synthesis builds as a ripple chain. These stand as the figures to beat after layout.
* smo_ssor misses by 150 ps under ideal clocks (``make synth UNIT=smo_ssor``). After the rebuild around one PRB
  context the unit had two attempts at timing: a tree for the leading-bit search of the readout (-217 ps to -172 ps)
  and the conversion of beta as a step of the scalar program rather than in the output path (-172 ps to -135 ps, the
  leading-bit search into the readout buffer then being the worst path). Splitting the matrix store into one array per
  slot, which changes no logic, moved the worst path to the rounding of a buffer entry into the result row and gave
  -164 ps. The area work that came with the column shifts (the readout keeps bit lengths instead of magnitudes and
  shifts only the smaller term, and the 64-bit sum takes a carry select) gives -150 ps and +44 ps by the layout
  estimate (:doc:`units/ssor`).
* smo_ldl went from -141 ps to -246 ps under ideal clocks (``make synth UNIT=smo_ldl``) when it was split into files,
  because synthesis built the program's group chain differently. A table lookup of the upper-triangle index was tried
  and dropped (-383 ps). Computing the four lanes' positions in parallel was kept (-201 ps). With one exponent per row
  of M, the noise floor and a 17-bit rounding of the rows the two builds give -238 ps and -277 ps, both worst in a
  lane multiplier's partial products, which neither change touched and which moved by up to 100 ps between runs. The
  same changes with the 40-bit rounding gave -190 ps and -180 ps, with the rounding of the rows at -166 ps in the
  precoder build. The 17-bit rounding takes the output stage out of the twenty worst paths in both builds.
* smo_seq's worst ideal-clock path alone is the output stage into its FIFO in the uplink build. In the precoder
  build the worst path by the layout estimate is the norm add of smo_seq_prec, -15 ps
  (``make synth UNIT=smo_seq BUILD=precoder``), which the column shifts do
  not touch but which moved between +73 and -15 ps as the column sizes were placed in three ways. The placement
  that loads no control net was kept (:doc:`units/seq`). The unit's layout is the sign-off for it (below).
* smo_wr_dma meets the clock alone in the uplink build (+41 ps, ``make synth UNIT=smo_wr_dma``). In the precoder build
  the writer's run address misses by 86 ps under ideal clocks after two attempts, which moved the grid handshake off
  the byte counters.
* smo_jobq alone meets its port budgets in both builds (``make synth UNIT=smo_jobq``, ``BUILD=precoder``, on
  3cec637). Its worst paths under ideal clocks lie inside the validator, from ``beat_ue_present_q`` into
  ``fail_detail_q`` (-49 and -89 ps), and both layouts meet them (:doc:`units/jobq`, "Synthesis").
* With its register file banked, smo_ldl gives -237 ps under ideal clocks (+20 ps by the layout estimate) in the
  uplink build and -212 ps (-11 ps) in the precoder build (``make synth UNIT=smo_ldl``, ``BUILD=precoder``), from a
  lane's operand registers into its multipliers and in the reciprocal's seed and Newton step, logic the banking did
  not change. Both builds meet setup after layout.
* smo_rd_dma misses by 17 ps (12 ps in the precoder build) by the layout estimate on its window from
  ``jobq_rd_cmd`` to ``jobq_rd_cmd_ready``, and by 88 ps (69 ps) under ideal clocks from ``jobq_rd_ctl_req_valid``
  into the planner, an input that meets once its port latency is given back. Both builds meet setup and hold
  after layout.
* smo_sinr's worst path is inside the binary32 adder it shares with smo_ldl.
* Each unit's netlist is proved equal to its RTL on its own, after ``make synth UNIT=...`` of the same unit and build
  (``make eq UNIT=...``, with ``BUILD=precoder`` for the units of ``PRECODER_UNITS``). The table gives the results;
  smo_cmac was proved in both builds earlier, and smo_ssor after its rebuild (below the table). The times are wall
  times with four threads on a shared, loaded machine.

  .. list-table::
     :header-rows: 1
     :widths: 22 14 16 30 18

     * - Unit
       - Build
       - Cells
       - Result
       - Time
     * - smo_demap
       - uplink
       - 27,625
       - equal
       - 16 s
     * - smo_stat_mux
       - uplink
       - 133
       - equal
       - 2 s
     * - smo_sinr
       - uplink
       - 62,376
       - equal
       - 48 s
     * - smo_rd_dma, on 89c0e36 with ``JOBS=2``
       - uplink / precoder
       - 40,152 / 40,088
       - equal / equal
       - 44 s / 37 s
     * - smo_wr_dma
       - uplink / precoder
       - 50,570 / 50,767
       - equal / equal
       - 57 s / 58 s
     * - smo_jobq
       - uplink / precoder
       - 77,073 / 78,406
       - equal / equal
       - 47 s / 46 s, two threads, on 3cec637
     * - smo_tile
       - uplink / precoder
       - 30,973 / 30,503
       - equal / equal
       - 43 s / 43 s
     * - smo_prec
       - one build
       - 8,907
       - equal
       - 5 s
     * - smo_seq
       - uplink / precoder
       - 67,776 / 72,887
       - equal / equal
       - 109 s / 209 s
     * - smo_ldl
       - uplink / precoder
       - 242,681 / 244,674
       - equal / equal
       - 273 s / 308 s
     * - smo_cmac
       - uplink / precoder
       - earlier round
       - equal / equal
       - earlier round

* smo_ldl's check takes about 10 GiB (``make eq UNIT=smo_ldl``). A first uplink run, on a machine busy with other
  jobs, was stopped by hand after 9 minutes without a verdict to free memory for synthesis of the top. The run in the
  table is the next one.
* The proofs leave the start state free, so reset values rest on simulation. All of them but smo_demap's and
  smo_stat_mux's take an x of the RTL as any value, because the RTL holds x constants or reads that can pass the
  end of an array: smo_rd_dma's reorder buffer (320 entries), smo_tile's IQ bank select (three banks),
  smo_seq's Gram buffer (36 entries) and its output FIFO (20 entries), and smo_ldl's banks. What the netlist does
  on such a read is therefore not proved.
* The equivalence check of the whole top (``make eq``) has not given an answer. Its first run stopped because
  synthesis removed two macros of smo_jobq's UE record RAM that held a per-layer byte offset nothing read. That
  field is gone now and the RAM shrank from eight macros to two. A second run, on a netlist with the smaller RAM,
  was stopped after a few minutes because it took 19 GiB of the machine's 24 GiB. It was not run again. The
  units are proved one by one instead. The units' results do not prove the top, whose netlist is synthesized
  flat and can differ from the units' netlists across their borders.
* The proofs of smo_seq and smo_ldl in the table were run before the row exponents of M reached them. On the
  merged RTL, smo_seq (67,555 / 73,446 cells, 94 s / 57 s) and smo_ldl (238,945 / 241,507 cells, 258 s / 264 s)
  were proved equal again in the uplink and precoder builds. The one-context smo_ssor (210,561 cells) was proved
  equal to its RTL on its final version (``make eq UNIT=smo_ssor``). With the column shifts, smo_seq and smo_ldl
  were proved equal again in both builds and smo_ssor in its one build, on the RTL that was merged
  (``make eq UNIT=smo_seq``, ``make eq UNIT=smo_ldl``, each also with ``BUILD=precoder``, and
  ``make eq UNIT=smo_ssor``). smo_ssor's area steps were each proved equal to their own RTL. No proof compares
  the RTL before and after them, whose outputs rest on the unit's and the top's bit-exact tests.

Layout
------

``make pnr`` lays out the units one at a time (the top is far too large to lay out whole). The figures of record
are in :doc:`signoff`, "Sign-off of release 1.1". Every unit but smo_idft meets setup and hold at both corners in
both builds, routed with no DRC or antenna violation, under ``syn/smo.sdc`` as it stands. What is weak or missing:

* smo_idft has no layout. It misses 480 MHz in synthesis after two attempts ("Transform precoding" below), and it
  has no port latency figure.
* smo_cmac, smo_ssor, smo_ldl, smo_seq and most other rows are timed by ``make pnr-sta`` on layouts made under
  earlier constraints, not by a layout run under the final ones. smo_cmac and smo_ssor meet only since 0c92c42 moved
  time on six joins to them from smo_seq and smo_ldl. Their layouts were made under the earlier windows, in which
  they missed setup at WC by 25.0 ps (smo_cmac, from ``seq_cmac_op[608]``), 20.7 ps (its precoder build) and
  50.0 ps (smo_ssor, from ``seq_ssor_gram[83]``). Under the final windows they keep +27.1, +31.3 and +20.9 ps, and
  smo_seq's precoder build keeps only +7.8 ps of the +95.9 ps its own run gave.
* smo_seq's core is set by its pins, not its cells. Its 12,189 ports need 12,200 pin places, so the uplink build is
  laid out at 45.16% utilization (:doc:`signoff`, "Layout"), and its routed core is 20,648 um2, 21.0% of the
  array's routed core, where its cells are 18.6% of the array's. The precoder build's 10,296 um2 just fit the pins
  at 50% (20,741 um2), with 39 pin places to spare. Most of the ports carry smo_idft's operations and samples
  through smo_seq, and taking them to the array beside smo_seq would remove them. The first attempt at 50% for every
  unit stopped at pin placement, and the second, under the hold repair's default cap of a fifth of the cells,
  missed hold at BC by 30.7 ps (uplink) and 4.8 ps (precoder build).
* Every pin of smo_seq's edges takes a track of its pin layer. Global routing reported 12 gcell edges over their
  adjusted capacity, all with free tracks, and detailed routing ended with no violation.

* The layouts' hold repair aimed at the stricter output budget of -L, so their hold buffers are more than the
  current budgets ask for. The runs under that budget missed hold at BC by 1.5 to 31.3 ps on registered outputs and
  on smo_stat_mux's paths straight through, because the routed tree at BC comes out 5 to 23 ps faster than the
  estimate the last repair works on, and that repair keeps only 10 ps of margin. Under the current budgets the
  thinnest hold margins left are +1.2 ps (smo_rd_dma, from its write stage into a RAM data pin), +3.2 ps (smo_ldl
  of the precoder build between two of its own registers), +3.7 ps (smo_tile) and +4.5 ps (smo_ldl, and smo_wr_dma
  of the precoder build).
* A unit's clock tree moves by 10 to 30 ps at BC between runs (smo_tile gave 174.6, 161.7 and 188.8 ps on the same
  RTL), so the SDC's port latency of a unit is off by as much: smo_wr_dma keeps 136 ps where its tree gave 158.8 ps,
  smo_jobq 126 ps against 144.6 ps at the clock tree stage and 132.0 ps routed (149.1 and 138.8 ps in the
  precoder build, ``make pnr UNIT=smo_jobq`` on 3cec637), smo_ldl 190 ps against 166.8 ps, and smo_rd_dma 179 ps,
  taken at the clock tree stage, against 157.3 ps (uplink) and 152.7 ps (precoder build) in its routed runs on
  5defa48.
* The port latency is the fast corner's, applied at both corners as the constraint allows one figure. At the slow
  corner the registers' tree is 59 to 132 ps later, so an input is timed there as launched that much early. An
  input path whose setup slack at WC is smaller than that difference would miss against a neighbour whose tree is
  as slow. smo_ldl of the precoder build, for example, meets setup at WC by 29.2 ps from ``jobq_ldl_cfg_valid``,
  and its routed tree is 112.5 ps later at WC than at BC.
* ``make pnr-sta`` reads the one SPEF that the flow extracts for both corners, as the flow's own final report does,
  and its routing, DRC and antenna lines are those of the layout run.
* Under the new budgets, synthesis misses them in two units (:doc:`signoff`, "Budgets in synthesis"). smo_idft
  meets its port budgets and its paths through in synthesis since its tile write leaves registers, and misses
  inside ("Transform precoding" below). smo_wr_dma misses by 65 ps from ``idft_wr_grid_valid`` into
  ``p1_wait_q`` with 0.7 T (the precoder build meets it by 52 ps). It meets by the synthesis tool's layout
  estimate, and its RTL was left to the fixes under way in that unit.
* The budgets leave some things uncovered (:doc:`signoff`, "What the budgets do not cover"): the wires between
  units, up to 30 ps of a join at WC from the spread of the clock trees between the corners, the units without a
  latency figure (smo_stat_mux, smo_idft), and the bus outside smo_top.
* The synthesis report of the paths through a unit (``ports.txt``) gives the worst path per output and per input
  bus. That is enough to show that every path through a unit meets its window, since the worst one does, but a
  path hidden behind a worse one at the same output is not named in it.
* The synthesis figures are under ideal clocks, where a unit's own registers have no latency. Its inputs are
  then timed L too early and its outputs L too late against layout, and :doc:`signoff` gives both figures.
* Before the port delays counted the clock latency at the registers, smo_rd_dma missed hold at the fast corner by
  103 ps from its input ports after two attempts, smo_jobq by 23 ps on sums wired straight into its UE record RAM,
  and smo_tile, smo_seq and smo_prec by 1 to 9 ps between registers. smo_jobq of the precoder build then needed the
  10 ps hold margin: its first run missed by 6.6 ps on the UE RAM's write address after the last hold repair had
  met it by 0.1 ps on global-route estimates.
* The routed netlist of smo_ssor's latest layout (dd71337) is not proved equal to its RTL: ``make pnr UNIT=smo_ssor``
  and ``make pnr-eq UNIT=smo_ssor EQ_MODE=reset EQ_RESET_CYCLES=3`` both gave no answer (exit 2), with no difference
  found. Its two earlier layouts, on the same RTL, were proved.
* The banked smo_ldl is not proved equal to its RTL, neither its synthesized netlist nor any routed netlist. Every
  check gave no answer (exit 2), because no relation between the registers was found, and none found a
  difference: the checks of ``make pnr UNIT=smo_ldl`` under the join windows after 1,480 s at 6.1 GB (7084384) and
  2,023 s at 2.6 GB (ca7e05d), the check of ``make pnr UNIT=smo_ldl BUILD=precoder`` under the current budgets
  after 1,828 s at 5.7 GB (31f87f1, with ``EQ_BUDGET=2400``), which found runs in which paired registers differed
  but none in which a port did,
  ``make eq UNIT=smo_ldl`` in 17:31, the check of ``make pnr UNIT=smo_ldl`` on the final RTL in 531 s and
  ``make pnr-eq UNIT=smo_ldl BUILD=precoder`` in 33:34, and, with ``rst_n`` held for three cycles so that the local reset stage has
  released, ``make pnr-eq UNIT=smo_ldl EQ_MODE=reset EQ_RESET_CYCLES=3 EQ_BUDGET=1500`` in 24:43 at 7.9 GB
  (``BUILD=precoder`` the same, in 24:50 at 6.7 GB). The checker names registers of the banked views that synthesis merged or found constant, which the
  default mode cannot pair from a free start state. The unit's logic rests on the ldl unit tests and every
  top-level test, which compare it with the models bit for bit, and the layouts' logic on the synthesized netlist
  of the same RTL. A check with a larger budget or one by one over the banks was not run.
* ``syn/smo.sdc`` keeps 190 ps as smo_ldl's port latency, taken from the unit before the banking. Its tree under
  the join windows gives 180.0 ps at the fast corner, and the precoder build's under the current budgets 175.9 ps
  at the clock tree and 170.9 ps routed, so its inputs are timed 10 to 19 ps generously for hold and its outputs
  as strictly. The figure serves both builds, so it was left as it is. smo_cmac's 228 ps is within 3.8 ps of its
  precoder build's clock tree under the current budgets (231.8 ps), whose routed tree gives 206.8 ps.
* Mutant rows for the RTL changed in release 1.0.1 (smo_ldl's banked register file, the cap in smo_ldl and
  smo_ssor) were not drawn. The existing rows on moved lines were kept valid, and the table's run passes.
* The port latency figures come from the clock-tree stage, and routed trees are faster at the fast corner. Under
  the old budgets that was generous to hold at the inputs. Under the new ones it also costs the outputs their hold
  (above). Routed figures (``6_clock_latency.rpt``) were not used.
* smo_stat_mux has no port latency figure. Its two registers have a tree of 9.2 ps at BC.
* The fast-corner Liberty files of the XOR2x2 and XNOR2x2 cells hold a non-unate timing group that the slow-corner
  files lack. The timer drops it with a warning and times those cells at the fast corner by their positive and
  negative unate groups alone.

Performance and sizes
---------------------

* SSOR mode is slower than exact mode. For a 273-PRB job, one 8-layer UE, 256-QAM, the cycles from doorbell to
  interrupt are below (``make test T='top_ssor_speed_*'``). The budget is exact mode's figure at two data symbols.
  The pass list of :doc:`ssor` holds the array's accumulators for at least 632 cycles a PRB, so this design cannot
  meet the budget. With one PRB context, as the specification requires, smo_ssor itself takes about 1,246 cycles
  a PRB (below), so SSOR jobs are now bound by smo_ssor at both symbol counts.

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
  against 171,904 for the exact job alone in the same run (``make test T=top_ssor_pair_4sym``). The two jobs run
  one after the other: PRBs pass the sequencer in ring order, and no exact Gram is sent while smo_ssor holds a PRB.
  Every exact PRB still gets through once the SSOR PRBs ahead of it are done, but it waits up to the SSOR job's
  length, 2.2 times its own job's.
* smo_ssor alone takes 1,246 cycles per 8-layer PRB at full rate (``make test T=ssor_perf_alder``), against 954
  with the two PRB contexts of the earlier design. Its state is 39,982 bits of flops by the RTL count (4.88 KiB,
  within the specification's 6 KiB), and ``make synth UNIT=smo_ssor`` counts 37,343 registers.
* smo_ssor's synthesized area is 27,931 um2 (``make synth UNIT=smo_ssor``), above the specification's limit of
  half of smo_cmac's 49,877 um2 (24,938 um2) by 2,993 um2. The first synthesis of the one-context design gave
  31,619 um2, and a second attempt, which limits each read port of the matrix store to the slots the program
  reads through it, gave 29,249 um2 (28,897 um2 in a later run of the same RTL). With the column shifts the unit
  gave up 966 um2 more without changing an output bit or a cycle: A'_ii is no longer registered, the readout
  keeps bit lengths instead of 64-bit magnitudes and shifts only the term at the smaller exponent, chain 0's
  matrices sit in slots that the read ports reach with fewer inputs, and the upper 24 bits of the 64-bit sum take
  a carry select (:doc:`units/ssor`). By reading, the largest part left is the write enable of each of the
  18,432 flops of the matrix store, which synthesis builds as a multiplexer because the flow excludes clock
  gating cells. We estimate it at about 2,000 um2, which was not measured.
* smo_ldl keeps about 2,200 flops (the job's noise variances, ``f_p``, ``k_p`` and the prefix count of the noise
  floor) that serve only the whitening of a job, some 70 cycles a job, and no PRB (``make synth UNIT=smo_ldl``,
  26,536 registers). They are listed in :doc:`units/ldl` and not cut.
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
* The full-slot read stream reaches 0.467 to 0.473 beats per cycle over seeds, against the plan's 0.47
  (``make test T=rd_dma_perf_full_slot``).
* The LLR staging is 2 KiB, not the plan's 1 KiB, and the tile buffers come out at 5.39 KiB by macro granularity. The
  uplink build holds 29.445 KiB of SRAM against the specification's 32 KiB limit, and the precoder build 33.445 KiB
  with smo_prec's 4 KiB of grid staging, for which the specification sets no limit (``make synth`` and ``make synth
  BUILD=precoder`` on dad201c).

Verification
------------

* Many joins between units never stall in any top-level test, so their hold assertions are never put to work:
  the demapper's input, smo_idft's samples and done items, smo_seq's go, Gram, write-command and norm items,
  smo_ldl's and smo_ssor's results and statistics, smo_stat_mux's output, the EVM items and smo_jobq's
  configuration and completion streams (counted over 33 tests weighted to stalls, errors and resets; heavy
  backpressure adds only the demapper's input). smo_idft's grid writes stalled in 3 of those 33 tests. A
  backpressure knob inside the block, for example a random ready on each join in simulation, was not built.
* The memory model returns write responses in AW order, because every write of the block uses ID 0, and holds
  each until the one ahead of it has gone. A write's latency is then the largest of its own draw and those of the
  writes ahead of it, not independent per burst as in the test memory of :doc:`interface`, so its mean lies above
  480 cycles (by how much was not measured).
* R beats of ready bursts of different IDs interleave at 25% a beat in every top-level test but
  ``top_tp_full_carrier_listed_whole_bursts*``, which the test memory of :doc:`interface` allows. On seed 1011 the
  full-carrier TP job takes 250,262 cycles with interleaving and 249,363 with every burst whole and every port at
  25 dB SNR (``make test T='top_tp_full_carrier*'`` on a06d284).
* The full-carrier TP tests count their cycles from the response to the AXI-lite write of DESC_TAIL, a few cycles
  after the block takes the doorbell, to the rise of ``irq``.
* ``make coverage`` runs top-level tests of both builds under Verilator and gives 97.7% of the lines and 96.4% of
  the branches of ``rtl/``, and 225 of the test plan's 225 cover bins, so no bin is listed as a hole. It took 615
  s of wall time in ``.ci/run`` on 89c2174, beside the other steps.
* The ``page_end`` cover bins count every burst that ends on a 4 KiB boundary, so they do not tell a burst the
  block cut at the page from one whose run simply ends there. ``write_grid_16_beats`` likewise counts every
  16-beat grid burst.
* A unit's busy state at a reset is judged from signals its checker reads (queues, counts, valids), picked by name
  and from the unit documents without reading the RTL, so a unit counted busy may have been waiting on another.
* A random-start run (``random_init=``) never begins with the output flop of ``smo_top``'s reset synchronizer at
  0. From that start the fall of ``rst_n`` gives the units no edge, and the simulator leaves their flops at random
  values up to the first rising edge of ``clk``, where ``irq`` and AXI valids were high in reset on seeds 20301,
  20302 and 30201. In hardware the synchronizer's level holds the units in reset. ``tb_top`` therefore sets the
  flop to 1 at time 0 when it starts at 0, and prints so, before ``rst_n`` falls at time 1
  (``make test T=top_random_init_reset_at_time_zero``). Gate-level runs leave this out.
* The covergroups compile and run under the simulator of ``make test``, but only Verilator's counts are read.
  Verilator stops finding the built-in ``semaphore`` once a class with a covergroup has been read, so
  ``smo_tb_cover.svh`` is included after the register driver.
* smo_wr_dma counts an end-of-job item, report-done item or byte count of a slot's next job from the cycle in which
  the previous job is decided done, and the write DMA's proof assumes nothing of the next job comes earlier. The job
  queue hands a slot over only after the done pulse (read from the RTL, not proved). ``wr_dma_finish_cycle``
  drives the report-done item in that cycle. The end-of-job item and the byte count cannot reach it from the
  unit's inputs and are covered by the proof only (``make formal``).
* The reorder buffer and the write DMA are proved at reduced sizes only (8 slots and 4 read IDs, 4 writes
  outstanding, 8-bit beats). The reorder buffer's proof takes 210 to 270 s of processor time in ``make formal``
  and could time out on a heavily loaded machine.
* smo_stat_mux's group lock is never exercised, because the two weight units never offer statistics at once.
* The sequencer's unit tests answer the norm items with factors from a double-precision rule or at random, not
  through smo_ldl's RSQRT, so the bit-exact factors are checked at the top level and in smo_prec's own tests only.
* ``seq_verilator`` compiles the sequencer testbench's Verilator model without C++ optimization, because the
  compiler had not finished its largest file after 45 minutes at the default level.
* The write DMA takes the first beat of a grid burst as the burst's start without reading ``first`` and relies on
  its checker's ``a_grid_first`` (:doc:`units/wr_dma` gives the reason). The assertion was seen to fire on a
  deliberate test bug (mutant row m39), but a framing fault of smo_prec would be caught only where the checker
  runs, in simulation.
* The scoreboard's own check of the grid bursts is exercised by ``top_precoder_scoreboard_selftest``.
* ``noise_floor.seed_value`` takes only the first eight characters of a seed name, so every point of
  ``gen_noise_floor_dead_port`` (names beginning ``noise-fl``) draws the same channels. The figures are still
  worst cases over 300 PRBs, but the points are not independent draws. It was left as it is because a fix changes
  the figures that chose the noise floor.
* Mutant m38 (smo_prec's reset value of the scale factors) is killed by ``prec_random_aspen`` but passes every
  top-level test tried, which is expected if the factors are always written before they are used.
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
* Two mutants are waived, m78 and m86, which is the most ``make mutants`` allows (``dv/mutants/waived.tsv``). Both
  change a reset value and are equivalent by reading, but neither has a proof. m78 sets ``walk_size_q`` of the job
  queue's validator walk to ones. That field reaches only the UE record's write data, and every record write
  follows the load that sets it, but with the record RAM boxed eqy compares its write data in every cycle, and the
  RAM's macro model does not elaborate in eqy's frontend. m86 sets ``own_op_line_q`` of smo_seq to ones, which only
  delays the array grant to phase 2 in the first cycles after reset, when smo_idft cannot yet be busy. eqy on
  smo_seq, where that busy flag is a free input, finds a difference.
* The fourteen survivors m14, m20, m42, m51, m53, m56, m68, m71, m76, m79, m80, m84, m92 and m105 are proved
  equivalent with eqy, each with a control that the same job refutes (``dv/mutants/proved_equivalent.tsv``, :doc:`formal`). When its tests
  are run (``python3 dv/mutants/run_mutants.py --simulate-proved m20``; ``make mutants`` skips the tests of the
  proved rows), m20 is killed all the same, by ``seq_verilator``, as it was in ``.ci/run`` on dbcb94c. The proof shows the change equal under the
  language's rule that a write to an index out of range does nothing, and the sequencer's Verilator build evidently
  does not ignore that write. The cause was not analysed further, and the proof row stays. The lines of m09 and m22
  were rewritten, and both rows moved to the new lines. The line of m31 (smo_ssor) is gone with the one-context
  rebuild, so that row left the table, and m50 was drawn in its place to keep smo_ssor's share.
* The equivalence proofs read only part of each unit. Submodules that a row does not touch are black boxes with
  free outputs, so a PASS holds whatever they contain, and m56 is proved on smo_ldl_out alone. Both copies start
  from zeroed registers, so a difference that could show only from another start state before the first reset is
  not covered. The controls only show that each job can fail. m16, m54 and m55 reach a compared net within four
  cycles of the start (PDR frames 3, 2 and 0), so they do not show that a difference hidden for many cycles would
  be found. The control runs in the detection build only, so the precoder build's job is not itself shown to be
  able to fail.
* ``make formal`` runs the equivalence proofs beside the SymbiYosys jobs. In the clean-clone ``make ci`` on
  627d3b7 it took about ten minutes, with the m42 proof at 524 s and the reorder buffer's proof at 9.4 minutes
  (:doc:`formal`). In an earlier run at a load average of about 25, before eqy's buffers were left out, one m14 job
  took 547 seconds and an m42 job had not finished after 12 minutes, so on a loaded machine the m42 proof can come
  near its 30-minute limit. The proof of m92 on the write DMA packer took 639 seconds through
  ``dv/mutants/run_equivalence_proofs.py`` at a load average of 10 to 20, most of it in 1,058 small partitions that
  each start the prover, and it has not been timed inside a whole ``make formal``. Under a heavy load it too can
  come near the limit.
* The lines that the repairs to release 1.1 changed in smo_rd_dma carry no mutant rows, because the unit was
  being changed again when the repairs' rows (m89 to m101) were drawn: the scratch hold and close states of
  smo_rd_dma_plan (:doc:`mutants`). Its repair tests are not yet measured by any deliberate test bug there.
  smo_idft's repaired lines were drawn later (m107 to m109).
* The proofs of m104 and m108 run on scopes cut out of smo_idft, with the rest of the unit compared as a netlist
  (:doc:`formal`). Their controls, m103 and m107, lie outside the scopes and fail at that compare, so no control
  in ``make formal`` shows that eqy on a scope of smo_idft can fail. Only a deliberate test bug inside m104's
  scope, run by hand, showed it. For m108 the two copies elaborate to the same netlist, so its proof rests on the
  compare and on the frontend, and its eqy step compares two identical scopes. The compare is exact, so a row that
  adds or removes a cell fails it even when the change is equivalent, and it relies on read_slang naming the same
  design alike in two runs. The m104 scope is chosen by wire names and the m108 scope by the text of two lines of
  ``rtl/smo_idft.sv``. A job whose scope is no longer found fails.
* The eight rows drawn on smo_idft's later rework sample thinly: 255 candidate lines changed in smo_idft since
  31f87f1 and 19 in smo_idft_rd carry five rows between them, at the units' own shares.
* The same clean-clone ``make ci`` (``.ci/run`` with an empty HOME on 8 cores, beside other jobs on the machine)
  passed in 4,439 s, over the requirement's hour: lint 1.5 minutes, test 22.5, elab 1, mutants 25 (12 of them the
  baseline's test runs), coverage 15 and formal 10. Since then the mutant baseline takes its test results from
  ``make test`` on the same commit, and ``make coverage`` builds its two testbenches and runs its tests side by
  side. After those changes the same rehearsal on 6463c11 passed in 2,807 s (test 21 minutes, mutants 8.5,
  coverage 9, formal 7.5, the rest 3), again beside other jobs, and on bc02fbd in 2,895 s (coverage 12 minutes
  and formal 7 of it). The margin to the hour rests on the machine's load,
  as every wall-clock figure here does.
* Every wall-clock limit makes a verdict depend on the machine's load: the time-out of each test in its
  ``tests.list`` (300 s unless set), the ``timeout`` of each SymbiYosys job and the 30 minutes that ``make formal``
  gives each equivalence proof. A limit that is reached fails the check and never passes it, and in ``make mutants`` it
  gives ``timeout``, which is no kill. The closest test is ``ldl_precoder_verilator`` (limit 900 s). It took 290 s
  in the last clean-clone ``make ci`` on 8 cores, and 532 s in the baseline of ``python3 dv/mutants/run_mutants.py
  -j 2`` over the ldl rows at a load average of 35 to 65 on the shared machine, where ``ldl_verilator`` took
  415 s. The limits were left as they are. Apart from them, reading the scripts of every ``tests.list`` line found
  no check that depends on the host's timing, since the testbenches count cycles and their watchdogs are cycle
  counts.
* The test runner and the mutant runner tell a program that could not start only by the shell's exit code 126 or
  127 and by the words of the shell, the loader or Python. A program that is overwritten while it runs rather than
  while it starts can crash with a signal instead, and the mutant runner counts that as a kill. What keeps it from
  happening is the rule that a test writes only to paths of its own (``dv/tests/README.rst``), which was checked by
  reading every ``tests.list`` line and the scripts it calls, and not by a tool.

* smo_seq_chk cannot see that the front dropped a Gram pass. It fails any other use of the accumulators at once
  during a Gram pass's 32 operations and its eight readout shifts, and a use in the wait between them only at the
  readout that follows (``a_gram_readout_intact``), so a run that ends in that wait reports nothing.
* Under Verilator the first failed check stops the run at its ``$error`` with no verdict line unless
  ``+verilator+error+limit+N`` is given. The test runner fails such a run. ``make gate`` and ``make gate-unit``
  have not been run since the gate stand-ins gained the shared failure count.
* ``ssor_corrections.seed_value`` reads only the first eight characters of a seed name, as ``noise_floor`` does,
  so ``ssor_corrections.py --points`` with several points draws the same channels at every point.
  ``gen_ssor_squarings_corr07_30db`` runs one point and is not affected.
* ``make ci`` runs its six steps side by side under one ``make -j``. Under load the 30-minute limit of each
  equivalence proof of ``make formal`` and the time-out of each SymbiYosys task also count the time spent
  waiting for a slot. One ``make ci JOBS=8`` on a machine at a load average of 30 to 60 failed formal on such
  time-outs (``rd_dma_rob_prove`` and the six equivalence proofs). The limits were left as they are.
* ``seq_verilator`` builds its two models at once, so its peak memory is about 1.9 GB for each compiler. In one
  ``make test JOBS=3`` beside other jobs its compiler was killed for lack of memory. ``ldl_precoder_verilator``
  took 724 s of its 900 s limit in the same run.
* On a fresh clone the test runner has no earlier results to order the tests by, so it orders them by their
  time-outs, and the four full-slot tests tie with ``seq_verilator`` at 3,600 s.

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
* The scoreboard does not compare the report values of a job cut short by a read or fetch error, since their
  means cover fewer PRBs, so a stale report accumulator would show only in the jobs after it.

Sign-off steps not yet run
--------------------------

* ``make pnr`` was run one unit at a time (``make pnr UNIT=<unit>``), never in one call over a whole build.
  Under the current port budgets smo_demap, smo_wr_dma, smo_ldl and smo_prec (precoder build) meet setup and
  hold at both corners, and with the hold budget of 188a63e so do smo_sinr, smo_stat_mux, smo_tile and smo_jobq,
  while smo_cmac and smo_ssor miss (above). smo_rd_dma meets in both builds. smo_seq and smo_idft were not laid
  out, and of the precoder build smo_prec, smo_rd_dma, smo_tile, smo_wr_dma and smo_jobq were laid out under these
  budgets.
* No layout covers the wiring between the units or smo_top's own logic (its reset synchronizer), so the paths
  between units, among them the sequencer-to-tile path that set the uplink build's worst ideal-clock figure before, are timed by
  synthesis only.
* The layout is checked by the router's own DRC and antenna checks. KLayout's DRC of the merged GDS and an LVS
  were not run.
* The area table of :doc:`signoff` gives each unit's share of the sum of the units, not of the top, because the
  top's netlist is flat. ``make synth`` of the whole top takes about 11 GB (dad201c), and its runs were killed for
  memory twice on a machine shared with layouts.
* ``make gate`` runs short top-level tests on the synthesized netlist of ``make synth`` from unknown values,
  without timing. Its last runs were on commit b0b111a, with the netlists that ``make synth`` and ``make synth
  BUILD=precoder`` wrote from the RTL of cb48699. Every test passed, ran for the same number of cycles as its RTL
  run on the same seeds (``make test`` of the test named in the table) and completed each job in the same cycle,
  and no valid, ready or interrupt output was unknown from the first reset on. Longer tests, the SINR statistics
  inside the block (checked only through the report records in memory) and the cell timing are not checked at
  gate level.

  .. list-table::
     :header-rows: 1
     :widths: 22 10 12 16 40

     * - Test (RTL test)
       - Build
       - Gate run
       - Cycles, gate / RTL
       - Job entries seen at cycle
     * - ``smoke`` (``top_smoke``)
       - uplink
       - 168 s
       - 4,478 / 4,478
       - 3,948
     * - ``ssor_smoke`` (``top_ssor_smoke``)
       - uplink
       - 222 s
       - 11,917 / 11,917
       - 8,416 and 11,070
     * - ``smoke`` (``top_smoke_precoder``)
       - precoder
       - 48 s
       - 4,931 / 4,931
       - 4,232
     * - ``ssor_smoke`` (``top_ssor_smoke_precoder``)
       - precoder
       - 94 s
       - 11,207 / 11,207
       - 7,955 and 10,428
     * - ``precoder_smoke`` (``top_precoder_smoke``)
       - precoder
       - 68 s
       - 4,970 / 4,970
       - 4,207

  The uplink rows are from ``make gate`` and the precoder rows from ``make gate BUILD=precoder``. The first
  ``make gate`` on this RTL stopped at compilation, because the testbench top had gained the register-access
  cover sampler and the gate file lists did not name its file. The lists were fixed in b0b111a and the runs
  above were made after that.
* The routed netlist of the top does not exist, because the layout goes unit by unit, so no gate-level run covers
  the routed top. Two units have run their own tests on their routed netlists (below).
* The formal proofs of ``make formal`` cover the parts listed in :doc:`formal`; the rest of the block, SSOR mode
  included, is checked by simulation only.

Gate-level runs of routed unit netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-unit`` runs a unit's own tests on the routed netlist of ``make pnr`` from unknown values, without
timing, with the register-file macros on their RTL models (``dv/gate/README.rst``). It was run on smo_prec and on
both builds of smo_tile, whose netlists ``make pnr`` had just proved equal to the RTL. Every test passed, ended on
the same cycle with the same closing figures as its RTL run, and kept every valid, ready, credit and end-of-job
output known from the first reset on, the resets in mid-traffic included. ``prec_random_init_lark`` was not run,
because its random start state has no meaning in a run from x. The other units' routed netlists, the cell timing
and the checks of the bound RTL checkers are not covered at gate level.

=========  ========  ======  =====  =============  ===========  ===============================================
Unit       Build     Cells   Tests  Cycles         Time a test  Make target
=========  ========  ======  =====  =============  ===========  ===============================================
smo_prec   precoder  12,601  11     3,252-65,287   3-6 s        ``make gate-unit UNIT=smo_prec BUILD=precoder``
smo_tile   uplink    49,866  6      7,792-43,735   2-5 s        ``make gate-unit UNIT=smo_tile``
smo_tile   precoder  46,330  4      7,718-30,394   2-3 s        ``make gate-unit UNIT=smo_tile BUILD=precoder``
=========  ========  ======  =====  =============  ===========  ===============================================

Transform precoding
-------------------

Transform precoding (DFT-s-OFDM) is built in release 1.1, in both builds, and every top-level TP test passes but
the full-carrier cycle target. These are its misses and weaknesses.

* The full-carrier TP job misses the specification's 240,000 cycles by 10,262 (250,262 cycles, ``make test
  T=top_tp_full_carrier`` on a06d284, 249,876 in the precoder build). It meets the 252,415 cycles the miss was
  listed at, on the seeds of ``make test`` and on the seven other draws of each build in ``make soak
  T='soak_*_juniper_*'`` (at most 251,233 cycles). Phase 1 takes about 176,800 cycles (the cycle model gives
  170,100), and phase 2 about 69,400, against the model's 55,680. smo_idft runs 5,783 cycles a symbol at N = 270 and
  720 cycles of latency (``make test T=idft_full_carrier_far_oak``) against the model's 4,640. By the unit's own
  count the array needs 4,752 operations a symbol at N = 270 and sits idle about 128 cycles while each pass-1 panel
  turns. The 3- and 4-point steps are held to the tile port's one read and one write a cycle (:doc:`units/idft`).
* smo_idft is larger than the array. Each of its vector, sample and turn banks is an array of its own of at most
  4,096 bits, the flow's limit for one inferred memory, so it synthesizes: 75,032 um2, 150% of the array's 49,877
  um2, with 64,500 registers, no multiplier and no SRAM (``make synth UNIT=smo_idft`` on a06d284). That is a design
  fault against the area this block is built for. About 52 Kibit of it is bank storage, past the plan's 35 Kibit,
  where the plan put the panels in the idle tile buffers. The unit's area moves by a few hundred um2 between
  synthesis runs of RTL that differs by a few lines, so small changes of area are not a figure of the design.
* smo_idft misses 480 MHz by synthesis and has no layout, after two attempts at its timing. Every input, output and
  path through the unit meets ``syn/smo.sdc`` under ideal clocks in synthesis, in the run's report and with the
  written netlist timed again (``make synth UNIT=smo_idft`` on a06d284). These paths are left:

  * -38 ps by the layout estimate from ``op_q`` to the output ``idft_seq_op``. The estimate puts the unit's own
    clock tree in front of its registers, and ``syn/smo.sdc`` gives smo_idft no port latency to make up for
    it, so every registered output is timed that much too strictly. ``make pnr-latency UNIT=smo_idft`` has
    not been run.
  * -3 ps by the layout estimate from ``phase_step_q`` into the lanes of the phase keeper, through the three
    modular adds of a load. The keeper could form the eight multiples side by side from their wrap counts,
    which was not tried.
  * -431 ps under ideal clocks inside the twiddle generator's rotation stages (``u_tw.rot_s``), and -428 ps into
    the phase keeper's lanes. The layout estimate shows nothing worse than -38 ps there.

  The unit was not laid out, because it does not meet in synthesis, so it has no port latency in
  ``syn/smo.sdc`` either.
* smo_idft's synthesized netlist is not proved equal to its RTL. ``make eq UNIT=smo_idft`` gave no answer
  (exit 2) at its wall budget of 3,600 s on the unit's earlier RTL (a04b41b), with 36,371 compare points
  undecided and no difference found (``tools/README.rst``). On a06d284 the same check was stopped after 40 of its
  60 minutes, still searching, to free the machine, so this RTL has no equivalence figure.
* Synthesis warns that smo_idft's sample-bank read by ``emit_bank_q`` (4 bits, 12 banks) and its reads of
  ``panel_sigma_q`` and ``sym_min_q`` (14 entries) can go past the end of their arrays. The values out of range are
  believed unreachable by reasoning only.
* The whole top synthesizes in both builds (``make synth``, ``make synth BUILD=precoder`` on a06d284, 5:34 and
  6:28 at about 10 to 11 GB), and misses 480 MHz by 69 ps (uplink) and 71 ps (precoder build) by the layout
  estimate and by 444 ps and 456 ps under ideal clocks. The first figure is the path from ``s_axil_rready`` to
  ``s_axil_arready`` through smo_jobq, which has 0.1 T between the budgets given to the bus outside smo_top. The
  second runs in the uplink build from smo_seq's output stage into its output FIFO (a unit whose RTL has not
  changed since dad201c, where the top gave -381 ps), and in the precoder build from smo_idft's size register into
  its sample slice. The top's netlist is flat, so its worst paths move between runs of nearly the same RTL. On
  0b491f0, before the latest change to smo_idft, the uplink top gave -59 and -395 ps and 249,346 um2, so the
  whole top moved by 10 and 49 ps and 866 um2 the wrong way while smo_idft alone became smaller and faster, and
  the worst paths lie in units that change did not touch. The top is not laid out whole, so these are synthesis
  figures and not sign-off. The uplink build holds 29.445 KiB of SRAM
  against the specification's 32 KiB, and both builds hold exactly 256 real 16x16 multipliers in the array.
* Release 1.1's smo_ldl is not proved equal to its RTL either. ``make eq UNIT=smo_ldl`` (1,876 s), ``make eq
  UNIT=smo_ldl BUILD=precoder`` (2,022 s) and the checks of both ``make pnr`` runs gave no answer (exit 2), and none
  found a difference. Its layouts met (+101.6 ps and +157.6 ps at WC, :doc:`signoff`). smo_ldl keeps 190 ps of port
  latency in ``syn/smo.sdc`` while its trees now give 178.7 ps (uplink) and 168.3 ps (precoder build) at BC.
* The units that gained transform precoding grew (``make synth UNIT=<unit>``): smo_sinr by 57.2% to 14,345 um2,
  smo_wr_dma by 56.4% to 13,190 um2, smo_jobq by 21.9% to 12,462 um2, smo_demap by 21.4% to 4,873 um2 and smo_tile
  by 12.9% to 7,715 um2. None passes the array's 49,877 um2 or its 99,554 um2 routed core, but the plan's storage
  table has no row for transform precoding's state, so the growth is not judged against a budget.
* For M2 above 1 smo_idft hands over LLR runs of at most eight samples, 5,184 runs for the full carrier against the
  model's 2,592, so the write DMA writes about twice the bursts the cycle model assumed. Sixteen-sample runs would
  need about 45 Kibit more sample banks.
* smo_idft_tw meets 480 MHz by the synthesis layout estimate (+40 ps) and misses it by 297 ps under ideal clocks
  (``make synth UNIT=smo_idft_tw``), on the ripple-carry angle and X/Y adds behind the sign bit's fan-out. Two
  attempts were made (both ways of a stage's second step, 5,005.7 um2, and one step a stage at latency 17, which was
  dropped). smo_idft_phase meets by the estimate (+7 ps) and misses by 138 ps under ideal clocks
  (``make synth UNIT=smo_idft_phase``).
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
* A fault in an early version of the panel turn, which left a failed job's beat count to the next job's first
  panel, showed in one size pair of one seed (``idft_read_error_slow_acks_holly``), so faults of this kind depend
  on the stimulus to be seen. No other seeds of that test were run.
* The unit testbench of smo_idft ends with a count of the samples that matched, which reads as a pass even when
  every sample of a symbol was wrong (the errors are counted and fail the test all the same). It starts a job only
  once every read and write of the one before is done, so the tail of a job never overlaps the start of the next,
  and it has no reset in the middle of a job, which only the top-level tests drive.
* ``make test`` holds the full-carrier TP job to its listed figure on one memory draw a build. The draws of the
  juniper soak rows spread over about 1,900 cycles, and their worst is 1,182 cycles under the listed figure
  (``make soak T='soak_*_juniper_*'`` on a06d284).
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
  over 16 beats would be miscounted (its checker fires on one), and it serves LLR runs after intermediate bursts
  (480 time-sample items took 528 cycles with both offered, ``make test T=wr_dma_tp_rate``).
* ``.ci/run`` takes 1,403 s on a clean clone with an empty HOME and 8 free cores (89c2174, :doc:`signoff`), under
  the specification's 40 minutes. The test step alone takes 1,267 s and the mutants wait for its results, so a
  slower machine or more top-level tests would eat that margin first. On that commit it failed, in ``make
  mutants`` alone, on the two survivors m104 and m108, which now have proofs (:doc:`formal`). ``.ci/run`` has not
  been run since they were added, so the time that the two proofs add to ``make formal`` has not been measured
  there.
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
