Mutants
=======

A mutant is a deliberate test bug: one line of a unit's RTL changed by a fixed operator, applied to a copy of
the repository and run against the test that should catch it. The design itself never carries a mutant. We
keep 30 of them across the units in ``dv/mutants/mutants.tsv``. A mutant is killed when its test fails, and every
survivor needs either a new test or a proof that the change is equivalent.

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

The shares below add up to 15 control and 15 data mutants. Every unit has a testbench of its own, and a unit's
rows name its own tests.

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
     - yes
   * - ``rd_dma``
     - 3
     - 1
     - yes
   * - ``tile``
     - 2
     - 1
     - yes
   * - ``cmac``
     - 1
     - 2
     - yes
   * - ``ldl``
     - 1
     - 3
     - not yet (committed test list unreadable)
   * - ``seq``
     - 2
     - 2
     - not yet (top level not running)
   * - ``demap``
     - 1
     - 2
     - yes
   * - ``sinr``
     - 1
     - 1
     - not yet (top level not running)
   * - ``wr_dma``
     - 1
     - 2
     - not yet (top level not running)

The table is committed before any run. Later draws only add rows, and a row leaves the table only when it does
not build or its line is gone.

Running
-------

``make mutants`` runs ``dv/mutants/run_mutants.py``. It first lints each drawn unit and runs every named test
on an unchanged copy, because a test that fails without the mutant cannot kill it. Then for each row it extracts
the committed tree into ``build/mutants/ID/``, puts the new text on the line (on the nearest copy of the old text
if the line has moved), and lints the unit's top module with Verilator, from the uplink file list. A mutant that
does not lint is a build error. Otherwise the named test glob runs in the copy through the project's test runner,
and the result is one of:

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
     - The line is gone, or the test fails without the mutant

The script writes ``build/mutants/results.tsv`` and the logs of the failing tests, and closes with
``N passed, N failed``, in which only killed mutants and waived survivors pass. At most two survivors can be
waived, in ``dv/mutants/waivers.tsv`` with a reason each, and only after the change has been shown to be
equivalent. Note that the build check is a Verilator lint, so a change that only the simulator refuses would be
counted as a kill. The reason printed for every kill names the failing check, and for the rows below each reason
was read.

Results
-------

The last run of ``make mutants`` ran the 17 rows drawn so far, of which 13 were killed and 4 survived.
No row has a build error, and none is waived.

.. list-table::
   :header-rows: 1
   :widths: 8 10 12 14 56

   * - Row
     - Unit
     - Class
     - Result
     - Caught by
   * - m01
     - cmac
     - control
     - survived
     - nothing, see below
   * - m02
     - cmac
     - data
     - killed
     - ``cmac_modes_*``, wrong whitening column
   * - m03
     - cmac
     - data
     - killed
     - ``cmac_modes_*``, unexpected whitening result
   * - m04
     - demap
     - control
     - killed
     - demapper checker assertion in ``demap_random``
   * - m05
     - demap
     - data
     - killed
     - demapper checker assertion in ``demap_random``
   * - m06
     - demap
     - data
     - killed
     - LLR mismatches in ``demap_sweep`` and ``demap_random``
   * - m07
     - rd_dma
     - control
     - killed
     - early end-of-job without a read error in ``rd_dma_reset_owl``
   * - m08
     - rd_dma
     - control
     - killed
     - read ID reused while outstanding, and a checker assertion
   * - m09
     - rd_dma
     - control
     - killed
     - every ``rd_dma_*`` test (applied six lines lower, where the line moved)
   * - m10
     - rd_dma
     - data
     - killed
     - AR attributes in ``rd_dma_directed_pages``
   * - m11
     - tile
     - control
     - killed
     - IQ position check and a checker assertion in ``tile_random_heron``
   * - m12
     - tile
     - control
     - killed
     - IQ data mismatch in ``tile_random_heron``
   * - m13
     - tile
     - data
     - survived
     - nothing, see below
   * - m14
     - jobq
     - control
     - survived
     - nothing, see below
   * - m15
     - jobq
     - control
     - killed
     - DESC_TAIL read back in ``jobq_regs_alder``
   * - m16
     - jobq
     - control
     - killed
     - STATUS read back in ``jobq_regs_alder``
   * - m17
     - jobq
     - data
     - survived
     - nothing, see below

Survivors
---------

All four survivors are open. The verification side works without reading the RTL, so we cannot tell from the
line alone whether a change is equivalent. Each needs a unit test that catches it or an equivalence proof, and
until then ``make mutants`` fails on them.

* m01 changes ``ctl_q[s-1].valid`` to ``ctl_q[s-0].valid`` in the array's control pipeline, so a stage tests its
  own valid bit instead of the previous stage's. No ``cmac_*`` test sees a difference, which suggests that the
  condition only gates a load whose result the unit tests never observe, or that the payload is also loaded
  through another path.
* m13 sets ``chan_mag_q`` to all ones instead of zero. If that assignment is only the reset value, and every
  channel tile overwrites the register before it is used, the change is equivalent. Otherwise a tile whose
  exponent depends on the start value is missing from the ``tile_*`` tests.

* m14 sets ``first_cmd_q`` to one instead of zero in the PRB command generator. No ``jobq_*`` test sees a
  difference, so either the flag is set again before every job or no test looks at what it marks.
* m17 clears ``g2_fail`` where the validation pass sets it, which should let a broken group rule through. No
  ``jobq_*`` test breaks that rule in a way the change affects. The top-level tests ``top_desc_rule_03`` to
  ``_09`` break each group rule and may catch it, but the row names the unit's own tests, as drawn.

An attempt to prove m13 equivalent with a sequential miter did not get past reading the RAM macro models, which
use ``$isunknown``. It was not repeated.
