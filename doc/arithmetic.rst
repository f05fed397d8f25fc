Arithmetic
==========

This is the bit-exact arithmetic of a detection job in exact mode. It is part of the interface specification: the
reference model in dv/model/ computes the same values from this text, and the LLRs the block writes must equal the
model's. The factorization step and the report arithmetic are given in full in :doc:`ldl`.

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
