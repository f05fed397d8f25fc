smo_demap
=========

The demapper turns two equalized layer values a cycle into 8-bit max-log LLRs and, for every
lane with a nonzero beta, one quantized EVM sample. It has no multiplier. Each item from smo_seq
gives one item to smo_wr_dma with the same tags, and end-of-job items pass to both outputs.

Operation
---------

Each axis of a lane is handled on its own: the I value gives the even bits b0, b2, b4, b6 and the
Q value the odd bits. For a 2^m-level Gray PAM with the labelling of TS 38.211 section 5.1 the
sign-bit LLR (min over t with the bit set, less min over t with the bit clear, of
t^2 beta - 4 t x, divided by 8) equals::

    sign(x) * sum over j = 0 .. 2^(m-1)-1 of max(0, |x| - j*beta)

and the next bit is the sign bit of the (m-1)-bit PAM seen at ``x' = 2^(m-2)*beta - |x|``. We fold
the value once per level, so 256-QAM takes four levels and QPSK one. Beta times 0 to 7 is formed
by shifts and one add each. Every term is clamped to 127 before the sum, which is exact because
the terms are never negative, and the sum is saturated to 127 and given the sign. Bytes above
Qm and every byte of an invalid lane are zero.

For the EVM sample the hard decision comes from the level-0 terms: the region r is the number of
breakpoints ``j*beta`` strictly below ``|x|``, so a tie takes the level nearer zero, and
``|e| = |2(|x| - r*beta) - beta|``. Six restoring shift-and-subtract steps give
``q = min(63, floor(32|e|/beta))``, and a 64-entry constant table squares it. The lane's sample is
q_re^2 + q_im^2.

Example: 16-QAM with beta = 10 and x = 13 gives b0 = 13 + (13 - 10) = 16 and b2 = 10 - 13 = -3.
The nearest level is t = 3, e = 26 - 30 = -4 and q = floor(128/10) = 12.

Transform-precoded items
------------------------

A TP job adds three kinds of item, and they all go down the same pipeline in order.

* A lane with ``tp`` set is a phase-1 estimate. Its LLR bytes 0 to 3 carry ``sat_16(x)`` of I and then
  of Q, each as a little-endian int16 as in memory, the lane keeps its ``tp`` flag, and it gives no EVM
  sample.
* An item with ``p1_end`` has no lane. It goes to smo_wr_dma only.
* An item with ``tp_sample`` holds two consecutive time samples of one TP UE, n in lane 0 and n + 1 in
  lane 1, with the UE's ``beta_TP``. A QAM sample is demapped exactly like a layer value. A pi/2-BPSK
  sample (``tp_bpsk``) gives one LLR byte, ``sat(w)`` to [-127, 127], where ``w = x_I + x_Q`` for even n
  and ``x_Q - x_I`` for odd n. Lane 0 has the parity ``tp_odd`` and lane 1 the other one.

The item's ``tp_sample``, ``tp_bpsk``, ``tp_run_first``, ``tp_run_last`` and ``tp_addr`` pass to the
LLR item. The phase-1 word and the pi/2-BPSK byte are formed in stage 1 and carried to the LLR item in
a 32-bit register per lane and stage, because they skip the fold levels.

The EVM sample of a pi/2-BPSK lane takes its level from the sign of w instead of the nearest-level
search. The level is (1, 1) for even n and (-1, 1) for odd n, negated when w is negative, so we turn
each axis by its level's sign in stage 2, and the error ``|2 t x - beta|`` and the division are those
of QPSK. For example, at an even n the value x = (40, -25) gives w = 15, an LLR of 15 and the level
(1, 1). At an odd n the same x gives w = -65, an LLR of -65 and the level (1, -1).

The unit still takes two values a cycle, which is the rate smo_idft hands samples at, so it needs no
input buffer for phase 2.

Ports
-----

Types are in ``rtl/smo_pkg.sv``. A name ending in ``*`` stands for the signals with that prefix, which for a
handshake are valid, ready and payload.

======================  ====  ==================================================================================
port                    dir   use
======================  ====  ==================================================================================
``seq_demap*``          in    two equalized layer values a cycle with beta, modulation and tags, end-of-job
                              items, and the phase-1 lanes, ``p1_end`` items and time samples of TP jobs
``demap_wr_llr*``       out   the LLRs of each item, with the same tags, to smo_wr_dma
``demap_sinr_evm*``     out   one quantized EVM sample for each lane with a nonzero beta, to smo_sinr
======================  ====  ==================================================================================

Pipeline and flow control
-------------------------

======  ==================================================================
stage   work
======  ==================================================================
s1      input register
s2      beta multiples
s3-s6   fold levels 0 to 3 (terms and the next value)
s4-s7   sum and saturation of each level's terms, LLR item pushed from s7
s3-s4   EVM region and error
s5-s10  six division steps, EVM item pushed from s11
======  ==================================================================

The pipeline never stalls. An item is taken only while both output FIFOs (16 entries each) have
room for every item in flight, counted by two credit counters, so a stall on either output stops
the input and nothing else. Ready is low in reset and rises the cycle after it. The FIFOs are
flops (2,736 and 816 bits), and there is no RAM.

Assertions
----------

smo_demap_chk checks valid and payload stability on the input and both outputs, that a FIFO
push always finds room, that each credit counter equals the items in flight plus those queued,
that LLR bytes never read -128 and are zero above Qm and on invalid lanes, and that an EVM
sample is at most 2 * 63^2, zero on an invalid lane, and that an EVM item is never empty. A phase-1
word may hold any value in its four bytes, and a pi/2-BPSK sample uses one byte. On the input it
checks that a ``p1_end`` item has no valid lane and that a time-sample item has no phase-1 lane.

Verification
------------

The testbench (dv/units/demap) compares every output item with a model written from the
definitions above: it computes each LLR as the difference of minima over all 2^m labelled levels
and the hard decision by searching all levels. The sweep covers every modulation with 21 beta
values from 0 to 262,143, every x in a window around the constellation for small beta, the
breakpoints j*beta and their neighbours, and the extremes of x. Random traffic mixes
modulations in one item, invalid and erased lanes and end-of-job items, with 30% input gaps,
40% and 80% backpressure and a reset in mid-traffic with an item waiting in the first cycle
after it.

The TP test takes its expected LLR bytes and EVM samples of time samples from ``smo_tp_demap`` of
the C model (``dv/model/smo_tp_model.c``, called through ``dv/units/demap/demap_model.c``), and the
phase-1 words from ``sat_16``. It mixes phase-1 lanes at and beyond the limits of ``sat_16`` with
ordinary lanes, ``p1_end`` items, end-of-job items, and QAM and pi/2-BPSK samples of both parities
with random beta, starting with the example above.

=====================  ========================================================
test                   result (``make test T='demap*'``)
=====================  ========================================================
demap_sweep            23,013 items in 23,025 cycles at full rate, all equal
demap_random           random items, reset, heavy backpressure, all equal
demap_all              both, about 55,000 items
demap_random_init      as demap_random from a random start state
demap_tp_mixed         20,002 TP items in 20,013 cycles at full rate, then
                       10,000 with gaps and backpressure, all equal
=====================  ========================================================

Known limits
------------

Synthesis at 480 MHz on the ASAP7 slow corner gives 33,522 cells, 7,797 registers and 4,873 um2 (``make synth
UNIT=smo_demap`` on 2bfc5d7, the first step of its ``make pnr``, RTL unchanged since). It meets by the layout
estimate with 5 ps to spare and misses by 83 ps under ideal clocks, where nets are not yet buffered. The layout
meets, with +93.7 ps of setup at WC (:doc:`../signoff`, "Sign-off of release 1.1"). The nearest-level search of the
EVM starts from ``|x|``, which stage 2 registers beside ``x``, so no stage takes a magnitude and subtracts the
multiples of beta in one cycle.
