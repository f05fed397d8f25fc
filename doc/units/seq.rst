Array sequencer (smo_seq)
=========================

smo_seq keeps the complex-MAC array busy one PRB ahead. While PRB p is applied, a background engine prepares
PRB p+1: it whitens the channel tile, forms the Gram matrix and sends it to smo_ldl, and once the rows of M come
back it runs a sizing pass that finds each weight row's exponent ``sw_i``. When the apply of p has issued its
last word, the engine loads W(p+1) into the array and scales its columns, and the apply of p+1 starts. Engine
operations take priority, and apply operations fill every other array cycle.

Per-PRB engine steps
--------------------

==================  ========================  =========================================================
Step                Array cycles (L layers)   What happens
==================  ========================  =========================================================
whitening           4L                        ``Hw = sat16(rnd(Hm * wp, 15))``, written back to the tile
                                              buffer and into an 8x8 transposer, one word block at a time
Gram                32                        one outer product a port, from the transposer
readout             0 (rides on apply)        eight ``gram_shift`` cycles, then 36 entries to smo_ldl
sizing              4L                        ``Wm`` per word block, OR of magnitudes per row, ``sw_i``
load                4L                        ``Wm`` again, rounded by ``sw_i`` into the weight registers
column scaling      4                         ``Wc = sat16(rnd(W16 * wp, 15))``
==================  ========================  =========================================================

Only the load and the column scaling wait for the previous apply. The load starts in the cycle after the
last IQ word of the previous PRB is selected, and the column scaling follows the load at once. Register k
was last written (3 - k) * L cycles before register 3, so it is scaled as soon as that margin covers the
load write latency, and only register 3 (and register 2 when L is below 3) waits. With 8 layers this
leaves 4L + 4 array cycles and two short waits between two applies (one of two cycles before the scaling
of register 3, and the scaling write latency before the first IQ word). The sizing pass recomputes ``Wm``
because the weight registers hold 16 bits and the row exponent needs all 32 ports first.

The whitening factors of each job slot (``wp``, ``kmin``) are kept from ``ldl_seq_whiten`` until the slot's
end-of-job item passes. The x shift ``S_i = em + eh + 2*kmin + ey - sw_i`` is formed per layer when the weights
are handed to the apply, and the output stage rounds and saturates each sum to 18 bits as the arithmetic
specification states.

Schedule invariant
------------------

No IQ word enters the array before the weights of its PRB are complete. The apply path takes an IQ word only
while the apply context holds the word's slot and PRB and at least the ``WSCALE`` write latency has passed
since the last column scaling. The checker keeps its own scoreboard from the operations on ``seq_cmac_op``
(cleared by any ``WLOAD``, set four cycles after the last ``WSCALE``) and asserts it on every ``APPLY``
operation (``a_weights_before_apply``).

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
item; an item that opens a PRB waits for it.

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

The end-of-job item of a slot waits while the engine holds a Gram of that slot in smo_ldl, which is from
the readout that starts the Gram send until seq takes the PRB's M row with ``last`` set, dropping or not. The
reason is the statistics. smo_ldl factorizes every Gram it receives and sends that PRB's per-layer statistics
to smo_sinr, and it makes the last M row valid only after smo_sinr has taken all of them. Without the wait, a
job cut by a read error could pass its end-of-job item to smo_sinr (through smo_demap) ahead of the
statistics of a PRB that was already in smo_ldl, so the report would miss them or the next job of the slot
would pick them up. The wait cannot deadlock, because smo_ldl's rows depend only on the Gram already sent
and on smo_sinr taking statistics, and neither waits for the end-of-job item. In normal operation the wait
never happens, because the end-of-job item follows the job's last IQ tile, which needs the weights of the
last PRB.

IQ words are dropped by a flag of their own, which only the two errors set and which the end-of-job item
(or a ``job_first`` channel tile) clears. The next job of a slot can send its first IQ words before its
first channel tile is taken, for example while its whitening factors are still on their way, and those
words must wait for their weights rather than be dropped as the old job's data.

Storage
-------

All state is in flops: whitening factors for two slots (1 Kibit), transposer (2 Kibit), M (2 Kibit), Gram
buffer (36 entries, 2.9 Kibit) and the output FIFO (20 items, 3.3 Kibit, through ``smo_fifo``).

Checks
------

``rtl/smo_seq_chk.sv`` asserts the handshakes of ``seq_ldl_gram``, ``seq_demap``, ``seq_wr_cmd`` and the IQ
input, the weights scoreboard above, that an applied IQ word matches the apply context, the four-cycle spacing of
sum results that the output stage needs, that output space is never overbooked, that end-of-job items carry
no lane, and that an end-of-job item is never taken while a Gram of its slot is open (``a_eoj_after_last_row``).
The checker keeps that flag per slot from the transfers alone: it is set by the first entry of a Gram taken by
smo_ldl and cleared by the M row with ``last`` taken by seq, and taking the end-of-job item in that same cycle
is allowed.

The testbench ``dv/units/seq/tb_smo_seq.sv`` runs smo_seq with the real smo_cmac and stubs of the tile,
smo_ldl, smo_demap and smo_wr_dma. The ldl stub checks every Gram entry against the testbench's own model and
answers with random M matrices (erased rows included) after a random latency. It also fails the test when
an end-of-job item is taken while a Gram of the item's slot is being sent or still waits for its last M row,
and counts the cycles such an item waits (the figure is printed at the end). In ``seq_errors_slow_ldl_willow``
one end-of-job item waits 39 cycles under the simulator. With the wait taken out of the RTL in a scratch copy,
that test fails on the stub's check and on ``a_eoj_after_last_row``. Every demap item is compared
bit-exactly with the model's x, beta and tags for random channels and 1 to 8 layers. A monitor on
``seq_cmac_op`` checks the pass framing of ``doc/units/cmac.rst`` in every test: each Gram pass is 32
operations with ``first`` on the first and ``last`` on the 32nd, each sizing and load pass is L operations
(L of the PRB whose M came back last), each RE's apply is words 0 to 3 from registers 0 to 3, and every
whitening and scaling operation has both flags set. The array ignores ``last`` on Gram and whitening
operations, so a wrong flag there reaches no result and no other check sees it. With ``last`` cleared on
whitening operations, or set at the end of every word block of a Gram pass, in a scratch copy of the RTL,
all 62 top-level tests still pass. The testbench also
builds and passes under Verilator with ``--binary --timing --assert``, for example
``verilator --binary --timing --assert --top-module tb_smo_seq -f dv/units/seq/seq.f -Mdir build/seq/vl``
and then ``build/seq/vl/Vtb_smo_seq +seed=17 +mode=random`` with the plusargs of ``tests.list``.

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
================================  =======================================================================

A drawn mutant of smo_seq that no test can catch is checked for equivalence with
``python3 dv/units/seq/formal/prove_equivalent.py ID --control OTHER``. The script applies the row to a copy
of the RTL and runs eqy on smo_seq against it, with one partition per signal so that every register is a cut
point. It passes only when the row is proved equivalent and each control row, a change known to matter, is
not. Mutant m20 runs the loop that forms ``shift_base`` one entry past the last layer, and that write lands on
an entry that does not exist. It was proved equivalent this way in about three minutes with eight jobs, with
m21 as the control, and is waived in ``dv/mutants/waivers.tsv``.

Measured
--------

``make test T=seq_full_rate_alder`` reports 711 cycles per 8-layer PRB with 12 data symbols in steady state
and the array busy 94% of the run. The target is about 650 cycles, so this is a miss of about 9%.

The apply alone takes 576 cycles (four words for each of 144 REs), and it uses all 64 CMACs every cycle at
full rate, so every engine operation costs one cycle of the PRB, whether it runs beside an apply or between
two. The engine needs 132 of them with 8 layers: whitening 32, Gram 32, sizing 32, load 32 and column
scaling 4. That puts the floor of this schedule at 708 cycles. Running the sizing of p+1 during the apply of
p, which the engine already does, gains nothing here, because the apply leaves no array cycle free while
IQ words arrive at full rate. Reaching about 650 needs fewer engine cycles, for example whitening more than
one tile word a cycle (the tile buffer reads one word a cycle, and only the eight diagonal CMACs work) or a
single weight pass (which needs the full-precision ``Wm`` of all four words kept in every CMAC, about 18
Kibit of flops). Neither has been built.

Known limits
------------

* 711 cycles per PRB against a target of about 650 (see above).
* A PRB whose Gram was sent before its job started dropping still reaches smo_ldl, which then reports its
  statistics for a job that ends with READ_ERROR. They reach smo_sinr before the job's end-of-job item.
* The checker's scoreboard has not been shown to fail on a planted fault.
