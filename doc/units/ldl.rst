smo_ldl
=======

smo_ldl turns each PRB's Gram matrix into the rows of M = diag(lambda) A^-1 that smo_seq needs for the weights,
and gives smo_sinr one statistic per layer. It also computes the job's whitening factors and serves single
binary32 operations for smo_sinr and smo_ssor, and for smo_prec in the precoder build. The arithmetic is defined bit
for bit in doc/ldl.rst, and for precoding jobs in doc/precoder.rst. This note covers the hardware.

Operation
---------

A PRB goes through three steps. The Gram entries are converted to binary32 as they arrive (A = G + I, with the
+1 added on the diagonal by a binary32 adder in the load path). A fixed program then runs the factorization, the
inverse of the factor, the inverse of A, the per-layer scalars and M. Finally each of the eight rows of M is
rounded to 16 bits against its own exponent and sent, together with the per-layer statistics.

The program lives in ``smo_ldl_prog``. It walks the phases of doc/ldl.rst column by column and hands out one group
a cycle: up to four independent complex multiply-accumulates of the same phase, or one reciprocal. The loop
bounds of the current phase are kept in a register, with the bounds that follow the row index or the layer
count picked by a mode, and the bounds of the next phase are formed from registers only. A group takes up to four
consecutive steps of one row of its phase and never runs into the next row. The bounds of the next row are formed
beside those of the current one, so a row that ends its phase moves the program to the next phase in the same
cycle. Each operation goes to the lane given by its column modulo 4 (the column of its destination, ``y`` of the
walk), and the operand that every operation of a row shares is named once for the whole group (see `Register
file`_). The issue logic in ``smo_ldl`` checks every source and destination of the group against a scoreboard
(one pending bit per register) and issues the whole group or nothing. Operations that can fill the reciprocal latency of column j (the
accumulation terms of the inverse that use column j-1, and the inverse of the factor) are placed right after the
reciprocal of pivot j, so they run while the next pivot is on its way.

In a detection PRB the lane result that writes ``lambda_i`` is compared with the cap ``Lmax_Q`` of the layer's
modulation and replaced by it when larger, before anything reads it. The four constants sit beside ``c_Q`` and
``e_Q`` in ``smo_ldl_pkg``, and the compare is one of 31-bit patterns, because ``lambda_i`` is positive or +0. A
precoding PRB writes its ``lambda_i`` unchanged.

The next PRB's Gram entries are accepted while the current PRB's rows are being sent, because M is kept in
registers that the load does not touch. The same holds for the eight column shifts ``c_j`` that every Gram entry
carries. ``smo_ldl_ctrl`` takes them from the PRB's first entry into the context of the loading PRB and moves
them into the context of the running PRB when its program starts, beside the layer count and the slot. The
running PRB's shifts therefore stay in place until its last row has left, whatever the next PRB brings. The
shifts take no part in the conversion of the Gram entries or in the program, only in the output.

``smo_ldl_out`` reads one row of M a cycle from the register file into stage A. In the same cycle each of the
row's sixteen parts gets a shifted exponent ``d = b + 15 - c_j``, where ``b`` is its biased exponent, so that
``d - 142`` is ``e - c_j`` in unbiased terms. The offset of 15 keeps ``d`` positive, so the subtraction of
``c_j`` is a 4-bit add of its complement, and ``d = 0`` marks a zero part or a column at or above the layer
count. A tree of pairwise maxima then finds the largest ``d`` of columns 0 to 3 and of columns 4 to 7, and stage A
registers the two maxima with the sign, ``d`` and the top 15 fraction bits of every part. Stage B settles the
last pair: the row's largest ``D`` gives ``em_i = 156 - D`` (0 for a row of zeros), and each part lies
``D - d`` powers of two below the row's largest. Both candidate differences of every part are formed beside the
compare of the two maxima, so the last level of the tree costs the rounding one select.

A part ``D - d`` powers of two down is shifted right by ``D - d`` from half-LSBs and halved with the rounding
carry, a 17-bit add, which rounds half away from zero. The row's largest part lands in [2^14, 2^15), so no part
needs more than the top 16 bits of its mantissa, and a part 16 or more powers of two down is below 1/4 and rounds
to zero. No binary32 value of the scaled entry is formed, as doc/ldl.rst requires. The rounded row leaves with
``em_i`` in its ``exponent`` field, one row a cycle as before.

For example, take the row of a weak layer i with ``c_i = 5`` and a diagonal ``M_ii = 1.5 * 2^-3``, and an entry
toward a strong column j with ``c_j = 0`` of ``M_ij = 1.25 * 2^-9``. Their ``e - c_j`` are -8 and -9, so
``em_i = 22``, ``M16_ii = 1.5 * 2^14 = 24576`` and ``M16_ij = 1.25 * 2^13 = 10240``. Without the shifts the row
would have ``em_i = 17`` and ``M16_ij = 320``, a value of 9 bits.

The statistics of a PRB leave one a cycle on ``ldl_sinr_stat`` while rows 0 to 6 go out on ``ldl_seq_minv``.
Row 7 (``last`` = 1) is held back until smo_sinr has taken every statistic of the PRB, and it becomes valid
at the earliest in the cycle after the last statistic was taken. A consumer that has received row 7 therefore
knows that the PRB's statistics are in smo_sinr. smo_seq relies on this when a job stops early after a read
error: it forwards the job's end-of-job item only after it has received row 7 of every Gram it sent for the
job, so no statistic can reach smo_sinr after the job's end and land in the report or in the next job of the
slot. The statistics are sent in the first cycles of the output, so with smo_sinr taking one a cycle the wait
adds one cycle to a PRB of eight layers (row 7 waits for the valid of the eighth statistic to drop).

Precoding PRBs
--------------

In the precoder build (``PRECODER = 1``) a PRB of a precoding job runs the same program on ``A = G + alpha I``.
Nothing in the program changes. The differences sit in the load path, the reciprocal unit's front end, two
constants and the output. With ``PRECODER = 0`` all of them are tied to the constants of a detection PRB, and
the smo_prec port is absent in function (ready and response valid are 0, and its request valid is ignored).

When the configuration of a precoding job (``job_type`` 1) arrives, ``smo_ldl_whiten`` stores the job's alpha and
type for its slot and, in place of the 32 reciprocal square roots of a detection job, runs one reciprocal of
alpha on the reciprocal unit. The result, ``recip(alpha)``, is the upper clamp of ``a_i``. The whitening item of
the job is then sent with ``kmin`` = 0 and every ``wp`` = 0, so smo_seq sees a valid item and does not use it. No
noise variance is read. The program of a precoding PRB does not start before its slot's ``recip(alpha)`` has
landed, which takes about 20 cycles after the configuration. We do this so that the unit does not depend on
smo_seq taking the whitening item before it sends the Gram entries.

The PRB then differs from a detection PRB as follows.

========================= =========================================== ==========================================
step                      detection PRB                               precoding PRB
========================= =========================================== ==========================================
diagonal of A             ``fp(G'_ii * 2^-2E + 1)``                   ``fp(G'_ii * 2^-2E + alpha)``
pivot floor               1.0                                         alpha
clamp of ``a_i``          ``[recip(A_ii), 1.0]``                      ``[recip(A_ii), recip(alpha)]``
gain cap                  erases the whole PRB                        none
``c_Q`` and LLR scale     constants of the layer and job              both read as 1.0, so
                                                                      ``lambda_i = fp(1.0 * ra_i) = ra_i``
statistics                one per layer to smo_sinr                   none
row 7                     waits for the last statistic                does not wait
``beta`` of a row         from ``beta_i``                             0
========================= =========================================== ==========================================

The reliability test, the erasure of layers up to the last unreliable pivot, Z, B, the rows of M, their
exponents ``em_i`` and ``M16`` are those of a detection PRB. An erased layer reads a ``c_Q`` of zero and so gets ``lambda_i`` = +0, as in
a detection PRB. The program still computes ``U``, SINR, ``T`` and ``T2`` of a precoding PRB, and the output
drops them. Because the program is unchanged, a precoding PRB of eight layers takes 424 cycles, one fewer than a
detection PRB, since its row 7 has no statistics to wait for.

Each configuration overwrites its slot's type and alpha, so the job queue must not configure a slot while PRBs
of the previous job on that slot are still in smo_ldl. The LLR scale already relies on this, and a new job only
takes a slot after the job before it on that slot has completed.

Transform-precoded rows
-----------------------

A layer whose context has ``tp`` set is the layer of a transform-precoded UE. Phase 1 needs its row of M at the
fixed scale ``T1 = 2^13`` (binary32 0x46000000) in place of ``lambda_i`` (doc/arithmetic.rst, "Phase 1"). We
keep the program as it is and change what is written for that layer's lambda. Where the lane result that writes
``lambda_i`` is compared with ``Lmax_Q``, a TP layer takes T1 instead, so T1 is never capped, or +0 when the
layer is erased. The phases that form M then read it like any other lambda, and the row leaves with its own
exponent. The erasure has to be read here because T1 does not pass through the product ``K * ra`` that zeroes
the lambda of other erased layers. Every cap test has landed before the ``K`` phase issues (see `Assertions`_),
so the erased flags are final when the first lambda is written.

The row of a TP layer leaves with ``beta`` 0, because phase 2 demaps with the UE's own ``beta_TP``. Its statistic
is that of any layer, so smo_sinr finds ``a_i`` in ``inv_diag`` and the erased flag of the PRB. The statistic's
``noise`` field is +0 in exact mode.

T1 is a power of two, so every entry of the row is an entry of ``A^-1`` moved up by 13 powers of two, and so is
the row's largest part. For example, a TP layer alone with ``a_0`` near 0.6 and ``c_0 = 0`` has ``M_00`` near
4,915, ``em_0 = 2`` and ``M16_00`` near 19,661. The change costs a select on each lane's result and one on each
layer's beta, and no cycle. An eight-layer PRB with a TP row takes 425 cycles, as without one
(``make test T='ldl_tp_rows'``).

Whitening
---------

When a detection job's configuration arrives, ``smo_ldl_whiten`` keeps the port mask and the 32 noise variances
and converts one port a cycle. The clamped variance becomes a binary32 value, which splits into ``f_p`` and
``k_p``. An enabled port then adds one to every bin of a 16-bin count at or above its ``k_p``, so bin k holds the
number of enabled ports with ``k_p <= k``. That is the histogram already in prefix form, and bin 15 holds the
count N of enabled ports. In the next cycle the lower median ``kref`` is the number of bins that hold fewer than
``ceil(N / 2)`` ports, one compare a bin and a count of the results. In the cycle after that, every port with
``k_p`` below ``kfloor = max(0, kref - LDL_NOISE_FLOOR_STEPS)`` gets ``k_p = kfloor`` and ``f_p = 1.0`` in place,
and ``kmin`` becomes the larger of the smallest enabled ``k_p`` and ``kfloor``. The 32 reciprocal square roots
then issue as before, and ``wp_p`` is formed from the floored ``k_p``. The median and the floor add two cycles to
a job's whitening, with no sort and no search over the bins.

Every configuration gives exactly one whitening item, sent in the order the configurations came. smo_seq
holds a job's end-of-job item until it has taken the job's item, so an item that is late (the job stopped
before its first PRB, or PRBs of the other slot kept the reciprocal unit busy) is still used for its own job.
An item waits only while smo_seq still holds the factors of the slot's previous job, which never happens
once that job has completed.

``LDL_NOISE_FLOOR_STEPS`` is 3, in ``smo_ldl_pkg``, the value doc/ldl.rst gives. For example, 31 ports near 12000
(``k_p = 6``) and one dead port give bins 0 to 5 of 1 and bins 6 to 15 of 32, so ``kref = 6``, ``kfloor = 3``, the
dead port is read as ``4^3`` and ``kmin = 3``. Each port near 12000 then gets a ``wp_p`` of about 2,400 instead of
about 300.

Ports
-----

The scalar-service ports are listed under `Scalar service`_.

Types are in ``rtl/smo_pkg.sv``. A name ending in ``*`` stands for the signals with that prefix, which for a
handshake are valid, ready and payload.

====================  ====  ====================================================================================
port                  dir   use
====================  ====  ====================================================================================
``jobq_ldl_cfg*``     in    the job's settings, with the noise variances of a detection job or the alpha of a
                            precoding job
``ldl_seq_whiten*``   out   the job's whitening factors ``wp`` and ``kmin``, one item a job
``seq_ldl_gram*``     in    Gram entries of exact-mode and precoding PRBs, upper triangle, with the exponent and
                            column shifts
``ldl_seq_minv*``     out   rows 0 to 7 of M, each with its exponent, erased flag and beta
``ldl_sinr_stat*``    out   one statistic per layer of a detection PRB
====================  ====  ====================================================================================

Modules
-------

``smo_ldl`` holds the register file with its scoreboard, the issue logic and the reciprocal unit's operand and
tag pipeline, and takes its reset release from ``smo_rst_stage`` (doc/architecture.rst, "Reset"). Its ready outputs
stay low while that stage holds the unit in reset. The other parts are modules of their own.

========================= ==========================================================================
module                    contents
========================= ==========================================================================
``smo_ldl_ctrl``          load, compute, drain and output states, and the context of the loading and
                          the running PRB (with alpha and ``recip(alpha)`` of a precoding PRB)
``smo_ldl_prog``          operation program: one group of lane operations or one reciprocal a cycle
``smo_ldl_clamp``         front end of the reciprocal unit: pivot floor, reliability test, gain clamp
                          and gain cap
``smo_ldl_lanes``         the four lanes with their operand registers and result tags
``smo_ldl_gram``          Gram load path
``smo_ldl_whiten``        whitening factors of a job, alpha and ``recip(alpha)`` of a precoding job
``smo_ldl_service``       request buffers, arbitration and responses of the scalar service
``smo_ldl_out``           rounding and output of the rows of M, and the per-layer statistics
``smo_ldl_pkg``           types, program encoding and the binary32 conversion helpers
========================= ==========================================================================

Units and pipeline
------------------

========================= ======================================================================== =========
unit                      contents                                                                 latency
========================= ======================================================================== =========
``smo_ldl_cmac`` (x4)     four binary32 multipliers, two adders for the product, two to accumulate  9
``smo_ldl_recip``         256-entry seed table, three multipliers and one adder (Newton step)      14
Gram load path            input register, integer to binary32, scaling by 2^-2E, +1 on the         6
                          diagonal
========================= ======================================================================== =========

The binary32 multiplier (``smo_ldl_fmul``) has three stages: two 24x12 partial products, their sum, then
normalization and rounding. The adder (``smo_ldl_fadd``) has three stages: ordering by magnitude, alignment and
add, then normalization and rounding. With the operand read, a dependent lane operation can issue 11 cycles after
its producer, and a dependent use of a reciprocal 16 cycles after it.

Scalar service
--------------

Two requesters share the scalar service, smo_sinr and smo_ssor, and in the precoder build a third, smo_prec.
Each has its own port, with the same request and response types (``smo_scalar_req_t``, ``smo_scalar_rsp_t``) and
the same rules.

====================== ====== ==================================================================
port                   dir    meaning
====================== ====== ==================================================================
``sinr_ldl_req_valid`` in     request from smo_sinr (op, tag, a, b)
``sinr_ldl_req_ready`` out    low while the smo_sinr request buffer is full
``ldl_sinr_rsp_valid`` out    one-cycle response to smo_sinr (tag, result), no ready
``ssor_ldl_req_valid`` in     request from smo_ssor
``ssor_ldl_req_ready`` out    low while the smo_ssor request buffer is full
``ldl_ssor_rsp_valid`` out    one-cycle response to smo_ssor, no ready
``prec_ldl_req_valid`` in     request from smo_prec, ignored when ``PRECODER = 0``
``prec_ldl_req_ready`` out    low while the smo_prec request buffer is full, always low when
                              ``PRECODER = 0``
``ldl_prec_rsp_valid`` out    one-cycle response to smo_prec, no ready, never valid when
                              ``PRECODER = 0``
====================== ====== ==================================================================

smo_prec asks for ``RSQRT`` only, about eight times a PRB, on the binary32 value of a row norm (an integer from 1
to 2^36). Its port still accepts every operation code, like the other two.

Each port takes one request into a one-entry buffer, and ready is low while the buffer is full, so a requester
can hand over a request every second cycle at most. A response carries the request's tag, and the responses of
one port come back in the order of its requests. A requester must not reuse a tag that is still waiting for its
response, and it must take every response in the cycle it is valid. Operation codes 4 to 7 are reserved and
are executed as a multiply.

A multiply or add issues on lane 3 in a cycle where the waiting group has no operation on lane 3, whether that
group issues or not. A reciprocal or reciprocal square root issues in a cycle where neither the program nor the
whitening uses the reciprocal unit. The lane operand registers load from the waiting group's sources every
cycle, so the scoreboard decision only sets the lane's valid tag and stays off the register-file read path.

The order of the responses is kept at issue. Each port has a 16-bit reservation vector with one bit per cycle
ahead, set for the cycle in which an issued operation returns. A request issues only if no bit of its port is
set at or beyond the cycle of its own response. A reciprocal (16 cycles from issue to response) therefore never
waits, and a multiply or add (11 cycles) waits until the port's last reciprocal is less than 11 cycles from its
response, at most five cycles.

The units are shared in this order of priority:

#. the program of the current PRB (lanes and reciprocal),
#. the whitening of a new job (reciprocal only),
#. the service ports, in round robin.

With two ports, when both can issue on the same unit in the same cycle, a one-bit pointer picks the winner. It
moves to the other port whenever only one port is served in a cycle, so a port that loses a tie wins the next
one. With three ports each unit (lane 3 and the reciprocal unit) has a pointer of its own, which moves to the
port after the winner whenever the unit takes a request. A shared pointer is not fair with three ports, because
a winner on one unit could move it past a port that lost on the other. A waiting port is therefore served
after at most two grants of its unit to the other ports. The service only fills cycles that the program and the
whitening leave free, so it never delays a PRB. ``tb_ldl`` runs every PRB of its cycle-count case once with the
service idle and once with every port at full rate and fails unless both take the same number of cycles.
The program in turn cannot hold a unit forever: every PRB ends with an output phase in which no group is
waiting, and the whitening issues 32 operations a job. Responses have no ready and the buffers never wait on
each other, so there is no cycle of waits and the arbitration cannot deadlock. The checker asserts that a
buffered request never waits more than 15 cycles in which the unit it needs is free.

Register file
-------------

The four banks of 36 complex entries and the 80 per-layer scalars are flops. In the first form of the unit every
lane could read every entry for each of its three operands, and synthesis built each bank with 22 read ports (12
lane operands, two for the reciprocal unit and eight for the output) and the scalars with 54. That network of
multiplexers was most of the unit's cells and, after placement, most of its wires (doc/ldl.rst, "Wiring of the
factorization unit").

The register file is now banked by the lane that reads it. Because a group stays in one row and a lane takes the
columns ``y`` with ``y mod 4`` equal to its number, every operand of a lane's operation lies in a known part of the
file. Each port has a view, a constant mask of the entries it can name, and synthesis drops every entry outside it.

=================================== =============================================================================
port                                view
=================================== =============================================================================
lane accumulator ``c``              upper-triangle entries whose column is the lane modulo 4, and the constants
lane operand ``b`` and destination  entries whose row or column is the lane modulo 4, the scalars of the layers
                                    that are the lane modulo 4, and the constants
lane operand ``a``                  the shared operand of the group, or in the scalar phases the lane's own
                                    layers' scalars
shared operand (one for the group)  every entry
reciprocal source and destination   diagonal entries, every scalar and the constants
output row                          the fixed entries of each column of M
=================================== =============================================================================

The shared operand is the one that stays the same along a row: ``P_row,k`` in the accumulation of B, the
reciprocal pivot ``P_jj`` in the row of the factor and in P, ``S_j,row`` in the update, ``N_row,j`` in the inverse
of the factor, ``lambda_row`` in the rows of M, and the LLR scale and 1.0 in the ``K`` and ``U`` phases. Where that
operand was the second factor of the product in doc/ldl.rst we hand it over as the first. A binary32 product
commutes bit for bit, and so do the two sums of the complex product, so no result changes. For example, in the
update of column ``j = 1`` the group for row 3 and columns 3 to 6 reads ``conj(S_1,3)`` once for all four lanes,
and lanes 3, 0, 1 and 2 read ``N_1,3`` to ``N_1,6`` from their own entries and accumulate into ``S_3,3`` to
``S_3,6``.

Groups that stop at the end of a row cost nine cycles on an eight-layer PRB (425 cycles from the first Gram entry
to the last row of M, against 416 before, of which the Gram input register is one), well inside the budget of
576 (`Measured figures`_).

Storage
-------

All storage is flops; no array is over 4,096 bits.

=============================== ============================ =======
array                           contents                     bits
=============================== ============================ =======
S bank, 36 x 64                 A, then the factorization    2,304
N bank, 36 x 64                 factor rows, inverse factor  2,304
P bank, 36 x 64                 reciprocal pivots, P, M      2,304
B bank, 36 x 64                 A^-1 accumulation, M         2,304
per-layer scalars, 80 x 32      a, U, SINR, lambda, beta     2,560
whitening, 32 x (4 + 32 + 16)   k, f and wp per port         1,664
noise floor, 16 x 6 + 4         prefix count and ``kref``    100
precoding, 2 x 64 + 64          alpha and ``recip(alpha)``   192
                                per slot and of the PRB,
                                precoder build only
=============================== ============================ =======

Registers
---------

``make synth UNIT=smo_ldl`` gives 26,668 registers for the uplink build and 27,006 for the precoder build (on
2bfc5d7, the first step of its ``make pnr``). The groups below were sorted by the instance names of an earlier
netlist of the uplink build (``build/synth/smo_ldl/netlist.v``, 26,498 registers before the register file was
banked) and have not been sorted again. The banked unit adds the Gram input register, the shared operand's
address in the group register and the local reset stage.

=============================== ======== =================================================================
group                           flops    contents
=============================== ======== =================================================================
register file                   11,776   S, N, P and B banks (4 x 2,304) and the per-layer scalars (2,560)
scoreboard                      224      one pending bit per register
lanes                           7,872    multiplier stages 2,816, adder stages 2,224, the accumulator
                                         operand carried through the multiply 1,536, operand registers
                                         772, result tags 500, subtract flags 24
whitening                       2,825    variances 1,024, ``f_p`` 960, ``wp`` 480, ``k_p`` 128, prefix
                                         count 96, LLR scale of both slots 42, the rest 95
reciprocal unit                 1,672    table, Newton step and their tag and operand pipeline
output                          880      row parts in stage A 400, row out 297, statistic out 117, the
                                         rest 66
Gram load path                  533      conversion stages
program and control             487      group register 192, PRB contexts 192 (of which the column
                                         shifts 64), the rest 103
scalar service                  229      request buffers and response registers
=============================== ======== =================================================================

Most of the whitening group is not needed for any PRB. Only the LLR scale is read by a PRB, and the variances,
``f_p``, ``k_p`` and the prefix count (about 2,200 flops) serve the whitening of a job, some 70 cycles a job.
They are listed here and not cut. The variances could go if the ports were converted straight from
``jobq_ldl_cfg`` while its ready stays low, but smo_ssor and smo_prec take the same configuration at the same
handshake, so that change reaches three units and the job queue's timing and was left alone. ``f_p`` could be
formed again from the variance at issue, at the cost of the conversion on the issue path of the reciprocal
unit. The 1,536 flops that carry each lane's accumulator operand through the multiply let the scoreboard read
all three operands at issue. Every other group is used by every PRB. The register file could be smaller, because
no step uses all four banks at once, but that would change the program and was not tried.

The per-row exponent of M keeps 8 flops (the row's largest exponent in stage A), the noise floor 100 (the prefix
count and ``kref``) and the column shifts 64 (the shifts of the loading and the running PRB), and stage A keeps 25
bits of each part of a row.

Area
----

Synthesized alone at the slow corner, the unit is 21,862 um2 (150,550 cells) in the uplink build and 22,710 um2
(157,098 cells) in the precoder build (``make synth UNIT=smo_ldl``, ``BUILD=precoder``, on 2bfc5d7). Banking the
register file by lane is what keeps it under half of the array's area.

Measured figures
----------------

================================================ =============== ==============================================
figure                                           value           how measured
================================================ =============== ==============================================
cycles from first Gram entry to last row of M,   425             ``tb_ldl`` (``dv/units/ldl/tests.list``),
8 layers, Gram at one entry a cycle, no stalls                   printed at the end of every run
per-PRB budget (apply of the previous PRB)       576             the schedule of :doc:`../architecture`,
                                                                 checked by ``tb_ldl``
worst scaled residual of A A^-1 - I              1.18e-3         ``tb_ldl`` seeds 1 to 3 (``make test
                                                                 T='ldl_seed*'``)
stated bound of that residual, eight layers      0.0236          doc/ldl.rst, checked by ``tb_ldl`` on every
                                                                 PRB without an erased layer
worst residual / ``(eps + 4 n u) g_max``         0.77            ``tb_ldl`` seeds 1 to 3
largest ``g_max`` of a PRB with no erased layer  2137            ``tb_ldl`` seeds 1 to 3, limit 2^12 (1 + eps)
largest relative error of ``recip``              3.85e-6         ``tb_ldl``, all 2^23 mantissas of the model
worst SINR error of a kept layer against a       0.0095 dB       ``tb_ldl`` seeds 1 to 3
double-precision inverse of the same A
cycles from first Gram entry to last row of M,   424             ``make test T='ldl_precoder_seed*'``, where
precoding PRB, 8 layers, no stalls                               row 7 does not wait for statistics
worst scaled residual of ``A_a A_a^-1 - I``,     7.8e-6          ``make test T='ldl_precoder_seed*'``, i.i.d.
precoding                                                        and correlated channels
================================================ =============== ==============================================

The residual and its bound are defined in doc/ldl.rst ("Accuracy of the inverse"). ``tb_ldl`` takes the
residual from the model, whose rows of M the unit matches bit for bit, and checks both forms of the bound and
the limit ``g_max <= 2^12 (1 + eps)`` on every PRB with no erased layer. ``ldl_three_layer_dependence`` runs
three layers close to dependent (doc/ldl.rst, "Gain cap") at 10 to 50 dB. Every pivot passes the reliability
test there. In the run of ``make test T='ldl_three_layer_dependence'`` the gain cap erased 17 of the 27 PRBs
whole, and the 10 PRBs that kept their layers had ``g_max`` up to 3899, a residual up to 3.2e-3 and a SINR
within 0.027 dB of a double-precision inverse. The test fails unless both outcomes occur.

Identical columns
-----------------

The testbench has two directed cases for identical UE columns. In the first, every Gram entry is exactly 2^30 (16
ports of 2^14 at E = 1), for 2, 5 and 8 layers. The computed second pivot lands thousands of times above the true
value of 2, as expected, but it fails the reliability test (its ratio to A_11 is below 2^-12), so layers 0 and 1
are erased and their rows, lambda and beta are zero. In the second, layers 0 and 1 differ by one LSB on two ports,
at 0 to 40 dB. At 30 and 40 dB both layers are erased. Below that the pivot stays above 2^-12 of the diagonal,
nothing is erased, and the reported SINR agrees with a double-precision inverse to within the figure above. No
i.i.d. or correlated channel from 0 to 30 dB is erased in any run.

Assertions
----------

``smo_ldl_chk`` checks that every output holds valid and payload until taken, that every input does the same,
that Gram entries are in the upper triangle with one to eight layers, that the rows of a PRB leave in order, that
erased rows and statistics are zero, and that the count of operations in flight stays bounded. At every pivot
it checks that the pivot after the floor is at least one (``a_pivot_floor``) and recomputes the reliability
test of the raw pivot, which also marks a zero, negative or subnormal pivot (``a_pivot_reliability``). At every
clamp of a gain it recomputes the gain cap as an exponent difference (``a_gain_cap``), and it checks that no
``c_Q`` constant is read while the cap test of some layer is still to come (``a_erasure_settled``). The program
guarantees the latter by running the ``U`` phase, which reads every clamped gain, ahead of the ``K`` phase.
``a_tp_lambda_settled`` checks the same for the lambda of a transform-precoded layer, which reads the erased flags
when it is written, and ``a_tp_beta_zero`` that the row of such a layer leaves with beta 0. These
assertions run in the unit and in every top-level test. On the service
ports it checks that the responses of each port follow the order of its requests (``a_rsp_in_order``) and that
no buffered request waits more than 15 cycles of a free unit (``a_service_no_starve``), on the smo_prec port too
in the precoder build. Without the precoder ``a_prec_port_idle`` checks that the smo_prec port never shows ready
or a response. The assertion ``a_last_row_after_stats`` checks that row 7 of a detection PRB is valid only after
the last statistic of the same slot and PRB has been taken. For a precoding PRB ``a_prec_no_stat`` and
``a_prec_beta_zero`` check that no statistic is sent and that every row has ``beta`` 0, and ``a_pivot_floor``
takes alpha as the floor. ``a_row_exponent`` checks that every row of M that is not zero has a part of magnitude
2^14 or more, and that a row of zeros has exponent 0. ``a_row_exponent_range`` checks that every kept row of a
detection PRB that is not zero has ``em_i`` from -13 to 39, the range doc/arithmetic.rst derives for any column
shifts. On the input, ``a_gram_shift_stable`` checks that every Gram entry of a PRB carries the shifts of its first
entry, and ``a_gram_shift_unused_zero`` that the shifts at and above the layer count are zero. ``a_whiten_floor`` checks, when a detection job's whitening
item is valid, that no port's ``k_p`` lies below the floor and that ``kmin`` is at or above it. ``a_lane_view``
checks that every operand and destination of a waiting group lies in the view of its lane, and ``a_recip_view``
that the reciprocal unit names only diagonal entries and scalars. An access outside a view would read zero or
write nowhere, because the register file has no path for it. A scratch copy of the RTL that placed each operation
on the lane of its step instead of its column failed ``ldl_seed1`` on ``a_lane_view``.

Testbench
---------

``dv/units/ldl/tb_ldl.sv`` drives configurations, Gram entries and scalar requests on both service ports with
random gaps, and random ready on every output. Requests on both ports use all sixteen tags and all four
operations, and each port checks that its responses arrive in request order. The expected values come from ``ldl_model.c``, which follows doc/ldl.rst with C ``float``
arithmetic and builds its seed tables from the formulas by integer arithmetic (independently of the table
generator). The channels are i.i.d. Rayleigh and exponentially correlated (rho 0.7 across layers) at 0 to 30 dB
with 1 to 8 layers, plus the identical-column cases, and correlated channels whose layer powers are spread
evenly over 30 dB. For every PRB the testbench checks that each row of the model's M that is not zero peaks in
[2^14, 2^15) against its own exponent.

Every Gram entry carries column shifts. Each PRB gets a shift from 0 to 15 per layer from a generator of its own,
seeded from the test's seed, so the rest of the stimulus is drawn as it was before the shifts, and the shifts at
and above the layer count are 0. Consecutive PRBs thus differ in their shifts while one loads and the other sends
its rows. Directed PRBs of 1, 4 and 8 layers on i.i.d. and correlated channels, and of 2, 5 and 8 layers spread
over 30 dB, take all shifts 0, all 15, shifts spread from 15 down to 1 and the shifts of the generated columns
by the tile exponent rule, in detection and in precoding PRBs. One 256-QAM layer at LLR scale 1 with
``c_0 = 15`` must give ``em_0 = 39``, the top of the range. Detection PRBs of 2 to 8 layers with ``c_(n-1) = 0``
and every other shift 15 put the largest part of most rows in the last used column, and the run fails unless some
row peaks in that column's imaginary part alone, both below eight layers and at eight. On seeds 1 to 3 of both
builds (``make test T='ldl_*'``) there were 15 to 29 such rows below eight layers and 4 to 10 at eight. A run prints how often each shift value was driven
and the range of ``em_i`` over the kept rows of detection PRBs, and fails if some value from 0 to 15 was never
driven. On seeds 1 to 3 of both builds every value was driven 23 times or more, and the kept rows had ``em_i``
from 0 to 39. No test reaches the bottom of the range at -13. Two scratch copies of the RTL, one that ignored the
shifts and one that used the shifts of the loading PRB for the rows going out, both failed ``ldl_seed1``.

The directed cases of the noise floor put 31 ports between 11000 and 13000
beside one dead port, one port 36 dB louder or one port 10 dB quieter, and then enable one port alone (the dead
one and the quiet one) or none. Besides the bit-exact check of the whitening item, each case checks ``kmin``
against the value worked out by hand (3, 6, 5, 0, 5 and 0), the dead port's ``wp`` of 32767 and a ``wp`` of at
least 2048 on every other port beside it. Every run starts with a directed case of the scalar
service. On the smo_sinr port it asks for the reciprocal of +0, -0, subnormal and negative operands (result +0)
alternating with valid ones, including operands whose reciprocal is flushed to +0. At the same time the smo_ssor
port asks for the reciprocal square root of the same invalid operands, alternating with edges of ``f`` (1, just
below 2 and 4) and of the exponent range. The case runs once on an idle unit, once beside the whitening and twice
beside a PRB, so the reciprocal unit also sees these operands next to the program's own. Both ports then send at
full rate for 2,000 cycles on an idle unit and beside a whitening, and again while the PRBs of the cycle count
run. Each PRB of the cycle count runs twice, once with the service idle and once with every port at full rate,
and the two counts must be equal. For fairness every port then sends at full rate for 1,000 cycles, first
reciprocals only and then multiplies and adds only, and each port must get at least a third of the responses (a
quarter with three ports). Each port can hand over a request every second cycle, so with three ports a unit that
favoured one would starve another. The runs give 500 and 500 responses with two ports and 333, 333 and 334 with
three. ``ldl_service_recip`` runs these cases alone. A reset is applied in the middle of a PRB, and the first
transfer after it is a configuration in the first cycle. The tests (``make test T='ldl_*'``) pass under the
simulator on seeds 1 to 3, and ``ldl_verilator`` builds the same testbench in Verilator (``--binary --timing
--assert``) and passes on seeds 1 to 3, and on the transform-precoded cases of seed 8 (seed 9 in the precoder
build).

The precoder build of the testbench (``params=PRECODER=1``, the ``ldl_precoder_*`` tests) runs all of the above
with the smo_prec port busy whenever the other two are, and then precoding jobs. Three quarters of the smo_prec
requests are ``RSQRT`` of the binary32 value of an integer from 1 to 2^36, the rest are random operations like
those of the other ports, and every response is checked bit for bit against the model's ``rsqrt``. The expected
rows of a precoding PRB come from ``ldl_model_prec_prb`` in ``ldl_model.c``, written from doc/precoder.rst on the
same factorization code as the detection model. The precoding cases are:

* four jobs of 15 PRBs with 1 to 8 layers, i.i.d. and correlated, with alpha from 0 to 20 dB and the channel
  power 0 to 30 dB above alpha,
* identical columns (every Gram entry 2^30) for 2, 5 and 8 layers with alpha 1 and 256, where layers 0 and 1
  must be erased,
* two layers one LSB apart and three layers close to dependent, with alpha from 0 to 30 dB and the channel 0 to
  40 dB above it,
* 40 PRBs with layers 0 and 1 one LSB apart at 70 dB and alpha 10 dB, where about one second pivot in ten is
  computed below alpha and floored, and the later layers are kept,
* a detection job and a precoding job on the two slots, their PRBs alternating,
* four 8-layer PRBs twice each for the cycle count, idle and with all three ports at full rate,
* a precoding PRB and a detection PRB after the reset.

``ldl_tp_rows`` and ``ldl_precoder_tp_rows`` (``+tp``) run exact-mode PRBs with transform-precoded rows. Their
expected values come from the block's C model (``smo_ldl_prb_tp`` in ``dv/model/smo_arith.c``, called through
``ldl_tp_model.c``), and the testbench also checks that the C model and ``ldl_model.c`` agree on every other row
and on every statistic. A TP row must leave with ``beta`` 0. The cases are:

* one TP layer at each position of PRBs of 1 to 8 layers, and two TP layers in some of them, on i.i.d., correlated
  and spread channels at 0 to 30 dB, on two slots with different LLR scales,
* a TP layer alone and beside five others with the column shifts all 0, all 15 and spread, at 0 and 30 dB,
* layers 0 and 1 one LSB apart at 30 and 40 dB, with the TP layer at 0 or 1 (erased by a pivot) or at 2 (kept
  beside the erased layers), and identical columns at 2^30 with the TP layer last,
* three layers close to dependent at 20 to 50 dB, where the gain cap erases the whole PRB from about 25 dB,
* a job of LLR scale 0, where every other row is zero and the TP row keeps its scale,
* two eight-layer PRBs at full rate with and without a TP row, whose cycle counts must be equal.

The run fails unless a TP row was kept beside erased layers, kept at LLR scale 0, erased by a pivot and erased
with the whole PRB, and it fails on a kept TP row with ``em_i`` outside 1 to 52. On seeds 8 and 9 there were 63
kept TP rows, 6 erased by a pivot and 14 erased with the whole PRB, and the kept rows had ``em_i`` from 4 to 32
and from 6 to 32. Three scratch copies of the RTL were run on ``ldl_tp_rows`` as deliberate test bugs: T1 replaced
by 2^12, the erasure not read (T1 on an erased row) and beta not zeroed on a TP row. All three failed.

Every alpha of these cases lies in the valid range of 1 to 2^64. ``ldl_precoder_alpha_one`` runs 24 PRBs of
near-dependent layers (layers one LSB apart and three layers close to dependent, 3 to 8 layers) at alpha 1.0
exactly, and ``ldl_precoder_tiny_alpha`` the same PRBs at alpha 2^-20 and the smallest normal number (see
below). ``ldl_precoder_upper_clamp`` gives the unit Hermitian inputs that are not Gram matrices (a zero or small
diagonal under larger off-diagonal entries), so that ``a_i`` of a kept layer reaches its upper clamp at
``recip(alpha)``, which no positive semidefinite input of the block reaches. The clamp stage counts the cycles in
which it clamps, and every row of M is checked against the model.

The uplink build drives random requests on the smo_prec port and fails if it ever shows ready or a response.

``ldl_prec_model_xcheck`` compiles ``ldl_model.c`` with ``dv/model/smo_prec_model.c`` and compares
``ldl_model_prec_prb`` with that model's own factorization of a precoding PRB on 5,000 PRBs of every channel kind,
with alpha from 0 to 30 dB (up to 1.5 * 2^62 on every 25th PRB) and the channel power 0 to 30 dB above it. It
and on 400 more PRBs of correlated layers spread over 30 dB, and finds no difference in the row exponents, ``M16``
or the erased flags. ``ldl_prec_model_xcheck_alpha_one`` does the same at alpha 1.0 and finds none either.
``ldl_precoder_verilator`` runs the precoder build in Verilator on seeds 1 to 3.

Gram entries are driven by one ``always`` block that writes valid once a cycle. This is a workaround. A
stimulus task that drops valid after a transfer and raises it again for the next entry in the same time step
loses the second write in Verilator 5.052, which keeps the first of two nonblocking writes to one variable made
in one time step by a process that waits on an event. The entry is then counted as sent while valid stays low,
and the PRB waits forever on the scoreboard bits of the missing entries.

Known limits
------------

* SSOR jobs are not told apart: an SSOR job is factorized as a detection job.
* Validation keeps alpha from 1 to below 2^64 (rule 18). Below that range, with alpha of 2^-20 or the smallest
  normal number and near-dependent layers (two layers one LSB apart, three layers close to dependent), the floored
  pivots give reciprocals up to 2^126 and binary32 intermediates overflow, and the arithmetic defines no result.
  The unit saturates to an exponent field of 255 and reads it as a number, the unit model keeps IEEE infinities
  and NaNs, and the job model reads NaN differently again. ``ldl_precoder_tiny_alpha`` (66 errors on seed 6, among
  them the row check's own on the unit model's rows of NaN) and ``ldl_prec_model_xcheck_tiny_alpha`` (126 of 5,000
  PRBs differ) are kept as known-fail for that reason. The same cases at alpha 1.0, the smallest valid value, pass bit for bit (``ldl_precoder_alpha_one`` and
  ``ldl_prec_model_xcheck_alpha_one``).
* The upper clamp of ``a_i`` at ``recip(alpha)`` is reached only by ``ldl_precoder_upper_clamp``, whose inputs
  are not Gram matrices. For a Gram matrix ``a_i'`` is at most ``1 / alpha`` in exact arithmetic, and a one-off
  search of 200,000 PRBs of the unit model (alpha 0 to 60 dB, channel power -10 to 60 dB, every channel kind), run
  outside the test list, found no kept layer with ``a_i'`` above ``recip(alpha)``, so no test with real channels
  reaches it. The pivot floor at alpha is reached by the case of layers one
  LSB apart at 70 dB with alpha 10 dB, where ``a_pivot_floor`` catches a floor at 1.0.
* Synthesis at the slow corner gives +25 ps by the layout estimate and -338 ps under ideal clocks for the uplink
  build, and -115 ps and -371 ps for the precoder build, worst on a lane multiplier (``u_lanes.lane_b_q[0]``
  into ``prod_low_s1`` of ``u_mul_rr``), on 2bfc5d7 (``make synth UNIT=smo_ldl``, ``BUILD=precoder``). These lane
  and program paths move by up to 100 ps from one run to the next without a change of their own logic. Both
  layouts meet, by +105.5 ps (uplink, ca7e05d) and +29.2 ps (precoder build, 31f87f1) of setup at WC
  (:doc:`../signoff`, "Sign-off of release 1.1").
* The four lane positions of a group are found in parallel, the loop bounds of the program are registered, and
  the lane operand registers do not wait for the issue decision, each to keep the program's chain and the issue
  path off the worst paths. Two deeper pipelines of the adder and the multiplier were tried and dropped: synthesis
  merged or retimed the added registers, so neither was faster, and both cost cycles a PRB.
