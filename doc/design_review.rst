Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan, and a second
set of cases came later from a reading of the plan and the requirements. Each row below is a case that broke the
plan, what it costs, how the design answers it, and the test or run that covers the answer. Severity is serious
where the case corrupts data, hangs or misses a target by a wide margin, and minor otherwise. A test named here
is in a ``tests.list`` and runs under ``make test``; its state is in :doc:`known_issues` when it does not pass.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Case
     - Severity
     - Fix
     - Covered by
   * - 32 ports at 30 dB: computing the gain as ``(A^-1 G)_ii`` and ``1 - U_ii`` by subtraction leaves an error as
       large as the value, so SINR and lambda are off by several dB or a layer's LLRs invert
     - serious
     - ``A = G + I`` gives ``1 - U_ii = (A^-1)_ii`` exactly; it is formed as a sum of positive terms, clamped to
       ``[1/A_ii, 1]``, and every pivot is floored at 1
     - ``top_case_accuracy_*`` (both channel models, 0 to 30 dB), ``top_identical_columns``, ``ldl_seed1`` to
       ``ldl_seed3``
   * - A job with five or more groups, or two jobs rung together: a group table beat reaches the head of the
       in-order read buffer while the command generator is busy, data fills the buffer behind it, deadlock
     - serious
     - A validation pass consumes every table beat on arrival; the command generator re-reads the group table
       one beat at a time, only when it has room; every control read is issued only when its consumer can take it
     - ``top_multi_group`` (two jobs on one doorbell, then a 64-group job), ``top_ring_wrap``, ``jobq_prb_*``
   * - The full slot as eight single-layer UEs: 96 write bursts per PRB with 32 outstanding takes about 393,000
       cycles
     - serious
     - 128 outstanding writes, counted per job slot with a FIFO of slot tags; the test memory's write-response
       latency is stated in the specification
     - ``top_full_slot_eight_ues``, ``wr_dma_rate``
   * - Job 2's first PRB is demapped while job 1's report divisions still run, so job 2's samples land in job 1's
       sums
     - serious
     - Report accumulators per job slot, cleared when the slot's report is done and when the slot is configured
     - ``sinr_directed_oak`` (back-to-back jobs on both slots with the same records), ``top_random_small_a``,
       ``top_multi_group``
   * - A 2 x 2 A with a complex off-diagonal: the SSOR sweep equation of the reference converges to the matrix
       with the conjugate entry
     - serious
     - Both half-sweeps are stated with ``A_ji = conj(A_ij)`` in :doc:`ssor`
     - SSOR mode is not built; ``dv/gen/ssor_corrections.py`` uses the stated sweeps
   * - Validation lets wrong or foreign addresses through: groups out of order, a layer the UE lacks, a UE index
       beyond the UE count
     - serious
     - Groups list UEs, modulation is per UE, and the seventeen rules of :doc:`interface` each end the job with
       DESC_ERROR before any data read
     - ``top_desc_rule_01`` to ``top_desc_rule_17``, ``jobq_rules_*``
   * - Two identical UE columns with tiny noise: a Neumann estimate of the SSOR gain reports about 42 dB and
       saturates wrong LLRs
     - serious
     - The plan's fix (a Schur-form estimate) fails too, see the second review; SSOR gain comes from ``P G`` and
       ``P G P^H`` in :doc:`ssor`
     - SSOR mode is not built
   * - With in-order release a beat waits about 600 cycles, not 480, so a 320-beat buffer is below its model
     - minor
     - The specification states the latency distribution the target holds for (uniform 240 to 720 cycles); the
       buffer stays at 320 beats
     - ``top_full_slot_one_ue``, ``rd_dma_perf_full_slot``
   * - 2 KiB of SSOR state holds 32 REs, under half of what keeps the array busy
     - minor
     - Superseded: the settled SSOR design forms an approximate inverse per PRB and keeps no per-RE state
     - SSOR mode is not built
   * - An adder tree registered every second level needs two 40-bit carry-propagate adds in one 2.08 ns cycle
     - minor
     - Every level of the row trees is registered; the complex add and the accumulate have stages of their own
     - ``make synth UNIT=smo_cmac``
   * - SRAM total omitted noise factors, address counters and wider accumulators
     - minor
     - Those are flops; the SRAM figure of record is the sum of the RAM wrappers' macros in the synthesis report
     - ``make synth``
   * - EVM normalization is a division per sample
     - minor
     - The error is quantized against the half-spacing by six shift-and-subtract steps and squared by a table
     - ``demap_sweep``, ``demap_random``, report bytes compared with the model in every top-level test
   * - The LLR scale folded into the SSOR state corrupts the backward half-sweep
     - minor
     - Superseded: in the settled SSOR design lambda scales the weights, as in exact mode
     - SSOR mode is not built
   * - A clean port whose variance rounds to zero drops out, and an all-zero noise table zeroes every output
     - minor
     - A port-enable mask in the descriptor; an enabled port's zero variance is taken as 1
     - ``top_zero_port``, ``top_case_zero_port_beside_full_scale``
   * - A reset with transfers in flight: late responses land in an empty reorder buffer
     - minor
     - The block is reset with its fabric or once idle; the memory model resets with the block
     - ``top_reset_traffic``, ``rd_dma_reset_owl``, ``wr_dma_reset``
   * - A read-error job completes while its reads are still in flight, and late beats meet a reused slot
     - minor
     - A slot is released only after its end-of-job marker has passed the datapath, every read has returned and
       every write is acknowledged
     - ``top_read_error_slow``, ``rd_dma_errors_hawk``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - Case
     - Severity
     - Fix
     - Covered by
   * - Identical columns, variance 1, every Gram entry ``2^30``: a reciprocal that lands low makes the second
       pivot ``2 + 2^12`` instead of 2, the floor never acts, and layer 2 is reported at 36 dB with saturated
       wrong LLRs
     - serious
     - A pivot below ``A_jj * 2^-12`` is unreliable in binary32, and every layer that depends on it is erased
       (zero LLRs, SINR 0, left out of the report means)
     - ``ldl_seed1`` to ``ldl_seed3`` (Gram entries exactly ``2^30`` with 2, 5 and 8 layers, tiny noise at 30
       and 40 dB), ``top_identical_columns``, ``top_case_identical_columns_low_noise``
   * - Two SSOR sweeps cannot come within 1 dB of exact mode at 30 dB on correlated channels
     - serious
     - Eight correction steps ``P <- P + T (I - A P)`` after the sweeps, the count settled in NumPy
       (:doc:`ssor`)
     - ``dv/gen/ssor_corrections.py``; SSOR mode is not built
   * - The Schur-form SSOR gain estimate erases good layers on correlated channels and is overconfident when two
       other layers span a third
     - serious
     - Gain, interference and noise from ``P G`` and ``P G P^H`` (:doc:`ssor`)
     - SSOR mode is not built
   * - After a read error a job completes while its earlier LLRs are still in the datapath, and a late run uses a
       reused slot's addresses
     - serious
     - An end-of-job marker follows the job's data through every unit; the write DMA tests the response count
       only after the marker, and the sequencer forwards the marker only after every factorization of the job
       has returned
     - ``top_read_error_mid``, ``top_read_error_slow``, ``wr_dma_random_errors``, assertions in
       ``smo_wr_dma_chk`` and ``smo_seq_chk``
   * - LLR write bursts cross 4 KiB boundaries (a 768-byte run at offset 3,840 of a 4 KiB-aligned buffer)
     - serious
     - Every run is split at 4 KiB boundaries, each part its own burst and response count entry
     - ``wr_dma_split_4k`` (checks the AW addresses and lengths), the 4 KiB assertion of the testbench's bus
       checker in every top-level test
