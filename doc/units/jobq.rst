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
``smo_jobq_val``         Descriptor fetch and checks, UE table checks, noise read, pass sequencing and
                         the job's status
``smo_jobq_val_group``   Group table checks (two stages) and the PRB totals of rule 12, inside
                         ``smo_jobq_val``
``smo_jobq_val_walk``    The walk that derives the per-UE records and the report modulations, inside
                         ``smo_jobq_val``
``smo_jobq_gen``         ldl and sinr configurations, group table re-read, PRB and end-of-job commands
``smo_jobq_cpl``         Slot tracking, completion entries, CPL_TAIL advance, fatal halt
``smo_jobq``             Connects the parts, the UE record RAM and the control read arbiter
=======================  ==============================================================================

Operation
---------

While CTRL.ENABLE is set, the block is not halted, the ring holds a descriptor and the next slot is free,
``smo_jobq_val`` issues a one-beat DESC read at ``DESC_BASE + 64 * DESC_HEAD.index``. DESC_HEAD advances when that
beat arrives. The job then reads, in this order and each only if everything before it passed: the UE table
(``ceil(n_ues/4)`` beats), the group table (``ceil(n_groups/4)`` beats, kind GROUP_VAL) and the noise table (2 beats,
detect jobs only). Every beat is checked in the cycle after it arrives, so ``rd_jobq_ctl_beat_ready`` is tied high
and a control beat never holds the head of the reorder buffer.

When the descriptor fails a rule, or the job is a precoding job, no table is read. Neither build holds the
precoder yet, so a precoding job completes UNSUPPORTED with detail 1 in both builds, and ``PRECODER`` only sets the
BUILD register. An SSOR detection job is checked like any other detection job, with rules 14 and 15 on top, and
runs in both builds. A job that fails reads nothing more, sends nothing to the datapath and completes
with its status and detail in ring order.

Once the UE table has passed, a walk over the UEs runs beside the group pass. For each UE it takes nine cycles:
eight steps that form ``prb_total * bytes_per_re / 2`` one multiplier bit a step and the report modulation of each
layer, and one cycle that writes the UE record. The record holds the LLR base, ``sym_stride = N_u * B_u`` (24 times
the product, as two shifts and an add), ``B_u``, the report index of the UE's layer 0, the layer count and the
modulation of each layer. The record keeps no byte offset per layer, because the write DMA appends the LLRs of a
UE's layers in order as they arrive.

A validated job waits for the generator, which takes the older of the waiting jobs. It loads the ldl configuration
(with the noise table) and the sinr configuration (report base, count and the modulation of every record) into
their output registers. PRB commands start once both have been taken. The group table is read again one beat at a
time (kind GROUP_GEN) into four entry registers, and a read is issued only when an entry is free for its beat. A
loader turns the next group into a context (one UE record read a cycle, its layers appended in group order) while
the current group issues one command per PRB. A one-PRB group therefore never waits for its own table read or its
UE records. The run address of a UE is ``llr_base + offset``, where the offset grows by ``12 * B_u`` per PRB of the
UE and is handed from group to group in a 32-entry register file cleared at job start. The channel and IQ
addresses are ``chan_base + (prb << 10)`` and ``iq_base + 1536 * prb``, the latter kept as a running sum. After the
last PRB the end-of-job command follows (``eoj_status`` OK, or FETCH_ERROR after a GROUP_GEN read error). Every
PRB command of an SSOR job has ``ssor`` set, and the end-of-job command never has. The ldl configuration carries
``ssor``, ``sweeps`` and ``omega`` as the descriptor gives them.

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
precoding job                          UNSUPPORTED, detail 1
UE or group table rule                 DESC_ERROR, detail = rule (also when a beat of the same table
                                       had a read error)
read error on the UE or group table    FETCH_ERROR
rule 12 (PRB totals)                   DESC_ERROR 12, checked after a clean group pass
read error on the noise table          READ_ERROR, no datapath
GROUP_GEN read error                   end-of-job with FETCH_ERROR at once, completion FETCH_ERROR
``rd_jobq_abort`` for the slot         end-of-job at once, completion from ``wr_jobq_done``
datapath job                           ``wr_jobq_done.status``, unless the end-of-job carried FETCH_ERROR
=====================================  ====================================================================

``llr_bytes`` comes from ``wr_jobq_done``. ``report_count`` is the job's UE layer count when the job reached the
datapath and completes OK, READ_ERROR or WRITE_ERROR, because only those jobs write reports. It is 0 for every other
job, including a datapath job that completes FETCH_ERROR after a GROUP_GEN read error. ``cycles`` counts from the cycle in which the DESC read request is transferred to
the first cycle in which the completion request is valid.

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
* The ready outputs stay low for one cycle after ``rst_n`` rises inside the unit.
* After a completion write error the block is halted. Jobs already fetched finish their datapath, and each is then
  released without a completion entry, so STATUS returns to IDLE with HALTED set.

Pipeline and latency
--------------------

The figures below follow from the design. They were not measured separately.

========================================  ==================================================================
Step                                      Cycles
========================================  ==================================================================
descriptor beat to UE read request        3 (beat register, check, request register)
UE or group beat checked                  1 (UE), 2 (group), one beat a cycle
UE walk                                   9 per UE, beside the group pass
PRB commands within a group               one a cycle while rd_dma takes them
gap between groups                        one cycle, once the loader has the next group (n_ue + 2 cycles)
end-of-job to completion request          ``wr_jobq_done`` plus 1
completion write                          one entry in flight
========================================  ==================================================================

The arithmetic in the command path is one 48-bit add per address, so no path holds more than one wide adder.

Storage
-------

==========================  ================  ==========================================================
Storage                     Size              Kind
==========================  ================  ==========================================================
UE records, 2 slots x 32    64 x 93 bits      ``smo_ram_1r1w``
validation scratch per UE   32 x 79 bits      flops, for the job being checked
descriptor fields           2 x 290 bits      flops
noise tables                2 x 1,024 bits    flops
report modulations          2 x 128 bits      flops
group entry registers       4 x 248 bits      flops
run offsets                 32 x 18 bits      flops
==========================  ================  ==========================================================

Synthesis
---------

``make synth UNIT=smo_jobq`` (uplink file list, ASAP7 slow corner, 480 MHz) gives these figures.

=========================  ===============================================
Figure                     Value
=========================  ===============================================
cells                      61,428
registers                  13,103
worst slack, ideal clocks  -22 ps
worst slack, layout est.   +67 ps
SRAM macros                2 fakeregfile_64x64, 8,192 bits (1 KiB)
real multipliers           0
=========================  ===============================================

The worst path with ideal clocks runs from the validation beat index (``beat_index_q``) through the rule
adders into ``fail_detail_q``. The path holds no logic of the UE record, and the same script gave +31 ps while
the record still held byte offsets, so the miss comes from a different mapping of unchanged logic.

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
job (set only for an SSOR detection job), and it is clear on every end-of-job command. Completion requests never start into a full ring or after the halt, and STATUS.IDLE
implies that no slot is held.

Verification
------------

The testbench in ``dv/units/jobq`` drives the AXI4-Lite port like a driver and plays rd_dma (control beats from a
memory model, in order, after random latency and with random gaps, read errors at chosen beat addresses, PRB
commands under random backpressure, aborts), ldl and sinr (configurations under backpressure) and wr_dma (done
pulses after random delays, completion writes with random ready and injected response errors). Expected values
come from a model in the testbench written from the specification: validation status and the set of allowed
details, the control reads a job may issue, every field of every PRB command, both configurations, and the
completion entry. Every command stream is also checked against the LLR placement formula by marking every byte each
command implies and checking that each UE's buffer is covered exactly once.

======================  ==============================================================================
Test                    What it checks
======================  ==============================================================================
``jobq_regs_*``         Reset values, unmapped SLVERR, WSTRB ignored, ring registers locked while enabled,
                        size clamp, doorbell rules (backwards, past the end, index too large, same tail,
                        full), CPL_HEAD rule, IRQ_CLEAR, irq output, ERR_LOG clear, PERF_ARRAY and PERF_CTRL
``jobq_rules_*``        One job per validation rule (1 to 17, several rules with two cases), a good SSOR
                        job that runs, the precoding job's UNSUPPORTED detail, read errors on descriptor,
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
                        jobs under random ring sizes, latencies and backpressure
``jobq_reset_*``        Reset in mid-traffic, a write and a read in the first cycle after it, jobs after it
``jobq_*_precoder_*``   The regs, rules, ssor and random tests in the precoder build (``PRECODER=1``):
                        BUILD reads 1 and precoding jobs still complete UNSUPPORTED with detail 1
======================  ==============================================================================

``make test T='jobq*'`` runs all 21 listed tests under the simulator. The same testbench builds in Verilator
with ``--binary --timing --assert -Wno-fatal -CFLAGS -O0 --output-split 5000``, once with ``-GPRECODER=0`` and once
with ``-GPRECODER=1`` (about 3.5 minutes each), and passed the 18 tests listed before the ``jobq_ssor_*`` tests
were added. The SSOR change has not been run in Verilator. The ``-Wno-fatal`` is needed for the testbench's own
width warnings. With the default optimization the largest
generated file did not finish compiling in 25 minutes. A planted-fault check on copies of the RTL
(completion without waiting for done, a lost run offset, a doorbell without the backwards check, a stalled control
beat) was caught by the testbench or the checker in each case.

Of the unit's rows in ``dv/mutants/mutants.tsv``, m17 stops flagging rule 9 and is killed by ``jobq_rules_*`` and
``jobq_random_*``, which break that rule in the first and the last group of a beat and in random jobs. m14 resets
``first_cmd_q`` to 1 instead of 0, which cannot be seen at the ports. The flag only feeds ``job_first`` of a PRB
command, a command is issued only while a job is active, and the job start that makes it active sets the flag in
any case. ``dv/units/jobq/formal/prove_gen_change.py m14 --check`` proves this with a SymbiYosys miter of
``smo_jobq_gen`` against the changed copy, in which every output must be equal for every input sequence from reset
(latch correspondence, then PDR, about 1.5 minutes). With ``--check`` it also runs two changes that do matter (no
``job_first`` on a new job, ``active_q`` set in reset), and the miter must find a trace for each. m14 is waived in
``dv/mutants/waivers.tsv`` on that proof. ``dv/mutants/run_mutants.py m14 m16 m17`` gave m14 survived and waived,
m16 and m17 killed.

Known limits
------------

* Completions are written one at a time, so each job's retirement waits for the previous entry's write response.
* Validation handles one job at a time, and the walk adds up to 288 cycles for 32 UEs, mostly hidden behind the
  group and noise reads.
* Precoding jobs are not run in either build. Alpha and the output shift in the descriptor's noise_base field are
  not read, and a job that breaks a descriptor rule as well completes DESC_ERROR as the specification orders.
  Rules 18 to 20 of the precoder build, the skipping of rules 11 and 12 for precoding jobs and the hold at a
  change of job type (see the interface specification) are not built.
* The cases of a read and a write to one register in the same cycle, and reads overlapping writes, are not tested.
