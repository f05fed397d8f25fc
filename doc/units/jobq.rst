Job queue (smo_jobq)
====================

smo_jobq is the block's front end. It holds the AXI4-Lite registers, fetches descriptors from the ring, checks each
job against the validation rules, expands a valid job into one PRB command per PRB for smo_rd_dma, and writes the
completion entries. Two job slots are used alternately, starting with slot 0 after reset, so the next job can be
fetched and checked while the current one is in the datapath. The unit is split into these parts.

=======================  ==============================================================================
Module                   Job
=======================  ==============================================================================
``smo_jobq_regs``        AXI4-Lite port, register file, ring pointers, doorbell and CPL_HEAD checks,
                         interrupt causes, ERR_LOG, PERF_BUSY and PERF_ARRAY
``smo_jobq_val``         Descriptor fetch, UE table checks (with rules 21 to 24 and the scratch entry of a
                         TP job), noise read, the last rule (12 or 20), pass sequencing and the job's
                         status
``smo_jobq_val_desc``    Descriptor rules 1, 2 and 14 to 19 in the documented order, inside
                         ``smo_jobq_val``
``smo_jobq_val_group``   Group table checks (two stages), the runs of TP UEs for rule 25, the PRB totals of
                         rule 12 and the end of the last group for rule 20, inside ``smo_jobq_val``
``smo_jobq_val_walk``    The walk that derives the per-UE records, the scratch areas of TP UEs and the
                         report modulations, inside ``smo_jobq_val``
``smo_jobq_gen``         ldl and sinr configurations, group table re-read, PRB and end-of-job commands,
                         TP commands, the hold at a change of direction
``smo_jobq_cpl``         Slot tracking, completion entries, CPL_TAIL advance, fatal halt
``smo_jobq``             Connects the parts, the UE record RAM and the control read arbiter
=======================  ==============================================================================

Operation
---------

While CTRL.ENABLE is set, the block is not halted, the ring holds a descriptor and the next slot is free,
``smo_jobq_val`` issues a one-beat DESC read at ``DESC_BASE + 64 * DESC_HEAD.index``. DESC_HEAD advances when that
beat arrives. The job then reads, in this order and each only if everything before it passed: the UE table
(``ceil(n_ues/4)`` beats), the group table (``ceil(n_groups/4)`` beats, kind GROUP_VAL) and the noise table (2 beats,
detection jobs only). Every beat is checked in the cycle after it arrives, so ``rd_jobq_ctl_beat_ready`` is tied high
and a control beat never holds the head of the reorder buffer.

When the descriptor fails a rule, no table is read. The descriptor rules are checked in one cycle as a priority
chain in the documented order (1, 2, 14, 15, 16, 17, 18, 19), so the lowest failing rule of that list is reported.
An SSOR detection job is checked like any other detection job, with rules 14 and 15 on top, and runs in both
builds. A job that fails reads nothing more, sends nothing to the datapath and completes with its status and
detail in ring order. How precoding jobs differ is described under `Precoding jobs`_.

Once the UE table has passed, a walk over the UEs runs beside the group pass. For each UE it takes nine cycles:
eight steps that form ``prb_total * bytes_per_re / 2`` one multiplier bit a step and the report modulation of each
layer, and one cycle that writes the UE record. The record holds the LLR base, ``sym_stride = N_u * B_u`` (24 times
the product, as two shifts and an add), ``B_u``, the report index of the UE's layer 0, the layer count and the
modulation of each layer. The record keeps no byte offset per layer, because the write DMA appends the LLRs of a
UE's layers in order as they arrive. The walk starts in the cycle in which the group read is granted, and that
grant follows ``jobq_rd_ctl_req_ready`` late in the cycle. So the fields of UE 0 and of the next UE are each
selected, and their TP sizes looked up, ahead of the start, which only picks between the two.

A validated job waits for the generator, which takes the older of the waiting jobs. It loads the ldl configuration
(with the noise table) and the sinr configuration (report base, count and the modulation of every record) into
their output registers. A record past the count gets the modulation QPSK. PRB commands start once both have been taken. The group table is read again one beat at a
time (kind GROUP_GEN) into four entry registers, and a read is issued only when an entry is free for its beat. A
loader turns the next group into a context (one UE record read a cycle, its layers appended in group order) while
the current group issues one command per PRB. A one-PRB group therefore never waits for its own table read or its
UE records. The run address of a UE is ``llr_base + offset``, where the offset grows by ``12 * B_u`` per PRB of the
UE and is handed from group to group in a 32-entry register file cleared at job start. The channel and IQ
addresses are ``chan_base + (prb << 10)`` and ``iq_base + 1536 * prb``, the latter kept as a running sum. After the
last PRB the end-of-job command follows (``eoj_status`` OK, or FETCH_ERROR after a GROUP_GEN read error). Every
PRB command of an SSOR job has ``ssor`` set, and the end-of-job command never has. The end-of-job command carries
the job's ``precode`` flag like its PRB commands, so that smo_seq can route it even when the job issued no PRB.
The ldl configuration carries
``ssor``, ``sweeps``, ``omega``, ``llr_scale`` and the noise table as the descriptor gives them, and its precoding
fields (``alpha``, ``out_shift``, ``grid_base``, ``grid_stride``) are zero.

A datapath job completes after ``wr_jobq_done`` for its slot, so never before its end-of-job command has passed
rd_dma, tile, seq, demap and wr_dma. Completions are written in ring order at ``CPL_BASE + 64 * CPL_TAIL.index``,
one at a time, and wait while the completion ring is full. On an OKAY response CPL_TAIL advances, DONE is set
(JOB_ERROR too if the status is not OK), ERR_LOG records the job if it holds no error, and the slot is released.

Status of a job
---------------

=====================================  ====================================================================
Event                                  Completion
=====================================  ====================================================================
read error on the descriptor           FETCH_ERROR
descriptor rule                        DESC_ERROR, detail = rule
precoding job, uplink build            UNSUPPORTED, detail 1, after the descriptor rules
UE or group table rule                 DESC_ERROR, detail = rule (also when a beat of the same table
                                       had a read error)
read error on the UE or group table    FETCH_ERROR
rule 12 (PRB totals) or rule 20        DESC_ERROR 12 (detection) or 20 (precoding), checked after a
(grid stride)                          clean group pass
read error on the noise table          READ_ERROR, no datapath
GROUP_GEN read error                   end-of-job with FETCH_ERROR at once, completion FETCH_ERROR
``rd_jobq_abort`` for the slot         end-of-job at once, completion from ``wr_jobq_done``
datapath job                           ``wr_jobq_done.status``, unless the end-of-job carried FETCH_ERROR
=====================================  ====================================================================

``llr_bytes`` comes from ``wr_jobq_done``, so for a precoding job it holds the grid bytes smo_wr_dma counted.
``report_count`` is the job's UE layer count when a detection job reached the datapath and completes OK,
READ_ERROR or WRITE_ERROR, because only those jobs write reports. It is 0 for every other job, including a datapath
job that completes FETCH_ERROR after a GROUP_GEN read error and every precoding job. ``cycles`` counts from the
cycle in which the DESC read request is transferred to the first cycle in which the completion request is valid.

Precoding jobs
--------------

In the uplink build (``PRECODER = 0``) a precoding job is checked against the descriptor rules 1, 2 and 14 to 17
and then completes UNSUPPORTED with detail 1 without reading a table. Rules 18 to 20 do not exist there, and
none of the logic below is built.

In the precoder build a precoding job follows the detection job's steps with these differences.

* Rule 18 and rule 19 (SSOR bit set) join the descriptor chain after rule 17. Rule 18 passes an alpha
  (``noise_base[31:0]``) with the sign clear and an exponent field from 127 to 190, that is from 1 up to below
  2^64. Zero, subnormals, infinities and NaNs fall outside that range. A precoding job with the SSOR bit and omega
  0 reports 14.
* Rule 11 is not checked, because a precoding job ignores qm. Rules 10 and 13 still are.
* No noise table is read, so a precoding job goes from the group pass straight to the end of the UE walk.
* Rule 20 takes the place of rule 12 as the last check. It needs the end of the last group
  (``first_prb + prb_count``), which the group pass keeps, and is evaluated as ``grid_stride < 24 * end`` (two
  shifts and an add) when ``symbol_mask[13:0]`` has more than one bit set. ``grid_stride`` is the descriptor's
  ``llr_scale`` field. For example a job whose last group ends at PRB 22 needs a grid_stride of at least 528.
* ``report_count`` is kept at 0, so smo_sinr is configured with no records and sends only its done item.

The UE walk still runs, because the generator needs each UE's layer count and report index to build the layer
contexts. Its LLR stride comes out of qm and prb_total that a precoding job may leave unset, and is never used.

The generator sends these configurations and commands for a precoding job.

==========================  ===============================================================================
Item                        Content
==========================  ===============================================================================
ldl configuration           ``job_type`` 1, ``ssor`` 0, ``alpha = noise_base[31:0]``,
                            ``out_shift = noise_base[35:32]``, ``grid_base = report_base`` (bits 5:0 clear),
                            ``grid_stride = llr_scale``, ``port_mask``. ``sweeps``, ``omega``, ``llr_scale``
                            and ``noise_var`` are zero
sinr configuration          ``report_base`` as given, ``report_count`` 0, every report modulation QPSK,
                            no TP record, ``ssor`` and ``llr_scale`` zero
PRB command                 ``precode`` 1, ``ssor`` 0, ``chan_addr = chan_base + 1024 * prb``,
                            ``iq_addr = iq_base + 384 * prb``, ``iq_stride``, ``symbol_mask``, ``port_mask``,
                            ``n_layers`` and the layer contexts as for detection, UE run contexts zero
end-of-job command          as for detection, ``precode`` 1
==========================  ===============================================================================

The layer symbol address is kept as a running sum like the IQ address, starting at ``384 * first_prb`` of each
group (``(first_prb << 8) + (first_prb << 7)``) and stepping by 384. The ``mod`` and ``report_idx`` of a layer
context are formed as for detection and carry no meaning for a precoding PRB.

Change of direction
~~~~~~~~~~~~~~~~~~~

Both slots may hold a detection job and a precoding job together, and fetching and validation go on whatever the
type of the job in the datapath. SSOR jobs count as detection jobs here. The generator starts a job as soon as
the one before it has handed over its end-of-job command and its last GROUP_GEN beat, and sends the job's ldl and sinr configurations at that point
as usual. When the job's type differs from the type of the job in the other slot, and that job is still in its
datapath phase (started, no ``wr_jobq_done`` yet), the job's PRB commands are held, and so is its end-of-job
command if it stops before its first PRB. The hold lifts in the cycle after the done pulse, when smo_jobq_cpl
moves the other slot to its final phase, so the first command is valid two cycles after the pulse at the
earliest. Meanwhile the group table re-read and the loader go on, so the first group is ready when the hold
lifts.

Jobs alternate between the slots, so the other slot holds the job just before it in ring order, or nothing. A job
before it that failed validation has no datapath work and does not hold the next job. Two jobs of the same type
overlap: the second one's commands follow the first one's end-of-job command without waiting for its done pulse.

Transform-precoded jobs
-----------------------

Job type 2 is built behind the parameter ``RELEASE_MINOR`` of ``smo_jobq``, which also gives BUILD its
RELEASE_MINOR field. ``RELEASE_PATCH`` fills bits 31:24 the same way. The defaults come from ``smo_jobq_pkg``
(``JOBQ_RELEASE_MINOR`` 1 and ``JOBQ_RELEASE_PATCH`` 0, release 1.1, BUILD 0x00010100 plus PRECODER), and there a
TP job runs as described here. With ``RELEASE_MINOR = 0`` and ``RELEASE_PATCH = 1`` (release 1.0.1) a type 2 job
fails rule 17 at the descriptor as in that release, with no table read and no command. The TP logic is then
constant and synthesis removes it. Everything else about a TP job is that of a
detection job, SSOR mode included, and TP jobs are detection jobs for the change of direction.

Validation
~~~~~~~~~~

The UE table of a TP job is read as ``ceil((n_ues + 1)/4)`` beats. The lane that holds entry ``n_ues`` is found a
cycle ahead, like the lanes in use, and gives ``scratch_base`` and ``scratch_size``. The lookup of prb_total in the
size table (``smo_tp_size_find``) also runs in that earlier cycle, on the beat as it arrives. A UE is a TP UE when
bit 0 of its ``tp`` byte is set, and only in a TP job. The UE step then adds these rules.

==========  ==============================================================================================
Rule        Check
==========  ==============================================================================================
11          code 1 (pi/2-BPSK) passes in layer 0 of a TP UE. A TP UE with code 1 in a later layer also
            breaks rule 21
22          code 1 in a layer below n_layers of a UE without the TP flag. Such a layer is not flagged under
            rule 11 as well
21          a TP UE with n_layers other than 1
23          a TP UE whose prb_total is not one of the 53 sizes
24          the areas of all TP UEs end beyond ``scratch_size``
==========  ==============================================================================================

The areas follow each other, so rule 24 holds for every UE exactly when it holds for the last one, and we check
the total once. Over the UE beats the validator adds up ``half_beats`` (H / 64) of every TP UE whose size is in the
table. After the last beat a short state, ``VAL_SCRATCH``, forms ``L * sum`` one bit of L a step (L, the data
symbol count, has four bits, so this takes six cycles) and compares ``128 * L * sum`` with ``scratch_size``. No
multiplier is built. When a UE beat had a read error, rule 24 is not evaluated, because the sum would be short,
and the job completes FETCH_ERROR unless another rule broke. Within the UE step the rules are reported in the order
10, 11, 22, 21, 23, 13 and then 24.

Rule 25 is part of the group step. Stage 2 of the group checks keeps, per UE, the end of the last group that listed
it and whether one has. For each TP UE the four groups of a beat are taken in order, and a group that lists the UE
must start where the previous one ended. Only the low ten bits of first_prb and of the group end are compared, which
is enough because a group past PRB 1023 breaks rule 6 in the same step. Rule 25 ranks after the other group rules of
the same beat.

Records and commands
~~~~~~~~~~~~~~~~~~~~

The walk writes a TP UE's record with ``bytes_per_re`` 0, ``sym_stride = H = 64 * half_beats``, the TP and BPSK
flags, the size index and the UE's area offset from ``scratch_base`` in 128-byte units. The areas are laid out in UE
order, and the walk forms each one's size ``L * half_beats`` in the same eight shift-and-add steps that form the
LLR stride of other UEs. A UE of code 1 gets the modulation QPSK in its record and in the report modulations.

A job with at least one TP UE (its ``tp_mask`` is not zero) sets ``phase2`` on every PRB command and on its
end-of-job command. The loader turns a TP UE's record into a context with its area address
(``scratch_base + 128 * offset``) in place of the LLR base, its M1 and M2 from ``smo_tp_size_at`` and the ``tp``
flag of its layer. For a TP UE the PRB command carries ``run_addr`` = area, ``sym_stride`` = H,
``bytes_per_re`` 0 and ``tp = {1, k1, k2, M1, M2}`` of the PRB's first subcarrier ``k = 12 j``, where j counts the
UE's PRBs before this one. The running offset that other UEs use for their LLR runs holds ``{k2, k1}`` for a TP UE
and steps ``k1`` by 12 with at most two subtractions of M1 (M1 is at least 9), so there is no divider. The
32-entry register file hands it from group to group as for any UE. For example, the 9-PRB UE (M1 = 9, M2 = 12)
has ``(k1, k2)`` = (0, 0), (3, 1), (6, 2) and (0, 4) on its first four PRBs.

The sinr configuration of a job with a TP UE carries the job's ``ssor`` bit and ``llr_scale`` as the
descriptor gives them, and for the record of each TP UE ``report_tp`` set, ``report_ue`` (the UE's index) and
``report_size`` (the size index that the UE record keeps). Every other record has these three fields zero, and a
job without a TP UE (any job of type 0 or 1, a TP job whose UEs all have bit 0 of ``tp`` clear, and every job
when ``RELEASE_MINOR`` is 0) gets the configuration of release 1.0.1, with ``ssor`` and ``llr_scale`` zero too.
The report modulation of a pi/2-BPSK UE is QPSK.

We keep no copy of these fields per slot or per record in the validator. At the job start the generator loads
the configuration as usual but holds its valid back, and a report scan walks the UEs of ``tp_mask`` through the
loader's port: one cycle for each UE up to the last TP UE, plus one for each TP UE, in which the record read the
cycle before sets the three fields at its ``report_base``. The configuration is then offered. For example, TP UEs
1 and 3 give six cycles between the ldl and the sinr configuration becoming valid, and TP UEs 0 and 31 give 34.
The loader waits for the scan, because the port is shared and PRB commands wait for the configuration anyway.
The register holds one copy of the fields, 785 bits, and the scan adds one state bit. With ``RELEASE_MINOR`` 0
all of it is constant and synthesis removes it.

Once the last PRB command has been taken, the generator walks the UEs of ``tp_mask`` in UE order, reads each TP
UE's record through the loader's port and sends one ``smo_tp_cmd_t`` on ``jobq_idft_cmd``: size index, ``n_symbols
= L``, modulation, the BPSK flag, area, LLR base, report index, UE index and ``last`` on the last TP UE. The
walk starts once the end-of-job command is loaded and does not hold it back, because smo_idft takes the first TP
command only after the job's last PRB has been applied, and smo_rd_dma reads that PRB's IQ tiles only when the
end-of-job command is in. The job stays active until its last TP command has been taken, so the next job's
configuration follows it. A job that stops early (a GROUP_GEN read error or an abort) still sends all its TP
commands, so smo_idft sees one command per TP UE of every job whose end-of-job command has ``phase2`` set. After
a GROUP_GEN read error the end-of-job command carries FETCH_ERROR as well as ``phase2``. The job's last PRB
command cannot have gone out then, because the last group is loaded only after every beat of the table has
arrived. The
walk takes three cycles per TP UE plus one per other UE below the last TP UE, on top of the wait for
``idft_jobq_cmd_ready``.

Registers and software rules
----------------------------

The register map and its reset values follow the interface specification. The points below are choices this unit
makes where the specification leaves room.

* Address bits 1:0 are not decoded. WSTRB, AWPROT and ARPROT are ignored. A write to a read-only register is
  ignored with OKAY.
* A DESC_SIZE or CPL_SIZE value above 12 is stored as 12.
* A CPL_HEAD write is accepted when its index fits the ring and it moves the head forward by at most the current
  occupancy. Otherwise it is ignored and RING_ERROR is set. The doorbell follows the specification's rule.
* A job recorded in ERR_LOG in the same cycle as a write to ERR_LOG stays recorded. A PERF_CTRL clear wins over the
  count of the same cycle. irq is registered, one cycle after IRQ_STATUS.
* A read of PERF_ARRAY or PERF_BUSY returns the count of every cycle before the cycle of its AR handshake. The
  array's busy flag reaches the unit through smo_seq's grant in the same cycle, so it is registered on entry, and
  the read returns the counter plus that register. This is also the sum the counter loads next, so the register
  adds no lag and no adder. For example, a read whose AR handshake follows the last of 37 busy cycles returns 37.
* The ready outputs stay low for one cycle after ``rst_n`` rises inside the unit.
* After a completion write error the block is halted. Jobs already fetched finish their datapath, and each is then
  released without a completion entry, so STATUS returns to IDLE with HALTED set.

Ports
-----

Types are in ``rtl/smo_pkg.sv``. A name ending in ``*`` stands for the signals with that prefix, which for a
handshake are valid, ready and payload.

========================  ====  ================================================================================
port                      dir   use
========================  ====  ================================================================================
``s_axil_*``              both  AXI4-Lite subordinate for the registers of :doc:`../interface`
``irq``                   out   the level interrupt
``jobq_rd_ctl_req*``      out   control reads (descriptor, UE table, group table in both passes, noise table)
``rd_jobq_ctl_beat*``     in    the beats of those reads in request order, with their error flag
``jobq_rd_cmd*``          out   one PRB command per PRB of a valid job, then its end-of-job command
``jobq_idft_cmd*``        out   one ``smo_tp_cmd_t`` per TP UE of a TP job, in UE order, after its end-of-job
                                command is loaded (ready is ``idft_jobq_cmd_ready``)
``rd_jobq_abort*``        in    valid only, one pulse with the slot of a job whose data read failed
``jobq_ldl_cfg*``         out   the job's settings (type, SSOR settings, llr_scale, alpha, grid fields, port
                                mask and noise variances), also watched by smo_ssor and smo_prec
``jobq_sinr_cfg*``        out   the report configuration of a job (base, record count, modulation per record,
                                the TP records and the job's ``ssor`` and ``llr_scale``)
``jobq_wr_cpl*``          out   completion entries with their addresses
``wr_jobq_cpl_resp*``     in    valid only, the write response of each completion entry, with its error bit
``wr_jobq_done*``         in    valid only, a job slot done, with its status and byte count
``seq_jobq_array_busy``   in    the array's busy flag, registered on entry and counted in PERF_ARRAY
========================  ====  ================================================================================

Pipeline and latency
--------------------

The figures below follow from the design. They were not measured separately.

========================================  ==================================================================
Step                                      Cycles
========================================  ==================================================================
descriptor beat to UE read request        3 (beat register, check, request register)
UE or group beat checked                  1 (UE), 2 (group), one beat a cycle
UE walk                                   9 per UE, beside the group pass
report scan of a job with a TP UE         1 per UE up to the last TP UE plus 1 per TP UE, between the
                                          ldl and the sinr configuration
PRB commands within a group               one a cycle while rd_dma takes them
gap between groups                        one cycle, once the loader has the next group (n_ue + 2 cycles)
end-of-job to completion request          ``wr_jobq_done`` plus 1
change of direction                       first command valid 2 cycles after the previous job's
                                          ``wr_jobq_done`` at the earliest
completion write                          one entry in flight
========================================  ==================================================================

The arithmetic in the command path is one 48-bit add per address, so no path holds more than one wide adder.

Storage
-------

==========================  ================  ==========================================================
Storage                     Size              Kind
==========================  ================  ==========================================================
UE records, 2 slots x 32    64 x 118 bits     ``smo_ram_1r1w``
validation scratch per UE   32 x 87 bits      flops, for the job being checked
descriptor fields           2 x 400 bits      flops
noise tables                2 x 1,024 bits    flops
report modulations          2 x 128 bits      flops
sinr TP fields              785 bits          flops, in the sinr configuration register
group entry registers       4 x 248 bits      flops
run offsets                 32 x 18 bits      flops
==========================  ================  ==========================================================

Synthesis
---------

``make synth UNIT=smo_jobq`` (uplink file list) and ``make synth UNIT=smo_jobq BUILD=precoder`` (ASAP7 slow
corner, 480 MHz) give these figures on 3cec637. Both take the release 1.1 defaults, so the TP logic is built.
"From inputs" is the worst path from an input under ideal clocks, and after the slash with the unit's port latency
L (126 ps) given back, as the port budgets are read (:doc:`../signoff`, "Port budgets").

=========================  =====================================  =====================================
Figure                     uplink build                           precoder build
=========================  =====================================  =====================================
cells                      77,073                                 78,406
registers                  15,623                                 15,797
area                       12,467 um2                             12,622 um2
worst slack, ideal clocks  -49 ps                                 -89 ps
worst slack, layout est.   +21 ps                                 +13 ps
from inputs                -9.9 / +116.1 ps                       -71.9 / +54.1 ps
to outputs from registers  +549.2 / +423.2 ps                     +546.2 / +420.2 ps
straight through           +107.3 ps                              +105.3 ps
SRAM macros                2 fakeregfile_64x64, 8,192 bits        2 fakeregfile_64x64, 8,192 bits
real multipliers           0                                      0
=========================  =====================================  =====================================

In both builds the worst path under ideal clocks lies inside the validator, from ``beat_ue_present_q`` through
the UE checks into ``fail_detail_q``, and both layouts meet it (``make pnr UNIT=smo_jobq``, ``make pnr
UNIT=smo_jobq BUILD=precoder``). The worst path from an input runs from ``jobq_rd_ctl_req_ready`` through the
control read grant into the UE walk's addend, and the only path straight through is ``s_axil_rready`` to
``s_axil_arready``. The array's busy flag has 0.6 T at the top level, and the register on entry leaves its
counter off the input path. The completion entry's cycle count is a per-slot counter rather than a subtract and
add behind the slot select, and the compare that finds the UE lanes in use runs one cycle ahead of the UE checks,
both to keep those paths short. The precoding logic adds 1,333 cells and
174 registers, most of them the precoding fields of the ldl configuration register (100 bits) and alpha and the
output shift of both descriptor slots (72 bits).

Most of the registers hold per-slot job state: the two noise tables and the ldl configuration register
(about 3,100 bits together), the validation scratch (2,500), the group contexts and the command register.

Assertions
----------

``rtl/smo_jobq_chk.sv`` is bound into every instance. It checks that valid is held and the payload stable until
taken on ``jobq_rd_ctl_req``, ``jobq_rd_cmd``, both configurations, ``jobq_wr_cpl`` and the AXI4-Lite B and R
channels. It checks that control beats are taken on arrival and never arrive unasked, that GROUP_GEN beats arrive
only while the generator runs, and that no descriptor is fetched while disabled, halted or into a held slot. Per
slot it checks that both configurations precede the first PRB command, that only one job is open on the command
stream, that ``wr_jobq_done`` arrives only for a job in the datapath, and that a datapath job's completion is never
requested before its done pulse. The ``ssor`` flag of every PRB command matches the ldl configuration of its
job (set only for an SSOR detection job), and so does the ``precode`` flag (set only for a precoding job). The
``ssor`` flag is clear on every end-of-job command, while ``precode`` is checked on it as on a PRB command.
``a_prec_alpha`` checks that a precoding job's ldl configuration carries an
alpha inside the range of rule 18. ``a_direction`` checks the change of direction: no command of a job is
valid while the other slot holds a job of the other type that has started and has not had its done pulse.
Completion requests never start into a full ring or after the halt, and STATUS.IDLE implies that no slot is held.
For TP jobs it checks that ``phase2`` appears only on commands of a job whose ldl configuration has type 2, that
a TP command is held until taken, belongs to a TP job whose configuration has gone out, comes only once no PRB
command of its job waits in the command register and never after the job's ``last`` one, that no PRB command of a
job follows one of its TP commands, and that no job's configuration goes out while a job with ``phase2`` still
owes its TP command with ``last``. ``a_failed_eoj_no_last`` checks that an end-of-job command whose status is
not OK never follows the PRB command with ``job_last`` of its job, which is what lets smo_rd_dma pass such an
end-of-job on at once (:doc:`rd_dma`). ``a_sinr_tp_records`` checks the sinr configuration: a TP record lies below ``report_count`` and has
a size index below 53, every other record has ``report_ue`` and ``report_size`` zero, and ``ssor`` and
``llr_scale`` are zero when no record is a TP one.

Verification
------------

The testbench in ``dv/units/jobq`` drives the AXI4-Lite port like a driver and plays rd_dma (control beats from a
memory model, in order, after random latency and with random gaps, read errors at chosen beat addresses, PRB
commands under random backpressure, aborts), ldl and sinr (configurations under backpressure) and wr_dma (done
pulses after random delays, completion writes with random ready and injected response errors). Expected values
come from a model in the testbench written from the specification: validation status and the set of allowed
details, the control reads a job may issue, every field of every PRB command, both configurations, and the
completion entry. Every command stream of a detection job is also checked against the LLR placement formula by
marking every byte each command implies and checking that each UE's buffer is covered exactly once. For a
precoding job the model gives the layer symbol address of every command instead, and it leaves out the ``mod`` of a
layer whose qm is not a modulation, because the job ignores qm. A monitor checks the direction rule on every test:
when a job's first command is valid, every earlier job of the other type that reached the datapath must already
have had its done pulse. A command that is valid in the cycle of the pulse counts as too early.

======================  ==============================================================================
Test                    What it checks
======================  ==============================================================================
``jobq_regs_*``         Reset values, unmapped SLVERR, WSTRB ignored, ring registers locked while enabled,
                        size clamp, doorbell rules (backwards, past the end, index too large, same tail,
                        full), CPL_HEAD rule, IRQ_CLEAR, irq output, ERR_LOG clear, PERF_ARRAY and PERF_CTRL.
                        PERF_ARRAY is also compared with a testbench count (busy cycles since reset or the
                        last clear, as a read sees them at its AR handshake) while the busy flag toggles at
                        random through reads and clears, and while it stays set across a clear
``jobq_rules_*``        One job per validation rule (1 to 17, several rules with two cases), a good SSOR
                        job that runs, a precoding job (UNSUPPORTED 1 in the uplink build, OK in the
                        precoder build), read errors on descriptor,
                        UE, group and noise tables and on the group table's second pass (FETCH_ERROR,
                        ``report_count`` 0), a rule breaking after a read error in the same table, ERR_LOG
                        holding the first failure
``jobq_prb_*``          Valid jobs up to 64 groups and 32 UEs, one-PRB groups, an unaligned LLR base
``jobq_ssor_*``         Twelve valid jobs alternating SSOR and plain detection, so both slots hold one of
                        each, with ``sweeps`` and ``omega`` left set in some plain jobs. The ``ssor`` flag is
                        checked on every command and the count of flagged commands must match the model's
``jobq_ring_*``         Two-entry rings with back-to-back and repeated doorbells, bad doorbells between them
``jobq_cpl_full_*``     Completions stop at a full two-entry ring and resume after CPL_HEAD moves
``jobq_fatal_*``        A completion write error halts the block, no later entry, STATUS IDLE and HALTED
``jobq_errors_*``       Aborts from rd_dma, GROUP_GEN read errors, write errors
``jobq_random_*``       100 jobs mixing valid jobs, broken rules, read errors, aborts, SSOR and precoding
                        jobs (random alpha, SSOR bit, grid stride near its span, faults) under random ring
                        sizes, latencies and backpressure
``jobq_reset_*``        Reset in mid-traffic, a write and a read in the first cycle after it, jobs after it
``jobq_precode_*``      Rule 18 (alpha 0, -0, negative, infinity, NaN, subnormal, the smallest normal, the
                        largest float below 1, 2^64 and the largest float fail, 1 and the largest float
                        below 2^64 pass), rule 19, rule 14 on an SSOR precoding job, rules 1 and 16 first,
                        rule 20 (span - 1 fails, span passes, one symbol with stride 0 passes, two symbols
                        with stride 0 fail), rules 11 and 12 not checked, rules 10 and 13 checked, a read
                        error planted on the noise table that must not matter, table and re-read errors,
                        an abort, a write error, and eight random precoding jobs up to 64 groups. In the
                        uplink build the same jobs complete UNSUPPORTED 1 unless a rule of 1, 2 or 14 to 17
                        breaks
``jobq_direction_*``    Sixteen jobs, detection (some SSOR) and precoding mixed, one doorbell each, with
                        done pulses 50 to 400 cycles after the end-of-job. The precoder build must see at
                        least eight changes of direction, and every build at least one job whose commands
                        start before the same-type job ahead of it is done
``jobq_*_precoder_*``   The regs, rules, prb, ssor, errors, random, precode and direction tests in the
                        precoder build (``PRECODER=1``), where BUILD reads 0x01010001 and precoding jobs run
``jobq_tp_rules_*``     Release 1.1. A base TP job of five UEs (a QPSK TP UE of 6 PRBs and a pi/2-BPSK TP UE
                        of 9 PRBs, M1 = 9, sharing their groups) passes, then each of rules 21 to 25 alone:
                        21 (two layers), 22 (code 1 in layer 0, in layer 2, and with tp byte 0xFE), 11 (code
                        1 in a type 0 job, code 3 on a TP UE), 23 (11 PRBs, while 10 pass), 24 (one byte
                        short, the exact size with address bits 63:48 and 5:0 set passes, a zero size), 25 (a
                        gap inside one table beat and a UE listed again in the next beat, while a run across
                        the beat boundary passes). With four UEs the scratch entry is alone in the second
                        beat, where rule 24 still applies and a read error gives FETCH_ERROR. Rule 21 beside
                        a read error, and rules 1 and 12, come out as for a detection job. Each failing case
                        must break exactly its one rule in the testbench model
``jobq_tp_none_*``      Twelve detection jobs (some SSOR) run as type 0 and again as type 2 with no TP flag,
                        bits 7:1 of tp set and a zero scratch size. The two command streams must be equal
``jobq_tp_shared_*``    24 random TP jobs with one to four TP UEs on runs that may overlap, cut into groups
                        at every run end and at random places and shared with other UEs' layers, some in
                        SSOR mode, under random backpressure on the TP commands
``jobq_tp_errors_*``    Aborts, GROUP_GEN read errors and write errors in random TP jobs. All TP commands
                        still come, after the end-of-job command
``jobq_tp_mixed_*``     Sixteen jobs alternating TP and plain detection (and precoding in the precoder
                        build) with done pulses 50 to 400 cycles after the end-of-job. At least one TP
                        job and plain detection job must overlap, which a hold at that change would stop
``jobq_tp_report_*``    The sinr configuration of the base TP job four times (exact and SSOR, fast and slow
                        ready) and of a job of 32 UEs whose TP UEs are UE 0 (pi/2-BPSK, 5 PRBs) and UE 31
                        (16 PRBs), compared with values written out from the interface specification, and
                        the cycles between the ldl and the sinr configuration (6 and 34). The base job as
                        type 0 must have no TP record
``jobq_tp_off_*``       Release 1.0.1 (RELEASE_MINOR 0): BUILD reads 0x01010000 plus PRECODER, TP jobs
                        valid in release 1.1 fail rule 17 with no table read, type 0 and 1 jobs still run
``jobq_*_tp_*``         The regs, rules, random, prb and ssor tests in the release 1.1 build. The random test
                        then makes about one job in four a random TP job, with a short scratch size, an
                        abort, a write error, code 1 on a random UE, a UE table read error, a PRB total off
                        by one or a re-read error
``jobq_regs_header``    Compiles ``sw/include/smo_regs.h`` with the C compiler (C11, warnings as errors)
                        and checks the grid_stride view and the precoding helpers against values worked
                        out from the interface specification
``jobq_reg_map_spec``   Reads the register table of the interface specification and compares it with the
                        header's offsets and field macros (evaluated by the C compiler) and with the
                        offsets, ID, interrupt bits and release of ``smo_pkg`` and ``smo_jobq_pkg``
======================  ==============================================================================

``make test T='jobq*'`` runs all 54 listed tests (52 under the simulator). The testbench also builds in Verilator
with ``--binary --timing --assert -Wno-fatal -CFLAGS -O0 --output-split 5000``. The ``-Wno-fatal`` is needed for
the testbench's own width warnings, and with the default optimization the largest generated file did not finish
compiling in 25 minutes. The Verilator runs are not part of ``make test`` and were last made on the RTL and
testbench of e4d4e6f, before transform precoding. There, with ``-GPRECODER=1``, the testbench passed the regs,
rules, ssor, errors and prb tests with seed 11 and the random, precode and direction tests with seeds 11 and 29
(Verilator's own random streams, so not the same jobs as under the simulator), and with ``-GPRECODER=0`` all 19
uplink tests of its ``tests.list``, run with their seed numbers as Verilator seeds. They have not been run on this
tree.

A planted-fault check on copies of the RTL
(completion without waiting for done, a lost run offset, a doorbell without the backwards check, a stalled control
beat) was caught by the testbench or the checker in each case. For the precoding change four more faults were
planted on copies (no hold at a change of direction, rule 20 compared with ``<=``, rule 18 without the exponent 255
check, the layer symbol address stepping by 1,536), and ``jobq_precode_precoder_*`` or
``jobq_direction_precoder_*`` failed on each. The first also fired ``a_direction``. After rule 18 was narrowed to
``[1, 2^64)``, its bounds moved by one exponent step on copies (126 for the lower, 191 for the upper) failed
``jobq_precode_precoder_*`` as well, and the upper one also fired ``a_prec_alpha``.

Of the unit's rows in ``dv/mutants/mutants.tsv``, m17 stops flagging rule 9 and is killed by ``jobq_rules_*`` and
``jobq_random_*``, which break that rule in the first and the last group of a beat and in random jobs. m14 resets
``first_cmd_q`` to 1 instead of 0, which cannot be seen at the ports. The flag only feeds ``job_first`` of a PRB
command, a command is issued only while a job is active, and the job start that makes it active sets the flag in
any case. m42 drops the valid term from the validator's grant (``val_req_grant``). The validator reads the grant
only together with its own request valid, or in states where that valid is 1. Both rows survive ``jobq_*`` and are
proved equivalent with eqy in both builds (``dv/mutants/prove_survivor.py``, see :doc:`../formal`). For m14 the
flag and the command it feeds (``prb_cmd``) are left unmatched and smo_jobq_val is a black box, and for m42 the
grant is left unmatched and smo_jobq_gen is a black box. Both proofs use m16 as the control that must fail.

For the TP tests the testbench model adds rules 21 to 25, the UE read of ``ceil((n_ues + 1)/4)`` beats, the
scratch areas from the size table of the interface specification (N, M1, M2 and H, written into the testbench
package), the TP fields of every PRB command with ``k1 = k mod M1`` and ``k2 = k div M1``, and the TP commands. An
smo_idft stand-in takes the TP commands under random backpressure and compares each with the model. Like
smo_idft in the top, it takes them only after the job's end-of-job command, and the job's done pulse waits for
them, so a unit that held the end-of-job command behind its TP commands would hang. The LLR
placement check leaves out TP layers, which write no LLR in phase 1. Every field of every sinr configuration is
checked in every test: for each record the modulation and, for a TP UE, ``report_tp``, ``report_ue`` and the row
of its size in the table, zero TP fields elsewhere, QPSK past the count, and ``ssor`` and ``llr_scale`` from the
descriptor only in a job with a TP UE. The release 1.0.1 runs therefore check that every configuration is that of
release 1.0.1. In the release 1.1 runs the testbench also
writes every table into the memory store of the C reference model (``dv/model``) and runs each detection or TP job
through it whose descriptor and tables read without error. The C model's status must match, its detail must be
among the testbench model's, and the two must agree on which of rules 21 to 25 break. The Verilator build of the
testbench described above was not repeated after the TP tests were added.

Known limits
------------

* Completions are written one at a time, so each job's retirement waits for the previous entry's write response.
* Validation handles one job at a time, and the walk adds up to 288 cycles for 32 UEs, mostly hidden behind the
  group and noise reads. A TP job adds six cycles for rule 24 before its group read.
* The sinr configuration of a job with a TP UE, and with it the job's first PRB command, waits for the report
  scan, which takes one cycle per UE up to the last TP UE plus one per TP UE (at most 64 cycles).
* The TP commands of a job take three cycles per TP UE and one per other UE below the last TP UE, once the
  end-of-job command is loaded. The next job's configuration waits for them.
* Rule 24 is not evaluated when a UE beat of the job had a read error, so such a job completes FETCH_ERROR even
  when its scratch area is too small, unless another UE rule broke.
* A change of direction costs the previous job's whole drain, from its end-of-job command to its done pulse,
  because the first command of the next job waits for that pulse. Jobs of the same type are not held.
* The cases of a read and a write to one register in the same cycle, and reads overlapping writes, are not tested.
