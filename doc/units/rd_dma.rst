smo_rd_dma
==========

smo_rd_dma does every read of the block. It turns jobq's control reads and PRB commands into AXI4 read bursts on
up to 32 IDs, puts the returning beats into a 320-beat reorder buffer in any order, and releases them strictly in
request order: control beats to jobq, channel and IQ beats and end-of-job markers to smo_tile. Because every
beat has its place reserved before its burst goes out, ``m_axi_rready`` stays high from the cycle after reset.

Operation
---------

The unit has three parts, each in its own file.

``smo_rd_dma_plan`` takes PRB commands and writes the release order. For command p it requests the channel
(2L beats at ``chan_addr``) at once. The IQ tiles of p (24 beats each, one per data symbol in ascending order, at
``iq_addr + symbol * iq_stride`` with bits 5:0 of both ignored) are requested only after the channel of the next
command, or at once if the next command is the end-of-job. The end-of-job command becomes a zero-beat marker
after the job's last tile. A job of PRBs p0, p1, p2 is therefore released as::

   CHAN(p0) CHAN(p1) IQ(p0)... CHAN(p2) IQ(p1)... IQ(p2)... EOJ

The planner emits one request a cycle. It walks the 14 symbols one per cycle with a running address, so no
multiplier is needed, and it takes the next command as soon as the current one has been planned.

``smo_rd_dma_issue`` merges control reads (first) and planned requests into one ordered stream, and splits each
request into bursts of at most 24 beats that never cross a 4 KiB page. A burst goes out when a read ID is free
(lowest free ID), all its beats can be reserved at the tail of the reorder buffer, and the skid register behind
the AR register is empty. A burst that goes out while the memory holds AR waits in the skid register and is
presented next, so ``m_axi_arready`` loads only these two registers and none of the reservations. Each burst
writes its ID's entry: the reorder slot of its first beat, its job slot, and whether it reads data. The request's
tags go into a 32-entry request list when the request is taken.

``smo_rd_dma_rob`` writes each R beat at its ID's current slot and steps that slot, so beats of different IDs may
arrive interleaved and in any order. A beat spends one cycle in the input register, where its ID selects the slot
pointer from the read ID table, and is written into the buffer in the next cycle, the write stage. The table is
stepped from the write stage, so a beat that follows a beat of its own ID in the next cycle would read a pointer
that is one slot behind. Such a beat takes the stepped pointer of the write stage instead (the bypass). For
example, beats a0, a1, b0, a2 of IDs a and b in four cycles in a row take their slots from the table, the
bypass, the table and the table. A valid bit per slot tells the release side that the beat is there. The
release side walks the request list and the buffer head together and sends one beat or one marker a cycle into a
four-entry output queue. The PRB command (1,106 bits) is not stored per beat. Commands wait in a four-entry
command store, and each released item carries only its two-bit entry number. The store entry is freed when the
last item that names it leaves the unit. The store keeps the eight UE contexts of each command (808 bits) in one
array and the rest of it (298 bits) in another, because synthesis takes at most 4,096 bits in one inferred
memory and four whole commands hold 4,424.

Precoding PRBs
--------------

In the precoder build (``PRECODER = 1``) a PRB command with ``precode`` set reads layer symbols instead of IQ
samples. Everything else stays as for a detection PRB: the channel tile is read the same way, and the order of
channel and symbol tiles, the reservations, the drop window and the abort are unchanged. Only the size of each
symbol tile differs. It is 6 beats (384 bytes, 12 subcarriers of 8 layer slots of 4 bytes) at
``iq_addr + symbol * iq_stride``, with bits 5:0 of both ignored, and it is split at 4 KiB boundaries like any other
request. The planner latches ``precode`` with the command and hands the tile length to the issue side in the
request. The issue side and the reorder buffer already work from that length, so neither needed a change.

For example, a layer-symbol tile that starts three beats before a page end goes out as two bursts of 3 beats, and
one that starts on a page boundary as a single burst of 6.

With ``PRECODER = 0`` the ``precode`` bit is ignored, so a command that has it set is read as a detection PRB. The
``rd_dma_uplink_ignores_precode_kite`` test checks this.

Read errors
-----------

An R beat with ``rresp`` SLVERR or DECERR carries ``err`` to its consumer. A bad data beat stops the reads of its
job at once. From the clock edge that takes the beat, no AR of the job is raised. An AR that is already up stays
up until it is taken, as AXI requires, and its beats come back as usual. The bad beat also opens the drop window
of its job slot, if the job's end-of-job has not been planned yet:

* requests of that slot that have not started are thrown away, and the pending IQ tiles are not requested;
* further PRB commands of the slot are taken and discarded up to its end-of-job command;
* reads in flight are drained and released in order, so every beat that was requested still appears once;
* ``rd_jobq_abort`` pulses once with the slot, provided the job's end-of-job command has not been taken yet.

Each burst records its slot's generation, two bits that step whenever an end-of-job of that slot is planned. A late
bad beat of one of the three jobs before on the same slot therefore does not open the window of the newer job. Its
own end-of-job marker still reports it. smo_jobq reuses a slot only once its job has completed, but the unit
testbench starts jobs while older ones of the slot still read.

The drop window opens two cycles after the beat, and by then some bursts of the job may already hold their read
ID and their place in the reorder buffer: the one in the skid register, the rest of the request being split, and
requests taken in those two cycles. We stop them at the AR register instead. The reorder buffer looks up the slot
and generation of every bad data beat on the R port in the cycle it arrives, and the issue side keeps a flag per
slot and generation from then on. A data burst of a flagged job is not raised but goes to the skid register, and
so does one that was waiting there. The reorder buffer then takes the burst from the skid register, one at a time,
and writes its reserved beats itself as bad beats, in cycles with no beat on R. They keep the data of the last
beat taken and free the read ID at the last one, so the release side finds every item it expects. For example, a
24-beat IQ tile that fired into the skid register while the memory held AR comes out as 24 bad beats once R has
had 24 idle cycles. The flag of a generation is cleared when the slot's end-of-job before it is planned, so the
slot's next job starts clear. By then no request of the job that last used the generation is left in the current
request register, but one of its bursts may still wait in the skid register, so that register keeps a flag of
its own.

The drop window and the flags together mean that a tile can be cut in half, with its second part unread. The
consumers drop every beat of a job from its first bad one on, so this changes nothing for them. On release, a
sticky per-slot flag records a bad data beat, and the job's end-of-job marker has ``eoj_status`` raised from OK
to READ_ERROR. A control read error goes to jobq in ``err`` and does not touch the data path.

Scratch reads of transform-precoded jobs
----------------------------------------

Phase 2 of a TP job reads its scratch area through the unit. The end-of-job command of a job with ``phase2`` set
does not go straight to the end-of-job request. Once the job's last IQ tiles are requested, the planner stays in a
scratch state and takes smo_idft's requests on ``idft_rd_scr_req`` whenever its request register is empty, each as
one request of whole beats (``beats_m1 + 1``, up to 64) that the issue side splits at 4 KiB and at 24 beats as
usual. Its beats go back on ``rd_idft_scr_beat`` in the buffer's release order, with ``err`` from the response and
``last`` on the request's last beat. The request marked ``last`` ends the state, and a request with ``empty`` set
(always with ``last``) reads nothing. Only then is the end-of-job requested, so its marker follows every scratch
beat of the job and no channel or IQ read of a later job is issued before the last scratch read. Control reads of
later jobs still go out meanwhile.

A scratch request is an IQ request with a ``scr`` flag, which only steers its beats at the output. A bad
scratch beat therefore stops the job's reads and opens the slot's drop window like any data read: no scratch
AR of the job goes up from the edge that takes it, scratch requests of the job that have not started are
thrown away, and the job's end-of-job marker carries READ_ERROR. No abort goes
to smo_jobq, because the job's end-of-job command has already been taken. A job with ``phase2`` set
keeps its slot busy from its end-of-job command on, so this holds also for a TP job without a PRB.

An end-of-job command whose ``eoj_status`` is not OK is not held. smo_jobq sends FETCH_ERROR on it when a beat
of the group table fails in the second pass, and the job's last PRB command never comes then. smo_seq cancels
phase 2 only when it sees a bad data beat of the job or the job's end-of-job marker, and a job that stopped at
its group table may have neither before the marker. Holding the marker for smo_idft's closing request would
therefore wait for ever. The planner requests the marker at once after the job's last IQ tiles, and only then
waits in a state of its own for the job's closing request, which it takes and drops. Nothing of a later job is
planned before that request, so the planner still serves the scratch requests of one job at a time. For
example, a TP job whose group table fails after two PRBs is released as::

   CHAN(p0) CHAN(p1) IQ(p0)... IQ(p1)... EOJ(FETCH_ERROR)

and smo_idft, cancelled by that marker, sends its empty last request afterwards.

For example, a request of 64 beats at 0x10_0F80 reads 2 beats up to the page end, then 24, 24 and 14.

======================  ====  ============================================================================
port                    dir   use
======================  ====  ============================================================================
``idft_rd_scr_req*``    in    ``smo_scr_rd_req_t``, scratch reads of smo_idft, taken only while the job's
                              end-of-job command waits, or the closing request after an
                              end-of-job with an error
``rd_idft_scr_beat*``   out   ``smo_scr_rd_beat_t``, their beats in request order
======================  ====  ============================================================================

Ports
-----

Types are in ``rtl/smo_pkg.sv``. A name ending in ``*`` stands for the signals with that prefix, which for a
handshake are valid, ready and payload.

==============================  ====  ==========================================================================
port                            dir   use
==============================  ====  ==========================================================================
``m_axi_ar*``, ``m_axi_r*``     both  the read channels of the AXI4 manager port (:doc:`../interface`)
``jobq_rd_ctl_req*``            in    control reads of smo_jobq
``rd_jobq_ctl_beat*``           out   their beats in request order, with the error flag
``jobq_rd_cmd*``                in    PRB commands and end-of-job commands
``rd_jobq_abort*``              out   valid only, one pulse with the slot when a data read of a job fails
``rd_tile_data*``               out   channel, IQ and layer-symbol beats and end-of-job markers, in request
                                      order
``idft_rd_scr_req*``            in    scratch reads of smo_idft
``rd_idft_scr_beat*``           out   scratch beats, in request order
==============================  ====  ==========================================================================

Pipeline and latency
--------------------

============================== ===================================================================
path                           cycles
============================== ===================================================================
command to its channel's AR    4 (take, plan, request intake, burst issue), plus arready
R beat to reorder buffer       3 (input register, pointer lookup, then the RAM write and the ID step)
bad data beat to AR stop       0, no AR of the job goes up from the edge that takes the beat
bad data beat to drop window   2
buffer head to output          2 (RAM read, output queue), one beat a cycle
============================== ===================================================================

Storage
-------

================================ ============================================= ==========
storage                          contents                                      bits
================================ ============================================= ==========
reorder buffer, smo_ram_1r1w     512 x 320, beat data                          163,840
per-slot valid and error bits    320 + 320, flops                              640
command store, UE contexts       4 x 808, flops                                3,232
command store, rest of command   4 x 298, flops                                1,192
AR skid register                 valid, ID, beat address, length, slot,        61
                                 generation, data and bad flags
bad job flags                    one per slot and generation, flops            8
unread burst                     valid, ID, beats left, flops                  14
request list, smo_fifo           32 x 24, flops                                768
output queue, smo_fifo           4 x 533, flops                                2,132
read ID table                    32 x (9 + 1 + 1 + 2) + 32 busy bits, flops    448
                                 (pointer, slot, data flag, generation)
R write stage                    beat, ID, error, pointer, RAM write address   537
RAM read address                 copy of the head, flops                       9
================================ ============================================= ==========

The RAM wrapper maps the reorder buffer to 8 x 5 fakeregfile_64x64, exactly 20 KiB.

Throughput
----------

The reorder buffer is the limit. With in-order release a beat waits for the slowest burst ahead of it, so the
buffer must hold about 280 beats at 0.47 beats per cycle and a latency uniform from 240 to 720 cycles. The
testbench measures a full-slot job (273 PRBs, 8 layers, 12 data symbols, 304 beats a PRB) against that memory,
with no backpressure on the outputs.

====================================== ============================================================ ==========
test                                   result                                                       target
====================================== ============================================================ ==========
``make test T=rd_dma_perf_full_slot``  0.464 beats per cycle, 82,992 beats in 178,894 cycles         0.47
====================================== ============================================================ ==========

The table's figure is of 5defa48. Over seeds 505 to 508 (``python3 dv/run_tests.py --seed N
rd_dma_perf_full_slot`` on 89c0e36, before the job generations of 5defa48, which were not swept) the rate was
0.464 to 0.469 beats per cycle (176,944 to 178,969 cycles), so the unit sits a little under the plan's 0.47.
The test fails if the full-slot read stream takes more than the specification's 220,000-cycle limit. The rate
falls with a long-tailed latency of the same mean, as the plan states.

A full-slot precoding job (273 PRBs, 8 layers, 14 symbols, 100 beats a PRB) needs far less. The array spends
about 800 cycles on such a PRB, so the reads must keep up with 273 PRBs in 218,000 cycles, and the test fails
above that.

=========================================== ====================================================== ==============
test                                        result                                                 limit
=========================================== ====================================================== ==============
``make test T=rd_dma_prec_perf_full_slot``  27,300 beats in 85,478 cycles (0.319 beats per cycle)  218,000 cycles
=========================================== ====================================================== ==============

Synthesis
---------

Both builds synthesize on 5defa48, and their ``make pnr`` runs were laid out from these netlists:

============================================== ========== ====== ========= ================= ==============
run                                            area (um2) cells  registers layout estimate   ideal clocks
============================================== ========== ====== ========= ================= ==============
``make synth UNIT=smo_rd_dma``                 14,995     40,103 10,087    -17 ps            -88 ps
``make synth UNIT=smo_rd_dma BUILD=precoder``  14,981     39,838 10,089    -12 ps            -69 ps
============================================== ========== ====== ========= ================= ==============

Each holds 40 fakeregfile_64x64 (20 KiB) and no multiplier, and lists four flop memories: the two arrays of the
command store, the request list and the output queue. The command's TP fields (179 bits an entry), the scratch
reads, the AR skid register and the stop after a bad beat are part of these figures, and the uplink build is
30.1% of the array's 49,877 um2. In both builds the layout
estimate's worst path is ``jobq_rd_cmd`` to ``jobq_rd_cmd_ready`` (below), and the layouts meet it. Under ideal
clocks the worst path runs from ``jobq_rd_ctl_req_valid`` into the planner's IQ address, and it meets once the
port latency is given back (+91 ps and +110 ps).

The unit's one path from an input to an output is ``jobq_rd_cmd`` (slot and end-of-job flag) to
``jobq_rd_cmd_ready``, which drops the commands of a failed slot. It has a window of 0.1 T in ``syn/smo.sdc`` and
meets it by 72 ps (76 ps in the precoder build). Four structures keep the other inputs out of the long paths:

* The scratch ready waits for an empty request register, so ``jobq_rd_ctl_req_valid``, which takes the issue
  side first, does not reach ``idft_rd_scr_req_ready``. The issue side loads a request that reads at most every
  second cycle, so the scratch reads go out no later.
* The skid register behind the AR register takes a burst that fires while AR is held, so ``m_axi_arready`` loads
  only those two registers and not the reservations behind each burst.
* The issue side forms the push and burst flags of a planned request from registers, and
  ``jobq_rd_ctl_req_valid`` joins them at the last gate and at the data select. A control read always has beats.
* A bad beat on R reaches only the AR register, the skid register's valid and bad flags and the four flags of bad
  jobs, through the 32-to-1 lookup of its ID's slot and generation. The reorder buffer takes a bad job's burst
  from the skid register on the registered flags, one cycle later, which keeps R out of its unread counter. The
  worst of these paths, into the skid register's valid, keeps +58 ps (uplink) and -14 ps (precoder build) under
  ideal clocks, and +237 ps and +165 ps once the port latency is given back.

``rd_tile_data_ready``, ``rd_idft_scr_beat_ready`` and ``rd_jobq_ctl_beat_ready`` end in registers. Both builds were
laid out at 480 MHz and meet setup and hold at both corners, with their routed netlists proved equal to the RTL
(:doc:`../signoff`).

Two structures keep the R path and the release side short. The pointer lookup has the stage of its own described
above, so the 32-to-1 choice of the slot pointer ends in a register. Every address pin of the buffer RAM reaches
all 40 macros, about 220 fF, which one small cell drives in some 1.4 ns while unbuffered. Both RAM addresses
therefore come from registers that drive nothing else. The write address is loaded in every cycle from the
lookup, next to the pointer of the write stage, which is loaded only for a beat. The read address follows the
head only while the head's beat is there, the only time the RAM is read, and is zero otherwise. A plain copy of
the head was merged with the head by synthesis. The burst address step and the IQ symbol step add the carry of
the low bits (offset within the page, 26-bit stride) to the high bits from an increment made beside the sum.

Checker
-------

``smo_rd_dma_chk`` is bound to the unit and asserts:

* the head's valid flop agrees with the valid bit it stands for;
* R pipeline: the lookup finds each beat's own slot, the bypass only joins two beats of one burst, every looked-up
  beat is written in the next cycle into an empty slot reserved for its ID, the RAM write address equals the
  write stage's pointer, and the RAM read address equals the head whenever the RAM is read;
* every handshake: AR, the control read requests, the PRB commands, the control beats and the data items hold
  valid and payload until taken;
* AXI rules: ARLEN at most 23, aligned address, no burst crosses 4 KiB, an ID is not reused while open, R beats
  belong to an open ID, RLAST falls on the burst's last beat, rready stays high once up;
* quiet outputs in reset;
* data stream: first and last on exactly 2L beats of a channel tile, 24 of an IQ tile and 6 of a layer-symbol
  tile, markers only between tiles, and each IQ tile follows the channel of its own PRB or of the next one;
* bookkeeping: a beat lands only in an empty reserved slot, reserved plus filled slots stay within 320, the
  request list and output queue are never pushed full, the command store is never overfilled, an ID is handed
  out only while free, and an abort comes with its slot's drop window;
* unread bursts: only a data burst is handed to the reorder buffer, only while it has none, and its ID stays
  busy and is not open on the bus until its last bad beat (``a_unread_id``, ``a_unread_data``). The model of
  the reorder buffer above counts these beats like those from R;
* scratch port: requests and beats hold until taken, an ``empty`` request has ``last``, a request is taken
  only for the slot of the last end-of-job command, and no beat goes to smo_idft and smo_tile in the same cycle;
* failed TP jobs: the planner never holds an end-of-job command whose status is not OK for scratch reads
  (``a_scr_hold_ok``, from the status the checker records as the command is taken), and the only request it
  takes after such an end-of-job is empty (``a_scr_close_empty``).

Testbench
---------

``dv/units/rd_dma/tb_smo_rd_dma.sv`` holds an AXI read memory (random arready, latency per burst, out-of-order and
interleaved beats across IDs, random rvalid gaps, SLVERR and DECERR by address), a jobq stub that sends jobs of
random PRB commands and random control reads, and a model that writes the expected release order from the rules
above. Every beat is compared with the memory contents, tags and command, but a bad beat of a job after its first
one may carry any data, because it may not have been read. A job with a bad beat must show a prefix of its expected
items that holds the first bad tile, then its end-of-job with READ_ERROR. The test also checks that no burst of the
job is still open at its end-of-job, and that the abort came when it should. A monitor records the cycle in which
each AR first went up and fails every data AR of a job that went up after the cycle in which a bad beat of the job
was taken. An AR that was up by then passes. When no read error or reset can cut the stream, every data burst on AR
is also compared with the model's list of bursts (address and length, 24 beats at most, cut at each 4 KiB
boundary). The command driver takes jobq's shortcut after an abort and sends the end-of-job at once. The stub
starts a job on a slot while the older job of that slot may still have reads in flight, which is harder than what
jobq does.

========================== ===============================================================================
test                       contents
========================== ===============================================================================
rd_dma_directed_pages      channel and IQ tiles across 4 KiB pages, 1 and 8 layers, one and 14 symbols,
                           a job with no PRB, control reads of up to 32 beats at page ends
rd_dma_random_lark         random jobs, memory latency 240 to 720
rd_dma_backpressure_wren   heavy backpressure on arready, rvalid, tile and commands
rd_dma_short_latency_tern  latency 4 to 40, many jobs, errors
rd_dma_errors_hawk         errors in 60% of the jobs
rd_dma_reset_owl           reset in mid-traffic, a command taken in the first cycle after reset
rd_dma_perf_full_slot      the throughput measurement above
rd_dma_ctl_errors_finch    300 control reads among short jobs, errors on control and data reads, latency 4
                           to 60, so that a control read error next to a data read error is common
========================== ===============================================================================

Two tests aim at the reads stopped after a bad beat. They hold ``arready`` low in 80% of the cycles with a latency
of 4 to 60 cycles, so that bursts wait in the skid register and in the current request when a bad beat comes
back. On 5defa48 they had 62 and 146 beats that were not read (the count is in the log).

======================================= ==================================================================
test                                    contents
======================================= ==================================================================
rd_dma_no_read_after_error_egret        16 jobs, 60% of them TP, errors in 70% of the jobs, two scratch
                                        requests in flight
rd_dma_prec_no_read_after_error_grebe   precoder build, 20 jobs, 30% of them precoding and 60% TP, errors
                                        in half of the jobs
======================================= ==================================================================

The TP tests give a job ``phase2`` with the chance ``+TP_PCT`` and a list of up to seven scratch requests
of 1 to 64 beats, some across a page end, the last one empty in 40% of the jobs. A stub of smo_idft sends
them in job order. The end-of-job command carries FETCH_ERROR with the chance ``+FETCH_ERR_PCT`` (20% unless
given). For such a job the stub behaves as smo_idft after a cancelled go: it sends only an empty last request,
and only once the job's end-of-job marker or a bad data beat of the job has come out, which is when smo_seq
would send the go. The model expects no scratch read of the job. Every scratch beat is compared with the memory and its ``last`` flag, the data bursts on
AR with the model's list (scratch reads after the job's last IQ tile, before any read of the next job),
and the end-of-job marker must follow every scratch beat of its job unless the job failed, when the beats
may stop at a request boundary. With ``+SCR_AHEAD=1`` the stub keeps one request in flight, so a bad beat
comes back before the next request, and with ``+SCR_IGNORE_ERR=1`` it goes on sending after a bad beat.
The test then fails on any scratch read of the job issued after a request the stub sent once it had seen
the bad beat.

=================================== =========================================================================
test                                contents
=================================== =========================================================================
rd_dma_tp_scratch_pages             70% TP jobs, no errors, ARs compared with the model
rd_dma_tp_scratch_backpressure      the same with heavy backpressure, the stub and the scratch port slow
rd_dma_tp_scratch_errors            errors in 60% of the jobs, two requests in flight
rd_dma_tp_scratch_only_errors       errors on scratch reads only, one request in flight, the stub sending
                                    only the empty last request after a bad beat
rd_dma_tp_scratch_drop_after_error  errors on scratch reads only, the stub going on after a bad beat
rd_dma_prec_tp_mixed_heron          precoder build, precoding, detection and TP jobs
rd_dma_tp_fetch_error_ibis          only TP jobs, 60% of them ending with FETCH_ERROR, no read errors, ARs
                                    compared with the model
rd_dma_tp_fetch_error_stork         only TP jobs, half of them ending with FETCH_ERROR, read errors in 60%
                                    of the jobs, one scratch request in flight, slow tile and scratch ports
=================================== =========================================================================

On a copy of the design, the drop after error test failed when scratch requests were not thrown away in
the drop window, and ``rd_dma_tp_scratch_pages`` failed when the end-of-job did not wait for the
scratch requests. With the planner that held every end-of-job with ``phase2``, both FETCH_ERROR tests,
``rd_dma_tp_scratch_pages``, ``rd_dma_tp_scratch_only_errors`` and ``rd_dma_tp_scratch_drop_after_error``
stopped on the testbench's watchdog. With ``a_scr_hold_ok`` added to that planner,
``rd_dma_tp_fetch_error_ibis`` failed on the assertion at the first such end-of-job.

The precoder build has its own list, built with ``PRECODER = 1``. A job is a precoding job with the chance
``+PREC_PCT``, and jobs alternate between the two slots, so precoding and detection jobs are in flight together.

================================== ===========================================================================
test                               contents
================================== ===========================================================================
rd_dma_uplink_ignores_precode_kite uplink build, every command with ``precode`` set, read as detection PRBs
rd_dma_prec_directed_pages         the directed jobs above and a precoding job whose layer-symbol tiles start
                                   at every offset from a page end (splits 3+3, 2+4, 1+5, 5+1 and none), one
                                   PRB with a single symbol and one with all 14
rd_dma_prec_mixed_robin            half of the jobs precoding, latency 240 to 720
rd_dma_prec_backpressure_plover    as rd_dma_backpressure_wren with half of the jobs precoding
rd_dma_prec_short_latency_gull     latency 4 to 40, errors, half of the jobs precoding
rd_dma_prec_errors_shrike          errors in 60% of the jobs, 70% of them precoding, so that bad beats fall in
                                   layer-symbol tiles
rd_dma_prec_reset_jay              reset in mid-traffic with precoding and detection jobs
rd_dma_prec_perf_full_slot         a full-slot precoding job, see Throughput
================================== ===========================================================================

Each test also counts the beats that follow a beat of the same ID in the cycle before, which take the bypass, and
fails if a run of 1,000 beats or more has none.

All run under the simulator and build with Verilator (``--binary --timing --assert``).

Limits
------

* The command store holds four commands, so short PRBs (one or two data symbols) keep about three PRBs in
  flight. That is enough for the rate the datapath reaches on such jobs, but it was not measured.
* The beats of a burst that was not raised take only the cycles with no beat on R, one burst at a time, and
  the bursts behind it in the skid register wait for them. A job that fails while the memory streams R at every
  cycle is slow to drain, though nothing is read for it.
* The flags per slot and generation assume, as the drop window does, that at most three older jobs of a slot still
  have reads out when a job of that slot runs. smo_jobq reuses a slot only once the job in it has completed.
* The unit relies on jobq issuing a control read only when it can take all of its beats, as the interface
  requires. A stalled control beat at the buffer head stops all data behind it.
