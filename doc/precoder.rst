Precoder arithmetic
===================

The precoder build turns the uplink channel estimates into a regularized zero-forcing (RZF) downlink precoder on the
same array and factorization unit that the detector uses. For each PRB we factor ``A_a = H^H H + alpha I``, form
``W_a = A_a^-1 H^H`` on the array, scale each of its rows to unit norm and apply the transpose to the downlink layer
symbols, which gives the 32-port output grid. This page is the bit-exact arithmetic of a precoding job. It is part of
the interface specification, the reference model (``dv/model/smo_prec_model.c``) computes the same grid from this
text, and the grid the block writes must equal the model's. The ports, memory formats and validation rules are in
:doc:`interface`. How the steps map onto the units is in :doc:`architecture`, under "The precoder build".

Why the transpose
-----------------

With TDD reciprocity the downlink channel from the 32 ports to the L layers of a group is ``H^T``, where ``H`` is
the 32 x L uplink estimate of the PRB. Layer i receives ``r_i = sum over p of H_pi x_p`` plus its own noise. The RZF
precoder is

``P = H^* (H^T H^* + alpha I)^-1``

and, because ``H^T H^* = conj(G)`` with ``G = H^H H`` and ``A_a`` is Hermitian, ``P = (A_a^-1 H^H)^T = W_a^T``. So we
form the same kind of matrix as the detector's ``A^-1 H'^H`` and read it transposed, so the output of port p is
``x_p = sum over i of W_a[i,p] s_i``. Column i of P is row i of ``W_a``, so the per-layer power normalization scales
each row of ``W_a`` to unit norm. A layer then transmits with the power of its symbols whatever its channel.

Notation
--------

``rnd``, ``sat_n``, complex integer products and ``fp`` are those of :doc:`arithmetic`, and the binary32 operations
``cmul``, ``acc``, ``scale`` and ``conj``, ``recip`` and ``rsqrt`` are those of :doc:`ldl`. ``L`` is the number of
layers of the PRB's group (1 to 8). Indices i and j run over layers, p over the 32 ports.

Inputs and their scaling
------------------------

Samples of disabled ports are set to zero, and the channel tile gets its exponent ``eh`` and mantissas
``Hm = H * 2^eh`` exactly as in :doc:`arithmetic`. There is no noise whitening. The detector's whitening pass scales
by ``wp / 2^15`` with ``wp`` at most 32767, so even a port of unit noise would lose a factor ``1 - 2^-15``. A
precoding job therefore skips that pass and uses ``Hw = Hm`` with ``E = eh`` (``kmin`` is 0). The noise table is not
read.

The Gram entries are ``G'_ij = sum over p of conj(Hm_pi) * Hm_pj`` for ``0 <= i <= j < L``, exact in 40-bit I and Q,
as in :doc:`arithmetic`. The column shifts ``c_j`` follow the rule of :doc:`arithmetic` on the columns of ``Hm``,
taken as the channel copy reads the tile. Here the loud-port concern does not arise, because there is no
whitening and a column's largest raw sample is its largest sample. The regularized matrix in channel LSB squared is

``A_a = G' * 2^-2E + alpha I``

where ``alpha`` is the binary32 value in bits 31:0 of the descriptor's ``noise_base`` field, in the units of
``|H_pi|^2`` with H in the int16 LSBs of the channel estimates. For example, with channel entries of about 2^11 LSB
rms (unit-power channel times ``2^11``) and a noise variance at each UE of 0.1 of one layer's transmit power
(10 dB), RZF takes ``alpha = 0.1 * 2^22 = 419430.4``.

Validation (rule 18) requires ``1 <= alpha < 2^64``. With alpha at one LSB squared the factorization is as well
conditioned as the detector's ``G + I``. Far below it, the floored pivots of near-dependent layers have
reciprocals close to ``1 / alpha`` and the binary32 steps that follow can overflow, and this page defines no result
for that (alpha of 2^-20 overflows on near-dependent layers in ``ldl_precoder_tiny_alpha``). Far above 2^64 the
reciprocals of ``A_ii`` would approach the subnormal range, which the binary32 operations flush to zero. Any
practical alpha lies well inside the range, and a host with very weak channel estimates can scale them up.

Factorization
-------------

The factorization is that of :doc:`ldl` (conversion, LDL^H, reliability, Z and B) with alpha in place of the
identity.

#. ``A_ii = fp(fp(G'_ii,re) * 2^-2E + alpha)``. The off-diagonal entries are converted as in :doc:`ldl`.
#. Every pivot of ``G + alpha I`` is at least alpha in exact arithmetic, so the floor moves to alpha:
   ``d_j = p_j`` if ``p_j >= alpha``, else ``d_j = alpha``, and ``r_j = recip(d_j)``.
#. The reliability test is unchanged. Pivot j is unreliable when ``fp(p_j * 2^12) < A_jj`` or ``p_j <= 0``, and
   layer i is erased when any pivot ``j >= i`` is unreliable.
#. ``Z`` and ``B`` follow :doc:`ldl` without change, and ``a_i'`` is ``Re B_ii``.

The per-layer scalars are fewer than in a detection job. There is no gain, SINR, beta or statistic, and a precoding
job sends nothing to smo_sinr.

=========================== ====================================================================================
value                       definition
=========================== ====================================================================================
``a_i``                     ``min(max(a_i', recip(A_ii)), recip(alpha))``
``ra_i``                    ``recip(a_i)``
``lambda_i``                ``ra_i``, or +0 when layer ``i`` is erased
=========================== ====================================================================================

The rows of M, their row exponents ``em_i`` and ``M16`` are then formed exactly as in :doc:`ldl` with these lambda,
so ``M = diag(lambda) A_a^-1`` and ``M_ii = (fp(lambda_i * a_i), 0)``. The row scale and the row exponent are a
positive factor and a power of two on row i, and the normalization below removes both, so the transposed apply
does not see them. With one exponent for the whole matrix, a near UE's row, whose entry toward a far UE's column is
about 0.7 sqrt(1000) = 22 times its diagonal at rho 0.7 and 30 dB apart, would leave the far UE's row a step of
about 2^-10 and cost the near UEs up to 2 dB.

Weights
-------

As in :doc:`arithmetic`, ``Wm_ip = sum over j of M16_ij * conj(Hm_pj * 2^c_j)`` exactly in 40 bits, with
``M16`` carrying column j scaled by ``2^-c_j`` (:doc:`ldl`), each row gets the
exponent ``sw_i = max(0, P_i - 15)`` and ``W16 = sat_16(rnd(Wm, sw_i))``. There is no column scaling. Row i of
``W16`` is row i of ``W_a``, up to rounding, times a power of two and a positive factor, and the normalization
removes both.

Power normalization
-------------------

For each layer ``i < L``:

#. The norm ``n_i = sum over p of (Re W16_ip)^2 + (Im W16_ip)^2``, exact. It is below 2^36.
#. When ``n_i = 0``, ``q_i = 0`` and ``t_i = 0``. Otherwise ``g_i = rsqrt(fp(n_i))``, where ``fp( )`` converts the
   integer to binary32 with round to nearest even and ``rsqrt`` of a positive normal number is the ``RSQRT``
   operation of the scalar service in :doc:`ldl`.
#. With ``g_i = m_i * 2^x_i`` and ``m_i`` in [1, 2), ``q_i = min(32767, floor(m_i * 2^14 + 1/2))`` and
   ``t_i = -x_i - 1``.
#. ``Wn_ip = sat_16(rnd(W16_ip * q_i, t_i))`` for ``t_i >= 0``, and ``sat_16(W16_ip * q_i * 2^-t_i)`` for
   ``t_i < 0``, for I and Q separately.

Then ``Wn_ip`` is about ``2^15 * W16_ip / sqrt(n_i)``, so every row of ``Wn`` has a norm of about 2^15 and no
part exceeds 32767. The largest ``rsqrt(f)`` over every binary32 ``f`` in [1, 4) is 0.999994278, at ``f = 1``
(``make test T=model_precoder_rules``). So ``g_i`` is below 1 for every ``n_i >= 1`` and ``t_i`` is never negative,
and the case ``t_i < 0`` only completes the definition.

For example, a row with ``n_i = 3 * 2^28`` has ``fp(n_i) = 1.5 * 2^29``, so the scalar service takes ``k = 14`` and
``f = 3.0`` and returns ``g_i = rsqrt(3.0) * 2^-14``, about ``1.1547 * 2^-15``. That gives ``q_i = 18919`` and
``t_i = 14``, and ``Wn_ip = rnd(W16_ip * 18919, 14)`` is ``W16_ip`` times about 1.1547, which is
``2^15 / sqrt(3 * 2^28)``.

A row of ``W16`` scaled by ``2^d`` has the norm ``n_i * 4^d`` and ``fp(n_i * 4^d) = fp(n_i) * 4^d`` exactly, so
``g_i`` scales by ``2^-d``, ``q_i`` stays and ``t_i`` grows by d. ``rnd(2^d * W16_ip * q_i, t_i + d)`` equals
``rnd(W16_ip * q_i, t_i)``, so such a row gives the same ``Wn`` bit for bit, and rows of very different size all
come out with a norm of about 2^30. That is why the row exponents of M need no change in the normalization or the
apply. ``prec_unequal_rows_fern`` checks it on smo_prec with rows scaled by up to 2^13.

An erased layer has a zero row of M, so ``W16``, ``n_i`` and ``Wn`` are zero on that row and the layer transmits
zero. So does a layer whose channel is zero on every enabled port.

The norm is formed on the array (each CMAC multiplies a weight by its own conjugate and the row adder trees add the
32 ports over four cycles), ``g_i`` comes from smo_ldl's scalar service, and the scaling by ``q_i`` and ``t_i`` is a
second four-cycle pass on the array with one operand per row.

Apply and output
----------------

For each subcarrier of each symbol in the job's symbol mask, ``S_i`` is the layer symbol of layer slot i (int16 I
and Q) for ``i < L``. Slots at or above L are read and ignored. For every port p

``acc_p = sum over i < L of Wn_ip * S_i``

exactly (each part stays below 2^35), and the grid sample is

``X_p = sat_16(rnd(acc_p, 15 + sh))``

for I and Q separately, where ``sh`` is the output shift in bits 35:32 of ``noise_base`` (0 to 15). ``X_p`` is then
``2^-sh * sum over i of P_pi s_i`` in the LSBs of the layer symbols, with P normalized to unit-norm columns.
Saturation is symmetric, so -32768 is never written. A disabled port has zero weights and is written as zero.

The layer symbols need no tile exponent. If the hardware gives their tile one (``ey``), it scales ``acc_p`` by
``2^ey`` and shifts by ``15 + sh + ey`` instead, which gives the same ``X_p`` exactly.

On the array the transposed apply costs what the uplink apply does, four cycles per subcarrier for up to eight
layers. Each cycle yields eight port samples (32 bytes), so the path from the array to the grid staging must carry
eight samples a cycle, four times what the path to the demapper carries.

Accuracy
--------

The per-layer SINR at each UE, computed from the block's output grid through ``H^T`` with the stated noise, must be
within 0.25 dB of a double-precision RZF from numpy.linalg with the same alpha and the same column normalization,
from 0 to 30 dB, on i.i.d. Rayleigh channels and on channels with port correlation ``rho^|p - p'|``, rho 0.7.

The measurement works in units where the channel has unit power per entry and each layer unit transmit power. The
channel estimate in memory is ``H = A_h * Hn`` rounded to int16 and the layer symbols are ``A_s * s`` rounded, with
unit-energy symbols s. The SNR is ``1 / sigma^2``, sigma^2 being the noise variance at each UE, and
``alpha = sigma^2 * A_h^2``. For a PRB, ``R = H^T X / (A_h * A_s * 2^-sh)`` over its subcarriers and symbols gives the
effective L x L matrix ``C`` by least squares against the symbols and a residual ``e``, and

``SINR_i = |C_ii|^2 / (sum over j != i of |C_ij|^2 + mean |e_i|^2 + sigma^2)``.

The reference takes ``H / A_h`` as the channel (the same quantized channel), forms P with numpy.linalg, scales its
columns to unit norm and uses the same formula without the residual. ``dv/gen/precoder_case.py`` does both on the
reference model for groups of 8 and 2 layers over 6 PRBs and 14 symbols a case, with ``A_h = 2^11`` and
``A_s = 2^12``. ``make test T='model_precoder_accuracy_*'`` gives a largest deviation of 0.0111 dB (rho 0.7 at
30 dB) over the eight cases. The same script recomputes every normalized weight and every grid value of the
model from the steps above.
