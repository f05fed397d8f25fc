Architecture
============

Sotkamo-MIMO equalizes one PRB at a time. For each PRB we read the 32 x L channel, scale each port by its noise,
form the MMSE weights on one array of complex multipliers, run the PRB's data symbols through those weights and turn
the results into LLRs. The weights never leave the block. Everything runs on one 480 MHz clock, and the only
multipliers are the 256 of the array and the few of the factorization unit. This note explains how the units share
that work. The port-level behaviour is in :doc:`interface` and the bit-exact arithmetic in :doc:`arithmetic`.

Dataflow
--------

::

   AXI4-Lite --> smo_jobq --PRB commands--> smo_rd_dma ==AR/R==> memory
                   ^   ^  \                   |  (in-order reorder buffer, 320 beats)
                   |   |   +-- job config --+ v
                   |   |                    | smo_tile --> smo_seq <==> smo_cmac (8 x 8 CMAC, 256 multipliers)
                   |   |                    |              |    ^
                   |   |                    +---------> smo_ldl (LDL^H, reciprocals, 4 CMAC)
                   |   |                                   |    \
                   |   |                                   v     smo_sinr (statistics, reports)
                   |   +-- job done ---- smo_wr_dma <-- smo_demap     |
                   +---- completion ------ ^  ^-------- reports ------+
                                           ==AW/W/B==> memory

Every link between units is a valid/ready stream whose items carry their job slot. A job's work is a sequence of
PRB commands followed by an end-of-job command. The end-of-job command travels the same path as the data, through
the read DMA, the tile unit, the sequencer, the demapper and the write DMA, so when the write DMA sees it every
earlier write of the job has been issued. The write DMA reports the job done only once that marker, the job's report
records and every write response have arrived. This closes the hole where a job with a read error could complete
while its earlier LLRs were still in the datapath.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Unit
     - Job
   * - smo_jobq
     - Register file, descriptor ring and doorbell, two job slots, the validation pass over the descriptor and
       tables, the noise read, the PRB command generator that re-reads the group table lazily, completion entries
       in ring order, interrupt and performance counters
   * - smo_rd_dma
     - Read burst planner and the 320-beat reorder buffer that returns every beat in request order whatever order
       the memory answers in
   * - smo_tile
     - Builds channel tiles and (PRB, symbol) IQ tiles, zeroes disabled ports, sets one block-floating-point
       exponent per tile, holds two of each
   * - smo_seq
     - Schedules the array per PRB one PRB ahead, keeps the weights-valid scoreboard, computes the output shift,
       drops a failed job's data
   * - smo_cmac
     - 8 x 8 complex MACs, four real 16 x 16 multipliers each, 40-bit accumulators, registered row adder trees,
       four weight registers per CMAC
   * - smo_ldl
     - Per-job whitening factors, per-PRB LDL^H of A = G + I in binary32, reciprocal and reciprocal square root by
       table and Newton step, inverse diagonal, per-layer scalars, M = diag(lambda) A^-1; scalar service for smo_sinr
   * - smo_ssor
     - Per-PRB approximate inverse for SSOR jobs from the Gram matrix, by product passes that the sequencer
       grants on the array, with scalar work on the factorization unit; M rows and statistics as in exact mode
   * - smo_stat_mux
     - Merges the per-layer statistics of smo_ldl and smo_ssor into smo_sinr, one PRB's group at a time
   * - smo_sinr
     - Per-layer SINR and EVM accumulation per job slot, report records at job end
   * - smo_demap
     - Max-log LLRs for two layer values a cycle, QPSK to 256-QAM, and EVM samples
   * - smo_wr_dma
     - LLR run assembly and addressing, report and completion writes, write response counting per job slot

Unit boundaries
---------------

The units are synthesized and laid out one at a time, so the time of a link between two units is split between
them. Each side gets half of the 2.083 ns period, and a unit may not pass an input to an output in the same cycle
unless the link has a window of its own in ``syn/smo.sdc``, which the units on both sides pay for. The statistics
through smo_stat_mux and smo_sinr's ready back through it have one, and so do the array grant and the handshakes
that smo_seq passes straight on, the readies of smo_wr_dma and smo_idft, and a few one-gate paths. smo_sinr takes
statistics into a skid register so that its ready never waits on the statistic offered, and registers the
responses of the scalar service as they arrive, and smo_stat_mux picks its source one cycle ahead. A new link should leave its unit from a register and reach a register of the other unit
within half a period, or get a window. The budgets, the windows and what they leave uncovered are in
:doc:`signoff` ("Port budgets").

The math per PRB
----------------

With ``R = diag(sigma_p^2)`` and unit-energy symbols, the MMSE filter of the whitened channel ``H' = R^-1/2 H`` is
``(H'^H H' + I)^-1 H'^H R^-1/2``. Writing ``G = H'^H H'`` and ``A = G + I``, we compute per PRB:

1. ``H' = R^-1/2 H`` on the array, with per-port factors from the factorization unit's reciprocal square root,
   once per job.
2. The upper triangle of G on the array, 36 entries.
3. ``A = L D L^H`` in binary32 on the factorization unit. Every pivot of G + I is at least 1 in exact arithmetic, so
   a computed pivot is floored at 1. A pivot below ``A_jj * 2^-12`` cannot be resolved in binary32 (the Gram of two
   identical columns at high power is the example), and the layers that depend on it are erased instead of being
   reported at a false high SINR. A PRB in which a kept layer has ``A_ii (A^-1)_ii`` above 2^12 is erased whole,
   because the error of its inverse would reach every layer.
4. Because ``A = G + I``, ``W H = A^-1 G = I - A^-1``. The gain on layer i is therefore ``U_i = 1 - a_i`` with
   ``a_i = (A^-1)_ii``, and we compute ``a_i`` as a sum of positive terms from the factors. ``1 - U_i`` is never
   formed by subtraction: at 30 dB it is about 2^-15 and the difference of two nearly equal numbers would be noise.
   The post-equalization noise and interference of layer i has variance ``U_i a_i`` and the SINR is ``U_i / a_i``.
5. Row i of ``A^-1`` is scaled by ``lambda_i = c_Q s / a_i``. This removes the bias (a division by ``U_i``) and
   applies the SINR in one factor, so the apply output is already in LLR units.
6. The array forms ``W = diag(lambda) A^-1 H'^H R^-1/2`` into its weight registers and applies it to every data
   subcarrier. For Gray QAM each max-log LLR is a piecewise-linear function of one axis of ``x_i`` with integer
   slopes and breakpoints at multiples of ``beta_i``, so the demapper needs no multiplier.

Number formats
--------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Quantity
     - Format
   * - Channel and IQ samples
     - 16-bit I and Q mantissas with one 4-bit exponent per tile (0 to 15)
   * - Whitening factors
     - 16-bit unsigned ``wp`` per port and one 4-bit ``kmin`` per job
   * - Whitened channel Hw
     - 16-bit I and Q, exponent ``E = eh + kmin``, and a 4-bit left shift ``c_j`` per layer column that the
       weight passes apply (exact)
   * - Gram entries and array accumulators
     - 40-bit signed I and Q, exact
   * - Factorization, scalars, reports
     - binary32, round to nearest even, four complex MACs
   * - M = diag(lambda) A^-1
     - column j scaled by ``2^-c_j``, 16-bit I and Q with one signed 8-bit exponent ``em_i`` per row
   * - Weights W16 and Wc
     - 16-bit I and Q with one exponent ``sw_i`` per layer
   * - LLR-domain values x
     - 18-bit signed I and Q in LLR LSBs
   * - Breakpoint spacing beta
     - 18-bit unsigned in LLR LSBs
   * - LLRs
     - 8-bit signed, saturated to -127 to 127

The rounding points are the tile exponents (exact), whitening and column scaling (round half up to 16 bits), the
conversion of G' to binary32, every binary32 operation, the conversion of M to 16 bits, the row exponent of W (round
half up to 16 bits) and the output shift to x (round half up, saturated to 18 bits). :doc:`arithmetic` gives each.

The array and its schedule
--------------------------

The array is eight rows of eight CMACs. Row i is layer i. CMAC (i, c) holds the weights of ports c, c + 8, c + 16
and c + 24, so an apply takes four cycles per subcarrier: in cycle t the eight ports 8t to 8t + 7 are broadcast down
the columns, each CMAC multiplies one weight by one sample, and the row's adder tree and accumulator add up the 32
terms of ``x_i`` over the four cycles. A PRB with fewer layers leaves rows idle, but still takes four cycles per
subcarrier, so the slot time does not depend on the layer mix.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Array work per PRB (8 layers, 12 data symbols)
     - Complex MACs
     - Cycles
   * - Whitening
     - 256
     - 4
   * - Gram, upper triangle
     - 1,152
     - 18 to 32
   * - W formation and column scaling
     - 2,304
     - 36
   * - Apply, 144 subcarriers x 8 layers x 32 ports
     - 36,864
     - 576
   * - Total
     -
     - about 650

Weight formation runs one PRB ahead. While PRB p is applied, the sequencer slots the whitening and Gram of PRB p+1
into the array and the factorization unit works on A(p+1) in the background. When the apply of p ends, W(p+1) is
formed into the weight registers. The factorization therefore has the 576 cycles of an apply to finish. A job with
few data symbols has a short apply and the array then waits for the factorization; that case is what the SSOR mode
of the plan is for.

A PRB of an SSOR job goes the same way up to its Gram readout. The sequencer then sends the Gram to smo_ssor instead
of smo_ldl, and smo_ssor forms M with matrix products that it runs on the array itself. It offers one array
operation at a time and the sequencer grants it: its own engine first, then smo_ssor's products, then the apply.
A product takes one array cycle that the apply would otherwise use, and a readout shift rides on an apply cycle
for free. The accumulators belong to one owner at a time, either the sequencer's engine during its Gram, sizing
and load passes or smo_ssor during its product passes. The M rows come back to the sequencer, and from there on
the PRB is handled exactly as in exact mode. The links of smo_ssor are drawn below (the main diagram shows exact
mode).

::

   smo_seq ---- Gram ----> smo_ssor ---- scalar requests ----> smo_ldl
   smo_seq <--- M rows --- smo_ssor <--- scalar results ------ smo_ldl
   smo_seq <-- operations -- smo_ssor <-- readout rows -- smo_cmac
   smo_ldl ---- statistics ----+
                               +--> smo_stat_mux --> smo_sinr
   smo_ssor --- statistics ----+

For exact PRBs the sequencer prepares one PRB at a time, and it takes all of a PRB's M rows before it sends the
next Gram. For SSOR PRBs it runs ahead and sends the Gram of p+2 while smo_ssor still works on p+1. That Gram
waits in smo_ssor's capture, so the unit starts the PRB as soon as the one before it leaves. The two channel
buffers of smo_tile limit this to two PRBs. A Gram of one
mode is never sent while the other unit holds a PRB, so smo_ldl and smo_ssor never hold PRBs at the same time,
even when the two job slots hold jobs of different modes. Both units send a PRB's statistics before its last M
row, so their two statistics streams reach smo_sinr one after the other through ``smo_stat_mux`` and never
interleave. The details are in :doc:`units/seq`.

Each multiplier has two pipeline stages, and the complex add and the accumulate have stages of their own. Two
40-bit carry-propagate adds do not fit one 2.083 ns cycle at the slow corner, so every level of a row adder tree is
registered.

The precoder build
------------------

The precoder build (``PRECODER = 1``) runs precoding jobs on the same array, sequencer and factorization unit, and
adds one unit, ``smo_prec``. The arithmetic is in :doc:`precoder`. Every unit that takes part has a ``PRECODER``
parameter, and its precoding logic sits behind it, so the uplink build synthesizes none of it and never instantiates
smo_prec.

A precoding PRB runs through the array with the weights stored transposed. CMAC (r, c) holds in register k the
weight of layer c for port ``8k + r``, so the columns are layers and the rows are ports. The layer symbols of a
subcarrier then go down the columns as one word (slot c on column c), each CMAC multiplies its register k by its
column sample, and row r's adder tree gives ``acc_p`` for port ``p = 8k + r``. An ordinary ``APPLY`` with ``first``
and ``last`` set on every word produces eight exact port sums a cycle, and four words (registers 0 to 3, the same
layer-symbol word each time) give the 32 ports of a subcarrier. No column adder is needed.

==================  ========================  ===============================================================
Step                Array cycles (L layers)   What happens
==================  ========================  ===============================================================
channel             0                         the channel tile words go to the transposer as they are, with no
                                              whitening operation (``Hw = Hm``, ``kmin = 0``)
Gram                32                        as in a detection job; the 36 entries go to smo_ldl, which uses
                                              alpha from the job's configuration
sizing              4L                        ``WSIZE`` exactly as in a detection job, giving ``sw_i``
load                4L                        ``TLOAD``: row bus = channel word (j, k), column bus = column j of
                                              M16 (zero for columns at or above L), so CMAC (r, c) builds
                                              ``Wm[c][8k + r]`` and writes ``sat16(rnd(Wm, sw_c))`` into
                                              register k
norm                4                         ``NORM`` over registers 0 to 3, then eight ``gram_shift`` readouts;
                                              smo_seq adds the eight rows of each column, ``n_c``
normalization       0                         smo_prec turns ``n_c`` into ``q_c`` and ``t_c`` with the ``RSQRT`` of
                                              smo_ldl's scalar service
scaling             4                         ``TSCALE``: column bus = ``(q_c, 0)``, shift ``t_c``, registers 0 to 3
apply               4 per subcarrier          ``APPLY`` with ``first`` and ``last`` on each word; the row sums go to
                                              smo_prec
==================  ========================  ===============================================================

A precoding PRB with 8 layers and 14 symbols takes 672 apply cycles and 104 engine cycles, plus the wait for the
normalization between the norm and the scaling. ``make test T=top_precoder_full_slot`` measures the whole slot
(273 PRBs) at 231,390 cycles from the doorbell to the interrupt, about 848 a PRB, with the array busy in 91.6%
of them. The specification's limit is 240,000.

The read DMA requests a PRB's layer symbols as one 6-beat tile per symbol of the mask, at ``iq_addr + symbol *
iq_stride``, where the job queue sets ``iq_addr`` of a precoding PRB command to ``iq_base + 384n``. The tile unit
offers each subcarrier's word four times (``word`` 0 to 3, the same 8 samples), with exponent 0, samples
unshifted and no port mask applied, so the sequencer's apply path takes one IQ word an array cycle as it does for a
detection job. The output of the apply leaves smo_seq on its own eight-sample path to smo_prec, which rounds the
sums, packs two items into a beat, stages two (PRB, symbol) runs of 24 beats, cuts them into bursts and hands the
bursts to smo_wr_dma.

The links added by the precoder build are listed below. Types are in ``rtl/smo_pkg.sv``.

=================================  =================  ==================================================================
Link                               Type               Rule
=================================  =================  ==================================================================
``seq_prec_norm``                  smo_prec_norm_t    valid/ready, one item a precoding PRB, the per-layer norms in the
                                                      PRB's order
``prec_seq_scale``                 smo_prec_scale_t   valid/ready, one item for each norm item, in the same order
``seq_prec_out``                   smo_prec_out_t     valid only. One item for each transposed ``APPLY`` (ports
                                                      ``8 * word`` to ``8 * word + 7`` of subcarrier ``re``), for each
                                                      closing marker of a precoding PRB cut by an error (``close``) and
                                                      for each end-of-job marker of a precoding job (``eoj``). Items
                                                      arrive in array order. smo_seq starts with ``SMO_PREC_CREDITS``
                                                      credits and spends one when it issues an operation that makes an
                                                      item
``prec_seq_credit``                pulse              one credit back to smo_seq for each item smo_prec has freed
``prec_seq_eoj_done``              pulse              one for each ``eoj`` item, in order, once every grid burst of the
                                                      items before it has been taken by smo_wr_dma, last beat included.
                                                      smo_seq holds the job's end-of-job item for smo_demap until then
``prec_ldl_req``                   smo_scalar_req_t   a third scalar-service port of smo_ldl, with the rules of the other
                                                      two
``ldl_prec_rsp``                   smo_scalar_rsp_t   its responses
``prec_wr_grid``                   smo_grid_beat_t    valid/ready, whole bursts of at most 16 beats that never cross
                                                      4 KiB; ``addr`` and ``len`` are read on the beat with ``first``
``jobq_ldl_cfg``                   smo_job_cfg_t      smo_prec takes ``out_shift``, ``grid_base`` and ``grid_stride`` of
                                                      each precoding job by watching the handshake, as smo_ssor does
=================================  =================  ==================================================================

smo_wr_dma queues each grid burst as one AW and its W beats with every strobe set, counts it in the slot's
outstanding responses from the handshake of its first beat, and adds 64 bytes to the slot's ``llr_bytes`` for
every beat. A precoding job is done, as a detection job is, once its end-of-job item has passed the writer, smo_sinr
has sent the job's report ``done`` item (with no report records, because the job queue configures smo_sinr with a
report count of 0) and every response of the slot is in. smo_ldl sends nothing to smo_sinr for a precoding PRB,
and sends the whitening item of a precoding job with ``kmin`` 0, so the sequencer's slot state is unchanged.

smo_prec works out the grid address of a (PRB, symbol) run as ``grid_base + 64 * symbol * grid_stride + 1536 *
prb`` from the job's configuration, without a multiplier. A run cut by an error (``close``, or an ``eoj`` or a
different run arriving while a run is part full) is dropped and its staging freed.

Memory traffic
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Stream
     - Bytes per PRB
     - Beats per cycle at 650 cycles a PRB
   * - Channel reads
     - 1,024
     - 0.02
   * - IQ reads
     - 18,432
     - 0.44
   * - LLR writes, 256-QAM
     - 9,216
     - 0.22

The reorder buffer releases beats in request order, so one slow burst holds back every later one. With read
latency uniform from 240 to 720 cycles a beat waits about 600 cycles on average, so about 280 beats must be in
flight to carry 0.47 beats a cycle. The buffer has 320. A burst is issued only when its beats are reserved, and a
control read (descriptor, tables, noise) only when its consumer can take it the moment it reaches the head of the
buffer, because a stalled head blocks everything behind it. For the same reason the group table is read twice: once
to validate it, consuming each beat as it arrives, and again one beat at a time while PRB commands are generated.

The channel of PRB p+1 is requested before the IQ tiles of PRB p, because its weights must be ready when the apply
of p ends. The tile unit holds two channel tiles, so the in-order stream never waits for a buffer that only a later
item of the same stream could free.

Writes all use one ID, so responses return in order. Each (UE, PRB, data symbol) run is its own burst, split at
4 KiB boundaries. Eight single-layer UEs make 96 runs per PRB, about 0.15 a cycle, and at a mean response latency of
480 cycles about 90 must be outstanding, so the write DMA allows 128 and counts them per job slot with a FIFO of
slot tags.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Storage
     - Size
   * - Read reorder buffer
     - 20 KiB
   * - IQ tile buffer, two tiles
     - 3 KiB
   * - Channel tile buffer, two PRBs
     - 2 KiB
   * - UE tables, two job slots
     - 1 KiB
   * - LLR staging
     - 1 KiB
   * - Report accumulators, 64 UE layers per slot, two slots
     - 1.25 KiB
   * - Total (the specification's limit is 32 KiB for the uplink build)
     - 28.25 KiB
   * - Grid staging of smo_prec, two (PRB, symbol) runs, precoder build only
     - 3 KiB

Arrays over 4,096 bits sit behind the ``smo_ram_1r1w`` and ``smo_ram_1rw`` wrappers, which map them to ASAP7 macros. smo_ram_1rw
returns a read word in the next cycle and holds rdata until the next read. A write leaves rdata unchanged.
The weight registers, the whitening factors and the per-UE address counters are flops and are not counted. So is
smo_ssor's state (41 Kbit of flops for one PRB context and the next PRB's Gram capture, in arrays of at most
4,096 bits), because it reads its matrices by row and by column in the same cycle, which no single-port macro can
serve. The SRAM figure of record is the sum of the wrappers' capacities
in the synthesis report. In the precoder build the grid staging (48 words of 512 bits) maps to eight
fakeregfile_64x64 macros, 4 KiB of capacity. Release 1.0.1 synthesized to 28.547 KiB (uplink) and 32.547 KiB
(precoder build). Release 1.1 adds five fakeregfile_32x46 in smo_seq (0.898 KiB), so it holds 29.445 KiB and
33.445 KiB (``make synth`` and ``make synth BUILD=precoder`` on 084e9f2). The specification sets no SRAM limit for the precoder
build.

Jobs and ordering
-----------------

Two job slots let the next job's descriptor and tables be read and checked while the current job is in the
datapath. Jobs complete in ring order. A slot is freed only after every read of its job has returned and every write
has been acknowledged, so a late beat can never meet a reused slot. If the completion ring is full, retirement
waits and the datapath backs up behind it.

A read error on channel or IQ data is carried in order with the bad beat. From that beat on the sequencer drops the
job's data, the read DMA issues no further reads for the job and drains those in flight, and the end-of-job marker
carries the error status to the write DMA and the job queue. The next job is unaffected.

Reset
-----

``rst_n`` resets every flop that holds control state. Its release is synchronized by ``smo_rst_sync``, and the
register port holds its readies low one cycle after the synchronizer's release, so the block accepts its first
transfer on the fourth clock edge after ``rst_n`` rises. There is one clock domain and no partial reset.

smo_ldl's reset reaches some 27,000 flops, and a routed tree that large used up the cycle from the synchronizer's
output. The unit therefore releases its reset through ``smo_rst_stage``, one more register behind the
synchronizer, so that the recovery path starts at a register of its own and has a full cycle. smo_ldl leaves reset
one edge after the other units and keeps its ready outputs low until then (:doc:`interface`).
