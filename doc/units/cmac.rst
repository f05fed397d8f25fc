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

Every operation carries ``first`` and ``last``. A pass that accumulates sets ``first`` on its first
operation and ``last`` on its last one: a Gram pass runs over the 32 ports, a ``WSIZE`` or ``WLOAD`` pass over
the L layers, and an ``APPLY`` pass over the four words of an RE. ``WHITEN`` and ``WSCALE`` accumulate nothing,
so each of their operations is a pass of its own and sets both flags. The array reads ``first`` in the
accumulating modes and ``last`` only in ``APPLY``, ``WSIZE`` and ``WLOAD``, so a wrong flag in the other modes
changes no result. smo_seq keeps the rule in every mode all the same, and its testbench checks it.

Conjugation is folded into the signs of the complex add, so a part of -32768 never needs negating. Every
rounding uses ``rnd(v, s) = ((v >>> (s - 1)) + 1) >>> 1``, which equals the specification's
``(v + 2^(s-1)) >>> s``.

Pipeline and latency
--------------------

Latencies count from the cycle the operation is on ``seq_cmac_op``.

==============================  =======  ==========================================================
Result                          Cycles   Stages
==============================  =======  ==========================================================
``white``                       5        operands, two product stages, complex add, round
``gram`` after ``gram_shift``   5        operands, two product stages, complex add, shift
row size (``size_valid``)       7        ..., accumulate, magnitude, row OR
row sums (``valid``)            8        ..., complex add, three tree levels, row accumulator
weight write, ``WSCALE``        5        first operation that may read the register
weight write, ``WLOAD``         6        first operation that may read the register
==============================  =======  ==========================================================

Each 16x16 product is written into two registers in a row, with exactly one ``*`` per real multiplier.
Neither register has an enable, because synthesis retimes the first one into the multiplier (see
``tools/README.rst``), so the multiply is spread over two clock cycles. The product registers only change
when the operand registers load, so they do not toggle while the array is idle. The column operand
register is marked ``keep`` in every CMAC. Without it synthesis joins the eight equal registers of a
column, and one net then drives sixteen multipliers and the recoding logic they share, which misses the
clock.

Each adder tree level is registered, so every stage holds a single carry-propagate add. ``APPLY`` never
touches the CMAC accumulators, so a Gram readout can ride on apply operations.

Storage
-------

Weight registers: 64 CMACs by four complex 16-bit values (8 Kibit of flops). Accumulators: 64 by 80 bits.
Product registers before retiming: 64 CMACs by two stages of four 32-bit products (16 Kibit). No RAM.

Checks
------

``rtl/smo_cmac_chk.sv`` asserts that a ``WSCALE`` write never meets a ``WLOAD`` write in the same register
(they land one stage apart), that no operation reads a weight register sooner than the ``WLOAD`` write
latency after the register's last load, that ``gram_shift`` never rides on an accumulating operation, and
that a valid operation has a known mode.

The testbench ``dv/units/cmac/tb_smo_cmac.sv`` checks every mode against its own model of the arithmetic
specification (whitening, Gram, weight sizing and loading with a saturating row, column scaling and apply),
with operands that include full scale and -32768, random idle gaps, apply operations interleaved with the Gram
pass, markers, and a reset in mid-traffic followed by an operation in the first cycle after it. Only a ``WLOAD``
with ``last`` set uses ``row_shift``, so every other operation carries a random one. A load that took its
shift from an earlier operation, for example across an idle gap, then shows up in the apply results. Tests:
``cmac_modes_birch`` and ``cmac_modes_spruce`` (``make test T='cmac_*'``). It also builds and runs under
Verilator with ``--binary --timing --assert``.

Measured
--------

Synthesis at 480 MHz, ASAP7 slow corner, of smo_cmac alone with
``make synth UNIT=smo_cmac BUILD=cmac LIST_cmac=build/cmac/syn.f``, where the list holds
``rtl/smo_pkg.sv``, ``rtl/smo_cmac_pkg.sv`` and the three array files. Two changes were tried. The first
added the second product stage and retiming alone, and the second also kept one column operand register
per CMAC. The table gives the first figures without either, then both tries.

======================  ===================  ===================  ===================
Figure                  one product stage    two stages           two stages, kept
                                                                  column operand
======================  ===================  ===================  ===================
real multipliers        256, all 16x16       256, all 16x16       256, all 16x16
cells                   330,854              326,824              323,781
registers               36,981               36,705               45,143
area                    45,676 um2           44,867 um2           45,864 um2
slack, layout estimate  -143 ps              -16 ps               +6 ps
slack, ideal clocks     -300 ps              -245 ps              -186 ps
======================  ===================  ===================  ===================

The last column is the RTL as it stands. Retiming moved 35,452 register bits and made 33,645 new ones.
The multiplier count is read from the word-level stage before retiming, as ``tools/README.rst`` explains.

Known limits
------------

* The clock is met by the layout estimate with 6 ps to spare, which is within the estimate's own error,
  and it is missed by 186 ps with ideal clocks, where wires are sized by fan-out. The worst path there
  runs through a retimed register with a fan-out of 16 and then the multiplier's partial-product
  adders. This is the better of the two tries that were allowed, so it stands as the figure to beat
  after layout.
* The synthesis tool's self-check proved every step of the retimed netlist but the register moves, which it only
  simulated. No equivalence job has been run against the retimed netlist yet.
