Arithmetic
==========

This is the bit-exact arithmetic of a detection job in exact mode, and in its last section that of
transform precoding in both modes. It is part of the interface specification: the reference model in dv/model/
computes the same values from this text, and the LLRs the block writes must equal the model's. The factorization step and the report arithmetic are given in full in :doc:`ldl`.

Notation
--------

* ``rnd(v, s)`` for s > 0 is ``(v + 2^(s-1)) >> s`` with an arithmetic shift, which rounds halves up.
  ``rnd(v, 0) = v``.
* ``sat_n(v)`` clamps v to ``[-(2^(n-1) - 1), 2^(n-1) - 1]``. Saturation is symmetric everywhere.
* ``fp`` denotes IEEE 754 binary32 with round to nearest even on every operation and no fused multiply-add.
  Subnormal results are flushed to +0. In the ranges below they do not occur.
* Complex products on integers are exact: ``re = ar*br - ai*bi``, ``im = ar*bi + ai*br``.

The signal model is ``y = H s + n`` per subcarrier, with unit-energy symbols and independent noise of variance
``sigma_p^2`` on port p, all in IQ LSB units. The block computes the MMSE filter of the whitened channel
``H' = R^-1/2 H`` with ``R = diag(sigma_p^2)``, which is ``(H'^H H' + I)^-1 H'^H R^-1/2``.

Tile exponents
--------------

Samples of disabled ports are set to zero first. A channel tile (the L layer columns of one PRB, 32 ports each) and
an IQ tile (12 subcarriers by 32 ports of one PRB and OFDM symbol) each get one exponent: the largest n from 0 to 15
for which every I and Q value v of the tile satisfies ``-32768 <= v * 2^n <= 32767``. An all-zero tile gets 15. The
mantissas are ``Hm = H * 2^eh`` and ``Ym = y * 2^ey``, exact in 16 bits.

For example, a tile whose largest value is 1000 and smallest is -700 gets n = 5, because 1000 * 32 = 32000 fits and
1000 * 64 does not. A port of zeros beside a full-scale port leaves n = 0 and every bit of the full-scale port.

Whitening
---------

Once per job, for every enabled port, ``v_p = min(max(var_p, 1), 0xFFFFFF00)`` is written as ``f_p * 4^k_p`` with
integer ``k_p >= 0`` and ``1 <= f_p < 4``. The lower median ``kref`` of the enabled ports' ``k_p`` sets a floor
``kfloor = max(0, kref - 3)``, a variance about 2^-6 of the bulk of the ports. A port with ``k_p`` below the floor
is read as ``k_p = kfloor`` and ``f_p = 1``, and a port above the median keeps its own variance. With ``kmin`` the
smallest ``k_p`` over enabled ports after the floor, the port's factor is the 16-bit ``wp_p``, approximately
``2^15 * 2^-(k_p - kmin) / sqrt(f_p)`` and at most 32767, so that ``1/sigma_p = wp_p * 2^-(15 + kmin)``. Disabled
ports have ``wp_p = 0``. :doc:`ldl` gives the exact computation (the median, a reciprocal square root by table and
one Newton step). With no port enabled, kmin is 0. The upper clamp keeps kmin within its 4 bits.

The floor's offset was chosen on the bit-accurate model with ``python3 dv/gen/noise_floor.py --prbs 2000 --steps
3,4,5``, which puts one dead port beside 31 ports carrying 8 layers and measures the delivered SINR against
double-precision MMSE in exact mode and in SSOR mode with two sweeps, 0 to 30 dB, on both channel models. The worst
loss over 2,000 PRBs a point is 0.14 dB with the floor three powers of four below the median, 0.32 dB with four and
1.09 dB with five, each at 30 dB (``make test T=gen_noise_floor_dead_port`` repeats the first on 300 PRBs a point).

On the array, ``Hw = sat_16(rnd(Hm * wp, 15))`` for I and Q of every sample, so that ``H' = Hw * 2^-E`` with
``E = eh + kmin``.

Column shifts
-------------

Each layer column of the whitened channel gets its own left shift ``c_j``, so that a weak layer's column is read at
full scale when the weights are formed. As the whitening writes ``Hw`` back, column j's largest part sets ``c_j``,
the largest n from 0 to 15 for which every I and Q value v of ``Hw_pj`` over the 32 ports satisfies
``-32768 <= v * 2^n <= 32767``. This is the tile exponent rule applied to one whitened column. Disabled ports are
zero, an all-zero column gets 15, and columns at or above L get 0. The shifted column ``Hw_pj * 2^c_j`` is exact
in 16 bits.

The shifts must come from the whitened column, not from the channel tile. A port whose noise is far above the rest
keeps its own variance, so it carries the largest raw sample of every column, and shifts taken from the raw tile
would come out nearly equal. For example, with seven layers at 30 dB, one at 0 dB, correlated ports (rho 0.7) and
one port 40 dB louder in noise, raw-tile shifts leave the weak layer 5.7 dB below MMSE in a floating-point model
of the 16-bit rows, where whitened-column shifts leave 0.005 dB.

The shifts were put into the bit-accurate model before any RTL. With row exponents alone, the weights of the weak
layer of eight spread over 0 to 30 dB at rho 0.7 delivered 0.319 dB below double-precision MMSE, and a near UE of
the precoder 0.388 dB below RZF. With the shifts the same cases give 0.002 dB and 0.0035 dB
(``make test T='model_case_layer_spread_corr07_0to30db,model_precoder_ue_gain_spread_corr07_30db'``), and no other
accuracy case moved by more than a few thousandths of a decibel. ``python3 dv/model/test/rounding_budget.py``
adds the roundings of the weight chain one at a time on 100 PRBs. With the shifts and layers over 0 to 30 dB at
rho 0.7, the 16-bit Hw costs at most 0.0003 dB, the 16-bit rows of M 0.004 dB, and W16 and the column weighting
nothing measurable, so no other rounding had to change. Beyond the specified conditions the rows of M are again
the limit: 0.26 to 0.39 dB with layers over 0 to 50 dB, and 0.3 to 1.5 dB when one port carries noise 20 to 30 dB
below the others (``--spread-db 50``, ``--odd-port-db -20``). A layer 60 dB below the others is limited by the
16-bit Hw of its column under the tile's one exponent, because the column is rounded before it is shifted
(:doc:`known_issues`).

The Gram matrix below is formed on the unshifted columns. Shifting both of its operands would multiply ``G'_ij`` by
``2^(c_i + c_j)`` exactly, and the conversion to binary32 in :doc:`ldl` would then take the same power of two back
off the exponent, so every bit of A would be the same. The whitening and Gram passes of a PRB interleave word by
word, and ``c_j`` is only known once the last word is whitened, so the Gram reads the columns as they are. The
weights are where the shifts count.

Gram matrix
-----------

``G'_ij = sum over p of conj(Hw_pi) * Hw_pj`` for ``0 <= i <= j < 8`` (36 entries, exact in 40-bit signed I and Q).
Entries involving layers at or above L are zero. The true regularized matrix is ``A = G' * 2^-2E + I``.

Factorization and scalars
-------------------------

:doc:`ldl` specifies the binary32 steps: the conversion of G' and the added identity, the LDL^H factorization with
every pivot floored at 1, the reliability test that erases layers whose pivot is too small to resolve, the gain
cap that erases a PRB in which a kept layer has ``A_ii (A^-1)_ii`` above 2^12, the inverse
diagonal ``a_i = (A^-1)_ii`` formed as a sum of positive terms and clamped to ``[1/A_ii, 1]``, ``U_i = 1 - a_i``,
``SINR_i = U_i / a_i``, and the per-layer constants.

The LLR-domain scale of layer i is ``lambda_i = min(c_Q * s / a_i, Lmax_Q)`` with ``s = llr_scale / 256`` and
``c_Q = 4 d_Q``, where ``d_Q`` is half the spacing of the unit-energy constellation: 1/sqrt(2), 1/sqrt(10),
1/sqrt(42) and 1/sqrt(170) for QPSK, 16-QAM, 64-QAM and 256-QAM. The breakpoint spacing is
``beta_i = 2 * d_Q * lambda_i * U_i``, rounded to an unsigned 18-bit integer and clamped at 2^18 - 1.

The cap ``Lmax_Q = 2^16 / ((2^m - 1) d_Q)``, with ``m = Qm / 2`` bits per axis, keeps x and beta on the same scale
when the layer is strong. It is applied to lambda before beta and row i of M are formed from it, so both scale down
together. Because ``U_i < 1`` the cap bounds ``beta_i`` by ``2^17 / (2^m - 1)``, which is 131072, 43690.7, 18724.6 and
8738.1 for the four modulations, and puts the outermost constellation point ``(2^m - 1) beta_i / 2`` at 2^16 or below,
half of the range of x. It is reached where ``c_Q s / a_i > Lmax_Q``, that is where ``1 / a_i`` (about 1 + SINR)
exceeds ``2^15 (2^m + 1) / (3 s)``. With ``llr_scale`` 256 that is above 45.2 dB for QPSK, 47.4 dB for 16-QAM, 49.9 dB
for 64-QAM and 52.7 dB for 256-QAM, and ``llr_scale`` 65535 lowers each figure by 24.1 dB. At the cap ``beta_i / 2``,
the smallest LLR magnitude at a constellation point, is about 4,360 or more, which is 34 times the LLR limit of 127.
The cap therefore changes only LLRs that saturate at +-127 anyway, except for samples that noise has carried to within
about 1/34 of a half spacing of a decision boundary.

The cap changes lambda alone. ``a_i``, ``U_i``, the reported SINR and the report formulas keep their values, and the
EVM samples use the beta of the capped lambda. Precoding jobs have no cap (doc/precoder.rst). :doc:`ldl` gives the
binary32 steps, the bit patterns of ``Lmax_Q`` and an example.

The factorization unit hands the array ``M = diag(lambda) A^-1`` with column j scaled by ``2^-c_j``, as 16-bit
mantissas ``M16`` with one exponent ``em_i`` per row, so that ``M_ij * 2^-c_j = M16_ij * 2^-em_i``, and ``beta_i``. An
erased layer has a zero row, zero beta, zero lambda and ``em_i = 0``. The smo_gram item carries the eight ``c_j`` with
the Gram entries.

A worked case: one QPSK layer with ``a = 1/1001`` (30 dB) and ``llr_scale = 256`` is below the cap and gives
``lambda = 2.83 * 1001``, ``U = 1000/1001`` and ``beta = 2 * 0.707 * lambda * U = 4000``.

Weights
-------

``Wm_ip = sum over j of M16_ij * conj(Hw_pj * 2^c_j)``, exact in 40 bits. The shifts and the scaling of M's
columns cancel, so ``Wm`` carries the same power of two as without them, ``2^(em_i + E)`` times the weights of
``H'``, and the apply shift below does not see ``c_j``. Each row i gets the exponent
``sw_i = max(0, P_i - 15)``, where ``P_i`` is the bit length of the largest magnitude among the I and Q parts of row
i (the bit length of 0 is 0), and ``W16 = sat_16(rnd(Wm, sw_i))``. The noise weighting of the columns follows:
``Wc_ip = sat_16(rnd(W16_ip * wp_p, 15))``.

Every part of ``Wm`` is a sum of eight products below 2^31, so ``|Wm_ip| < 2^34`` and ``sw_i`` lies from 0 to 19.
Because each row of ``M16`` that is not zero peaks in [2^14, 2^15) against its own exponent, no row of ``Wm`` is
small only because another row of M is large, and ``sw_i`` takes from each row what it holds above 15 bits. A row
exponent one larger doubles row i of ``M16`` (up to rounding) and of ``Wm``, and as long as ``P_i >= 15`` it adds
one to ``sw_i``, so ``em_i - sw_i`` and the size of row i of ``W16`` stay as they were. The column weighting is the same
for every row and does not see the row exponents. Since ``wp_p <= 32767``, ``|Wc_ip| <= |W16_ip|``, and a column
keeps about ``log2(wp_p)`` bits of each weight. The noise floor keeps that at eleven bits or more for every port at or
below the median.

Apply
-----

For each subcarrier of each data symbol, ``acc_i = sum over p of Wc_ip * Ym_p`` exactly in 40 bits. With
``S_i = em_i + eh + 2*kmin + ey - sw_i``, the LLR-domain value is ``x_i = sat_18(rnd(acc_i, S_i))`` for ``S_i >= 0`` and
``x_i = sat_18(acc_i * 2^-S_i)`` otherwise, for I and Q separately. Then ``x_i`` approximates
``lambda_i * (A^-1 H'^H R^-1/2 y)_i`` in LLR LSBs, and a constellation point of layer i lies at an odd multiple of
``beta_i / 2``.

``S_i`` is a per-layer value and can have either sign. In a kept row of a detection job the diagonal ``M_ii = lambda_i
a_i`` is ``c_Q * s`` up to rounding, from 2^-9.7 (256-QAM, ``llr_scale`` 1) to 2^9.5 (QPSK, ``llr_scale`` 65535), or
``Lmax_Q a_i`` where the cap acts. The whitened column keeps ``A_ii`` below ``2^(36 - 2 c_i) + 1``, so a capped
diagonal gives ``M_ii * 2^-c_i`` of about ``Lmax_Q 2^(c_i - 36)`` or more, which is at least 2^-20.3. The scaled
diagonal ``M_ii * 2^-c_i`` is therefore at least 2^-24.7 in both cases, so ``Emax_i >= -25`` and ``em_i <= 39``. No
entry of the row is larger than the diagonal times ``sqrt(a_j / a_i) <= sqrt(A_ii)``, ``A_ii`` is below 2^36 + 1 and
the column scaling only makes entries smaller, so ``Emax_i <= 27`` and ``em_i >= -13``. The signed 8-bit field of
``em_i`` holds both. With ``eh``, ``kmin`` and ``ey`` from 0 to 15 and ``sw_i`` from 0 to 19, ``S_i`` lies from -32 to
99, which the sequencer's 10-bit signed shift holds.

The cap moves ``S_i`` up for strong layers. For example, take full-scale channel and IQ tiles (``eh = ey = 0``),
``kmin = 0`` and one QPSK layer at ``llr_scale`` 256 whose whitened column is near full scale, so that ``A_00`` is
near 2^34. Without the cap ``M_00`` would be ``c_Q = 2.83`` with ``em_0 = 13``, and with ``sw_0`` about 15 that gives
``S_0`` about -2, so ``x_0`` would be ``acc_0`` shifted left and far beyond the range of x. With the cap ``M_00 =
Lmax_Q a_0`` is about 2^-17.5, ``em_0`` is about 32 and ``S_0`` about 17, and a symbol lands near ``lambda_0 d_Q =
65,536``. Every ``acc_i`` is below 2^36 in magnitude (32 ports of products below 2^31), so ``x_i = 0`` for ``S_i >=
37``, and any nonzero ``acc_i`` saturates to +-131071 for ``S_i <= -18``. The saturation to 18 bits is symmetric and
applies to I and Q separately.

An erased layer, and a row at or above L, has a zero row of ``M16`` with ``em_i = 0``, so ``P_i = 0``, ``sw_i = 0``,
``acc_i = 0`` and ``x_i = 0``, and ``S_i = eh + 2*kmin + ey`` is not negative. In a PRB of one layer M is the single
entry ``M_00 = min(c_Q * s, Lmax_Q a_0)`` up to rounding, and ``em_0 = 14 - floor(log2(M_00)) + c_0``, 13 for QPSK at
``llr_scale`` 256 below the cap when the whitened column reaches half of full scale (``c_0 = 0``).

LLRs
----

Each axis of a layer carries half of its bits: I carries b0, b2, b4 and b6, Q carries b1, b3, b5 and b7, as in the
Gray mappings of TS 38.211 section 5.1. The axis levels are the odd integers ``t`` with ``|t| <= 2^(Qm/2) - 1``, each
labelled with the bits that the 38.211 mapping gives it. With x the axis value and beta the layer's spacing, the
metric of level t is ``M(t) = t^2 * beta - 4 * t * x``, an exact integer, and the LLR of bit b is

``LLR_b = (min of M(t) over levels whose bit b is 1  -  min of M(t) over levels whose bit b is 0) / 8``

which is an exact integer, saturated to ``[-127, 127]``. This is the max-log LLR, positive for bit 0. For QPSK it
reduces to ``LLR = x``. For the sign bit of 16-QAM it is x inside ``|x| <= beta`` and ``2x - beta * sign(x)`` beyond.

Because ``M(t) = beta (t - 2x/beta)^2 - 4x^2/beta``, each minimum is taken at the level of its set nearest to ``2x /
beta``, and the sign of every LLR is set by the bits of the level nearest to ``2x / beta``. The decision boundaries
lie at ``j * beta`` for integers ``|j| <= 2^(m-1) - 1``. Next to the boundary between levels ``2j - 1`` and ``2j + 1``
the LLR of a bit that the two levels do not share is ``+-(x - j beta)``, in the units of x.

The cap is what keeps the signs when x saturates. With ``beta <= 2^17 / (2^m - 1)`` the largest boundary ``(2^(m-1) -
1) beta`` is below 2^16, so a value that ``sat_18`` takes to +-131071 lies beyond every boundary, on the same side as
the value before saturation. Both then pick the outermost level of that side and every LLR keeps its sign. Take the
256-QAM layer of the example in :doc:`ldl` (``a_i = 2^-20``, 60.2 dB, ``llr_scale`` 256). Without the cap it would
have ``beta = 49345``. A symbol on the outermost level would then sit at ``15 * beta / 2 = 370,088`` and saturate to
131071, which lies between ``2 beta`` and ``3 beta`` and is decided as level 5. Level 5 carries the bits 0, 0, 0, 0
and level 15 the bits 0, 1, 1, 1 (b0, b2, b4, b6 on I), so three of the four LLRs of the axis come out at +-127 with
the wrong sign. With the cap ``beta = 8738``, the outermost level sits at 65,535 and the largest boundary at 61,166,
so saturation cannot change a decision. The 18-bit clamp of beta stays. It can only be reached by a QPSK layer in SSOR
mode, whose gain can exceed 1 (:doc:`ssor`), and a QPSK LLR is x with no boundary other than 0.

What saturation leaves alone is the rounding. x is rounded by up to 1/2 and beta by up to 1/2, which moves the
boundary ``j beta`` by up to ``j / 2``. A sample within about ``(j + 1) / 2`` of a boundary (up to 4 for the boundary
at ``7 beta`` of 256-QAM) can therefore get the opposite sign to the max-log LLR of the unrounded x and beta, whatever
the SINR. Such an LLR is small, a few units of x at most. Where beta is below 1/2, as for 256-QAM at a small
``llr_scale`` and a low SINR, it rounds to 0, and the LLRs of the layer, which are then all of that size, can differ
in sign from the reference anywhere.

EVM samples
-----------

For each non-erased layer with a nonzero ``beta`` and each axis, the hard decision ``t_hat`` is the level nearest
to ``2x / beta``, with a tie going to the level of smaller magnitude. A layer with ``beta = 0`` (a zero channel
column, whose ``U`` is only the error of ``recip``) gives no sample and adds nothing to ``re_count``. With
``e2 = 2x - t_hat * beta``, the quantized error is ``q = min(63, floor(32 * |e2| / beta))`` and the sample is
``q_I^2 + q_Q^2``. A sample of 1024 corresponds to an error
of ``d_Q`` on both axes. The report's mse of a layer is ``(sum of samples) * d_Q^2 / (1024 * re_count)``, computed
as :doc:`ldl` states.

Transform precoding
-------------------

A TP UE (:doc:`interface`, transform-precoded detection jobs) is detected in two phases. Phase 1 equalizes its
layer per subcarrier at a fixed scale and stores the estimates as 16-bit words. Phase 2 takes the IDFT of each data
symbol in two passes, with block-floating-point exponents between them, and hands the time-domain values to the
demapper with the UE's own lambda and beta, which come from the mean of the per-PRB statistics over the UE's N PRBs.
Everything below is bit-exact unless it says otherwise, and ``fp``, ``recip``, ``RSQRT`` and the per-modulation
constants are those of :doc:`ldl`. pi/2-BPSK uses the QPSK constants throughout.

Phase 1
~~~~~~~

The TP layer's row of M is formed like any other row, except that the scale ``T1 = 2^13`` (binary32 0x46000000)
takes the place of ``lambda_i``. In exact mode that means ``M = diag(lambda) A^-1`` with ``lambda_i = T1`` for the
TP row, and in SSOR mode ``c_i = fp(T1 * rf_i)``. Because T1 is a power of two and the same for every TP UE, PRB
and job, the apply then delivers ``x_i`` close to ``2^13 (mu s + e)``, the biased MMSE estimate at a scale where a
symbol of unit energy has magnitude 2^13. The beta of the TP row is not used, and the LLR-scale cap does not apply
to T1. The phase-1 word of the sample is ``sat_16(x_i)`` for I and Q.

For example, with a noise-free channel and ``mu`` close to 1 the 16-QAM point ``(3, 3)/sqrt(10)`` is stored as
about (7772, 7772) and the largest 256-QAM point ``(15, 15)/sqrt(170)`` as about (9424, 9424). The estimate has a
mean energy of ``mu`` at most, so a part reaches the limit of 32767 only at four times the unit magnitude.

In exact mode every entry of the TP row is at most 2^13 in magnitude and its diagonal at least ``2^13 / A_ii``,
so its row exponent ``em_i`` lies from 1 to 52 and ``S_i`` from -18 to 112, which the fields of :doc:`ldl` and the
sequencer hold.

A PRB in which the TP layer is erased (by an unreliable pivot, by the gain cap, or by the gain or noise test of SSOR
mode) writes zero words, because T1 does not pass through the ``lambda = 0`` that zeroes other erased rows. The
erased PRB still counts in the mean below, with ``a(p) = 1`` in exact mode and ``g(p) = v(p) = 0`` in SSOR mode.

Scalars of a TP UE
~~~~~~~~~~~~~~~~~~

Each PRB p of the UE gives one statistic: in exact mode ``a(p) = a_i`` of :doc:`ldl`, and in SSOR mode ``g(p) = g_i``
and ``v(p) = v_i`` of :doc:`ssor`. The block sums them in binary32 in ascending PRB order, starting from +0, over
all N PRBs of the UE:

================ ============================================================================================
sum              term for each PRB
================ ============================================================================================
``asum``         exact mode, ``fp(asum + a(p))``, with ``a(p) = 1.0`` for an erased PRB
``gsum``         SSOR mode, ``fp(gsum + g(p))``, with 0 for an erased PRB
``qsum``         SSOR mode, ``fp(qsum + fp(g(p) * g(p)))``, with 0 for an erased PRB
``vsum``         SSOR mode, ``fp(vsum + v(p))``, with 0 for an erased PRB
================ ============================================================================================

Once the UE's last PRB is in, the scalars follow in this order, with ``rN = recip(fp(N))`` and
``s = llr_scale / 256``:

================ ==============================================================================================
value            exact mode
================ ==============================================================================================
``abar``         ``min(fp(asum * rN), 1.0)``
``mubar``        ``fp(1.0 - abar)``
``ra``           ``recip(abar)``
``SINR_TP``      ``fp(mubar * ra)``
``k``            ``fp(c_Q * s)``
``lambda_TP``    ``fp(k * ra)``
================ ==============================================================================================

================ ==============================================================================================
value            SSOR mode
================ ==============================================================================================
``mubar``        ``fp(gsum * rN)``
``spread``       ``max(0, fp(fp(qsum * rN) - fp(mubar * mubar)))``
``npi``          ``fp(fp(vsum * rN) + spread)``
``gr``           ``fp(mubar * recip(npi))``
``SINR_TP``      ``fp(mubar * gr)``
``k``            ``fp(c_Q * s)``
``lambda_TP``    ``fp(k * gr)``
================ ==============================================================================================

In exact mode the mean of the time-domain estimate is ``mubar s`` and its error has the variance
``abar * mubar``, so the SINR is ``mubar / abar``. The mean ``abar`` is a sum of positive terms and keeps its
relative precision at high SINR, and ``mubar`` is taken from it. The reverse, ``abar`` as one minus a mean gain,
would lose every digit of ``abar`` at 30 dB. A UE with every PRB erased has ``abar = 1.0`` exactly, set
directly and not by the formula, because ``recip(fp(N))`` lies below 1/N for every one of the 53 sizes, so
``fp(N * rN)`` stays below 1 and the UE would report a SINR of a few millionths instead of 0. The clamp of
``abar`` at 1 is still kept for the rounding of ``rN`` when all but a few PRBs are erased. In SSOR mode the PRBs' unequal gains spread part of the signal over the other time samples,
and ``spread``, the variance of ``g(p)`` over the PRBs, adds it to the noise and interference. We evaluate it as
the mean square less the squared mean, which is the one order that needs no second pass over the PRBs. Its
cancellation costs an absolute error of about 2^-24, far below ``v`` at the specification's SINRs, and the clamp
keeps a rounding below zero out. For the exact inverse the SSOR formulas give the exact-mode values.

``lambda_TP`` is then capped as a detection layer's ``lambda_i`` is, ``lambda_TP := min(lambda_TP, Lmax_Q)``
with the ``Lmax_Q`` of the UE's modulation (pi/2-BPSK takes QPSK's), and the capped value is used from here on.
The breakpoint spacing is ``beta_TP = min(2^18 - 1, round_half_up(fp(fp(lambda_TP * mubar) * e_Q)))``.

The IDFT's own scale is folded into the twiddles, so the block needs no multiply after the last pass. With
``KINV = 0x3F1B74EE`` (0.60725296, the binary32 value nearest to the inverse gain of the rotation below)

#. ``lam_m = fp(lambda_TP * RSQRT(fp(M)))``, which is lambda over the ``sqrt(M)`` of the orthonormal IDFT,
#. ``lam_c = fp(lam_m * KINV)``,
#. with ``p`` the unbiased exponent of ``lam_m``, ``eL = 14 - p`` and ``x0 = min(floor(lam_c * 2^eL + 1/2),
   19897)``. A ``lam_c`` of +0 gives ``x0 = 0`` and ``eL = 0``.

``lam_m * 2^eL`` lies in [2^14, 2^15), so the UE's twiddles use the top bit of the 16-bit word. ``x0`` lies from
9949 to 19897, and ``lam_c = x0 * 2^-eL`` up to rounding. The cap at 19897 only acts when the mantissa of
``lam_m`` is within 2^-15 of 2, where it changes the scale by less than 10^-4 and keeps every part of a twiddle
below 32767.

A worked case in exact mode, 256-QAM, ``llr_scale`` 4096 and ``N = 100``, where PRBs 0 to 9 are erased and the
other 90 have ``a(p) = 0.001`` (binary32 0x3A83126F): ``asum = 10.0900364`` (0x412170CA), ``rN = 0.00999998488``,
``abar = 0.10090021`` (0x3DCEA4C5), ``mubar = 0.899099767``, ``SINR_TP = 8.91077995`` (9.50 dB),
``lambda_TP = 48.6478157`` (0x4242975D, below the cap), ``beta_TP = 7``, ``lam_m = 1.40433562``,
``lam_c = 0.852786958``, ``x0 = 13972`` and ``eL = 14``. Counting the erased PRBs as ``a(p) = 0`` would have
reported 30 dB for this UE and a lambda about 100 times too large.

The binary32 sums depend on where the erased PRBs lie. With PRBs 40 to 49 erased instead, as in the top-level
erased-PRB case, the same UE gives ``abar`` 0x3DCEA4AF, ``SINR_TP = 8.910795``, ``lambda_TP`` 0x42429771 and
``lam_m = 1.4043379``, with the same ``beta_TP``, ``x0`` and ``eL``.

IDFT
~~~~

We write ``cis(a)`` for the unit complex number ``(cos a, sin a)``. For each data symbol of the UE, phase 2
computes

``X(n) = sum over k of q(k) * cis(2 pi n k / M)``, for n = 0 to M-1,

from the phase-1 words ``q(k)`` in two passes over ``M = M1 * M2``, both factors at most 64. The frequency index is
``k = k1 + M1 k2`` and the time index ``n = M2 n1 + n2``, with ``k1, n1 < M1`` and ``k2, n2 < M2``, so that
``cis(2 pi n k / M)`` is the product of ``cis(2 pi n2 k2 / M2)``, the twiddle ``cis(2 pi n2 k1 / M)`` and
``cis(2 pi n1 k1 / M1)``. The first pass takes, for each k1, the M2-point IDFT of the vector ``q(k1 + M1 k2)``
over k2 and multiplies it by the twiddles. The second pass takes, for each n2, the M1-point IDFT over k1. When
``M2 = 1`` there is no first pass, and the one pass starts with the twiddle step of index 0. The split of each
size is that of the scratch layout in :doc:`interface`, and the plans by which the passes compute their short
IDFTs are in the table below.

Plans
~~~~~

A pass transforms vectors of length P by a plan. A plan is a leaf, one product with the P-point coefficients
(P at most 16), or a split of ``P = F S`` into an F-point plan and an S-point plan, written ``F x S`` when F and S
are coprime and ``F * S`` otherwise. In the vector ``a`` of the split:

* ``F * S`` (Cooley-Tukey) puts ``a(ks + S kf)`` into an F by S grid. The F-point plan transforms each column
  (fixed ks) over kf, a twiddle step multiplies entry ``(nf, ks)`` by the unit twiddle of phase index
  ``(nf ks mod P) * M / P``, and the S-point plan transforms each row (fixed nf) over ks. The result of row nf,
  column ns is output ``F ns + nf``.
* ``F x S`` (prime factor) puts ``a((S kf + F ks) mod P)`` into the grid. The F-point plan transforms each column
  and the S-point plan each row, with no twiddle. The result of row nf, column ns is output n with
  ``n mod F = nf`` and ``n mod S = ns``.

A chain such as ``3 x 4 x 5`` is a prime-factor split of every factor against the rest, in that order, and the
grouping does not change the result. Parentheses give the grouping of ``*`` splits. The leaf coefficients of a
length r are ``C_r(t) = (floor(2^14 cos(2 pi t / r) + 1/2), floor(2^14 sin(2 pi t / r) + 1/2))`` for
``t = 0 .. r-1``, rounded from the exact cosine and sine, and the leaf entry of output n and input k is
``C_r(n k mod r)``.

A plan is carried out as a list of steps over the whole vector, in the order the splits define: the leaf products
of one level over every column or row of the vector make one leaf step, and a twiddle of a ``*`` split makes one
twiddle step.

=====  ======================  ======================
N      first pass (M2 points)  second pass (M1 points)
=====  ======================  ======================
1      none                    12
2      none                    3 x 8
3      none                    6 * 6
4      none                    6 * 8
5      none                    3 x 4 x 5
6      6                       12
8      6                       16
9      12                      9
10     8                       15
12     12                      12
15     12                      15
16     12                      16
18     3 x 8                   9
20     16                      15
24     3 x 8                   12
25     4 x 5                   15
27     6 * 6                   9
30     3 x 8                   15
32     8                       6 * 8
36     12                      6 * 6
40     16                      5 x 6
45     15                      6 * 6
48     16                      6 * 6
50     15                      5 x 8
54     12                      3 * (3 * 6)
60     15                      6 * 8
64     16                      6 * 8
72     3 x 8                   6 * 6
75     15                      3 x 4 x 5
80     16                      3 x 4 x 5
81     3 * (3 * 3)             6 * 6
90     5 x 6                   6 * 6
96     3 x 8                   6 * 8
100    5 x 8                   5 x 6
108    3 x 8                   3 * (3 * 6)
120    5 x 6                   6 * 8
125    5 x 6                   2 x (5 * 5)
128    3 x 8                   8 * 8
135    5 x 6                   3 * (3 * 6)
144    6 * 8                   6 * 6
150    5 x 6                   3 x 4 x 5
160    5 x 8                   6 * 8
162    6 * 6                   3 * (3 * 6)
180    3 x 4 x 5               6 * 6
192    6 * 8                   6 * 8
200    5 x 8                   3 x 4 x 5
216    6 * 8                   3 * (3 * 6)
225    3 x 4 x 5               3 * (3 x 5)
240    6 * 8                   3 x 4 x 5
243    3 * (3 * 6)             3 * (3 * 6)
250    3 x 4 x 5               2 x (5 * 5)
256    8 * 8                   6 * 8
270    3 x 4 x 5               3 * (3 * 6)
=====  ======================  ======================

Steps and exponents
~~~~~~~~~~~~~~~~~~~

The first pass takes its vectors in panels, each a group of sixteen consecutive k1 (``16g`` to ``16g + 15``,
fewer in the last group when M1 is not a multiple of 16), which are the groups of the scratch layout. A panel of
the first pass holds its vectors as 16-bit parts with one integer scale ``sigma``, which says that the stored
values are ``2^sigma`` times the exact ones. In the second pass each vector (one n2) has a scale of its own. The
phase-1 words have ``sigma = 0``. Products are exact complex products of integers and sums are exact in 40 bits.
The steps round as follows, where a block is a first-pass panel or a second-pass vector.

* A leaf step of q points takes the bit length B of the largest magnitude among the I and Q parts of its input,
  over the whole block (0 when all are zero), and shifts by ``f = B + g_q``, where ``g_q`` is 1 for
  q = 2, 2 for q = 3 to 5, 3 for q = 6 to 11, and 4 for q = 12 to 16. Each output is ``rnd(u, f)`` of its exact
  sum u, part by part, and ``sigma`` grows by ``14 - f``. ``g_q`` is the smallest shift for which the worst-case
  growth of the leaf, ``q * sqrt(2)`` times the largest part, stays within 2^15 after the shift, so the complex
  magnitude of every output is below 2^15 (about 31,860 at most for q = 11, the tightest).
* A twiddle step inside a plan gives ``sat_16(rnd(v * TW1(j), 15))`` with the unit twiddle of its phase index.
  ``TW1`` has a magnitude just below 2^15, so ``sigma`` does not change.
* The twiddle step of the first pass, after its plan, gives ``w(k1, n2) = sat_16(rnd(v * TW(n2 k1 mod M), 15))``
  with the UE's twiddle, and ``sigma`` grows by ``eL - 15``. ``w`` is the first pass's output, which goes to the
  intermediate area, and the panel's ``sigma`` stays in the block.

No step saturates. Every twiddle is below 32,767 in magnitude (32,766.5 at most), the input of every twiddle step but the one on
phase-1 words comes from a leaf step and is at most 2^15 in magnitude, and ``TW(0)`` lies within one unit of the
real axis for every x0. ``sat_16`` only names the word width.

The second pass aligns its inputs first. With ``smin`` the smallest ``sigma`` of the symbol's first-pass panels,
its input for ``n2`` is ``rnd(w(k1, n2), sigma_g - smin)`` for every k1, where ``sigma_g`` is that of the panel of
k1, and the vector starts at ``sigma = smin``. Its plan then runs as in the first pass, except that the
last leaf step is not rounded. That step gives the exact sums ``acc(n)`` of its outputs and adds 14 to ``sigma``.
With ``S = sigma + 13`` of the vector, the time-domain value is

``x(n) = sat_18(rnd(acc(n), S))`` for ``S >= 0`` and ``sat_18(acc(n) * 2^-S)`` otherwise, for I and Q.

``x(n)`` approximates ``lambda_TP`` times the orthonormal IDFT of the estimates, that is ``lambda_TP (mubar s(n) +
e(n))`` in LLR LSBs, because ``q`` carries 2^13 and the UE's twiddles carry ``lam_m``. It takes the place of
``x_i`` in the LLRs and EVM below. When ``M2 = 1`` the first step of the one pass multiplies every phase-1 word by
``TW(0)`` as the twiddle step of the first pass does, and the pass then runs as a second pass with
``smin = eL - 15``.

For example, a size whose passes are single leaves of M2 and M1 points has ``sigma = eL - 1 - f_g`` after the
first pass, with ``f_g = B_g + g_M2`` for panel g, and ends with ``S = 26 + eL - fmax``, where ``fmax`` is the
largest ``f_g`` of the symbol. Because the shift of a step is fixed by the block's input, a result never waits for
the rest of its block before it is rounded, and the second pass may interleave the steps of its vectors freely.

A worked case with ``N = 1`` (one 12-point leaf, ``M2 = 1``) and the ``lambda_TP`` of the example above
(0x4242975D): ``lam_m = 14.0433798``, ``lam_c = 8.52788353``, so ``eL = 11``, ``x0 = 17465`` and
``TW(0) = (28761, 0)``. Take the phase-1 words zero but ``q(0) = (8192, 0)``, a unit symbol on one subcarrier.
The first step gives ``rnd(8192 * 28761, 15) = 7190`` with ``sigma = -4``. The leaf is the last step, so it is not
rounded, and every output has ``acc = 16384 * 7190 = 117,800,960`` with ``sigma = 10``. Then ``S = 23`` and
``x(n) = (14, 0)`` for every n, against ``lambda_TP / sqrt(12) = 14.04``.

Error budget
~~~~~~~~~~~~

At 30 dB per port the SINR after the IDFT is 43 to 46 dB. For a loss of at most 0.25 dB there, the noise that the
IDFT's roundings add must stay at least 12 dB under the estimation error, about 58 dB below the signal, and we
aim for 61 dB or more so that the measurement has room. We size each step on paper with Gaussian-like values,
which is what the estimates of a DFT-spread symbol look like in frequency. The largest part of a block lies 3.5
to 4 standard deviations above its RMS part, and ``2^B`` lies between the peak and twice it, so the RMS part of a
leaf's input is about 0.19 of ``2^B``. A q-point leaf then leaves an RMS part of about
``0.19 * sqrt(q) * 2^(14 - g_q)`` LSB, and its rounding adds 1/12 LSB^2 per part. A twiddle step rounds again at
the level of the leaf before it, lowered by the twiddle's magnitude over 2^15.

=====================================  ===================  ===================
Step (signal to rounding noise, dB)    as specified         TW1 at 2^14, g + 1
=====================================  ===================  ===================
3-point leaf                           73                   67
6-point leaf                           70                   64
16-point leaf                          69                   63
unit twiddle after a 3-point leaf      73                   61
UE twiddle after a 6-point leaf        64 to 70             57 to 63
243 PRBs, all eleven roundings         62                   53
loss at 46 dB                          0.1 dB               0.8 dB
=====================================  ===================  ===================

The right-hand column is the arithmetic with unit twiddles of magnitude 2^14 and every guard one bit larger. There
the unit-twiddle steps dominate, because each halves values that the leaf has already left one bit short of the
word, and 243 PRBs has four of them. As specified, no step stands out. The UE twiddle after the first pass is the
largest single term when ``lam_m * 2^eL`` lies near 2^14, and the leaf guards cover the worst-case growth, which
a Gaussian block uses only in part. Measured on the model, the worst IDFT over the 53 sizes on random full-scale
words is 61.3 dB below the signal, against 53.6 dB with the right-hand column's arithmetic
(``make test T=gen_tp_model_idft_all_sizes``).

Twiddle generator
~~~~~~~~~~~~~~~~~

A twiddle of phase index j (an integer below M) is a rotation of a start value ``(x, 0)`` by ``2 pi j / M``. The
UE's twiddle ``TW(j)`` starts from ``x = x0`` and has a magnitude close to ``lam_m * 2^eL``, from 2^14 to just
below 2^15. The unit twiddle ``TW1(j)`` starts from ``x = 19897`` and has a magnitude close to 2^15. The block
keeps every j as an exact integer. Stepping k1 adds n2 and subtracts M when the sum reaches M, so no multiply or
divide is needed.

The angle is a 32-bit binary fraction of a turn, ``a = j * R_M mod 2^32`` with the per-size constant
``R_M = floor(2^32 / M + 1/2)``. The block keeps a exactly by the same adds that keep j (adding ``d R_M`` for an
add of d to j, and subtracting ``M R_M`` with M). The nearest quarter turn is ``h = floor((a + 2^29) / 2^30) mod 4``
and the rest is ``r = ((a + 2^29) mod 2^30) - 2^29``, in ``[-2^29, 2^29)``.

The rotation turns ``(x, 0)`` by r in 16 shift-and-add steps. It starts from ``X = 16 x``, ``Y = 0`` and ``z = r``
and, for ``i = 0 .. 15``, with ``d = 1`` when ``z >= 0`` and ``d = -1`` otherwise, takes

``X' = X - d (Y >>> i)``, ``Y' = Y + d (X >>> i)``, ``z' = z - d t_i``,

all from the values before the step, with ``>>>`` the arithmetic shift right and the step angles
``t_i = floor(2^32 atan(2^-i) / (2 pi) + 1/2)``:

==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========
i           0            1            2            3            4            5            6            7
``t_i``     536870912    316933406    167458907    85004756     42667331     21354465     10679838     5340245
i           8            9            10           11           12           13           14           15
``t_i``     2670163      1335087      667544       333772       166886       83443        41722        20861
==========  ===========  ===========  ===========  ===========  ===========  ===========  ===========  ===========

Then ``(tr, ti) = (rnd(X, 4), rnd(Y, 4))``, and the quarter turns follow exactly: ``h`` times
``(tr, ti) := (-ti, tr)``. With a start of at most 19897, X and Y stay below 2^19 in magnitude (524,254 at most
over every phase of the 53 sizes) and are held in 20 bits, and z is held in 31 bits. The rotation's gain over
the 16 steps is 1.64676, which ``KINV`` took out of ``x0`` and which 19897 leaves out of the unit twiddle. We
take 19897 rather than 19898 (``2^15 / 1.64676`` is 19898.4) because 19898 gives a part of 32768 at some phases,
while 19897 gives at most 32766. The last step leaves an angle error of at most
``atan(2^-15)``, and ``R_M`` adds at most ``M / 2^33`` of a turn.

For example, ``M = 3240`` has ``R_M = 1,325,607``. With ``x0 = 13972`` the index ``j = 1000`` gives
``a = 1,325,607,000``, ``h = 1`` and ``r = 251,865,176``, and ``TW(1000) = (-8287, 21464)`` against the exact
``23008.53 * cis(2 pi 1000/3240) = (-8287.16, 21464.29)``. ``TW(0) = (23009, 0)``. In the second pass of the same UE,
``3 * (3 * 6)``, the twiddle of the inner 18-point split for ``nf ks = 1`` has the phase index 180 and
``TW1(180) = (30790, 11206)``, 20 degrees at a magnitude of 32766.

LLRs and EVM of a TP UE
~~~~~~~~~~~~~~~~~~~~~~~

A QAM TP UE takes the LLRs and the EVM sample of each time sample from ``x(n)`` and ``beta_TP`` by the rules of
the sections LLRs and EVM samples above, and the report's ``mse`` and ``re_count`` come from those samples as for
any layer.

A pi/2-BPSK UE carries one bit b per sample, at ``(1, 1)/sqrt(2)`` for b = 0 and its negative for b = 1, turned by
a quarter turn on every odd sample (TS 38.211 section 5.1.1). The codeword index of sample n in data symbol l is
``l M + n`` and M is even, so the turn depends on n alone. With ``w = x_I + x_Q`` for even n and
``w = x_Q - x_I`` for odd n, the LLR is ``sat(w)`` to ``[-127, 127]``, the sum of the two QPSK axis LLRs of the
same bit. For the EVM sample the hard decision is b = 0 when ``w >= 0``, which gives the axis levels
``(t_I, t_Q) = (1, 1)`` for even n and ``(-1, 1)`` for odd n, negated for b = 1. Then ``e2``, ``q`` and the sample
``q_I^2 + q_Q^2`` follow the rule of the section EVM samples with ``beta_TP``, and ``dd_Q`` is QPSK's.

For example, at an even n with ``x = (40, -25)`` the LLR is 15 and the decision is b = 0, while at an odd n the
same x gives ``w = -65``, an LLR of -65 and b = 1 at the level ``(1, -1)``.

Report of a TP UE
~~~~~~~~~~~~~~~~~

The record's ``sinr`` is ``SINR_TP``, and ``mse`` follows the report arithmetic of :doc:`ldl` over the EVM
samples of the time-domain values. A UE with every PRB erased has ``abar = 1`` (or ``mubar = 0`` in SSOR mode), so
its ``SINR_TP`` and ``beta_TP`` are +0, and its words and ``x(n)`` are zero, which gives zero LLRs and no EVM
sample.
