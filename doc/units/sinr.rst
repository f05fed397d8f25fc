smo_sinr
========

smo_sinr builds the report records of a job: one 16-byte record per UE layer with the mean SINR over the PRBs
where the layer was kept, the mean squared error of its hard decisions, and the two counts. It sums what
smo_ldl and smo_demap send during the job and, when the job's end-of-job item arrives, turns the sums into
records through smo_ldl's scalar service. The arithmetic is the one of doc/ldl.rst (section "Report
arithmetic"), bit for bit. For a transform-precoded (TP) UE, its submodule smo_sinr_tp also forms the UE's
scalars during the job and sends them to smo_idft, as doc/arithmetic.rst defines them (sections "Scalars of a TP
UE" and "Report of a TP UE").

Operation
---------

Each job slot has its own accumulators, so a job's report can still be running while the next job, in the
other slot, already sends statistics and samples. For each record ``r`` of a slot we keep:

============== ========= ================================================================================
value          width     update
============== ========= ================================================================================
``ssum_r``     binary32  ``fp(ssum_r + sinr)`` for every statistic of the record that is not erased
``np_r``       10 bits   plus one for every such statistic
``esum_r``     29 bits   plus ``err_sq`` for every valid EVM lane of the record
``nre_r``      16 bits   plus one for every such lane
============== ========= ================================================================================

The widths hold the largest job of the specification: 273 PRBs of 14 data symbols give at most 45,864 REs
per record, and with ``err_sq`` at most 7,938 the error sum stays below 2^29.

The SINR sum uses smo_sinr's own binary32 adder (``smo_ldl_fadd``, the adder of smo_ldl, so rounding and flush
rules are the same). A statistic waits while an earlier add of the same slot and record is still in the adder.
Statistics come at most eight per PRB, so this wait costs nothing in practice. A statistic that cannot go on at
once is taken into a one-entry skid register and waits there, and the input is ready exactly when that register
is empty. The ready therefore never depends on the statistic offered, which keeps the unit from closing a
one-cycle loop through smo_stat_mux and smo_ldl (doc/signoff.rst, "Port budgets"). A statistic is processed in
the same cycle as without the register, but smo_ldl sees it taken up to a few cycles earlier.

The EVM path takes two lanes every cycle and never stalls on samples. When both lanes name the same record,
their errors are added and the count goes up by two. The merged item is registered, and in the next cycle
each lane reads, adds and writes back its record.

The end-of-job item passes through the same register, so every earlier sample is in its sum when the item
reaches the report queue. Statistics of a PRB always reach smo_sinr before the PRB's apply starts, so they
come before the job's end-of-job item, and the checker asserts this. Because the skid register takes a statistic
early, an end-of-job item that reaches the report queue while a statistic of its slot still waits there is held
back in a register of its own until that statistic has gone on, and the EVM input waits meanwhile. smo_sinr_tp
takes no statistic of a job after the job's end, so the item would otherwise strand it. The report of a slot also
waits until no add of that slot is left in the adder.

The input's ready for EVM items never looks at the item offered. It is low while the report queue is full, when
both slots hold a job that has ended and no sample can come, and while an end-of-job item is held back.

The sums of a slot are cleared in the cycle after the slot's report is released, and those of both slots after
reset, so a new configuration always finds its slot cleared. The clear is registered because it reaches some
5,800 flops.

Responses of the scalar service are registered as they arrive, before the report entries and smo_sinr_tp see
them. This adds one cycle to every service operation, about 21 cycles to a 64-record report and about 6% to the TP
chains of the paced tests.

Report
------

Reports run one at a time, in end-of-job order. A report loads its records in order into four entries. For
each entry the unit converts ``np_r``, ``esum_r`` and ``nre_r`` to binary32 (round to nearest even) and asks
the scalar service for these operations:

======= ======================================== =============================
tag     operation                                result
======= ======================================== =============================
0       ``recip(fp(np_r))``, then                ``sinr_r``
        ``fp(ssum_r * recip)``
1       ``fp(fp(esum_r) * dd_Q)``, then          ``mse_r``
        ``fp(that * recip(fp(nre_r) * 2^10))``
2       ``recip(fp(nre_r) * 2^10)``              operand of the last multiply
======= ======================================== =============================

Tag bits 3:2 hold the entry, bits 1:0 the operation. The second operation of tags 0 and 1 reuses its tag
after the first result is back. A record with ``np_r = 0`` gets ``sinr = +0`` and one with ``nre_r = 0`` gets
``mse = +0``, without operations. One request is held at a time on ``sinr_ldl_req``, the oldest entry first,
and responses may return in any order.

Records retire in order into a 64-byte beat, four records to a beat, record ``k`` of the beat at bytes
``16k`` to ``16k+15``. A beat goes out on ``sinr_wr_rpt`` once it is full or holds the job's last record, at
``report_base`` (bits 5:0 cleared) plus 64 per beat, with strobes on the job's records only. The done item
follows the last beat.

Special cases:

* A job with end-of-job status FETCH_ERROR, or with ``report_count = 0``, gets no beats and only the done
  item. OK and READ_ERROR jobs get the full report, with whatever the job sent before its end.
* Every end-of-job item gets exactly one done item.
* A slot's accumulators are cleared when its configuration is taken and again when its done item is sent.
  ``jobq_sinr_cfg_ready`` is low for a slot whose report is still running.

Transform-precoded UEs
----------------------

A TP UE has one layer and so one record, which has ``report_tp`` set in the report configuration, together
with the UE's index and its size index in ``rtl/smo_tp_sizes_pkg.sv``. The configuration also brings the job's
``ssor`` bit and ``llr_scale``. Records in UE order are in record order, so smo_sinr_tp walks the records of a
job in order and sends one ``smo_tp_scal_t`` item per TP record on ``sinr_idft_scal``. Each item carries the
job tag of its slot, one bit per slot that flips with every configuration with TP records. smo_idft flips its
own copy at each go and so knows a late item of a failed job from one of the slot's next job
(:doc:`idft`).

A statistic of a TP record still counts in ``np_r``, but its SINR is not summed. It goes into a queue of eight
entries instead, and from there one at a time to the scalar service:

============ ============================================== =====================================
mode         operations of one statistic                    kept in
============ ============================================== =====================================
exact        ``asum = fp(asum + a)``, a = 1.0 when erased   ``ssum_r`` of the record
SSOR         ``fp(g * g)``, then ``qsum``, and beside it    ``ssum_r`` (gsum), ``qsum_r``,
             ``gsum`` and ``vsum``; nothing when erased     ``vsum_r``
============ ============================================== =====================================

In SSOR mode ``g`` comes from the statistic's ``gain`` and ``v`` from its ``noise`` field. The gsum and vsum adds
go out right behind the square, so an SSOR statistic takes about two service latencies. The queue holds a PRB's
statistics, so smo_ldl and smo_ssor never wait for it at the PRB rate.

When a record has all N statistics in, and the records before it have been sent, smo_sinr_tp runs its chain, one
operation at a time:

========== ==================================================================================================
mode       operations, in order
========== ==================================================================================================
exact      ``rN = RECIP(fp(N))``, ``abar = MUL(asum, rN)``, clamped to 1.0 and set to 1.0 when every PRB
           was erased, ``mubar = ADD(1.0, -abar)``, ``ratio = RECIP(abar)``
SSOR       ``rN``, ``mubar = MUL(gsum, rN)``, ``MUL(qsum, rN)``, ``MUL(mubar, mubar)``, their difference
           (negative results become +0), ``MUL(vsum, rN)``, ``npi`` as the sum of the last two,
           ``ratio = MUL(mubar, RECIP(npi))``
both       ``SINR_TP = MUL(mubar, ratio)``, ``k = MUL(c_Q, s)``, ``lambda = MUL(k, ratio)`` capped at
           ``Lmax_Q``, ``MUL(lambda, mubar)``, ``MUL(that, e_Q)`` rounded to beta, ``RSQRT(fp(M))``,
           ``lam_m = MUL(lambda, that)``, ``lam_c = MUL(lam_m, KINV)``
========== ==================================================================================================

A subtraction is an ``ADD`` with the sign of ``b`` flipped, and a zero result of either sign is kept as +0.
``SINR_TP`` overwrites ``ssum_r``, where the report takes it as it stands. beta, ``eL = 141 - e`` (e the biased
exponent of ``lam_m``) and x0 follow from the binary32 words by shifts and compares, with no multiply.
For example, the worked case of doc/arithmetic.rst ends with ``lam_m`` at exponent 127 and ``lam_c = 0.85278696``
at exponent 126, so eL is 14, the mantissa of ``lam_c`` is shifted right by 10 and rounded, and x0 is 13972.

pi/2-BPSK records come as QPSK in ``report_mod``, which gives them QPSK's constants and ``dd_Q``.

Scalar service tags of smo_sinr_tp have bits 1:0 set to 3. Bits 3:2 are 1 for the chain, 0 for the exact add,
the square and the qsum add (never two of them in flight), 2 for the gsum add and 3 for the vsum add. The request
register of smo_sinr gives smo_sinr_tp the first turn, because smo_idft waits for its scalars.

One job owns smo_sinr_tp at a time, in the order of the configurations, and at most one more waits. The owner
clears the counts of the TP records when it takes over, and lets go once its last TP record is sent. A report
waits while its job owns the unit or waits for it.
A read error can cut a job's statistics short, and then its end-of-job item arrives while some TP record is
still incomplete. The job gives up the rest of its records at that point: nothing new goes to the service, the
queue drains, the operations in flight return, and no item is sent for the records left. A statistic of the
next job waits meanwhile. In normal operation that never happens, because the next job's PRBs follow phase 2,
which needs every scalar of the job before.

The report of a TP record takes ``sinr`` from ``ssum_r`` and ``mse`` and ``re_count`` from the EVM samples of
phase 2 as for any record, so ``re_count`` is ``M L`` when beta is nonzero and 0 otherwise. After a read error
the record has ``sinr``, ``mse`` and ``re_count`` zero and keeps ``prb_count``.

Ports
-----

Types are in ``rtl/smo_pkg.sv``. A name ending in ``*`` stands for the signals with that prefix, which for a
handshake are valid, ready and payload.

====================  ====  ====================================================================================
port                  dir   use
====================  ====  ====================================================================================
``jobq_sinr_cfg*``    in    the report configuration of a job
``ldl_sinr_stat*``    in    per-layer statistics of each PRB, from smo_ldl or smo_ssor through smo_stat_mux
``demap_sinr_evm*``   in    EVM samples and end-of-job items from smo_demap
``sinr_ldl_req*``     out   requests to smo_ldl's scalar service
``ldl_sinr_rsp*``     in    valid only, the responses to those requests
``sinr_wr_rpt*``      out   report beats, then the job's ``done`` item, to smo_wr_dma
``sinr_idft_scal*``   out   x0, eL and beta of each TP UE, in UE order, to smo_idft
====================  ====  ====================================================================================

Storage
-------

All storage is flops. Each array stays below 4,096 bits.

=============================== ===================== =======
array                           contents              bits
=============================== ===================== =======
SINR sums, 2 x 64 x (32 + 10)   ``ssum``, ``np``      2 x 2,688
EVM sums, 2 x 64 x (29 + 16)    ``esum``, ``nre``     2 x 2,880
slot configuration, 2 x 969     base, count, modes,   1,938
                                TP records
report entries, 4 x 358         operands and results  1,432
beat assembly, 512 + 64         data and strobes      576
TP counts, 64 x (9 + 1)         statistics in, kept   640
TP sums, 64 x 32 each           ``qsum``, ``vsum``    2 x 2,048
TP statistic queue, 8 x 71      record, flags, values 568
TP chain and output             operands, result      about 320
statistic skid register         slot, record, erased, 136
                                four values
service response register       tag, result           36
=============================== ===================== =======

Assertions
----------

``smo_sinr_chk`` checks that every input and output holds its valid and payload until taken, that a service
tag is never reused while in flight and every response answers a request, that no statistic or sample of a
slot arrives after the slot's end-of-job item, that no end-of-job item reaches the report queue while a statistic
of its slot waits in the skid register, that a report starts only when the slot's adds are done, that
the report queue never overflows, that beats are aligned with strobes on whole records, and that every done
item answers an end-of-job item. ``smo_sinr_tp_chk`` checks that the TP item holds until taken, that at most
two jobs wait for smo_sinr_tp, that eL fits its six bits, that a nonzero x0 lies from 9949 to 19897, that
the items of a job leave in UE order, that no two jobs of one slot wait for the unit at once, and that every
item carries the tag of the last configuration of its slot, which the checker counts itself.

Testbench
---------

``dv/units/sinr/tb_smo_sinr.sv`` builds jobs with random records, modulations, erased layers, repeated
records in one PRB (both lanes of an item on one record, and statistics of one record back to back), records
with statistics but no samples and the reverse, READ_ERROR, FETCH_ERROR and empty jobs. Jobs alternate between
the slots, and a slot is configured again only after its done item, so jobs run back to back on the same
record indices. The expected records come from ``sinr_model.c``, written from doc/ldl.rst, which also serves
as the scalar-service stub (random ready, results after a random latency, out of order). Every input has
random gaps and the report output random ready. One test resets the unit in the middle of traffic, with a
configuration waiting at the input in the first cycle after reset.

TP jobs put one to eight TP records among ordinary ones, each on a run of N PRBs of a random or given size,
with random erased PRBs, every PRB erased, or the erased PRBs and ``a(p)`` of the worked cases of
doc/arithmetic.rst. Two directed cases reach the clamps: ``a(p) = v(p) = 2^-20`` takes lambda above
``Lmax_Q``, and ``g = 0x3E217C74`` on all of 160 PRBs gives an SSOR spread that rounds to -7.45e-9. The expected scalars and ``SINR_TP`` come from ``smo_tp_scalars_exact`` and
``smo_tp_scalars_ssor`` of the C model (``dv/model/smo_tp_model.c``), through ``sinr_tp_model.c``, and the
worked cases are also checked against the beta, x0, eL and lambda that doc/arithmetic.rst states. The
expected job tag of each item comes from the testbench's own count of the configurations with TP records taken
in each slot. The stub answers ``RSQRT`` with the C model's ``smo_rsqrt``. Phase 2 is stood in for by one data symbol of EVM samples per
TP record with a nonzero beta, sent only after the job's scalar items have been taken, and the end-of-job item
waits for them too. Read-error jobs come with and without statistics cut short. The paced tests send a PRB's
statistics every 560 cycles, let a job's statistics start only once the scalars of the jobs before it are
taken, and fail when a TP statistic waits more than two cycles per job. The tests are listed in
``dv/units/sinr/tests.list`` and run under the simulator and in Verilator (``--binary --timing --assert``).

Measured figures
----------------

==================================================== ============= =============================================
figure                                               value         how measured
==================================================== ============= =============================================
EVM input stalls at two samples a cycle              0             ``sinr_full_rate_swift`` (``make test``)
cycles from end-of-job item to done item, 64         739           ``sinr_full_rate_swift``, service latency
records, no backpressure                                           12 to 20 cycles
area at the slow corner                              14,444 um2    ``make synth UNIT=smo_sinr``, recorded at
                                                                   58a0843
worst setup slack at 480 MHz after layout, WC        +13.7 ps      ``make pnr UNIT=smo_sinr`` on a985369, timed
                                                                   by ``make pnr-sta``
cycles from the last statistic to the TP item taken, 265           ``sinr_tp_carrier_pine``, N = 270, exact
one TP UE                                                          mode, service latency 12 to 20 cycles
TP statistic stalls with up to eight TP layers a PRB 1             ``sinr_tp_paced_rowan`` (SSOR) and
                                                                   ``sinr_tp_paced_larch`` (exact)
==================================================== ============= =============================================

The unit's RTL has not changed since either figure.

Known limits
------------

* The layout meets 480 MHz with 13.7 ps of setup to spare at WC. The binary32 adder (``smo_ldl_fadd``), which
  smo_sinr shares with smo_ldl, keeps three stages, because deeper versions made smo_ldl slower (see
  doc/units/ldl.rst). An adder of its own for smo_sinr would free that choice.
* A report of 64 records takes about 700 cycles with a 12 to 20 cycle service. A job that is shorter than
  its predecessor's report therefore waits for the report before its slot is free again.
* The accumulators do not saturate. Their widths cover the largest job of the specification only.
* After a read error that cuts a TP job's statistics short, smo_sinr_tp sends no item for the TP records left
  incomplete, and for none after the first of them. smo_idft must not wait for those items in a cancelled
  job, and an item already offered stays at the output until it is taken. smo_idft drops such an item by its
  job tag.
* A statistic of a later job waits while an earlier job still owns smo_sinr_tp. That happens only after a
  read error cut the earlier job short, until that job's end-of-job item arrives. It relies on that item
  never waiting for the later job's statistics, which holds for the flow of doc/units/seq.rst but has not been
  run at the top level.
* eL is sent in six bits. The checker fails on an eL above 63, which needs ``lam_m`` below 2^-49. Exact mode
  cannot get there for ``llr_scale`` of 1 or more (eL is at most 30), and SSOR mode only with a mean gain or
  an SINR far outside the specification's range. No test reaches it.
* Chains run one at a time at about 250 cycles each in exact mode and 400 in SSOR mode (12 to 20 cycle
  service), so a job with many TP UEs that end on the same PRB hands smo_idft its later scalars that much
  later.
