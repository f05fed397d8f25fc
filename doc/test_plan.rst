Test plan
=========

Every test is listed in a ``tests.list`` beside its testbench and runs under ``make test``; the closing line of the
runner counts them. Expected values come from the C reference model in ``dv/model/`` at the top level, from each
unit testbench's own model at unit level, and from double-precision NumPy for the accuracy bounds. This page says
what each group of tests is for and which cases are planned for parts that are not built yet.

Top level
---------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Tests
     - Purpose
   * - ``top_smoke``, ``top_smoke_precoder``, ``top_regs``, ``top_ring_error``
     - One small job in each build, every register, doorbell and CPL_HEAD rules
   * - ``top_random_small_*``, ``top_backpressure_all``, ``top_random_init``
     - Constrained-random jobs with random backpressure on every channel, and from a random start state
   * - ``top_full_slot_one_ue``, ``top_full_slot_eight_ues``
     - The full-slot job against the 220,000-cycle limit and the 65% array-busy floor
   * - ``top_case_accuracy_*``, ``top_case_effective_sinr_*``
     - Reported and effective SINR against double-precision MMSE, 0 to 30 dB, i.i.d. and rho 0.7
   * - ``top_identical_columns``, ``top_mixed_groups``, ``top_zero_port``, ``top_ring_wrap``, ``top_multi_group``
       and the matching ``top_case_*``
     - The corner cases of the requirements
   * - ``top_desc_rule_01`` to ``top_desc_rule_17``, ``top_unsupported_precode*``
     - One test per validation rule and per unsupported job type
   * - ``top_read_error_*``, ``top_fetch_error``, ``top_write_error``, ``top_cpl_full``, ``top_cpl_write_error``
     - Error paths, each confined to its own job, and a full completion ring
   * - ``top_reset_traffic``
     - Reset in mid-traffic with the memory model, and an access in the first cycle after reset

The scoreboard checks in every top-level test that each LLR and report byte is written exactly once, at its address,
with the model's value, that nothing else is written, that completion entries match the model and come only after
the job's last write response, and that every per-PRB SINR statistic equals the model's.

Units
-----

Each unit has its own testbench in ``dv/units/<unit>/``, with directed and random tests, backpressure, a reset in
mid-traffic and an access right after it. ``doc/units/`` describes each. ``make coverage``, ``make formal`` and
``make mutants`` measure how much of the RTL these tests reach and whether they notice planted faults.

Planned for parts not built
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Planned test
   * - SSOR on complex correlated channels
     - Bit-exact against the model and within 1 dB of exact mode from 0 to 30 dB on both channel models, with the
       eight correction steps of :doc:`ssor`
   * - SSOR with two sweeps alone at 30 dB, rho 0.7
     - The study case of :doc:`ssor` as a top-level case: two sweeps without corrections must show the 20 dB or
       larger loss, and the full SSOR mode must not
   * - SSOR gain estimate on eight layers with ``A_ij = 2^15 * 0.7^|i-j|``, and on unit directions ``(0, 1)``,
       ``(1, 0)``, ``(0.954, 0.3)``
     - No layer erased in the first, and the reported SINR of layer 1 near 13 dB in the second
   * - SSOR with identical columns and tiny noise
     - LLRs near zero and a reported SINR near 0 dB
   * - SSOR throughput for one to four data symbols
     - Cycles per PRB beside exact mode
   * - Precoding job
     - 32-port output grid against the model, per-layer power normalization, output shift and saturation
