smo_ssor
========

smo_ssor forms M for the PRBs of SSOR jobs, in place of smo_ldl's factorization. It takes the PRB's Gram entries
from smo_seq, runs the pass list of doc/ssor.rst on the complex-MAC array through smo_seq, gets its binary32
reciprocals, square-root reciprocals and products from smo_ldl's scalar service, and hands back the rows of M
and the per-layer statistics in smo_ldl's formats. smo_seq then sizes, loads and applies the weights as in exact
mode. The arithmetic is defined bit for bit in doc/ssor.rst and ``dv/gen/ssor_fixed.py``. This note covers the
hardware.

Operation
---------

The unit works on one PRB at a time. The PRB's context holds its matrices in 16-bit block floating point with an
exponent per row, three diagonal vectors, the captured diagonal entries of two exact products and the per-layer
scalars. While it runs, the next PRB's Gram entries wait in the Gram capture, so the array does not wait for
them when the PRB leaves.

A PRB goes through four steps.

#. ``smo_ssor_load`` keeps the 36 Gram entries at full width as they arrive, and the header of the last one,
   which carries the PRB's eight column shifts ``c_j``. It then forms each layer's shift ``t_i`` from the bit
   length of ``A'_ii = Re G'_ii + 2^2E`` and, once the context is free, writes ``Am = sat16(rnd(A', t_i + t_j))``
   into it one row a cycle. The layer and column shifts go into the context's PRB values at the same time. The
   Gram port is ready again right after that, so the next PRB's entries arrive while this one runs.
#. The pass program of ``smo_ssor_prog`` runs as two chains with a program counter each. A product step sends
   its array operations through ``smo_ssor_issue``, an add step sends only row strobes, and ``smo_ssor_fmt``
   turns the result rows into the destination matrix.
#. Twice a PRB chain 0 hands the context to ``smo_ssor_scalar``, first for the unit diagonal (``r_i``) and then,
   after the V pass, for gain, noise, the erase test, lambda, beta, the statistics and ``Cd``.
#. ``smo_ssor_out`` sends the statistics and the rows of M, and frees the context.

Chains
~~~~~~

Chain 0 starts with the unit diagonal (passes 1 and 2 of doc/ssor.rst). Once ``Ah`` is written it starts chain 1
and goes on with ``RG``, the factor of ``Ah``, ``T0`` and the six squarings. Chain 1 forms ``Aw``, the factor of
``Aw`` and the job's sweeps, then ends. Chain 0 waits for that end before the correction, and runs the rest of
the PRB (correction, Z, PR, V, the scalars and M) alone.

The two chains read the shared ``Ah`` and write disjoint slots of the store, so their steps can be issued in any
order. When both have a step ready, the chain that did not issue the last step goes first, so a pass of one chain
fills the array while the other waits for its readout. For example, the squaring ``C <- nrm(C + C RES)`` of
chain 0 runs its eight operations while the residual ``RES' = nrm(w I - Aw X)`` of chain 1 is still in the
readout.

Passes
~~~~~~

A product step computes ``C = X Y``. Operation k puts ``conj(X[a][k])`` on row bus a and ``Y[k][b]`` on column
bus b, and the array in GRAM mode accumulates ``conj(row) * col``, so CMAC (a, b) ends with ``C_ab`` exactly in
40 bits. A step takes n operations (the layer count) and then eight shifts, the last one with ``free`` set. An
operand is a stored matrix, its conjugate transpose, its strictly lower part, a diagonal vector, ``I`` (``2^14``
at exponent 14) or ``omega I`` (``omega`` at exponent 7). The issue unit forms the next operation from the
store while the current one waits for its grant, so it needs no gap between the operations of a pass or between
two passes.

Every step ends in ``nrm`` of an exact sum of two terms. The first term is the product (or, for an add step, a
stored matrix) and the second is a stored matrix, a diagonal vector or ``I`` or ``omega I``, each with its sign.
Each entry carries its own exponent, because a factor may have row exponents (X side) or column exponents (Y side),
and two steps add a per-column or per-entry offset (``Vx`` and the last pass, see below). The readout shifts the
term at the smaller exponent up to the larger one in 64 bits and adds the other term to it. The other term needs no
shift (or both terms are zero), so one shifter a part does. Then it finds the entry's leading bit and keeps the
entry in the readout buffer as two 18-bit parts scaled to that bit, truncated toward minus infinity, with the bit's
position. Once the whole matrix is in, it fixes the exponent (``15 - top`` of the matrix, or of each row where row
exponents are asked for) and rounds one row a cycle into the store.

The truncation does not change a single bit of the result. With the entry's leading bit at ``top`` and the final
exponent ``e = 15 - T`` where ``T >= top``, the kept parts are ``floor(v * 2^(17 - top))`` and the rounding
shifts them right by ``2 + T - top >= 2`` places. Half-up rounding, ``floor(x + 1/2)``, reads only the bits of x
down to the half, and every one of those is kept. A conjugated part of a symmetrized pass is truncated again
(``-floor(x) - 1`` when bits were lost), which is why the imaginary part keeps a sticky bit.

A worked example is the residual ``RES = nrm(omega I - Aw X)``. With ``Aw`` at exponent 14 and X at exponent 14,
the product entries have exponent 28. The term ``omega I`` has exponent 7, so the diagonal becomes
``-C_aa + omega * 2^21`` at exponent 28, and the result keeps all bits of the small differences before rounding.

The last pass ``M = nrm(Cd PR)`` is where the column shifts come in. The readout adds
``21 - 2E + t_a + t_b + c_b`` to the exponent of entry (a, b) and then normalizes each row as usual, so column b
of M leaves scaled by ``2^-c_b``. For example, a weak layer whose column has ``c_i = 6`` gets its own large
diagonal entry divided by 64 before ``nrm``, and the entries of its row toward the strong columns keep six more
bits. No other pass reads the shifts, so a PRB whose shifts are all zero gets the rows of M it had before them,
and A, ``Am``, P and the statistics never depend on them.

Matrix store and live set
~~~~~~~~~~~~~~~~~~~~~~~~~

A matrix is kept from the pass that writes it to the last pass that reads it, and a slot is reused in place
where a pass reads its own destination (a pass writes only after its last operation). The table counts the live
matrices step by step. The factors of both chains overlap at the peak of nine, which sets the nine slots of the
store (``SSOR_MATS``).

.. list-table::
   :header-rows: 1
   :widths: 34 22 34 10

   * - chain 0
     - chain 1
     - live
     - count
   * - load of ``Am``
     - not started
     - Am
     - 1
   * - ``Y = nrm(Am Rd)``
     - not started
     - Am, Y
     - 2
   * - ``Ah = nrm(Rd Y)``, symmetrized
     - not started
     - Y, Ah
     - 2
   * - ``RG = nrm(Y^H - Gd)`` in place of Y
     - ``Aw = nrm(Wd Ah)``
     - RG, Ah, Aw
     - 3
   * - ``N2``, ``N4``, ``nrm(I - N)``, ``nrm(I + N2)`` and their product
     - the same for ``Aw``
     - RG, Ah, Aw and three of each chain
     - 9
   * - ``F1``, then ``C = T0 = nrm(F1^H F1)``
     - ``F``
     - RG, Ah, Aw, F1, C and three of chain 1
     - 8
   * - six squarings: ``RES``, ``C``
     - sweeps: ``RES'``, ``X``
     - RG, Ah, Aw, C, RES, F, X, RES'
     - 8
   * - join, ``RES = nrm(I - Ah X)``
     - ended
     - RG, Ah, X, C, RES
     - 5
   * - ``P = nrm(X + C RES)`` in place of C
     - ended
     - RG, X, P, RES
     - 4
   * - ``Z``, then ``PR``
     - ended
     - P, RG, Z, PR
     - 3
   * - ``V``, then ``Vs``
     - ended
     - Z, PR, V, Vs
     - 4
   * - scalars, then ``M = nrm(Cd PR)``
     - ended
     - PR, M
     - 2
   * - output
     - ended
     - M
     - 1

Each read port of the store reaches only the slots the program reads through it (``SSOR_X_PLAIN`` and the other
masks in ``rtl/smo_ssor_pkg.sv``). The term ports, for example, read two and six slots instead of nine, which
keeps the read multiplexers small. The checker asserts the reach on every step (``a_port_reach``), so a change
of the program that reads elsewhere fails in simulation.

The slots of chain 0 are chosen with the ports in mind. ``I + N2``, ``F1``, C and P are each written in place of an
operand that dies in the same step, so they follow ``N2`` in one slot, which the X and Y ports both read. ``N4``,
``I + N4`` and RES share a slot that X never reads, and ``I - N``, Z and M one that Y never reads. The X port then
reaches six slots and the Y port seven. Seven is the least for Y, because seven of the matrices it reads are live
together during the squarings and sweeps (RG, ``Ah``, ``Aw``, C, RES, X and ``RES'``).

Readout timing
~~~~~~~~~~~~~~

The rows of a pass are taken exactly ``SMO_CMAC_GRAM_LAT`` cycles after their shifts are granted. The unit counts
its own grants and never looks at ``gram_valid`` outside those cycles, so smo_seq's own Gram readouts cannot
reach it. The checker asserts that ``gram_valid`` is set in every cycle the unit takes a row.

===========================  =========  ==========================================================
stage                        cycles     contents
===========================  =========  ==========================================================
operands                     1          result row, stored terms with their signs, the larger exponent of
                                        each entry and the shift of each term to it
alignment                    1          the term at the smaller exponent shifted to the larger (64 bits),
                                        the other kept at 40 bits
sum                          1          exact sum, its upper 24 bits selected by the carry out of the
                                        lower 40
bit length                   1          leading bit of ``max(|re|, |im|)`` of the entries ``nrm`` looks at
buffer                       1          parts scaled to the entry's leading bit, ``top`` of the row
exponent                     1          after the last row: ``e = 15 - top`` of every row
rounding                     2 a row    entries (transposed for ``Ah``) and their shifts, then the half-up
                                        rounding, ``sat16`` and the write
===========================  =========  ==========================================================

The buffer holds one pass. A row of the next pass overwrites buffer row r no earlier than the cycle in which
row r of the current pass is read for rounding, which holds for any pass with at least one operation. An add
step has no operations, so the issue unit leaves two idle cycles before its row strobes.

Scalars
~~~~~~~

``smo_ssor_sprog`` lists the scalar operations of doc/ssor.rst. Each runs for every layer, one layer a cycle,
with a scoreboard bit per layer and register, so the layers overlap in the service's pipeline. Multiplies,
reciprocals and square-root reciprocals go to smo_ldl. The scalings by powers of two, the erase test and the
conversions (``r_i``, ``beta_i``, ``cm_i`` and ``ec_i``) are done locally. After the erase test the operations of
an erased layer are skipped. A request's tag is the index of a 16-entry table that records the layer and the
register of the result, so the responses may come back in any order.

Each layer has six registers. A register is reused once every operation that reads it has been issued, and the
results the output needs (gain, noise, SINR, ``inv_diag``, ``c`` and beta) stay in theirs until the PRB leaves,
so the output reads the scalar registers directly. The last local step turns beta into its integer in place.
To keep ``v_i`` for the statistic without a seventh register, SINR takes the register of ``K``, the two products
of beta take that of ``gr_i`` (the second one writing over its own operand), and ``c_i`` takes lambda's. Every
operation reads the same values as before, so no result or cycle changes.

The cap on lambda is applied where lambda is read. Its register keeps the service's product, and the two products
that use it (``lambda_i g_i`` for beta and ``c_i``) read it through an operand that compares it with the
modulation's ``Lmax_Q`` and takes the smaller. Lambda is never negative, so the bit patterns compare as unsigned
integers. The operand is formed in the issue cycle like the others, and the scoreboard waits for lambda's register
as it does for a register operand, so the cap costs a 32-bit compare, a select and four constants, and no cycle.

The same operand gives a transform-precoded layer (``tp`` in its layer context) the fixed scale ``T1 = 2^13``
(binary32 0x46000000) in place of its capped lambda, so ``c_i = fp(T1 * rf_i)`` as doc/arithmetic.rst requires
for phase 1, and its row of M follows as for any layer. An erased TP layer skips both products like any erased
layer, and its row leaves as zeros. The TP row leaves with beta 0, because phase 2 demaps with the UE's own
``beta_TP``, and its statistic is that of any layer. Every statistic of an SSOR PRB now carries ``v_i`` in its
``noise`` field (+0 for an erased layer), which smo_sinr needs for the mean of a TP UE.

Ports
-----

================================  ====  =========================================================================
port                              dir   use
================================  ====  =========================================================================
``jobq_ldl_cfg*``                 in    job settings (sweeps, omega, llr_scale) per slot, taken on the transfer
``seq_ssor_gram*``                in    Gram entries of SSOR PRBs, 36 a PRB, in smo_ldl's format
``ssor_seq_op*``                  out   one array operation, held until granted
``cmac_seq_res``                  in    array results, read only in the readout cycles of the unit's own shifts
``ssor_ldl_req*``                 out   scalar requests (MUL, RECIP, RSQRT), tag = table index
``ldl_ssor_rsp*``                 in    scalar results with the request's tag
``ssor_seq_minv*``                out   rows 0 to 7 of M, each with its exponent, erased and beta; row 7 carries
                                        ``last``
``ssor_sinr_stat*``               out   one statistic per layer below n, the last one with ``last``
================================  ====  =========================================================================

As in smo_ldl, row 7 becomes valid at the earliest in the cycle after smo_sinr has taken the PRB's last
statistic, because smo_seq uses row 7 to release its end-of-job wait. The unit holds two PRBs, the one in the
context and the one in the Gram capture (``SSOR_PRBS``), and smo_seq lets its front run ahead by that many.

Storage
-------

All storage is flops, in arrays of at most 4,096 bits each (the largest is the Gram capture at 2,880 bits), and
none of it is counted in the SRAM total. The counts are from the RTL. Synthesis reports the total after its own
merging, which removes constant bits and the fields of a pass record that a later readout stage does not read.

================================  ==========================================================  ========
array                             contents                                                    bits
================================  ==========================================================  ========
matrix store                      9 matrices of 8 x 8 complex 16-bit values                   18,432
row exponents                     a 10-bit exponent per matrix row                            720
vectors and captures              Rd, Gd, Cd and the binary32 diagonals of Zx and Vs, with    1,680
                                  their exponents
scalar unit                       6 binary32 registers per layer, converted operands, tags,   2,324
                                  request
Gram capture and input scaling    36 entries of 80 bits, header with the column shifts,       4,624
                                  layer shifts, rounding pipeline
readout pipeline                  pass queue and records, operands, shifted and kept terms,   6,927
                                  sums, bit lengths
readout buffer                    64 entries of two 18-bit parts, a sticky bit and a 10-bit   3,098
                                  leading bit, the row tops
rounding                          row exponents, selected parts and shifts, result row        723
issue, output and control         operation register, steps, output registers, PRB header     1,486
                                  and values with the layer and column shifts, job settings,
                                  capture pipeline
total                                                                                         40,014
================================  ==========================================================  ========

That is 4.88 KiB against the specification's 6 KiB. The column shifts take 64 of these bits, 32 for the PRB
waiting in the capture and 32 for the PRB in the context, and the ``noise`` field of the statistic adds 32 to the
output registers. ``A'_ii`` is not registered, because the capture does
not change from the last entry of a PRB until the last row of ``Am`` is selected, so the load forms it from the
capture in the cycles that need it.

Synthesized alone at the slow corner, the unit has 37,391 registers and 28,127 um2, and gives +87 ps by the layout
estimate and -84 ps under ideal clocks (``make synth UNIT=smo_ssor`` on 2bfc5d7, the first step of its ``make
pnr``, RTL unchanged since). The area is above the specification's limit of half of smo_cmac's
(:doc:`../known_issues`). Two runs of the same RTL gave areas 116 um2 apart, so differences of that
size come from the run and not from the RTL. The layout meets 480 MHz with +20.9 ps of setup at WC
(:doc:`../signoff`, "Sign-off of release 1.1").

The readout keeps bit lengths rather than 64-bit magnitudes and shifts only the term at the smaller exponent,
chain 0's matrices sit in slots that the read ports reach with fewer inputs, and the upper 24 bits of the 64-bit
sum take a carry select. Each of these saves area or time without changing an output bit or a cycle. The unit
tests match the model bit for bit with the same cycle counts, and ``make eq UNIT=smo_ssor`` proved each step's
netlist equal to its own RTL, but no proof compares the RTL before and after them.

Measured figures
----------------

==============================================  ==========  ==============================================
figure                                          value       how measured
==============================================  ==========  ==============================================
cycles per 8-layer PRB in steady state, Gram    1,246       ``make test T=ssor_perf_alder``, printed at
at full rate, every operation granted at once,              the end of the run (16 PRBs, sweeps 1 to 4)
scalar service latency 12 to 16 cycles
cycles per 1-layer PRB, the same conditions     1,049       ``make test T=ssor_single_layer_cedar``
array operations granted per 8-layer PRB        580         ``make test T=ssor_perf_alder``
==============================================  ==========  ==============================================

The accumulators are busy 47% of the run. The test also prints where the other cycles go, per PRB: 88 while the
issue unit sends the row strobes of an add step and no pass is ready, 188 during a scalar run, and 392 while the
ready chains wait for their readouts. Most of the last are in the parts a single chain runs alone: the unit
diagonal, the correction, the gain products and M. A pass waits about 22 cycles after its last shift for its
result (array latency, five readout stages, the exponent, eight rounding cycles and the rounding pipeline). Two
things shorten the wait: a pass whose only new operand is its Y factor starts as soon as the first row of that
operand is written, and a product pass runs its operations while an add step of the other chain sends its row
strobes.

doc/ssor.rst already states that this pass list cannot reach exact mode's speed (at least 632 cycles a PRB for
the accumulators alone, against about 416 in smo_ldl).

Assertions
----------

``smo_ssor_chk`` checks that every output holds valid and payload until taken and that the Gram and
configuration inputs do the same, that an operation either accumulates or shifts and carries only the flags of
its kind, that no operand is -32768, and the framing of every pass (first opens it, accumulating operations up
to last, then exactly eight shifts with free on the eighth). It also checks that ``gram_valid`` is set whenever
the unit takes a readout row, that the readout queue neither overflows nor takes a row without a step, that the
aligned terms of every exact sum fit in 64 bits (``a_sum_fits``), that every step reads only slots in the reach
of its ports (``a_port_reach``), that no scalar response arrives without a request in flight and no more than
16 are in flight, that rows leave in order, that erased rows and statistics are zero, that the row of a
transform-precoded layer has beta 0 (``a_tp_beta_zero``), that every row exponent
of M fits its signed 8-bit field while the rows leave (``a_em_fits``), and (``a_last_row_after_stats``) that row
7 is valid only after the last statistic of the same slot and PRB has been taken.

Two assertions guard the early start. The checker counts the rows of each result as they are written, and for
every operation the issue unit forms it checks that an X operand is not being written (``a_x_written``) and that
a Y operand is either complete or written up to the row the operation reads (``a_y_row_written``).

Testbench
---------

``dv/units/ssor/tb_ssor.sv`` runs smo_ssor with the real smo_cmac. A stand-in for smo_seq grants operations with
random gaps, lets apply operations carry the readout shifts, and runs short Gram passes of its own between
SSOR passes, whose readout rows the unit must ignore. A scalar-service stub answers with random latency, using
``ssor_scalar_model.c``, an implementation of the binary32 operations of doc/ldl.rst written for this testbench.
The outputs see random ready. ``gen_ssor_cases.py`` writes each test's PRBs and the expected outputs of
``dv/gen/ssor_fixed.py`` into ``build/ssor/<test>/cases.txt``, and every row of M (all 16 mantissas, the row's
exponent, beta, erased) and every statistic is compared bit for bit. Every PRB carries its own eight column
shifts on its Gram items: every fourth PRB takes all 0, all 15 or a spread over 0 to 15 in turn, and the others
draw each layer's shift from 0 to 15.

============================  ==================================================================================
test                          what it runs
============================  ==================================================================================
``ssor_directed_birch``       20 PRBs cycling through a 2 x 2 case with a complex off-diagonal entry, identical
                              columns, a zero-power layer, i.i.d. and correlated channels, each with its own job:
                              sweeps 1 to 4 with omega 128, 192, 16, 1 and 255. For the 2 x 2 case the generator
                              also checks that the model's M is ``diag(lambda) A^-1`` and not the inverse with
                              the conjugated entry.
``ssor_random_rowan``         40 random PRBs (1 to 8 layers, both channel models, 0 to 30 dB, random jobs),
                              backpressure everywhere, and a reset in mid-traffic after which the PRB being sent
                              starts again with its configuration in the first cycle
``ssor_random_hazel``         as ``ssor_random_rowan`` on another seed name, without the reset
``ssor_perf_alder``           16 PRBs of 8 layers at full rate, for the figure above
``ssor_single_layer_cedar``   24 PRBs of one layer at full rate: passes of a single operation follow each other
                              as closely as the readout buffer allows
``ssor_verilator``            the testbench built in Verilator (``--binary --timing --assert``) on one random run
                              and one with transform-precoded rows
``ssor_tiny_omega_poplar``    12 PRBs of four correlated layers at omega 1 (1/128), every sweep count. Here N4 is
                              zero with an exponent of 64 or more, which the unit rounds to zero mantissas
``ssor_tp_rows_aspen``        40 random PRBs as in ``ssor_random_hazel``, most with a transform-precoded layer at
                              each position in turn and some with two, and every fifth a zero-power or
                              identical-column case with the TP layer on the zero-power layer or beside it
============================  ==================================================================================

Every statistic is checked with its ``noise`` field, against the ``v_i`` of the model (+0 for an erased layer).
In ``ssor_tp_rows_aspen`` the expected values of a PRB with TP rows come from the block's C model
(``smo_ssor_prb_tp`` in ``dv/model/smo_ssor_model.c``), loaded by the generator. The generator also forms each TP
row again from the intermediates of ``dv/gen/ssor_fixed.py`` as ``dv/gen/tp_model.py`` does, checks that both
models agree on every row and statistic, and stops the test if they do not. A TP row must leave with beta 0.
The run had 36 kept TP rows (3 beside an erased layer) with ``em_i`` from 6 to 28 and 2 TP rows erased by the
gain test beside kept layers. Three scratch copies of the RTL were run on the same cases as deliberate test bugs:
the TP scale replaced by 2^12, beta not zeroed on a TP row and ``noise`` read from the wrong register. All three
failed.

Known limits
------------

* Cycles per PRB are above exact mode's (see above), as the specification foresees for this pass list. One PRB
  context is slower than two, which the specification gives up for area.
* The synthesized area is above the specification's half of smo_cmac (see :doc:`../known_issues`).
* The exact sums are 64 bits wide. The model's widest sum over 300 random PRBs was 57 bits. A wider one would
  saturate or lose bits instead of matching the model, and the testbench would report it.
