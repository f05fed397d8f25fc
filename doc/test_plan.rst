Test plan
=========

Every test is listed in a ``tests.list`` beside its testbench and runs under ``make test``, whose closing line
counts them. Expected values come from the C reference model in ``dv/model/`` at the top level, from each unit
testbench's own model at unit level, and from double-precision NumPy for the accuracy bounds.

Top level
---------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Tests
     - Purpose
   * - ``top_smoke``, ``top_smoke_precoder``, ``top_regs``, ``top_ring_error``
     - One small job in each build, every register, doorbell and CPL_HEAD rules
   * - ``top_random_small_*``, ``top_backpressure_all``, ``top_random_init``,
       ``top_random_init_reset_at_time_zero``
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
   * - ``top_fetch_error_stale_whitening``, ``_reversed`` and their ``_precoder`` twins,
       ``top_fetch_error_stale_whitening_precode_job_precoder``, and the same five with ``_fast`` after
       ``stale_whitening``
     - A detection job stopped by its group table's second read before its first PRB, then four jobs of other
       noise levels in both slots (in the ``precode_job`` tests a precoding job in the stopped job's slot), every
       one bit-exact. The ``_fast`` tests answer reads in 10 to 60 cycles, so that the stopped job's end-of-job
       item reaches the sequencer before its whitening factors
   * - ``top_write_stall_all_7500``, ``top_write_stall_aw_long`` and their ``_precoder`` twins
     - Every channel held for 7,500 cycles, or AW alone for 1,000, from 1,150 to 1,400 cycles after the doorbell
       of two 24-PRB jobs: no checker fires and every byte is the model's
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
   * - ``top_prb_mix``, ``top_read_error_channel``, ``top_ring_alone``, ``top_reset_busy``, ``top_traffic_peak``
       and the ``_precoder`` twins of three of them
     - The cover points the other tests leave open (see "Cover points" below): every PRB mix and SSOR setting, a
       channel read error, a small ring rung one job at a time, a reset in busy units and peak traffic
   * - ``top_ssor_speed_2sym``, ``top_ssor_speed_4sym``
     - A 273-PRB, 8-layer, 256-QAM job with two and with four data symbols in both modes; SSOR must not be
       slower than exact mode at two data symbols
   * - ``top_case_layer_spread_*``, ``top_case_two_ues_20db_apart``,
       ``top_case_groups_25db_apart_1layer_qpsk_8layer_256qam``, their ``ssor_`` and ``_precoder`` twins
     - Layers of one PRB from 0 to 30 dB, two UEs 20 dB apart and two groups 25 dB apart: reported and weight
       SINR within 0.25 dB of MMSE in exact mode and within 1 dB in SSOR mode, with the column shifts and the row
       exponents of M
   * - ``top_case_layer_spread_corr07_loud_port_20db``, ``top_case_layer_spread_corr07_loud_port_40db``,
       their ``ssor_`` and ``_precoder`` twins
     - The same spread beside one port 20 dB or 40 dB louder in noise, so that the column shifts must come from
       the whitened columns and not from the channel tile
   * - ``top_case_single_layer_each_modulation``, ``top_case_single_layer_each_modulation_hot_port`` and their
       ``_precoder`` twins
     - One layer of each modulation with ``kmin`` above 0: the apply shift keeps its formula with the column
       shifts, every LLR equal to the model's
   * - ``top_case_weak_layer_60db_below`` and its ``_dead_port``, ``_snr60`` and ``_snr60_dead_port`` variants,
       their ``ssor_`` and ``_precoder`` twins
     - A layer 60 dB below three others, its column shift at 10 to 14, and the same at very high SINR; most are
       known to fail (:doc:`known_issues`)
   * - ``top_case_llr_signs_30to80db_scale1``, ``_scale256``, ``_scale65535``, their ``ssor_`` and
       ``_precoder`` twins, ``gen_scaling_signs_selftest``
     - LLR signs at the scaling limits: a layer of each modulation at about 30, 40, 50, 60, 70 and 80 dB, at the
       smallest ``llr_scale``, at 1.0 and at the largest. No LLR may have the sign opposite to the double-precision
       max-log LLR of the model's unrounded x and beta where that LLR is at least 1. The scale-1 and SSOR cases are
       known to fail (:doc:`known_issues`)
   * - ``top_case_zero_layer_beside_full_scale``, its ``ssor_`` and ``_precoder`` twins,
       ``gen_zero_layer_beside_full_scale_spec``
     - An all-zero layer column beside full-scale ones: the layer is kept with zero beta and zero LLRs in exact
       mode, erased in SSOR mode, and its report has no EVM sample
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
``model_ssor_numpy`` compares the C reference model with it bit for bit on 400 random PRBs with column shifts from
0 to 15, ``gen_ssor_column_shifts`` checks the shift rule and that a shift only scales its column of M, and
``ssor_*`` run smo_ssor against vectors written by the NumPy model. ``ssor_tp_rows_aspen`` takes the expected
values of its PRBs with transform-precoded rows from the C model and checks them against the NumPy model, and
``ldl_tp_rows`` and ``ldl_precoder_tp_rows`` run such PRBs through smo_ldl against the C model.

The scalars of a TP UE (x0, eL, beta and ``SINR_TP``) and its report record are checked by ``sinr_tp_*``
against ``smo_tp_scalars_exact`` and ``smo_tp_scalars_ssor`` of the C model, in both modes, with one to eight
TP UEs a job, random sizes among the 53, every modulation and pi/2-BPSK, all-erased UEs, lambda above its cap,
an SSOR spread that rounds below zero and read errors. ``sinr_tp_directed_aspen`` also checks the C model's values for the two worked cases of
:doc:`arithmetic` against the figures given there.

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
   * - ``top_case_precoder_ue_gain_spread_*``, ``top_case_precoder_ue_column_shifts_0to15``
     - UEs whose channel gains spread over 30 dB, within 0.25 dB of RZF, and eight UEs whose column shifts run
       from 0 to 15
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

Transform precoding
-------------------

TP jobs (job type 2) are checked at the top level against the reference model at release 1.1, which the TP tests
select with ``smo_model_set_release``. Every TP test passes in both builds except ``top_tp_full_carrier`` and its
precoder twin, which check the full-carrier job against the specification's 240,000-cycle limit and are listed with
``expect=known-fail`` (:doc:`known_issues`). ``top_tp_full_carrier_listed*`` hold the same job to the 252,415 cycles
its miss is listed at, and pass.

In a TP job the scoreboard adds the scratch areas of the TP UEs to the job's regions and checks, besides every LLR
and report byte:

* every phase-1 word and first-pass output against the model, each byte once, and after an OK job exactly the bytes
  of the interface specification (``12 N L`` words per half, the intermediate half only when ``M2 > 1``),
* that no phase-1 byte outside the model's places is written, and that intermediate beats carry all 64 strobes.
  The padding places ``k1 >= M1`` of an intermediate beat are counted but not compared,
* the ordering rule of phase 2 at the memory: no scratch read of a beat while a write to it is unanswered or
  before every byte the model expects in it has been written and answered, and no channel or IQ read of a later
  job before the TP job's last scratch read. When jobs share their channel and IQ tables, as in the accuracy
  cases, a read goes to the oldest job that covers it and has not begun phase 2, so a later job's read before
  the TP job's first scratch read cannot be told from the TP job's own there,
* after a read error before phase 2, no intermediate write and no TP LLR, and after the failed beat of a scratch
  read, no further scratch read. A TP record written after a read error must have sinr, mse and re_count zero,
* after a failed scratch write, that the TP UE's LLRs and record are still written exactly once (their values are
  not compared, as the specification leaves them open).

The strobed bytes of every phase-1 burst and of every burst of TP LLRs must form one run without a gap, since each
piece and each run has bursts of its own. That a PRB's words go out in at most three pieces is not checked. The
ordering checker lives in the scoreboard class rather than in concurrent assertions, because it keeps the state of
every scratch beat by address.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Tests
     - Purpose
   * - ``top_tp_build``, ``top_tp_build_precoder``
     - BUILD reads release 1.1 in each build, and one small TP job runs
   * - ``top_tp_size_001`` to ``top_tp_size_270`` and their ``_precoder`` twins
     - One TP UE of 1, 2, 3, 5, 25, 27, 64, 75, 128, 243 and 270 PRBs, cut into up to four groups, bit exact with
       the model
   * - ``top_tp_mod_*``, ``top_tp_ssor_*`` and the ``_precoder`` twins
     - pi/2-BPSK, QPSK, 16-, 64- and 256-QAM in exact mode over 12 PRBs, and in SSOR mode over 45 PRBs
   * - ``top_tp_shared``, ``top_tp_shared_ssor``, ``top_tp_two_ues``, ``top_tp_low_prbs`` and the ``_precoder``
       twins
     - A TP UE sharing its groups with CP-OFDM UEs of other modulations, two TP UEs (QPSK and pi/2-BPSK) in one
       job, and a TP UE on the lowest PRBs beside CP-OFDM groups above it
   * - ``top_tp_ring_wrap``, ``top_tp_beside_ssor``, ``top_tp_beside_precode_precoder``
     - Back-to-back TP jobs on rings of four descriptors and two completion entries, and TP jobs on one doorbell
       with an SSOR detection job or a precoding job in the other slot
   * - ``top_tp_erased_prbs``, ``top_tp_erased_prbs_ssor``, ``top_tp_all_prbs_erased``
     - Four of the TP UE's 20 PRBs erased (the model must agree), and every PRB erased, which must give zero LLRs
       and a zero record
   * - ``top_tp_rule_21`` to ``top_tp_rule_25``
     - One TP rule broken each: DESC_ERROR with the rule as detail, no data or scratch read, then a clean TP job
   * - ``top_tp_error_before``, ``_after``, ``_scratch_read``, ``_scratch_write``, ``_scratch_read_pass2``,
       ``_scratch_write_pass1``, ``_reset``
     - A read error on an IQ tile of a PRB before and after the TP UE's last PRB, a read error on a scratch read
       of either pass, a write error on a phase-1 or a first-pass scratch write (WRITE_ERROR), and a reset once
       phase 2 has read scratch, with an access in the first cycle after it. A clean job follows each. The
       scratch read and first-pass write errors name a random beat and fail the burst that covers it, since the
       block chooses how it cuts its scratch bursts. The ``_two_tp`` runs of ``before`` and ``scratch_read`` add
       a second TP UE, so a failed job passes two TP commands to smo_idft
   * - ``top_tp_reset_*`` and their ``_precoder`` twins
     - A reset while a TP job reads its channel and IQ data, has a phase-1, intermediate-area or TP LLR write
       open, reads its intermediate area, or has its completion write open or just answered, with another job in
       the other slot. A register read and write (or a doorbell) raised in the cycle ``rst_n`` rises, every
       register at its reset value and no manager-port valid before the rings are set up again, then a fresh TP
       job, a job of the other kind and the lost job rung again, bit-exact. Two of them run the TP job in SSOR
       mode and two with fast memory. ``top_tp_reset_first_access_fourth_edge`` and its twin require the first
       accesses at the fourth rising edge
   * - ``top_tp_cancel_late_scalar``, ``_precoder``
     - A TP job cut short by an IQ error on the last PRB of its second TP UE, an SSOR job in the other slot, then
       a TP job of the same shape back in the first slot, which must be bit-exact, scratch area included
   * - ``top_tp_group_table_error_second_read``, ``_two_tp``, ``_ssor``, ``top_tp_group_table_error_later_beat``
       and their ``_precoder`` twins
     - A failed second read of a TP job's first or second group-table beat: FETCH_ERROR within the watchdog,
       no scratch read or TP LLR after the error, then a TP job and a detection job behind it complete OK
   * - ``top_tp_phase2_write_stall_aw_w_b``, ``_aw``, ``_w``, ``_w_250``, ``_aw_w_b_250`` and their
       ``_precoder`` twins
     - AW, W and B, or AW or W alone, held for 1,500 cycles from phase 2's first scratch read, or W or all three
       held for 250 cycles from the first intermediate-area write: the intermediate area and the LLRs bit-exact
   * - ``top_tp_full_carrier``, ``top_tp_full_carrier_precoder``
     - One 1-layer 256-QAM TP UE over 270 PRBs, 12 data symbols, exact mode, against 240,000 cycles from the
       doorbell to the interrupt with the test memory, printing PERF_ARRAY as a share of them
   * - ``top_tp_full_carrier_listed``, ``top_tp_full_carrier_listed_precoder``
     - The same job on the same seeds against 252,415 cycles, the figure its miss is listed at, so that the miss
       cannot grow
   * - ``top_tp_full_carrier_listed_whole_bursts``, ``_whole_bursts_precoder``
     - The same against 252,415 cycles with every read burst returned whole (``interleave_pct`` 0) and every port
       at 25 dB SNR against the channel's power
   * - ``model_case_tp_accuracy_*``, ``top_case_tp_accuracy_*``
     - An exact and an SSOR TP job (two sweeps) on the same data, a QPSK TP UE spread by a DFT beside a 2-layer
       16-QAM UE, from 0 to 30 dB of TP SINR on i.i.d. and rho 0.7 channels and eight sizes from 25 to 270 PRBs.
       The reported SINR must lie within 0.25 dB of the double-precision reference and the delivered SINR, measured
       from the QPSK LLRs, within 0.25 dB plus three standard errors. SSOR must lie within 1 dB of exact mode
   * - ``top_tp_random_a``, ``_b``, ``top_tp_random_precoder``
     - Random TP jobs beside CP-OFDM UEs in both modes, type 2 jobs without a TP UE (which must run as type 0)
       and type 0 jobs, under backpressure
   * - ``top_tp_random_write_stall_a`` to ``_c``, ``_precoder``
     - The same mix with AWREADY high on 15% of the cycles and WREADY on 5%
   * - ``top_tp_random_large_back_to_back``, ``top_tp_random_large_backpressure``
     - TP jobs of any of the 53 sizes up to 270 PRBs back to back, so that consecutive jobs differ in N, with
       ready at 100% or at 60% on every port (the second also mixes in other jobs)
   * - ``top_tp_random_large_write_stall``, ``_precoder``
     - The same TP jobs with AWREADY high on 15% of the cycles and WREADY on 5%, so that the demapper's ready
       to smo_idft is held back by the LLR writes
   * - ``top_tp_stress_short_odd``, ``_short_odd_precoder``, ``_short_write_stalls``,
       ``_mixed_latency_interleaved_precoder``, ``_slow_acks_whole_bursts``, ``_long_small_rings_precoder``,
       ``_stacked_ues``, ``_large_short``
     - Jobs of up to six TP UEs of every size class, on PRB runs of their own or stacked on one run, beside CP-OFDM
       UEs, type 0, SSOR and precoding jobs, rung back to back. Memory latencies of 1 to 8 cycles, 400 to 1,000,
       both mixed per burst, slow write responses, R beats interleaved on every beat or never, write ready at 10%
       to 30%, and stall windows on W, R or B opened by phase-2 traffic. Every job must complete within a bound of
       its own (``dv/tb/README.rst``)
   * - ``top_tp_plan_m2_one``, ``_small_m1``, ``_most_steps``, ``_long_last_panel`` and their ``_precoder``
       twins
     - TP jobs of one TP UE rung back to back, bit exact with the model, by the split and plan of the IDFT: every
       size with ``M2 = 1`` (N = 4 twice), every size with M1 of 16 or less, the sizes whose plans take nine steps
       (81, 162, 216) and those with a ``3 * (3 * 6)`` second pass (108, 135), and the longest last panels (256,
       whose last first-pass panel holds 16 vectors of 64, 225 with 13 of 16 columns in its last group, 240 and 80
       with 16 rows of 60 in their last second-pass panel)
   * - ``top_tp_plan_two_sizes_full_carrier``, ``_two_sizes_stacked`` and their ``_precoder`` twins
     - Two TP UEs of different sizes in one job: 270 and 3 PRBs on runs that fill all 273 PRBs, and 4 PRBs
       (``M2 = 1``) on the first PRBs of an 81-PRB UE, listed first in the UE table
   * - ``top_tp_plan_beside_ofdm_odd``, ``_odd_ssor`` and their ``_precoder`` twins
     - A TP UE of 135 (or 225, SSOR) PRBs in three groups of odd PRB counts beside 3- and 4-layer CP-OFDM UEs,
       eight layers in the middle group, and a 2-layer UE on an odd group of its own
   * - ``top_tp_plan_most_steps_random_memory``, ``_small_m1_random_memory``, ``_two_sizes_random_memory`` and
       their ``_precoder`` twins
     - Sizes 243, 81 and 162, sizes 9, 18, 4, 27 and 6, and TP UEs of 256 and 4 PRBs in one job, with every read
       and write answered after 1 to 1,000 cycles and each ready and valid of the memory at 50%, 35% or 60%
   * - ``top_tp_plan_sweep_a`` to ``_c`` and their ``_precoder`` twins
     - The 19 sizes from 32 to 250 PRBs that no other fixed top-level test runs, and 100, which only an accuracy
       case runs, a job each and SSOR in about a third of them. With these every one of the 53 sizes runs in a
       top-level test of fixed stimulus
   * - ``top_tp_plan_unsaturated_a`` to ``_c`` and their ``_precoder`` twins
     - All 53 sizes, largest and smallest in turn, with every port's noise from 2^24 to 2^25, near the power of
       the channel samples. Then 0.9% to 7.0% of the TP LLRs sit at +-127 and 1.9% to 4.1% at 0, against 99.2% to
       99.7% at +-127 in the other ``top_tp_plan_*`` tests, so that an error of a few LSB in one time sample
       changes an LLR byte
   * - ``top_tp_release10_reserved_set``, ``_model11``, ``_precoder``
     - A release 1.0 job in exact and SSOR mode with every reserved and ignored byte set, the UE entries' ``tp``
       byte and the 16 bytes after the UE table included, against the model at 1.0 and at 1.1
   * - ``top_tp_scoreboard_selftest``
     - The scoreboard's TP checks fed traffic made up from the model, each planted fault of which must be
       reported: a scratch read before its write response or of a beat never written, a phase-1 padding byte, a
       wrong or repeated byte, a phase-1 burst of two pieces, an intermediate beat without all strobes, a TP LLR
       written twice or outside its buffer, a TP LLR burst of two runs, a scratch read after a later job's
       channel read, phase 2 after a phase-1 read error, a scratch read after a failed one

The ``top_tp_plan_*`` tests were tried on copies of the tree (2db6f44, and eefe5c7 for the last bug) whose model
holds deliberate test bugs that no part of the project holds, each reaching one size only: a twiddle of the inner
27-point split one phase step off (N = 81), the UE twiddle of one place of the 13-column last panel taken for the
next n2 (N = 225), two time samples of N = 4 swapped, and one LSB of one time sample of N = 4 flipped. The first
three failed ``_most_steps``, ``_most_steps_random_memory`` and ``_two_sizes_stacked`` (N = 81),
``_long_last_panel`` (N = 225), and ``_m2_one`` and ``_small_m1_random_memory`` (N = 4), and the random tests
whose seeds draw those sizes, while the uplink runs of ``top_tp_size_*``, ``top_tp_ssor_*``, ``top_tp_shared``,
``top_tp_two_ues``, ``top_tp_low_prbs`` and four of ``top_tp_mod_*`` passed. The flipped LSB failed
``top_tp_plan_unsaturated_c`` and passed ``top_tp_plan_m2_one``, ``top_tp_plan_small_m1_random_memory`` and
``top_tp_ring_wrap_precoder``, which hold N = 4 at the usual noise (:doc:`known_issues`, "Transform precoding").
The other new tests were not run on these copies.

The accuracy sweep's checker ``dv/gen/tp_case.py`` was tried on two copies of the model with planted bugs, which
are deliberate test bugs and no part of the model. A reported SINR 10% high and a conjugated twiddle in the first
pass were both caught. A twiddle one phase step off was not, because an angle error of 2 pi / M moves the
delivered SINR by less than the sweep's bound, so the bit-exact comparison of the LLRs is what covers such a fault
in the block.

Probes of the error, stall and reset paths
------------------------------------------

The probes of ``dv/tb/smo_tb_probe_tests.svh`` look for the kinds of fault that the release 1.1 repairs mended,
wherever else they might sit: an item of a job cut short that a later job of the same slot takes, a wait that
an error closes into a circle, per-slot state that a job ended before its first PRB leaves behind, and a beat or
token that changes while a stall holds it. They use one job shape for every job type (``dv/tb/README.rst``,
"Probes"), so that each error point exists in each type, and every probe ends with jobs in the other slot and
in the slot it hit, which the scoreboard checks bit for bit against the model. The test fails on a wrong status,
on an error that was not injected, on a stall that held nothing, on a watchdog time-out and on any checker of
the manager port or of the units.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Tests
     - Purpose
   * - ``top_probe_error_*``
     - A group-table error before an SSOR job's first PRB, an IQ error on a TP job's last PRB, a phase-2 scratch
       read error, write errors on an LLR and a grid burst, errors on the SSOR job beside a TP job with fast
       memory, and two known to fail: a pass-2 scratch read error and an IQ error with a stall after them, which
       are followed by further reads of the failed job. The failed job completes with the status the
       specification gives and sets ERR_LOG and JOB_ERROR, and the jobs after it in both slots are bit-exact
   * - ``top_probe_stall_tp_intermediate_aw_w_b_precoder``, ``top_probe_reset_tp_phase2``
     - AW, W and B held for 2,000 cycles from a TP job's first intermediate-area write, and a reset in phase 2,
       each followed by clean jobs
   * - ``soak_probe_*`` (``make soak``)
     - Every error kind of the specification at early, middle and late points of exact, SSOR, TP (both phases) and
       precoding jobs in both builds, with the next jobs queued behind the failed job, rung after it, or rung once
       it and the job beside it completed. The same with fast, slow-read and slow-write memory, on the job beside
       a TP job, in slots shared by both directions, with a stall opened by the failing burst, with the completion
       ring full, in two jobs of the same slot, and the same point eight times at new beats. A stall window of 300
       to 8,000 cycles at each phase of each job type, on one channel or on all five, ready rates down to 3%,
       resets at each point of each job type, and 40 seeds that draw errors, orders, latencies and stalls at
       random

The ten rows in ``dv/tb/tests.list`` are a selection that fits about 200 CPU-seconds of ``make test`` (188
CPU-seconds of user and system time for ``make test T='top_probe_*' JOBS=3`` on bd16a2c, at a load average near
18), and each runs in one build only. The soak list runs their job types, errors and phases in the other build as well, except
the errors with a stall opened by the failing burst and the errors on a detection job beside a TP job, which it
runs in the uplink build only. The scoreboard checks in every test that no data read of a job is raised after its failed channel, IQ or scratch
beat has come back, and ``top_probe_error_tp_scratch_read_after_error`` and
``top_probe_error_exact_read_after_data_error`` hold the memory's channels so that reads queue up behind the
failing burst.

Running in CI
-------------

``make ci``, the command of ``.ci/run``, runs lint, elab, test, coverage, formal and mutants at the same time under
one ``make -j JOBS``, and the steps share make's jobserver (GNU make 4.4 or later). The test runner, SymbiYosys and
every eqy job of the equivalence proofs take a slot for each program they start, so the cores stay busy without
running many more programs than ``JOBS``. formal is started first, because the time limits of its proofs and
SymbiYosys tasks run from their start, the wait for slots included, while a test's limit runs from the moment the
test has its slot. make test starts its longest tests first, and mutants start once make test has ended, because
its results file is their baseline. Each step writes ``build/ci/<step>.log``. Once every
step has ended, make ci prints the logs in the order above and then a table of each step's verdict, start and end
(seconds from the start of make ci), wall time and CPU-seconds. ``.ci/run`` then repeats the runner's closing line
last. A step that fails fails make ci, but the other steps still run to their end.

Verilator sees the jobserver too, so its builds (the two of make coverage and those of the Verilator unit tests)
compile on slots of the same pool instead of their own ``-j``. Some programs still use more than one slot: the
design rule check runs with ``JOBS`` threads per build, and ``seq_verilator`` builds its two models at once on the
one slot of its test. For a short time more programs can therefore run than there are cores.

Soak
----

Before a release ``make soak`` runs the top-level random and error tests on many more seeds than ``make test``
does, in both builds. The seeds are kept in ``dv/tests/cases/soak.list``, which the runner reads only when it is
named with ``--file``, so CI never runs them. Each run is one of the tests above on a seed of its own, named after
its build and its group (``soak_uplink_maple_01``), and it is checked by the same scoreboard, protocol checker and
cycle watchdog as in ``make test``. Two simulations run at a time under ``nice`` (``SOAK_JOBS`` changes that, and
``T=`` selects runs as in ``make test``). After the runner's lines ``dv/tests/soak_table.py`` prints the build,
verdict, completion entries, simulated cycles and seconds of each run with the totals of each build, and the
runner's closing line ends the output.

Backpressure is the percentage of cycles in which the memory model drives each of its ready and valid signals, so
a lower figure means more stalls.

.. list-table::
   :header-rows: 1
   :widths: 12 64 12 12

   * - Group
     - Tests and settings
     - Uplink runs
     - Precoder-build runs
   * - maple
     - ``random``, 4 to 48 jobs, backpressure 15 to 100
     - 24
     - 3
   * - birch
     - ``ssor_random``, 6 to 40 jobs, 20% to 100% of them SSOR, backpressure 20 to 100
     - 16
     - 3
   * - aspen
     - ``precoder_random``, 6 to 48 jobs of both directions, backpressure 15 to 100. In the uplink build every
       precoding job must complete UNSUPPORTED
     - 3
     - 24
   * - willow
     - ``random`` and ``precoder_random`` from a random start state of ``smo_top``
     - 3
     - 2
   * - alder
     - Reset under traffic: ``reset_traffic``, ``ssor_reset``, ``reset_busy``, ``cpl_write_error`` and
       ``precoder_reset``
     - 16
     - 14
   * - rowan
     - Read errors: ``read_error`` with fast and slow memory, ``ssor_read_error``, ``read_error_channel`` and
       ``precoder_read_error``
     - 11
     - 7
   * - hazel
     - Fetch errors: ``fetch_error``, ``precoder_fetch_error`` and ``precoder_fetch_error_no_prb``
     - 4
     - 4
   * - larch
     - Write errors: ``write_error`` and ``precoder_write_error``
     - 5
     - 6
   * - cedar
     - Rings: ``ring_wrap``, ``ssor_mode_change`` with and without ``+wrap``, ``cpl_full``, ``multi_group``,
       ``precoder_mixed_ring`` and ``precoder_grid_4k``
     - 10
     - 7
   * - juniper
     - ``tp_full_carrier_listed``, the full-carrier TP job on seven other memory draws against the 252,415 cycles
       its miss is listed at. On ab3ffd9 they take 249,708 to 251,510 cycles (uplink) and 249,663 to 251,399
       (precoder build), ``make soak T='soak_*_juniper_*'``
     - 7
     - 7
   * - quince
     - ``tp_stress`` with 8 to 20 jobs, up to eight TP UEs a job and three data symbols, every latency profile,
       small rings, stall windows and backpressure down to 60. They pass in 480 s of wall time one at a time
       (``make soak T='soak_*_quince_*' SOAK_JOBS=1`` on 98393af), the slowest job at 27% of its bound
     - 6
     - 5
   * - idft
     - The smo_idft unit testbench, which has no build: a reset every 37 or 41 cycles, a failed read at every 7th
       or 5th beat, a write stall from every 3rd intermediate beat and a sample stall from every 5th item of
       two-UE jobs of ten sizes, some under held ready, and every ordered pair of 11 sizes under held ready. They
       pass in 843 s of wall time one at a time (``make soak T='soak_idft_*' SOAK_JOBS=1`` on 975d4fe)
     - 7
     - 0

The figures below are those of the last full run of ``make soak`` on record, entered at 6cf3236, before
transform precoding, the probe rows and the juniper, quince and idft rows joined the list, so they are not this tree's.
No later full run of ``make soak`` is recorded. In that run every row passed within its cycle watchdog and none ran into its time limit.
A rerun repeats every cycle count, since the seeds fix the stimulus.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 12 14 14 14 10

   * - Build
     - Runs
     - Passed
     - Known to fail
     - Completion entries
     - Bytes checked
     - Cycles simulated
     - Run time, summed
   * - Uplink
     - 92
     - 92
     - 0
     - 1,099
     - 3,347,768
     - 5,908,192
     - 891 s
   * - Precoder
     - 70
     - 70
     - 0
     - 838
     - 9,834,112
     - 4,532,859
     - 745 s

The whole run took 821 s of wall time with two simulations at a time, on a machine shared with other jobs. The
longest run was ``soak_uplink_birch_13`` (36 jobs, 313,768 cycles).

The shapes of the random jobs are those of ``make test`` (up to 12 PRBs, 3 symbols, 4 UEs and 4 groups a
job), because the tests take no plusarg for them. Full-slot jobs and the NumPy cases of ``dv/gen`` run only on
their fixed seeds in ``make test``.

Cover points
------------

The cover points are covergroups of ``dv/tb/smo_tb_cover.svh``. Most are sampled at the transaction level: the
scoreboard samples each completion entry with its job, each read and write burst of the memory model and each
statistic into smo_sinr. What the ports cannot show (the reorder buffer, outstanding writes, the precoding
credits, the pivot and gain tests of smo_ldl, the demapper's output and each unit's busy state at a reset) is
sampled by small modules of ``dv/tb/smo_tb_cover_units.sv``, bound to the units beside their checkers, from
signals the checkers already read. The register port's first access after each reset is sampled in
``tb_top``.

The same covergroups run under the simulator of ``make test``, but only Verilator's counts are read. Its
``get_coverage()`` returns 0, so ``dv/tb/coverage_summary.py`` reads the bins from the coverage data files.
``make coverage`` runs the tests below under Verilator, sums every bin over both builds and fails when a bin of
this table is missing from the coverage data, when the data holds a bin the table does not name, or when a bin
is not hit and is not marked as a hole. A hole that is hit fails the run too, so that the list stays true. A
hole is listed in :doc:`known_issues` with its reason.

The bins are defined as follows.

* A group's PRBs are counted once the job completes OK or WRITE_ERROR. The layer class is 1, 2, 3 to 4, 5 to 7
  or 8 layers, and the modulation mix is one of the four modulations or ``mixed``. Omega is its value over 128.
* A mode change is counted for two jobs in ring order that both complete OK, when the later job's descriptor was
  read before the earlier job's completion entry, so that the two held both slots.
* A completion entry is ``full`` when it leaves the ring full and ``wrap`` when it is written at index 0 after
  the first entry since reset. Its job was rung ``back_to_back`` when it was queued before the job ahead of it
  had its completion entry, else ``alone``.
* A burst ``page_end`` ends on a 4 KiB boundary. A grid burst of ``16_beats`` is cut at the 16-beat limit.
* An LLR saturates at +127 or -127, among the bits of its lane's modulation.
* The reorder buffer's fill is its beats held or reserved (320 is ``full``), and its IDs are the read IDs in
  use. Outstanding writes are the write DMA's response tags (128 is the ``limit``). The precoding credits are
  smo_seq's (96 at the start).
* A unit is busy at a reset when, in the cycle before, it held work: smo_jobq not idle, reorder-buffer beats or
  planned requests in smo_rd_dma, a channel buffer or IQ word in smo_tile, an apply, Gram entry or demapper item
  in smo_seq, the array busy flag for smo_cmac, operations in flight or a Gram entry or row of M at smo_ldl,
  scalar requests or a Gram entry, operation or row at smo_ssor, items in the demapper's stages or queues,
  statistics, error samples or report work in smo_sinr, response tags or an open burst in smo_wr_dma, and grid
  runs, items, grid beats, norms or scalar requests in smo_prec.
* The first register read and write after each reset count as ``first_cycle`` when they are presented in the
  first cycle after it.
* A TP UE is counted when its job completes OK, by its PRB count, its modulation (``pi2_bpsk`` is pi/2-BPSK),
  the job's mode and how many of its PRBs the SINR statistics show erased. The sizes without a directed test of
  their own (42 of the 53) share the bin ``other``. A TP job is counted by its TP UEs and by whether CP-OFDM UEs
  run beside them.
* A TP fault is a failed read or write burst of a TP job, or a reset. A failed channel or IQ burst counts as
  ``read_before_last_tp_prb`` when the PRB it starts at comes no later in the work order than the last PRB of a
  TP UE, and as ``read_after_last_tp_prb`` otherwise. A failed scratch burst in the phase-1 half of its area is
  a pass-1 read or a phase-1 write, one in the intermediate half a pass-2 read or a first-pass write. A reset
  counts as ``reset_in_phase2`` when a TP job that has read scratch is still without its completion entry.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 18 18 40 24

   * - Covergroup
     - Point
     - Bins
     - Hit by
   * - ``cg_prb_detect``
     - ``cp_mode_layers_mix``
     - ``exact_l1_qpsk``, ``exact_l1_qam16``, ``exact_l1_qam64``, ``exact_l1_qam256``, ``exact_l2_qpsk``,
       ``exact_l2_qam16``, ``exact_l2_qam64``, ``exact_l2_qam256``, ``exact_l2_mixed``, ``exact_l3_4_qpsk``,
       ``exact_l3_4_qam16``, ``exact_l3_4_qam64``, ``exact_l3_4_qam256``, ``exact_l3_4_mixed``, ``exact_l5_7_qpsk``,
       ``exact_l5_7_qam16``, ``exact_l5_7_qam64``, ``exact_l5_7_qam256``, ``exact_l5_7_mixed``, ``exact_l8_qpsk``,
       ``exact_l8_qam16``, ``exact_l8_qam64``, ``exact_l8_qam256``, ``exact_l8_mixed``
     - ``top_prb_mix``
   * - ``cg_prb_detect``
     - ``cp_mode_layers_mix``
     - ``ssor_l1_qpsk``, ``ssor_l1_qam16``, ``ssor_l1_qam64``, ``ssor_l1_qam256``, ``ssor_l2_qpsk``,
       ``ssor_l2_qam16``, ``ssor_l2_qam64``, ``ssor_l2_qam256``, ``ssor_l2_mixed``, ``ssor_l3_4_qpsk``,
       ``ssor_l3_4_qam16``, ``ssor_l3_4_qam64``, ``ssor_l3_4_qam256``, ``ssor_l3_4_mixed``, ``ssor_l5_7_qpsk``,
       ``ssor_l5_7_qam16``, ``ssor_l5_7_qam64``, ``ssor_l5_7_qam256``, ``ssor_l5_7_mixed``, ``ssor_l8_qpsk``,
       ``ssor_l8_qam16``, ``ssor_l8_qam64``, ``ssor_l8_qam256``, ``ssor_l8_mixed``
     - ``top_prb_mix``
   * - ``cg_prb_precode``
     - ``cp_layers``
     - ``l1``, ``l2``, ``l3_4``, ``l5_7``, ``l8``
     - ``top_prb_mix_precoder``, ``top_precoder_mixed_ring``
   * - ``cg_ssor``
     - ``cp_sweeps``
     - ``s1``, ``s2``, ``s3``, ``s4``
     - ``top_prb_mix``
   * - ``cg_ssor``
     - ``cp_omega``
     - ``below_half``, ``half_to_one``, ``one``, ``one_to_1_5``, ``above_1_5``
     - ``top_prb_mix``
   * - ``cg_ssor``
     - ``x_sweeps_omega``
     - ``s1_x_below_half``, ``s1_x_half_to_one``, ``s1_x_one``, ``s1_x_one_to_1_5``, ``s1_x_above_1_5``,
       ``s2_x_below_half``, ``s2_x_half_to_one``, ``s2_x_one``, ``s2_x_one_to_1_5``, ``s2_x_above_1_5``,
       ``s3_x_below_half``, ``s3_x_half_to_one``, ``s3_x_one``, ``s3_x_one_to_1_5``, ``s3_x_above_1_5``,
       ``s4_x_below_half``, ``s4_x_half_to_one``, ``s4_x_one``, ``s4_x_one_to_1_5``, ``s4_x_above_1_5``
     - ``top_prb_mix``
   * - ``cg_mode_change``
     - ``cp_change``
     - ``exact_to_exact``, ``exact_to_ssor``, ``ssor_to_exact``, ``ssor_to_ssor``
     - ``top_ssor_mode_change_wrap``, ``top_prb_mix``
   * - ``cg_mode_change``
     - ``cp_change``
     - ``exact_to_precode``, ``ssor_to_precode``, ``precode_to_exact``, ``precode_to_ssor``, ``precode_to_precode``
     - ``top_precoder_mixed_ring``, ``top_precoder_random``
   * - ``cg_desc_rule``
     - ``cp_rule``
     - ``rule_01``, ``rule_02``, ``rule_03``, ``rule_04``, ``rule_05``, ``rule_06``, ``rule_07``, ``rule_08``,
       ``rule_09``, ``rule_10``, ``rule_11``, ``rule_12``, ``rule_13``, ``rule_14``, ``rule_15``, ``rule_16``,
       ``rule_17``
     - ``top_desc_rule_01`` to ``top_desc_rule_17``, one rule each
   * - ``cg_desc_rule``
     - ``cp_rule``
     - ``rule_18``, ``rule_19``, ``rule_20``
     - ``top_desc_rule_18`` to ``top_desc_rule_20``
   * - ``cg_desc_rule``
     - ``cp_rule``
     - ``rule_21``, ``rule_22``, ``rule_23``, ``rule_24``, ``rule_25``
     - ``top_tp_rule_21`` to ``top_tp_rule_25``
   * - ``cg_desc_rule``
     - ``cp_rule``
     - ``unsupported_precode``
     - ``top_unsupported_precode``
   * - ``cg_read_error``
     - ``cp_phase``
     - ``descriptor``, ``ue_table``, ``group_validation``, ``group_generation``, ``noise``
     - ``top_fetch_error``
   * - ``cg_read_error``
     - ``cp_phase``
     - ``channel``
     - ``top_read_error_channel``
   * - ``cg_read_error``
     - ``cp_phase``
     - ``iq``
     - ``top_read_error_slow``
   * - ``cg_read_error``
     - ``cp_phase``
     - ``precode_channel``, ``precode_symbols``
     - ``top_precoder_read_error``
   * - ``cg_write_error``
     - ``cp_region``
     - ``llr``, ``report``
     - ``top_write_error``
   * - ``cg_write_error``
     - ``cp_region``
     - ``grid``
     - ``top_precoder_write_error``
   * - ``cg_write_error``
     - ``cp_region``
     - ``completion``
     - ``top_cpl_write_error``
   * - ``cg_cpl_ring``
     - ``cp_full``
     - ``full``
     - ``top_cpl_full``
   * - ``cg_cpl_ring``
     - ``cp_wrap``
     - ``wrap``
     - ``top_ring_wrap``
   * - ``cg_cpl_ring``
     - ``cp_doorbell``
     - ``alone``, ``back_to_back``
     - ``top_random_small_b``
   * - ``cg_cpl_ring``
     - ``x_full_doorbell``
     - ``full_x_back_to_back``
     - ``top_cpl_full``
   * - ``cg_cpl_ring``
     - ``x_full_doorbell``
     - ``full_x_alone``
     - ``top_ring_alone``
   * - ``cg_cpl_ring``
     - ``x_wrap_doorbell``
     - ``wrap_x_back_to_back``
     - ``top_ring_wrap``
   * - ``cg_cpl_ring``
     - ``x_wrap_doorbell``
     - ``wrap_x_alone``
     - ``top_ring_alone``
   * - ``cg_burst_cut``
     - ``cp_cut``
     - ``read_channel_page_end``, ``read_iq_page_end``, ``write_llr_page_end``
     - ``top_random_small_b``
   * - ``cg_burst_cut``
     - ``cp_cut``
     - ``read_symbols_page_end``, ``write_grid_page_end``, ``write_grid_16_beats``
     - ``top_precoder_grid_4k``
   * - ``cg_layer_stat``
     - ``cp_mode``
     - ``exact``, ``ssor``
     - ``top_random_ssor_a``
   * - ``cg_layer_stat``
     - ``cp_erased``
     - ``kept``, ``erased``
     - ``top_random_small_b``
   * - ``cg_layer_stat``
     - ``x_mode_erased``
     - ``exact_x_kept``, ``exact_x_erased``, ``ssor_x_kept``
     - ``top_random_ssor_a``
   * - ``cg_layer_stat``
     - ``x_mode_erased``
     - ``ssor_x_erased``
     - ``top_prb_mix``
   * - ``cg_ldl_limits``
     - ``cp_event``
     - ``pivot_floor_detect``
     - ``top_identical_columns``
   * - ``cg_ldl_limits``
     - ``cp_event``
     - ``pivot_unreliable``, ``gain_cap``
     - ``top_random_small_b``, ``top_random_ssor_a``
   * - ``cg_ldl_limits``
     - ``cp_event``
     - ``pivot_floor_precode``
     - ``top_prb_mix_precoder``
   * - ``cg_llr_saturation``
     - ``cp_modulation``
     - ``qpsk``, ``qam16``, ``qam64``, ``qam256``
     - ``top_random_small_b``
   * - ``cg_read_buffer``
     - ``cp_beats``
     - ``empty``, ``quarter``, ``half``, ``three_quarters``
     - ``top_prb_mix``, ``top_precoder_grid_4k``
   * - ``cg_read_buffer``
     - ``cp_beats``
     - ``almost_full``
     - ``top_precoder_mixed_ring``
   * - ``cg_read_buffer``
     - ``cp_beats``
     - ``full``
     - ``top_traffic_peak``, ``top_traffic_peak_precoder``
   * - ``cg_read_buffer``
     - ``cp_ids``
     - ``none``, ``some``
     - ``top_random_small_b``
   * - ``cg_read_buffer``
     - ``cp_ids``
     - ``many``
     - ``top_precoder_grid_4k``
   * - ``cg_read_buffer``
     - ``cp_ids``
     - ``all_32``
     - ``top_traffic_peak_precoder``
   * - ``cg_write_credit``
     - ``cp_outstanding``
     - ``none``, ``some``
     - ``top_random_small_b``
   * - ``cg_write_credit``
     - ``cp_outstanding``
     - ``many``
     - ``top_precoder_grid_4k``
   * - ``cg_write_credit``
     - ``cp_outstanding``
     - ``limit``
     - ``top_traffic_peak``
   * - ``cg_precode_credit``
     - ``cp_credits``
     - ``some``, ``all``
     - ``top_precoder_random``
   * - ``cg_precode_credit``
     - ``cp_credits``
     - ``exhausted``
     - ``top_traffic_peak_precoder``
   * - ``cg_reset_busy``
     - ``cp_unit``
     - ``jobq``, ``rd_dma``, ``tile``, ``ldl``, ``wr_dma``
     - ``top_reset_traffic``
   * - ``cg_reset_busy``
     - ``cp_unit``
     - ``seq``, ``cmac``, ``ssor``, ``demap``, ``sinr``
     - ``top_reset_busy``
   * - ``cg_reset_busy``
     - ``cp_unit``
     - ``prec``
     - ``top_reset_busy_precoder``
   * - ``cg_first_access``
     - ``cp_access``
     - ``read_first_cycle``, ``write_first_cycle``
     - ``top_reset_traffic``, ``top_cpl_write_error``
   * - ``cg_first_access``
     - ``cp_access``
     - ``read_later``, ``write_later``
     - every test, after the reset at its start
   * - ``cg_tp_ue``
     - ``cp_prbs``
     - ``n001``, ``n002``, ``n003``, ``n005``, ``n025``, ``n027``, ``n064``, ``n075``, ``n128``, ``n243``,
       ``n270``
     - ``top_tp_size_001`` to ``top_tp_size_270``, one size each
   * - ``cg_tp_ue``
     - ``cp_prbs``
     - ``other``
     - ``top_tp_erased_prbs_ssor``, ``top_tp_two_ues``, ``top_tp_random_a``
   * - ``cg_tp_ue``
     - ``cp_modulation``
     - ``pi2_bpsk``
     - ``top_tp_size_003``, ``top_tp_size_075``
   * - ``cg_tp_ue``
     - ``cp_modulation``
     - ``qpsk``, ``qam16``, ``qam64``, ``qam256``
     - ``top_tp_size_001``, ``top_tp_size_002``, ``top_tp_size_005``, ``top_tp_size_025``
   * - ``cg_tp_ue``
     - ``cp_mode``
     - ``exact``
     - ``top_tp_size_*``
   * - ``cg_tp_ue``
     - ``cp_mode``
     - ``ssor``
     - ``top_tp_erased_prbs_ssor``
   * - ``cg_tp_ue``
     - ``cp_erased``
     - ``none``
     - ``top_tp_size_*``
   * - ``cg_tp_ue``
     - ``cp_erased``
     - ``some``
     - ``top_tp_erased_prbs_ssor``
   * - ``cg_tp_ue``
     - ``cp_erased``
     - ``all``
     - ``top_tp_all_prbs_erased``
   * - ``cg_tp_job``
     - ``cp_tp_ues``
     - ``one``
     - ``top_tp_size_*``
   * - ``cg_tp_job``
     - ``cp_tp_ues``
     - ``two_or_more``
     - ``top_tp_two_ues``
   * - ``cg_tp_job``
     - ``cp_neighbours``
     - ``tp_only``
     - ``top_tp_size_*``
   * - ``cg_tp_job``
     - ``cp_neighbours``
     - ``beside_cp_ofdm``
     - ``top_tp_error_*``, in the clean job after the fault
   * - ``cg_tp_fault``
     - ``cp_fault``
     - ``read_before_last_tp_prb``
     - ``top_tp_error_before``
   * - ``cg_tp_fault``
     - ``cp_fault``
     - ``read_after_last_tp_prb``
     - ``top_tp_error_after``
   * - ``cg_tp_fault``
     - ``cp_fault``
     - ``scratch_read_pass1``
     - ``top_tp_error_scratch_read``
   * - ``cg_tp_fault``
     - ``cp_fault``
     - ``scratch_read_pass2``
     - ``top_tp_error_scratch_read_pass2``
   * - ``cg_tp_fault``
     - ``cp_fault``
     - ``scratch_write_phase1``
     - ``top_tp_error_scratch_write``
   * - ``cg_tp_fault``
     - ``cp_fault``
     - ``scratch_write_pass1``
     - ``top_tp_error_scratch_write_pass1``
   * - ``cg_tp_fault``
     - ``cp_fault``
     - ``reset_in_phase2``
     - ``top_tp_error_reset``
