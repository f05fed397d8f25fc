smo_sinr
========

smo_sinr builds the report records of a job: one 16-byte record per UE layer with the mean SINR over the PRBs
where the layer was kept, the mean squared error of its hard decisions, and the two counts. It sums what
smo_ldl and smo_demap send during the job and, when the job's end-of-job item arrives, turns the sums into
records through smo_ldl's scalar service. The arithmetic is the one of doc/ldl.rst (section "Report
arithmetic"), bit for bit.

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
rules are the same). A statistic waits at the input while an earlier add of the same slot and record is still
in the adder. Statistics come at most eight per PRB, so this wait costs nothing in practice.

The EVM path takes two lanes every cycle and never stalls on samples. When both lanes name the same record,
their errors are added and the count goes up by two. The merged item is registered, and in the next cycle
each lane reads, adds and writes back its record.

The end-of-job item passes through the same register, so every earlier sample is in its sum when the item
reaches the report queue. Statistics of a PRB always reach smo_sinr before the PRB's apply starts, so they
come before the job's end-of-job item, and the checker asserts this. The report of a slot also waits until
no add of that slot is left in the adder.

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
====================  ====  ====================================================================================

Storage
-------

All storage is flops. Each array stays below 4,096 bits.

=============================== ===================== =======
array                           contents              bits
=============================== ===================== =======
SINR sums, 2 x 64 x (32 + 10)   ``ssum``, ``np``      2 x 2,688
EVM sums, 2 x 64 x (29 + 16)    ``esum``, ``nre``     2 x 2,880
slot configuration, 2 x 184     base, count, modes    368
report entries, 4 x 358         operands and results  1,432
beat assembly, 512 + 64         data and strobes      576
=============================== ===================== =======

Assertions
----------

``smo_sinr_chk`` checks that every input and output holds its valid and payload until taken, that a service
tag is never reused while in flight and every response answers a request, that no statistic or sample of a
slot arrives after the slot's end-of-job item, that a report starts only when the slot's adds are done, that
the report queue never overflows, that beats are aligned with strobes on whole records, and that every done
item answers an end-of-job item.

Testbench
---------

``dv/units/sinr/tb_smo_sinr.sv`` builds jobs with random records, modulations, erased layers, repeated
records in one PRB (both lanes of an item on one record, and statistics of one record back to back), records
with statistics but no samples and the reverse, READ_ERROR, FETCH_ERROR and empty jobs. Jobs alternate between
the slots, and a slot is configured again only after its done item, so jobs run back to back on the same
record indices. The expected records come from ``sinr_model.c``, written from doc/ldl.rst, which also serves
as the scalar-service stub (random ready, results after a random latency, out of order). Every input has
random gaps and the report output random ready. One test resets the unit in the middle of traffic, with a
configuration waiting at the input in the first cycle after reset. The tests are listed in
``dv/units/sinr/tests.list`` and run under the simulator and in Verilator (``--binary --timing --assert``).

Measured figures
----------------

==================================================== ============= =============================================
figure                                               value         how measured
==================================================== ============= =============================================
EVM input stalls at two samples a cycle              0             ``sinr_full_rate_swift`` (``make test``)
cycles from end-of-job item to done item, 64         731           ``sinr_full_rate_swift``, service latency
records, no backpressure                                           12 to 20 cycles
worst slack at 480 MHz, slow corner, ideal clocks    -120 ps       ``make synth UNIT=smo_sinr`` (+2 ps by the
                                                                   layout estimate)
cells, registers                                     62,376,       ``make synth UNIT=smo_sinr``
                                                     13,984
==================================================== ============= =============================================

Known limits
------------

* Timing at 480 MHz is not met. The worst path is the normalize-and-round stage of the binary32 adder
  (``smo_ldl_fadd``), which smo_sinr shares with smo_ldl. Synthesis does not retime, so the unit is built as
  written (the figures are the same as when retiming was asked for, since its trial found no gain). Two attempts with more adder stages were synthesized, both
  bit-exact and passing the report tests. With normalization and rounding in separate stages (four stages)
  the worst slack was -93 ps, now in the alignment and add stage. With alignment and add split as well (five
  stages) it was -41 ps, in the load of a report entry. Both were dropped, because the same adder made
  smo_ldl slower in both attempts (see doc/units/ldl.rst). An adder of its own for smo_sinr, with five stages,
  is the way to close this path without touching smo_ldl.
* A report of 64 records takes about 700 cycles with a 12 to 20 cycle service. A job that is shorter than
  its predecessor's report therefore waits for the report before its slot is free again.
* The accumulators do not saturate. Their widths cover the largest job of the specification only.
