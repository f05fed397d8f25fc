SSOR mode
=========

SSOR mode serves short jobs, such as mini-slots of up to four data symbols, that cannot wait for the factorization
unit. It is specified here and is not built yet: an SSOR job currently completes with status UNSUPPORTED, detail 2
(see :doc:`known_issues`).

Why the sweeps alone are not enough
-----------------------------------

The plan ran one to four symmetric Gauss-Seidel sweeps per subcarrier from the diagonal initial guess
``s0 = D^-1 y_MF`` and estimated the gain from the diagonal of A in Schur form. Both parts fail the accuracy target
of 1 dB from exact mode.

The sweeps converge too slowly on correlated channels. Take two layers with correlation 0.7 and ``A_ii = 2^15``.
The initial guess leaves ``0.7 s1`` in layer 2, and each sweep at omega = 1 multiplies it by 0.49, so 0.168 s1 is
left after two sweeps, an SINR near 15 dB against 42 dB for exact MMSE.

The Schur estimate ``a_i = 1 / max(1, A_ii - sum_{j != i} |A_ij|^2 / A_jj)`` fails in both directions. With eight
layers and ``A_ij = 2^15 * 0.7^|i-j|`` the bracket is negative for layers 2 to 7, which are then erased although
their SINR is about 40 dB. With unit directions ``h1 = (0, 1)``, ``h2 = (1, 0)``, ``h3 = (0.954, 0.3)`` at equal
power it reports about 45 dB for layer 1, whose true SINR is 13 dB, because h2 and h3 together span h1.

Settled design
--------------

Once per PRB the array runs the job's sweeps on the eight unit vectors, which gives the sweep operator T as an 8 x 8
matrix (column k is the result for input ``e_k`` from initial guess ``e_k / A_kk``). Correction steps
``P <- P + T (I - A P)``, starting from ``P = T``, then refine it into an approximate inverse of A. The gain,
interference and noise of layer i follow from ``P G`` and ``P G P^H``: the gain is ``(PG)_ii``, the interference
``sum_{j != i} |(PG)_ij|^2`` and the noise ``(P G P^H)_ii``, and lambda, beta and the SINR are formed from these
exactly as in exact mode. The weights are ``diag(lambda) P H'^H R^-1/2``, so the apply is that of exact mode.

The number of correction steps was settled with ``dv/gen/ssor_corrections.py`` (100 channels per point, two sweeps,
omega = 1, seed name ``ssor-corrections-study``). The table gives the worst per-layer loss in dB against
double-precision MMSE.

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 12 12 12 14

   * - Channel
     - SNR
     - 0 steps
     - 2 steps
     - 4 steps
     - 6 steps
     - 7 steps
     - 8 steps
   * - i.i.d.
     - 30 dB
     - 26.14
     - 0.69
     - 0.00
     - 0.00
     - 0.00
     - 0.00
   * - rho 0.7
     - 10 dB
     - 26.94
     - 5.01
     - 0.38
     - 0.02
     - 0.01
     - 0.00
   * - rho 0.7
     - 20 dB
     - 33.76
     - 13.72
     - 2.56
     - 0.12
     - 0.02
     - 0.00
   * - rho 0.7
     - 30 dB
     - 48.77
     - 23.97
     - 10.47
     - 1.44
     - 0.35
     - 0.08

Seven steps is the first count under 1 dB everywhere, so SSOR mode uses eight, which leaves margin for the
fixed-point arithmetic. Each step costs two 8 x 8 by 8 x 8 complex products, about 16 array cycles, so the whole
per-PRB inverse takes about 150 array cycles and no factorization.
