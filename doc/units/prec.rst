smo_prec
========

smo_prec is the downlink unit of the precoder build. It does two jobs for the sequencer. Between the norm and
the scaling of each precoding PRB it turns the eight row norms ``n_c`` into the factors ``q_c`` and shifts
``t_c`` of the normalization, using the ``RSQRT`` of smo_ldl's scalar service. During the apply it takes the
exact port sums, rounds them into grid samples, collects them into (PRB, symbol) runs of 24 beats and writes
every complete run to memory in bursts through smo_wr_dma. The arithmetic is the one of doc/precoder.rst, bit
for bit. The uplink build lists the files but never instantiates the unit.

The unit has two parts. ``smo_prec_norm`` handles the norms, ``smo_prec_grid`` the grid. The top level
``smo_prec`` keeps the output shift, ``grid_base`` and ``grid_stride`` of each job slot, taken from every
handshake on ``jobq_ldl_cfg`` as smo_ssor does.

Normalization
-------------

A norm item is taken when the previous answer has gone, so one PRB is in the unit at a time. The eight norms
are shifted down one layer a step, and each step handles one layer:

#. A layer at or above ``n_layers``, or with ``n_c = 0``, keeps ``q_c = 0`` and ``t_c = 0`` and sends nothing.
#. Otherwise the leading zeros are removed in one cycle and the value is rounded to 24 bits (nearest even)
   in the next, giving ``fp(n_c)``. It goes to the one-entry request register as an ``RSQRT`` with tag
   ``c``.
#. Each response writes ``q_c = min(32767, (s + 256) >> 9)``, where ``s`` is the 24-bit significand with its
   hidden bit, and ``t_c = 126 - e`` with ``e`` the biased exponent.

The answer goes out on ``prec_seq_scale`` once the last response is in. The tags of one item are distinct,
and the next item starts only after the answer, so no tag is ever reused while it waits. For example,
``n_c = 3 * 2^28`` gives ``fp(n_c) = 0x4E400000``, the service returns about ``1.1547 * 2^-15``, and the unit
answers ``q_c = 18919`` and ``t_c = 14``.

The requests go out every second cycle, the fastest the service's one-entry buffer takes them, and the
responses of the first layers come back while the last ones are still being sent.

Grid path
---------

Every item on ``seq_prec_out`` that is neither ``close`` nor ``eoj`` carries the eight 40-bit sums of ports
``8 * word`` to ``8 * word + 7`` of one subcarrier. The first stage shifts each sum right by ``14 + sh``,
with ``sh`` the output shift of the item's slot, and the second adds one, shifts by one more bit and
saturates to +-32767. This is ``rnd(v, 15 + sh)`` split over two cycles.

Items come in array order, subcarriers ascending and words 0 to 3 within each. The item of an even word is
held, and the item of the following odd word completes a 64-byte beat, which is written to staging at beat
``2 * re + word / 2`` of the run. The staging RAM (``smo_ram_1r1w``, 48 x 512 bits) holds two runs. A run
is complete after its 48th item. Only complete runs are written, in the order they completed.

The run address ``grid_base + 64 * symbol * grid_stride + 1536 * prb`` is formed while the run fills, with
shifts and adds only. The drain reads one beat a cycle while the output is free or being taken, and the beat
data on ``prec_wr_grid`` comes straight from the RAM's read port, which holds its data until the next read.
Each burst takes the smallest of 16 beats, the beats left in the run and the beats left in the 4 KiB page.
This gives the cut of doc/interface.rst, because a run of 1,536 bytes crosses at most one boundary. For
example, a run at ``0x...0E80`` has 6 beats before the boundary, so it is written as bursts of 6, 16 and 2
beats.

A new run fills the buffer of the oldest complete run, and it may do so while that run is still being sent.
This is safe because the sequencer spends one credit an item. A run's beat ``k`` can be written only after
``2k`` credits have come back from the run that occupies the buffer, that is after its beat ``k`` has
been sent.

Credits and end of job
----------------------

A counter collects the credits to give back, and ``prec_seq_credit`` pulses once a cycle while it is not zero.
It gains two for every beat taken by smo_wr_dma, the number of items of a run that is dropped, one for every
``close`` item and one for every ``eoj`` item when its ``prec_seq_eoj_done`` pulse leaves. Beats leave at most
one a cycle and items come at most one a cycle, so the counter never holds more than the 96 items the
sequencer can have sent, and at full rate the sequencer does not wait for a credit when smo_wr_dma takes a
beat every cycle.

A run that is partly filled is dropped when a ``close`` item, an ``eoj`` item or an item of another (slot,
PRB, symbol) arrives. Its items are given back as credits, and the buffer is used again by the next run.

An ``eoj`` item waits for the complete runs that came before it, which are at most two. Three counters hold
the ``eoj`` items waiting for no run, for the oldest run and for both runs. When the last beat of the oldest
run is taken, the counters move down by one. ``prec_seq_eoj_done`` pulses once a cycle while the first of them
is not zero, so the pulses keep the order of the ``eoj`` items.

Ports
-----

=========================== ====== ====================================================================
port                        dir    meaning
=========================== ====== ====================================================================
``jobq_ldl_cfg_*``          in     the job queue's configuration transfer to smo_ldl, watched only
``seq_prec_norm_*``         in     norms of one precoding PRB (valid, ready, smo_prec_norm_t)
``prec_seq_scale_*``        out    ``q`` and ``t`` of that PRB, in the order of the norm items
``seq_prec_out_valid``      in     one item a cycle at most, no ready (smo_prec_out_t)
``prec_seq_credit``         out    one credit back a cycle at most
``prec_seq_eoj_done``       out    one pulse for each ``eoj`` item, in order
``prec_ldl_req_*``          out    scalar-service requests (valid, ready, smo_scalar_req_t)
``ldl_prec_rsp_*``          in     responses in request order, no ready
``prec_wr_grid_*``          out    grid bursts to smo_wr_dma (valid, ready, smo_grid_beat_t)
=========================== ====== ====================================================================

Storage
-------

The staging is the only array over 4,096 bits. Everything else is flops.

=============================== ======================================== =========
array                           contents                                 bits
=============================== ======================================== =========
staging, 48 x 512               two runs of 24 beats (SRAM macros)       24,576
rounding stage, 16 x 26         shifted sums of one item                 416
half beat                       samples of the even word                 256
norms, 8 x 37                   norms of the item in progress            296
job settings, 2 x 68            output shift, grid base and stride       136
=============================== ======================================== =========

Assertions
----------

``smo_prec_chk`` checks that every valid/ready output holds its payload until taken and that the norm input
does the same, that every request is an ``RSQRT`` of a positive normal number, that no tag is reused while it
waits and that every response answers one, and that every result is below one. On the grid it checks that
bursts are 64-byte aligned, at most 16 beats long and inside one 4 KiB page, and that ``first`` and ``last``
frame them exactly. It keeps the count of items held, asserts that a credit never comes back for an item that
was not taken and that the sequencer never holds more than 96 items, and that every ``prec_seq_eoj_done``
pulse answers an ``eoj`` item. Inside the unit it checks that the items of a run come in array order, that a
run never completes into a buffer that still holds one, and that at most two runs wait.

Testbench
---------

``dv/units/prec/tb_smo_prec.sv`` drives the unit as the sequencer would. Its expected values come from the
rules of doc/precoder.rst and doc/interface.rst, written again in the testbench. ``prec_model.c`` converts a
norm with the C library's round to nearest even, applies the reciprocal square root of doc/ldl.rst
(``smo_rsqrt`` of ``dv/model/smo_arith.c`` with the scaling by ``4^k``) and splits the result with
``frexp``. The same model answers the service requests, after a random delay in the one-entry buffer and a
random latency, in request order, and each request must carry the rounded norm of the layer its tag names.

Norm items carry zero, one, ``2^36 - 1``, powers of two and their neighbours, values halfway between two
binary32 numbers, and random values. Jobs alternate between the two slots with random output shift (0 to 15),
grid base and stride. A slot is configured again only after the last job on it has its end-of-job pulse, as
the job queue does. Runs go to random PRBs and symbols, and their sums include the 40-bit extremes, rounding
ties and values next to the saturation limit. Some runs are cut by a ``close`` item, by the next run or by
the job's ``eoj`` item, and some ``close`` items come with no run open. Every beat is compared with the
expected burst of its address. Every ``prec_seq_eoj_done`` pulse must come after every beat of the runs
before its ``eoj`` item, and at most four cycles after the later of its own item and the last of those
beats (one pulse a cycle). The driver sends an item only with a credit, fails if more credits come back
than items were sent, and at the end requires every credit back. One test resets the unit in the middle of
traffic and presents a configuration, a norm item and a ``close`` item in the first cycle after reset.

=========================== ===================================================================================
test                        what it adds
=========================== ===================================================================================
``prec_random_aspen``       40 random jobs with default gaps and stalls
``prec_random_linden``      60 shorter jobs, fewer cuts
``prec_full_rate_swift``    no gaps, no stalls, no cuts, full-length jobs; fails on any cycle without a credit
``prec_backpressure_wren``  85% stall on the grid, 80% in the service, 70% on the scale output
``prec_cut_runs_hazel``     60% of the runs cut
``prec_reset_owl``          reset at cycle 6,000 in mid-traffic
``prec_norms_cedar``        600 norm items with service latencies of 16 to 120 cycles
``prec_random_init_lark``   the unit starts from a random state before reset
``prec_pages_maple``        a run with each of 1 to 64 beats before a 4 KiB boundary
``prec_fast_service_robin`` service latency of 1 to 3 cycles
``prec_norm_latency_kite``  100 norm items with a fixed 16-cycle service and no stalls
``prec_verilator``          the testbench in Verilator (``--binary --timing --assert``), five configurations
=========================== ===================================================================================

All are listed in ``dv/units/prec/tests.list`` (``make test T='prec_*'``).

Measured figures
----------------

=================================================== ============ ================================================
figure                                              value        how measured
=================================================== ============ ================================================
cycles waiting for a credit at one item a cycle     0            ``prec_full_rate_swift`` (``make test``)
with the grid taken every cycle
cycles from norm item to answer, up to eight         37           ``prec_norm_latency_kite``, worst case printed
layers, service latency 16 cycles, no stalls                     at the end of the run
worst slack at 480 MHz, slow corner, ideal clocks   +46 ps       ``make synth UNIT=smo_prec`` (+23 ps by the
                                                                 layout estimate)
cells, registers                                    8,907,       ``make synth UNIT=smo_prec``
                                                    1,743
SRAM macros                                         8            ``make synth UNIT=smo_prec``, fakeregfile_64x64,
                                                                 32,768 bits for the 24,576 of the staging
multipliers                                         0            ``make synth UNIT=smo_prec``
=================================================== ============ ================================================

The synthesis figures were recorded at f0ab048, and the unit's RTL has not changed in logic since. The worst path
at 480 MHz is the run address, ``grid_base`` plus the symbol and PRB offsets, in the cycle a run completes. The
layout meets with +180.7 ps of setup at WC (8212ed9, :doc:`../signoff`, "Sign-off of release 1.1").
