Array sequencer (smo_seq)
=========================

smo_seq keeps the complex-MAC array busy one PRB ahead. While PRB p is applied, a background engine prepares
PRB p+1: it whitens the channel tile, forms the Gram matrix and sends it to smo_ldl (or to smo_ssor for a PRB of
an SSOR job), and once the rows of M come back it runs a sizing pass that finds each weight row's exponent
``sw_i``. When the apply of p has issued its last word, the engine loads W(p+1) into the array and scales its
columns, and the apply of p+1 starts. Engine operations take priority, smo_ssor's products come next, and apply
operations fill every other array cycle.

The engine has two halves. The front takes a channel tile, whitens it, runs the Gram pass and sends the Gram.
The back takes the rows of M, sizes, loads and scales. Each PRB keeps its channel buffer from the front's take
to the back's hand-off, because sizing and load read the whitened channel back. For SSOR jobs the front runs
ahead: it prepares PRB p+2 while smo_ssor still forms the weights of p+1, so that smo_ssor has two PRBs to
interleave. The two channel buffers of smo_tile set the limit, so at most two PRBs are between take and hand-off.

The unit is split over six files.

=======================  ==============================================================================
File                     Contents
=======================  ==============================================================================
``smo_seq.sv``           whitening factors and drop state per slot, apply context, IQ and marker path,
                         operation select, precoding credits, job type and output, instances of the
                         engine, the issue stage and the output stage
``smo_seq_eng.sv``       the engine: front and back, the context of each channel buffer with its
                         column shifts, transposer, M rows, sizing, the engine's own operations
``smo_seq_gram.sv``      the engine's Gram readout buffer and sender
``smo_seq_prec.sv``      the engine's precoding part (precoder build only): channel copy, transposed
                         load operands, norm pass and readout, norm and scale items, ``TSCALE``
``smo_seq_issue.sv``     the two-stage issue pipeline, the column sizes of the Gram pass, the column
                         shifter and the array arbitration with smo_ssor
``smo_seq_out.sv``       output stage, items for smo_demap, the write commands and the hold of a
                         precoding end-of-job item
=======================  ==============================================================================

Per-PRB engine steps
--------------------

==================  ========================  =========================================================
Step                Array cycles (L layers)   What happens
==================  ========================  =========================================================
whitening           4L                        ``Hw = sat16(rnd(Hm * wp, 15))``, written back to the tile
                                              buffer and into a transposer of two 8x8 banks (word w into
                                              bank w mod 2)
Gram                32                        one outer product a port, from the transposer, on the
                                              unshifted columns; each column's size is taken on the way
readout             0 (rides on apply)        eight ``gram_shift`` cycles, then 36 entries to smo_ldl
                                              or smo_ssor, each with the PRB's column shifts
sizing              4L                        ``Wm`` per word block from column j shifted left by
                                              ``c_j``, OR of magnitudes per row, ``sw_i``
load                4L                        ``Wm`` again, rounded by ``sw_i`` into the weight registers
column scaling      4                         ``Wc = sat16(rnd(W16 * wp, 15))``
==================  ========================  =========================================================

For an SSOR PRB the front whitens one word ahead of the Gram pass. Word w is whitened once the Gram of word
w - 2 has read its bank, and the Gram of a word starts when all of its whitened layers are back. With 8 layers
the front then issues its 64 operations (W0 W1 G0 W2 G1 W3 G2 G3) without a wait. An exact PRB keeps the
older order (each word whitened after the Gram of the previous one, and its Gram one cycle after the last
whitened layer). Whitening ahead for exact PRBs too made the 2-symbol exact job of ``top_ssor_speed_2sym`` 5%
faster but the full-slot job of ``top_full_slot_eight_ues`` about 1,000 cycles slower, because the engine's
operations then meet the apply words at other times.

Only the load and the column scaling wait for the previous apply. The load starts in the cycle after the
last IQ word of the previous PRB is selected, and the column scaling follows the load at once. Register k
was last written (3 - k) * L cycles before register 3, so it is scaled as soon as that margin covers the
load write latency, and only register 3 (and register 2 when L is below 3) waits. With 8 layers this
leaves 4L + 4 array cycles and two short waits between two applies (one of two cycles before the scaling
of register 3, and the scaling write latency before the first IQ word). The sizing pass recomputes ``Wm``
because the weight registers hold 16 bits and the row exponent needs all 32 ports first.

Whitening, the precoding copy, sizing and load all read the tile on one port. The read address is the back's
whenever the back reads and the front's otherwise. The front reads only when the back does not, so this is the
same address in every cycle with a read, and it is known early in the cycle. Choosing it by the whitening grant,
which depends on the back's state through the column-scaling margin, left 501 ps too little for the tile's read
decode under ideal clocks (``make synth``).

The whitening factors of each job slot (``wp``, ``kmin``) are kept from ``ldl_seq_whiten`` until the slot's
end-of-job item passes, and that item waits until the slot holds them. smo_ldl sends one whitening item for
every job that reaches the datapath, precoding jobs included, so the factors of a slot always belong to the
job that holds it. The wait matters only for a job that stops before its first PRB, for example on a read
error in the second pass over its group table. Such a job sends its end-of-job item at once, and it can
reach us before smo_ldl has finished the factors. Without the wait the late factors would land after the
slot was cleared and be used for the slot's next job, and every later job of the slot would then run one
item behind. Each row of M brings its own exponent ``em_i``, which the back keeps beside the row. The
x shift ``S_i = em_i + eh + 2*kmin + ey - sw_i`` is formed per layer when the weights are handed to the apply
(``shift_base``, all but ``ey``), and the output stage adds the IQ tile's ``ey`` and rounds and saturates each sum
to 18 bits as the arithmetic specification states.

The shift is carried as a 10-bit signed value (``SMO_SEQ_SHIFT_W``). The specification bounds ``S_i`` to -32 to
99 in a detection job, and even an arbitrary 8-bit ``em_i`` gives -148 to 187, so the width never wraps. The
output stage gives 0 for a shift above 40 (``acc_i`` has 40 bits), rounds for 1 to 40, shifts left for -17 to 0 in a
64-bit value, and saturates any nonzero sum for -18 and below, which equals ``sat_18(acc_i * 2^-S_i)`` there.

Column shifts
-------------

The weight passes read each layer column j of the whitened channel shifted left by its own ``c_j``, the
largest shift from 0 to 15 that keeps every I and Q part of the column within 16 bits (``doc/arithmetic.rst``).
An all-zero column gets 15 and a column at or above L gets 0. A weak layer's column is then read at full
scale, and smo_ldl and smo_ssor scale the columns of M down to match. The Gram pass reads the columns
unshifted, so the Gram entries, and everything the two units derive from them, are what they were before.

We take the column sizes from the Gram pass rather than from the tile. The transposer holds each whitened word
exactly as the whitening wrote it back to the tile (in a precoding PRB, each channel word as the copy read it),
and the Gram pass reads every port of every layer from it once. For each layer, the issue stage ORs the sign
changes of the registered Gram row operand. Bit k of a part's sign changes is set where its bits k + 1 and k
differ, and ``c_j`` is the number of leading zeros of the 15-bit OR over the column's 64 parts. For example, a
column whose largest parts are 1,000 and -3,000 gets ``c_j = 3``, because -3,000 * 8 = -24,000 still fits and
-3,000 * 16 does not. The OR starts again at the first operation of each Gram pass. smo_ssor's products never
pass through the issue stage, so they leave it alone. Taking the sizes here keeps them off the tile read path
and puts no load on the engine's Gram grant. ORing the operands at the select stage instead put 120 more
enables on that grant and took the uplink build's worst layout-estimate path down to +8 ps, from the front's
buffer select into the issue register.

The OR holds the last Gram operand by the first cycle of the front's readout wait, and the engine writes the
eight shifts into the PRB context of the channel buffer in that state. They stay there until the PRB is
handed to the apply. With SSOR run-ahead, each of the two buffers holds the shifts of its own PRB. The Gram
sender copies them into ``col_shift`` of all 36 entries.

The sizing pass and the load (``WSIZE``, ``WLOAD``, and ``TLOAD`` in a precoding PRB) name the shift of their
column at the select stage (``tile_shift``). The tile word goes into the operation register unshifted, with
its shift beside it, and the shifter sits between that register and ``seq_cmac_op``. The tile read data thus
keeps its path into the operation register as it was. In smo_top that path follows the tile's read decode and
its own read shift, and its address was mended for timing before (see above). The operand is shifted on the columns for
``WSIZE`` and ``WLOAD`` and on the rows for ``TLOAD``, so the uplink build has the column shifter only.
Whitening reads the tile with a shift of 0. The shifted word is exact, so
``Wm_ip = sum over j of M16_ij * conj(Hw_pj * 2^c_j)`` as the specification requires. The shifts ride on
operations that the engine issued before, so no array cycle and no multiplier is added, and the seq tests
give the cycle counts of "Measured" unchanged.

The accumulators keep their 40 bits. With every column at full scale after its shift (parts from -32768 to
32767) and every part of M16 at 32767 in magnitude, each part of a complex product is at most
2 * 32767 * 32768, below 2^31, and a weight pass adds eight of them per CMAC, below 2^34. That leaves 5 bits
below the accumulator's 2^39. The Gram pass adds 32 products of unshifted parts and stays at or below 2^36.
This bound is by the count above. The testbench also drives one PRB of each random run at that worst case
and checks its outputs bit-exactly (see "Checks").

SSOR PRBs
---------

A PRB command with ``ssor`` set is prepared exactly as any other PRB up to the end of its Gram readout. The 36
entries then go to smo_ssor on ``seq_ssor_gram`` instead of ``seq_ldl_gram`` (same type, same order, same
content), and the rows of M come back on ``ssor_seq_minv``. Sizing, load, column scaling, apply and output do
not know the mode. The mode is taken from the channel tile's command when the engine takes the tile.

Exact and SSOR jobs can share the two job slots. The front takes a channel tile while the back still holds a
PRB only when both are SSOR PRBs and smo_ssor has room (``SSOR_PRBS``, set in smo_top to the two PRBs
smo_ssor holds, one in its context and one in its Gram capture). Every other tile waits until the back has handed its PRB to the apply, as before. This gives the mode
change rule: smo_ldl holds at most one PRB, and every PRB of one mode has its M rows back before a Gram of the
other mode is sent. The back takes M rows in the order the Grams were sent, which is the order both units answer
in.

Two more kinds of tile wait for an idle back. The first tile of a job may not be taken early, because the slot's
whitening factors can still be those of the slot's previous job until that job's end-of-job item passes. A tile
that is skipped (``err`` set, or its slot dropping) also waits, so an error is seen at the same point of the
stream as without run-ahead.
Because each unit sends a PRB's statistics before its last M row, the two statistics streams reach smo_sinr one
after the other and never interleave (see ``smo_stat_mux`` below). The end-of-job wait of "Errors" covers a Gram
held in smo_ssor in the same way as one held in smo_ldl.

In ``smo_top`` the statistics of both units pass through ``smo_stat_mux`` on their way to smo_sinr. It forwards
a PRB's items as one group, from the first to the one with ``last`` set, and its checker asserts that the two
sources never offer statistics at the same time. The source is picked one cycle ahead into a register, whenever
no group is open and no item waits, with smo_ldl first, and after reset it points at smo_ldl. Between its ports
the unit is then a 2:1 mux and two AND gates, which fit the window that ``syn/smo.sdc`` gives it
(doc/signoff.rst, "Port budgets"). A change of source costs one idle cycle, and a source that keeps sending
loses none.

Precoding PRBs
--------------

In the precoder build (``PRECODER = 1``) a PRB command with ``precode`` set goes through the same engine, with
the weights stored transposed so that the apply gives port sums instead of layer sums. The uplink build has
none of this logic. A precoding PRB differs from a detection PRB in these steps.

==================  ========================  =========================================================
Step                Array cycles (L layers)   What happens
==================  ========================  =========================================================
channel copy        0                         the front reads each channel word of the tile and writes it
                                              into the transposer unchanged (``Hw = Hm``), one word a
                                              cycle on the tile read port; nothing is written back
Gram, readout       32                        as for a detection PRB, to smo_ldl
sizing              4L                        ``WSIZE`` as for a detection PRB, giving ``sw_i``
load                4L                        ``TLOAD``: row bus = channel word (j, k) shifted left by
                                              ``c_j``, column c = ``M16[c][j]`` (zero at or above L),
                                              ``row_shift[c] = sw_c``
norm                4                         ``NORM`` over registers 0 to 3, then eight readout shifts; the
                                              real parts of the eight readout rows of column c add up to
                                              ``n_c``
normalization       0                         the norms go to smo_prec, and its ``q_c`` and ``t_c`` come back
scaling             4                         ``TSCALE``: column c = ``(q_c, 0)``, ``row_shift[c] = t_c``
apply               4 per subcarrier          one ``APPLY`` a word, ``first`` and ``last`` on each
==================  ========================  =========================================================

The copy replaces the whitening, because a whitening operation would cost an array cycle for every layer and
word. The transposer and the Gram are then exactly those of a detection PRB with unit factors, and the column
shifts come from the copied words in the same way. The slot's whitening item still arrives (with ``kmin`` 0)
and is kept as usual, so ``E = eh``.

After the load the back waits while smo_seq_prec runs the rest. ``NORM`` of register k waits until the ``TLOAD``
write of that register has landed, with the same margin rule as the column scaling of a detection PRB. The
readout shifts follow in the next cycles, and the eight rows that come back (five cycles after each shift) are
added per column. Each row is registered before its add, as zero when it is not one of those eight, so the sums
add in every cycle and no row count sits in front of the adders. The norm item ``{slot, prb, n_layers, norm}`` then goes out on ``seq_prec_norm``, with the
norms of columns at or above L set to zero. smo_seq_prec then waits for the scale item, takes it and issues
the four ``TSCALE`` operations, and the back hands the PRB to the apply. Word k of a subcarrier reads register
k, and register k was scaled at least 3 - k cycles before the last ``TSCALE``. The first word is selected three
cycles after the last ``TSCALE``, so every register is read at least six cycles after its scaling, which is
the ``TSCALE`` write latency. A detection PRB waits longer, because any of its words may follow the last
column scaling.

Gram and sizing of p+1 run beside the apply of p as before. Only the load, the norm pass and its readout, the
wait for smo_prec and the scaling sit between two applies. The readout takes 16 cycles from the last ``NORM``
(eight shifts, the five-cycle readout latency and a register before the add, which the clock needs), and
``NORM`` of register 3 waits five cycles for its load to land. See "Measured" for the figures.

The apply takes each word of the tile as one ``APPLY`` with ``reg_sel = word``. Its row sums leave on
``seq_prec_out`` one cycle after the array returns them, one item a cycle at full rate, tagged with slot,
PRB, OFDM symbol, subcarrier and word. They bypass the output stage, so a precoding PRB sends nothing to
smo_demap and no write command.

============================  =========  ================  ====================================================
Port                          Dir        Type              Use
============================  =========  ================  ====================================================
``seq_prec_norm_valid``       out        logic             norm item of a precoding PRB
``seq_prec_norm_ready``       in         logic
``seq_prec_norm``             out        smo_prec_norm_t
``prec_seq_scale_valid``      in         logic             ``q`` and ``t`` of the open norm item
``prec_seq_scale_ready``      out        logic             set only while a norm item is open
``prec_seq_scale``            in         smo_prec_scale_t  ``slot`` and ``prb`` are checked, not used
``seq_prec_out_valid``        out        logic             no ready, paced by credits
``seq_prec_out``              out        smo_prec_out_t    port sums, ``close`` or ``eoj``
``prec_seq_credit``           in         pulse             one credit back
``prec_seq_eoj_done``         in         pulse             grid of one precoding job written, in order
============================  =========  ================  ====================================================

Credits
~~~~~~~

smo_seq starts with ``SMO_PREC_CREDITS`` (96) credits and spends one when it selects an operation that will
make a ``seq_prec_out`` item: a transposed apply word, the closing marker of a precoding PRB and the end-of-job
marker of a precoding job. Each ``prec_seq_credit`` pulse gives one back. With no credit left the apply path
takes no word of a precoding PRB, and such a marker waits. A credit given back in the cycle one is spent leaves
the count unchanged.

End of a precoding job
~~~~~~~~~~~~~~~~~~~~~~

The end-of-job marker goes through the array as a ``MARK`` and makes two items: an ``eoj`` item on
``seq_prec_out`` and the usual end-of-job item for smo_demap, which still carries the status to smo_wr_dma and
smo_sinr. The second is held at the head of the output FIFO until a ``prec_seq_eoj_done`` pulse has been
counted for it. The pulses are counted as they come and one is used up by each such item, so a pulse that
arrives before its item reaches the head is kept. A precoding PRB cut by an error after its apply started ends
with a ``close`` item on ``seq_prec_out`` instead of the empty closing item for smo_demap.

The end-of-job command carries ``precode``, set by the job queue for every precoding job, so a job that issued
no PRB (for example one stopped by a fetch error of its group table) still ends as a precoding job: smo_prec gets
its ``eoj`` item and the end-of-job item for smo_demap is held as usual. We also keep the job type of each slot
from the first channel tile of the slot's latest job (taken or skipped, ``job_first`` set), and an end-of-job item
counts as a precoding one when either says so. This is safe because a job of the other type starts only after
the previous job is done, so the type of a slot never changes while an earlier job of that slot is still in
smo_seq. The end-of-job item clears the kept type again, unless the first tile of the slot's next job has already
been seen (a skipped tile can come that early). The sequencer's unit testbench leaves ``precode`` clear on the
end-of-job items of jobs with PRBs, so there the kept type alone makes a precoding job's item, and sets it
for a job without a PRB. In the block the command always carries it.

``seq_jobq_array_busy`` counts ``TLOAD``, ``NORM``, ``TSCALE`` and the transposed applies like every other
multiplying operation. The channel copy uses no array cycle and is not counted.

Transform-precoded jobs
-----------------------

In a transform-precoded (TP) job with a TP UE every PRB command has ``phase2`` set, and the TP layer has ``tp``
set in its layer context. Phase 1 runs through smo_seq like any detection PRB. The TP layer's row of M already
carries the fixed phase-1 scale (smo_ldl and smo_ssor put it into the row and its exponent), so our arithmetic
does not change. The output stage copies the layer's ``tp`` bit into ``lane.tp`` of every item, and smo_demap
writes those values to the scratch area instead of demapping them.

End of phase 1
~~~~~~~~~~~~~~

Once the last IQ word of the PRB with ``job_last`` has been applied, we send a ``MARK`` through the array with a
tag kind of its own. It comes out behind the PRB's last sums and becomes a ``p1_end`` item for smo_demap, with
no valid lane, ``eoj`` clear, the slot and PRB set and status OK. In the cycle the marker leaves the array a go
item (``smo_tp_go_t``) is loaded for smo_idft and held until taken. Only one marker is in flight at a time, and
the next one also waits while a go item is still held.

A job that fails may never bring its last PRB, because smo_rd_dma throws away the slot's later PRB commands after
a read error, and smo_jobq sends no further PRB command after a read error of the group table. For such a job the
marker starts at the first sign of the failure that we see: a channel tile with ``err``, an IQ word with ``err``
or one dropped after it, or the job's end-of-job item when no such sign came before it. The go item then has ``cancel`` set. The marker still waits for a PRB of its slot in the apply to close, so
the ``p1_end`` item follows the closing item. For example, when an IQ tile of PRB 3 of a five-PRB job has a bad
beat, smo_demap gets PRBs 0 to 2, the closing item of PRB 3 and then ``p1_end``, and smo_idft gets a go item
with ``cancel`` set. Each job sends one marker. Its flags are cleared when the job's end-of-job item is taken.

Array grant
~~~~~~~~~~~

While ``idft_seq_busy`` is high the engine sees both channel buffers as empty, so it takes no tile. The array
is granted (``seq_idft_op_ready``, from a register) once our own work has drained:

* the engine holds no PRB and no apply is active;
* the select stage and the issue pipeline are empty;
* smo_ssor neither holds the accumulators nor offers an operation;
* no ``p1_end`` marker is waiting or in flight;
* none of our operations has been on the array for the last 8 cycles, the sum latency and the longest.

From then on ``idft_seq_op`` goes onto ``seq_cmac_op`` unchanged in every cycle, and ``seq_ssor_op_ready``
stays low. Ready falls in the cycle busy falls, and our own operations stay blocked for one cycle more. The
results of phase 2's operations belong to smo_idft, which takes them from the array's result port. We shift a
bit for every phase-2 operation through an 8-cycle delay line and mask each valid of ``cmac_seq_res`` at its own
latency (sums 8, whitening 5, sizing 7, Gram readout 5) before the engine, the output stage and the precoding
path see it. With the engine idle the sizing and Gram masks change nothing, but they keep a phase-2 result out
of the engine whatever its state. ``seq_jobq_array_busy`` counts phase 2's operations like our own.

Samples and the end of the job
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A phase-2 sample goes to ``seq_demap`` unchanged when the output stage is empty (no held result, nothing in its
pipeline or FIFO and no space reserved). Once offered it stays there until smo_demap takes it, and our own items
wait behind it. In phase 2 the output stage is empty anyway, so the merge costs no cycle.

The end-of-job item of a job with ``phase2`` is taken from the IQ stream only after smo_idft's done item for
its slot, so it reaches smo_demap after the last sample. A done item is taken at once unless its slot holds
one already. Jobs of type 0 and 1 never set ``phase2``, and without ``idft_seq_busy`` every new condition is
constant, so they run exactly as before. ``top_smoke``, ``top_random_small_a`` and ``top_full_slot_one_ue``
print the same cycle counts as on the commit before the change.

Rules for the neighbours
~~~~~~~~~~~~~~~~~~~~~~~~

* smo_idft raises ``idft_seq_busy`` before its first scratch read and keeps it high until its last operation
  is on the array. Because smo_rd_dma issues no read of a later job before phase 2's last scratch read, the
  engine and the apply hold nothing when busy rises, and the checker asserts this (``a_busy_rise_idle``). A
  later job's PRB in the apply at that point would wait for IQ words behind the held end-of-job item, and the
  grant would never come.
* smo_jobq sets ``phase2`` on the end-of-job command as well as on the PRB commands.
* A job whose PRB stream stops short without a bad data beat (a read error of its group table in the second
  pass) shows smo_seq some or none of its PRBs, never the one with ``job_last``, and then its end-of-job item
  with FETCH_ERROR. smo_rd_dma must pass that item on without waiting for a scratch read, because smo_seq
  starts the marker, and with it the cancelled go item, only when the item arrives. smo_rd_dma takes
  smo_idft's closing request of such a job after the item (:doc:`rd_dma`). A read error of the noise table
  ends the job in validation, so nothing of it reaches smo_seq.

============================  =====  ================  ==================================================
Port                          Dir    Type              Use
============================  =====  ================  ==================================================
``seq_idft_go_valid``         out    logic             go item of a job with ``phase2``
``idft_seq_go_ready``         in     logic
``seq_idft_go``               out    smo_tp_go_t       slot and ``cancel``
``idft_seq_busy``             in     logic             smo_idft asks for the array and keeps it
``seq_idft_op_ready``         out    logic             the array is granted; no handshake per operation
``idft_seq_op``               in     smo_cmac_op_t     passed to ``seq_cmac_op`` while granted
``idft_seq_sample_valid``     in     logic             time samples for smo_demap
``seq_idft_sample_ready``     out    logic
``idft_seq_sample``           in     smo_dm_in_t       passed to ``seq_demap`` unchanged
``idft_seq_done_valid``       in     logic             phase 2 of the slot's job is done
``seq_idft_done_ready``       out    logic
``idft_seq_done``             in     smo_slot_t
============================  =====  ================  ==================================================

The inputs default to an idle smo_idft, so a top level that leaves them unconnected behaves as before.

Array arbitration
-----------------

Three parties issue array operations: the engine, smo_ssor and the apply (IQ words and markers). The CMAC
accumulators and the Gram shift chain are one resource, and two kinds of pass use it:

* the engine's Gram pass, from its first ``GRAM`` operation to its eighth readout shift, and each sizing and
  load pass, from its first to its last operation;
* an SSOR product pass, from the grant of its first operation to the grant of its shift with ``free`` set.

A Gram pass whose PRB drops before its readout has no readout shifts. The front abandons the PRB at its
readout state (see "Errors"), so that Gram pass ends with its last ``GRAM`` operation, and smo_ssor may open a
pass once the front has left that state. Nothing reads those Gram sums, and the first product of the next pass
restarts every accumulator.

smo_ssor offers one operation at a time on ``ssor_seq_op``, and a granted operation goes onto ``seq_cmac_op``
in the cycle of its grant. The operations of the engine and the apply are chosen at the select stage and reach the
array two cycles later, with a tile operand filled in on the way. An SSOR product (``accumulate`` set) therefore
needs an array slot that the select stage left empty two cycles before. We call that a reservation. A readout
shift of smo_ssor needs no slot of its own, because ``gram_shift`` is independent of ``valid`` and may ride on
any operation that does not accumulate in the CMACs. The engine's own readout shifts ride in the same way.

The select stage picks, in this order:

1. an engine operation;
2. a reservation for smo_ssor;
3. an IQ word, a closing marker or an end-of-job marker.

A reservation is made for an offered product only when there are more products known to come than reservations
already in the pipeline. An offered product that is not granted is still offered two cycles later, and one
without ``last`` is followed by at least one more, so at most two are known. We never reserve a slot that
smo_ssor cannot fill unless it leaves gaps inside a pass. Beside a full-rate apply this gives smo_ssor two array
cycles in three during a pass. A product may also take a slot that is empty anyway (no apply word was ready),
so beside an idle apply a pass runs at one product a cycle. An empty slot may even open a pass, as long as the
engine does not claim the accumulators and has no accumulating operation or shift one cycle from the array.
That saves the two cycles of the reservation at each pass start while the array is otherwise idle.

``seq_ssor_op_ready`` is set in a reserved slot, in an empty slot while smo_ssor holds the accumulators or may
open a pass, and for
an operation without ``accumulate`` whenever smo_ssor holds the accumulators and the slot's operation does not
accumulate. Note that it depends on ``ssor_seq_op.accumulate`` in the same cycle. smo_ssor must not make its
valid or its operation depend on ``seq_ssor_op_ready`` combinationally.

A pass may start only when the other owner leaves the accumulators alone:

* smo_ssor may open a pass only while the engine is outside its Gram phase (first whitening to the eighth
  readout shift, or to the drop of a Gram pass that is not read out) and outside its sizing and load passes. Once open, the rest of its pass is never held back by
  this rule.
* The engine's first Gram, sizing or load operation waits while smo_ssor holds the accumulators or has a
  reservation in flight. Apply words may use the cycles of that wait.

The spacing follows from the array. An accumulating operation adds into the accumulator at stage 4 and a shift
moves it at stage 4 too, with the shift winning when both are set, so a shift must never ride on an accumulating
operation. Sizing and load read the accumulators at stage 5 of their last operation, which is before the next
operation's stage-4 write. A new pass may therefore start in the cycle after the last shift or the last sizing or
load operation of the previous one, and both owners are held to that. The engine keeps two cycles more than
needed, because it sees the end of an SSOR pass only through a register.

With run-ahead the front's Gram pass and the back's sizing and load passes also share the accumulators. The
back has the engine's select slot first. A weight pass waits while a Gram pass is open (first ``GRAM``
operation to the eighth readout shift), and a Gram pass opens only while the back is outside its sizing and
load states. Whitening and column scaling do not accumulate, but they wait while smo_ssor holds the accumulators
or has a reservation in flight, so that they never delay a product of an open pass.

A product inside an SSOR pass then waits at most two cycles for its grant, and a readout shift is granted in the
cycle it is offered. The first product of a pass can wait longer, for the engine's Gram pass of the next PRB or a
weight pass of the previous one (at most 74 cycles in ``make test T='seq_ssor_run_ahead_*'``). A pass that
smo_ssor opens while the back waits in the free state (for the apply of the previous PRB to end) delays the
load of the next weights by the rest of that pass.

``seq_jobq_array_busy`` (the ``PERF_ARRAY`` count) is set in every cycle whose array operation multiplies, SSOR
products included.

Schedule invariant
------------------

No IQ word enters the array before the weights of its PRB are complete. The apply path takes an IQ word only
while the apply context holds the word's slot and PRB and at least the ``WSCALE`` write latency has passed
since the last column scaling. The checker keeps its own scoreboard from the operations on ``seq_cmac_op``
(cleared by any ``WLOAD``, set four cycles after the last ``WSCALE``) and asserts it on every ``APPLY``
operation (``a_weights_before_apply``). After a ``TLOAD`` it asserts instead that all four registers were
scaled by ``TSCALE`` since and that the register the ``APPLY`` reads was scaled at least the ``TSCALE`` write
latency before. SSOR products never write a weight register, so they leave the
scoreboard alone, and the rule holds for SSOR PRBs because their weights are loaded by the same engine steps.

Output
------

Each RE becomes four ``seq_demap`` items of two lanes (lanes 2q and 2q+1), items of a PRB in data-symbol then RE
order. The tags are set as follows.

===============  ===================================================================================
Flag             Set on
===============  ===================================================================================
``last_re``      the fourth item of an RE
``last_symbol``  the last item of a (PRB, data symbol), RE 11
``last_prb``     the last item of the PRB, or the empty item that closes a PRB cut by an error
===============  ===================================================================================

Lanes at or above L are invalid. An erased layer has beta 0 and x 0. The closing item has no valid lane, lane 0
layer 0, and all three flags set. The write command of a PRB is sent on ``seq_wr_cmd`` no later than its first
item, and an item that opens a PRB waits for it.

The array has no handshake, so the issuing side reserves room in the 20-item output FIFO (four items an RE,
one a marker) before an operation enters the array. End-of-job and closing items travel through the array as
``MARK`` operations and so stay in order with the apply results.

Errors
------

A job slot starts dropping when seq sees a channel tile with ``err``, an IQ word with ``err``, or the job's
end-of-job item. From then on its channel tiles are released unused, and a PRB being prepared is abandoned
at its next step (its M rows are still taken if its Gram was sent). If the apply of a PRB had started, an
empty closing item ends it. The end-of-job item is forwarded after that. The drop of channel tiles ends at
the next channel tile of that slot with ``job_first`` set.

The end-of-job item of a slot also waits until the slot holds its job's whitening factors (see above).
It waits while the engine holds a Gram of that slot in smo_ldl or smo_ssor, which is
from the readout that starts the Gram send until seq takes the PRB's M row with ``last`` set, dropping or not.
The reason is the statistics. Both units form weights for every Gram they receive and send that PRB's per-layer
statistics to smo_sinr, and they make the last M row valid only after smo_sinr has taken all of them. Without the wait, a
job cut by a read error could pass its end-of-job item to smo_sinr (through smo_demap) ahead of the
statistics of a PRB that was already in smo_ldl, so the report would miss them or the next job of the slot
would pick them up. The wait cannot deadlock, because the rows depend only on the Gram already sent, on smo_sinr
taking statistics and, for smo_ssor, on array cycles, and none of these waits for the end-of-job item. In normal operation the wait
never happens, because the end-of-job item follows the job's last IQ tile, which needs the weights of the
last PRB.

IQ words are dropped by a flag of their own, which only the two errors set and which the end-of-job item
(or a ``job_first`` channel tile) clears. The next job of a slot can send its first IQ words before its
first channel tile is taken, for example while its whitening factors are still on their way, and those
words must wait for their weights rather than be dropped as the old job's data.

Storage
-------

All state is in flops: whitening factors for two slots (1 Kibit), transposer (two banks, 4 Kibit), M (2 Kibit),
Gram buffer (36 entries, 2.9 Kibit), the PRB context of each channel buffer with its eight 4-bit column shifts
(2 x 189 bits), the sign changes of the Gram pass (8 x 15 bits), the shift beside the operation register
(4 bits, 8 in the precoder build) and the output FIFO (20 items, 3.3 Kibit, through ``smo_fifo``). The precoder
build adds the norms and the readout row before the add (2 x 8 x 37 bits), ``q`` and ``t`` (8 x 20 bits), the
registered ``seq_prec_out`` item (662 bits), the credit count, the job type of each slot, one more bit a FIFO
entry and the pulse count of the end-of-job hold. Transform precoding adds two 8-bit delay lines for the result masks, four
flags per slot (marker pending, marker sent, cancel, done), the go item and a few single flags, about 30 flops.

Checks
------

``rtl/smo_seq_chk.sv`` asserts the handshakes of ``seq_ldl_gram``, ``seq_demap``, ``seq_wr_cmd`` and the IQ
input, the weights scoreboard above, that an applied IQ word matches the apply context, the four-cycle spacing of
sum results that the output stage needs, that output space is never overbooked, that end-of-job items carry
no lane, and that an end-of-job item is never taken while a Gram of its slot is open (``a_eoj_after_last_row``).
Whitening items and end-of-job items of a slot alternate, an item first: an end-of-job item is taken only
while its slot holds factors taken since the slot's previous end-of-job item (``a_whiten_before_eoj``), a
second item for a slot is never taken before that (``a_whiten_once``), and a Gram goes out only for a slot
that holds such factors (``a_gram_with_factors``).
The checker counts the open Grams of each slot from the transfers alone: the first entry of a Gram taken by
smo_ldl or smo_ssor adds one and the M row with ``last`` taken by seq removes one, and taking the end-of-job item
in the cycle that brings the count to zero is allowed.

For SSOR mode and the arbitration the checker also asserts, again from the ports alone:

========================================  ==========================================================
Assertion                                 Rule
========================================  ==========================================================
``a_ssor_gram_stable``                    handshake of ``seq_ssor_gram``
``a_modes_apart``                         no Gram goes to one weight unit while the other holds a PRB
``a_ldl_one_prb``                         no Gram goes to smo_ldl while it holds a PRB
``a_ssor_room``                           smo_ssor never holds more than ``SSOR_PRBS`` PRBs
``a_engine_passes_apart``                 the engine's Gram pass and its sizing or load passes never
                                          overlap (a Gram pass that waits for its readout is left to
                                          ``a_gram_readout_intact``)
``a_minv_from_owner``                     M rows are never taken from both units at once
``a_ssor_op_stable``                      smo_ssor keeps an offered operation until its grant
``a_ssor_op_on_array``                    a granted product is the ``GRAM`` operation on ``seq_cmac_op``
                                          in its grant cycle, with its flags and operands
``a_ssor_shift_on_array``                 a granted shift sets ``gram_shift`` in its grant cycle
``a_shift_alone``                         no shift rides on an accumulating operation
``a_engine_outside_ssor_pass``            no engine accumulation or shift while smo_ssor holds the
                                          accumulators, nor in the cycle of an SSOR grant
``a_ssor_outside_engine_pass``            no SSOR product or shift during an engine sizing or load pass,
                                          or during a Gram pass from its first operation to its last
                                          and from its first readout shift to its eighth
``a_gram_readout_intact``                 a Gram pass that is read out saw no other use of the
                                          accumulators between its last operation and its first
                                          readout shift
``a_ssor_shift_in_pass``                  an SSOR shift belongs to an open SSOR pass
``a_array_busy``                          ``seq_jobq_array_busy`` is set exactly in the cycles that
                                          multiply
``a_gram_shift_rule``                     the column shifts of a Gram's first entry are the rule's
                                          values for the row operands of the engine's last Gram
                                          pass on the array, and 0 at or above L
``a_gram_shift_steady``                   all entries of a Gram carry the same column shifts
========================================  ==========================================================

The checker works out the rule for ``a_gram_shift_rule`` in its own way, by comparing each bit of a part
with its sign bit, and takes the operands from ``seq_cmac_op`` rather than from the issue stage.

The checker sees no drop, so it cannot tell at the time whether a Gram pass that has issued its last operation
will be read out. It splits the pass in three. From the first to the last ``GRAM`` operation and from the first
engine readout shift to the eighth, any SSOR product or shift and any weight operation fail at once. In the
wait between the two, such a use is only noted, and ``a_gram_readout_intact`` fails it at the first engine
readout shift that follows. A pass that is dropped is never read out, so its note is cleared by the next
``GRAM`` operation. For example, in ``seq_release_wait_passes_lime`` smo_ssor's products of the PRB before come
right after the dropped Gram pass, and the next Gram pass starts with nothing to answer for. A use in that wait
that the readout does follow corrupts the Gram, so it is caught at that readout.

For precoding the checker asserts:

========================================  ==========================================================
Assertion                                 Rule
========================================  ==========================================================
``a_prec_modes``, ``a_prec_streams``      the uplink build issues no ``TLOAD``, ``NORM`` or ``TSCALE``
                                          and drives no precoding stream
``a_norm_framing``                        ``NORM`` reads registers 0 to 3 with ``first`` on 0 and
                                          ``last`` on 3
``a_tscale_framing``                      every ``TSCALE`` has ``first`` and ``last``
``a_norm_after_load``                     ``NORM`` and ``TSCALE`` read a register only after its
                                          ``TLOAD`` write latency
``a_credit_spend``                        no credit is spent when none is left
``a_credit_bound``                        the count never exceeds ``SMO_PREC_CREDITS``
``a_credit_items``                        the precoding ``APPLY`` and ``MARK`` operations on the array,
                                          less the credits given back, never exceed
                                          ``SMO_PREC_CREDITS``
``a_norm_stable``                         handshake of ``seq_prec_norm``
``a_norm_one_open``                       one norm item is open at a time
``a_scale_after_norm``                    a scale item is taken only while a norm item is open
``a_scale_order``                         the scale item names the slot and PRB of the open norm item
``a_eoj_hold``                            an end-of-job item of a job that sent a precoding end-of-job
                                          item reaches smo_demap only after a pulse counted for it
``a_eoj_prec_routed``                     an end-of-job item taken with ``precode`` set has sent its
                                          ``eoj`` item to smo_prec before it reaches smo_demap
``a_no_prec_write_cmd``                   no write command of a precoding PRB
========================================  ==========================================================

For transform precoding the checker asserts the rules below. Every rule above that looks at ``seq_cmac_op``
sees no operation in the cycles the array is granted to smo_idft, apart from ``a_array_busy``.

========================================  ==========================================================
Assertion                                 Rule
========================================  ==========================================================
``a_idft_op_passed``                      a granted cycle's ``seq_cmac_op`` is ``idft_seq_op``
``a_idft_grant_alone``                    while granted the issue pipeline is empty and smo_ssor gets
                                          no grant
``a_busy_rise_idle``                      busy rises only while the engine and the apply hold nothing
``a_busy_after_go``                       the array is granted only while a go item is out
``a_go_stable``                           handshake of ``seq_idft_go``
``a_p1_end_empty``                        a ``p1_end`` item has no valid lane and no ``eoj``
``a_done_after_go``                       a done item is taken only for a slot with a go item out
``a_sample_in_phase2``                    a sample is taken only while a go item is out
========================================  ==========================================================

The weights scoreboard of "Schedule invariant" treats ``TLOAD`` as ``WLOAD`` and ``TSCALE`` as ``WSCALE``
with its own write latency. The four-cycle spacing of sum results applies only to results that enter the
output stage, because precoding port sums may come every cycle.

``rtl/smo_stat_mux_chk.sv`` asserts that every statistic out is exactly one statistic in, unchanged, that the
output handshake holds, that a group of one source is never cut by the other, and that the two sources never
offer at once. ``seq_stat_mux_poplar`` (``dv/units/seq/tb_smo_stat_mux.sv``) sends 400 groups of one to
eight statistics from randomly chosen sources, one group at a time, with gaps and backpressure, the first from
smo_ldl. It checks that every statistic comes out unchanged and in order, and in the cycle it is offered when it
comes from the source of the last statistic out (smo_ldl after reset), or one cycle later from the other
source. Because the sources never overlap, the group lock itself is not exercised by it.

The testbench ``dv/units/seq/tb_smo_seq.sv`` runs smo_seq with the real smo_cmac and stubs of the tile,
smo_ldl, smo_ssor, smo_demap and smo_wr_dma. The ldl stub checks every Gram entry against the testbench's own model and
answers with random M matrices (erased rows included) after a random latency. Each row has an exponent of its
own, spread over -13 to 24 around the PRB's, on one row in eight any value of the 8-bit field, and 0 on a zero
row. The specification's range for a detection job is -13 to 39, and only the rows of any value reach its upper
part. The exponents are drawn from a random stream of their own, so the rest of the stimulus is as it was with
one exponent a PRB. The testbench counts the output shifts below 0, at or below -18 and above 40, and the random
tests fail unless each range occurs. It also fails the test when
an end-of-job item is taken while a Gram of the item's slot is being sent or still waits for its last M row,
and counts the cycles such an item waits (the figure is printed at the end). In ``seq_errors_slow_ldl_willow``
one end-of-job item waits 39 cycles under the simulator. With the wait taken out of the RTL in a scratch copy,
that test fails on the stub's check and on ``a_eoj_after_last_row``. Every demap item is compared
bit-exactly with the model's x, beta and tags for random channels and 1 to 8 layers. The tile stub fails the
test when seq releases a channel buffer that shows no tile, which is the rule ``a_release_valid_buffer`` of
smo_tile's checker. Without it a second release of one tile would free the next tile unnoticed whenever the stub
places that tile in the same cycle.

The channel columns differ widely in size. One column in eight is at full scale, and the others take in turn
a scale of 2^-1 to 2^-15, parts of -1, 0 and 1 only, all zeros, or tiny parts but for one port (port 0, port
31 or a random port), so that a column's shift can rest on the first or the last port that the Gram pass
reads. These sizes come from a stream of their own. The stub checks ``col_shift`` of every Gram entry
against the rule, worked out from the testbench's own whitened channel by trying each shift on each part,
and the expected ``Wm`` and ``W16`` use the columns shifted by those values, in detection and precoding PRBs
alike. The testbench counts the columns of each shift, and a random or run-ahead test fails unless every
shift from 0 to 15 occurs. In each random run the first PRB of the last job has every channel part at -32768
and every nonzero part of M at -32767, the worst case of the weight-pass accumulators, and its outputs are
checked like any other.

A monitor on ``seq_cmac_op`` checks the pass framing of ``doc/units/cmac.rst`` in every test: each Gram pass is 32
operations with ``first`` on the first and ``last`` on the 32nd, each sizing and load pass is L operations
(L of the PRB whose M came back last), each RE's apply is words 0 to 3 from registers 0 to 3, and every
whitening and scaling operation has both flags set. The array ignores ``last`` on Gram and whitening
operations, so a wrong flag there reaches no result and no other check sees it. With ``last`` cleared on
whitening operations, or set at the end of every word block of a Gram pass, in a scratch copy of the RTL,
all 62 top-level tests still pass.

With ``params=PRECODER=1`` and ``+prec_jobs=N`` (percent) the testbench also runs precoding jobs, and a stub of
smo_prec answers on the new ports. For a precoding PRB the ldl stub checks the Gram of the unwhitened channel,
and at the Gram the testbench works out ``W16``, ``sw_i`` and the norms from the channel and M by the steps of
``doc/precoder.rst``. The stub takes norm items with random backpressure, checks every norm, and answers
after 0 to 80 cycles with ``q`` and ``t`` that are either worked out from the norm with a double-precision
square root or random (``q`` from 0 to 32767, ``t`` from 0 to 31). It then forms ``Wn`` from the pair it sent.
Each ``seq_prec_out`` item is checked bit-exactly against ``sum over i < L of Wn[i][p] * S_i`` for its eight
ports, and its slot, PRB, OFDM symbol, subcarrier and word are checked too. The layer symbols of slots at or
above L are random, and so are the rows of M at or above L, so that a weight loaded into such a column shows.
The stub gives the credits back in order, 0 to 150 cycles after each item and 300 cycles more for 2% of the
items, and pulses ``prec_seq_eoj_done`` 1 to 300 cycles after each ``eoj`` item, in order. It fails the test
when the items exceed the credits given back plus 96, when an end-of-job item of a precoding job reaches
smo_demap before its pulse, and when a precoding PRB sends a demap item or a write command. The framing monitor
also checks ``TLOAD`` passes (L operations), ``NORM`` passes (registers 0 to 3) and that every transposed
apply word has both flags and reads register ``word``. A job of the other direction is started only after the
previous job's end-of-job item has reached smo_demap, as the job queue guarantees. A precoding run fails when
no PRB was precoded, when credits never ran out (except at full rate), or when no end-of-job item was held.

In a scratch copy of the RTL each of six planted faults in the column shifts failed the test run on it
(``seq_random_rowan``, and ``seq_prec_random_rowan`` for the transposed load):

======================================================  ==============================================
Planted fault                                           First failures
======================================================  ==============================================
each shift one too large                                the stub's shift check, ``a_gram_shift_rule``
sizing and load columns not shifted                     demap items
shifts at or above L not cleared                        the stub's shift check, ``a_gram_shift_rule``
``TLOAD`` rows not shifted                              norm items, port sums
shifts changing between the entries of a Gram           ``a_gram_shift_steady``, the stub's shift check
shifts taken one cycle before the last operand is in    the stub's shift check, ``a_gram_shift_rule``
======================================================  ==============================================

The last fault passed both tests until the testbench drew columns that rest on one port.

In a scratch copy of the RTL each of nine planted faults in the precoding logic failed the precoding tests
that were run on it:

======================================================  ==============================================
Planted fault                                           First failures
======================================================  ==============================================
credits ignored                                         ``a_credit_spend``, ``a_credit_bound``, the
                                                        stub's item count
end-of-job item not held                                the stub's hold check, ``a_eoj_hold``
``TSCALE`` shift 0 instead of ``t_c``                   port sums
norms from the imaginary parts                          norm items
``NORM`` without the wait for the ``TLOAD`` write       ``a_norm_after_load`` and the array's checker
closing marker of a precoding PRB sent to smo_demap     demap item of a precoding PRB, ``a_space``
``TLOAD`` columns at or above L not zeroed              port sums
job type taken from the end-of-job command only         end-of-job item before its precoding item
apply one cycle early after the last ``TSCALE``         ``a_weights_before_apply`` and the array's
                                                        checker
======================================================  ==============================================

The smo_ssor stand-in (``dv/units/seq/tb_seq_ssor.sv``) takes the Gram like the ldl stub and runs a burst of
two to five product passes for each SSOR PRB before that PRB's M rows may go out. It holds up to two PRBs, and
the testbench fails when a third Gram arrives, when an exact Gram arrives while it holds one, or when an SSOR
Gram arrives while smo_ldl holds one. The M rows of a PRB do not wait for the bursts of later PRBs, so they can
come back while the front forms the next Gram. Each pass has 1 to 12 products of
random operands, with random gaps inside the pass and between passes, and then its eight readout shifts. The
stand-in works out ``C = X Y`` itself, with ``X(i, k)`` the conjugate of row operand i of product k and
``Y(k, c)`` column operand c, and checks every readout row that the real smo_cmac returns, five cycles after its
shift. It records how long each product and each shift waited for its grant. With ``+ssor_free`` it also opens
single passes at random times, outside any PRB, so that they meet the engine's own passes. After a reset in
mid-traffic it offers a product while reset is still applied, so that the offer is there in the first cycle
after reset, and the testbench checks that it was. The framing monitor leaves SSOR products out, because their
pass length is smo_ssor's.

The tests with SSOR jobs fail when a product of a PRB's burst other than a pass's first waits more than two
cycles (``+ssor_wait_max``), the first product of such a pass more than 200 cycles (``+ssor_first_wait_max``),
a product of a pass outside a PRB more than 200 cycles (``+ssor_free_wait_max``), or a shift any cycle at all.
In a scratch copy of the RTL, each of three planted faults fails ``seq_ssor_free_passes_oak``: the engine
ignoring smo_ssor's hold on the accumulators (``a_engine_outside_ssor_pass``, ``a_ssor_outside_engine_pass``
and wrong products in the stand-in), smo_ssor opening a pass during an engine pass (the same checks), and an
end-of-job item taken in a reserved slot (the framing monitor, then the watchdog). Two more planted faults
let smo_ssor open a pass in the front's readout state, while the Gram waits for the sender, and during the
eight readout shifts. Each failed all eleven ``seq_ssor_*`` and ``seq_release_wait_*`` tests, on
``a_engine_outside_ssor_pass``, ``a_gram_readout_intact`` and ``a_ssor_outside_engine_pass``, wrong Grams in the
ldl stub and wrong products in the stand-in. The testbench also
runs under Verilator with ``--binary --timing --assert``. ``seq_verilator`` (``dv/units/seq/run_verilator.sh``)
builds it for both builds and runs every ``tb_smo_seq`` test of ``tests.list`` with its seed and plusargs, the
``seq_prec_*`` tests on the precoder build. A test marked known-fail runs into a log of its own, and the script
prints whether it still fails. The model is compiled without C++ optimization, because its largest
file kept the compiler busy for more than 45 minutes on the shared machine at the default level.

With ``+tp_jobs=N`` (percent) a job is a TP job: ``phase2`` is set on its commands and its end-of-job item,
and one random layer of each PRB is the TP layer. These choices and all of the stand-in's draws come from a random
stream of their own, so the other tests' stimulus is unchanged. The demap stub checks ``lane.tp`` with every
other field of each item, and it fails the test on a PRB item after its job's ``p1_end`` item, on a ``p1_end``
item before every item of a good job has arrived, and on an end-of-job item of a TP job that comes before
smo_idft's done item or before all its samples. A stand-in for smo_idft takes the go item with random
backpressure and checks ``cancel`` against the job's error. For a good job it waits 0 to 20 cycles, raises busy
and lets the stream bring the next job's tiles from then on, as smo_rd_dma would. It then issues 10 to 60 random
``APPLY``, ``WHITEN``, ``WSIZE`` and ``MARK`` operations while granted (random operands and tags, none that
writes a weight register, so the array's own checker stays quiet) and sends 4 to 30 random samples with
random gaps. It checks that every granted cycle puts its operation on the array, that seq reads no channel word
meanwhile, and that no phase-2 whitening result reaches the tile. A phase-2 result that reached our own paths
would show as a demap item of no PRB or a tile write. Samples are compared with what the stand-in sent, in
order. A cancelled job gets its done item after 0 to 30 cycles without busy.

In a scratch copy of the RTL, planted faults in the transform-precoding logic gave these results:

=======================================================  ==============================================
Planted fault                                            Result
=======================================================  ==============================================
whitening results of phase 2 not masked                  ``seq_tp_random_heath`` fails (tile writes)
sum results of phase 2 not masked                        ``seq_tp_random_heath`` fails (demap items of no
                                                         PRB, then the watchdog)
end-of-job item not held for done                        ``seq_tp_random_heath`` fails
``lane.tp`` never set                                    ``seq_tp_random_heath`` fails (items)
channel tiles not hidden from the engine while busy      ``seq_tp_random_heath`` ends at the watchdog
``cancel`` never set                                     ``seq_tp_errors_gorse`` fails (go item)
sizing results of phase 2 not masked                     passes, because the engine is idle while granted
grant without the engine and apply terms                 passes ``seq_tp_random_heath`` and
                                                         ``seq_tp_ssor_mixed_broom``, because the stand-in
                                                         raises busy only with an idle engine
=======================================================  ==============================================

================================  =======================================================================
Test                              What it checks
================================  =======================================================================
``seq_full_rate_alder``           12 PRBs of 8 layers and 12 data symbols at full rate, ldl latency 300
                                  to 400; measures cycles per PRB and array occupancy
``seq_random_rowan``              random jobs and layer counts, backpressure on demap and write commands,
                                  IQ valid gaps, ldl latency 10 to 500, then a reset in mid-traffic and a
                                  new run
``seq_random_hazel``              as ``seq_random_rowan`` on another seed
``seq_errors_aspen``              an IQ tile error and a channel tile error in two of five jobs, closing
                                  items, end-of-job forwarding and status, other jobs complete and exact
``seq_errors_slow_ldl_willow``    as ``seq_errors_aspen`` with an ldl latency of 300 to 900 cycles, so
                                  that an end-of-job item arrives while a Gram of its slot waits for M
``seq_ssor_full_rate_birch``      as ``seq_full_rate_alder`` for one SSOR job, 18 passes of eight
                                  products a PRB offered without gaps; the cycles per PRB must not exceed
                                  576 + 132 + the products a PRB + 8, so a shift may cost no cycle
``seq_ssor_mixed_elm``            as ``seq_random_rowan`` with half the jobs in SSOR mode, so both slots
                                  hold jobs of both modes and the mode changes often; an SSOR product
                                  offered in the first cycle after the reset
``seq_ssor_mixed_maple``          as ``seq_ssor_mixed_elm`` on another seed
``seq_ssor_only_cedar``           as ``seq_ssor_mixed_elm`` with every job in SSOR mode
``seq_ssor_free_passes_oak``      as ``seq_ssor_mixed_elm`` with passes outside any PRB, which meet the
                                  engine's Gram, sizing and load passes
``seq_ssor_errors_pine``          as ``seq_errors_aspen`` with both jobs that are cut by an error in SSOR
                                  mode
``seq_ssor_errors_slow_larch``    as ``seq_errors_slow_ldl_willow`` with every job in SSOR mode
``seq_ssor_run_ahead_spruce``     SSOR jobs with smo_ssor latency 10 to 120, so that it holds two PRBs
                                  (the test fails otherwise); a one-PRB job between two jobs of one slot;
                                  an IQ tile error and a channel tile error in SSOR jobs, each followed by
                                  an exact job; a reset while smo_ssor holds two PRBs, then an SSOR and an
                                  exact job
``seq_ssor_run_ahead_fir``        as ``seq_ssor_run_ahead_spruce`` on another seed
``seq_release_wait_yew``          two SSOR jobs, each with an error on the first IQ word of a target PRB,
                                  sent just after the front has taken the next PRB ahead. The target's
                                  M rows wait until the front has dropped that PRB, so the back abandons
                                  the buffer the front waits on while the other buffer is empty. The
                                  target is the first PRB of one job and the second of the other,
                                  smo_ssor has finished its passes of the target by then, and the test
                                  fails unless both cases occur
``seq_release_wait_passes_lime``  as ``seq_release_wait_yew`` with smo_ssor's passes of the target still
                                  running when the front drops the next PRB, so that they are granted
                                  right after the dropped Gram pass
``seq_prec_full_rate_linden``     precoder build, 16 precoding PRBs of 8 layers and 14 symbols at full
                                  rate, smo_prec answering in 20 to 40 cycles and giving credits back in
                                  4 to 30; fails above 240,000 / 273 cycles per PRB
``seq_prec_random_rowan``         precoder build, as ``seq_random_rowan`` with every job a precoding job
``seq_prec_mixed_hazel``          precoder build, half the jobs precoding, so the direction changes often
``seq_prec_mixed_ssor_ash``       precoder build, precoding, SSOR and exact jobs mixed
``seq_prec_errors_aspen``         precoder build, as ``seq_errors_aspen`` with every job a precoding job;
                                  fails when no precoding PRB is closed
``seq_prec_errors_mixed_willow``  precoder build, as ``seq_errors_slow_ldl_willow`` with the two jobs cut
                                  by an error precoding jobs
``seq_prec_uplink_alder``         precoder build, ``seq_full_rate_alder`` unchanged
``seq_tp_random_heath``           as ``seq_random_rowan`` with 60% of the jobs TP jobs; fails unless some
                                  TP lane, phase-2 operation and phase-2 whitening result was seen
``seq_tp_errors_gorse``           as ``seq_errors_aspen`` with every job a TP job, so the two jobs cut by
                                  an error get cancelled go items; fails unless both a cancel and a
                                  granted phase 2 occur
``seq_tp_ssor_mixed_broom``       random jobs, half TP and half SSOR
``seq_tp_prec_mixed_furze``       precoder build, TP, precoding and exact jobs mixed
``seq_early_end_holly``           four jobs without a PRB, each sending only its end-of-job item, with
                                  the whitening item 30 to 300 cycles after that item reached the port,
                                  each followed on its slot by a job with PRBs. A job waits for the
                                  end-of-job item of the slot's previous job, as in the block. Two jobs
                                  with PRBs hold their end-of-job item off the port for 600 to 900
                                  cycles, so that it passes while the other slot's next job has its
                                  first PRB at the apply. Fails unless all four end-of-job items were
                                  there before their whitening items, and unless both held items passed
                                  beside the other slot's apply
``seq_ssor_early_end_juniper``    as ``seq_early_end_holly`` with every job in SSOR mode
``seq_prec_early_end_elder``      precoder build, as ``seq_early_end_holly`` with precoding jobs, so
                                  that an empty precoding job is followed by a detection job on its
                                  slot and an empty detection job by a precoding job
================================  =======================================================================

With the end-of-job item's wait for the factors taken out of the RTL, the three ``*early_end*`` tests fail
on ``a_whiten_before_eoj`` and on wrong Gram entries (and Gram exponents) of the first PRB of the slot's
next job in the ldl stub. With the end-of-job item held back also while the other slot's PRB is applied
(mutant m89), they hang on the watchdog, because that PRB's IQ words queue behind the item.

In a scratch copy of the RTL, planted faults in the run-ahead were caught as follows. Run-ahead for every mode
fails ``seq_ssor_run_ahead_spruce`` and ``seq_random_rowan`` (a Gram sent while smo_ldl holds a PRB). Taking
the first tile of a job early fails both run-ahead tests (wrong Gram, from the previous job's whitening
factors). Letting a weight pass run during an open Gram pass fails ``seq_ssor_run_ahead_fir`` (framing
monitor). A back that does not step past a buffer the front abandoned hangs ``seq_ssor_run_ahead_spruce`` and
``seq_ssor_errors_pine`` (watchdog). Dropping the wait for a release in flight before the front looks at a
buffer passes every other seq test, because it matters only when the back abandons the buffer that the front
waits on while the other buffer is empty. The front then sees the stale tile of that buffer for one cycle.
``seq_release_wait_yew`` drives this case and fails. At its first target the front takes the stale first tile
of the job again, and the weight-unit stub reports a wrong Gram at cycle 819 (the stale tile names PRB number 1
of its slot, which the stub takes for PRB 8, the first PRB of the slot's next job). The cycle watchdog then
ends the run. With the first target left out, the front skips the stale tile inside the job and releases its
buffer a second time. The tile stub's release check reports this at cycle 2,325, and without that check the
run ends at the watchdog. Dropping the wait for the front's own deferred release (``release_wait_q``) too
fails at the first target in the same way. The mutant table takes hand-written rows only for faults that a
named checker assertion must catch (:doc:`../mutants`), and the testbench's own checks catch these, so they are
recorded here and not in the table.

A drawn mutant of smo_seq that no test can catch is proved equivalent with eqy by
``python3 dv/mutants/prove_survivor.py ID --control m54`` (see :doc:`../formal`), with smo_seq_eng and
smo_seq_out read as black boxes. Mutant m20 runs the loop that forms ``shift_base`` one entry past the last
layer. That write lands on an entry that does not exist, and its read of ``em_q[8]`` is out of range as well.
m51 widens a part-select in ``sign_changes`` by a bit that the return type drops, and m53 runs the loop of
``shift_word`` one sample past the word. All three are proved equivalent in both builds, and m54 (the default row
shift of an issued operation set to ones) is refuted each time.

Measured
--------

``make test T=seq_full_rate_alder`` reports 711 cycles per 8-layer PRB with 12 data symbols in steady state
and the array busy 93% of the run. The target is about 650 cycles, so this is a miss of about 9%.

For whole jobs, ``make test T='top_ssor_speed_*'`` prints the cycles from doorbell to interrupt of one
273-PRB, 8-layer, 256-QAM job in exact mode and then in SSOR mode with two sweeps (``.ci/run`` on dbcb94c, whose
RTL differs from this tree's in smo_idft alone).

==================  ============  ============
data symbols        exact         SSOR
==================  ============  ============
2                   173,899       393,561
4                   174,016       384,179
==================  ============  ============

Most of the SSOR time is smo_ssor's own (:doc:`ssor`).

``make test T=seq_ssor_full_rate_birch`` reports 850 cycles per SSOR PRB of the same shape, with 144 products
and 144 readout shifts a PRB and the array busy 96% of the run. That is the 711 of exact mode plus one cycle
for each product, less five cycles that whitening ahead saves. The shifts cost nothing, and every product waited at most two cycles for its grant. The 144
products stand in for smo_ssor, whose real count per PRB is its own.

The apply alone takes 576 cycles (four words for each of 144 REs), and it uses all 64 CMACs every cycle at
full rate, so every engine operation costs one cycle of the PRB, whether it runs beside an apply or between
two. The engine needs 132 of them with 8 layers: whitening 32, Gram 32, sizing 32, load 32 and column
scaling 4. That puts the floor of this schedule at 708 cycles. Running the sizing of p+1 during the apply of
p, which the engine already does, gains nothing here, because the apply leaves no array cycle free while
IQ words arrive at full rate. Reaching about 650 needs fewer engine cycles, for example whitening more than
one tile word a cycle (the tile buffer reads one word a cycle, and only the eight diagonal CMACs work) or a
single weight pass (which needs the full-precision ``Wm`` of all four words kept in every CMAC, about 18
Kibit of flops). Neither has been built.

``make test T=seq_prec_full_rate_linden`` reports 831 cycles per precoding PRB of 8 layers and 14 symbols in
steady state, with 95 cycles on average (103 at most) between the applies of two PRBs, the array busy 88% of
the run and no credit stall. The stub answers a norm item in 20 to 40 cycles there. The per-PRB figure is 672
apply cycles, 64 for Gram and sizing beside the apply, and the 95 between the applies.
``make test T=top_precoder_full_slot`` reports 231,390 cycles from doorbell to interrupt for the full-slot job
(one group of 8 layers over 273 PRBs and 14 symbols) against the specification's 240,000, with the array busy
91.6% of the time (dbcb94c).

``make synth UNIT=smo_seq`` gives 9,272 um2 and ``make synth UNIT=smo_seq BUILD=precoder`` 10,296 um2 (on
648893b, the first step of its ``make pnr``). Neither build has a multiplier, and both hold five
fakeregfile_32x46 (0.898 KiB). Both layouts meet 480 MHz, with +44.7 ps (uplink, bbc96a8) and +7.8 ps (precoder
build, 8212ed9) of setup at WC (:doc:`../signoff`, "Sign-off of release 1.1"). The uplink core is sized for the
unit's 12,189 pins rather than its cells. In the precoder build the array's readout row passes a register before
the norm add of smo_seq_prec, so the add does not begin at the input port.

Known limits
------------

* Under ideal clocks in the synthesis of the whole uplink top, the worst path runs from smo_seq's output stage
  into its output FIFO (-444 ps, ``make synth`` on 084e9f2). The unit's own layout meets.
* The column shifter adds logic between the operation register and ``seq_cmac_op``. Its path has not been
  timed through smo_top into the array's operand registers.

* The unit tests answer the norms with ``q`` and ``t`` from a double-precision rule or at random, not from
  smo_ldl's ``RSQRT``, so the exact ``q`` and ``t`` of the specification are checked only at the top level.
* The norm item of a precoding PRB goes out only after all eight readout rows are added, 16 cycles after the
  last ``NORM``, and the apply waits for smo_prec's answer. These cycles sit between two applies.

* 711 cycles per PRB against a target of about 650 (see above).
* A PRB whose Gram was sent before its job started dropping still reaches smo_ldl, which then reports its
  statistics for a job that ends with READ_ERROR. They reach smo_sinr before the job's end-of-job item.
* The checker's scoreboard has not been shown to fail on a planted fault.
* Beside a full-rate apply an SSOR pass gets two array cycles in three, because a reservation is made two
  cycles ahead and only for products already known to come.
* A reservation that smo_ssor does not use (it left a gap inside its pass) is an array cycle lost to the apply.
* ``tile_seq_iq_ready`` depends on ``ssor_seq_op_valid`` and the ``accumulate``, ``first`` and ``last`` bits
  of ``ssor_seq_op`` in the same cycle, through the reservation. In the same way ``seq_cmac_op``, and with it the
  enable of the array's operand registers, depends on smo_ssor's offer through the grant. Timing of these paths
  has not been looked at on its own.
* The SSOR stand-in runs its passes before M is sent. A unit that opens passes while the engine waits to load
  the next weights would delay that load, which ``seq_ssor_free_passes_oak`` exercises but does not measure.
* The SSOR job of ``top_ssor_speed_2sym`` takes 393,561 cycles against 173,899 in exact mode, most of it in
  smo_ssor (see "Measured").
* Whitening and column scaling wait while smo_ssor holds the accumulators, so a column scaling can wait up to
  the rest of a pass before the apply. This has not been measured on its own.
* A use of the accumulators between a Gram pass and its readout is reported at the readout, not in the cycle
  it happens (``a_gram_readout_intact``), and a run that ends in that wait reports nothing.
* The grant's terms for the engine and the apply are not exercised by any test, because the stand-in raises busy
  only with an idle engine (see the planted faults above). They protect against a neighbour that breaks the
  hand-over rules, which ``a_busy_rise_idle`` would report.
* The grant, the result masks and the sample merge add a multiplexer on ``seq_cmac_op`` and on ``seq_demap``, and
  ``seq_idft_sample_ready`` follows ``seq_demap_ready`` in the same cycle, within the window of
  :doc:`../signoff`, "Paths that cross a unit".
