Formal proofs
=============

``make formal`` proves, with SymbiYosys, the properties that random simulation is most likely to miss: that data
leaves in order with nothing lost or duplicated, that a buffer slot belongs to one owner at a time, and that
progress comes within a stated bound. It covers the shared FIFO and register slice, the read reorder buffer and the
write DMA's job accounting, each at a small size, and it runs the proofs of the mutants proved equivalent. For
smo_idft it gives a bounded proof that the unit's scratch reads keep the ordering rule of transform precoding.
Every job lives in ``dv/formal/<unit>/`` as one ``.sby`` file and one harness module, and the target fails unless
every task of every job ends in PASS. A failed property, an induction step that does not close, a time-out (set in
each job, at most 30 minutes a task) or a tool error all fail it. A single job runs from the repository root as, for
example, ``sby -f --prefix build/formal/rd_dma dv/formal/rd_dma/rd_dma.sby``, with a task name at the end to run one
task.

How the proofs are built
------------------------

Each harness instantiates the unit, drives its inputs freely within the assumptions listed below and checks its
properties as immediate assertions, which is the form the proof tool reads. Ordering and loss are checked with
a tracked item: the solver picks one word, beat or burst of its choice, and the harness counts how many items
are ahead of it. The item must come out exactly when that count runs out, with its own data. Because the solver
may pick any item and any data, this rules out reordering, loss and duplication for all of them.

Every proof task but that of smo_idft is a full proof by k-induction. For that the harness also asserts invariants that tie the unit's
internal state to its own bookkeeping (pointers against counts, slot owners, where the tracked item sits). These
invariants are proved together with the properties, never assumed. Every proof task has a cover task beside it
that must reach the interesting cases (a full FIFO, a wrapped buffer, the tracked item leaving, the longest
wait), so a proof cannot pass only because its assumptions rule everything out.

The reorder buffer and the write DMA take their sizes from package constants, not from parameters. Their jobs
therefore copy the packages (``smo_pkg``, and ``smo_rd_dma_pkg`` for the reorder buffer) into the proof's work
folder with a few constants replaced (``dv/formal/resize_pkg.py``), and stop if a constant is not found exactly
once. The RTL files are read as they are.

Results
-------

==========================  =========================================  ==========================
Job and task                Size                                       Kind
==========================  =========================================  ==========================
``fifo`` flops_depth1       smo_fifo, 8 bits, depth 1                  full proof, k-induction, 8
``fifo`` flops_depth4       smo_fifo, 8 bits, depth 4                  full proof, k-induction, 8
``fifo`` flops_depth5       smo_fifo, 8 bits, depth 5                  full proof, k-induction, 8
``fifo`` ram_depth96        smo_fifo, 46 bits, depth 96 (RAM path,     full proof, k-induction, 8
                            three fakeregfile_32x46 rows)
``fifo`` skid               smo_skid, 8 bits                           full proof, k-induction, 8
``rd_dma`` rob              smo_rd_dma_rob, 8 slots, 4 read IDs,       full proof, k-induction, 3
                            8-bit beats, request list of 4
``wr_dma`` accounting       smo_wr_dma, 4 writes outstanding,          full proof, k-induction, 6
                            2 job slots, 8-bit beats
``idft`` fences_bmc         smo_idft, one TP UE of N = 6, one data     bounded proof, depth 40
                            symbol, step engine and fixed waits cut
==========================  =========================================  ==========================

The number after k-induction is the induction length, which is also the depth of the base case checked from
reset. The reorder buffer's induction dominates. Before the buffer gained its lookup stage, one ``make formal``
took 124 seconds on the development machine, 117 of them in that induction. With the stage the induction takes
about 210 to 270 seconds of processor time. One ``make formal JOBS=2`` on the shared machine at a load average
of about 60 took 1,189 seconds, 1,113 of them in the reorder buffer's proof task, against its 1,800-second
limit.

The cover tasks run to depth 16 (FIFO and write DMA), 12 (RAM FIFO), 20 (reorder buffer) and 40 (smo_idft). The
FIFO jobs use Yices, the reorder buffer and the write DMA Bitwuzla, which closed the reorder buffer's induction in
two minutes where Yices had not finished after nine. The reorder buffer's harness may also hand an open burst
back to the unit, to be filled with bad beats, after which the memory sends no beat of it. With that, the proof
took 165 seconds of processor time on 5defa48 (``sby -f -j 1 --prefix build/formal/rd_dma
dv/formal/rd_dma/rd_dma.sby``, beside a layout), and the cover task reaches a tracked handed-over beat at the
output. The smo_idft job runs its bounded proof with ABC's ``bmc3``
and its cover task with Yices.

Equivalence of surviving mutants
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A mutant that survives its tests and cannot be caught is proved equivalent to the design with eqy. Each row of
``dv/mutants/proved_equivalent.tsv`` (see :doc:`mutants`) names its proof, a command of the form
``python3 dv/mutants/prove_survivor.py ID --control OTHER``. The script extracts ``rtl/`` as committed into its own
folder under ``build/formal/equivalence/ID/``, applies the row to a second copy and runs eqy with the unit's top
module from the first copy as gold and from the second as gate. Both sides are read by the same frontend with the
same parameters. The rows of smo_idft are proved on a scope cut out of the unit instead (see below).

Every proof runs in a folder of its own named after its row, with its control inside, so two proofs that run at
once never share a folder. Within one ``make formal`` a control whose job is exactly the same for several rows (the
same top, black boxes, unmatched nets, build and time-out) runs once, for the first row that reaches it, and the
other rows take its verdict and name its log. m20, m51 and m53 share the job and the control m54 in this way, so
m54 runs once where it ran three times. m14 and m42 both take m16 as control, but their jobs box different modules,
so each runs its own. A proof started by hand always runs its control itself.

eqy matches the nets of the same name in gold and gate, and we collect every matched net and port into one
partition. Its sby strategy proves that partition with ABC, latch correspondence first and then PDR. Registers
start from zero on both sides and reset is a free input. A PASS therefore means that every matched net and every
output of the changed copy equals the design's in every cycle of every input sequence. eqy's default of one
partition per net bit gave 3,538 partitions for smo_seq, and a separate prover run for each, so we group them.
Naming a single partition instead crashes eqy's partitioner once black boxes are present.

Submodules that a row does not touch are read as black boxes on both sides. Their inputs are compared like
outputs, and their outputs are free, so the result holds whatever the boxes contain. A net that the change alters
without the difference ever reaching a port is left unmatched, and the proof then has to show that it stays
hidden. The same job then runs on the control, a row of the same unit that the tests kill and that lies in a kept
module, and it must end with a trace. A proof counts only when the row's job passes in both builds (``PRECODER`` 0
and 1) and the control's job fails with a trace. The control runs in the detection build only, because it shows
that the job can fail and the other build differs in one parameter, and a second run would add a quarter to the
longest proofs. An undecided partition, a time-out or a tool error fails the proof.
``make formal`` runs all the proofs at once through ``dv/mutants/run_equivalence_proofs.py``, and fails unless
each ends in PASS within 30 minutes. The jobs of one proof (each build, and the control) also run side by side,
each in its own folder. Under ``make -j``, as in ``make ci``, every job first waits for a slot of make's jobserver
and so shares the cores with the other steps. The seconds printed for a job count from its start, but note that
the 30 minutes of a proof include the time its jobs waited for their slots. Beside one other checker run, the m42 proof took 249 seconds that way (237, 246 and 248 seconds for
its three jobs), where one after the other they had taken 831 seconds under load.

The scope of each job is kept small to hold its time. After a generic gate mapping, smo_jobq with only its
generator kept is about 40,000 cells and with only its validator about 53,000, so each row boxes the one it does
not touch. The control m16 (``cpl_busy`` inverted in smo_jobq_cpl) lies outside both. m56 is proved on smo_ldl_out alone, which smo_ldl instantiates once, so equal
ports there give an equal smo_ldl. A job on the whole smo_ldl was stopped after more than ten minutes spent turning
its wide banks into gates, before the prover had started. smo_ldl_out has no ``PRECODER`` parameter, so one job
covers both builds. A first m14 job left only ``first_cmd_q`` unmatched and failed in the first cycle on
``prb_cmd``, the command that the generator forms in every cycle and registers only when it issues one.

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
     - smo_wr_dma_pack alone, one job for both builds, with ABC's ``scorr`` in place of ``lcorr``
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

In the ``make formal`` of a clean-clone ``make ci`` on commit 627d3b7 (8 cores, beside other jobs, load average
14 to 20), the six proofs ran at once beside the SymbiYosys jobs, each proof with its jobs side by side, and
``make formal`` took about ten minutes. The reorder buffer's proof set the end (9.4 minutes, against its 210 to
270 s of processor time alone), and the longest equivalence proof was m42's. The times, in seconds, were:

.. list-table::
   :header-rows: 1
   :widths: 10 20 20 25 25

   * - Row
     - Detection build
     - Precoder build
     - Control (detection build)
     - Whole proof
   * - m14
     - PASS, 373
     - PASS, 369
     - m16 FAIL, 374
     - 374
   * - m20
     - PASS, 114
     - PASS, 125
     - m54 FAIL, 110
     - 125
   * - m42
     - PASS, 518
     - PASS, 520
     - m16 FAIL, 524
     - 524
   * - m51
     - PASS, 113
     - PASS, 123
     - m54 FAIL, 118
     - 124
   * - m53
     - PASS, 112
     - PASS, 120
     - m54 FAIL, 113
     - 121
   * - m56
     - PASS, 50
     - the same job
     - m55 FAIL, 60
     - 60

Before the jobs of one proof ran side by side, one ``make formal JOBS=2`` with the load average falling from about
22 to 4 passed in 831 seconds, all of it the m42 proof's three jobs one after the other.

The six proofs of the transform-precoding rows were run one at a time by hand, each with its jobs side by side, at
a load average of about 30. Every job of m68, m71, m79 and m80 took under 40 seconds, those of m76 under 60 and those of
m84 under 2 minutes (96 seconds, its control 112), and each control failed with a trace. A first control for m79 and m80, m10 (the read QoS tied to
ones), passed, because a port driven by a constant is not among the nets that eqy compares. m08 in the reorder
buffer took its place, so the read DMA's proofs keep the reorder buffer and box only its RAM. The demap control
m83 indexes a lane out of range, which eqy's frontend refuses, so m04 is the control there. Two survivors have no
proof and are waived. For m78 the job queue's UE record RAM would have to be unboxed, and its macro model does not
elaborate in eqy's frontend. For m86 eqy on smo_seq finds a difference with smo_idft's busy flag as a free input.

The proof of m92, the write DMA packer's ``tok_offer_q`` reset to one, needs signal correspondence. With
``lcorr``, which pairs only registers, the job ran 20 minutes on its main partition without an answer and was
stopped at its time limit. ``tok_offer_q`` differs between the two copies after every reset, so no register that
depends on it pairs up by one-step induction, and PDR is left with most of the packer. ``scorr`` also pairs
internal signals, among them ``tok_push``, which is equal in both copies, and the register difference then never
reaches a pair. Run by hand, that partition passed in 41 seconds. The packer also splits into 1,058 partitions in
all, because the frontend reads its per-UE word accumulator ``acc_q`` as a memory
with 1,056 write ports, and eqy makes a partition of each write enable. Each starts the prover on its own. Run by hand at a load average of about 25, the proof passed in 543 seconds
and its control m91 failed with a trace in 658 seconds, side by side. ``python3
dv/mutants/run_equivalence_proofs.py m92``, the command that ``make formal`` runs for it, then passed in 639
seconds (473 for the row, 632 for the control) at a load average of 10 to 20, so it is among the longest
equivalence proofs. It has not been timed inside a whole ``make formal``.

m105 changes only the address and length of the empty request that closes smo_idft_rd's reads. Those fields
differ at the unit's port, so a proof on smo_idft_rd alone must fail. Its only reader in the design is
smo_rd_dma_plan, which takes them only from a request that is not empty. The proof therefore runs on a scope of
its own, ``dv/mutants/scopes/smo_idft_rd_plan_scope.sv``, in which smo_idft_rd feeds the planner directly. The
scope's ports are those of both units, apart from the request itself, of which only the valid, the ready, the
slot and the ``last`` and ``empty`` flags are brought out. ``prove_survivor.py`` reads such a file beside the RTL
when the row's scope names it under ``extra``. ``python3 dv/mutants/run_equivalence_proofs.py m105`` passed on
374f92e: both builds in 22 and 21 seconds, and the control m106 failed with a trace in 12 seconds, at a load
average of about 12.

The SymbiYosys miters that these proofs replace took 309 to 679 seconds for m14 and 270 to 489 seconds for m20 in
earlier runs on this machine, and every eqy job of those rows took less.
In an earlier run at a load average of about 25, before eqy's buffers were left out, one m14 job took 547 seconds
and an m42 job had not finished after 12 minutes when the run was stopped. Most of a job queue job is spent
reading the unit and turning it into gates. PDR itself took under half a minute for m14.

Proofs on a scope of smo_idft
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

smo_idft is too large for an eqy job of its own within ``make formal``. Its banks and step table alone take
gigabytes and many minutes to turn into gates. Its rows m104 and m108 are therefore proved on a scope, a small
set of cells cut out of the elaborated unit, and the rest of the unit is shown to be the same netlist in both
copies. ``prove_survivor.py`` does this for a row whose entry in ``ROWS`` names ``scope_cells`` (yosys selections)
or ``scope_lines`` (lines of the row's file, given by their text), in three steps:

1. Each copy is elaborated on its own with ``read_slang`` and ``prep -top smo_idft``, from ``rtl/`` at the same
   relative path in a folder of its own, so that the names yosys generates agree between the two. The scope's
   cells are then moved into a module of their own (``submod``). Wires with private names between the scope and
   the rest first get public names made from their own, because ``submod`` would otherwise number them in an
   order that changes from run to run.
2. The rest of the unit, which we call the context, is written with the scope as a black box, so the scope's
   ports and their directions are part of it. The two contexts must be the same netlist line for line, once
   source locations are dropped and the module's connections are sorted (yosys writes them in no fixed order).
   Any difference fails the job, and eqy does not run.
3. eqy proves the gate copy's scope equal to the gold copy's, with the settings of the other proofs: registers
   start at zero, reset is a free input, one partition, ABC's ``lcorr`` and PDR.

Equal contexts fed by scopes whose outputs agree in every cycle for any inputs give equal units. In each cycle the
scope's inputs are equal because the contexts are, so its outputs are equal, and so is the next state of the
context. The argument holds for any choice of cells, so a poorly chosen scope can only make the proof fail. The
scope's inputs are free in the eqy job, which means that the proof never relies on what the context drives into
them.

For m104 the two copies differ only in the reset value of ``tw_mask_q``. The scope holds the flops of
``tw_mask_q`` and ``tw_req_q`` and every cell that ``tw_mask_q`` reaches up to the generator's first register
stage, that is its rotation, quarter and lane-enable registers of stage 1. We end it there because the later
stages are wide arithmetic that the prover handles slowly. ``tw_mask_q`` itself is left unmatched, and eqy shows
that the difference never reaches a stage-1 register, as ``tw_req_q`` is 0 whenever the two copies of
``tw_mask_q`` differ.

For m108 the two copies elaborate to the same netlist, since the constant ``pass2`` removes ``pre`` from the
logic of that call. Here step 2 carries the proof: it shows everything outside the scope to be identical, and the
job also reports that the two scopes are the same netlist. eqy then proves the scope, the cells of the two
expressions of ``begin_step`` and ``kind_at`` that read ``pre``, equal. For two identical netlists this adds
nothing, but it runs so that the proof reads logic of the changed file, as every proof must.

The controls m103 (``ahead_count_q`` reset to ones) and m107 (``drain_rd_word_q`` reset to ones) are rows of
smo_idft that the tests kill. Both lie outside the scopes, so both fail at step 2, where the contexts differ in
the one line that holds the reset value. For that reason they do not show that eqy on a scope can fail. That was
checked by hand with deliberate test bugs in copies of smo_idft. With ``tw_req_q`` reset to 1 inside m104's scope
the contexts were identical and eqy failed with a trace. With ``!pre`` turned into ``pre`` inside m108's scope the
netlist changed shape, and the job failed at step 2.

``python3 dv/mutants/run_equivalence_proofs.py m104 m108`` passed on 9889635, run under
``make -j3`` so that two jobs ran at once, pinned to two cores, at a load average of about 8. The whole command
took 176 seconds, and no process of it used more than 0.9 GB. Each job prints its peak, the largest resident size
of any program it started:

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - Row
     - Row's job (one for both builds)
     - Control
     - Whole proof
   * - m104
     - PASS, 87 s, 871 MB
     - m103 FAIL at step 2, 88 s, 846 MB
     - 172 s
   * - m108
     - PASS, 84 s, 828 MB
     - m107 FAIL at step 2, 88 s, 884 MB
     - 176 s

Nearly all of a job is the two elaborations, 36 to 40 seconds each, which run one after the other in the job's
slot. The cut takes about 6 seconds a copy and eqy 1 to 3 seconds. These proofs have not yet been timed inside a
whole ``make formal``.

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

The cover run showed that a full FIFO never takes a word, even in a cycle where it also hands one out, because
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
  the number of items ahead of it. The bound was 4 + n before the lookup stage was added.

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
DMA's two levels. The solver picks one beat of the address space at reset. The harness counts the beats that
the unit hands to the write port since the job's go, works out the address of each beat from the first beat of
its burst, and notes the count at the last write to the picked beat. ``wr_idft_ack_beats`` of the job's slot is
ours: it starts at zero at go, never falls and never passes the beats sent, and otherwise takes any value in any
cycle. ``wr_idft_p1_done`` of the job's slot may rise in any cycle and then stays set. The levels of the other
slot are free. The sizes come from package copies as elsewhere, with ``SMO_AXI_ADDR_W`` = 14 and
``SMO_TP_ACK_W`` = 6, and ``dv/formal/idft/one_size.py`` rewrites the size and plan tables so that every index
gives the entries of N = 6 (M1 = 12, M2 = 6). Without that, the tables became ROMs of 1,024 entries that the
bit-level flow turned into some 600,000 flop bits. The environment:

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

Cut for solver time. The unit's storage, the twiddle values and the tile and array data reach no property, and
the tool removes them before the proof. Before the unit's throughput rework the first pass-2 read of N = 6 came
about 275 cycles after go, and on the uncut unit of that time ABC's ``bmc3`` needed 37 seconds for the first 30
steps at a load average of about 36, each step slower than the one before, and Yices covered 42 steps in nine
minutes. So the step engine (the four contexts, the pair slots and tile engine, the twiddle walk's row count, the
result counts and the sample collection), the counters of the weight loads and the turn register, the count of
vectors done in a pass-1 step and the column of the drain's tile reads are cut, and their registers take a free
value in every cycle. A step, a weight load, a turn or the tile reads of a drain word may then end in any cycle.

Of the drain's column count (``drain_col_q``) only the four column bits are cut. Its top bit ends the tile reads
of a word, and it stays, because with the whole count free the reads of a word can end twice, and the drain then
writes a word that does not exist. A run with the whole count cut failed ``a_read_after_ack`` in this way, on a
seventh intermediate write to 0xF00.

The tile words that the drain reads are cut too. They reach only the data of the intermediate beats, which no
property reads, and without the cut the beat's register slice keeps both drain banks in the model.

The fill, the drain's write beats and addresses, ``sent_q``, the fence mark and ``fence_ok_q``, the read walker
(``smo_idft_rd``, with its lead and its order) and the job's control stay as they are. The walker goes from the
pass-1 reads straight on to pass 2, so its first pass-2 request waits for the fence of the symbol and not for the
control's state. The job counts the registers it cuts and stops with an error if a name is no longer in the
unit. Registers that reach no property, such as the twiddle walk's phase, the slot vectors and the sample banks,
are removed by the tool before the cut and are not in the list.

The cut model can do everything the unit can and more. With the short waits the cover task reaches the first pass-1
read in step 13, the first intermediate write in step 26 and a pass-2 read of the picked beat in step 38 (a06d284).
Note that the bound counts cycles of the cut model, so it covers no trace of the real unit as long as its first
pass-2 read. The proof shows that no order of events that the cut model allows within 40 cycles breaks a fence, and
those orders reach pass 2. A full proof would need invariants that tie ``sent_q``, the walker's addresses and the
states together. ABC's ``pdr`` had not closed after three minutes on an earlier cut of the model.

The job alone (``sby -f -j 1 --prefix build/formal/idft dv/formal/idft/idft.sby``) passed both tasks in 120
seconds on a06d284 with the drain's tile words cut, on one core of the shared machine. The job has not been timed
inside a whole ``make formal``. ``python3 dv/formal/idft/planted_bugs.py`` caught its three deliberate test bugs in
61 seconds. The proof cuts the step engine (contexts and result counts), so the step end at the last write and the
twiddle walk ahead of its leaf rest on the unit's simulations and the checker's ``a_twiddle_after_leaf``.

Assertions in simulation
------------------------

Each proved property is also written as a concurrent assertion in the unit's bound checker, so it runs in every
unit and top-level test. There the tracked item is not chosen by a solver: it is the next word or request taken
while none is tracked, and the tracked beat of a request moves on by one with each request.

=================  ================================================================================================
Checker            Assertions
=================  ================================================================================================
smo_fifo_chk       ``a_held_max``, ``a_push_not_full``, ``a_valid_not_empty``, ``a_ready_when_room``,
                   ``a_held_offered``, ``a_count_held``, ``a_track_inside``, ``a_track_order``, and the existing
                   ``a_out_hold``
smo_rd_dma_chk     ``a_rob_alloc_free``, ``a_rob_beat_slot``, ``a_rob_bypass_burst``, ``a_rob_write_slot``,
                   ``a_rob_beat_written``, ``a_rob_lookup_written``, ``a_rob_slot_owner``, ``a_rob_write_addr``,
                   ``a_rob_read_addr``, ``a_rob_release_order``, ``a_rob_no_extra_item``, ``a_rob_id_busy``,
                   ``a_rob_track_arrived``, ``a_rob_track_item``, ``a_rob_progress``, and the existing
                   ``a_out_room``
smo_idft_chk       ``a_p1_fenced`` (on the read's own slot), ``a_intermediate_fenced`` (the unit's count of
                   intermediate beats against the acknowledgements), ``a_read_after_write_ack`` (from the ports: a
                   record of the beats written since go, each with the count at its last write, checked on every
                   beat of every request)
smo_wr_dma_chk     ``a_acc_response_own``, ``a_acc_count_0`` and ``_1``, ``a_acc_cpl_resp``, ``a_acc_cpl_error``,
                   ``a_acc_done_decided``, ``a_acc_done_items``, ``a_acc_done_drained``, ``a_acc_done_status``,
                   ``a_acc_done_bytes``, ``a_acc_done_soon_0`` and ``_1``, and the existing ``a_b_tagged``; for the
                   assumptions ``a_acc_burst_tagged``, ``a_acc_end_items_apart``, ``a_acc_eoj_once``,
                   ``a_acc_rpt_once``, ``a_acc_bytes_before_eoj``, ``a_acc_burst_before_end`` and the existing
                   ``a_aw_room``, ``a_tag_room``, ``a_w_room``
=================  ================================================================================================

In the full unit ``a_rob_alloc_free`` checks the real issue side's reservation, which the proof replaces, and
the last group of the write DMA checks in simulation the writer's contract that its proof assumes. The
invariants that only serve the induction are not repeated in the checkers. These assertions pass in
``make test T='common*'``, ``T='seq*'``, ``T='rd_dma*'``, ``T='wr_dma*'`` and ``T='top*'``.

smo_idft_chk is bound in the unit testbench and in every top-level test. Its fences run in the ``idft_*`` tests
of ``dv/units/idft``, and ``a_read_after_write_ack`` fired on the testbench's deliberate test bug of pass 2
reading ahead of the acknowledgements (with a memory latency of up to 300 cycles). While the top rejects job
type 2, no top-level job reaches smo_idft. The memory side of the same rule is checked by the top-level
scoreboard on every scratch read (``check_scratch_read`` in ``dv/tb/smo_tb_scoreboard.svh``): no beat is read with
a write to it unanswered or before the bytes the model expects were written and answered, and no channel or IQ
read of a later job comes before. Only TP jobs read scratch, so today it runs only in the ``top_tp_*`` tests,
which are known to fail until the TP path lands.

Checking the proofs
-------------------

Before the proofs were committed, each of the deliberate test bugs below was applied to a copy of the RTL under
``build/`` and the proof was run against the copy. Each one failed the proof: FAIL means a counterexample from
reset, UNKNOWN an induction step that did not close, and both fail ``make formal``.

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

A further change to smo_skid (loading the main register from the input whenever a word is pushed) passed the
proof. It is equivalent, because the register slice takes a word only while its skid register is empty.
f2, f4, r1, r2, w2 and w3 were also run in the unit testbenches, and the new checker assertions fired on each.
After the reorder buffer gained its lookup stage and the write DMA its decision-cycle rule, r1 to r3 and w1 to w4
were applied to the changed RTL and run again, with the results in the table. In simulation, r1 to r3 failed
``rd_dma_random_lark`` (``a_rob_beat_slot``, and for r2 a wrong control beat), and w2 and w3 failed
``wr_dma_random_errors`` (``a_acc_count_0``, ``a_acc_done_status``). w4 passed ``wr_dma_finish_cycle``, whose
decision-cycle item is a report-done item, so for the end-of-job item only the proof catches it.

``python3 dv/formal/idft/planted_bugs.py`` applies i1 to i3 to copies under ``build/formal/idft_bugs/`` and
runs the proof task on each. i1 and i2 fail ``a_read_after_ack`` and i3 fails ``a_read_after_p1``, in the step
given. i1 is also the unit testbench's own test bug of the same name.

What is not covered
-------------------

* Only the sizes in the table are proved. The full sizes (320 slots and 32 IDs, 128 writes outstanding,
  512-bit beats) rest on the RTL being written in terms of the same constants, and on simulation.
* The RAM FIFO is proved only with three rows of ``fakeregfile_32x46``. Other macro tilings are checked by the
  RAM wrapper's unit tests.
* Reorder buffer: each beat's error flag is proved to travel with it, but the rest of the read-error path
  (``rob_top_err``, the sticky per-slot error and ``read_error`` on end-of-job markers, the job generation) is
  not proved, nor are the planner and the burst issue. The issue side
  in the harness may reserve a burst across two requests, which the real one never does.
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
  includes the unit's own timing but also orders the unit never takes. The write DMA's side is assumed: that
  ``wr_idft_ack_beats`` counts only answered beats in write order and that ``wr_idft_p1_done`` follows every
  phase-1 write. The harness records the writes of the running job only, so an unanswered write of an earlier
  job to the same place is outside both the proof and the checker.
* The other units (job queue, tile, array, sequencer, factorization, SINR, demapper) have no formal proofs of
  their properties. The eqy proofs only show sixteen one-line changes equivalent to the design, two of the job
  queue, three of the sequencer, one of smo_ldl_out, two of the read DMA, two of smo_idft_rd, two of smo_idft and
  one each of smo_demap, smo_idft_phase, smo_wr_dma_tp and the write DMA's packer.
* The scope proofs of smo_idft compare the two contexts exactly. A row that adds or removes a cell shifts the
  names yosys generates across the unit, so its job fails at that compare even when the change is equivalent.
  The method suits only rows that leave the netlist outside the scope unchanged. It also relies on read_slang
  giving the same names in two runs, which held in every run so far. A difference of that kind fails a proof and
  never passes one.
