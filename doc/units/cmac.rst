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

Each 16x16 multiplier is pipelined by hand over two stages. Stage 2 holds two partial products, A times
the high byte of B (signed, 24 bits) and A times the low byte of B taken as unsigned (25 bits), and stage 3
adds them as ``(hi << 8) + lo``. A product that the complex add subtracts is stored inverted in stage 3, and
the add puts in the missing +1 as its carry, so no control signal reaches the 33-bit adders. For example, in
``APPLY`` the real part is ``rr + ~ii + 1`` and the imaginary part ``ri + ir``. The stage registers and the sum
register have no enable: they only change when the operand registers load, and every reader of the sum takes
it in stage 4 under an enable of its own.

Control reaches the datapath through local registers. Each CMAC registers its sign flags, its accumulate,
write and readout enables and its weight rounding shift one stage before use, and each row tree does the same
with its level enables, so no control net drives more than one cell or tree. These registers are marked
``keep``, and so is the column operand register of every CMAC, because synthesis would otherwise join the
equal copies and one net would again drive every cell of a column or of the array. The rounding shift is
held as ``s - 1`` with a flag for ``s = 0``, one copy for each half, and the saturation is read from
``t = v >>> (s - 1)`` ahead of the rounding add (``(t + 1) >>> 1`` is above 32767 exactly when
``t >= 65535``, and below -32767 when ``t <= -65536``).

Each adder tree level is registered, so every stage holds a single carry-propagate add. ``APPLY`` never
touches the CMAC accumulators, so a Gram readout can ride on apply operations.

Storage
-------

Weight registers: 64 CMACs by four complex 16-bit values (8 Kibit of flops). Accumulators: 64 by 80 bits.
Product registers: 64 CMACs by four products, each 49 bits of partial products in stage 2 and 32 bits in
stage 3 (20.25 Kibit). No RAM.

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

Synthesis at 480 MHz, ASAP7 slow corner, of smo_cmac alone with ``make synth UNIT=smo_cmac`` (also run by
``make synth-units``). Synthesis does not retime (see ``tools/README.rst``). The first column is the array as it
was before, with one ``*`` per multiplier, two product registers behind it and retiming on. The second is the
pipeline by hand, with local control copies. The two columns after it are the two attempts at the paths that
still failed: the weight rounding (shift decoded a stage early, saturation read before the rounding add) and
then the complex add (subtracted products stored inverted, no control at the adders).

======================  ==============  ==============  ==============  ==============
Figure                  retimed         by hand         rounding        complex add
======================  ==============  ==============  ==============  ==============
real multipliers        256 of 16x16    256 pairs       256 pairs       256 pairs
cells                   323,781         362,615         360,269         348,196
registers               45,143          52,259          52,707          52,899
area                    45,864 um2      50,794 um2      50,587 um2      49,811 um2
slack, layout estimate  +6 ps           +2 ps           -12 ps          +17 ps
slack, ideal clocks     -186 ps         -281 ps         -234 ps         -161 ps
======================  ==============  ==============  ==============  ==============

The last column is the RTL as it stands. A pair is one 16x8 and one 16x9 multiplier of the word-level netlist,
counted as ``tools/README.rst`` explains.

Known limits
------------

* The clock is met by the layout estimate with 17 ps to spare, which is within the estimate's own error, and
  missed by 161 ps with ideal clocks, where nets are not yet buffered. The worst paths there run from the
  column operand register into the partial products, and from the stage 3 sign flags through the carry of
  the complex add, which synthesis builds as a ripple of full adders because the estimate gives it room.
  These stand as the figures to beat after layout. Inside the whole builds the estimate misses by 6 ps
  (``make synth``) and by 41 ps (``make synth BUILD=precoder``), from the sum register of a CMAC into the
  first level of its row tree.
* The retimed array was not proved equal to its RTL. The equivalence checker gave no answer within a wall
  budget of 2,400 s, which is why the multipliers are now pipelined by hand. The check of the array as it
  stands is ``make eq UNIT=smo_cmac`` (see ``tools/README.rst``).
