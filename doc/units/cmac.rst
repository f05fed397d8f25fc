Complex-MAC array (smo_cmac)
============================

The array is eight rows by eight columns of complex MACs. CMAC (i, c) has four real signed 16x16 multipliers, a
complex adder, a 40-bit complex accumulator and four local weight registers, and register k holds
``W[i][8k + c]``. Operand A of a CMAC is its row bus or one of its weight registers, operand B is always its column
bus. smo_seq issues one operation a cycle on ``seq_cmac_op`` with no handshake, and every result comes back on
``cmac_seq_res`` at a fixed latency together with the tag of the operation that made it. The types and latencies
are in ``rtl/smo_cmac_pkg.sv``.

The precoder build (``PRECODER = 1``) adds three modes for the transposed weights of a precoding PRB, where
register k of CMAC (r, c) holds the weight of layer c for port ``8k + r``. In the uplink build these modes act as
``IDLE``: nothing accumulates, no register is written and no result comes out. The operand registers still load
for them, as they always did for the unused mode codes, so the uplink netlist is the same as before.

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
``WHITEN``        A = row bus, B = column bus, a full complex operand. The diagonal CMAC (c, c) puts
                  ``sat16(rnd(A * B, 15))`` on ``white[c]``. The whitening sends ``(Hm, (wp, 0))`` and a
                  twiddle step of phase 2 sends ``(x, TW)``.
``WSCALE``        A = register ``reg_sel``, B = ``(wp, 0)``, result ``sat16(rnd(W16 * wp, 15))`` written back.
``MARK``          No multiply. The tag follows the apply path to the sum output, so markers stay in order
                  with apply results.
``TLOAD``         Precoder build. ``conj(A) * B`` with A = row bus (channel word (j, k)), B = column bus
                  (column j of ``M16``), accumulated over the layers. At ``last``
                  ``sat16(rnd(acc, row_shift[c]))`` is written into register ``reg_sel``. The shift is that of
                  the column (the layer), not of the row.
``NORM``          Precoder build. ``A * conj(B)`` with A and B both register ``reg_sel``, which gives
                  ``(|w|^2, 0)``, accumulated in every CMAC from ``first`` to ``last``. The accumulators are read
                  out by ``gram_shift`` as after a Gram pass, and there is no other result.
``TSCALE``        Precoder build. A = register ``reg_sel``, B = column bus ``(q_c, 0)``, result
                  ``sat16(rnd(A * B, row_shift[c]))`` written back, for shifts 0 to 17.
================  ==========================================================================================

The transposed apply of a precoding PRB needs no mode of its own. It is an ``APPLY`` with ``first`` and
``last`` set on every word, so the row accumulator starts afresh each cycle and every word gives eight port sums
on ``row_sum``, one word a cycle at full rate. For example, the four words of one subcarrier (registers 0 to 3,
the same layer symbols each time) give ports 0 to 7, 8 to 15, 16 to 23 and 24 to 31 on four consecutive
cycles, eight cycles after each word was issued.

Every operation carries ``first`` and ``last``. A pass that accumulates sets ``first`` on its first
operation and ``last`` on its last one: a Gram pass runs over the 32 ports, a ``WSIZE`` or ``WLOAD`` pass over
the L layers, and an ``APPLY`` pass over the four words of an RE. ``WHITEN`` and ``WSCALE`` accumulate nothing,
so each of their operations is a pass of its own and sets both flags. The array reads ``first`` in the
accumulating modes other than ``TSCALE`` and ``last`` only in ``APPLY``, ``WSIZE``, ``WLOAD`` and ``TLOAD``, so a
wrong flag in the other modes changes no result. smo_seq keeps the rule in every mode all the same, and its testbench checks it.

``TLOAD`` passes run over the L layers like ``WLOAD`` and ``NORM`` passes over the registers. ``TSCALE`` is a
pass of one operation, but unlike ``WSCALE`` it takes its product through the CMAC accumulator, because the
rounding by a variable shift is the one that ``WLOAD`` already has there. It clears the accumulator whatever
``first`` says and writes the register whatever ``last`` says. Note that a ``TSCALE`` therefore overwrites the
accumulator of every CMAC, so it must not come between a ``NORM`` or Gram pass and the last ``gram_shift`` of
its readout.

Conjugation is folded into the signs of the complex add, so a part of -32768 never needs negating. Every
rounding uses ``rnd(v, s) = ((v >>> (s - 1)) + 1) >>> 1``, which equals the specification's
``(v + 2^(s-1)) >>> s``.

Ports
-----

==================  ====  ======================================================================================
port                dir   use
==================  ====  ======================================================================================
``seq_cmac_op``     in    one operation a cycle from smo_seq (mode, operands, register and tag), with no
                          handshake
``cmac_seq_res``    out   the results of an operation at its fixed latency, with the operation's tag
==================  ====  ======================================================================================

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
weight write, ``TLOAD``         6        as ``WLOAD``
weight write, ``TSCALE``        6        operands, two product stages, complex add, accumulate, round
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

The precoder modes add no select to the worst paths. ``NORM`` takes operand B from the register that operand A
reads, and that choice is made in front of the column operand register, so the register still drives its
multipliers with nothing in between. ``TLOAD`` and ``TSCALE`` round by the column's shift, and each CMAC picks the
row or column shift in front of its own local shift registers. The new sign, accumulate and write controls are
decoded from the control pipeline in front of the existing local registers, as the uplink modes are.

Storage
-------

Weight registers: 64 CMACs by four complex 16-bit values (8 Kibit of flops). Accumulators: 64 by 80 bits.
Product registers: 64 CMACs by four products, each 49 bits of partial products in stage 2 and 32 bits in
stage 3 (20.25 Kibit). No RAM.

Checks
------

``rtl/smo_cmac_chk.sv`` asserts that a ``WSCALE`` write never meets a write through the accumulator
(``WLOAD``, ``TLOAD`` or ``TSCALE``) in the same register, because they land one stage apart. It also asserts
that no operation reads a weight register sooner than the write latency of the register's last write, that
``gram_shift`` never rides on an accumulating operation (``TLOAD``, ``NORM`` and ``TSCALE`` included), and that
a valid operation has a known mode. The checker takes the array's ``PRECODER``, so in the uplink build the
precoder modes count as idle there too.

The testbench ``dv/units/cmac/tb_smo_cmac.sv`` checks every mode against its own model of the arithmetic
specification (whitening, Gram, weight sizing and loading with a saturating row, column scaling and apply),
with operands that include full scale and -32768, random idle gaps, apply operations interleaved with the Gram
pass, markers, and a reset in mid-traffic followed by an operation in the first cycle after it. Every round
also sends 16 ``WHITEN`` words with random complex operands on both buses, the first of them a corner word of
-32768 and full scale in which both parts of the product saturate at both limits. These pass with the array as
it was, because the cell always forms the full complex product and ``WHITEN`` conjugates neither operand. They
fail on a copy of the array that drops the imaginary part of the column operand in ``WHITEN``, which the
whitening words alone do not catch. Only a ``WLOAD``
with ``last`` set uses ``row_shift``, so every other operation carries a random one. A load that took its
shift from an earlier operation, for example across an idle gap, then shows up in the apply results. Every
white, sum and Gram result is also checked at its latency from the table above, and an operation that reads a
weight register is issued exactly at the write latency of the register's last write unless a random gap
falls in between.

With ``PRECODER = 1`` every round also runs a precoding PRB on the testbench's own register model: a ``TLOAD``
pass with random channel and ``M16`` words (full scale and -32768 included) and column shifts that are the
correct exponent, a random one from 0 to 24 or one too small so that the weights saturate, and in one round the
corner values that round to +-32768. Then come a ``NORM`` pass over a random order of registers (sometimes not
all four) and its readout, with the shifts riding on idle, transposed apply and whitening operations, a
``TSCALE`` of every register with ``q`` and shifts 0 to 17 (``q`` of 0, 16384 and 32767 and shift 0 included),
transposed applies back to back at full rate, and a second norm and scaling of the scaled registers. Whitening,
markers and checked applies are slipped between the operations of each pass. One round gives ``TSCALE`` random
``first`` and ``last`` flags. A reset lands in the middle of a precoding PRB and is followed by a ``TLOAD`` in the
first cycle after it. A precoder run fails unless it issued reads exactly at the ``TLOAD`` and ``TSCALE`` write
latencies, used every ``TSCALE`` shift from 0 to 17 and saturated parts in both modes, and it prints those
counts. With ``PRECODER = 0`` and ``+ghost=25``, a quarter of the operations are followed by a
random ``TLOAD``, ``NORM`` or ``TSCALE``, which must change no result.

=========================  ===========  ==================================================
Test                       Build        Stimulus
=========================  ===========  ==================================================
``cmac_modes_birch``       uplink       seed 11, six rounds
``cmac_modes_spruce``      uplink       seed 23, six rounds
``cmac_idle_modes_alder``  uplink       seed 37, six rounds, precoder modes as idle
``cmac_precoder_larch``    precoder     seed 41, six rounds
``cmac_precoder_rowan``    precoder     seed 53, eight rounds
=========================  ===========  ==================================================

All run with ``make test T='cmac_*'``. The testbench also builds and runs under Verilator with
``--binary --timing --assert`` in both builds. We compile it with ``-CFLAGS -O0``, because the precoder build
compiles very slowly at the default optimization.

Measured
--------

Synthesis at 480 MHz, ASAP7 slow corner, of smo_cmac alone (``make synth UNIT=smo_cmac`` and ``make synth
UNIT=smo_cmac BUILD=precoder``, with ``JOBS=2``, recorded at c423694). The RTL has not changed in logic since.

======================  ==============  ==============
Figure                  uplink          precoder
======================  ==============  ==============
real multipliers        256 pairs       256 pairs
cells                   349,994         345,971
registers               52,907          52,907
area                    49,877 um2      49,694 um2
slack, layout estimate  +31 ps          +5 ps
slack, ideal clocks     -160 ps         -122 ps
======================  ==============  ==============

A pair is one 16x8 and one 16x9 multiplier of the word-level netlist, counted as ``tools/README.rst`` explains.
The precoder build adds no register, because every new select sits in front of a register that was already
there, and the uplink build has exactly the logic of the array without the precoder modes.

The multipliers are pipelined by hand (two byte partial products, then their sum) rather than retimed by
synthesis, because the retimed array could not be proved equal to its RTL: the equivalence checker gave no answer
within a wall budget of 2,400 s.

Known limits
------------

* Under ideal clocks the worst paths run from the column operand register into the partial products, and from the
  stage 3 sign flags through the carry of the complex add, which synthesis builds as a ripple of full adders
  because the layout estimate gives it room. Both builds meet 480 MHz after layout, by +27.1 ps (uplink) and
  +31.3 ps (precoder build) of setup at WC (:doc:`../signoff`, "Sign-off of release 1.1").
* Small changes to the RTL move the array's synthesis figures by tens of picoseconds in either direction without
  changing its function, so a figure of one run is no finer than that.
* The synthesized netlist is proved equal to its RTL in both builds by ``make eq UNIT=smo_cmac`` and ``make eq
  UNIT=smo_cmac BUILD=precoder`` (each after its ``make synth``, ``EQ_BUDGET=2400``, about 3 and 11 minutes of wall
  time). The proof does not pair the registers one to one and leaves the start state free, so it says nothing
  about reset values, which the testbench covers. ``tools/README.rst`` explains the check.
