Test plan
=========

Every test is listed in a ``tests.list`` beside its testbench and runs under ``make test``; the closing line of the
runner counts them. Expected values come from the C reference model in ``dv/model/`` at the top level, from each
unit testbench's own model at unit level, and from double-precision NumPy for the accuracy bounds. This page says
what each group of tests is for.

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
   * - ``top_ssor_smoke``, ``top_ssor_mixed_groups``, ``top_ssor_zero_port`` and their ``_precoder`` twins
     - SSOR jobs of four and eight layers, and the corner cases of the requirements in SSOR mode, in both builds
   * - ``top_case_ssor_accuracy_*``, ``top_case_ssor_sweeps*_omega*``
     - SSOR with one, two and four sweeps and omega 0.5 to 1.5 against double-precision MMSE (1 dB), on the
       reported SINR and on the SINR of the weights the block used, bit-exact with the model
   * - ``top_case_ssor_gram_exponential_8layer``, ``top_case_ssor_unit_directions_3layer``,
       ``top_case_ssor_identical_columns_low_noise``, ``top_case_ssor_mixed_1layer_8layer_qpsk_256qam``
     - The SSOR gain cases: no good layer erased, no overconfident estimate, no LLR at full confidence with the
       wrong sign
   * - ``top_ssor_mode_change``, ``top_ssor_mode_change_wrap``, ``top_ssor_read_error``, ``top_ssor_reset``,
       ``top_random_ssor_*``
     - Exact and SSOR jobs on one doorbell, in both slots and across a ring wrap, a read error confined to its
       SSOR job, a reset in mid SSOR job, and random mixes under backpressure
   * - ``top_ssor_speed_2sym``, ``top_ssor_speed_4sym``
     - A 273-PRB, 8-layer, 256-QAM job with two and with four data symbols in both modes; SSOR must not be
       slower than exact mode at two data symbols
   * - ``top_case_layer_spread_*``, ``top_case_two_ues_20db_apart``,
       ``top_case_groups_25db_apart_1layer_qpsk_8layer_256qam``, their ``ssor_`` and ``_precoder`` twins
     - Layers of one PRB from 0 to 30 dB, two UEs 20 dB apart and two groups 25 dB apart: reported and weight
       SINR within 0.25 dB of MMSE in exact mode and within 1 dB in SSOR mode, for the rows of M with one exponent
       each
   * - ``top_case_noise_dead_port_beside_full_scale``, ``top_case_noise_loud_port_36db``,
       ``top_case_noise_quiet_port_10db``, their ``ssor_`` and ``_precoder`` twins
     - The median noise floor: a dead port beside 31 ports, a port with noise 36 dB above the rest and one 10 dB
       below, in both modes

The scoreboard checks in every top-level test that each LLR and report byte is written exactly once, at its address,
with the model's value, that nothing else is written, that completion entries match the model and come only after
the job's last write response, and that every per-PRB SINR statistic equals the model's.

Units
-----

Each unit has its own testbench in ``dv/units/<unit>/``, with directed and random tests, backpressure, a reset in
mid-traffic and an access right after it. ``doc/units/`` describes each. ``make coverage``, ``make formal`` and
``make mutants`` measure how much of the RTL these tests reach and whether they notice planted faults.

SSOR arithmetic
---------------

``dv/gen/test_ssor_fixed.py`` checks the bit-accurate NumPy model of :doc:`ssor` on its own cases (the complex
2 x 2 matrix, textbook sweeps, extreme omega values, the squaring count, identical columns, correlated layers),
``model_ssor_numpy`` compares the C reference model with it bit for bit on 400 random PRBs, and ``ssor_*`` run
smo_ssor against vectors written by the NumPy model.

Whitening
---------

``gen_whitening_matches_model`` compares the NumPy whitening of ``dv/gen/noise_floor.py`` with the reference
model's bit for bit on 2,000 noise tables with dead ports and port masks, ``model_check`` checks the model's factors
against double precision with the median floor, and ``gen_noise_floor_dead_port`` measures the delivered SINR with a
dead port beside 31 ports in both modes from 0 to 30 dB against the 0.25 dB target.

Precoder build
--------------

The precoding path of the reference model is checked on its own by ``model_precoder_*`` and
``gen_precoder_selftest`` (SINR at the UEs against double-precision RZF and every weight and grid value against
:doc:`precoder`). The top-level tests below run smo_top with ``PRECODER = 1``, and the scoreboard checks every grid
byte against the model, that nothing else is written, and that the completion (``llr_bytes`` = grid bytes,
``report_count`` 0) comes only after the job's last write response.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Tests
     - Purpose
   * - ``top_precoder_smoke``, ``top_case_precoder_accuracy_*``, ``top_case_precoder_output_shift_mini_slot``,
       ``top_case_precoder_saturation_disabled_ports``, ``top_case_precoder_identical_lanes_erased``
     - Every grid byte equal to the model's, SINR at the UEs within 0.25 dB of RZF, 0 to 30 dB, both channel
       models, the output shift, saturation and disabled ports
   * - ``top_case_precoder_ue_gain_spread_*``
     - UEs whose channel gains spread over 30 dB, within 0.25 dB of RZF, for the rows of M with one exponent each
   * - ``top_precoder_full_slot``, ``top_precoder_full_slot_eight_ues``
     - 273 PRBs, eight layers, 14 symbols within 240,000 cycles of the doorbell, with the array's busy share
   * - ``top_precoder_identical_columns``, ``top_precoder_zero_port``, ``top_precoder_mixed_groups``
     - The corner cases of the requirements: two identical UE columns with tiny noise, an all-zero port beside a
       full-scale one, a 1-layer group beside an 8-layer group
   * - ``top_precoder_grid_4k``
     - Grid runs that cross 4 KiB at several beats, bursts of at most 16 beats, every part counted
   * - ``top_desc_rule_18`` to ``top_desc_rule_20``, ``top_precoder_rules_skipped``, ``top_precoder_alpha_range``,
       ``top_unsupported_precode``, ``top_unsupported_precode_precoder``, ``top_precoder_random_uplink``
     - The precoding validation rules (alpha at both ends of its range), rules 11 and 12 left out for precoding
       jobs, and the uplink build's UNSUPPORTED completion, alone and among random detection jobs
   * - ``top_precoder_mixed_ring``, ``top_precoder_after_uneven_noise``
     - Detection (exact and SSOR) and precoding jobs alternating on one doorbell across a ring wrap, with both slots
       holding one of each, and the whitening bypass after a detection job with uneven noise
   * - ``top_precoder_read_error``, ``top_precoder_write_error``, ``top_precoder_fetch_error``,
       ``top_precoder_reset_traffic``, ``top_precoder_random``
     - Error paths, reset in mid precoding job with an access in the first cycle after it, random jobs of both
       types under backpressure
   * - ``top_precoder_scoreboard_selftest``
     - The scoreboard's grid checks fed deliberately wrong bursts and beats, each of which must be reported

At unit level ``prec_*`` test smo_prec (normalization, rounding, staging, burst cuts, credits, end-of-job
order), ``cmac_precoder_*`` the three array modes and the transposed apply, ``seq_prec*`` the sequencer's
precoding flow against its own model, ``ldl_precoder_*`` and ``ldl_prec_model_xcheck*`` the factorization with
alpha and the third scalar port, ``wr_dma_prec_*`` the grid port, and the jobq, rd_dma and tile testbenches their
precoding cases. The test lists name each.
