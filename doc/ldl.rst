Arithmetic of smo_ldl and smo_sinr
==================================

This is the exact arithmetic of the factorization unit (smo_ldl) and of the report unit (smo_sinr). The reference
model reproduces it bit for bit, and the RTL follows it. Only the order of operations that produce a value is
fixed here, and the hardware may schedule independent operations in any order.

A precoding job of the precoder build uses the same operations with alpha in place of the identity. It changes
the diagonal of A, the pivot floor and the per-layer scalars as doc/precoder.rst defines, and has no gain cap and
no statistics. The rest of this page holds for it unchanged.

Notation
--------

All floating-point values are IEEE binary32. ``a + b``, ``a - b`` and ``a * b`` written inside ``fp( )`` are single
binary32 operations, rounded to nearest even. There is no fused multiply-add. A result below the smallest normal
number is flushed to +0, and an operand with a zero exponent field is read as zero. Neither happens for inputs in
range. Multiplying by a power of two (``x * 2^k``) and negating are exact and are done on the exponent or sign
field. Every value this document defines as an output is the same whatever sign a zero intermediate carries, so
signed zeros need no rule.

For complex values ``a = (ar, ai)`` and ``b = (br, bi)`` we use these operations.

========================= ===============================================================================
operation                 definition
========================= ===============================================================================
``cmul(a, b)``            ``( fp(fp(ar*br) - fp(ai*bi)) , fp(fp(ar*bi) + fp(ai*br)) )``
``acc(c, a, b)``          ``( fp(cr + pr) , fp(ci + pi) )`` with ``p = cmul(a, b)``
``scale(a, x)``           ``( fp(ar*x) , fp(ai*x) )`` for a real ``x``
``conj(a)``               ``(ar, -ai)``, exact
========================= ===============================================================================

``n`` is the number of layers of the PRB (1 to 8). Indices run from 0 to n-1.

Reciprocal and reciprocal square root
-------------------------------------

Both functions start from a 256-entry table and take one Newton step in binary32. Every table entry lies in
[0.5, 1), so it is stored as the 23 fraction bits of a binary32 value with biased exponent 126. The tables are
written by ``rtl/gen/gen_recip_table.py`` into ``rtl/smo_ldl_table.sv``. Entry ``i`` is the binary32 value nearest
to the exact real number below (no entry lies at a tie).

========== ========================================= ==========================================================
table      index ``i``                               entry ``T[i]``
========== ========================================= ==========================================================
recip      fraction bits 22:15 of the operand        ``1 / (1 + (i + 0.5)/256)``, that is ``512 / (513 + 2i)``
rsqrt      ``i < 128``: operand in [1, 2),           ``1 / sqrt(1 + (i + 0.5)/128)``
           ``i = fraction bits 22:16``
rsqrt      ``i >= 128``: operand in [2, 4),          ``1 / sqrt(2 * (1 + (i - 128 + 0.5)/128))``
           ``i = 128 + fraction bits 22:16``
========== ========================================= ==========================================================

``recip(x)`` for a positive normal ``x = m * 2^e`` with ``m`` in [1, 2):

#. ``y0 = T_recip[i]``, ``m`` = ``x`` with its exponent field set to 127.
#. ``t = fp(m * y0)``, ``u = fp(2.0 - t)``, ``y1 = fp(y0 * u)``.
#. ``recip(x) = y1 * 2^-e`` (exact). ``y1`` lies in (0.5, 1].

``recip(x)`` of zero or of a negative value is +0. The factorization never asks for one.

``rsqrt(f)`` is only used for ``f`` in [1, 4):

#. ``y0 = T_rsqrt[i]`` with the index of the table above, ``h = f * 2^-1`` (exact).
#. ``t = fp(y0 * y0)``, ``t2 = fp(h * t)``, ``u = fp(1.5 - t2)``, ``y1 = fp(y0 * u)``.
#. ``rsqrt(f) = y1``.

In exact arithmetic the Newton step lands low by about the square of the seed error. With an 8-bit index the
seed is within about 2^-9, so ``recip`` carries a relative error of up to about 2^-18, mostly downwards. The
binary32 roundings of ``t``, ``u`` and ``y1`` can still put the result above the true reciprocal, by up to
about one unit in the last place of ``y1`` (a relative error of up to about 1.5e-7). The reliability test
below is sized for an error of 2^-18 in either direction.

Whitening factors (once per job)
--------------------------------

For each enabled port ``p`` (port_mask bit set):

#. ``v = min(max(var_p, 1), 0xFFFFFF00)`` as an unsigned integer. The upper clamp keeps ``fp(v)`` below 2^32, so
   ``k`` below stays at most 15.
#. ``x = fp(v)`` (unsigned integer to binary32, round to nearest even). ``E`` is the unbiased exponent of ``x``
   (0 to 31), ``k_p = floor(E / 2)``, ``f_p = x * 4^-k_p`` (exact, in [1, 4)).

The reference ``kref`` is the lower median of the enabled ports' ``k_p``: with ``N`` enabled ports, the smallest
``k`` for which at least ``ceil(N / 2)`` of them have ``k_p <= k``. The floor is ``kfloor = max(0, kref - 3)``. A
port with ``k_p < kfloor`` is floored: its ``k_p`` becomes ``kfloor`` and its ``f_p`` becomes 1.0. A port above the
reference keeps its own ``k_p`` and ``f_p``, however loud it is.

#. ``r_p = rsqrt(f_p)``, with ``f_p`` after the floor. It lies close to (0.25, 1], and the Newton step can land just
   below 0.5 for ``f_p`` near 4.

``kmin`` is the smallest ``k_p`` over enabled ports, after the floor, so ``kmin >= kfloor``. With
``s_p = k_p - kmin``, ``wp_p = min(32767, floor(r_p * 2^(15 - s_p) + 1/2))``, computed exactly (round half up of the
exact product). Disabled ports have ``wp_p = 0``. With no enabled port, ``kmin = 0`` and every ``wp_p = 0``. With
one enabled port, ``kref`` is that port's ``k_p`` and nothing is floored.

The floor is taken from the bulk of the ports, so that neither the quietest nor the loudest port sets the common
exponent. A dead antenna (zero samples, zero variance estimate) reads as variance 1 and would otherwise pull
``kmin`` to 0 and leave every other port's factor with a few bits. A port far louder than the rest (a blocker on one
antenna) keeps its variance and its own small factor, and the others keep theirs. For example, 31 ports of variance
12000 (``k_p = 6``, ``f_p = 2.93``) and one dead port give ``kref = 6`` and ``kfloor = 3``. The dead port is floored
to ``k_p = 3`` and ``f_p = 1``, so ``kmin = 3``, the other ports get ``s_p = 3`` and ``wp_p`` is about
``0.584 * 2^12 = 2393``. Without the floor ``kmin`` would be 0 and ``wp_p`` about 299. The floor bounds every
``s_p`` of a port at or below the median by 3, so such a port keeps at least eleven bits in ``wp_p``.

Conversion of the Gram entries
------------------------------

The Gram entry of row ``i`` and column ``j`` (``i <= j < n``) arrives as 40-bit signed integers ``G'`` with the
exponent ``E`` and the eight column shifts ``c_j``. Entries with a row or column at or above ``n`` are ignored. The
Gram is formed on the unshifted columns, so the shifts take no part in the conversion and the factorization. They
are used only when the rows of M are formed.

#. ``A_ij = ( fp(G'_re) * 2^-2E , fp(G'_im) * 2^-2E )`` for ``i < j``, where ``fp( )`` converts a signed integer
   to binary32 with round to nearest even.
#. ``A_ii = fp(fp(G'_ii,re) * 2^-2E + 1.0)``, real. The imaginary part of a diagonal entry is ignored.

Factorization
-------------

The factorization works in place on the upper triangle ``S`` (``S = A`` at the start). For ``j = 0, 1, .., n-1``
in turn:

#. ``p_j = Re S_jj`` (the pivot before the floor).
#. Reliability: pivot ``j`` is unreliable when ``fp(p_j * 2^12) < A_jj``. A negative or zero pivot is always
   unreliable.
#. Floor: ``d_j = p_j`` if ``p_j >= 1.0``, else ``d_j = 1.0``. ``r_j = recip(d_j)``.
#. Row of the factor, stored negated: ``N_jt = -scale(S_jt, r_j)`` for ``t = j+1 .. n-1``.
   (``-N_jt`` is ``conj(L_tj)`` of ``A = L D L^H``.)
#. Update: for every ``i`` and ``t`` with ``j < i <= t < n``, ``S_it = acc(S_it, conj(S_ji), N_jt)``.
   On the diagonal (``t = i``) only the real part is kept.

For a fixed entry the updates therefore run for ``j`` ascending, which is
``S_it = (((A_it - u_0) - u_1) - ..)`` evaluated left to right.

Layer ``i`` is erased when any pivot ``j >= i`` is unreliable. The test compares the pivot with the diagonal it
came from: below a ratio of 2^-12 the error of ``recip`` (about 2^-18 of ``A_jj``) is more than 2^-6 of
the pivot itself, so the pivot, and every ``a_i`` that uses ``r_j``, cannot be trusted. Identical UE columns are
the typical case. There the true second pivot is about 2, while the computed one can be 2 + 2^12 for Gram entries
of 2^30. The test erases both layers, so their LLRs are zero instead of wrong at full confidence.

Inverse of the factor
---------------------

``Z`` is the inverse of the unit upper factor ``L^H``. It is built in place of ``N`` (``Z_it = N_it`` at the
start, ``i < t``). For ``k = 1 .. n-2``, and for every ``i < k`` and ``t > k``:
``Z_it = acc(Z_it, Z_ik, N_kt)``. For a fixed entry the terms are added for ``k`` ascending, so
``Z_it = N_it + sum_{k=i+1}^{t-1} cmul(Z_ik, N_kt)`` evaluated left to right. ``Z_ii = 1``.

Inverse of A
------------

``A^-1 = Z D^-1 Z^H``, so for ``i <= j``, ``(A^-1)_ij = sum_{k>=j} Z_ik r_k conj(Z_jk)``:

#. ``P_ik = scale(Z_ik, r_k)`` for ``k > i``, and ``P_ii = (r_i, 0)``.
#. ``B_ij = P_ij``, then for ``k = j+1 .. n-1`` in ascending order ``B_ij = acc(B_ij, P_ik, conj(Z_jk))``.
#. ``B_ij`` is ``(A^-1)_ij`` for ``i < j``. The raw diagonal is ``a_i' = Re B_ii``.

Every term of ``Re B_ii`` is a product of two numbers of the same sign, so ``a_i'`` is a sum of positive terms
and keeps its relative precision at high SINR. The gain is never formed as one minus a value close to one.

Gain cap
--------

``A_ii a_i'`` is the diagonal ``g_i`` of the scaled inverse (see below). It is at least one, and it is large when
layer i is close to a combination of the other layers. Every layer of the PRB is erased when some layer ``i``
that no unreliable pivot erases has

``a_i' > recip(A_ii) * 2^12``

where ``recip(A_ii)`` is the lower clamp of ``a_i`` below and the scaling is exact. Both sides are positive
binary32 values, so the test is a compare of their bit patterns, and it needs no multiplier. In words, a kept
layer with ``g_i`` above 2^12 erases the whole PRB.

A layer with ``g_i`` above 2^12 has ``1 + SINR_i = A_ii / g_i``, so ``1 + SINR_i`` lies more than 36 dB below
the ``A_ii`` the layer would have alone. Erasing it gives up little. Erasing its neighbours as well is what keeps the outputs right.
The error that ``recip`` puts into the inverse is not confined to the layer with the large ``g_i``. To first
order the relative error of every ``a_k'`` grows with the largest eigenvalue of the scaled inverse, which is at
least ``g_max``. Take three layers where layer 1 is layer 0 plus a small difference and layer 2 is mostly twenty
times that difference. From 30 dB on, layers 0 and 1 have ``g`` of 10^4 and more, while layer 2 stays far
below 2^12 with a high true SINR. Its computed ``a_2'`` still carries an error of similar relative size to those
of layers 0 and 1, so erasing only layers 0 and 1 would leave layer 2 with a wrong SINR and a wrong row of M.
The unit cannot tell which layers a near dependence reaches without forming the squared inverse, so it erases
them all.

Layers that an unreliable pivot erases take no part in the test, because their ``a_i'`` is built on a
floored pivot and is meaningless. Two identical columns therefore still erase only the layers up to the second
of them, as in the example above, while the later layers stay.

Accuracy of the inverse
-----------------------

The accuracy of the computed inverse ``X`` (``B`` above, completed as a Hermitian matrix) is measured by the
scaled residual ``r = max_ij |(A X - I)_ij| * sqrt(A_jj / A_ii)``, evaluated in double precision with ``A`` the
binary32 matrix after conversion. This is the largest entry of ``A~ X~ - I`` for the equilibrated matrix
``A~ = S A S`` with ``S = diag(A_ii^-1/2)`` and ``X~ = S^-1 X S^-1``, so the spread of layer powers drops out.
For every PRB in which no layer is erased

``r <= (eps + 4 n u) * g_max <= (eps + 4 n u) * 2^12 * (1 + eps)``

where ``u = 2^-24``, ``eps = 3.86e-6`` (2^-17.98) is the largest relative error of ``recip`` over all 2^23
mantissas, and ``g_max`` is the largest ``A_ii a_i'``, the largest diagonal entry of the scaled inverse. The
second form follows from the gain cap, which keeps ``a_i'`` at or below ``recip(A_ii) * 2^12`` and therefore
``g_i`` at or below ``2^12 (1 + eps)`` on every layer of such a PRB. It gives 0.0178 for two layers and 0.0236 for
eight.

The derivation goes as follows. The unit uses the same ``r_j`` in the row of the factor, in the update and in the
inverse. Apart from binary32 rounding it therefore computes the exact inverse of ``A + Delta``, where ``Delta``
is diagonal with ``Delta_jj = 1/r_j - d_j``, so ``|Delta_jj| <= eps d_j <= eps A_jj``. Then
``A X - I = -Delta X``, and entry ``(j, k)`` of the scaled residual is ``Delta_jj / A_jj`` times ``X~_jk``.
For a positive definite matrix ``|X~_jk| <= sqrt(X~_jj X~_kk) <= g_max``, which gives ``eps g_max``. Each entry
of ``S``, ``Z`` and ``B`` goes through at most ``n - 1`` multiply-accumulate steps of about four roundings each.
Taken to first order and amplified in the same way, they add ``4 n u g_max``. This term is an estimate of the
first-order rounding and not a strict worst case.

The pivot test alone does not bound ``g_max``. It does for two layers, where ``g_0 = g_1 = A_11 / d_1``, and
for the last layer of any PRB, where ``g_(n-1) = A_(n-1)(n-1) / d_(n-1)``, but not for three or more. With the
three layers of the example in "Gain cap", every pivot stays above ``2^-12 A_jj`` at 30 to 50 dB, partly because
the computed pivots are mostly rounding error, yet ``g_max`` reaches 10^4 to 10^6. Without the cap such a PRB
would keep all three layers with a residual far above the bound and SINRs that are several decibels off.
``ldl_three_layer_dependence`` runs these channels from 10 to 50 dB and checks the bound on every PRB that keeps
its layers.

PRBs with an erased layer are left out of the bound. When the gain cap has not erased the whole PRB, the erased
layers are layers 0 to ``J``, where ``J`` is the last unreliable pivot, and their pivots are by definition those for which the error of ``recip``,
amplified by ``A_jj / d_j``, exceeds 2^-6. The block of the kept layers is the inverse of a Schur complement
formed through those pivots, so ``A X - I`` is not small even in the rows and columns of the kept layers. The
outputs of the erased layers are zero, and the SINR of the kept layers is compared with a double-precision
inverse instead.

Per-layer scalars
-----------------

=========================== ====================================================================================
value                       definition
=========================== ====================================================================================
``a_i``                     ``min(max(a_i', recip(A_ii)), 1.0)``
``U_i``                     ``fp(1.0 - a_i)``
``ra_i``                    ``recip(a_i)``
``SINR_i``                  ``fp(U_i * ra_i)``
``s``                       ``llr_scale / 256``, exact
``k_i``                     ``fp(c_Q * s)``, or +0 when layer ``i`` is erased
``lambda_i``                ``min(fp(k_i * ra_i), Lmax_Q)``
``beta_i``                  ``min(2^18 - 1, round_half_up(fp(fp(lambda_i * U_i) * e_Q)))``
=========================== ====================================================================================

``round_half_up`` of a non-negative binary32 value adds one half and truncates. The constants depend on the
layer's modulation and are binary32 bit patterns:

=========== ============== ============== ============== ==============
constant    QPSK           16-QAM         64-QAM         256-QAM
=========== ============== ============== ============== ==============
``d_Q``     0x3F3504F3     0x3EA1E89B     0x3E1E01B3     0x3D9D130E
``c_Q``     0x403504F3     0x3FA1E89B     0x3F1E01B3     0x3E9D130E
``e_Q``     0x3FB504F3     0x3F21E89B     0x3E9E01B3     0x3E1D130E
``dd_Q``    0x3F000000     0x3DCCCCCD     0x3CC30C31     0x3BC0C0C1
``Lmax_Q``  0x47B504F3     0x4786EC81     0x476D028C     0x475E85A9
=========== ============== ============== ============== ==============

``d_Q`` is the binary32 value nearest to ``1/sqrt(2)``, ``1/sqrt(10)``, ``1/sqrt(42)`` and ``1/sqrt(170)``,
``c_Q = 4 d_Q`` and ``e_Q = 2 d_Q`` (both exact), and ``dd_Q`` is the binary32 value nearest to ``d_Q^2``
(1/2, 1/10, 1/42, 1/170), used by smo_sinr.

``Lmax_Q`` is the cap on the LLR scale (:doc:`arithmetic` explains it). It is the binary32 value nearest to
``2^16 / ((2^m - 1) d)`` with ``m = Qm / 2`` and ``d`` the exact half spacing, which gives 92681.8984375,
69081.0078125, 60674.546875 and 56965.66015625. Note that the binary32 ``d_Q`` in place of ``d`` would give
0x476D028B for 64-QAM, so a model should take the bit patterns of the table. The minimum in ``lambda_i`` is a
compare of two non-negative binary32 values, which is a compare of their bit patterns as unsigned integers, and
it adds no rounding. The cap holds for detection jobs only. A precoding job forms its ``lambda_i`` as
doc/precoder.rst defines, without it.

For example, take a 256-QAM layer with ``a_i = 2^-20`` (0x35800000, an SINR of 60.2 dB) and ``llr_scale`` 256,
so ``s = 1``. Then ``U_i = 1 - 2^-20`` (0x3F7FFFF0), ``ra_i = 1048572.0`` (0x497FFFC0) and
``k_i = c_Q = 0.306786`` (0x3E9D130E). The product ``fp(k_i * ra_i)`` is 321687.21875 (0x489D12E7), above
``Lmax_Q``, so ``lambda_i`` is 56965.66015625 (0x475E85A9). Then ``fp(lambda_i * U_i) = 56965.60546875``
(0x475E859B), ``fp(56965.60546875 * e_Q) = 8738.125`` (0x46088880) and ``beta_i = 8738``. Row i of M is formed
from the same capped value, so ``M_ii = fp(lambda_i * a_i)`` is 56965.66015625 * 2^-20. Without the cap the same
steps would give ``beta_i = 49345``.

Rows of M
---------

``M = diag(lambda) A^-1``:

* ``M_ij = scale(B_ij, lambda_i)`` for ``i < j``,
* ``M_ij = scale(conj(B_ji), lambda_i)`` for ``i > j``,
* ``M_ii = (fp(lambda_i * a_i), 0)``.

An erased layer has ``lambda_i = 0``, so its row is zero and ``beta_i = 0``.

Column j of M is handed over scaled by ``2^-c_j``, where ``c_j`` (0 to 15) is the column shift that arrives with the
Gram entries (:doc:`arithmetic`). The array reads column j of the whitened channel shifted left by ``c_j`` when it
forms the weights, so the two cancel.

Each row has its own exponent. For row ``i``, ``em_i`` is ``14 - Emax_i``, where ``Emax_i`` is the largest value of
``e - c_j`` over the real and imaginary parts of the nonzero ``M_ij`` of that row, with ``e`` the part's unbiased
exponent. Then ``max |Re|, |Im|`` of ``M_ij * 2^-c_j`` over the row times ``2^em_i`` lies in [2^14, 2^15). A row with
every entry zero (an erased layer, or ``i >= n``) has ``em_i = 0``. Each part of ``M16_ij`` is
``M_ij * 2^(em_i - c_j)``, computed exactly, rounded half away from zero to an integer and saturated to
``[-32767, 32767]``. No intermediate binary32 value is formed, so a part far below the row's largest simply rounds
to zero. Rows and columns at or above ``n`` are zero. The row's exponent travels with the row to the array, where
it joins that layer's output shift (:doc:`arithmetic`).

One exponent for the whole matrix is not enough when the layers of a PRB differ in power. The row of a layer 30 dB
below another has entries toward the strong column about 2^-10 of the strong row's largest entry, so under a common
exponent their rounding leaks the strong layer into the weak one. Row exponents alone still leave the weak row's
entries toward strong columns small beside its own diagonal, because ``M_ij`` scales with the inverse of column j's
amplitude. The column scaling divides that amplitude back out, so the entries of a row come out of similar size
whatever the power ratio of the layers, and each keeps its 16 bits.

Per-layer statistics
--------------------

Each PRB gives one statistic per layer ``i < n``: ``sinr = SINR_i``, ``gain = U_i`` and ``inv_diag = a_i``, or all
three +0 with the erased flag set when the layer is erased.

Scalar service
--------------

smo_sinr and smo_ssor ask smo_ldl for single binary32 operations. The operand ``b`` is used by the multiply and
the add only.

=============== ====== ===============================================================================
operation       code   result
=============== ====== ===============================================================================
``MUL``         0      ``fp(a * b)``
``ADD``         1      ``fp(a + b)``
``RECIP``       2      ``recip(a)`` as defined above
``RSQRT``       3      ``rsqrt(a)`` for any positive normal ``a``, defined below
=============== ====== ===============================================================================

For ``RSQRT`` we write ``a = f * 4^k`` with ``f`` in [1, 4) and an integer ``k``. With ``E`` the unbiased
exponent of ``a``, ``k = floor(E / 2)`` and ``f`` is ``a`` with its unbiased exponent set to ``E - 2k`` (0 or 1).
The result is ``rsqrt(f) * 2^-k``, where ``rsqrt(f)`` is the table-and-Newton value above and the scaling is
exact. For example ``a = 8.0`` gives ``k = 1`` and ``f = 2.0``, so the result is ``rsqrt(2.0) * 2^-1``. The
result is always a normal number, because ``rsqrt(f)`` lies close to (0.5, 1] and ``k`` lies between -63 and
64. ``RSQRT`` of zero, of a negative value or of a subnormal is +0. An exponent field of 255 is read like any
other (``E = 128``), so infinity and NaN give a finite result. Neither requester sends them.

Report arithmetic (smo_sinr)
----------------------------

Each job slot keeps, per report record ``r``, a binary32 sum ``ssum_r`` (starting at +0), an integer PRB count
``np_r``, an integer error sum ``esum_r`` and an integer RE count ``nre_r``.

* For each statistic of the record that is not erased, in arrival order: ``ssum_r = fp(ssum_r + sinr)`` and
  ``np_r = np_r + 1``.
* For each valid EVM lane of the record: ``esum_r = esum_r + err_sq`` and ``nre_r = nre_r + 1``.

At the end of the job, with ``fp( )`` of an integer the conversion with round to nearest even:

* ``sinr_r = fp(ssum_r * recip(fp(np_r)))``, or +0 when ``np_r = 0``,
* ``mse_r = fp(fp(fp(esum_r) * dd_Q) * recip(fp(nre_r) * 2^10))``, or +0 when ``nre_r = 0``,
* ``re_count = nre_r`` and ``prb_count = np_r``,

where ``dd_Q`` is the constant of the record's modulation.

Wiring of the factorization unit
--------------------------------

The operations above name their operands anywhere in the upper triangles and the per-layer scalars, so a unit
that let every lane read every entry for each of its three operands would need a register file of 22 read ports
a bank (four lanes of three operands, two for the reciprocal unit and eight for the output rows) and 54 for the
scalars. That is what the first smo_ldl did. Its layout at the common 50% utilization did not route, and the
cause was this operand network.

The run was ``make pnr UNIT=smo_ldl`` on the RTL before the change, with the unit's own lower utilization taken
out of the flow settings. Its figures:

====================================================== ==================================================
figure                                                 value
====================================================== ==================================================
cells, area after synthesis                            238,782, 32,723 um2
AND-OR cells of the read multiplexers (AO32, AO221,    111,247
AO332)
utilization after the clock tree                       59.7%
global routing demand, all layers                      88.7% of the derated tracks (83.5% on M2 to 92.6%
                                                       on M7)
die area above what detailed routing can fill          78%, up to 158% of capacity at one spot
global route wirelength                                6.09 m over 318,988 nets
result                                                 stopped at global routing (congestion)
====================================================== ==================================================

We traced every net of the congestion report to the registers it feeds, on the placement of that run, with a
one-off script that is not part of the project. Of the 40,260 nets through the 20,000 most crowded gcell edges
in the report, those named by synthesis (18,593) fed the lane operand registers in 88% of their crossings (``b``
36%, ``a`` 35%, the accumulator ``c`` 17%) and the reciprocal unit's operand registers in another 4%. On a
sample of 40,000 nets, 54% of the placed wirelength fed the lane operand registers and 25% went into the write
decode of the banks. The longest nets (150 to 177 um) were operand selects from the group register into the lane
operand registers and write enables from the lanes' result tags into the banks.

The unit now banks its register file by lane (doc/units/ldl.rst, "Register file"). Each lane reads and writes
only the entries of its own rows and columns, the accumulator only those of its own columns, and the operand that
all operations of a row share is read once for the group. On the same 50% configuration the banked unit asked
global routing for 46% of the tracks, with 9.4% of the die above capacity at most 111%, and 2.14 m of wire over
195,704 nets (``make pnr UNIT=smo_ldl``).
