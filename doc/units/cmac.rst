Complex-MAC array (smo_cmac)
============================

The array is eight rows by eight columns of complex MACs. CMAC (i, c) has four real signed 16x16 multipliers, a
complex adder, a 40-bit complex accumulator and four local weight registers, and register k holds
``W[i][8k + c]``. Operand A of a CMAC is its row bus or one of its weight registers, operand B is always its column
bus. smo_seq issues one operation a cycle on ``seq_cmac_op`` with no handshake, and every result comes back on
``cmac_seq_res`` at a fixed latency together with the tag of the operation that made it. The types and latencies
are in ``rtl/smo_cmac_pkg.sv``.

Modes
-----

================  ==========================================================================================
Mode              Operation
================  ==========================================================================================
``APPLY``         A = weight register ``reg_sel``, B = IQ word. Rows sum through the adder trees and the row
                  accumulator adds the words ``first`` to ``last`` (four per RE), giving ``acc_i``.
``GRAM``          ``conj(A) * B`` with A = row bus, accumulated in every CMAC over the 32 ports. CMAC (i, c)
                  ends with ``G'_ic``; ``gram_shift`` then moves the accumulators up one row per cycle and
                  the top row comes out on ``gram``.
``WSIZE``         ``A * conj(B)`` with A = row bus (``M16[i][j]``), B = ``Hw`` word (j, k), accumulated over
                  the layers. At ``last`` each row gives the OR of the magnitudes of its eight ``Wm`` values,
                  whose bit length is that of the largest.
``WLOAD``         As ``WSIZE``, and at ``last`` ``sat16(rnd(Wm, row_shift[i]))`` is written into register
                  ``reg_sel``.
``WHITEN``        A = row bus (``Hm``), B = ``(wp, 0)``. The diagonal CMAC (c, c) puts
                  ``sat16(rnd(Hm * wp, 15))`` on ``white[c]``.
``WSCALE``        A = register ``reg_sel``, B = ``(wp, 0)``, result ``sat16(rnd(W16 * wp, 15))`` written back.
``MARK``          No multiply. The tag follows the apply path to the sum output, so markers stay in order
                  with apply results.
================  ==========================================================================================

Conjugation is folded into the signs of the complex add, so a part of -32768 never needs negating. Every
rounding uses ``rnd(v, s) = ((v >>> (s - 1)) + 1) >>> 1``, which equals the specification's
``(v + 2^(s-1)) >>> s``.

Pipeline and latency
--------------------

Latencies count from the cycle the operation is on ``seq_cmac_op``.

==============================  =======  ==========================================================
Result                          Cycles   Stages
==============================  =======  ==========================================================
``white``                       4        operands, products, complex add, round
``gram`` after ``gram_shift``   4        operands, products, complex add, shift
row size (``size_valid``)       6        ..., accumulate, magnitude, row OR
row sums (``valid``)            7        ..., complex add, three tree levels, row accumulator
weight write, ``WSCALE``        4        first operation that may read the register
weight write, ``WLOAD``         5        first operation that may read the register
==============================  =======  ==========================================================

Each adder tree level is registered, so every stage holds a single carry-propagate add. ``APPLY`` never
touches the CMAC accumulators, so a Gram readout can ride on apply operations.

Storage
-------

Weight registers: 64 CMACs by four complex 16-bit values (8 Kibit of flops). Accumulators: 64 by 80 bits.
No RAM.

Checks
------

``rtl/smo_cmac_chk.sv`` asserts that a ``WSCALE`` write never meets a ``WLOAD`` write (they land one stage
apart), that ``gram_shift`` never rides on an accumulating operation, and that a valid operation has a known
mode.

The testbench ``dv/units/cmac/tb_smo_cmac.sv`` checks every mode against its own model of the arithmetic
specification (whitening, Gram, weight sizing and loading with a saturating row, column scaling and apply),
with operands that include full scale and -32768, random idle gaps, apply operations interleaved with the Gram
pass, markers, and a reset in mid-traffic followed by an operation in the first cycle after it. Tests:
``cmac_modes_birch`` and ``cmac_modes_spruce`` (``make test T='cmac_*'``). It also builds and runs under
Verilator with ``--binary --timing --assert``.

Measured
--------

Synthesis at 480 MHz, ASAP7 slow corner, of smo_cmac alone with
``make synth UNIT=smo_cmac LIST_uplink=build/cmac/syn.f`` (the list holds ``rtl/smo_pkg.sv``,
``rtl/smo_cmac_pkg.sv`` and the three array files):

======================  =============================================
Figure                  Value
======================  =============================================
real multipliers        256, all 16x16
cells                   330,854
registers               36,981
area                    45,676 um2
worst slack             -143 ps by the layout estimate, -300 ps with ideal clocks
======================  =============================================

Known limits
------------

The worst path runs from the column operand register through a multiplier into the product register. The
operand register is shared by the eight rows of a column after synthesis merges equal flops, and the 16x16
multiply itself takes about 1.9 ns. The period is therefore missed by the figure above. Splitting the
multiplier into partial products in the RTL would change the multiplier count that the requirements read from
the synthesis report, so the fix is a second product stage with register retiming in synthesis, which has not
been done yet.
