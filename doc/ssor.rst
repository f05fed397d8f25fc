SSOR mode
=========

SSOR mode forms the weights of a PRB without the factorization unit. smo_ssor takes the same Gram entries that
smo_ldl takes in exact mode and hands back the same outputs: the eight rows of ``M = diag(lambda) P`` as 16-bit
mantissas with one exponent ``em_i`` per row, ``beta_i``, the erased flags and the per-layer statistics. Here P is an
approximate inverse of ``A = G + I`` built on the complex-MAC array, and everything after the rows of M (weight
sizing, load, column scaling, apply, demapper and reports) is the exact-mode path of :doc:`arithmetic`, so the
weights are ``W = diag(lambda) P H'^H R^-1/2``.

The job's symmetric SOR sweeps give the starting point. Once per PRB the array runs the job's one to four sweeps on
the eight unit vectors, which gives the sweep operator T (column k is the result for input ``e_k``). Because the
sweeps are linear, ``T y_MF`` is exactly what the sweeps would give on each subcarrier from the diagonal initial
guess. The sweeps alone are not accurate enough, and correction steps with the job's own T can diverge, so a
fixed operator that converges for every A the block can see then corrects T into P. The arithmetic below is
bit-exact: ``dv/gen/ssor_fixed.py`` implements it, and the RTL and the reference model must produce the same bits.

Notation
--------

``rnd``, ``sat_n`` and ``fp`` are those of :doc:`arithmetic`, and ``recip`` is that of :doc:`ldl`. ``n`` is the
layer count of the PRB and indices run from 0 to n-1. Rows and columns at or above n are zero in every matrix, and
``I`` is the identity of size n (zero on the diagonal at or above n). ``omega`` is the descriptor byte (1 to 255),
so the relaxation factor is ``w = omega / 128``, and ``m`` is the job's sweep count (1 to 4).

``rsqrt(x)`` for a positive normal binary32 ``x`` is formed from the rsqrt of :doc:`ldl`: with ``Ex`` the unbiased
exponent of x and ``q = floor(Ex / 2)``, ``f = x * 4^-q`` lies in [1, 4) and ``rsqrt(x) = rsqrt(f) * 2^-q``. As in
:doc:`ldl`, a binary32 value times a power of two is exact and is done on the exponent field, and ``fp`` of an
integer is the conversion with round to nearest even.

Block floating point
~~~~~~~~~~~~~~~~~~~~

A matrix X is held as 16-bit mantissas ``Xm`` (real and imaginary parts in ``[-32767, 32767]``) and an exponent, so
that ``X = Xm * 2^-e``. Unless stated otherwise a matrix has one exponent. Row exponents (``X_ab = Xm_ab * 2^-e_a``)
and column exponents are used where noted.

Normalization, written ``nrm``, turns an exact value into this format. Let V be a matrix whose entries are exact
binary fractions. For the whole matrix (or for one row, where row exponents are used), let ``top`` be the largest
``floor(log2 |v|) + 1`` over every nonzero real or imaginary part v. The exponent is ``e = 15 - top`` and each part
becomes ``sat_16(floor(v * 2^e + 1/2))``, which is the ``rnd`` of :doc:`arithmetic` (half up) applied to the exact
value. The largest part then lies in ``[2^14, 2^15]`` after rounding, and a part that rounds to ``2^15`` is saturated
to 32767. A zero matrix (or row) gets ``e = 0`` and zero mantissas.

Sums and differences of matrices in this format, and the subtraction of ``I`` or ``w I``, are formed exactly before
``nrm``. For example the residual ``I - A P`` is formed from the exact product, so its small entries keep their
precision and get an exponent of their own.

Product pass
~~~~~~~~~~~~

A product pass computes ``C = X Y``, that is ``C_ab = sum_{k<n} X_ak Y_kb`` for every a and b. Operation k of the
pass puts ``conj(X_{.,k})`` on the row bus and ``Y_{k,.}`` on the column bus, and the array in GRAM mode accumulates
``conj(row) * col`` in every CMAC. The sums are exact: the mantissa products are at most 2^31 in each part and a pass
adds at most eight of them, so every result fits in 40 bits. The exponent of ``C_ab`` is ``e_X + e_Y``, where X may
have row exponents and Y column exponents (they do not depend on k). Whenever the table below writes ``X^H``, the
mantissas are read transposed and conjugated from the stored X, which costs nothing.

A pass takes n operations plus eight readout shifts. A diagonal scaling is a pass with a diagonal operand.

Input scaling
-------------

The Gram entries arrive as in exact mode: ``G'_ij`` for ``i <= j`` as 40-bit signed integers and the exponent E,
with ``A = G' * 2^-2E + I``. The block works on ``A' = G' + 2^2E I = A * 2^2E``, which is an exact integer matrix.

#. ``A'_ii = Re G'_ii + 2^2E`` (the imaginary part of a diagonal entry is ignored), which is at least 1, and
   ``A'_ij = G'_ij`` for ``i < j``.
#. ``b_i`` is the bit length of ``A'_ii`` and ``t_i = floor((b_i - 14) / 2)``, which can be negative.
#. ``Am_ij = sat_16(rnd(A'_ij, t_i + t_j))`` for ``i <= j``, real and imaginary parts separately. A negative shift
   is an exact left shift. ``Am_ji = conj(Am_ij)`` and ``Im Am_ii = 0``.

``Am`` has exponent 0 and its diagonal lies in ``[2^13, 2^15]``, so ``A = 2^-2E * Dt Am Dt`` with
``Dt = diag(2^t_i)`` up to the rounding of Am. Because A is Hermitian positive definite, every off-diagonal entry
of Am is below its diagonal scale and 16 bits hold it. For example, a layer 30 dB above another leaves both
diagonals in range, because each layer gets its own ``t_i``.

Unit diagonal
-------------

``x_i = fp(Am_ii)`` (exact), ``y_i = rsqrt(x_i)`` and ``r_i = floor(y_i * 2^21 + 1/2)``, which lies in
[11585, 23170]. ``Rd`` is the diagonal matrix of the ``r_i`` with exponent 21.

=====  =================================  ===================================================================
pass   product                            result
=====  =================================  ===================================================================
1      ``Am Rd``                          ``Y = nrm(Am Rd)``
2      ``Rd Y``                           ``Ah``: the lower triangle and diagonal of the exact product, the
                                          upper triangle set to the conjugate of the lower, ``Im`` of the
                                          diagonal set to 0, then ``nrm``
3      ``Wd Ah``                          ``Aw = nrm(Wd Ah)``, where ``Wd = omega I`` with exponent 7
=====  =================================  ===================================================================

``Ah = Rd Am Rd`` is A scaled on both sides by one positive diagonal matrix, a Hermitian matrix with a unit
diagonal (to within the rounding of ``r_i``), and ``Aw = w Ah``. SOR and Gauss-Seidel iterates follow such a
scaling exactly, so from here on the block works on ``Ah``, whose diagonal D is I, and the operators for A are
recovered from those of ``Ah`` by the same scaling.

Sweep operator
--------------

With D = I and ``Ah = I + Lh + Lh^H`` (``Lh`` strictly lower), a forward SOR half-sweep for the right-hand sides
``B`` is ``X <- X + w (I + w Lh)^-1 (B - Ah X)`` and the backward half uses ``(I + w Lh^H)^-1``, which is the
conjugate transpose of the forward factor. With ``F = (I + w Lh)^-1`` and ``B = I`` this reads
``X <- X + F (w I - Aw X)``. A strictly lower N of size 8 has ``N^8 = 0``, so
``(I + N)^-1 = (I - N)(I + N^2)(I + N^4)`` exactly.

The factor ``Fac(S)`` of a Hermitian S with strictly lower part ``N`` (the mantissas of S below the diagonal with
S's exponent) takes four passes:

=====  ======================================  ===========================================
step   product                                 result
=====  ======================================  ===========================================
a      ``N N``                                 ``N2 = nrm(N N)``
b      ``N2 N2``                               ``N4 = nrm(N2 N2)``
c      ``nrm(I - N) nrm(I + N2)``              ``Fa = nrm(...)``
d      ``Fa nrm(I + N4)``                      ``Fac(S) = nrm(...)``
=====  ======================================  ===========================================

``F = Fac(Aw)``. T starts at ``X = I`` (mantissa 2^14, exponent 14) and each of the m sweeps runs:

#. ``X <- nrm(X + F nrm(w I - Aw X))`` (forward half),
#. ``X <- nrm(X + F^H nrm(w I - Aw X))`` (backward half),

where ``w I`` is ``omega`` on the diagonal with exponent 7. In the first forward half ``X = I``, so ``Aw X`` is
``Aw`` itself and needs no pass. Each other half takes two passes (``Aw X``, then the factor times the residual).
After the m sweeps, ``T = X``. In exact arithmetic ``2^2E Dt^-1 Rd T Rd Dt^-1`` is the sweep operator of A for the
job's omega and sweep count, with initial guess ``D^-1 y``.

Correction
----------

The fixed operator is the symmetric Gauss-Seidel operator of ``Ah`` (omega 1) from a zero initial guess,
``T0 = nrm(F1^H F1)`` with ``F1 = Fac(Ah)``. Six squarings turn it into ``C``, and one correction step refines T:

#. ``C <- T0``, then six times: ``C <- nrm(C + C nrm(I - Ah C))``.
#. ``P = nrm(T + C nrm(I - Ah T))``.

Every ``Ah C`` and ``Ah T`` is a pass whose 40-bit result has I subtracted exactly before ``nrm``.

This converges for every Hermitian positive definite A, whatever the job's omega and sweep count. In exact
arithmetic ``T0^-1 = (I + Lh)(I + Lh^H) = Ah + Lh Lh^H``, which is at least ``Ah``, so the Hermitian matrix
``Ah^1/2 T0 Ah^1/2`` has its eigenvalues in (0, 1] and ``I - Ah T0`` has its eigenvalues in [0, 1). Each squaring
gives ``I - Ah C' = (I - Ah C)^2``, so after six ``I - Ah C = (I - Ah T0)^64``. The job's sweeps satisfy
``I - Ah T = (I - Ah Bw)^m (I - Ah)``, where ``Bw`` is the SSOR operator from a zero guess. For every omega in (0, 2)
the same argument (``Bw^-1 - Ah`` is ``(1-w)I + w Lh`` times its conjugate transpose, divided by ``w (2 - w)``)
puts the eigenvalues of ``I - Ah Bw`` in [0, 1), and those of ``I - Ah`` lie in (1 - n, 1) because ``Ah`` has
trace n. In the norm weighted by ``Ah^1/2`` the error of T is therefore at most n - 1 = 7 and that of P at most
``7 rho0^64``, where ``rho0 < 1`` is the largest eigenvalue of ``I - Ah T0``.

The job's T is only the starting point, so its rounding does not accumulate: the residual ``I - Ah T`` is
measured again from ``Ah``. Correction steps with the job's own T instead of C diverge on correlated channels,
because ``I - Ah T`` contains the Jacobi factor ``I - Ah``. For ``A = 2^15 * 0.7^|i-j| + I`` its spectral radius is
1.47 at omega 1.5 with two sweeps and 1.06 at omega 1 with one sweep, while ``rho0`` is 0.49.

Gain, noise and interference
----------------------------

Write ``rho_i = r_i * 2^-21`` for the value on the diagonal of ``Rd``. When P is the inverse of ``Ah``,
``A^-1 = 2^2E Dt^-1 Rd P Rd Dt^-1``, and with ``G = A - I = 2^-2E Dt Gm Dt``, where
``Gm = Am - diag(2^(2E - 2t_i))``, the filter's response is ``(A^-1 G)_ij = 2^-t_i rho_i Z_ij 2^t_j`` with
``Z = P Rd Gm``. The block measures gain, interference and noise of the filter it actually uses, so the formulas
below hold for any P. ``Rd Am`` is ``Y^H``, so ``Rd Gm`` needs no pass.

=====  ======================  ================================================================================
pass   product                 result
=====  ======================  ================================================================================
Z      ``P RG``                ``Zx``, the exact product, and ``Z = nrm(Zx)`` with row exponents. The operand is
                               ``RG = nrm(Y^H - Rd diag(2^(2E - 2t_i)))`` with the diagonal term formed exactly.
PR     ``P Rd``                ``PR = nrm(P Rd)``
V      ``Z V^H``               ``Vs``, the exact product. The operand is ``V = nrm(Vx)`` with row exponents, where
                               ``Vx_ij = PR_ij + Z_ij 2^(2t_j - 2E)`` for ``j != i`` and ``Vx_ii = PR_ii``, formed
                               exactly.
=====  ======================  ================================================================================

For layer i the gain is ``(A^-1 G)_ii``, the interference ``sum_{j != i} |(A^-1 G)_ij|^2`` and the noise
``(A^-1 G A^-H)_ii``. The sum of interference and noise is ``rho_i^2 2^(2E - 2t_i) sum_j Z_ij conj(Vx_ij)``, which
is why V holds both terms and one pass gives both. In binary32, with ``e_Z`` and ``e_V`` the exponents of the
diagonal entry of ``Zx`` and ``Vs``:

=========== =====================================================================================
value       definition
=========== =====================================================================================
``rf_i``    ``fp(r_i)``, exact
``q_i``     ``fp(rf_i * rf_i)``
``g_i``     ``fp(rf_i * fp(Re Zx_ii)) * 2^(-21 - e_Z)``
``v_i``     ``fp(q_i * fp(Re Vs_ii)) * 2^(2E - 42 - 2t_i - e_V)``
=========== =====================================================================================

Layer i is erased when ``g_i < 2^-10`` or ``v_i <= 0`` (both compared in binary32). Its gain then cannot be told
from the rounding of P, or its noise estimate has cancelled. An erased layer gets a zero row of M, ``beta_i = 0``,
``lambda_i = 0`` and a statistic of three +0 values with the erased flag set, as in exact mode. With two identical
UE columns and little noise, for example, one layer falls below the gain floor and is erased, and the other
reports about 0 dB, which is the true SINR of its filter. No layer is reported at a high SINR, because v measures
the interference that the filter leaves.

Per-layer scalars
-----------------

The unbiased estimate of layer i is ``x / g_i`` with SINR ``g_i^2 / v_i``. ``lambda_i`` removes the bias and applies
the SINR in one factor, ``lambda_i = c_Q s g_i / v_i``, which is exact mode's ``c_Q s / a_i`` when P is the exact
inverse (then ``g_i = 1 - a_i`` and ``v_i = a_i (1 - a_i)``). The operations, in this order, for a layer that is
not erased:

============ =====================================================================================
value        definition
============ =====================================================================================
``rv_i``     ``recip(v_i)``
``gr_i``     ``fp(g_i * rv_i)``
``SINR_i``   ``fp(g_i * gr_i)``
``k_i``      ``fp(c_Q * s)`` with ``s = llr_scale / 256``
``lambda_i`` ``min(fp(k_i * gr_i), Lmax_Q)``
``beta_i``   ``min(2^18 - 1, round_half_up(fp(fp(lambda_i * g_i) * e_Q)))``
``ia_i``     ``recip(gr_i)``
``c_i``      ``fp(lambda_i * rf_i)``
============ =====================================================================================

The constants ``c_Q``, ``e_Q`` and ``Lmax_Q`` are those of :doc:`ldl`, and the cap on lambda is the one of exact
mode (:doc:`arithmetic`), applied before beta and ``c_i`` are formed. The bound it puts on beta carries a factor
``g_i``, which can exceed 1 slightly here, and the argument of :doc:`arithmetic` that saturation keeps the signs of
the LLRs holds for ``g_i`` below 2.14 (256-QAM), 2.33 (64-QAM) and 3 (16-QAM). The statistic of layer i is
``sinr = SINR_i``, ``gain = g_i`` and ``inv_diag = ia_i`` (``v_i / g_i``, which is ``a_i`` for the exact inverse).

Rows of M
---------

``c_i`` is written as ``cm_i * 2^-ec_i`` with ``cm_i = floor(c_i * 2^(14 - p_i) + 1/2)``, where ``p_i`` is the
unbiased exponent of ``c_i``. When that gives 2^15, ``cm_i`` becomes 2^14 and ``p_i`` becomes ``p_i + 1``. Then
``ec_i = 14 - p_i``. An erased layer has ``cm_i = 0`` and ``ec_i = 0``. ``Cd`` is the diagonal matrix of the
``cm_i`` with row exponents ``ec_i``.

The last pass is ``Cd PR``. Its exact entry ``(a, b)`` has the exponent ``ec_a + e_PR + 21 - 2E + t_a + t_b + c_b``,
where ``c_b`` is the column shift that arrives with the Gram entries, and ``nrm`` of each row gives row i of
``M16`` and ``em_i``, so that ``M_ij * 2^-c_j = M16_ij * 2^-em_i`` as in exact mode (:doc:`ldl`), and a zero row has
``em_i = 0``. The shifts enter nowhere else: the Gram is formed on the unshifted columns, so A, ``Am``, P and the
statistics are those of the Gram without them. The largest part of each row of M16 lies in ``[2^14, 2^15)`` as in exact mode (:doc:`ldl`), but the
rounding is half up. The model checks on every PRB it runs that every ``em_i`` fits its signed 8-bit field.

Schedule
--------

The passes of one PRB, with m sweeps:

================================  ============  ================================================
group                             passes        depends on
================================  ============  ================================================
unit diagonal (1 to 3)            3             Gram entries, ``r_i``
factor of ``Ah`` and ``T0``       5             ``Ah``
factor of ``Aw``                  4             ``Aw``
sweeps                            4m - 1        ``F``, ``Aw``
squarings                         12            ``T0``, ``Ah``
correction                        2             ``C``, ``T``
Z, PR, V, M                       4             ``P``, then the scalars
total                             29 + 4m       33, 37, 41 and 45 passes for m = 1 to 4
================================  ============  ================================================

Every pass has K = n operations. The two chains (the job's factor and sweeps, the fixed factor and squarings) are
independent, so their passes can alternate while the other chain waits for a readout. When omega is 128, ``Aw``
equals ``Ah`` bit for bit (``nrm`` depends only on the exact value), so ``F`` equals ``F1`` and pass 3 and the
factor of ``Aw`` can be skipped, which leaves 24 + 4m passes. An operation whose row or column operand is all
zero (the first and last operation of ``N N``, for example) may also be skipped, because it adds nothing.

A pass holds the accumulators for n cycles plus eight readout cycles. For an 8-layer PRB:

===========  ============  ==================  =====================
sweeps       passes        multiplier cycles   accumulator cycles
===========  ============  ==================  =====================
1            33 (28)       264 (224)           528 (448)
2            37 (32)       296 (256)           592 (512)
3            41 (36)       328 (288)           656 (576)
4            45 (40)       360 (320)           720 (640)
===========  ============  ==================  =====================

The figures in parentheses hold for omega 128. The Gram pass of the next PRB holds the accumulators for another
40 cycles, and the engine's whitening, sizing, load and scaling (132 cycles) and the apply (four cycles a
subcarrier and data symbol) also need the multipliers. For the speed budget, a 273-PRB job with one 8-layer UE,
256-QAM and two data symbols, the apply takes 96 cycles a PRB, so two sweeps at omega 128 need at least
256 + 132 + 96 = 484 multiplier cycles and 552 accumulator cycles a PRB. Exact mode is bound by smo_ldl at about 416
cycles a PRB on that job, so SSOR mode with this pass list is slower than exact mode.

The scalar service gets, per layer, one rsqrt, then ``q``, ``g``, ``v`` (three products), and for a layer that is
not erased two recips and seven products (``gr``, ``SINR``, ``k``, ``lambda``, the two of beta and ``c``). That is at
most 13 requests a layer, 104 for eight layers.

Model and vectors
-----------------

``dv/gen/ssor_fixed.py`` gives ``ssor_prb`` for one PRB and ``ssor_batch`` for many at once. Run as a script, it
writes the inputs and outputs of random PRBs for testbenches, for example
``python3 dv/gen/ssor_fixed.py --count 200 --mixed --omega 192 --sweeps 3 --vectors build/ssor_vectors.txt``. Each
PRB is a ``prb`` line (E, n, omega, sweeps, llr_scale and the Qm of each layer), a ``c`` line with the eight
column shifts as eight hex digits (``c_7`` first), its ``gram`` entries (i, j, real and imaginary part), ``em`` with
the eight row exponents, eight ``row`` lines (erased flag, beta and the 16 mantissas) and n ``stat`` lines with
the binary32 bit patterns of sinr, gain and inv_diag. ``--mixed`` draws one to eight layers at powers from 0 to
30 dB.

Accuracy
--------

The count of six squarings was settled on the bit-accurate model with ``python3 dv/gen/ssor_corrections.py``
(10,000 channels a point drawn as ``dv/gen/case_image.py`` draws them, seed name ``ssor-squarings-larch``, omega
128/128, two sweeps). The script forms the Gram entries as the block does, from 16-bit channel tiles and whitening
factors, runs the model and measures the true SINR of each layer of the filter ``M H'^H`` on the unquantized
channel. The table gives the worst per-layer loss in dB against double-precision MMSE over all channels of a point.

.. list-table::
   :header-rows: 1
   :widths: 16 10 12 12 12 12 26

   * - Channel
     - SNR
     - 4 squarings
     - 5 squarings
     - 6 squarings
     - 7 squarings
     - Reported SINR error, 6 squarings
   * - i.i.d.
     - 0 dB
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - i.i.d.
     - 10 dB
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - i.i.d.
     - 20 dB
     - 0.00
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - i.i.d.
     - 30 dB
     - 0.03
     - 0.03
     - 0.03
     - 0.03
     - 0.03
   * - rho 0.7
     - 0 dB
     - 0.35
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - rho 0.7
     - 10 dB
     - 4.06
     - 0.06
     - 0.00
     - 0.00
     - 0.00
   * - rho 0.7
     - 20 dB
     - 12.51
     - 0.62
     - 0.01
     - 0.01
     - 0.01
   * - rho 0.7
     - 30 dB
     - 22.41
     - 4.37
     - 0.13
     - 0.13
     - 0.10

The reported SINR error is the largest difference between the reported SINR and the true SINR of the same
filter. Six squarings is the first count under 1 dB at every point, and no layer was erased. The table was made
before the column shifts. With them (``ssor_corrections.py`` takes the shifts from the whitened columns unless
``--no-shifts`` is given) two sweeps at rho 0.7 and 30 dB give 0.11 dB and a reported SINR error of 0.09 dB, and
every other point of the table moves by 0.03 dB or less. With layer gains spread over 0 to 30 dB
(``--spread-db 30``) the shifts take the worst loss at rho 0.7 from 1.74 to 0.03 dB with the weakest layer at
0 dB, and from 8.17 to 0.33 dB with it at 10 dB, at any sweep count from one to four. The i.i.d. figure at
30 dB is the loss of the block's 16-bit channel and weights, which exact mode has too.
``make test T=gen_ssor_squarings_corr07_30db`` repeats the hardest point on 2,000 channels and fails at 1 dB.

The job's omega and sweep count change only the starting point. With six squarings at rho 0.7 on the same
10,000 channels (``--squarings 6 --points 0.7:20,0.7:30 --omega W --sweeps M``), the worst loss is:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20

   * - omega
     - sweeps
     - 20 dB
     - 30 dB
   * - 1/128
     - 1
     - 0.04
     - 0.74
   * - 1/128
     - 4
     - 0.03
     - 0.53
   * - 64/128
     - 1
     - 0.01
     - 0.15
   * - 64/128
     - 4
     - 0.01
     - 0.15
   * - 192/128
     - 1
     - 0.02
     - 0.27
   * - 192/128
     - 4
     - 0.01
     - 0.10
   * - 255/128
     - 1
     - 0.05
     - 0.71
   * - 255/128
     - 4
     - 0.04
     - 0.59

The extreme factors start furthest from the inverse and take most of the margin. A second draw of 50,000 channels
at omega 1/128 with one sweep (seed name ``ssor-squarings-birch``) gave 0.49 dB with six squarings and 0.36 dB
with seven.

Rank-deficient channels are the weak spot. With three layers on two ports (``h1 = (0, 1)``, ``h2 = (1, 0)``,
``h3 = (0.954, 0.3)`` at 45 dB each) layer 0 reaches 9.9 dB against 13.3 dB for MMSE, and reports 9.9 dB, so its
LLRs are not overconfident. The null direction of the channel leaves one eigenvalue of ``Ah`` about 2^15 below
the others, which six squarings do not resolve (``make test T=gen_ssor_unit_directions_mmse``, listed as a known
failure).

Layers of very different power expose the output format rather than the iteration. On 20 correlated channels with
layers from 0 to 30 dB side by side, P itself is within 0.02 dB of MMSE. With one exponent for the whole of M the
16-bit rows lost up to 16 dB on the weakest layer. With one exponent per row they lose at most 0.81 dB, and a
double-precision emulation of exact mode's 16-bit rows loses 1.32 dB on the same channels
(``make test T=gen_ssor_weak_strong_mmse``).

We also tried one exponent per row for P itself, and for P Rd, to see whether the unit-directions channel above
improves when the null direction no longer sets the exponent of the other rows. It does not. With six squarings
layers 0 and 1 reach 10.05 and -10.11 dB with row exponents against 9.92 and -10.22 dB with one exponent (MMSE
13.27 and 0.78 dB), and with ten squarings they reach 10.31 and -16.19 dB against 7.83 and -5.03 dB. The error
is already in C, whose squarings do not resolve the small eigenvalue, so the format of P is left as it is. The
figures come from ``python3 dv/gen/ssor_row_exponents.py``, which runs the NumPy model with and without row
exponents on P.
