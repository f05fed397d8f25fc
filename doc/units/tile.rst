smo_tile
========

smo_tile sits between smo_rd_dma and smo_seq. It gathers the in-order beat stream into channel tiles (L columns of
32 ports, 2L beats) and IQ tiles (one PRB and one OFDM symbol, 12 REs of 32 ports, 24 beats), zeroes the disabled
ports and finds one block-floating-point exponent per tile. Two channel tiles are held for seq to read and write,
and IQ tiles leave as a stream of 48 words each, with the job's end-of-job items in their place in that stream.
In the precoder build a precoding PRB brings layer-symbol tiles instead of IQ tiles, which leave as 48 words too.

Operation
---------

Beats enter through a two-entry register slice, so ``rd_tile_data_ready`` is a flop. On the way in, the ports whose
``cmd.port_mask`` bit is 0 are set to zero, and every I and Q value of the beat is folded into a 15-bit OR of
magnitudes (a negative value is inverted first). When the tile's last beat arrives, the exponent is the count of
leading zeros of that OR. This is exactly the largest n in 0..15 with every value times 2^n inside int16, and an
all-zero tile gets 15. Zero values add nothing to the OR, so an all-zero port next to a full-scale port leaves the
exponent at 0 and every bit of the full-scale port is kept.

The data is written unshifted. The shift by the exponent is done on the way out, so a tile is complete, with its
exponent, in the cycle after its last beat:

* channel reads: seq gives buffer, column and word, and 8 samples (ports 8w to 8w+7) come back one cycle later,
  shifted by the tile's exponent ``eh``;
* IQ words: each word is shifted by the tile's ``ey`` before it enters a four-word output queue.

Channel buffers fill alternately from buffer 0 after reset. A channel beat waits while the buffer it must fill
still holds a tile, and in any cycle seq writes a word (seq's write takes the channel RAM's write port). The
status ``tile_seq_chan[b]`` (valid, err, exponent, command) is set with the last beat, and seq's release clears it.
A word that seq has written back is returned exactly as written, without the shift. Columns at or above the tile's
layer count read as zero, unless seq wrote them.

IQ buffers are used alternately too. A tile or an end-of-job item takes the next buffer once that buffer's last
word has left the output queue. The drain side reads one word a cycle from the oldest unread buffer and sends
RE 0 to 11, word 0 to 3, with the tile's exponent, symbol tags, ``last_symbol`` (no data symbol above it in the
command's mask) and ``err`` (any beat of the tile had an error) on every word. An end-of-job item is one word with
``eoj`` and ``last`` set, the end-of-job command (with its status) and zero data.

Layer-symbol tiles
------------------

In the precoder build (``PRECODER = 1``) the IQ tile of a PRB command with ``precode`` set is a layer-symbol tile
of 6 beats. Beat b holds subcarrier 2b in bytes 0 to 31 and subcarrier 2b+1 in bytes 32 to 63, each as 8 samples
(layer slot j at byte 4j, ``smo_cint16_t``). Half a beat is exactly one word, so the tile is written into the IQ
banks as before and takes words 0 to 11 of its buffer (offsets 0 to 3 of each bank).

The drain side sends each subcarrier's word four times, with ``word`` 0 to 3 and the same 8 samples each time, and
steps the bank and offset only after word 3. The samples are not masked with ``port_mask`` (they are layers, not
ports), the exponent is 0 and the data leaves unshifted. Every other tag is set as for an IQ word, so ``re`` runs
from 0 to 11, ``last`` is on word 3 of subcarrier 11, and ``err`` is set on every word of a tile that had a bad
beat. The sequencer's apply path therefore takes the words as it takes IQ words, one an array cycle. Channel
tiles of a precoding PRB are handled exactly as for detection.

A layer-symbol tile is drained in 48 cycles and filled in 6 beats, and the drain turns to the other buffer in the
cycle after a tile's last word is read. So while one tile drains, the next one has about 40 cycles to arrive,
and the IQ word stream has no gap inside a PRB as long as smo_rd_dma delivers 6 beats in that time. A PRB with
14 symbols needs 84 beats for its 672 words. The ``tile_prec_full_rate_swift`` test checks this. With beats on
every cycle and seq always ready it counts the cycles without a word inside each PRB's run of tiles and fails on
any.

=============================================== ====================================== ===========
test                                            result                                 target
=============================================== ====================================== ===========
``make test T=tile_prec_full_rate_swift``       16,800 layer-symbol words, 0 gaps      0 gaps
=============================================== ====================================== ===========

With ``PRECODER = 0`` the ``precode`` bit is ignored and every IQ tile is 24 beats.

Word port for phase 2
---------------------

Phase 2 of a transform-precoded job keeps its panels in the tile buffers, which hold nothing at that time. The
five RAMs (two channel banks and three IQ banks, 32 rows each) are offered to smo_idft as 160 words of eight
samples (``smo_word8_t``), one read and one write a cycle.

=========  ===================  ======  ======================================
Words      RAM                  Rows    Address bits
=========  ===================  ======  ======================================
0-31       channel bank 0       0-31    7:5 give the RAM, 4:0 the row
32-63      channel bank 1       0-31
64-95      IQ bank 0            0-31
96-127     IQ bank 1            0-31
128-159    IQ bank 2            0-31
=========  ===================  ======  ======================================

For example, word 100 is row 4 of IQ bank 1. Addresses 160 to 255 are not used, and the checker fails on them.
A word is stored and returned as written, without the exponent shift or the layer-count zeroing of seq's
channel reads.

The handshake works as follows. smo_idft raises ``idft_tile_own``, and from that cycle no beat enters the input
slice (``rd_tile_data_ready`` is low). Beats already in the slice still go in, so a tile that was cut at the slice
completes. ``tile_idft_idle`` is high when no channel or IQ tile is held, no tile is half filled, no IQ word is
queued for seq and the input slice is empty. The port is live in the cycles where own and idle are both high,
and once they are, the buffers stay idle until own falls, because nothing can enter. Seq sees no channel tile
and no IQ word meanwhile. In a TP job the tile is idle long before phase 2 starts, because phase 1's last IQ
words have been applied by then, and the job's end-of-job beat comes after phase 2's last scratch read. That beat
waits at the input until own falls. smo_idft must keep own high from before its first scratch read until it no
longer needs the buffers, and not raise it again for the same job, because an end-of-job beat taken in between
would be held by seq until phase 2 is done, and the buffers would never be idle again.

Each RAM has a read port and a write port of its own, so a read and a write in the same cycle both take effect,
at any two addresses. The only pair that conflicts is a read and a write of the same word in one cycle: the read
returns the word as it was before the write, and the new word is read from the next cycle on. Read data is on
``tile_idft_rd_data`` in the cycle after ``idft_tile_rd_en`` and holds until the next read.

Why the stream never stalls for good
------------------------------------

smo_rd_dma releases PRB p+1's channel before PRB p's IQ tiles, and a job's end-of-job after its last tile::

   CHAN(p) IQ(p-1)... CHAN(p+1) IQ(p)... CHAN(p+2) IQ(p+1)...

When CHAN(p+2) arrives, the two channel buffers hold p and p+1, and it waits for p's buffer. Seq frees that buffer
once it has formed W(p), which needs only channel p and, at most, the IQ tiles of p-1 for the apply before it.
All of those are ahead of CHAN(p+2) in the stream. So every wait is on a buffer that earlier items can free. At a
job boundary the buffer holds the last PRB of a job whose end-of-job item has already gone by. The IQ side is the
same: IQ(p) waits only for seq to take older IQ words, and seq takes them once W of their PRB exists, from a
channel that came earlier.

The checker asserts the channel half of this argument directly: whenever a channel beat waits for its buffer, the
PRB in that buffer has seen its last IQ tile or its job's end-of-job. With the stream order broken on purpose
(the IQ of PRB p moved behind the channel of p+2, in a scratch copy of the testbench) that assertion fires and the
testbench hangs, as expected.

This relies on seq freeing a channel buffer without waiting for any later item, including the buffers of a job
that ends early after a read error.

Ports
-----

Types are in ``rtl/smo_pkg.sv``. A name ending in ``*`` stands for the signals with that prefix, which for a
handshake are valid, ready and payload.

============================  ====  ============================================================================
port                          dir   use
============================  ====  ============================================================================
``rd_tile_data*``             in    beats from smo_rd_dma in request order
``tile_seq_chan``             out   the status of the two channel buffers (valid, err, exponent, command)
``seq_tile_chan_rd_*``        in    the sequencer's read of a channel buffer word (enable, buffer, column, word)
``tile_seq_chan_rd_data``     out   the word read, in the next cycle
``seq_tile_chan_wr_*``        in    the sequencer's write of a channel buffer word
``seq_tile_chan_release*``    in    a pulse that frees the channel buffer named by ``seq_tile_chan_release_buf``
``tile_seq_iq*``              out   IQ or layer-symbol words with their exponent, and end-of-job items
``tile_idft_idle``            out   no tile held or half filled, no IQ word queued, input slice empty
``idft_tile_own``             in    smo_idft asks for the buffers and keeps them; no beat is taken while high
``idft_tile_rd_en``           in    read of word ``idft_tile_rd_addr`` (0 to 159)
``tile_idft_rd_data``         out   the word read, in the next cycle
``idft_tile_wr_*``            in    write of a word (enable, address 0 to 159, data)
============================  ====  ============================================================================

The inputs of the word port default to an unused port, so a top level that leaves them unconnected behaves as
before.

Storage
-------

The RAM wrapper picks the macros, here fakeregfile_32x46.

=================================== ==================================================== ===========
storage                             organization                                         synthesized
=================================== ==================================================== ===========
channel buffers, 2 x smo_ram_1r1w   256 x 32 each. Bank k holds words with word[0] = k,  17,664 bits
                                    at {buffer, column, word[1]}, so a beat fills both
IQ buffers, 3 x smo_ram_1r1w        256 x 32 each. Word g of a tile is in bank g mod 3   26,496 bits
                                    at offset g div 3, walked with running counters
channel and IQ status, flops        2 x 927 + 2 x 942 command and tags                   3,738 bits
input slice, flops                  2 x 1,470                                            2,940 bits
=================================== ==================================================== ===========

Three IQ banks of depth 32 keep the IQ storage at 3.2 KiB. Two banks of depth 48 would map to 4 KiB.

Pipeline and latency
--------------------

====================================== ===========================================================
path                                   cycles
====================================== ===========================================================
input slice                            1
last beat to ``tile_seq_chan`` valid   1
last beat to first IQ word valid       3 (buffer unread flag, RAM read, output queue)
channel read                           data in the cycle after ``seq_tile_chan_rd_en``
IQ output                              one word a cycle
====================================== ===========================================================

Checker
-------

``smo_tile_chk`` asserts these rules:

* valid and payload are held until taken on ``rd_tile_data`` and ``tile_seq_iq``
* the outputs are quiet in reset
* seq reads, writes and releases only buffers that hold a tile
* channel buffers fill alternately, starting from buffer 0
* the no-stall rule above holds
* IQ words come in RE and word order, with ``last`` on word 47
* end-of-job items come only between tiles
* the output queue is never pushed when full
* the word port is used only while the buffers are owned and idle, and only at addresses below 160
* no beat is taken while ``idft_tile_own`` is high
* owned buffers stay idle, and seq sees no tile meanwhile

In the precoder build it also asserts that a layer-symbol word has exponent 0 and that words 1 to 3 of a
subcarrier carry the samples of word 0.

Testbench
---------

``dv/units/tile/tb_smo_tile.sv`` drives jobs in the order smo_rd_dma releases them, with random valid gaps, random
layer counts, port masks and symbol masks, bad beats, and tiles drawn from four patterns: random, small values of
random size, all zero, and a full-scale port next to an all-zero port. A seq stub checks each channel buffer's
status, reads every word of all eight columns, sometimes writes words back and reads them again, and releases the
buffer after a random hold. It takes IQ words of a PRB only after it has read that PRB's channel, as seq does. The
expected values come from a model that computes the exponent from its definition (the largest n that keeps every
value times 2^n in range) and the shifted samples.

========================= ================================================================================
test                      contents
========================= ================================================================================
tile_random_heron         random jobs and gaps
tile_full_rate_swift      no gaps on input, IQ output or seq reads, no hold before release
tile_backpressure_crane   heavy gaps and backpressure, seq writes in every tile, 40% tiles with bad beats
tile_reset_stork          reset in mid-traffic, a beat presented in the first cycle after reset
tile_reset_no_first_egret as tile_reset_stork, and the first channel tile after reset has no ``first`` on its
                          first beat and small values, so a magnitude OR that the reset did not clear
                          would lower its exponent
========================= ================================================================================

For precoding jobs the model builds layer-symbol tiles from the same four patterns and expects each subcarrier's
8 samples four times, unmasked and unshifted. A job is a precoding job with the chance ``+PREC_PCT``, and jobs
alternate between the two slots.

================================= ========================================================================
test                              contents
================================= ========================================================================
tile_uplink_ignores_precode_quail uplink build, every command with ``precode`` set, handled as IQ tiles
tile_prec_mixed_robin             precoder build, half of the jobs precoding
tile_prec_full_rate_swift         precoder build, every job precoding with all 14 symbols, no gaps on
                                  input, output or seq reads, and the gap count above
tile_prec_backpressure_crane      as tile_backpressure_crane with 60% of the jobs precoding, so 40% of
                                  the layer-symbol tiles have a bad beat
tile_prec_reset_stork             reset in mid-traffic with precoding and detection jobs
================================= ========================================================================

With ``+PHASE2_PCT`` (percent) a job gets a phase 2. A stand-in for smo_idft raises own once every beat of the
job before its end-of-job beat has been taken by the tile, waits for idle, writes all 160 words in a random
order and then 80 random words again, with a read of a random written word beside 60% of the writes, and reads
every word back. One read in five beside a write names the word being written. Expected words come from the
stand-in's own copy, taken before the write of the same cycle. While it owns the buffers it fails the test on
``rd_tile_data_ready`` or on a tile shown to seq, and the beat stream goes on offering beats. With
``+PHASE2_LATE_PCT`` some phase-2 starts come one beat later, after the end-of-job beat has entered, which
smo_rd_dma's order rules out. The job's tiles that follow phase 2 are checked against the model as usual, over
RAMs that phase 2 has written.

================================= ========================================================================
test                              contents
================================= ========================================================================
tile_phase2_words_wren            phase 2 in 70% of the jobs, 40% of them late
tile_phase2_full_rate_kite        phase 2 in every job, no gaps on input, output or seq reads
tile_phase2_reset_lark            phase 2 in 60% of the jobs and a reset in mid-traffic
tile_prec_phase2_plover           precoder build, half of the jobs precoding, phase 2 in 60% of them
================================= ========================================================================

Each of them fails unless phase 2 ran, some read met a write of its own word, and beats were offered while
the buffers were owned. In a scratch copy of the RTL, a wrong read select (IQ bank 2 for bank 1), the write
address taken from the read address, and ``rd_tile_data_ready`` left on while owned each failed
``tile_phase2_words_wren``. Leaving the input slice out of the idle condition failed it too, on
``a_owned_stays_idle``, but only through the late starts.

All run under the simulator and build with Verilator (``--binary --timing --assert``).

Synthesis
---------

Both builds map the IQ and channel buffers to 30 fakeregfile_32x46 (5.39 KiB). ``make synth UNIT=smo_tile`` gives
37,268 cells, 8,953 registers and 7,715 um2, with +26 ps by the layout estimate and -115 ps under ideal clocks (on
f10eb50, whose smo_tile RTL is this tree's). Both layouts meet 480 MHz, with +17.1 ps (uplink, a985369) and
+54.4 ps (precoder build, bbc96a8) of setup at WC and +3.7 ps and +5.9 ps of hold at BC (:doc:`../signoff`,
"Sign-off of release 1.1").

Limits
------

* ``tile_reset_no_first_egret`` drives a stream that smo_rd_dma never sends (rd_dma always sets ``first``).
  It checks that a reset clears the running magnitude OR and beat position, which in a stream that keeps to the
  framing rule are always overwritten by the first beat of a tile.
* ``rd_tile_data_ready`` rises one cycle after reset (input slice), so a beat presented in the first cycle after
  reset is taken in the second. The testbench checks that it is taken, not when.
* The channel read path puts a 16-bit shifter after the RAM output in the same cycle.
* A seq read and write of the same word in one cycle returns the old data.
* The word port adds a multiplexer, selected by own and idle, on the read address of the channel banks, which
  is on the channel read path, and on the IQ read and write ports.
