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

Each PRB in flight owns a context (two of them, ``SSOR_CTX`` in ``rtl/smo_ssor_pkg.sv``). A context holds the
PRB's matrices in 16-bit block floating point with an exponent per row, three diagonal vectors, the captured
diagonal entries of two exact products, the per-layer results and a program counter. The contexts are used in
turn, and the oldest PRB is always served first, so rows and statistics leave in Gram order.

A PRB goes through four steps.

#. ``smo_ssor_load`` keeps the 36 Gram entries at full width as they arrive. It then forms each layer's shift
   ``t_i`` from the bit length of ``A'_ii = Re G'_ii + 2^2E`` and, once the next context is free, writes
   ``Am = sat16(rnd(A', t_i + t_j))`` into it one row a cycle. The Gram port is ready again right after that, so
   the next PRB's entries arrive while this one runs.
#. The context runs the pass program of ``smo_ssor_prog``. A product step sends its array operations through
   ``smo_ssor_issue``, an add step sends only row strobes, and ``smo_ssor_fmt`` turns the result rows into the
   destination matrix.
#. Twice a PRB the program hands the context to ``smo_ssor_scalar``, first for the unit diagonal (``r_i``) and
   then, after the V pass, for gain, noise, the erase test, lambda, beta, the statistics and ``Cd``.
#. ``smo_ssor_out`` sends the statistics and the rows of M, and frees the context.

While one context waits for a readout or for the scalar service, the other one uses the array, so two PRBs are
always interleaved.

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
Each entry carries its own exponent, because a factor may have row exponents (X side) or column exponents (Y
side), and two steps add a per-column or per-entry offset (``Vx`` and the last pass). The readout aligns both
terms of an entry to the larger exponent in 64 bits, adds them, and keeps the row until the whole matrix is in.
Then it fixes the exponent (``15 - top`` of the matrix, or of each row where row exponents are asked for) and
rounds one row a cycle into the store.

A worked example is the residual ``RES = nrm(omega I - Aw X)``. With ``Aw`` at exponent 14 and X at exponent 14,
the product entries have exponent 28. The term ``omega I`` has exponent 7, so the diagonal becomes
``-C_aa + omega * 2^21`` at exponent 28, and the result keeps all bits of the small differences before rounding.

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
alignment                    1          both terms shifted to that exponent (64 bits)
sum                          1          exact sum
magnitude                    1          ``max(|re|, |im|)`` of the entries ``nrm`` looks at
bit length                   1          ``top`` of the row, row into the buffer
exponent                     1          after the last row: ``e = 15 - top``
rounding                     2 a row    shift, then the half-up increment and ``sat16``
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
``ssor_seq_minv*``                out   rows 0 to 7 of M with ``em``, erased and beta; row 7 carries ``last``
``ssor_sinr_stat*``               out   one statistic per layer below n, the last one with ``last``
================================  ====  =========================================================================

As in smo_ldl, row 7 becomes valid at the earliest in the cycle after smo_sinr has taken the PRB's last
statistic, because smo_seq uses row 7 to release its end-of-job wait.

Storage
-------

All storage is flops.

================================  ==========================================================  ========
array                             contents                                                    bits
================================  ==========================================================  ========
matrices, 2 contexts              11 matrices of 8 x 8 complex 16-bit values                  45,056
exponents, 2 contexts             a 10-bit exponent per matrix row                            1,760
vectors and captures              Rd, Gd, Cd and the diagonals of Zx and Vs                   2,592
results and headers               beta, three statistics and the erased flag per layer        2,300
Gram capture                      64 entries of 80 bits (36 used), shifts and header          5,400
readout buffer                    8 x 8 entries of 2 x 64 bits and an exponent                8,832
readout pipeline                  operands, aligned terms, sum, magnitudes, rounding          7,300
scalar registers                  16 binary32 registers per layer, tag table, scoreboard      4,336
================================  ==========================================================  ========

That is about 78 Kbit, of which the matrix store is 58%. A third context would add about 26 Kbit.

Measured figures
----------------

==============================================  ==========  ==============================================
figure                                          value       how measured
==============================================  ==========  ==============================================
cycles per 8-layer PRB in steady state, Gram    937         ``make test T=ssor_perf_alder``, printed at
at full rate, every operation granted at once,              the end of the run (16 PRBs, sweeps 1 to 4)
scalar service latency 12 to 16 cycles
array operations granted per PRB                580         the same run
==============================================  ==========  ==============================================

The accumulators are busy 62% of the run. The test also prints where the other cycles go, per PRB: 85 while the
issue unit sends the row strobes of an add step and the other context has no pass ready, 158 while one context
is in a scalar run and the other waits for its readout, and 173 while both wait for their readouts. A pass
waits about 20 cycles after its last shift for its result (array latency, five readout stages, eight rounding
cycles), so one context alone keeps the array busy only about half the time. Three things shorten the wait:
a pass whose only new operand is its Y factor starts as soon as the first row of that operand is written, the
sweeps and squarings are unrolled so that no control step stands between two such passes, and a product pass
runs its operations while an add step of the other context sends its row strobes. A third context
(``SSOR_CTX = 3``) gives 799 cycles a PRB in a scratch run of the same test, at a cost of about 26 Kbit.

doc/ssor.rst already states that this pass list cannot reach exact mode's speed (at least 632 cycles a PRB for
the accumulators alone, against about 416 in smo_ldl).

Assertions
----------

``smo_ssor_chk`` checks that every output holds valid and payload until taken and that the Gram input does the
same, that an operation either accumulates or shifts and carries only the flags of its kind, that no operand is
-32768, and the framing of every pass (first opens it, accumulating operations up to last, then exactly eight
shifts with free on the eighth). It also checks that ``gram_valid`` is set whenever the unit takes a readout row,
that the readout queue never overflows, that no scalar response arrives without a request in flight, that rows
leave in order, that erased rows and statistics are zero, and (``a_last_row_after_stats``) that row 7 is valid
only after the last statistic of the same slot and PRB has been taken.

Testbench
---------

``dv/units/ssor/tb_ssor.sv`` runs smo_ssor with the real smo_cmac. A stand-in for smo_seq grants operations with
random gaps, lets apply operations carry the readout shifts, and runs short Gram passes of its own between
SSOR passes, whose readout rows the unit must ignore. A scalar-service stub answers with random latency, using
``ssor_scalar_model.c``, an implementation of the binary32 operations of doc/ldl.rst written for this testbench.
The outputs see random ready. ``gen_ssor_cases.py`` writes each test's PRBs and the expected outputs of
``dv/gen/ssor_fixed.py`` into ``build/ssor/<test>/cases.txt``, and every row of M (all 16 mantissas, ``em``,
beta, erased) and every statistic is compared bit for bit.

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
``ssor_verilator``            the testbench built in Verilator (``--binary --timing --assert``) on one random run
``ssor_tiny_omega_poplar``    12 PRBs of four correlated layers at omega 1 (1/128), every sweep count. It fails
                              and is listed as a known failure: the model rounds with 64-bit integer shifts, and a
                              shift of 64 (a zero N4 at a large exponent) gives it -1 mantissas where doc/ssor.rst
                              gives zero. With the model's shift fixed in a scratch copy, the unit matched all 12.
============================  ==================================================================================

Known limits
------------

* Cycles per PRB are above exact mode's (see above), as the specification foresees for this pass list.
* Timing at 480 MHz is not shown to be met. Synthesis of the unit alone at the slow corner (``make synth
  UNIT=smo_ssor``, run on the RTL before the readout and scalar pipelining) reported 423,944 cells, 75,766
  registers and 57,657 um2, with a worst slack of +5 ps by the layout estimate and -498 ps with ideal clocks.
  Retiming renamed the registers of the worst path, so its source is not known from the report.
* The store indices of the 11 matrices and 3 vectors are 4 and 2 bits wide; synthesis warns that a read past
  the last entry is undefined. The program never forms such an index.
* The exact sums are 64 bits wide. The model's widest sum over 300 random PRBs was 57 bits; a wider one would
  saturate or lose bits instead of matching the model, and the testbench would report it.
