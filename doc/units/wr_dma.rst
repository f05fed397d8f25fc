smo_wr_dma
==========

The write DMA is the block's only AXI4 write manager. It writes the LLR runs of every
(UE, PRB, data symbol), the report beats from smo_sinr and the completion entries from
smo_jobq, counts the outstanding responses of each job slot, and tells smo_jobq when a job's
writes are all acknowledged. In the precoder build (``PRECODER = 1``) it also writes the output
grid of precoding jobs, which smo_prec hands over as ready-made bursts. In both builds it writes
the scratch area and the LLRs of transform-precoded (TP) UEs, described in their own section below.

Operation
---------

The unit has four parts.

``smo_wr_dma_pack`` pairs each command on ``seq_wr_cmd`` with the LLR items of that PRB, up to
the item with ``last_prb``. The command is first taken into a register, where the next one waits
while the current PRB is packed, and the PRB's run lengths and word offsets are worked out from
there. Because a group lists its UEs in order and each UE's layers in order, the bytes of one UE
arrive in the order of its run (RE 0 all layers, RE 1, and so on). Each of the eight UE positions
of the group therefore has one 64-byte accumulator that fills at its own byte pointer. When a word
completes it is written to staging (from registers, a cycle after the word is complete), and a
finished run leaves its last partial word pending until the staging write port is free. Each run
starts on a staging word, so runs never share a word. A word is written only once the writer has
released its slot, which the packer checks for the last slot of the current symbol. When every
run of a (PRB, data symbol) is staged, a token goes to the writer.

``smo_wr_dma_out`` takes tokens, report beats, completion entries and grid bursts one at a time. For a token it
visits the group's UEs in order and writes each run at ``run_addr + data_symbol * sym_stride``
(kept as a running sum, so no multiply). The staging words of a run are read one a beat, at an
address kept in a register of its own, and shifted to the memory alignment, so beat i is made of
words i and i-1. The run is one burst with exact strobes, or two bursts if it crosses a 4 KiB
boundary. Neighbouring runs that share a beat go out as separate bursts with disjoint strobes.

``smo_wr_dma_tp`` writes what a TP job adds and hands the writer whole bursts, which the writer
passes through beat by beat. It merges them with smo_prec's grid bursts, so the writer has one port
for every burst that comes ready-made (see Transform-precoded jobs).

The top level holds the queues (AW, W, a 128-entry FIFO of response tags), the staging RAM and the
per-slot accounting. The first W beat of a burst waits until its AW has been accepted.

Tokens
------

The packer hands each staged (PRB, data symbol) to the writer as a token, through a four-entry FIFO.
The end-of-job item goes the same way, as a token with ``eoj`` set.

==============  ======================================================================
field           use
==============  ======================================================================
``eoj``         end-of-job marker, with ``eoj_status`` and ``slot``
``slot``        job slot of the PRB
``run_mask``    the UE positions whose runs are staged in this token
``base``        first staging word of the symbol
``words``       staging words of the symbol (0 for an empty token)
``last_prb``    the PRB ends with this token, so the writer drops the PRB's context
==============  ======================================================================

A token is offered once the last partial word of its symbol is staged, and from then on it stays
offered and unchanged until the FIFO takes it, as for every handshake of the block. The packer keeps
going meanwhile. It fills the next symbol up to the item that would close it, and words of that symbol
can become pending, which does not withdraw the offer.

A PRB often ends with items that have no valid lane (every PRB of fewer than seven layers, and the
empty item that closes a PRB cut by a read error). Such a PRB end marks the waiting token of its own
PRB with ``last_prb`` only while that token is not yet offered. Once the token is offered, the PRB end
waits until the FIFO has taken it and then makes an empty token (no runs, ``last_prb`` set). For
example, a single-layer UE closes each symbol at the first item of RE 11. When the FIFO is full at that
point, the last symbol of the PRB goes out as one token and the PRB end as a second, empty one. An
empty token costs the writer two cycles, and it only arises while the FIFO is full, so the writer is
then the bottleneck anyway.

Example: one UE with eight 256-QAM layers and ``llr_base`` on a 4 KiB boundary has 768-byte
runs. The run of PRB 5 in the first data symbol covers offsets 3,840 to 4,607 and is written as
AWADDR base+3,840 with AWLEN 3, then base+4,096 with AWLEN 7.

When the writer is idle it picks the next item in this order: a completion entry, then a report
item, then a grid burst or an LLR token. A grid burst and a token take turns when both wait (a
flag remembers which went last), so neither can hold the other off for more than one burst or one
(PRB, data symbol). Report beats and completion entries therefore only go out between bursts,
never inside one. In practice a precoding job and a detection job are never in the writer at the
same time, because the job queue starts a job of the other direction only after the previous one is
done, but the writer does not rely on it.

Grid bursts
-----------

smo_prec sends each grid burst whole on ``prec_wr_grid``. The port exists in both builds and is
held not ready in the uplink build. smo_wr_dma_tp passes the port on to the writer, choosing it
only in the precoder build, and the writer takes whole bursts from there in both builds.

======================  ======  ===================================================================
port                    dir     use
======================  ======  ===================================================================
prec_wr_grid_valid      in      a beat of a grid burst is offered
prec_wr_grid_ready      out     the beat is taken
prec_wr_grid            in      ``smo_grid_beat_t``: ``slot`` on every beat, ``addr`` and ``len``
                                (beats - 1) on the beat with ``first``, ``last`` on the final beat
======================  ======  ===================================================================

A burst has at most 16 beats, starts on a 64-byte boundary and never crosses 4 KiB. The writer
does not split or check it (the checker does). The first beat is taken in the idle state together
with the burst's AW entry and response tag, and needs room in all three queues. The writer then
stays with the burst and passes one beat a cycle into the W queue until the beat with ``last``.
Every beat is written with all 64 strobes set, and WLAST is the beat's ``last`` flag. The AW is
``awid`` 0, 64-byte size and INCR, as for every other write.

The writer never reads ``first``. It takes the beat offered in its idle state as the start of a
burst, because smo_wr_dma_tp keeps a source until that source's last beat and smo_prec frames its
bursts itself, and a framing error inside the block has no status to go to. We rely on the checker instead. Its ``a_grid_first``
keeps its own burst flag, set by a taken beat without ``last`` and cleared by a taken beat with
``last``, which is exactly when the writer enters and leaves its grid state. It then asserts on
every offered beat that ``first`` is set exactly when that flag is clear. A beat that the writer
would take as a start without ``first``, or one with ``first`` inside a burst, therefore fires it,
and ``a_grid_last`` ties ``last`` to the ``len`` of the first beat. Mutant row m39 in
:doc:`../mutants` shows it firing: the testbench's grid driver, changed in a copy to set ``first``
on the second beat of every burst instead of the first, makes ``wr_dma_prec`` fail on
``a_grid_first`` alone, because the writer still writes every burst to its right place.

Because the writer is back in the idle state in the cycle after a last beat, the next burst's
first beat can be taken straight away, so the port sustains one beat a cycle when AWREADY and
WREADY are high. The readiness of the port does not depend on the offered beat, only on the
writer's state, the queues and the other inputs of the writer.

Example: a 24-beat run at ``0x1000_0F00`` comes as a 4-beat burst at ``0x1000_0F00`` (``len`` 3), a
16-beat burst at ``0x1000_1000`` and a 4-beat burst at ``0x1000_1400``. It makes three AWs and three
response tags for the slot, and adds 1,536 to the slot's byte count.

Job completion
--------------

Every burst pushes a tag (slot, or completion entry) when it is queued, and every B response
pops one, because responses of one ID return in order. A slot's counter counts its LLR, report and
grid bursts. ``wr_jobq_done`` pulses for a slot once its LLR end-of-job item has passed the writer,
its report ``done`` item has arrived and its counter is zero. The status is the end-of-job
status, or WRITE_ERROR if that is OK and a response of the slot was SLVERR or DECERR. llr_bytes
is the sum of 12*B_u over the runs written, plus 64 for every grid beat taken and the LLR bytes of
every TP beat (counted a cycle after the beat, see Synthesis). A completion entry's response gives one ``wr_jobq_cpl_resp`` pulse
(1 for an error).

A precoding job ends the same way. Its end-of-job item still comes through smo_demap, and smo_seq
lets it go only after smo_prec has handed over the job's last grid beat, so by the time the item
passes the writer every grid burst of the job holds a tag. smo_sinr sends the job's report
``done`` item alone, with no report beats.

The end-of-job item follows every LLR item of its job through smo_demap, the packer, the token
FIFO and the writer, so a job is never reported done while its LLRs are still in the block.

The unit decides that a slot's job is done in the cycle before the ``wr_jobq_done`` pulse. In
that cycle the slot's flags and byte count are replaced by what arrives in the same cycle, so an
end-of-job item, report-done item or byte count of the slot's next job may already come then.
For example, if job A's last response is taken in cycle 100, A is decided done in cycle 101 and
reported in cycle 102, and a report-done item of the slot's next job B in cycle 101 is counted for
B. Items of B that come before cycle 101 would be counted for A, which is why the next job of a
slot still has to wait for the previous one to be complete. The job queue hands a slot to a new
job only after the done pulse, so in the block nothing of B arrives before cycle 103.

A PRB cut short by a read error ends with an empty item with ``last_prb``. The runs that are
complete by then are written. The partly filled symbol is dropped and its staging words are
released without a write.

Transform-precoded jobs
-----------------------

A TP job brings three kinds of write besides its LLR runs of ordinary UEs, and each is a burst of its
own with only its bytes strobed.

*Phase-1 pieces.* A TP UE of a PRB command (``ue[i].tp.tp`` set) has no run. Its ``run_addr`` is the
UE's scratch area and ``sym_stride`` is H, the area's bytes per data symbol, and ``tp`` gives the place
(k1, k2) of the PRB's first subcarrier with M1 and M2. The packer takes the UE's phase-1 lanes (lane
``tp`` set, the word in bytes 0 to 3) into the UE's own accumulator, which no run uses. Sample
``k = 12 j + re`` sits at ``k1 + re``, less M1 with k2 one higher when that reaches M1, and its word
goes to ``base + 64 * (M2 * floor(k1 / 16) + k2) + 4 * (k1 mod 16)``, where ``base`` starts at the area
and grows by H after the last RE of each data symbol. The group's M2 multiple is a choice of 0, M2,
2 M2 and 3 M2, so there is no multiplier. A piece closes at RE 11, at the row end (k1 + 1 = M1) and at
the end of a column group (k1 mod 16 = 15), so the 12 samples of a PRB and symbol make at most three
pieces. Each piece is one beat at the address of its first byte, with the strobes of its samples. For
example, N = 9 has M1 = 9 and M2 = 12. Its PRB 2 starts at k = 24, that is k1 = 6 and k2 = 2, so its
samples make the pieces k1 = 6 to 8 of row 2 and k1 = 0 to 8 of row 3. When both lanes of an item
carry phase-1 samples, lane 0 goes in the first cycle and lane 1 in the next.

*Intermediate-area bursts.* smo_idft sends them whole on ``idft_wr_grid``, as smo_prec sends grid
bursts: at most 16 beats, aligned, inside 4 KiB, every byte strobed. The unit does not split them.

*LLR runs of time samples.* The items of phase 2 come after the job's PRB stream, while the packer is
idle, and go to smo_wr_dma_tp. A ``tp_sample`` item carries Qm bytes of lane 0 at ``tp_addr`` (one byte
for pi/2-BPSK) and Qm bytes of lane 1 after them. ``tp_run_first`` opens a run at ``tp_addr`` and the
next items continue where the last one ended, until ``tp_run_last``. The bytes gather in an open beat,
which is queued when it fills or the run ends, and a burst closes at the end of the run, at four beats
and before a 4 KiB boundary. Its address is that of its first byte. When the last item of a run also
starts a new beat, that beat is queued in the next cycle and the port waits for it. The LLR bytes are
counted as the beats leave, so ``llr_bytes`` holds them and no scratch byte.

smo_wr_dma_tp hands the writer one burst at a time and keeps a source until its last beat. It picks a
new one in this order: pieces, grid bursts, intermediate-area bursts, LLR runs.

*Levels for smo_idft.* The end of phase 1 (an item with ``p1_end``) is marked only once every earlier
piece has gone to the writer. At the mark we take the slot's count of outstanding writes, and every
response of the slot counts it down. Responses come in issue order, so ``wr_idft_p1_done`` rises
exactly when every write issued before the mark has its response. Each response tag also holds
whether its burst was an intermediate-area burst, and its length, so ``wr_idft_ack_beats`` counts the
intermediate beats whose responses have arrived. Both are cleared when the job is decided done.

A TP job's end-of-job item waits in the packer until smo_wr_dma_tp is empty, so every scratch and LLR
burst of the job holds a tag before the item reaches the writer, and the job is reported done only
when all of them have responses. A write error on any of them gives WRITE_ERROR as for any write.

Ports
-----

Types are in ``rtl/smo_pkg.sv``. A name ending in ``*`` stands for the signals with that prefix, which for a
handshake are valid, ready and payload.

==========================================  ====  ==============================================================
port                                        dir   use
==========================================  ====  ==============================================================
``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``   both  the write channels of the AXI4 manager port
                                                  (:doc:`../interface`)
``seq_wr_cmd*``                             in    the write command of each PRB, with its UEs and addresses
``demap_wr_llr*``                           in    LLR items and end-of-job items
``sinr_wr_rpt*``                            in    report beats and the job's ``done`` item
``jobq_wr_cpl*``                            in    completion entries
``prec_wr_grid*``                           in    grid bursts of smo_prec, precoder build only
``idft_wr_grid*``                           in    intermediate-area bursts of smo_idft
``wr_idft_p1_done``                         out   level per slot: the job's phase-1 writes have their
                                                  responses
``wr_idft_ack_beats``                       out   level per slot: intermediate beats acknowledged
``wr_jobq_cpl_resp*``                       out   valid only, the response of each completion entry, with its
                                                  error bit
``wr_jobq_done*``                           out   valid only, a job slot done, with its status and byte count
==========================================  ====  ==============================================================

Storage and rate
----------------

========================  =========================================================
storage                   size
========================  =========================================================
staging RAM               32 words of 64 bytes (smo_ram_1r1w, 12 fakeregfile_32x46)
UE accumulators           8 x 512 bits of flops
W queue                   4 x 577 bits of flops
response tags             128 x 7 bits of flops
TP places                 8 x 97 bits of flops (k1, k2, M1, M2, base, H, first column)
phase-1 pieces            2 x 625 bits of flops
TP LLR beats and bursts   4 x 583 and 4 x 57 bits of flops, open beat 512 + 64 + 7 bits
PRB contexts, tokens      2 x 694 and 4 x 32 bits of flops, one offer flag
command register          617 bits of flops (the fields of one PRB command in use)
staging write register    512 + 5 + 1 bits of flops
========================  =========================================================

A (PRB, data symbol) needs at most 19 staging words. Thirty-two words let the next symbol fill
while the previous one drains. The wrapper maps both 16 and 32 words of 512 bits to the same
12 macros (17,664 bits), so the larger depth costs no SRAM beyond what 16 would.

The packer takes one item a cycle, except one cycle at the start of each data symbol and one
extra cycle for an item whose two lanes complete words of two different UEs. The writer needs
two cycles per run plus one per beat.

Assertions
----------

smo_wr_dma_chk checks valid and payload stability on all five input streams and on AW and W,
AWLEN at most 15, no burst across 4 KiB, no W beat before its AW, nonzero strobes, pushes only
into queues with room, a tag for every response, at most 128 bursts outstanding, per-slot counts
within the tag count, no LLR item of a slot after its end-of-job item until the slot's done
pulse, and a done pulse only after both end items and the last response. On the grid port it
checks that a beat has ``first`` exactly when no burst is open, that a first beat has ``len`` at most
15, a 64-byte aligned address and no 4 KiB crossing, that ``last`` comes on beat ``len``, that the
slot does not change within a burst, that no staged LLR beat is in flight when a grid beat is taken,
that a grid beat's byte count never comes with a run's, and that the port is never ready in the uplink
build. It also keeps its own job state per slot, ended in the decision cycle, and checks each done pulse
against it (see :doc:`../formal`). For TP jobs it checks that intermediate-area bursts hold until taken,
have ``first`` exactly when no burst of the port is open and are whole aligned bursts of at most 16 beats
inside 4 KiB, that a time-sample item has lane 0 valid, and that phase-2 items reach the packer only while
it is idle. A token on offer to the token FIFO must stay offered and unchanged until it is taken
(``a_tok_held``, ``a_tok_stable``). The unit testbench also binds ``smo_fifo_chk`` to every FIFO of the
unit, so ``a_in_hold`` of the token FIFO checks the same rule from the FIFO's side.

Verification
------------

The testbench (dv/units/wr_dma) builds jobs of up to eight UEs with one to four layers of mixed
modulation, one to three PRB groups and one to four data symbols, and places every LLR byte by the
formula ``llr_base + (l*N_u + k)*B_u + sum of Qm of earlier layers``, written from the
specification and not from the command fields. A quarter of the jobs are cut short by a read
error. The AXI subordinate model takes AW and W with random ready, answers each burst in order
240 to 720 cycles after its last beat, and can return SLVERR. Its byte-level scoreboard fails on a
byte written twice, a byte not expected, a wrong value, a strobe below AWADDR, a burst across
4 KiB, a wrong WLAST, more than 128 bursts outstanding, and a byte never written. At every done
pulse it checks status, llr_bytes, that the job has no response outstanding and that its bytes
are all in memory.

In the precoder build the testbench also makes precoding jobs of one to four PRBs and one to three
symbols, with each (PRB, symbol) run of 24 beats at ``grid_base + 64*l*stride + 1536*n`` and the runs
in random order. Half the runs are cut as smo_prec cuts them (at 4 KiB, then 16 beats and the rest)
and half at random points of at most 16 beats that still never cross 4 KiB. Beats of a burst go out
back to back in the driver's queue but with random gaps, also inside a burst. A quarter of the jobs
end with READ_ERROR and leave some or all runs out. The job's end-of-job item is sent only after its
last grid beat has been taken, and its report stream is the ``done`` item alone. The byte count
expected at the done pulse is 1,536 per run sent, taken from the driver's own list of runs.

The testbench also watches the turn-taking at the writer. While a first grid beat waits, at most one
LLR token may be taken, and while a token waits, at most one grid burst may start. The mixed tests
fail if the two never met. On a copy of the design, a writer that always preferred tokens failed four
of the nine ``wr_dma_prec*`` tests, and one that always preferred grid bursts failed seven.

======================  ==================================================================
test                    what it covers (``make test T='wr_dma*'``)
======================  ==================================================================
wr_dma_split_4k         the 4 KiB case above, AW addresses and lengths checked
wr_dma_random           24 random jobs with gaps and backpressure
wr_dma_random_errors    5% write errors, heavy backpressure on every side
wr_dma_slow_aw          AWREADY 3%, staging full, pending words held back
wr_dma_fast_memory      1 to 40 cycle responses, no input gaps
wr_dma_reset            reset with jobs in flight, then ten jobs from the first cycle
wr_dma_rate             eight single-layer 256-QAM UEs, 12 PRBs of 12 symbols at full rate
wr_dma_random_init      random jobs from a random start state
wr_dma_finish_cycle     report-done item of a slot's next job in the decision cycle of the
                        previous job and in the two cycles after, with the previous job
                        ending by its last response or by its own report-done item
wr_dma_aw_stall         AWREADY low for 1,000 cycles in every 1,613, otherwise high: two
                        jobs of three QPSK UEs over 12 PRBs of six and five data symbols
                        (the second cut by a read error), two jobs of one single-layer QPSK
                        UE over 24 PRBs of three symbols, and four random jobs
wr_dma_aw_stall_random  the same jobs with 1,000 cycles in every 2,113 and random ready
======================  ==================================================================

The two stall tests fail unless a PRB end without a lane and a completed run of the next symbol
both meet a token on offer that the FIFO does not take. With the earlier packer, which merged a PRB
end into an offered token and withdrew the offer when a word became pending, both fail on
``a_tok_held``, ``a_tok_stable`` and ``a_in_hold`` of the token FIFO, and ``wr_dma_slow_aw`` and
``wr_dma_prec_slow_aw`` fail on ``a_in_hold``.

The tests of the precoder build (``make test T='wr_dma*'`` runs them too) have ``PRECODER=1``:

=========================  ==================================================================
test                       what it covers
=========================  ==================================================================
wr_dma_random_precoder     random detection jobs with 2% write errors, as in the uplink build
wr_dma_prec                16 precoding jobs on both slots
wr_dma_prec_mixed          24 jobs, each a precoding or a detection job at random, so grid
                           bursts meet LLR runs, report beats and completion entries
wr_dma_prec_errors         the mix with 5% write errors and heavy backpressure on every side
wr_dma_prec_slow_aw        the mix with AWREADY 3% and no input gaps
wr_dma_prec_fast_memory    the mix with 1 to 40 cycle responses
wr_dma_prec_reset          reset with eight mixed jobs in flight, then twelve more
wr_dma_prec_rate           one precoding job of 8 PRBs and 4 symbols at full rate
wr_dma_prec_rate_cuts      the same with the runs cut at random points
wr_dma_prec_random_init    the mix from a random start state
=========================  ==================================================================

wr_dma_finish_cycle runs six pairs of small jobs A and B on slot 0. B has no report beats, so its
report-done item is the first item it sends and can be put on the port in any cycle. The
testbench holds A's last response, or its report-done item, and releases it so that A is decided
done in a known cycle. It then checks by the handshakes that A's done pulse came a cycle after
that, and that B's item was taken in the decision cycle or one or two cycles later, as intended.
With the old accounting, which cleared the slot in the decision cycle, the test fails. An
end-of-job item or byte count of B cannot reach the writer in that cycle from the unit's inputs
without breaking the rule that the next job's LLR items wait for the done pulse. The proof covers
those two.

The TP tests place every phase-1 byte by the interface's formula
``area + l * H + 64 * (M2 * floor(k1 / 16) + k2) + 4 * (k1 mod 16)``, written in the testbench from
k1 = k mod M1 and k2 = k div M1, and every LLR byte of a time sample at ``llr_base + (l * M + n) * Qm``.
Sizes come from the interface's table: 16 of them, among them M1 = 9 and 15 (not multiples of 16) and
M2 = 1. A job holds one or two TP UEs, with or without another UE in the same PRBs, one to three data
symbols, QPSK to 256-QAM or pi/2-BPSK. Runs of time samples are 1 to 64 samples long, in random order,
and smo_idft's stub sends the intermediate area in bursts of 1 to 16 beats once ``wr_idft_p1_done`` is
set. The scoreboard checks every byte and strobe as above, and beside it the testbench checks, between
clock edges, that ``wr_idft_p1_done`` is set only once the job's ``p1_end`` item is in and every
phase-1 byte is written and acknowledged, that ``wr_idft_ack_beats`` equals the intermediate beats it
has acknowledged, and at the end that each job wrote exactly as many phase-1 bursts as the pieces that
the rule above gives, each of one beat.

=========================  ==================================================================
test                       what it covers
=========================  ==================================================================
wr_dma_tp_sizes            the 16 sizes once each
wr_dma_tp_random           20 jobs, 70% of them TP
wr_dma_tp_errors           3% write errors with heavy backpressure
wr_dma_tp_scratch_error    0.3% write errors on scratch writes only, so single failed
                           pieces or intermediate bursts decide the status
wr_dma_tp_slow_aw          AWREADY 5%, so pieces wait when ``p1_end`` arrives
wr_dma_tp_sizes_slow_aw    the 16 sizes with AWREADY 3%
wr_dma_tp_fast_memory      1 to 40 cycle responses
wr_dma_prec_tp_mixed       precoder build, TP, precoding and detection jobs, 1% errors
wr_dma_tp_rate             one 256-QAM TP UE of 40 PRBs and two symbols, runs of 16 samples,
                           at full rate, at most one extra cycle a run
=========================  ==================================================================

On copies of the design, the tests failed for each of these deliberate faults: no piece end at a
column group, the base not moving on by H, the phase-1 mark without waiting for the pieces, the
phase-1 count taken as zero, one beat too few per acknowledged burst, no burst close before 4 KiB,
no four-beat limit on a run's burst (a stall), the end-of-job not waiting for the TP writer, and
errors of intermediate bursts ignored (``wr_dma_tp_scratch_error`` only).

Measured with ``make test T='wr_dma_tp_rate'``: 480 time-sample items taken in 480 cycles for 60
runs, the two samples a cycle that smo_demap delivers. The test sends the samples after the last
intermediate beat, as pass 2 follows pass 1, so it does not measure LLR beats that wait behind
intermediate bursts offered at the same time.

Measured with ``make test T='wr_dma_rate'``: 6,913 LLR items taken in 7,778 cycles, 648 cycles
per PRB against the 650 the array takes, with at most 112 bursts outstanding.

Measured with ``make test T='wr_dma_prec_rate'``: 768 grid beats taken in 768 cycles (1.000 beats a
cycle, no cycle with a beat waiting after the first one was taken) with AWREADY and WREADY always
high and at most 61 bursts outstanding. With the runs cut at random (``make test
T='wr_dma_prec_rate_cuts'``) the figure is the same, with at most 111 bursts outstanding. Both tests fail on
any cycle in which a beat waits. They hold the report ``done`` item back until the last grid beat, because a
report item takes the writer's idle cycle and would delay the next burst by one cycle.

Known limits
------------

- The rate case has little margin (648 of 650 cycles per PRB, ``make test T=wr_dma_rate``). The losses
  are the cycle at the start of each data symbol and the extra cycle when two UEs complete a word in the
  same item.
- The staging is 2 KiB where the plan budgeted 1 KiB, although its SRAM (12 macros) is the same
  as for 1 KiB with this wrapper. The accumulators are 512 bytes of flops.
- Its synthesis missed the port budget from ``idft_wr_grid_valid`` into ``p1_wait_q`` on earlier RTL
  (:doc:`../known_issues`). The layouts meet. The unit's slack under ideal clocks moves by about 100 ps between
  runs of nearly the same logic.
- The packer relies on items of a PRB coming in data-symbol then RE order, with the layers of
  each RE in lane order, and on data symbols of a PRB being consecutive from 0.
- The writer takes the beat offered in its idle state as the first beat of a burst and does not
  read ``first``. A sender that broke the framing would produce a wrong AW, which only the checker
  (``a_grid_first``, and ``a_idft_first`` for smo_idft) would catch.
- smo_wr_dma_tp takes the LLR runs of one TP UE at a time. A run must end with ``tp_run_last``
  before the next ``tp_run_first``, and a time-sample item must have lane 0 valid. smo_idft sends
  its samples that way, and the checker asserts the second rule only.
- An intermediate-area burst longer than 16 beats would be counted wrongly in
  ``wr_idft_ack_beats``, because a tag keeps four bits of the length. The checker's ``a_idft_burst``
  fires on such a burst.
- A run whose last item starts a new beat costs one extra cycle, and LLR runs wait while
  intermediate-area bursts are offered. The rate test has aligned runs and no intermediate bursts
  at the same time. The phase-1 rate was not measured. A PRB with two TP UEs takes one extra cycle for every item whose
  two lanes both carry phase-1 samples.

Synthesis
---------

``make synth UNIT=smo_wr_dma`` gives 13,183 um2 with the 12 fakeregfile_32x46 of the staging RAM (2.156 KiB),
recorded at 58a0843, and the unit's RTL has not changed since. Both layouts meet 480 MHz, with +174.4 ps (uplink,
e419d33) and +138.2 ps (precoder build, 06aa3be) of setup at WC (:doc:`../signoff`, "Sign-off of release 1.1").
In the uplink build the grid port adds no register: no cell of that netlist reads a grid input, and
``prec_wr_grid_ready`` is driven from a tie-low cell.

These choices keep the unit's long paths short:

===============================================  ============================================================
path                                             what keeps it short
===============================================  ============================================================
writer's beat counter, through the address sum,  the staging read address is a register of its own, loaded
into the address pins of the 12 staging macros   with the next address
``seq_wr_cmd`` port through the run lengths and  the command is taken into a register of the packer first
word offsets into the context FIFO
LLR item through the item decision into the      the staging write comes from registers a cycle later, and
staging write and the 512-bit accumulators       the room check uses a flag for the whole symbol made a cycle
                                                 earlier
``sinr_wr_rpt_valid`` through the byte count     the 64 bytes of a grid beat are counted a cycle after the
into the 32-bit byte adders of the slots         handshake
===============================================  ============================================================

The symbol-wide room check is stricter than a check of the one slot that completes, but it costs nothing in
``wr_dma_rate`` (648 cycles per PRB). A symbol has at most 19 words, so it always finds room once the
older symbols have been read out.
