Design review
=============

The plan was reviewed before design work by readers who had only the requirements and the plan, and a second
set of cases came later from a reading of the plan and the requirements. Each row below is a case that broke the
plan, what it costs, how the design answers it, the test or run that covers the answer, and its result.
Severity is serious where the case corrupts data, hangs or misses a target by a wide margin, and minor otherwise.
A test named here is in a ``tests.list`` and runs with ``make test T=<name>``. Its result is that of the last
full ``make test`` on this RTL (488 passed, and the 33 tests marked known to fail still failed), and a figure
beside it is the one that test printed. A run named by its make target gives the figure of that run, as listed in
:doc:`known_issues` and :doc:`signoff`. A test or target that does not pass is in :doc:`known_issues` with its
reason.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Fix
     - Test or run
     - Result
   * - 32 ports at 30 dB: computing the gain as ``(A^-1 G)_ii`` and ``1 - U_ii`` by subtraction leaves an error as
       large as the value, so SINR and lambda are off by several dB or a layer's LLRs invert
     - serious
     - ``A = G + I`` gives ``1 - U_ii = (A^-1)_ii`` exactly. It is formed as a sum of positive terms, clamped to
       ``[1/A_ii, 1]``, and every pivot is floored at 1
     - ``top_case_accuracy_*`` (both channel models, 0 to 30 dB), ``top_identical_columns``, ``ldl_seed1`` to
       ``ldl_seed3``
     - Pass
   * - A job with five or more groups, or two jobs rung together: a group table beat reaches the head of the
       in-order read buffer while the command generator is busy, data fills the buffer behind it, deadlock
     - serious
     - A validation pass consumes every table beat on arrival. The command generator re-reads the group table
       one beat at a time, only when it has room. Every control read is issued only when its consumer can take it
     - ``top_multi_group`` (two jobs on one doorbell, then a 64-group job), ``top_ring_wrap``, ``jobq_prb_*``
     - Pass
   * - The full slot as eight single-layer UEs: 96 write bursts per PRB with 32 outstanding takes about 393,000
       cycles
     - serious
     - 128 outstanding writes, counted per job slot with a FIFO of slot tags. The test memory's write-response
       latency is stated in the specification
     - ``top_full_slot_eight_ues``, ``wr_dma_rate``
     - Pass: 210,340 cycles against 220,000, and 648 of 650 cycles a PRB in ``wr_dma_rate``
   * - Job 2's first PRB is demapped while job 1's report divisions still run, so job 2's samples land in job 1's
       sums
     - serious
     - Report accumulators per job slot, cleared when the slot's report is done and when the slot is configured
     - ``sinr_directed_oak`` (back-to-back jobs on both slots with the same records), ``top_random_small_a``,
       ``top_multi_group``
     - Pass
   * - A 2 x 2 A with a complex off-diagonal: the SSOR sweep as printed in section 3 of "Efficient and Flexible
       VLSI Architecture for Soft-Output Massive MIMO Detector" uses the transpose, so it converges to the matrix
       with the conjugate entry
     - serious
     - Both half-sweeps are stated with ``A_ji = conj(A_ij)`` in :doc:`ssor`
     - ``gen_ssor_complex_two_by_two`` (P converges to A^-1, not to the inverse with the conjugated entry),
       ``gen_ssor_sweeps_textbook``, ``ssor_directed_birch``, ``model_ssor_numpy``, ``top_case_ssor_*``
     - Pass. The ``top_case_ssor_*`` cases listed in :doc:`known_issues` fail for reasons of their own
   * - Validation lets wrong or foreign addresses through: groups out of order, a layer the UE lacks, a UE index
       beyond the UE count
     - serious
     - Groups list UEs, modulation is per UE, and the seventeen rules of :doc:`interface` each end the job with
       DESC_ERROR before any data read
     - ``top_desc_rule_01`` to ``top_desc_rule_17``, ``jobq_rules_*``
     - Pass
   * - Two identical UE columns with tiny noise: a Neumann estimate of the SSOR gain reports about 42 dB and
       saturates wrong LLRs
     - serious
     - The plan's fix (a Schur-form estimate) fails too, see the second review. SSOR gain comes from ``P G`` and
       ``P G P^H`` in :doc:`ssor`, measured on the filter the block uses
     - ``gen_ssor_identical_columns``, ``top_case_ssor_identical_columns_low_noise`` (no LLR at full confidence
       with the wrong sign)
     - Pass
   * - With in-order release a beat waits about 600 cycles, not 480, so a 320-beat buffer is below its model
     - minor
     - The specification states the latency distribution the target holds for (uniform 240 to 720 cycles). The
       buffer stays at 320 beats
     - ``top_full_slot_one_ue``, ``rd_dma_perf_full_slot``
     - Pass: 199,771 cycles, and 0.469 beats a cycle in ``rd_dma_perf_full_slot``
   * - 2 KiB of SSOR state holds 32 REs, under half of what keeps the array busy
     - minor
     - Superseded: the settled SSOR design forms an approximate inverse per PRB and keeps no per-RE state
     - ``ssor_perf_alder``, ``top_ssor_speed_2sym`` and ``top_ssor_speed_4sym`` (see the review of the settled
       SSOR form below)
     - Missed: SSOR takes 393,561 cycles against exact mode's 173,899 (known issue)
   * - An adder tree registered every second level needs two 40-bit carry-propagate adds in one 2.08 ns cycle
     - minor
     - Every level of the row trees is registered. The complex add and the accumulate have stages of their own
     - ``make synth UNIT=smo_cmac``, ``make pnr UNIT=smo_cmac``
     - Met after layout, +123 ps setup at the slow corner, and -160 ps under ideal clocks in synthesis
   * - SRAM total omitted noise factors, address counters and wider accumulators
     - minor
     - Those are flops. The SRAM figure of record is the sum of the RAM wrappers' macros in the synthesis report
     - ``make synth``
     - Met: 28.547 KiB against 32 KiB in release 1.0.1, 29.445 KiB in release 1.1 (``make synth`` on 084e9f2)
   * - EVM normalization is a division per sample
     - minor
     - The error is quantized against the half-spacing by six shift-and-subtract steps and squared by a table
     - ``demap_sweep``, ``demap_random``, report bytes compared with the model in every top-level test
     - Pass
   * - The LLR scale folded into the SSOR state corrupts the backward half-sweep
     - minor
     - Superseded: in the settled SSOR design lambda scales the weights, as in exact mode
     - ``top_case_ssor_*`` and ``top_random_ssor_*``, bit-exact with the reference model
     - Pass, with the exceptions of the SSOR row above
   * - A clean port whose variance rounds to zero drops out, and an all-zero noise table zeroes every output
     - minor
     - A port-enable mask in the descriptor. An enabled port's zero variance is taken as 1
     - ``top_zero_port``, ``top_case_zero_port_beside_full_scale``
     - Pass
   * - A reset with transfers in flight: late responses land in an empty reorder buffer
     - minor
     - The block is reset with its fabric or once idle. The memory model resets with the block
     - ``top_reset_traffic``, ``rd_dma_reset_owl``, ``wr_dma_reset``
     - Pass
   * - A read-error job completes while its reads are still in flight, and late beats meet a reused slot
     - minor
     - A slot is released only after its end-of-job marker has passed the datapath, every read has returned and
       every write is acknowledged
     - ``top_read_error_slow``, ``rd_dma_errors_hawk``
     - Pass

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Fix
     - Test or run
     - Result
   * - Identical columns, variance 1, every Gram entry ``2^30``: a reciprocal that lands low makes the second
       pivot ``2 + 2^12`` instead of 2, the floor never acts, and layer 2 is reported at 36 dB with saturated
       wrong LLRs
     - serious
     - A pivot below ``A_jj * 2^-12`` is unreliable in binary32, and every layer that depends on it is erased
       (zero LLRs, SINR 0, left out of the report means)
     - ``ldl_seed1`` to ``ldl_seed3`` (Gram entries exactly ``2^30`` with 2, 5 and 8 layers, tiny noise at 30
       and 40 dB), ``top_identical_columns``, ``top_case_identical_columns_low_noise``
     - Pass
   * - Two SSOR sweeps cannot come within 1 dB of exact mode at 30 dB on correlated channels
     - serious
     - The job's sweeps only give the starting point. A fixed operator refines it (the review of the settled
       SSOR form below, and :doc:`ssor`)
     - ``top_case_ssor_accuracy_*`` (0 to 30 dB, both channel models, within 1 dB of double-precision MMSE),
       ``gen_ssor_squarings_corr07_30db``
     - Pass: within 0.023 dB of MMSE
   * - The Schur-form SSOR gain estimate erases good layers on correlated channels and is overconfident when two
       other layers span a third
     - serious
     - Gain, interference and noise from ``P G`` and ``P G P^H`` (:doc:`ssor`)
     - ``top_case_ssor_gram_exponential_8layer`` (no layer erased), ``gen_ssor_correlated_eight``,
       ``top_case_ssor_unit_directions_3layer`` (reported SINR no higher than the weights deliver)
     - The first two pass. ``top_case_ssor_unit_directions_3layer`` fails (known issue). Layer 0 reaches about
       10 dB against 13.3 dB for MMSE and layer 1 about -10 dB against 0.8 dB, and the reported SINR is at most
       0.81 dB above what the weights deliver
   * - After a read error a job completes while its earlier LLRs are still in the datapath, and a late run uses a
       reused slot's addresses
     - serious
     - An end-of-job marker follows the job's data through every unit. The write DMA tests the response count
       only after the marker, and the sequencer forwards the marker only after every factorization of the job
       has returned
     - ``top_read_error_mid``, ``top_read_error_slow``, ``wr_dma_random_errors``, assertions in
       ``smo_wr_dma_chk`` and ``smo_seq_chk``
     - Pass
   * - LLR write bursts cross 4 KiB boundaries (a 768-byte run at offset 3,840 of a 4 KiB-aligned buffer)
     - serious
     - Every run is split at 4 KiB boundaries, each part its own burst and response count entry
     - ``wr_dma_split_4k`` (checks the AW addresses and lengths), the 4 KiB assertion of the testbench's bus
       checker in every top-level test
     - Pass

   * - Three layers close to dependent (layer 1 = layer 0 plus a small difference, layer 2 mostly twenty times
       that difference, 30 to 50 dB) pass the pivot test with no layer erased, while ``A_ii (A^-1)_ii`` reaches
       7e5, the residual of the inverse 0.81, and kept layers' SINR is off by up to 9 dB
     - serious
     - A gain cap in :doc:`ldl`: the whole PRB is erased when a layer not already erased has
       ``a_i' > recip(A_ii) * 2^12``, which also bounds the residual on every PRB with no erased layer
     - ``ldl_three_layer_dependence``, ``model_case_three_layer_near_dependence``,
       ``top_case_three_layer_near_dependence``
     - Pass

Review of the settled SSOR form and of the precoder plan
--------------------------------------------------------

The SSOR form of :doc:`ssor` and the precoder plan were worked through again before their RTL was written. The
precoder rows were first covered by the reference model alone, and now by top-level tests of the precoder build.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Fix
     - Test or run
     - Result
   * - Correction steps ``P <- P + T (I - A P)`` with the job's own T diverge on correlated channels: with the
       diagonal initial guess ``I - A T`` holds the Jacobi factor ``I - D^-1 A``, whose spectral radius for
       ``A = 2^15 * 0.7^|i-j| + I`` is 1.47 at omega 1.5 with two sweeps and 1.06 at omega 1 with one sweep, so
       the loss reaches 30 to 56 dB
     - serious
     - The job's T is only the starting point. One fixed operator, symmetric Gauss-Seidel at omega 1 from a
       zero guess, is squared six times and corrects T once, and :doc:`ssor` shows that it converges for every
       Hermitian positive definite A and every omega in (0, 2)
     - ``gen_ssor_extreme_omega`` (omega 1 and 255, one to four sweeps), ``top_case_ssor_sweeps1_*``,
       ``top_case_ssor_sweeps2_omega0p5_*``, ``top_case_ssor_sweeps2_omega1p5_*``, ``top_case_ssor_sweeps4_*``,
       ``top_random_ssor_*`` (random omega, bit-exact)
     - Pass
   * - Too few correction steps: the study that chose eight linear steps used 100 channels. On 1,000 channels at
       rho 0.7 and 30 dB eight steps leave 1.09 dB and on 3,000 channels 3.42 dB
     - serious
     - The count of squarings was settled with the bit-accurate model on 10,000 channels a point, 0 to 30 dB,
       both channel models, on a seed name no test case uses: five squarings leave 4.37 dB at rho 0.7 and
       30 dB, six leave 0.13 dB
     - ``python3 dv/gen/ssor_corrections.py`` (table in :doc:`ssor`), ``gen_ssor_squarings_corr07_30db``,
       ``top_case_ssor_accuracy_corr07_30db``
     - Pass
   * - SSOR mode is not faster than exact mode: for one 8-layer PRB with two data symbols the passes of the settled
       form, the weight formation and the apply come to more array cycles than exact mode's figure, and with one
       PRB in flight every dependent pass waits out the array's latency
     - serious
     - SSOR is kept for its accuracy. smo_ssor alternates the two chains of passes of one PRB (the second PRB
       context of the first design was given up for area, see below), the sequencer runs one PRB ahead for SSOR
       PRBs and lets an idle array slot open a pass, and the cycles of both modes at two and four data symbols are
       measured. The budget is exact mode's own figure
     - ``top_ssor_speed_2sym`` (known to fail), ``top_ssor_speed_4sym``, ``ssor_perf_alder``,
       ``seq_ssor_run_ahead_spruce``
     - Missed: 393,561 against 173,899 cycles at two data symbols (known issue)
   * - The transposed apply yields 32 port samples (128 B) per subcarrier every four cycles, but the path out of
       the sequencer carries one two-lane item a cycle, so the full 14-symbol slot would take about 734,000
       cycles against 240,000
     - serious
     - The weights are stored transposed (columns are layers, rows are ports), so an ordinary apply gives eight
       port sums a cycle from the row trees, and an eight-sample path (32 B a cycle) carries them from smo_seq
       to smo_prec's staging of two (PRB, symbol) runs (:doc:`architecture`, "The precoder build")
     - ``top_precoder_full_slot``, ``top_precoder_full_slot_eight_ues``, ``prec_full_rate_swift``,
       ``seq_prec_full_rate_linden``
     - Pass: 231,390 cycles against 240,000
   * - A (PRB, symbol) grid run is 24 beats, above the 16-beat write-burst limit, and some runs cross 4 KiB
     - serious
     - Each run is cut at 4 KiB and into bursts of at most 16 beats, each counted in the slot's write
       responses, so the job completes only after its last response (:doc:`interface`)
     - The bus checker's burst-length and 4 KiB assertions in every precoding test, ``top_precoder_grid_4k``,
       ``prec_pages_maple``, ``wr_dma_prec_*``
     - Pass
   * - The per-layer power normalization needs a reciprocal square root, which the scalar service lacked
     - minor
     - The scalar service gained ``rsqrt`` for any positive normal operand (:doc:`ldl`)
     - ``ldl_service_recip``, ``ldl_precoder_service_recip`` (the third port, used by smo_prec),
       ``prec_norms_cedar``, ``model_precoder_accuracy_*``, ``top_case_precoder_accuracy_*``
     - Pass
   * - One stride field cannot describe both the 32 B per subcarrier layer symbols and the 128 B per
       subcarrier output grid. With one stride a 14-symbol job writes each grid symbol over the next
     - serious
     - Precoding jobs carry a grid stride of their own, and rule 20 rejects a grid stride below the grid's span
       (:doc:`interface`)
     - ``model_precoder_rules``, ``top_desc_rule_20``, ``top_precoder_full_slot`` (14 symbols)
     - Pass
   * - The whitening pass scales by ``wp <= 32767``, so even a unit-noise port loses ``1 - 2^-15``, and a
       precoding job has no noise table, so the pass would weight ports by the slot's old factors
     - minor
     - A precoding job skips the whitening pass and reads no noise table (:doc:`precoder`)
     - ``model_precoder_accuracy_*``, ``top_precoder_after_uneven_noise``, ``top_case_precoder_accuracy_*``
     - Pass
   * - A detection job's last apply overlapping a precoding job's first weight formation would share the weight
       registers, the sequencer's contexts and output paths of two shapes
     - serious
     - A job whose type differs from the job before it in ring order starts its first PRB only after that job is
       reported done. Both slots may still hold one job of each type (:doc:`interface`)
     - ``top_precoder_mixed_ring``, ``top_precoder_random``, the jobq direction-rule tests and the checker's
       assertion in ``smo_jobq_chk``
     - Pass
   * - With the plain ``A_a^-1`` one exponent ``em`` serves rows of very different size, so a layer 30 dB
       stronger than another keeps about ten fewer bits in ``M16``
     - minor
     - Row i of M is scaled by ``1 / a_i``, which the per-layer normalization cancels (:doc:`precoder`)
     - ``model_precoder_accuracy_*``, ``top_case_precoder_accuracy_*``
     - Pass
   * - The grid leaves the sequencer on its own path, so a precoding job's end-of-job item could reach the write
       DMA while grid runs still wait in smo_prec's staging, and the job would be reported done too early
     - serious
     - smo_prec pulses ``prec_seq_eoj_done`` once every burst before the end-of-job marker has been taken by the
       write DMA, and smo_seq holds the end-of-job item until then (:doc:`architecture`)
     - ``top_precoder_grid_4k`` and every precoding test (completion only after the last response),
       ``prec_cut_runs_hazel``, ``seq_prec_errors_aspen``
     - Pass
   * - The array has no handshake, so the eight-sample path cannot be held back when the grid staging is full
     - serious
     - smo_seq spends one of ``SMO_PREC_CREDITS`` (96, two runs of 48 items) for every operation that makes an
       item and smo_prec returns each as the item's staging frees (:doc:`architecture`)
     - ``prec_backpressure_wren``, ``seq_prec_random_rowan``, the credit assertions of ``smo_seq_chk`` and
       ``smo_prec_chk``, ``top_precoder_random`` (backpressure on every channel)
     - Pass
   * - Validation first asked only that alpha be a positive normal binary32. Far below one LSB squared (2^-20)
       the floored pivots of near-dependent layers have reciprocals near ``1 / alpha`` and binary32 overflows, for
       which the arithmetic defined no result, and from 2^126 up ``recip(alpha)`` is flushed to zero, so the whole
       grid is zero
     - serious
     - Rule 18 requires ``1 <= alpha < 2^64``. With alpha at one LSB squared the factorization is as well
       conditioned as the detector's ``G + I`` (:doc:`precoder`)
     - ``top_desc_rule_18`` (0x3F7FFFFF and 2^64 rejected, 1.0 and 0x5F7FFFFF accepted),
       ``top_precoder_alpha_range``, ``ldl_precoder_alpha_one``, ``ldl_prec_model_xcheck_alpha_one``. The
       unit's behaviour below the range is kept in ``ldl_precoder_tiny_alpha`` (known to fail)
     - Pass in the range. ``ldl_precoder_tiny_alpha`` fails below it (known issue)
   * - A third requester on smo_ldl's scalar service could starve the other two or delay a PRB's program
     - minor
     - smo_prec gets a port of its own with the same rules, each unit (lane 3, reciprocal) has its own
       round-robin pointer over the three ports, and the service only fills cycles the program leaves free
     - ``ldl_precoder_seed1`` to ``ldl_precoder_seed3`` (the PRB's cycle count is the same with the service
       idle and busy, and the share of each port at full rate), ``ldl_precoder_service_recip``
     - Pass

Review of the precision rules
-----------------------------

The rows of M and the whitening factors were read again once the per-row exponent of exact mode was settled. Both
rows are covered by the reference model and by top-level cases of both builds.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Fix
     - Test or run
     - Result
   * - The precoder keeps one exponent for M. With eight layers at rho 0.7 and a far UE 30 dB weaker, a near UE's
       row has an entry toward the far column about 22 times its diagonal, which sets the exponent, so the far
       row's entries of about 0.02 round to steps of 2^-10 and the near UEs lose up to 2.1 dB
     - serious
     - One exponent ``em_i`` per row of M in the precoder as in exact mode. The per-layer normalization removes
       the power of two, so the transposed apply is unchanged (:doc:`precoder`)
     - ``model_precoder_ue_gain_spread_*`` and ``top_case_precoder_ue_gain_spread_*`` (UE gains 0 to -30 dB),
       ``top_case_precoder_accuracy_*``
     - Pass: 0.0026 dB (i.i.d.) and 0.0035 dB (rho 0.7) from RZF with the column shifts
   * - A floor relative to the loudest port fails with a blocker: 31 ports at 2^12 and one at 2^24 put a floor at
       2^-10 of the largest variance at 2^14, so every good port is whitened as four times noisier and every SINR
       and LLR scale comes out 6 dB low
     - serious
     - The floor is taken three powers of four below the lower median of the enabled ports' ``k_p``, and a port
       above the median keeps its own variance (:doc:`ldl`). The offset was chosen with the bit-accurate model
       (:doc:`arithmetic`): four powers of four let a dead port cost up to 0.32 dB at 30 dB, three keep it
       within 0.25 dB
     - ``top_case_noise_dead_port_beside_full_scale``, ``top_case_noise_loud_port_36db``,
       ``top_case_noise_quiet_port_10db``, their ``ssor_`` and ``_precoder`` twins and ``model_case_`` runs,
       ``gen_noise_floor_dead_port``, ``gen_whitening_matches_model``, ``model_check``
     - Pass: the dead port costs at most 0.109 dB (``gen_noise_floor_dead_port``)

Review of the SSOR area
-----------------------

The first smo_ssor kept two PRB contexts and 85 Kbit of flops, ten times the plan's SSOR state. The state was
counted again pass by pass before the unit was rebuilt around one context.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Fix
     - Test or run
     - Result
   * - One PRB context in 4 KiB: alternating the two chains of a PRB needs about nine 2,048-bit matrices live at
       once, plus the readout buffer, the Gram capture and the scalars, about 33 Kbit before any pipeline. In
       4 KiB only back-to-back chains fit, and each of the 37 passes then waits out its readout alone, about 1,500
       to 1,800 cycles a PRB. Dropping the speed budget because it is missed would rewrite a target from results
     - serious
     - One context whose two chains take the array in turn, nine matrix slots (the live-set table of
       :doc:`units/ssor`), a readout buffer of 18-bit parts that is bit-exact with the rounding after it, a
       36-entry Gram capture and six scalar registers per layer, within the specification's 6 KiB. The
       specification's area limit (half of smo_cmac's) is missed after two attempts, and the speed budget stays a
       listed failure (:doc:`known_issues`)
     - ``make synth UNIT=smo_ssor`` beside ``make synth UNIT=smo_cmac``, the storage count of :doc:`units/ssor`,
       ``ssor_perf_alder``, ``top_ssor_speed_2sym`` (known to fail), ``top_ssor_speed_4sym``,
       ``top_ssor_pair_4sym``
     - Area missed: 27,931 um2 against 24,938 um2 (known issue). State met: 39,982 bits of flops by the RTL
       count. Speed missed (known issue)
   * - An SSOR array over 4,096 bits would map to a macro, the uplink build has 3.45 KiB of SRAM headroom, and a
       macro cannot give a row and a column of a matrix in one cycle
     - minor
     - Every array of smo_ssor is flops of at most 4,096 bits (the largest is the Gram capture, 2,880 bits),
       counted apart from the SRAM total, and the unit borrows no storage from other units
     - ``make synth UNIT=smo_ssor``
     - Met: no macro and no flop memory in the unit

Review of the column shifts
---------------------------

With one exponent per row of M, two accuracy cases still missed 0.25 dB: one of eight layers spread over 0 to 30 dB
at rho 0.7 (0.32 dB below MMSE) and a near UE beside far ones in the precoder (0.39 dB below RZF). The plan gave
each column of the whitened channel its own power-of-two shift, with column j of M scaled back by the same power,
so that a row of M no longer spans the power ratio of the layers. The change was worked again with only the
requirements, the plan and the arithmetic specification, in a floating-point model that rounds M to 16 bits, and
that reading found two faults. A third came up when the sequencer was designed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Fix
     - Test or run
     - Result
   * - One QPSK layer at 10 dB, 32 ports of variance 12,000 (``kmin`` 6), ``eh`` 2, ``ey`` 3. A first draft gave
       column j the exponent ``eh + kmin + c_j`` and took only ``eh`` out of the apply shift, so ``S_i`` kept one
       ``kmin`` too many, x came out at 1/64 of its value and nearly every LLR was 0
     - serious
     - The shift ``c_j`` sits on top of the existing ``E = eh + kmin``, and M's column j is scaled by ``2^-c_j``,
       so the products carry the same power of two as before and ``S_i`` keeps its formula
       (:doc:`arithmetic`)
     - ``top_case_single_layer_each_modulation`` and ``top_case_single_layer_each_modulation_hot_port`` (one
       layer of each modulation with ``kmin`` above 0, bit-exact with the model), their ``_precoder`` and
       ``model_case_`` twins, ``top_full_slot_one_ue``, ``top_full_slot_eight_ues``
     - Pass
   * - Seven layers at 30 dB and one at 0 dB, rho 0.7, and port 0 with noise 40 dB above the rest. A blocker keeps
       its own variance, so port 0 holds the largest raw sample of every column, and shifts taken from the
       channel tile land within two of each other. The weak layer then loses 5.7 dB (1.09 dB with a 20 dB
       blocker)
     - serious
     - Each shift is taken from the whitened column as the whitening writes it back, where the loud port is
       scaled down by its own factor
     - ``top_case_layer_spread_corr07_loud_port_20db``, ``top_case_layer_spread_corr07_loud_port_40db``, their
       ``ssor_``, ``_precoder`` and ``model_case_`` twins
     - Pass: 0.001 dB (exact) and 0.008 dB (SSOR) on the weights with the 40 dB port
   * - The plan shifts both operands of the Gram pass. The whitening and Gram passes of a PRB interleave word by
       word, so ``c_j`` is known only after the Gram of the first words has run, and waiting for it would cost
       array cycles
     - minor
     - The Gram is formed on the unshifted columns. Shifting both operands would multiply ``G'_ij`` by
       ``2^(c_i + c_j)``, and the binary32 conversion would take the same power of two back off the exponent, so
       A, the factorization and every statistic are the same bit for bit. The shifts are applied where they
       count, in the weight passes and the rows of M
     - ``seq_*`` (the checker's ``a_gram_shift_rule``), ``ldl_*`` and ``ssor_*`` with shifts drawn 0 to 15,
       ``model_check``, ``model_ssor_numpy``
     - Pass, apart from the two ``ldl_*`` tests of an alpha below its range (known issue)

Review of release 1.0
---------------------

Release 1.0 was read again after it landed, against its own figures and the requirements, and that reading found
the faults below. They are fixed in release 1.0.1.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Fix
     - Test or run
     - Result
   * - smo_ldl did not route on a core for 50% of its cells. With a core for 30% it routed, but its routed core
       (108,950 um2) was larger than the array's (99,554 um2) for 32,655 um2 of cells. Every lane could read every
       entry of the register file (22 read ports a bank, 54 for the scalars), and the lane operand registers took
       88% of the crossings of the most crowded edges
     - serious
     - The register file is banked by the lane that reads it, each operation of a row goes to lane ``column mod 4``,
       and the operand that every operation of a row shares is read once for the group (:doc:`ldl`, "Wiring of
       the factorization unit"). 425 cycles a PRB against the budget of 576
     - ``make pnr UNIT=smo_ldl``, ``make pnr UNIT=smo_ldl BUILD=precoder`` on the common configuration,
       ``ldl_*``
     - Routed with 46% of the tracks, core 43,729 um2 (uplink) and 44,261 um2 (precoder build), setup and hold
       met. The equivalence checks gave no answer (:doc:`known_issues`)
   * - smo_ldl missed reset recovery from ``rst_n`` by 117.7 ps at the slow corner, because its reset tree spanned
       the whole unit
     - serious
     - smo_ldl takes its reset release from a local register stage behind the block's synchronizer
       (``smo_rst_stage``), so the recovery path starts at a register and has a whole cycle. It leaves reset one
       cycle after the other units, with its ready outputs low until then (:doc:`interface`)
     - ``make pnr UNIT=smo_ldl``, ``top_reset*``, ``ldl_*`` (mid-run resets)
     - Pass, setup met at WC
   * - smo_ldl missed setup from the input ``seq_ldl_gram`` by 33.5 ps (precoder build) and between the group
       register and a lane's accumulator operand by 21.2 ps (uplink)
     - serious
     - The Gram entry is registered at the input before its conversion, and the banked lane views shorten the
       operand paths
     - ``make pnr UNIT=smo_ldl BUILD=precoder``, ``make pnr UNIT=smo_ldl``
     - Pass: +141.4 ps and +103.8 ps
   * - At a high SINR with a large ``llr_scale``, ``beta`` stopped at its 18-bit clamp while x did not scale with
       it, so LLRs came out at +-127 with the wrong sign (1,948 of 5,616 256-QAM LLRs in the ``_snr60`` cases).
       Wherever x saturates while ``beta`` does not, an inner bit is decided against the wrong level
     - serious
     - lambda is capped per modulation at ``2^16 / ((2^m - 1) d_Q)`` before ``beta`` and the row of M are formed,
       in exact and SSOR mode, so a saturated x stays beyond every breakpoint on its own side (:doc:`arithmetic`)
     - ``top_case_*llr_signs_30to80db_*`` (both builds, exact and SSOR), ``gen_scaling_signs_selftest``,
       ``gen_ssor_lambda_cap``, ``model_check``, ``ldl_*``, ``ssor_*``, ``*_snr60*``
     - Pass at ``llr_scale`` 256 and 65535, 0 of 12,960 wrong against 1,859 and 3,384 without the cap. Integer
       rounding of small ``beta`` at ``llr_scale`` 1 and SSOR at 80 dB stay in :doc:`known_issues`
   * - ``seq_release_wait_passes_lime``: smo_seq's checker took a dropped Gram pass to last until its eighth
       readout shift and fired on smo_ssor's products that the engine rightly granted after the drop
     - minor
     - The engine follows the specification, which drops a failing PRB at its next step, so the checker was
       changed: a pass ends at its last operation, and a use of the accumulators before its readout is checked at
       that readout (``a_gram_readout_intact``)
     - ``seq_release_wait_passes_lime``, ``seq_*``, the top-level SSOR tests, two faults planted in copies
     - Pass
   * - The sequencer testbench printed TEST PASSED when only a checker assertion had fired
     - serious
     - Every checker assertion and gate stand-in check counts into one failure count (``smo_chk_pkg``), and every
       testbench that prints a verdict fails it when the count is not zero. A checker row of the mutant table
       counts as caught only if its log holds both the check's text and TEST FAILED
     - Checker row m63 (a deliberate test bug in a copy, seen by ``a_array_busy`` alone), m39 to m41,
       ``mutants_judge_selftest``
     - Pass
   * - ``make ci`` ran its six steps one after another and took 2,895 s on 8 cores, past the half hour the
       requirements aim at
     - minor
     - The steps run side by side under one ``make -j``, formal first, the tests longest first, mutants once the
       tests have given their baseline, and a proof that three mutant rows shared runs once
     - ``.ci/run`` on a clean clone (:doc:`signoff`, "CI run time")
     - See :doc:`signoff`
   * - The README held every unit's layout run, the area tables and the run histories
     - minor
     - The sign-off figures moved to :doc:`signoff`, and the README keeps the key figures and every unit's area
       beside the array's
     - None, a document
     - Done

Review of the transform-precoding plan
--------------------------------------

Transform precoding (DFT-s-OFDM) detects a single-layer UE in two phases: the ordinary PRB-major pass writes its
equalized symbols to a scratch area, and a second phase takes the IDFT of each data symbol on the array in two
passes through memory and demaps in the time domain. The plan was worked through with the requirements, the plan
and the interface, arithmetic and factorization specifications before its specification was written, and that
reading found the first six rows. The rest came from the cycle model and the two bit-accurate models written from
the specification. The rows name the model test that first covered them and, since release 1.1, the top-level
test that runs the case on the block.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Fix
     - Test or run
     - Result
   * - A TP UE on PRBs 0 to 49 and CP-OFDM groups on 50 to 272. When phase 2 starts after PRB 49, about 240 beats
       of later PRBs wait in the 320-beat reorder buffer behind a head that needs the array, which phase 2 holds,
       so its scratch reads can neither reserve space nor pass them. Deadlock
     - serious
     - Phase 2 runs at the end of the job's PRB stream and takes its place in the read stream. No scratch beat is
       read before its writes' responses, and no channel or IQ read of a later job goes out before phase 2's last
       scratch read (:doc:`interface`, "Order of work")
     - ``top_tp_low_prbs``, ``top_tp_low_prbs_precoder``, with the ordering rule checked at the memory in every TP
       test
     - Pass
   * - Exact mode, a 256-QAM TP UE on 100 PRBs, 90 at 30 dB and 10 where two identical CP-OFDM columns erase the
       TP layer. An erased statistic carries ``a(p) = 0``, so the mean reports 30.5 dB against the true 9.5 dB and
       lambda comes out 112 times too large, and a fixed row scale bypasses the zero row of an erased layer
     - serious
     - An erased PRB's TP row is zero and counts as ``a(p) = 1`` (``g = v = 0`` in SSOR), and the mean runs over all
       N PRBs (:doc:`arithmetic`)
     - ``gen_tp_erased_prbs``, ``gen_tp_model_erased_prbs``, ``model_tp``, and on the block
       ``top_tp_erased_prbs`` (with ``_ssor`` and ``_precoder``), ``top_tp_all_prbs_erased`` (with ``_precoder``)
     - Pass: 9.499 dB reference, 9.50 dB reported, delivered 0.030 dB below. The block is bit-exact with the model
   * - A release 1.0 driver leaves the UE entry's reserved byte nonzero, which 1.0 allows. A 2-layer UE would get a
       descriptor error, and a 1-layer UE would become TP and write scratch at an address software never gave
     - serious
     - TP is opt-in by job type 2, which release 1.0 rejects. Only that type reads the TP byte and the scratch
       entry, and RELEASE_MINOR rises with it
     - ``model_tp`` (1.0 jobs with every reserved byte set, byte for byte against the clean job, and type 2 in
       release 1.0.1), and on the block ``top_tp_release10_reserved_set`` (with ``_model11`` and ``_precoder``) and
       one test per rule, ``top_tp_rule_21`` to ``top_tp_rule_25`` (with ``_precoder``)
     - Pass
   * - A TP UE on PRBs 0 to 99 and a read error on the IQ of PRB 40. The rest of the job's tiles are dropped, so
       the UE's last PRB never comes and the ring stops, and a phase 2 run anyway would take the IDFT of 60% stale
       scratch
     - serious
     - A read error cancels the job's phase 2. No LLR of a TP UE is written, its record holds its counts with SINR
       0, and the job completes with a read error (:doc:`interface`, "Errors and reset")
     - ``top_tp_error_before``, ``top_tp_error_after``, ``top_tp_error_scratch_read``,
       ``top_tp_error_scratch_read_pass2``, ``top_tp_error_scratch_write``, ``top_tp_error_scratch_write_pass1``,
       ``top_tp_error_reset``, the two-TP-UE runs ``top_tp_error_before_two_tp`` and
       ``top_tp_error_scratch_read_two_tp``, each with its ``_precoder`` twin and each followed by a job that must
       pass. The scoreboard checks the TP record's zeros itself
     - Pass
   * - The plan assumed 64 useful MACs a cycle for the IDFT, but the array takes and gives at most eight samples a
       cycle, so every stage of a 3,240-point IDFT takes at least 405 cycles, and smo_demap takes only two symbols
       a cycle. Phase 2 did not fit the budget
     - serious
     - Phase 1 of a single-layer UE is budgeted at its own rate, phase 2 runs in matrix-vector mode at the full
       lane rate with the plans of the cycle model, and the demapper is fed from a buffer overlapped with the
       array's work
     - ``gen_tp_cycle_model``, and on the block ``top_tp_full_carrier`` (with ``_precoder``)
     - Model 233,236 of 240,000 cycles, array busy 95.5%. On the block missed: 250,262 cycles, PERF_ARRAY 90.1%
       (:doc:`known_issues`)
   * - The scratch traffic was given as under 1 GB/s
     - minor
     - Corrected to about 622 KB a slot for the full-carrier job, 1.24 GB/s over the slot and about 4.7 GB/s
       while phase 2 runs, within the port
     - None, a figure of the plan
     - Corrected
   * - With N = 270 both factors of M exceed 32, and a short IDFT above 32 points as one exact product does not
       fit the array's four weight registers
     - serious
     - Each pass runs in the cycle model's stages, and the arithmetic rounds after every product and twiddle step
     - ``gen_tp_cycle_model`` (every plan against ``numpy.fft``), and smo_idft on all 53 sizes bit-exact with the
       model, ``idft_all_sizes_birch``, ``idft_all_sizes_full_scale_fir``
     - Pass
   * - Pass 2 stalls, because the next panel cannot fill while the demapper drains the current one
     - serious
     - The last step runs at the demapper's pace, four rows at a time, with the next panel's other steps between
       its operations
     - ``gen_tp_cycle_model``
     - Pass in the model
   * - At 30 dB per port (43 to 46 dB after the IDFT) the first specified roundings delivered a TP SINR 0.83 dB
       (i.i.d.) and 0.97 dB (rho 0.7) below the reference at 243 PRBs. Each unit-twiddle step cost about 61 dB
       below the signal
     - serious
     - Unit twiddles at full 16-bit scale, leaf guards one bit smaller, UE twiddles scaled into [2^14, 2^15)
       (:doc:`arithmetic`, "Error budget")
     - ``gen_tp_model_end_to_end_rayleigh_30db``, ``gen_tp_model_end_to_end_corr07_30db``,
       ``gen_tp_model_exact_phase1_30db``
     - Pass: 0.141, 0.138 and 0.065 dB
   * - A TP UE with every PRB erased in exact mode. ``fp(N * recip(N))`` is below 1 for all 53 sizes, so the clamp
       of a-bar never acts and the SINR comes out 1e-6 to 4e-6 instead of 0
     - minor
     - A UE with every PRB erased has a-bar = 1 exactly
     - ``gen_tp_model_all_prbs_erased``, ``model_tp_erased_ue_record``
     - Pass in both models
   * - Seed names of the TP SINR points shared their first eight characters, so every point drew the same channels
     - minor
     - The tests hash the whole name
     - ``gen_tp_sinr_rayleigh``, ``gen_tp_sinr_corr07``
     - Pass

Review of the transform-precoding RTL
-------------------------------------

These faults were found while transform precoding was built and brought up at the top level, by the unit
testbenches, the top-level tests, deliberate test bugs in copies, the formal job and reading. Each row names the test
that now covers it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Fix
     - Test or run
     - Result
   * - Every TP job hung after its channel reads. smo_jobq held the end-of-job command until smo_idft took the TP
       commands, smo_idft took them only after the last PRB was applied, and the last PRB's IQ reads waited for the
       end-of-job command
     - serious
     - smo_jobq sends the end-of-job command first and the TP commands after it
     - ``jobq_tp_*`` (stand-in takes TP commands only after the end-of-job command), every ``top_tp_*``
     - Pass
   * - A TP job in SSOR mode ran without SSOR, because the SSOR flag was set only for job type 0, and a TP job behind
       a detection job was held as a change of direction
     - serious
     - Both compare only whether a job is a precoding job
     - ``jobq_tp_shared_*``, ``jobq_tp_mixed_precoder_rowan``
     - Pass
   * - The report configuration of a TP job carried no TP record, UE or size, so smo_sinr would have treated the TP
       UE as an ordinary layer
     - serious
     - A scan of the UE records fills them before the configuration is offered, with ``a_sinr_tp_records``
     - ``jobq_tp_report_*``, ``jobq_random_tp_*``
     - Pass
   * - A phase-1 read error: smo_idft raised its busy flag for a cancelled job while smo_seq still held one of its
       PRBs
     - moderate
     - Busy stays low for a cancelled job
     - ``idft_cancel_alder``, ``top_tp_error_before*``, ``top_tp_error_after*``
     - Pass
   * - smo_tile taken over by smo_idft while a tile's last beat sat in its input slice stayed half filled and never
       went idle
     - serious
     - Ownership stops beats at the input only, and idle needs an empty slice
     - ``tile_phase2_words_wren``
     - Pass
   * - smo_seq kept ``seq_idft_op_ready`` high one cycle after smo_idft's busy fell
     - moderate
     - Ready is the grant register and busy
     - ``seq_tp_random_heath``
     - Pass
   * - A TP job with no PRB: a bad scratch beat did not open the slot's drop window in smo_rd_dma, so later scratch
       reads were still issued
     - moderate
     - A job with ``phase2`` keeps its slot busy from its end-of-job command on
     - ``rd_dma_tp_scratch_drop_after_error``
     - Pass
   * - smo_ssor overwrote v_i with the SINR before the statistic left, so SSOR-mode TP sums had no v
     - moderate
     - Scalar registers reassigned, none added
     - ``ssor_tp_rows_aspen``, cycle totals of ``ssor_perf_alder`` unchanged
     - Pass
   * - A report of smo_sinr queued behind another TP job could start, and a reconfigured slot then left a stale queue
       entry that would block its next report (found by reading)
     - serious
     - A report waits while its slot is queued or owns the TP path
     - ``sinr_tp_*``
     - Pass
   * - The first smo_sinr TP tests reached neither the clamp of the SSOR spread nor the lambda cap, and copies
       without either passed
     - moderate
     - Directed cases (g = 0x3E217C74 on 160 PRBs, a(p) = v(p) = 2^-20 at ``llr_scale`` 65535)
     - ``sinr_tp_directed_aspen``
     - Pass
   * - smo_idft: an odd last vector of a pass-1 panel was left unstored (N = 9), the pass-2 stride lost its top bit
       at M2 = 64 (N = 256) and the read run length was not reset between column groups (N = 81)
     - serious
     - Fixed in the walker and the store
     - ``idft_all_sizes_birch``
     - Pass, 53 of 53 sizes bit-exact
   * - smo_idft's testbench compared against unknown values as a match, so a sample bank that was never written
       passed
     - serious
     - Four-state compares and a check for unknown handshakes
     - ``idft_planted_bugs``
     - Pass
   * - Carrying a pending store across steps in panels of two pairs or fewer let a load read a pair still being
       stored (N = 125)
     - serious
     - Carry only in panels of three pairs or more, with an assertion that no tile word is read as it is written
     - ``idft_all_sizes_birch``
     - Pass
   * - smo_idft phase 2 at N = 270 took 9,181 cycles a symbol, twice the cycle model's, and the full-carrier job
       290,463 cycles
     - serious
     - Twiddles after their leaf in one trip, two turn banks, a ring of twelve sample banks, pass 2 straight after
       pass 1 fenced per symbol
     - ``idft_full_carrier_far_oak``, ``top_tp_full_carrier``
     - Missed after two attempts: 5,783 cycles a symbol, job 250,262 of 240,000
   * - smo_cmac's testbench never gave WHITEN a complex column operand, so a copy that drops its imaginary part
       passed
     - moderate
     - Complex WHITEN words and a saturating corner word
     - ``cmac_*``
     - Pass
   * - The scratch read error tests counted bursts the block never issues, so the error was mostly not injected
     - minor
     - The burst that covers a random beat fails
     - ``top_tp_error_scratch_read*``, ``top_tp_error_scratch_write_pass1*``
     - Pass
   * - The specification had intermediate-area beats written whole and also called their padding places never written
     - minor
     - Those places are written with values that are not specified (:doc:`interface`)
     - ``top_tp_scoreboard_selftest``
     - Pass
   * - A deliberate test bug of smo_idft did not build and was counted as not caught
     - minor
     - Its replacement fixed, and a copy that does not build is named as such
     - ``idft_planted_bugs``, ``idft_planted_bug_group_wait``
     - The fixed bug is not caught (:doc:`known_issues`)
   * - The formal proof of the full smo_idft could not reach pass 2 within CI's budget
     - moderate
     - Step engine and fixed waits cut to free values, bounded proof at N = 6
     - ``make formal`` (job ``idft``)
     - Pass, bounded (:doc:`known_issues`)
   * - A failed scratch read in the middle of a pass-2 panel dropped smo_idft's busy flag, smo_seq took the array
       back and the panel's operations never went out, so the job hung (``top_tp_error_scratch_read_pass2_precoder``)
     - serious
     - smo_idft keeps the array after a failed read until done, and only a job cancelled at its go keeps busy low,
       with the checker assertion ``a_busy_until_done``
     - ``idft_read_error_pass2_yew``, ``idft_read_error_spruce`` with a stand-in that takes the array back, every
       ``top_tp_error_*``, and 110 further seeds of the scratch error tests
     - Pass
   * - smo_idft, smo_rd_dma and the whole top did not synthesize: flop arrays of 16,384 and 27,648 bits in smo_idft
       and four 1,106-bit stored commands in smo_rd_dma were over the flow's 4,096-bit limit for one memory
     - serious
     - Each bank of smo_idft is an array of its own, with the same bits and cycles. smo_rd_dma keeps the UE
       contexts of its stored commands in an array apart from the rest of each command
     - ``make synth UNIT=smo_idft``, ``make synth UNIT=smo_rd_dma``, ``idft_*``, ``rd_dma_*``, the idft formal job,
       the proofs of m79 and m80
     - smo_idft synthesizes, 73,177 um2, past the array's, and misses 480 MHz by 1,777 ps. smo_rd_dma synthesizes
       (14,956 um2) and is laid out in both builds. The whole top synthesizes in both builds (``make synth`` on
       dad201c)
   * - smo_seq's ports, with smo_idft's operations and samples passing through, need more pin places than its die
       edge has on the common configuration
     - serious
     - The common configuration sizes the core for the pins where 50% utilization gives too short an edge
       (``syn/core_for_pins.tcl``), and the hold repair after the clock tree may add buffers up to half the cell
       count (``syn/hold_first.tcl``). The ports stay as they are
     - ``make pnr UNIT=smo_seq``, ``BUILD=precoder``, ``make pnr-sta``
     - Met at both corners in both builds (uplink at 45.16% utilization, core 20,648 um2), routed netlists proved
       (:doc:`signoff`, "Sign-off of release 1.1")
   * - smo_sinr, laid out with no port latency, had its worst setup path on an input (+163.1 ps), below its own
       clock-tree latency at WC
     - minor
     - 138 ps of port latency from its own clock-tree report, stated in ``syn/smo.sdc``
     - ``make pnr UNIT=smo_sinr``
     - Pass: +137.0 ps

Review of release 1.1
---------------------

Release 1.1 was read again after it landed, with runs that stalled the memory ports, failed single table beats and
reused a failed job's slot, and its unit port budgets were added up across the joins. The faults below are fixed in
this tree. A stream audit found a hold assertion on the driving side of every valid/ready join between units but
one, smo_idft's array operations, which ``smo_top_chk`` now checks. None of them fired in 53 top-level tests
weighted to stalls, errors and resets, but many of these joins never stall in any test.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Fix
     - Test or run
     - Result
   * - A TP job cut short by a read error, then an SSOR job in the other slot, then a clean TP job in the first
       slot again: smo_sinr raised the cut job's last TP scalar after smo_idft had left that job, and smo_idft took
       it with the next job's first TP command, because it paired scalars and commands by slot alone. The next
       job's intermediate area was wrong from its first word
     - serious
     - Each TP scalar item carries a job tag of its slot, flipped at every TP job in smo_sinr_tp and at every go in
       smo_idft. A scalar whose tag is that of its slot's finished job is dropped at once
     - ``idft_late_scalar_same_slot_wren``, ``top_tp_cancel_late_scalar`` and its ``_precoder`` twin
     - Pass
   * - A TP job whose group table failed on its second read hung the block. smo_rd_dma held the job's end-of-job
       item until smo_idft's last scratch request, and smo_idft waited for a go that only that item could bring
     - serious
     - smo_rd_dma holds an end-of-job for scratch reads only when its status is OK. A failed one goes out at once,
       and the planner then waits for smo_idft's empty closing request before any command of a later job
     - ``rd_dma_tp_fetch_error_ibis``, ``rd_dma_tp_fetch_error_stork``, the eight ``top_tp_group_table_error_*``
     - Pass
   * - A detection job stopped by its group table's second read before its first PRB ended in smo_seq before its
       whitening factors came from smo_ldl, so the factors stayed in the slot and whitened the slot's next job, and
       every later job of that slot one job late
     - serious
     - smo_seq passes a job's end-of-job item only once the slot holds that job's whitening factors
     - ``seq_early_end_holly``, ``seq_ssor_early_end_juniper``, ``seq_prec_early_end_elder``,
       ``top_fetch_error_stale_whitening_fast`` and ``_fast_precode_job_precoder``
     - Pass
   * - A write stall during pass 1 of phase 2 let smo_idft start the next panel's drain into the bank whose last
       beat was still offered to the write DMA, and the intermediate area took the wrong beat
     - serious
     - The end of a pass-1 panel waits until the drain before it is out
     - ``idft_write_stall_cedar``, the ten ``top_tp_phase2_write_stall_*``, ``top_tp_random_write_stall_a``
     - Pass. The full-carrier TP job takes 250,262 cycles with the mend (``make test T=top_tp_full_carrier`` on
       a06d284)
   * - An AW stall of 1,000 cycles or more made the write DMA's packer change the token it was offering: a PRB end
       with no runs was merged into it, and a partial word of the next symbol withdrew it
     - moderate
     - A PRB end merges only into a token not yet offered, and a token on offer stays on offer until taken
     - ``wr_dma_aw_stall``, ``wr_dma_aw_stall_random``, ``top_write_stall_aw_long``, ``top_write_stall_all_7500``
       and their ``_precoder`` twins
     - Pass
   * - The write DMA's unit testbench did not bind the FIFO checker, so its hold assertion was never run there and
       ``wr_dma_slow_aw`` hid the token fault above
     - minor
     - The testbench binds it
     - ``wr_dma_*``
     - Pass
   * - After a bad channel, IQ or scratch beat, smo_rd_dma still raised ARs of the job for 1 to 469 cycles: the
       burst in its AR skid register, the rest of the request it was splitting, and requests taken before the drop
       window opened two cycles after the beat
     - minor
     - The bad beat is looked up on the R port in the cycle it arrives, and from that edge a burst of its job is
       not raised but filled by the reorder buffer as bad beats (:doc:`units/rd_dma`, "Read errors")
     - ``rd_dma_no_read_after_error_egret``, ``rd_dma_prec_no_read_after_error_grebe`` and every ``rd_dma_*`` test
       with read errors, now checked by the cycle each AR went up
     - Pass in ``make test T='rd_dma_*'`` on 5defa48 and in ``.ci/run`` on dbcb94c, where the scoreboard checks the
       same rule in every top-level test
   * - The unit port budgets (input and output maximum 0.30 T each, input minimum 0.05 T, output minimum 0.02 T)
       left 0.4 T of setup and about 96 ps of hold of every join between units unchecked, and the statistics
       handshake ran from smo_ldl through smo_stat_mux and smo_sinr back to smo_ldl in one cycle
     - serious
     - Budgets of T/2 on each side of a join, hold checked from the driver's own edge on both sides, a window for
       every path through a unit taken from its neighbours' ports, and the statistics ready of smo_sinr and the
       source pick of smo_stat_mux taken from registers (:doc:`signoff`, "Layout")
     - ``make synth UNIT=<unit>``, ``make pnr UNIT=<unit>``, ``sinr_*``, ``seq_stat_mux_poplar``
     - See :doc:`signoff` and :doc:`known_issues`
   * - Under the join windows, smo_cmac missed setup at WC from ``seq_cmac_op`` (25.0 ps, and 20.7 ps in the precoder
       build) and smo_ssor from ``seq_ssor_gram`` and four other joins (up to 50.0 ps), each after two layout
       attempts, while smo_seq and smo_ldl had time to spare on the same joins
     - serious
     - Time moved on six joins from smo_seq and smo_ldl to smo_cmac and smo_ssor, each join still adding up to the
       period (``syn/smo.sdc``, 0c92c42)
     - ``make pnr-sta`` on the layouts of all four units in both builds
     - Met: smo_cmac +27.1 and +31.3 ps, smo_ssor +20.9 ps, smo_seq +44.7 and +7.8 ps, smo_ldl +105.5 and +29.2 ps
       at WC, on layouts made under the earlier windows (:doc:`signoff`, "Sign-off of release 1.1")
   * - smo_jobq's PERF_ARRAY counter took ``seq_jobq_array_busy`` in the same cycle, 116 ps over its budget in
       synthesis once the port latency was given back
     - minor
     - The busy flag is registered on entry, and a read returns the counter plus the registered flag, so a read
       sees every busy cycle before its AR handshake as before
     - ``jobq_regs_*`` (PERF_ARRAY against a count written from the specification), ``make synth UNIT=smo_jobq``,
       ``make pnr UNIT=smo_jobq`` in both builds
     - Pass, +108.4 and +104.8 ps setup at WC in layout
   * - smo_idft missed 480 MHz by 2,345 ps by the layout estimate, and its tile write crossed the unit from the
       array's results in one cycle
     - serious
     - Registered tile write, array results and outputs, and a pipelined rounding, magnitude and shift (two
       attempts)
     - ``make synth UNIT=smo_idft``, ``idft_*``, ``top_tp_*``
     - Missed: -38 ps by the layout estimate, -431 ps under ideal clocks on a06d284, so not laid out
       (:doc:`known_issues`)
   * - The pipeline registers of smo_idft added two to three cycles to every step's turnaround and took the
       full-carrier TP job from 252,640 to 254,327 cycles, past the 252,415 at which its miss was listed
     - serious
     - A step ends in the cycle of its last result's write and sets its shift two cycles after it begins, a pass-1
       twiddle walk starts ahead of its leaf's results, a pair counts as done as its step ends, a pass-1 panel
       turns word by word beside the drain with its first rows taken early, and the first four rows of a pass-2
       group run while the group before goes out. Every register of the pipeline stays
     - ``top_tp_full_carrier_listed*`` (252,415 cycles), ``soak_*_juniper_*``, ``idft_full_carrier_far_oak``,
       ``make synth UNIT=smo_idft``, the checker's ``a_twiddle_after_leaf``
     - Pass: 250,262 and 249,876 cycles (084e9f2), at most 251,510 over the soak draws (ab3ffd9), 5,783 cycles a
       symbol; -38 / -431 ps and 75,032 um2 against -50 / -496 ps and 75,355 um2 before (084e9f2)

Review of the overlapped steps of smo_idft
------------------------------------------

The overlap of smo_idft's steps and panel turns was worked through again with the requirements, the unit plan and
the interface specification, and each case was then run on the unit testbench against the C model. These cases
broke nothing: the smallest and largest sizes, sizes of one pass-1 step and of fused steps, every ordered pair of
15 sizes as the two UEs of a job (``idft_size_pairs_sumac``), the same with write responses up to 1,500 cycles late
(``idft_size_pairs_slow_acks_teak``), and a reset, a failed scratch read, a write stall and a sample stall placed
in turn at every 89th cycle, 13th read beat, 9th intermediate beat and 29th sample item of two-UE jobs
(``idft_reset_sweep_laurel``, ``idft_read_error_sweep_myrtle``, ``idft_write_stall_sweep_olive``,
``idft_sample_stall_sweep_medlar``), with a 17-cycle write stall at every intermediate beat of four sizes with
short or odd panels (``idft_write_stall_short_sweep_sorrel``). ``make soak T='soak_idft_*'`` runs the same sweeps at
finer strides and under held ready. A cancel reaches the unit only with the job's go, before its first read, so it
cannot land in an overlap, and the failed read is the case that stops a job inside one. Counting the cycle budget
of a full-carrier symbol again at the unit's ports found the two faults below, both in :doc:`units/idft`. The
results in this section are those of ``make test T='idft_* gen_idft_plans_*'`` on this tree.

.. list-table::
   :header-rows: 1
   :widths: 30 8 30 20 12

   * - Case
     - Severity
     - Fix
     - Test or run
     - Result
   * - smo_idft's cycles a symbol were given as the steady state, but they are a UE's whole phase 2 divided by its
       12 symbols. At N = 270 and 720 cycles of latency the steady state is 5,685 cycles a symbol, not 5,783, and
       at N = 1 it is 37, below the model's 42, not 109. The comparison with the model set the unit's whole phase 2
       against the model's symbols alone (69,400 against 55,680, about 25% more), where like for like it is 22%
     - minor
     - The steady state has a column of its own, and phase 2 is compared with the model's 56,730, which includes its
       start and the pass-2 weights
     - ``idft_full_carrier_steady_walnut`` (a UE of 12 symbols against one of six)
     - Pass: 5,685 cycles a symbol in steady state and 1,197 to start and end the UE at N = 270
   * - The unit plan put the idle array cycles of pass 1 down to the panel turns, the 3- and 4-point steps held to
       the tile port's 128 reads and writes a panel, and the 5-point step's latency. The 3-point step issues 160
       operations a panel of 16 vectors, so the tile port cannot hold it, and at N = 270 it leaves about 15 cycles
       a panel idle. Of about 860 idle cycles a symbol, about 680 follow the 5-point step and the UE's twiddle
     - minor
     - :doc:`units/idft` gives the idle cycles by the operation before them
     - ``idft_full_carrier_steady_walnut`` with ``+profile``
     - Pass: 62, 121 and 678 idle cycles a symbol after the 3-point, 4-point and 5-point steps with the twiddle
