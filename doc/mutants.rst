Mutants
=======

A mutant is a deliberate test bug: one line of a unit's RTL changed by a fixed operator, applied to a copy of
the repository and run against the test that should catch it. The design itself never carries a mutant. We
keep them across the units in ``dv/mutants/mutants.tsv``: 30 were drawn at first, the shares of the SSOR unit
and smo_prec were added when their own tests first passed, transform precoding added 25 on its new units and
on the lines it changed, the repairs to release 1.1 added 13 on the lines they changed, and the pipeline
registers and later rework of smo_idft added 8. The table now holds 108 rows. A mutant is killed when its test fails, and every survivor needs either a new test or a proof that the
change is equivalent.

Drawing
-------

``dv/mutants/draw_mutants.py UNIT...`` draws the share of a unit once, and only after running
``make test T='UNIT_*'`` and seeing every test of the unit pass. It reads the files ``rtl/smo_UNIT*.sv`` as
committed, leaving out packages, checkers and generated tables. The shared blocks (FIFO, register slice, RAM
wrappers, reset synchronizer) and ``smo_top`` are not drawn.

Each line of a unit that one of the operators below can change is a candidate. A line is a control line when it
names a state, valid, ready, count, pointer or similar handshake or bookkeeping signal, and a data line otherwise.
The draw picks the unit's share of control and data lines with ``shuf`` fed by a fixed random source (the seed
string ``sotkamo-mimo-mutants`` with the unit and class appended), then picks the operator and position on the
line the same way. Declarations, comments and assertions are never drawn.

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

The shares of the first draw add up to 15 control and 15 data mutants, and the SSOR and smo_prec shares add two
of each. The units of phase 2 and the two ``_tp`` files added 7 control and 6 data rows, and the later rounds for
transform precoding 6 and 6. Every unit has a testbench of its own, and a unit's rows name its own tests.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Unit
     - Control
     - Data
     - Drawn
   * - ``jobq``
     - 3
     - 1
     - yes, three times
   * - ``rd_dma``
     - 3
     - 1
     - yes, twice
   * - ``tile``
     - 2
     - 1
     - yes, twice
   * - ``cmac``
     - 1
     - 2
     - yes
   * - ``ldl``
     - 1
     - 3
     - yes, three times
   * - ``seq``
     - 2
     - 2
     - yes, five times
   * - ``demap``
     - 1
     - 2
     - yes, twice
   * - ``sinr``
     - 1
     - 1
     - yes, twice
   * - ``wr_dma``
     - 1
     - 2
     - yes, twice
   * - ``ssor``
     - 2
     - 2
     - yes, later, three times
   * - ``prec``
     - 2
     - 2
     - yes, later
   * - ``idft``
     - 2
     - 1
     - yes, three times
   * - ``idft_rd``
     - 1
     - 1
     - yes, twice
   * - ``idft_tw``
     - 1
     - 1
     - yes
   * - ``idft_phase``
     - 1
     - 1
     - yes
   * - ``sinr_tp``
     - 1
     - 1
     - yes, twice
   * - ``wr_dma_tp``
     - 1
     - 1
     - yes
   * - ``stat_mux``
     - 1
     - 1
     - yes, on its changed lines

The table is committed before any run. Later draws only add rows, and a row leaves the table only when it does
not build or its line is gone. When a unit's RTL changes after its draw, ``draw_mutants.py --round N UNIT`` draws
the unit's share again. The seed string then ends in ``-roundN``, lines that already carry a row are left out, and
the header lists the unit as ``UNIT@N``. The job queue and the sequencer have a second round (m42 to m49), drawn
after the end-of-job command gained the job type and BUILD the release. The sequencer, smo_ldl and smo_ssor were
drawn once more (m51 to m62) on the lines that the column shifts changed.

Transform precoding gave rows m64 to m88. The four files of phase 2 (smo_idft, smo_idft_rd, smo_idft_tw and
smo_idft_phase) and the new files of the report unit and the write DMA (smo_sinr_tp and smo_wr_dma_tp) are units of
one file each, with shares of their own. Later draws of ``sinr`` and ``wr_dma`` therefore no longer read the
``_tp`` files. The seven older units that transform precoding changed were drawn again with ``--changed-since
8e14882``, which keeps only the lines added or rewritten since that commit. To keep ``make mutants`` short, these
rounds take a share given with ``--share`` instead of the unit's own: one control and one data line each, and a
single line for smo_ldl (control) and smo_ssor (data, as none of its changed lines is a control line). Their rows
name the unit's transform-precoding tests, given with ``--tests`` (``jobq_*tp*``, ``rd_dma_*tp*``,
``tile_*phase2*``, ``demap_tp_mixed``, ``seq_tp_*``, ``ldl_*tp*`` and ``ssor_tp_rows_aspen``). The rows of the
new units name their testbench's simulations. Those of smo_idft and smo_idft_rd leave out ``idft_planted_bugs``,
which plants bugs of its own in further copies, and the rows of smo_idft_phase run the twiddle testbench, which
holds the phase keeper.
Before each draw, the six new units ran the same tests as their rows, and the seven older units their whole glob
(``UNIT_*``). Every test passed, apart from the two known-fail tests of smo_ldl, which failed as listed.

The repairs to release 1.1 gave rows m89 to m101. ``--changed-in A..B`` keeps the lines at HEAD that ``git blame``
gives to a commit of the range, and ``--list`` prints a unit's candidate lines after the filters without drawing.
The rows were drawn with ``--changed-in e8c6c07..HEAD``, from release 1.1 to the repaired tree, which gives the
same lines as ``--changed-since e8c6c07`` in every unit the repairs touched. Each round took two control lines and
one data line: the sequencer (round 5), the write DMA, smo_sinr and smo_sinr_tp (round 2), and smo_stat_mux, a unit
of its own from this draw on (round 1). The sequencer's only changed line that an operator can take is the
end-of-job gate that now waits for the whitening factors, so it gave one row (m89). The write DMA's changed lines
all lie in its packer. The rows name the narrowest tests that should catch them: ``seq_early_end_*`` (which
matches ``seq_early_end_holly`` alone), ``wr_dma_aw_stall*``, ``sinr_directed_oak`` with
``sinr_backpressure_wren``, ``sinr_tp_directed_aspen`` with ``sinr_tp_random_alder``, and ``seq_stat_mux_*``.
Before each draw the unit's whole glob passed (``seq_*`` 32 tests, ``wr_dma_*`` 30, ``sinr_*`` 17, ``sinr_tp_*``
10 and ``seq_stat_mux_*`` 1, with ``JOBS=2``).

smo_idft, smo_rd_dma and smo_jobq were left out of this draw while their RTL was being changed. smo_idft's
repaired lines were drawn later (below). smo_rd_dma's carry no row yet: in smo_rd_dma_plan they are the scratch
hold and close states (``scr_hold``, ``scr_close``, ``idft_rd_scr_req_ready``), the state choices on a failed
phase-2 end-of-job and ``cur_failed_q``. smo_jobq's repair changed only its checker, which is never drawn.

smo_idft's pipeline registers and the rework of its step ends and panel turns gave rows m102 to m109, drawn on
the merged tree a06d284. Rows m102 to m106 come from ``--round 2 --changed-in 31f87f1..HEAD``, which keeps the
lines written since the pipeline registers went in (255 candidate lines in smo_idft and 19 in smo_idft_rd), with
each unit's own share: two control lines and one data line in smo_idft, one of each in smo_idft_rd. smo_idft_tw
and smo_idft_phase have no changed lines. Rows m107 to m109 come from ``--round 3 --changed-in e8c6c07..31f87f1``
with smo_idft's share, and so cover the lines of its repairs to release 1.1 (the TP scalar match on the job tag
and the end of a pass-1 panel that waits for the drain before it). All eight rows name the 22 simulations of the
unit testbench, given with ``--tests``, and leave out ``idft_planted_bugs`` as before. Before the draw
``make test T='idft_*' JOBS=2`` gave 28 passed, with ``idft_planted_bug_group_wait`` failing as listed.

When the line of a row is rewritten, the row is moved to the line that now does the same job, with the same
operator. Rows m20 and m21 moved this way when the sequencer's output context changed, and rows m09 (read DMA)
and m22 (write DMA), which had left the table when the read DMA's pointer lookup got a pipeline stage and the write
DMA's command was registered, are back on the rewritten lines: m09 on the slot-valid write of stage 1 of the
reorder buffer, m22 on the run word count now formed from the registered command. Row m65 stays on the command
ready of smo_idft, whose scalar match now also compares the job tag. Before the SSOR draw the filter of declarations was widened to cover a named type with packed
dimensions (such as ``smo_fp32_t [7:0] x;``), after a dry run of that draw had picked one. The rows drawn
before are unchanged.

Checker rows
------------

A row of class ``checker`` shows that a checker assertion fires. It is written by hand rather than drawn, and it
changes either the stimulus of a testbench or one line of a copy of the RTL. ``dv/mutants/checker_rows.tsv``
gives for each such row a text that the log of a failing test must hold, so the row is killed only by the check it
names and not by any other failure of the test. The same log must also hold the testbench's own ``TEST FAILED``
line. The test runner fails a test on the check's error line alone, so the verdict line shows that the testbench
counted the check (see ``dv/tests/README.rst``).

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

``make mutants`` runs ``dv/mutants/run_mutants.py``. It first lints each drawn unit and runs every named test
on an unchanged copy, because a test that fails without the mutant cannot kill it. When ``make test`` has just
run every listed test on the same commit, with nothing changed or untracked in the checkout, as in ``make ci``,
those results stand for the baseline's test runs. ``make test`` writes them to ``build/tests/results.txt``
headed by the commit, and any other run of the runner (a pattern, a seed, a changed checkout) heads the file
``none``, so the baseline runs its own tests. The lint of each unit is always run again, the units side by side.
With those results the rows start in the order of the seconds their named tests took in ``make test``, longest
first, and the runner in each copy starts the longest of its tests first by the same seconds, so that the rows
that survive and run their whole glob are not the last to start. Then for each row it extracts
the committed tree into ``build/mutants/ID/``, puts the new text on the line (on the nearest copy of the old text
if the line has moved), and lints the unit's top module with Verilator, from the uplink file list. A mutant that
does not lint is a build error. Otherwise the named test glob runs in the copy through the project's test runner,
which stops the glob at its first failing test (``--stop-on-fail``), because that failure already kills the row.
A time-out does not stop it, and a checker row runs its whole glob, since only its named check kills it. The
result is one of:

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
     - The mutated design does not lint, which is no kill; the row is removed from the table
   * - not-run
     - The line is gone, the test fails without the mutant, or a test of the run could not start its program

A test could not start its program when the runner reports it so (``not run: could not start``, see
``dv/tests/README.rst``), or when it exits 126 or 127 or its log holds the shell's or Python's words for it
(``Text file busy``, ``command not found``, ``No such file or directory`` for the program, a library that does not
load). One such test, a known-fail test included, makes the whole run not-run, even beside a failing test, because
the fault that kept one program from starting (two tests building one path, for example) can just as well hand
another test a half-written program and fake a kill. The baseline is judged by the same rule.
``mutants_judge_selftest`` (``make test T=mutants_judge_selftest``) checks these verdicts, and the runner's, on
start failures that the shell and Python make for real.

The script writes ``build/mutants/results.tsv`` and the logs of the failing tests, and closes with
``N passed, N failed``, in which only killed mutants and survivors proved equivalent pass. A survivor is proved
equivalent when ``dv/mutants/proved_equivalent.tsv`` lists it with the command of its eqy proof. ``make formal``
runs every one of those commands (``dv/mutants/run_equivalence_proofs.py``, see :doc:`formal`), so a row whose
proof stops passing fails the build. No test can tell such a row from the design, so ``make mutants`` builds and
lints it but does not run its tests, which for the proved rows of smo_ldl, smo_seq and smo_jobq took up to six
minutes each. ``python3 dv/mutants/run_mutants.py --simulate-proved`` runs them as well. A survivor that is neither killed nor proved is waived. It is listed in
``dv/mutants/waived.tsv`` and in :doc:`known_issues`, each with its reason, and counted apart, as a known-fail
test is: neither passed nor failed. At most two may be waived, and the run fails with more. The summary counts
the survivors proved equivalent and the waived ones separately. Note that the build check is a Verilator lint, so
a change that only the simulator refuses would be counted as a kill. The reason printed for every kill names the
failing check, and for the rows below each reason was read.

Results
-------

The 30 rows of the first draw were all run: 28 were killed and 2 survived as equivalent changes, m14 and m20,
which are now proved equivalent. The SSOR rows m31 to m34 were run with
``python3 dv/mutants/run_mutants.py m31 m32 m33 m34``: three were killed by ``ssor_directed_birch`` and m31 survived as a change that by reading was equivalent. The smo_prec rows m35 to m38 were drawn once its
own tests passed, and ``python3 dv/mutants/run_mutants.py m35 m36 m37 m38`` killed all four with
``prec_random_aspen``. Rows m09 and m22 on their rewritten lines, the checker rows m39 to m41 and the
second round m42 to m49 were run with ``python3 dv/mutants/run_mutants.py -j 2`` and the row ids, through the
environment that ``make mutants`` sets: twelve were killed and m42 survived (see below). The rows of units
changed since the first run are run again by every ``make mutants``, and its summary, not this table, is the
current result. smo_ssor was rebuilt with one PRB context after its rows were drawn. The line of m31 is gone, so
that row left the table, and m50 was drawn on the new RTL to keep the unit's share. m32, m33, m34 and m50 were run
on the rebuilt unit with ``python3 dv/mutants/run_mutants.py m32 m33 m34 m50``, and all four were killed.

The rows m51 to m62 on the lines of the column shifts were run with ``python3 dv/mutants/run_mutants.py -j 2`` and
the row ids: nine were killed and three survived, m51, m53 and m56. The smo_ldl testbench then gained a directed
case in which rows peak in the imaginary part of the last used column, the part that m57 drops. m57 had been
killed on the first PRB of eight layers, where it reads a layer flag out of range and sends unknown values. With
the new case, ``python3 dv/mutants/run_mutants.py -j 1 m57 m25 m55 m58 m56`` killed m25, m55, m57 and m58 with
``ldl_seed1`` and m56 survived.

Once a checker row also needed the ``TEST FAILED`` line, the checker rows m39 to m41 and the new row m63 were run
with ``python3 dv/mutants/run_mutants.py -j 2 m39 m40 m41 m63``, through the environment that ``make mutants``
sets, and all four were killed. The fault of m63 is seen by ``a_array_busy`` alone. On the commit before the
checkers counted their failures, the same fault in a scratch copy left ``seq_random_rowan`` printing
``TEST PASSED`` beside eight failures of that assertion, and only the runner failed the test.

The 25 rows of transform precoding, m64 to m88, were run on the commit that drew them with
``python3 dv/mutants/run_mutants.py -j 2`` and the row ids, through the environment that ``make mutants`` sets.
17 were killed and eight survived: m68, m71, m76, m78, m79, m80, m84 and m86. Three of the survivors widen a part
select by one bit at the top, which the assignment then drops (m71, m76 and m79). Four change the reset value of a
register that is loaded before it is read (m68, m78, m80 and m86), and m84 moves the bound of a saturation to the
value that the saturation returns anyway. Six are proved equivalent. m78 and m86 are equivalent by reading but have
no proof, so both are waived (``dv/mutants/waived.tsv`` and :doc:`known_issues`). m78 sits in front of the job
queue's UE record RAM, whose write data eqy compares in every cycle while the RAM is boxed, and the RAM's macro
model does not elaborate in eqy's frontend. m86 only delays smo_seq's array grant in the first cycles after reset,
when smo_idft cannot yet be busy, and eqy on smo_seq, where that busy flag is a free input, finds a difference.
Note that two waived rows are the most that ``make mutants`` allows, so a further survivor needs a test or a proof.
Once the proofs and the waivers were committed, a second run of the same rows ended with ``23 passed, 0 failed``
(17 killed, 6 proved equivalent, 2 waived). A row runs two of its tests at once, so the test that fails first can
change between runs. In the second run m64, m66, m73, m77 and m85 were first caught by another test of their glob.
The table gives the first run.

The two runs took 159 and 169 seconds on 4 of the 8 cores, beside other jobs at a load average of 24 to 30. Of
these, 61 and 59 seconds were the baseline (the lint of the 13 units and the runs of the 11 test globs on the
unchanged copy), and 98 and 110 seconds the 25 rows. In ``make mutants`` after ``make test`` on the same commit
the baseline takes its test results from ``make test``, so the rows add about 100 to 110 seconds at ``-j 2``, plus
the lint of the six new units. ``make mutants`` itself was not run with the new rows, and neither was ``make
formal`` with the new proofs, which were run one at a time by hand (see :doc:`formal`).

Every other survivor, m14, m20, m42, m51, m53 and m56, is proved equivalent with eqy. The proofs and their controls
are described in :doc:`formal`, and ``make formal`` runs them. They were not run together with a ``make mutants``
after the change, so the table below gives each survivor's result as proved equivalent.

The 13 rows of the repairs, m89 to m101, were first run on f77cd56, the commit after the one that drew them, with
``python3 dv/mutants/run_mutants.py -j 2`` and the row ids, through the environment that ``make mutants`` sets. Ten
were killed and three survived: m89, m92 and m101. m89 holds an end-of-job item while the other slot's PRB is
applied and lets it pass beside its own slot's. ``seq_early_end_holly`` never held an item at that point, and of
the 30 simulations of the sequencer testbench only ``seq_ssor_run_ahead_fir`` hung on it (its Verilator build,
``seq_verilator``, was not run), so the early-end tests now hold two end-of-job items back until the other slot's
next PRB is at the apply (:doc:`units/seq`). m101 starts smo_stat_mux's pick on smo_ssor, which delays the first
statistic of smo_ldl after reset by a cycle, and ``seq_stat_mux_poplar`` checked values and order only. Its
testbench now times every statistic. m92 sets the reset value of the packer's ``tok_offer_q`` to one. The register
is read only together with ``tok_wait_q``, which reset clears, so the first clock after reset loads it from a
``tok_push`` that is 0. It is proved equivalent with eqy (:doc:`formal`), and a rerun of the row gave ``1 passed, 0
failed`` with the proof in the table.

With the extended tests, on aea988a, the same command killed 12 of the 13 rows, and m92 survived as before. The
rows took 5.3 to 14.4 seconds each, 130 seconds together and 60 seconds of wall time at ``-j 2``, beside other jobs
at a load average of about 50. The baseline (the lint of five units and the eight tests of the rows) took 25
seconds. ``make mutants`` runs four rows at once on 8 cores (``-j`` defaults to half the cores). At that setting,
on 5c42bcd with the proof of m92 in place and a load average of about 20, the 13 rows ended with ``13 passed, 0
failed`` (12 killed, 1 proved equivalent) and took 23 seconds of wall time, 2.9 to 9.3 seconds each. In ``make
mutants`` the baseline adds only the lint of smo_stat_mux, as the other four units are linted already and the
tests' results come from ``make test``. In ``.ci/run`` on 89c2174 ``make mutants`` ended with ``104 passed, 2
failed`` (90 killed, 14 proved equivalent, 2 waived, m104 and m108 surviving) in 125 s, the rows taking 120 s at
``-j 4``, each copy running its tests shortest first.

The rows of smo_idft and its helpers, m64 to m72, and the new rows m102 to m109 were run on the merged tree with
``python3 dv/mutants/run_mutants.py -j 1`` and the row ids, through the environment that ``make mutants`` sets,
with ``PYTHON_CPU_COUNT=2`` so that the baseline too ran two tests at once. The first run took 47 seconds of
baseline and 150 seconds of rows. m64 to m67, m69, m70 and m72 were killed on their moved lines, and m68 and m71
stand on their proofs. Of the new rows five were killed and three survived, m104, m105 and m108, all of them
equivalent and now proved so with eqy:

* m104 sets the reset value of ``tw_mask_q`` to ones. The twiddle generator takes its lane enables only with a
  request, and ``tw_req_q``, which reset clears, is loaded in the same cycle as ``tw_mask_q``, so the reset value
  never reaches a lane.
* m105 loads ones into smo_idft_rd's request register before the fields are set. Every request sets its
  address and length except the empty one that closes the reads, and smo_rd_dma_plan reads neither from an empty
  request.
* m108 passes 1 as the ``pre`` argument of ``begin_step`` at the end of a pass-1 step. That argument is read only
  together with ``pass2``, which the call sets to 0, and both copies elaborate to the same netlist.

m105 is proved equivalent with its reader in a scope of its own. m104 and m108 are proved on scopes cut out of
smo_idft, with the rest of the unit shown to be the same netlist in both copies (:doc:`formal`). A second run of
the same rows, with the proof of m105 but not yet those of m104 and m108 in place, ended with ``15 passed, 2
failed`` (12 killed, m68, m71 and m105 proved equivalent, m104 and m108 survived), in 87 seconds of baseline and
139 seconds of rows at a load average of 8 to 12. In that run m64, m65 and m109 were first caught by another test
of their glob. The table gives the first run. A third run, after ``panel_count`` of smo_idft took its row count as
an argument, gave the same verdicts. With the two proofs listed, ``python3 dv/mutants/run_mutants.py -j 1 m104
m108`` on 9889635, through the environment that ``make mutants`` sets, ended with ``2 passed, 0 failed``
(both proved equivalent, their tests not run) after a baseline of 57 seconds.

The reason below is the first failing check the run printed.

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
