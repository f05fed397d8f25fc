Formal proofs
=============

``make formal`` proves, with SymbiYosys, the properties that random simulation is most likely to miss: that data
leaves in order with nothing lost or duplicated, that a buffer slot belongs to one owner at a time, and that
progress comes within a stated bound. It covers the shared FIFO and register slice, the read reorder buffer and the
write DMA's job accounting, each at a small size and each with a full proof, and gives a bounded proof that
smo_idft's scratch reads keep the ordering rule of transform precoding. Beside these it runs the eqy proof of every
surviving mutant that is listed as equivalent to the design.

Every job lives in ``dv/formal/<unit>/`` as one ``.sby`` file and one harness module. ``make formal`` runs the jobs
one after the other, each with ``sby -j $(JOBS)``, and the equivalence proofs beside them. It fails unless every
task of every job and every equivalence proof ends in PASS, so a failed property, an induction step that does not
close, a time-out or a tool error all fail it. Each job sets its own time-out, 10 minutes a task for the FIFO, 20
for smo_idft and 30 for the reorder buffer and the write DMA. A single job runs from the repository root as, for
example, ``sby -f --prefix build/formal/rd_dma dv/formal/rd_dma/rd_dma.sby``, with a task name at the end to run
one task.

How the proofs are built
------------------------

Each harness instantiates the unit, drives its inputs freely within the assumptions listed below and checks its
properties as immediate assertions, which is the form the proof tool reads. Ordering and loss are checked with a
tracked item. The solver picks one word, beat or burst of its choice, and the harness counts how many items are
ahead of it. The item must come out exactly when that count runs out, with its own data. Because the solver may
pick any item and any data, this rules out reordering, loss and duplication for all of them.

Every task but that of smo_idft is a full proof by k-induction. For that the harness also asserts invariants that
tie the unit's internal state to its own bookkeeping (pointers against counts, slot owners, where the tracked item
sits). These invariants are proved together with the properties, never assumed. Every proof task has a cover task
beside it that must reach the interesting cases (a full FIFO, a wrapped buffer, the tracked item leaving, the
longest wait), so a proof cannot pass only because its assumptions rule everything out.

The reorder buffer, the write DMA and smo_idft take their sizes from package constants, not from parameters. Their
jobs therefore copy the packages into the proof's work folder with a few constants replaced
(``dv/formal/resize_pkg.py``), which stops if a constant is not found exactly once. The RTL files are read as they
are.

Proofs
------

==========================  =========================================  ==================  =====  ==============
Job and task                Unit and size                              Proof               Cover  Engine
==========================  =========================================  ==================  =====  ==============
``fifo`` flops_depth1       smo_fifo, 8 bits, depth 1                  k-induction, 8      16     Yices
``fifo`` flops_depth4       smo_fifo, 8 bits, depth 4                  k-induction, 8      16     Yices
``fifo`` flops_depth5       smo_fifo, 8 bits, depth 5                  k-induction, 8      16     Yices
``fifo`` ram_depth96        smo_fifo, 46 bits, depth 96 (RAM path,     k-induction, 8      12     Yices
                            three fakeregfile_32x46 rows)
``fifo`` skid               smo_skid, 8 bits                           k-induction, 8      16     Yices
``rd_dma`` rob              smo_rd_dma_rob, 8 slots, 4 read IDs,       k-induction, 3      20     Bitwuzla
                            8-bit beats, request list of 4
``wr_dma`` accounting       smo_wr_dma, 4 writes outstanding,          k-induction, 6      16     Bitwuzla
                            2 job slots, 8-bit beats
``idft`` fences             smo_idft, one TP UE of N = 6, one data     bounded, depth 40   40     ABC ``bmc3``,
                            symbol, step engine and fixed waits cut                               Yices (cover)
==========================  =========================================  ==================  =====  ==============

The number after k-induction is the induction length, which is also the depth of the base case checked from
reset. The cover column gives the depth of the cover task. The reorder buffer and the write DMA use Bitwuzla, which
closed the reorder buffer's induction in two minutes where Yices had not finished after nine.

FIFO and register slice
~~~~~~~~~~~~~~~~~~~~~~~

Both sides are driven freely, and reset may come at any cycle. Proved for each size:

* the tracked word leaves after exactly the words that were ahead of it, with its own data;
* ``count`` equals the words held, which never exceed the depth;
* no push is taken when full and no word is offered when empty;
* ``in_ready`` is high exactly when the FIFO is not full, from the second cycle after reset;
* an offered word stays valid and unchanged until taken;
* a held word is offered at once by the flop FIFO and the register slice, and within one cycle by the RAM FIFO.

The RAM FIFO proof reads the ``fakeregfile_32x46`` macro through a two-state model of its pins
(``dv/formal/fifo/fakeregfile_32x46.sv``). The simulation model's handling of unknown enables is left out,
because the prover has no X.

The cover task showed that a full FIFO never takes a word, even in a cycle where it also hands one out, because
``in_ready`` is registered from the count.

Read reorder buffer
~~~~~~~~~~~~~~~~~~~

The harness plays the burst issue side and the AXI memory. Constants replaced: ``SMO_ROB_BEATS`` = 8,
``SMO_AXI_DATA_W`` = 8, ``SMO_AXI_ID_W`` = 2, ``SMO_AXI_READ_IDS`` = 4 and ``RD_META_DEPTH`` = 4. The output
queue keeps its four entries. The environment may:

* push a request of 0 to 12 beats whenever the request list has room;
* reserve a burst of 1 to 8 beats of requests already pushed, in order at the tail, on any ID that is not busy,
  when that many slots are free (a released slot counts as free from the next cycle);
* return the beats of open bursts in any interleaving across IDs, in order within an ID, from the cycle after
  the reservation, with any response code, also two beats of one ID in consecutive cycles;
* hand an open burst back to the unit, to be filled with bad beats, after which the memory sends no beat of it;
* take the output whenever it likes.

Proved:

* the lookup stage finds each beat's slot, from the read ID table or through the bypass of the write stage, and
  the bypass joins only two beats of one burst;
* a beat is written only into an empty slot that its own burst reserved, at the position its beat count gives,
  so no beat of one ID overwrites a slot of another, and each slot is filled once per reservation. The RAM write
  address register holds the write stage's slot, and the RAM read address equals the head while the head's beat
  is there;
* slots are released in reservation order, each once and only when filled;
* the tracked beat leaves as the item its request position predicts, with its data and error flag and its
  request's tags (kind, slot, symbols, command entry, silent, first, last, retire), and no item leaves that was
  not requested;
* the output queue is never pushed when full, and an ID stays busy while its burst has beats due;
* from the fifth cycle after the last beat up to and including the tracked one is taken on the R channel, an
  item is offered in every cycle until the tracked beat has left. With a ready consumer, a beat whose burst and
  all earlier beats are in therefore leaves at most 5 + n cycles after the last of them was taken, where n is
  the number of items ahead of it.

The cover task also reaches a tracked beat of a handed-over burst at the output.

Write DMA job accounting
~~~~~~~~~~~~~~~~~~~~~~~~

The packer and the writer are cut out of ``smo_wr_dma``, so the bursts they queue, their slots, the end-of-job
and report-done items and the byte counts come from the solver. The accounting, the AW, W and tag queues and the
AXI ports are the real RTL. Constants replaced: ``SMO_AXI_MAX_WRITES`` = 4 and ``SMO_AXI_DATA_W`` = 8. The
environment follows the writer's contract:

* every burst pushes its AW entry and its response tag in the same cycle, and only with room in both queues;
  W beats are pushed only with room;
* a job's byte counts come before its end-of-job item and its bursts before both end items, and nothing of a
  slot's next job comes before the cycle in which the unit decides that the previous job is done (the cycle
  before its done pulse). In that cycle any item of the slot may come;
* the end-of-job item and the report-done item never come in the same cycle, because the writer passes one item
  a cycle;
* the subordinate answers accepted bursts in order, with any response code. It is not held back until the last
  W beat, which allows more than AXI does.

Proved:

* each slot's outstanding count equals the bursts of that slot queued and not yet answered, so every issue and
  every response is counted once, in its own slot;
* every response pops the tag of the burst it answers, and a completion entry's response gives one
  ``wr_jobq_cpl_resp`` pulse with its error bit;
* ``wr_jobq_done`` comes exactly one cycle after the unit's decision, which it takes only after both end items of
  the slot and while no burst of the slot is outstanding, with the end-of-job status (WRITE_ERROR if that is OK
  and a response of the slot failed) and the byte count of the job;
* an end-of-job item, report-done item, byte count or burst of the slot's next job that comes in the decision
  cycle is counted for the next job, which is then reported in turn. The cover task reaches each of these;
* a slot whose end items are in and whose responses have all returned is reported within two cycles. The cover
  task reaches the two-cycle case, in which the other slot is reported first.

Read fences of smo_idft
~~~~~~~~~~~~~~~~~~~~~~~

The harness plays the job queue, smo_sinr, smo_seq with the array, the tile buffers, the read DMA and the write
DMA's two levels. The solver picks one beat of the address space at reset. The harness counts the beats that the
unit hands to the write port since the job's go, works out the address of each beat from the first beat of its
burst, and notes the count at the last write to the picked beat. The harness drives ``wr_idft_ack_beats`` of the
job's slot itself. It starts at zero at go, never falls and never passes the beats sent, and otherwise takes any
value in any cycle. ``wr_idft_p1_done`` of the job's slot may rise in any cycle and then stays set. The levels of
the other slot are free. The packages are copied with ``SMO_AXI_ADDR_W`` = 14 and ``SMO_TP_ACK_W`` = 6, and
``dv/formal/idft/one_size.py`` rewrites the size and plan tables so that every index gives the entries of N = 6 (M1
= 12, M2 = 6). Without that, the tables become ROMs of 1,024 entries that the bit-level flow turns into some 600,000
flop bits. The environment:

* starts a job at once after reset and every time the unit is idle, never cancelled, with one TP UE of N = 6,
  one data symbol and its scratch area at 0xD80, so that the intermediate half (0xF00 to 0x107F) crosses 4 KiB
  after four beats and both its writes and its pass-2 reads are cut there;
* hands the array and the tile buffers over at once and keeps ``seq_idft_op_ready`` set until done;
* returns the result tag of every operation at the array's own latencies (8 cycles for a sum, 5 for a whitened
  word) with free data, which reaches no property once the step engine is cut (below);
* returns scratch beats of the job's slot only for beats that were requested, at any time and with any error
  flag, and beats of the other slot at any time;
* takes requests, write beats, samples and done whenever it likes.

Proved, in every cycle up to the depth:

* a scratch read request other than the closing one is issued only while ``wr_idft_p1_done`` of the job's slot
  is set (``a_read_after_p1``);
* a request that covers the picked beat, after the unit has written it, is issued only once the acknowledged
  count has reached the count at that write (``a_read_after_ack``);
* every request carries the job's slot (``a_read_own_slot``).

The unit's storage, the twiddle values and the tile and array data reach no property, and the tool removes them
before the proof. The real unit still needs far more cycles from go to its first pass-2 read than a solver
unrolls from reset within the job's time, so the job cuts its slow parts to free values. The step engine (the
four contexts, the pair slots and tile engine, the twiddle walk's row count, the result counts and the sample
collection), the counters of the weight loads and the turn register, the count of vectors done in a pass-1 step
and the column of the drain's tile reads take a free value in every cycle. A step, a weight load, a turn or the
tile reads of a drain word may then end in any cycle. Of the drain's column count (``drain_col_q``) only the four
column bits are cut. Its top bit ends the tile reads of a word, and it stays, because with the whole count free
the reads of a word can end twice and the drain then writes a word that does not exist, which breaks
``a_read_after_ack``. The tile words that the drain reads are cut too. They reach only the data of the
intermediate beats, which no property reads, and without the cut the beat's register slice keeps both drain banks
in the model.

The fill, the drain's write beats and addresses, ``sent_q``, the fence mark and ``fence_ok_q``, the read walker
(``smo_idft_rd``, with its lead and its order) and the job's control stay as they are. The walker goes from the
pass-1 reads straight on to pass 2, so its first pass-2 request waits for the fence of the symbol and not for the
control's state. The job counts the registers it cuts (36) and stops with an error if a name is no longer in the
unit. Registers that reach no property, such as the twiddle walk's phase, the slot vectors and the sample banks,
are removed by the tool before the cut and are not in the list.

The cut model can do everything the unit can and more. The depth of 40 is set by the cover task, which reaches the
first pass-1 read in step 13, the first intermediate write in step 26 and a pass-2 read of the picked beat in step
38 (a06d284). Within the bound the proof therefore sees every order of pass-1 reads, intermediate writes, their
acknowledgements and pass-2 reads that the cut model allows, and shows that none breaks a fence. Note that the
bound counts cycles of the cut model, so it covers no trace of the real unit as long as its first pass-2 read, and
a full proof would need invariants that tie ``sent_q``, the walker's addresses and the states together. Because
the step engine is cut, the step end at the last write and the twiddle walk ahead of its leaf rest on the unit's
simulations and the checker's ``a_twiddle_after_leaf``.

Assertions in simulation
------------------------

Each proved property is also written as a concurrent assertion in the unit's bound checker, so it runs in every
unit and top-level test. There the tracked item is not chosen by a solver. It is the next word or request taken
while none is tracked, and the tracked beat of a request moves on by one with each request.

=================  ================================================================================================
Checker            Assertions
=================  ================================================================================================
smo_fifo_chk       ``a_held_max``, ``a_push_not_full``, ``a_valid_not_empty``, ``a_ready_when_room``,
                   ``a_held_offered``, ``a_count_held``, ``a_track_inside``, ``a_track_order``, ``a_out_hold``
smo_rd_dma_chk     ``a_rob_alloc_free``, ``a_rob_beat_slot``, ``a_rob_bypass_burst``, ``a_rob_write_slot``,
                   ``a_rob_beat_written``, ``a_rob_lookup_written``, ``a_rob_slot_owner``, ``a_rob_write_addr``,
                   ``a_rob_read_addr``, ``a_rob_release_order``, ``a_rob_no_extra_item``, ``a_rob_id_busy``,
                   ``a_rob_track_arrived``, ``a_rob_track_item``, ``a_rob_progress``, ``a_out_room``
smo_idft_chk       ``a_p1_fenced`` (on the read's own slot), ``a_intermediate_fenced`` (the unit's count of
                   intermediate beats against the acknowledgements), ``a_read_after_write_ack`` (from the ports: a
                   record of the beats written since go, each with the count at its last write, checked on every
                   beat of every request)
smo_wr_dma_chk     ``a_acc_response_own``, ``a_acc_count_0`` and ``_1``, ``a_acc_cpl_resp``, ``a_acc_cpl_error``,
                   ``a_acc_done_decided``, ``a_acc_done_items``, ``a_acc_done_drained``, ``a_acc_done_status``,
                   ``a_acc_done_bytes``, ``a_acc_done_soon_0`` and ``_1``, ``a_b_tagged``, and for the
                   assumptions ``a_acc_burst_tagged``, ``a_acc_end_items_apart``, ``a_acc_eoj_once``,
                   ``a_acc_rpt_once``, ``a_acc_bytes_before_eoj``, ``a_acc_burst_before_end``, ``a_aw_room``,
                   ``a_tag_room``, ``a_w_room``
=================  ================================================================================================

In the full unit ``a_rob_alloc_free`` checks the real issue side's reservation, which the proof replaces, and the
last group of the write DMA checks in simulation the writer's contract that its proof assumes. The invariants that
only serve the induction are not repeated in the checkers. These assertions pass in ``make test T='common*'``,
``T='seq*'``, ``T='rd_dma*'``, ``T='wr_dma*'`` and ``T='top*'``.

smo_idft_chk is bound in the unit testbench and in every top-level test, so its fences run in the ``idft_*`` tests
of ``dv/units/idft`` and in every top-level TP job. ``a_read_after_write_ack`` fired on the unit testbench's
deliberate test bug of pass 2 reading ahead of the acknowledgements (with a memory latency of up to 300 cycles).
The memory side of the same rule is checked by the top-level scoreboard on every scratch read
(``check_scratch_read`` in ``dv/tb/smo_tb_scoreboard.svh``). No beat may be read with a write to it unanswered or
before the bytes the model expects were written and answered, and no channel or IQ read of a later job may come
before. Only TP jobs read scratch, so this check runs in the ``top_tp_*`` tests.

Checking the proofs
-------------------

Each deliberate test bug below was applied to a copy of the RTL under ``build/`` and the proof was run against the
copy. Each one failed the proof. FAIL means a counterexample from reset and UNKNOWN an induction step that did not
close, and both fail ``make formal``. The results of r1 to r3 and w1 to w4 are of the RTL with the reorder buffer's
lookup stage and the write DMA's decision-cycle rule.

====  ==================  ===================================================================  ======================
Bug   File                Change                                                               Proof result
====  ==================  ===================================================================  ======================
f1    smo_fifo.sv         flop read pointer wraps to 1 instead of 0                            UNKNOWN, pointers
f2    smo_fifo.sv         ``in_ready`` from the current count instead of the next one          FAIL, ready when room
f3    smo_fifo.sv         RAM bypass taken while a RAM read is in flight                       FAIL, word count split
f4    smo_fifo.sv         RAM read started with two words already in the buffer                FAIL, buffer front
f5    smo_fifo.sv         output buffer shifts on every pop                                    FAIL, buffer word
f6    smo_skid.sv         ``in_ready`` ignores a full skid register                            FAIL, ready when room
r1    smo_rd_dma_rob.sv   an ID's slot pointer wraps one slot early                            UNKNOWN, ID pointer
r2    smo_rd_dma_rob.sv   the buffer RAM read at the next head instead of the head             UNKNOWN, tracked item
r3    smo_rd_dma_rob.sv   no bypass: a beat right after one of its ID takes the table pointer  UNKNOWN, lookup slot
r4    smo_rd_dma_rob.sv   the last flag of a handed-over burst's beats one beat early          UNKNOWN, input register
w1    smo_wr_dma.sv       done without waiting for the slot's responses                        FAIL, decision ready
w2    smo_wr_dma.sv       a response retired in the slot of the burst being queued             FAIL, slot count
w3    smo_wr_dma.sv       every response of a slot marked as a write error                     FAIL, slot flags
w4    smo_wr_dma.sv       an end-of-job item dropped in its slot's decision cycle              FAIL, slot flags
i1    smo_idft.sv         ``fence_ok_q`` always set, so pass 2 reads without waiting for the   FAIL, step 24
                          acknowledgements
i2    smo_idft.sv         ``fence_ok_q`` set with one beat short, so pass 2 reads with the     FAIL, step 31
                          last intermediate beat unacknowledged
i3    smo_idft.sv         pass 1 starts without waiting for ``wr_idft_p1_done``                FAIL, step 11
====  ==================  ===================================================================  ======================

``python3 dv/formal/idft/planted_bugs.py`` applies i1 to i3 to copies under ``build/formal/idft_bugs/`` and runs
the proof task on each. i1 and i2 fail ``a_read_after_ack`` and i3 fails ``a_read_after_p1``, in the step given.
i1 is also the unit testbench's own test bug of the same name. The other bugs have no script and were applied by
hand.

A further change to smo_skid (loading the main register from the input whenever a word is pushed) passed the
proof. It is equivalent, because the register slice takes a word only while its skid register is empty.

f2, f4, r1, r2, w2 and w3 were also run in the unit testbenches, and the new checker assertions fired on each. In
simulation r1 to r3 failed ``rd_dma_random_lark`` (``a_rob_beat_slot``, and for r2 a wrong control beat), and w2
and w3 failed ``wr_dma_random_errors`` (``a_acc_count_0``, ``a_acc_done_status``). w4 passed
``wr_dma_finish_cycle``, whose decision-cycle item is a report-done item, so for the end-of-job item only the proof
catches it.

Equivalence of surviving mutants
--------------------------------

A mutant that survives its tests and cannot be caught is proved equivalent to the design with eqy (see
:doc:`mutants` for how rows are drawn and judged). Each row of ``dv/mutants/proved_equivalent.tsv`` names its
proof, a command of the form ``python3 dv/mutants/prove_survivor.py ID --control OTHER``. ``make formal`` runs every
one of them through ``dv/mutants/run_equivalence_proofs.py``, all at once, and fails unless each ends in PASS
within 30 minutes.

The script extracts ``rtl/`` as committed into a folder of its own under ``build/formal/equivalence/ID/``, applies
the row to a second copy and runs eqy with the unit's top module from the first copy as gold and from the second
as gate. Both sides are read by the same frontend (``read_slang``) with the same parameters. Registers start from
zero on both sides and reset is a free input. eqy matches the nets of the same name in gold and gate, and we
collect every matched net and port into one partition, which eqy's sby strategy proves with ABC, latch
correspondence (``lcorr``) first and then PDR. A PASS therefore means that every matched net and every output of
the changed copy equals the design's in every cycle of every input sequence.

We group the partitions because eqy's default of one partition per net bit gave thousands (3,538 for smo_seq),
each paying the prover's start-up. Naming a single partition instead crashes eqy's partitioner once black boxes
are present. eqy's buffers on named nets are left out (``insbuf off``) to save the time of turning the model into
gates, and a trace found by PDR is not replayed into a waveform, because on the job queue the replay took longer
than the proof. The counterexample stays in the work folder.

Submodules that a row does not touch are read as black boxes on both sides. Their inputs are compared like
outputs, and their outputs are free, so the result holds whatever the boxes contain. A net that the change alters
without the difference ever reaching a port is left unmatched, and the proof then has to show that it stays
hidden. m10 (the read QoS tied to ones) is no control, because eqy does not compare a port that a constant drives
(see "What is not covered").

The same job then runs on the control, a row of the same unit that the tests kill and that lies in a kept module,
and it must end with a trace. A proof counts only when the row's job passes in both builds (``PRECODER`` 0 and 1)
and the control's job fails with a trace. A unit without a ``PRECODER`` parameter needs one job for both builds.
The control runs in the detection build only, because it shows that the job can fail and the other build differs
in one parameter. A job counts only when eqy and every partition agree, PASS everywhere or a partition with a
trace. An undecided partition, a time-out (20 minutes a partition unless set) or a tool error decides nothing and
fails the proof. A job also fails when no logic of the row's file is left in it, for example because the file lies
inside a black box.

The jobs of one proof (each build, and the control) run side by side, each in a folder of its own named after its
row. Under ``make -j``, as in ``make ci``, every job first waits for a slot of make's jobserver, so the proofs
share the cores with the other steps. The seconds printed for a job count from its start, but note that the 30
minutes of a proof include the time its jobs waited for their slots. Each job also prints its peak memory, the
largest resident size of any program it started. Within one ``make formal`` a control whose job is exactly the
same for several rows (same top, black boxes, unmatched nets, build and time-out) runs once, for the first row that
reaches it, and the other rows take its verdict and name its log. m20, m51 and m53 share m54 in this way. m14 and
m42 both take m16 as control, but their jobs box different modules, so each runs its own. A proof started by hand
always runs its control itself.

.. list-table::
   :header-rows: 1
   :widths: 8 44 30 18

   * - Row
     - Top and black boxes
     - Left unmatched
     - Control
   * - m14
     - smo_jobq, with smo_jobq_val and the RAM boxed
     - ``u_gen.first_cmd_q`` and ``u_gen.prb_cmd``
     - m16
   * - m20
     - smo_seq, with smo_seq_eng and smo_seq_out boxed
     - none
     - m54
   * - m51
     - as for m20
     - none
     - m54
   * - m53
     - as for m20
     - none
     - m54
   * - m42
     - smo_jobq, with smo_jobq_gen and the RAM boxed
     - ``val_req_grant`` (top and validator port)
     - m16
   * - m56
     - smo_ldl_out alone, one job for both builds
     - none
     - m55
   * - m68
     - smo_idft_rd alone, one job for both builds
     - ``row_q``, ``next_row`` and ``rows``
     - m67
   * - m71
     - smo_idft_phase alone, one job for both builds
     - none
     - m72
   * - m76
     - smo_wr_dma_tp alone
     - none
     - m75
   * - m79
     - smo_rd_dma, with smo_rd_dma_issue and the RAM boxed
     - none
     - m08
   * - m80
     - as for m79
     - ``u_plan.cur_phase2_q``
     - m08
   * - m84
     - smo_demap alone, one job for both builds
     - none
     - m04
   * - m92
     - a scope cut out of smo_wr_dma_pack: the flops of ``tok_offer_q`` and ``tok_wait_q`` and the cells of
       ``tok_push`` (5 cells), one job for both builds, with ABC's ``scorr`` in place of ``lcorr``
     - ``tok_offer_q``
     - m91
   * - m105
     - smo_idft_rd feeding smo_rd_dma_plan, in the scope ``dv/mutants/scopes/smo_idft_rd_plan_scope.sv``
     - the request between the two (``req``, ``u_rd.req_q``, ``u_rd.idft_rd_req``, ``u_plan.idft_rd_scr_req``),
       ``u_rd.beats`` and ``u_plan.emit_req``
     - m106
   * - m104
     - a scope cut out of smo_idft: the flops of ``tw_mask_q`` and ``tw_req_q`` and the twiddle generator's first
       register stage (60 cells), one job for both builds
     - ``tw_mask_q``
     - m103
   * - m108
     - a scope cut out of smo_idft: the cells of the two expressions that read ``pre`` (10 cells), one job for
       both builds
     - none
     - m107

The reason each row is equivalent is given in ``proved_equivalent.tsv``, and :doc:`mutants` groups the rows by kind. The scope of each
job is kept small to hold its time. After a generic gate mapping, smo_jobq with only its generator kept is about
40,000 cells and with only its validator about 53,000, so each row of the job queue boxes the half it does not
touch. The control m16 (``cpl_busy`` inverted in smo_jobq_cpl) lies outside both. m14 also leaves ``prb_cmd``
unmatched, because the generator forms that command in every cycle and registers it only when it issues one, so
the net differs from the first cycle while the registered command does not. m56 is proved on smo_ldl_out alone,
which smo_ldl instantiates once, so equal ports there give an equal smo_ldl. The top of smo_ldl holds wide banks
that take over ten minutes to turn into gates before the prover starts. The read DMA's proofs keep the reorder
buffer, where their control m08 lies, and box only its RAM. The demap control is m04, because m83 indexes a lane
out of range, which eqy's frontend refuses.

m92 resets the write DMA packer's ``tok_offer_q`` to one, so the register differs between the two copies after
every reset. An eqy job on the whole packer splits into 1,058 partitions, because the frontend reads its per-UE
word accumulator ``acc_q`` as a memory with 1,056 write ports, and eqy makes a partition of each write enable. So
m92 is proved on a scope (below) that holds only the flops of ``tok_offer_q`` and ``tok_wait_q`` and the cells of
``tok_push``, the one reader of ``tok_offer_q``. In the scope ``scorr`` pairs ``tok_push``, which is equal in both
copies, and the register difference never reaches a pair.

m105 changes only the address and length of the empty request that closes smo_idft_rd's reads. Those fields
differ at the unit's port, so a proof on smo_idft_rd alone must fail. Their only reader in the design is
smo_rd_dma_plan, which takes them only from a request that is not empty. The proof therefore runs on a scope of its
own, ``dv/mutants/scopes/smo_idft_rd_plan_scope.sv``, in which smo_idft_rd feeds the planner directly. The scope's
ports are those of both units, apart from the request itself, of which only the valid, the ready, the slot and the
``last`` and ``empty`` flags are brought out. ``prove_survivor.py`` reads such a file beside the RTL when the row
names it under ``extra``.

Two survivors, m78 and m86, have no proof and are waived (``dv/mutants/waived.tsv``, :doc:`known_issues`). For m78
the job queue's UE record RAM would have to be unboxed, and its macro model does not elaborate in eqy's frontend.
For m86 eqy on smo_seq finds a difference with smo_idft's busy flag as a free input.

Proofs on a scope of smo_idft
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

smo_idft is too large for an eqy job of its own within ``make formal``, because its banks and step table alone
take gigabytes and many minutes to turn into gates, and the packer's job of m92 runs over a thousand partitions.
The rows m92, m104 and m108 are therefore proved on a scope, a
small set of cells cut out of the elaborated unit, and the rest of the unit is shown to be the same netlist in
both copies. ``prove_survivor.py`` does this for a row whose entry in ``ROWS`` names ``scope_cells`` (yosys
selections) or ``scope_lines`` (lines of the row's file, given by their text), in three steps:

1. Each copy is elaborated on its own with ``read_slang`` and ``prep`` of the unit, from ``rtl/`` at the same
   relative path in a folder of its own, so that the names yosys generates agree between the two. Neither
   smo_idft nor smo_wr_dma_pack has a ``PRECODER`` parameter, so one job covers both builds. The scope's cells are then moved into a module of their
   own (``submod``). Wires with private names between the scope and the rest first get public names made from
   their own, because ``submod`` would otherwise number them in an order that changes from run to run.
2. The rest of the unit, which we call the context, is written with the scope as a black box, so the scope's ports
   and their directions are part of it. The two contexts must be the same netlist line for line, once source
   locations are dropped and the module's connections are sorted (yosys writes them in no fixed order). Any
   difference fails the job, and eqy does not run.
3. eqy proves the gate copy's scope equal to the gold copy's, with the settings of the other proofs: registers
   start at zero, the scope's inputs are free, one partition, ABC's ``lcorr`` (``scorr`` for m92) and PDR.

Equal contexts fed by scopes whose outputs agree in every cycle for any inputs give equal units. In each cycle the
scope's inputs are equal because the contexts are, so its outputs are equal, and so is the next state of the
context. The argument holds for any choice of cells, so a poorly chosen scope can only make the proof fail. The
scope's inputs are free in the eqy job, which means that the proof never relies on what the context drives into
them.

The method has conditions, and the job checks them. Each line of ``scope_lines`` must be found exactly once in the
row's file, and the scope must hold at least one cell, or the job fails. The compare of step 2 is exact, so a row
that adds or removes a cell shifts the names yosys generates across the unit and fails there even when the change
is equivalent. The method therefore suits only rows that leave the netlist outside the scope unchanged. It also
relies on ``read_slang`` giving the same names in two runs of the same design, which has held in every run so far.
A difference of that kind fails a proof and never passes one. As for every proof, the scope must hold logic of
the row's file.

For m104 the two copies differ only in the reset value of ``tw_mask_q``. The scope holds the flops of
``tw_mask_q`` and ``tw_req_q`` and every cell that ``tw_mask_q`` reaches up to the generator's first register
stage, that is its rotation, quarter and lane-enable registers of stage 1. The cone also stops at the wires
``u_tw.lane_s`` and ``u_tw.lane_valid``, which carry ``tw_mask_q`` under other names, because ``lane_s`` holds
the enables of every later stage as well. We end the scope at stage 1 because the later stages are wide arithmetic
that the prover handles slowly. ``tw_mask_q`` itself is left unmatched, and eqy shows that the difference never
reaches a stage-1 register, as ``tw_req_q`` is 0 whenever the two copies of ``tw_mask_q`` differ.

For m108 the two copies elaborate to the same netlist, since the constant ``pass2`` removes ``pre`` from the logic
of that call. Here step 2 carries the proof. It shows everything outside the scope to be identical, and the job
also reports that the two scopes are the same netlist. eqy then proves the scope, the cells of the two expressions
of ``begin_step`` and ``kind_at`` that read ``pre``, equal. For two identical netlists this adds nothing, but it
runs so that the proof reads logic of the changed file.

The controls m103 (``ahead_count_q`` reset to ones) and m107 (``drain_rd_word_q`` reset to ones) are rows of
smo_idft that the tests kill. Both lie outside the scopes, so both fail at step 2, where the contexts differ in the
one line that holds the reset value. The control of m92, m91, changes the line of ``tok_push`` itself, so it lies
inside m92's scope. There the contexts are the same, and eqy fails on the scope with a trace, which shows in every
``make formal`` that step 3 can fail. The same was checked by hand in smo_idft with a deliberate test bug: with
``tw_req_q`` reset to 1 inside m104's scope the contexts were identical and eqy failed with a trace.

Run times
---------

The time of the whole ``make formal`` within the clean-clone CI run is given in :doc:`signoff` ("CI run time").
On its own, ``make formal JOBS=6`` on a clean clone of 4dd7335 on an idle machine passed in 13 minutes 25
seconds (``16 passed, 0 failed``), the jobs of m104 and m108 taking about 245 seconds each. The figures below were all taken
on the shared 8-core machine beside other jobs, so a quiet machine runs faster. No separate time is recorded for
the FIFO and write DMA jobs.

.. list-table::
   :header-rows: 1
   :widths: 16 52 12 20

   * - Job
     - Command
     - Commit
     - Result
   * - ``rd_dma``
     - ``sby -f -j 1 --prefix build/formal/rd_dma dv/formal/rd_dma/rd_dma.sby``
     - 5defa48
     - PASS, 165 s of processor time
   * - ``rd_dma`` rob_prove
     - ``make formal`` in a clean-clone ``make ci``
     - 627d3b7
     - PASS, 9.4 minutes, the last job to end
   * - ``idft``
     - ``sby -f -j 1 --prefix build/formal/idft dv/formal/idft/idft.sby``
     - a06d284
     - both tasks PASS, 120 s
   * - ``idft`` test bugs
     - ``python3 dv/formal/idft/planted_bugs.py``
     - a06d284
     - 3 of 3 caught, 61 s

The equivalence proofs are timed in seconds of wall time from the start of each job. m14 to m56 were timed in the
``make formal`` of a clean-clone ``make ci`` on 627d3b7, where each row still ran its own control. m68 to m84 were
run one at a time by hand, m92 with ``python3 dv/mutants/prove_survivor.py m92 --control m91`` on an idle machine,
and the others with ``python3 dv/mutants/run_equivalence_proofs.py`` and the row ids, m104 and m108 under ``make
-j3`` pinned to two cores. For m68 to m84 the commit is the one that added the proof and
recorded its run.

====  ================  ==============  ===============================  ============  =======
Row   Detection build   Precoder build  Control (detection build)        Whole proof   Commit
====  ================  ==============  ===============================  ============  =======
m14   PASS, 373         PASS, 369       m16 FAIL, 374                    374           627d3b7
m20   PASS, 114         PASS, 125       m54 FAIL, 110                    125           627d3b7
m42   PASS, 518         PASS, 520       m16 FAIL, 524                    524           627d3b7
m51   PASS, 113         PASS, 123       m54 FAIL, 118                    124           627d3b7
m53   PASS, 112         PASS, 120       m54 FAIL, 113                    121           627d3b7
m56   PASS, 50          the same job    m55 FAIL, 60                     60            627d3b7
m68   PASS, under 40    the same job    m67 FAIL, under 40               not recorded  b566a16
m71   PASS, under 40    the same job    m72 FAIL, under 40               not recorded  b566a16
m76   PASS, under 60    PASS, under 60  m75 FAIL, under 60               not recorded  b566a16
m79   PASS, under 40    PASS, under 40  m08 FAIL, under 40               not recorded  b566a16
m80   PASS, under 40    PASS, under 40  m08 FAIL, under 40               not recorded  b566a16
m84   PASS, 96          the same job    m04 FAIL, 112                    not recorded  b566a16
m92   PASS, 22, 433 MB  the same job    m91 FAIL in eqy, 23, 433 MB      23            70ddc3a
m105  PASS, 22          PASS, 21        m106 FAIL, 12                    not recorded  374f92e
m104  PASS, 87, 871 MB  the same job    m103 FAIL at step 2, 88, 846 MB  172           9889635
m108  PASS, 84, 828 MB  the same job    m107 FAIL at step 2, 88, 884 MB  176           9889635
====  ================  ==============  ===============================  ============  =======

The command ``run_equivalence_proofs.py m104 m108`` took 176 s in all, and no process of it used more than 0.9 GB.
Nearly all of a scope job is the two elaborations, 36 to 40 seconds each, which run one after the other in the
job's slot. The cut takes about 6 seconds a copy and eqy 1 to 3 seconds. Most of a job queue job is spent reading
the unit and turning it into gates, and PDR itself takes under half a minute for m14.

What is not covered
-------------------

* Only the sizes in the table are proved. The full sizes (320 slots and 32 IDs, 128 writes outstanding,
  512-bit beats) rest on the RTL being written in terms of the same constants, and on simulation.
* The RAM FIFO is proved only with three rows of ``fakeregfile_32x46``. Other macro tilings are checked by the
  RAM wrapper's unit tests.
* Reorder buffer: each beat's error flag is proved to travel with it, but the rest of the read-error path
  (``rob_top_err``, the sticky per-slot error and ``read_error`` on end-of-job markers, the job generation) is
  not proved, nor are the planner and the burst issue. The issue side in the harness may reserve a burst across
  two requests, which the real one never does.
* Write DMA: the packer and the writer are not proved, so the rule that a job's end-of-job item follows its last
  LLR burst rests on simulation, as do AW and W ordering and burst addresses. The proof assumes that nothing of a
  slot's next job reaches the accounting before the cycle in which the previous job is decided done. The job
  queue gives more than that, because it hands a slot to a new job only after the done pulse (read, not proved).
  The writer's one item a cycle is assumed too, and checked in simulation (``a_acc_end_items_apart``).
* The proofs count time in clock cycles and see reset once a cycle, so a reset pulse that starts and ends
  between two edges is not covered.
* smo_idft: the proof is bounded and holds for one size (N = 6), one data symbol, one TP UE a job, one scratch
  area and no cancelled job. With one symbol every pass-1 read comes before the first intermediate write, so
  pass-1 reads beside the writes of an earlier symbol are not reached. The ``last`` request and the second job
  are beyond the depth, and of the error path after the first pass-2 read only its first few cycles fall within
  it. The cut model lets a step, a weight load, a turn and a drain word's tile reads end in any cycle, which
  includes the unit's own timing but also orders the unit never takes. The write DMA's side is assumed, namely
  that ``wr_idft_ack_beats`` counts only answered beats in write order and that ``wr_idft_p1_done`` follows every
  phase-1 write. The harness records the writes of the running job only, so an unanswered write of an earlier
  job to the same place is outside both the proof and the checker.
* The other units (job queue, tile, array, sequencer, factorization, SINR, demapper) have no formal proofs of
  their properties. The eqy proofs only show sixteen one-line changes equivalent to the design, two of the job
  queue, three of the sequencer, one of smo_ldl_out, two of the read DMA, two of smo_idft_rd, two of smo_idft and
  one each of smo_demap, smo_idft_phase, smo_wr_dma_tp and the write DMA's packer.
* The equivalence proofs start both copies from zeroed registers and read only part of each unit. Their controls
  show only that each job can fail, and for m104 and m108 only at the context compare. :doc:`known_issues`
  ("Mutants") lists these limits.
* A row that only changes the constant on a port would pass its eqy proof, because eqy does not compare a port
  that a constant drives.
