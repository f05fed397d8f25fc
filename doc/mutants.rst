Mutants
=======

A mutant is a deliberate test bug: one line of a unit's RTL changed by a fixed operator, applied to a copy of
the repository and run against the tests that should catch it. The design itself never carries a mutant. Every
row lives in one table, ``dv/mutants/mutants.tsv``, which gives its unit, file and line, the old and the new text,
its class (control, data or checker) and the glob of the tests that must catch it. The table holds 108 rows: 56
on control lines, 48 on data lines and 4 checker rows.

A row is killed when one of its tests fails. A row that survives gets a new test or a proof by eqy that the
change is equivalent. At most two survivors may be waived, each with a written reason.

Drawing
-------

``dv/mutants/draw_mutants.py UNIT...`` draws a unit's share of rows, and a unit is drawn only once every test of
its own passes (``make test T='UNIT_*'``, known-fail tests failing as listed). It reads the committed files
``rtl/smo_UNIT*.sv``, leaving out packages, checkers and generated tables. The shared blocks (FIFO, register
slice, RAM wrappers, reset synchronizer) and ``smo_top`` are not drawn. smo_idft, its three helpers, smo_sinr_tp,
smo_wr_dma_tp and smo_stat_mux are units of one file each, so a draw of ``sinr`` or ``wr_dma`` does not read the
``_tp`` files.

Every line of a unit that one of the operators below can change is a candidate. A line is a control line when it
names a state, valid, ready, count, pointer or similar handshake or bookkeeping signal, and a data line otherwise.
The draw picks the unit's share of control and data lines with ``shuf`` fed by a fixed random source (the seed
string ``sotkamo-mimo-mutants`` with the unit and class appended), and then the operator and its position on the
line in the same way. Comments, assertions and declarations (including those of a named type with packed
dimensions, such as ``smo_fp32_t [7:0] x;``) are never drawn.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operator
     - Change
   * - ``negate-condition``
     - ``if (c)`` becomes ``if (!(c))``
   * - ``eq-to-ne``, ``ne-to-eq``
     - ``==`` and ``!=`` swapped
   * - ``lt-to-le``, ``le-to-lt``, ``gt-to-ge``, ``ge-to-gt``
     - A relational operator moved by one (a nonblocking ``<=`` is left alone)
   * - ``one-to-zero``
     - ``+ 1`` or ``- 1`` becomes ``+ 0`` or ``- 0``
   * - ``swap-and-or``
     - ``&`` and ``|``, or ``&&`` and ``||``, swapped
   * - ``flip-constant``
     - ``1'b0`` and ``1'b1``, or ``'0`` and ``'1``, swapped
   * - ``drop-term``
     - The last operand of a sum or logic expression removed
   * - ``drop-negation``
     - A ``!`` or ``~`` removed
   * - ``index-off-by-one``
     - ``[i]`` becomes ``[i + 1]``, a constant index moves by one

The first draw took 30 rows, 15 control and 15 data, across nine units. Each later unit
was drawn with its own share once its tests passed. The shares are fixed in the script, and the last column
counts the drawn rows of each unit, checker rows apart:

.. list-table::
   :header-rows: 1
   :widths: 16 16 14 54

   * - Unit
     - Share (control + data)
     - Rounds
     - Rows (control + data)
   * - ``jobq``
     - 3 + 1
     - 3
     - 7 + 3
   * - ``rd_dma``
     - 3 + 1
     - 2
     - 4 + 2
   * - ``tile``
     - 2 + 1
     - 2
     - 3 + 2
   * - ``cmac``
     - 1 + 2
     - 1
     - 1 + 2
   * - ``ldl``
     - 1 + 3
     - 3
     - 3 + 6
   * - ``seq``
     - 2 + 2
     - 5
     - 8 + 7
   * - ``demap``
     - 1 + 2
     - 2
     - 2 + 3
   * - ``sinr``
     - 1 + 1
     - 2
     - 3 + 2
   * - ``wr_dma``
     - 1 + 2
     - 2
     - 3 + 3
   * - ``ssor``
     - 2 + 2
     - 3
     - 4 + 5
   * - ``prec``
     - 2 + 2
     - 1
     - 2 + 2
   * - ``idft``
     - 2 + 1
     - 3
     - 6 + 3
   * - ``idft_rd``
     - 1 + 1
     - 2
     - 2 + 2
   * - ``idft_tw``
     - 1 + 1
     - 1
     - 1 + 1
   * - ``idft_phase``
     - 1 + 1
     - 1
     - 1 + 1
   * - ``sinr_tp``
     - 1 + 1
     - 2
     - 3 + 2
   * - ``wr_dma_tp``
     - 1 + 1
     - 1
     - 1 + 1
   * - ``stat_mux``
     - 1 + 1
     - 1
     - 2 + 1

When a unit's RTL changes after its draw, ``draw_mutants.py --round N UNIT`` draws it again. The seed string then
ends in ``-roundN``, lines that already carry a row are left out, and the table's header lists the unit as
``UNIT@N``. A round can be narrowed to the lines of a change: ``--changed-since COMMIT`` keeps the lines added or
rewritten since that commit, and ``--changed-in A..B`` keeps those that ``git blame`` gives to a commit of the
range. ``--share C+D`` replaces the unit's share, ``--tests GLOBS`` names narrower tests than the unit's glob, and
``--list`` prints the candidate lines after the filters without drawing. The rounds so far:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Rows
     - Round
   * - m01 to m30
     - First draw of ``cmac``, ``demap``, ``rd_dma``, ``tile``, ``jobq``, ``seq``, ``wr_dma``, ``ldl`` and ``sinr``
   * - m31 to m38
     - First draw of ``ssor`` and ``prec``. The line of m31 went when smo_ssor was rebuilt with one PRB context,
       and m50 was drawn on the new RTL in its place.
   * - m39 to m41, m63
     - Checker rows, written by hand (see below)
   * - m42 to m49
     - ``jobq@2`` and ``seq@2``, after the end-of-job command gained the job type and the BUILD register gained
       the release
   * - m51 to m62
     - ``seq@3``, ``ldl@2`` and ``ssor@2``, on the lines that the column shifts changed
   * - m64 to m76
     - Transform precoding's new units (``idft``, ``idft_rd``, ``idft_tw``, ``idft_phase``, ``sinr_tp``,
       ``wr_dma_tp``), each with its own share
   * - m77 to m88
     - The seven older units that transform precoding changed, with ``--changed-since 8e14882``, a share of
       ``1+1`` (one control line of ``ldl``, one data line of ``ssor``, as none of smo_ssor's changed lines is a
       control line) and each unit's transform-precoding tests (``jobq_*tp*``, ``rd_dma_*tp*``,
       ``tile_*phase2*``, ``demap_tp_mixed``, ``seq_tp_*``, ``ldl_*tp*``, ``ssor_tp_rows_aspen``)
   * - m89 to m101
     - The repairs to release 1.1, with ``--changed-in e8c6c07..HEAD`` and a share of ``2+1``: ``seq@5``,
       ``wr_dma@2``, ``sinr@2``, ``sinr_tp@2`` and ``stat_mux``. The sequencer had one changed line that an
       operator can take (m89). The rows name the narrowest tests that should catch them.
   * - m102 to m106
     - ``idft@2`` and ``idft_rd@2`` on a06d284, with ``--changed-in 31f87f1..HEAD``, the lines written since
       smo_idft's pipeline registers went in
   * - m107 to m109
     - ``idft@3``, with ``--changed-in e8c6c07..31f87f1``, the lines of smo_idft's repairs to release 1.1 (the TP
       scalar match on the job tag, and the end of a pass-1 panel that waits for the drain before it)

The rows of smo_idft and smo_idft_rd name the simulations of the unit testbench and leave out
``idft_planted_bugs``, which plants bugs of its own in further copies. The rows of smo_idft_phase run the twiddle
testbench, which holds the phase keeper.

Some changed lines carry no row. The repairs to release 1.1 in smo_rd_dma (in smo_rd_dma_plan, the scratch hold
and close states ``scr_hold`` and ``scr_close``, ``idft_rd_scr_req_ready``, the state choices on a failed phase-2
end-of-job and ``cur_failed_q``) were left out while that RTL was being changed, and have not been drawn since.
smo_jobq's repair changed only its checker, which is never drawn.

The table is committed before any run. Draws only add rows, and a row leaves the table only when it does not
build or its line is gone. When the line of a row is rewritten, the row moves to the line that now does the same
job, with the same operator. m09 sits on the slot-valid write of stage 1 of the read DMA's reorder buffer, and m22
on the write DMA's run word count, which is now formed from the registered command. m20 and m21 moved with the
sequencer's output context, and m28 followed its function into ``smo_ldl_pkg.sv``, although packages are not
drawn. m65 stays on the command ready of smo_idft, whose scalar match now also compares the job tag.

Checker rows
------------

A row of class ``checker`` shows that a checker assertion fires. It is written by hand rather than drawn, and it
changes either the stimulus of a testbench or one line of a copy of the RTL. ``dv/mutants/checker_rows.tsv``
gives for each such row a text that the log of a failing test must hold, so the row is killed only by the check it
names and not by any other failure of the test. The same log must also hold the testbench's own ``TEST FAILED``
line, which shows that the testbench counted the check and did not leave the failure to the runner's scan of the
error line (see ``dv/tests/README.rst``).

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Row
     - Check
     - Deliberate bug, in a copy
   * - m39
     - smo_wr_dma_chk ``a_grid_first``
     - the write DMA testbench sets ``first`` on the second beat of each grid burst instead of the first
   * - m40
     - smo_tb_axi_chk ``a_aw_len`` (bursts over 16 beats)
     - smo_prec_grid cuts grid bursts at 24 beats instead of 16
   * - m41
     - smo_tb_axi_chk ``a_aw_page`` (bursts across 4 KiB)
     - smo_wr_dma_out writes an LLR run that crosses 4 KiB as one burst
   * - m63
     - smo_seq_chk ``a_array_busy``
     - smo_seq_issue sets ``seq_jobq_array_busy`` on ``MARK`` operations too

Running
-------

``make mutants`` runs ``dv/mutants/run_mutants.py``. It first lints each drawn unit, the units side by side, and
runs every named test on an unchanged copy, because a test that fails without the mutant cannot kill it. When
``make test`` has just run every listed test on the same commit, with nothing changed or untracked in the
checkout, as in ``make ci``, its results stand for these test runs. ``make test`` writes them to
``build/tests/results.txt`` headed by the commit, and any other run of the runner (a pattern, a seed, a changed
checkout) heads the file ``none``, so the baseline runs its own tests.

Then each row is run in a copy of its own. The script extracts the committed tree into ``build/mutants/ID/``, puts
the new text on the line (on the nearest copy of the old text if the line has moved), and lints the unit's top
module with Verilator from the uplink file list. A mutant that does not lint is a build error. Otherwise the row's
test glob runs in the copy through the project's test runner, two tests at a time, and stops at the first failing
test (``--stop-on-fail``), because that failure already kills the row. A checker row runs its whole glob instead,
since only its named check kills it, and a time-out never stops a glob. ``-j`` (half the cores by default) sets
how many rows run at once. With the results of ``make test`` at hand, the rows whose tests took longest there
start first, and the copy of a drawn row starts its shortest tests first, so that a row killed by a short test
stops before its long tests start. Each row ends with one of these results:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Meaning
   * - killed
     - A test failed by its own checks, an assertion or its cycle watchdog
   * - survived
     - Every test passed
   * - timeout
     - A test ran out of wall-clock time, which is no kill
   * - build-error
     - The mutated design does not lint, which is no kill, and the row is removed from the table
   * - not-run
     - The line is gone, the test fails without the mutant, or a test of the run could not start its program

A test could not start its program when the runner reports it so (``not run: could not start``, see
``dv/tests/README.rst``), or when it exits 126 or 127 or its log holds the shell's or Python's words for it
(``Text file busy``, ``command not found``, ``No such file or directory`` for the program, a library that does not
load). One such test, a known-fail test included, makes the whole run not-run, even beside a failing test. The
fault that kept one program from starting (two tests building one path, for example) can just as well hand another
test a half-written program and fake a kill. The baseline is judged by the same rule. ``mutants_judge_selftest``
(``make test T=mutants_judge_selftest``) checks these verdicts, and the runner's, on start failures that the shell
and Python make for real.

The script writes ``build/mutants/results.tsv`` and the logs of the failing tests, and closes with ``N passed, N
failed``, in which only killed rows and survivors proved equivalent pass. A survivor is proved equivalent when
``dv/mutants/proved_equivalent.tsv`` lists it with the command of its eqy proof. ``make formal`` runs every one of
those commands (``dv/mutants/run_equivalence_proofs.py``, see :doc:`formal`), so a row whose proof stops passing
fails the build. No test can tell such a row from the design, so ``make mutants`` builds and lints it but skips its
tests, which for the proved rows of smo_ldl, smo_seq and smo_jobq take up to six minutes each.
``python3 dv/mutants/run_mutants.py --simulate-proved`` runs them as well.

A survivor that is neither killed nor proved is waived. It is listed in ``dv/mutants/waived.tsv`` and in
:doc:`known_issues`, each with its reason, and counted apart as a known-fail test is: neither passed nor failed.
The run fails with more than two waived rows, with a waiver that has no reason, or with a row that is both proved
and waived. The summary counts the proved and the waived survivors separately.

Note that the build check is a Verilator lint, so a change that only the simulator refuses would count as a kill.
The reason printed for every kill names the failing check, and each reason in the table below was read.

Results
-------

The figure of record is ``make mutants`` in ``.ci/run`` on cd48e9d: ``106 passed, 0 failed`` (90 killed, 16
proved equivalent, 2 waived), in 123 s of wall time, of which the rows took 117 s at ``-j 4``. The verdicts of the
table below add up to the same.

For a killed row the table names the test and the first failing check of the run recorded for it. A row runs two
of its tests at once, so another test of its glob can fail first in another run.

Survivors
---------

Two rows survived their first run and are now killed by tests that were extended for them.

* m89 holds an end-of-job item while the other slot's PRB is applied and lets it pass beside its own slot's. The
  early-end tests of the sequencer now hold two end-of-job items back until the other slot's next PRB is at the
  apply (:doc:`units/seq`), and ``seq_early_end_holly`` hangs on the fault.
* m101 starts smo_stat_mux's pick on smo_ssor, which delays smo_ldl's first statistic after reset by a cycle.
  ``seq_stat_mux_poplar`` now times every statistic as well as checking values and order.

Sixteen survivors are proved equivalent with eqy, each with a control row that the same job must refute. Each
row's reason is given in ``dv/mutants/proved_equivalent.tsv`` and the proofs in :doc:`formal`. The changes fall
into a few kinds:

* a reset value of a register that is loaded before it is read (m14, m68, m80, m92 and m104), or a request
  register loaded with ones before its fields are set, whose reader never takes those fields from the one request
  that leaves them (m105)
* a part select widened by one bit at the top, which the assignment drops again (m51, m71, m76 and m79)
* an extra pass of a loop that writes out of range, which does nothing (m20, m53 and m56)
* a term or bound that cannot matter: the grant's valid term in smo_jobq (m42), and the bound of a saturation
  moved to the value that the saturation returns anyway (m84)
* an argument that folds away, as ``begin_step`` reads ``pre`` only together with ``pass2``, which the call of
  m108 sets to 0, so both copies elaborate to the same netlist

Two survivors are waived, m78 and m86, which is the most that ``make mutants`` allows, so a further survivor
needs a test or a proof. Both change a reset value and are equivalent by reading, but neither has a proof.
m78 sits in front of the job queue's UE record RAM, whose write data eqy compares in every cycle while the RAM
is boxed, and the RAM's macro model does not elaborate in eqy's frontend. m86 only delays smo_seq's array grant
in the first cycles after reset, when smo_idft cannot yet be busy, and eqy on smo_seq, where that busy flag is a
free input, finds a difference. :doc:`known_issues` gives both with the limits of the proofs.

Rows
----

.. list-table::
   :header-rows: 1
   :widths: 8 10 12 12 58

   * - Row
     - Unit
     - Class
     - Result
     - Caught by
   * - m01
     - cmac
     - control
     - killed
     - ``cmac_modes_birch``, wrong value (apply row 0)
   * - m02
     - cmac
     - data
     - killed
     - ``cmac_modes_birch``, wrong value (white col 0)
   * - m03
     - cmac
     - data
     - killed
     - ``cmac_modes_birch``, unexpected whitening result
   * - m04
     - demap
     - control
     - killed
     - ``demap_sweep``, its checks or assertions
   * - m05
     - demap
     - data
     - killed
     - ``demap_sweep``, its checks or assertions
   * - m06
     - demap
     - data
     - killed
     - ``demap_random``, data mismatches
   * - m07
     - rd_dma
     - control
     - killed
     - ``rd_dma_reset_owl``, early end-of-job of job 7 without a read error
   * - m08
     - rd_dma
     - control
     - killed
     - ``rd_dma_directed_pages``, its checks or assertions
   * - m09
     - rd_dma
     - control
     - killed
     - ``rd_dma_directed_pages``, ``a_rob_held`` (rewritten line)
   * - m10
     - rd_dma
     - data
     - killed
     - ``rd_dma_directed_pages``, AR attributes
   * - m11
     - tile
     - control
     - killed
     - ``tile_full_rate_swift``, its checks or assertions
   * - m12
     - tile
     - control
     - killed
     - ``tile_random_heron``, wrong IQ data (RE 0 word 1)
   * - m13
     - tile
     - data
     - killed
     - ``tile_reset_no_first_egret``, channel exponent 0 expected 12
   * - m14
     - jobq
     - control
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``
   * - m15
     - jobq
     - control
     - killed
     - ``jobq_regs_alder``, register 0x01c reads 0x00000000, expected 0x00000005
   * - m16
     - jobq
     - control
     - killed
     - ``jobq_regs_alder``, register 0x00c reads 0x00000000, expected 0x00000001
   * - m17
     - jobq
     - data
     - killed
     - ``jobq_rules_alder``, job 28: unexpected control read kind 3
   * - m18
     - seq
     - control
     - killed
     - ``seq_random_rowan``, SMO_CMAC_GRAM operation 8 of 32 with first 0 last 1
   * - m19
     - seq
     - control
     - killed
     - ``seq_full_rate_alder``, SMO_CMAC_WHITEN operation with first 1 last 0
   * - m20
     - seq
     - data
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``, also killed by ``seq_verilator`` (see :doc:`known_issues`)
   * - m21
     - seq
     - data
     - killed
     - ``seq_random_rowan``, wrong value (PRB 1 sym 0 re 0 item)
   * - m22
     - wr_dma
     - control
     - killed
     - ``wr_dma_random``, cycle watchdog (rewritten line)
   * - m23
     - wr_dma
     - data
     - killed
     - ``wr_dma_split_4k``, cycle watchdog
   * - m24
     - wr_dma
     - data
     - killed
     - ``wr_dma_split_4k``, data mismatches
   * - m25
     - ldl
     - control
     - killed
     - ``ldl_seed1``, its checks or assertions
   * - m26
     - ldl
     - data
     - killed
     - ``ldl_seed1``, wrong value (scalar service)
   * - m27
     - ldl
     - data
     - killed
     - ``ldl_seed1``, wrong value (scalar service)
   * - m28
     - ldl
     - data
     - killed
     - ``ldl_seed2``, wrong value (statistic of layer 2)
   * - m29
     - sinr
     - control
     - killed
     - ``sinr_directed_oak``, its checks or assertions
   * - m30
     - sinr
     - data
     - killed
     - ``sinr_directed_oak``, wrong value (job 0 record)
   * - m32
     - ssor
     - control
     - killed
     - ``ssor_directed_birch``, wrong value (statistic of layer 0)
   * - m33
     - ssor
     - data
     - killed
     - ``ssor_directed_birch``, wrong value (statistic of layer 0)
   * - m34
     - ssor
     - data
     - killed
     - ``ssor_directed_birch``, exit code 1
   * - m35
     - prec
     - control
     - killed
     - ``prec_random_aspen``, exit code 1
   * - m36
     - prec
     - control
     - killed
     - ``prec_random_aspen``, exit code 1
   * - m37
     - prec
     - data
     - killed
     - ``prec_random_aspen``, wrong value (scale of PRB 0)
   * - m38
     - prec
     - data
     - killed
     - ``prec_random_aspen``, wrong value (scale of PRB 0)
   * - m39
     - wr_dma
     - checker
     - killed
     - ``wr_dma_prec``, ``a_grid_first``
   * - m40
     - prec
     - checker
     - killed
     - ``top_precoder_smoke``, smo_tb_axi_chk ``a_aw_len`` (also smo_prec_chk and smo_wr_dma_chk)
   * - m41
     - wr_dma
     - checker
     - killed
     - ``top_random_small_a``, smo_tb_axi_chk ``a_aw_page`` (also smo_wr_dma_chk ``a_aw_4k``)
   * - m42
     - jobq
     - control
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``
   * - m43
     - jobq
     - control
     - killed
     - ``jobq_regs_alder``, irq high with no cause enabled
   * - m44
     - jobq
     - control
     - killed
     - ``jobq_rules_alder``, only 7 of 8 jobs completed
   * - m45
     - jobq
     - data
     - killed
     - ``jobq_regs_alder``, cycle watchdog
   * - m46
     - seq
     - control
     - killed
     - ``seq_full_rate_alder``, ``WSCALE`` operation with first 0 last 1
   * - m47
     - seq
     - control
     - killed
     - ``seq_full_rate_alder``, Gram sent to one weight unit while the other holds a PRB
   * - m48
     - seq
     - data
     - killed
     - ``seq_errors_aspen``, cycle watchdog
   * - m49
     - seq
     - data
     - killed
     - ``seq_random_rowan``, wrong value (PRB 0 sym 0 re 0 item 0)
   * - m50
     - ssor
     - control
     - killed
     - ``ssor_random_rowan``, wrong value (row 0 of M)
   * - m51
     - seq
     - control
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``
   * - m52
     - seq
     - control
     - killed
     - ``seq_full_rate_alder``, wrong value (Gram (0,0) of PRB 0)
   * - m53
     - seq
     - data
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``
   * - m54
     - seq
     - data
     - killed
     - ``seq_full_rate_alder``, wrong value (Gram (0,0) of PRB 0)
   * - m55
     - ldl
     - control
     - killed
     - ``ldl_seed1``, wrong value (row 3 of PRB 300)
   * - m56
     - ldl
     - data
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``
   * - m57
     - ldl
     - data
     - killed
     - ``ldl_seed1``, unknown exponent and values (row 0 of PRB 300)
   * - m58
     - ldl
     - data
     - killed
     - ``ldl_seed1``, wrong value (row 0 of PRB 300)
   * - m59
     - ssor
     - control
     - killed
     - ``ssor_directed_birch``, wrong value (statistic of layer 0)
   * - m60
     - ssor
     - control
     - killed
     - ``ssor_random_rowan``, wrong value (statistic of layer 0)
   * - m61
     - ssor
     - data
     - killed
     - ``ssor_directed_birch``, wrong value (exponent of row 0)
   * - m62
     - ssor
     - data
     - killed
     - ``ssor_directed_birch``, ``a_sum_fits``
   * - m63
     - seq
     - checker
     - killed
     - ``seq_random_rowan``, ``a_array_busy`` and the testbench's ``TEST FAILED``
   * - m64
     - idft
     - control
     - killed
     - ``idft_all_sizes_birch``, cycle watchdog (job not done)
   * - m65
     - idft
     - control
     - killed
     - ``idft_all_sizes_full_scale_fir``, cycle watchdog (job not done)
   * - m66
     - idft
     - data
     - killed
     - ``idft_all_sizes_full_scale_fir``, sample flag ``tp_odd`` does not match the sample's index n
   * - m67
     - idft_rd
     - control
     - killed
     - ``idft_all_sizes_full_scale_fir``, smo_idft_chk, scratch read before the phase-1 writes have their responses
   * - m68
     - idft_rd
     - data
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``
   * - m69
     - idft_tw
     - control
     - killed
     - ``idft_tw_sweep_small_birch``, wrong tag (tag 1, expected 0)
   * - m70
     - idft_tw
     - data
     - killed
     - ``idft_tw_named_spec``, wrong twiddle (M 3240, lane 0)
   * - m71
     - idft_phase
     - control
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``
   * - m72
     - idft_phase
     - data
     - killed
     - ``idft_tw_named_spec``, wrong phase (M 3240, lane 3)
   * - m73
     - sinr_tp
     - control
     - killed
     - ``sinr_tp_directed_aspen``, cycle watchdog
   * - m74
     - sinr_tp
     - data
     - killed
     - ``sinr_tp_directed_aspen``, cycle watchdog
   * - m75
     - wr_dma_tp
     - control
     - killed
     - ``wr_dma_tp_random``, smo_wr_dma_chk ``a_aw_len``
   * - m76
     - wr_dma_tp
     - data
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``
   * - m77
     - jobq
     - control
     - killed
     - ``jobq_tp_rules_precoder_rowan``, PRB command differs from the model (job 1 command 1)
   * - m78
     - jobq
     - data
     - waived
     - equivalent by reading, no proof (``dv/mutants/waived.tsv``)
   * - m79
     - rd_dma
     - control
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``
   * - m80
     - rd_dma
     - data
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``
   * - m81
     - tile
     - control
     - killed
     - ``tile_phase2_full_rate_kite``, wrong word read (word 16)
   * - m82
     - tile
     - data
     - killed
     - ``tile_phase2_full_rate_kite``, unknown IQ data (RE 0 word 0)
   * - m83
     - demap
     - control
     - killed
     - ``demap_tp_mixed``, smo_demap_chk ``a_llr_bytes`` and LLR mismatches
   * - m84
     - demap
     - data
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``
   * - m85
     - seq
     - control
     - killed
     - ``seq_tp_errors_gorse``, go item with cancel 0 (job 1), also smo_seq_chk
   * - m86
     - seq
     - data
     - waived
     - equivalent by reading, no proof (``dv/mutants/waived.tsv``)
   * - m87
     - ldl
     - control
     - killed
     - ``ldl_precoder_tp_rows``, wrong value (row 0 of PRB 204)
   * - m88
     - ssor
     - data
     - killed
     - ``ssor_tp_rows_aspen``, wrong value (statistic of layer 0)
   * - m89
     - seq
     - control
     - killed
     - ``seq_early_end_holly``, cycle watchdog (after the test was extended, see above)
   * - m90
     - wr_dma
     - control
     - killed
     - ``wr_dma_aw_stall_random``, cycle watchdog
   * - m91
     - wr_dma
     - control
     - killed
     - ``wr_dma_aw_stall``, cycle watchdog
   * - m92
     - wr_dma
     - data
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``
   * - m93
     - sinr
     - control
     - killed
     - ``sinr_directed_oak``, wrong value (job 0 record 0)
   * - m94
     - sinr
     - control
     - killed
     - ``sinr_directed_oak``, wrong value (job 0 record 0)
   * - m95
     - sinr
     - data
     - killed
     - ``sinr_directed_oak``, wrong report (job 1 reported on slot 0)
   * - m96
     - sinr_tp
     - control
     - killed
     - ``sinr_tp_directed_aspen``, wrong job tag of a TP scalar item (job 1), also smo_sinr_tp_chk ``a_item_tag``
   * - m97
     - sinr_tp
     - control
     - killed
     - ``sinr_tp_directed_aspen``, smo_sinr_tp_chk ``a_item_tag``, then a wrong job tag of a TP scalar item (job 0)
   * - m98
     - sinr_tp
     - data
     - killed
     - ``sinr_tp_directed_aspen``, smo_sinr_tp_chk ``a_item_tag``, then a wrong job tag of a TP scalar item (job 0)
   * - m99
     - stat_mux
     - control
     - killed
     - ``seq_stat_mux_poplar``, cycle watchdog
   * - m100
     - stat_mux
     - control
     - killed
     - ``seq_stat_mux_poplar``, smo_stat_mux_chk ``a_one_source`` and a statistic out of order
   * - m101
     - stat_mux
     - data
     - killed
     - ``seq_stat_mux_poplar``, a statistic of smo_ldl one cycle late (after the test was extended, see above)
   * - m102
     - idft
     - control
     - killed
     - ``idft_all_sizes_full_scale_fir``, wrong pass-1 beat (N = 6, w(0, 0))
   * - m103
     - idft
     - control
     - killed
     - ``idft_all_sizes_full_scale_fir``, wrong pass-1 beat (N = 6, w(0, 0))
   * - m104
     - idft
     - data
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``
   * - m105
     - idft_rd
     - control
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``
   * - m106
     - idft_rd
     - data
     - killed
     - ``idft_all_sizes_full_scale_fir``, wrong sample (N = 1, x(0) = (0, 0))
   * - m107
     - idft
     - control
     - killed
     - ``idft_all_sizes_birch``, wrong pass-1 beat (N = 6, w(0, 0))
   * - m108
     - idft
     - control
     - proved equivalent
     - eqy proof in ``dv/mutants/proved_equivalent.tsv``
   * - m109
     - idft
     - data
     - killed
     - ``idft_all_sizes_full_scale_fir``, cycle watchdog (job not done)
