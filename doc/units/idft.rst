smo_idft
========

smo_idft runs phase 2 of a transform-precoded (TP) UE: the unnormalized M-point IDFT of each data symbol, M = 12N,
taken on the array in two passes through the scratch area, and the hand-over of the time-domain samples to
smo_demap. It owns no multiplier. It plans the passes, moves panels of samples between memory and the idle tile
buffers, issues the array's operations and generates the twiddles. This document first gives the design as the
cycle and storage model (``dv/gen/tp_cycle_model.py``) settles it, and every figure in those sections is the
model's. The RTL is simpler than the model in a few places and slower than it. The section "The RTL" describes
what was built, and "Measured" gives its figures.

Dataflow
--------

We split M = M1 M2 with both factors at most 64 and write the frequency index as ``k = k1 + M1 k2`` and the time
index as ``n = M2 n1 + n2``. Pass 1 takes, for every k1, the M2-point IDFT over k2 (inputs of stride M1 in
frequency), multiplies output n2 by the twiddle ``W_M^(-n2 k1)`` and writes the result to the second half of the
scratch area. Pass 2 takes, for every n2, the M1-point IDFT over k1 and gives the time samples
``n = M2 n1 + n2``, which go to smo_demap. Sizes up to M = 60 (N at most 5) need no pass 1 and run pass 2 alone
on the phase-1 data.

Phase 2 starts once the job's PRB stream has ended, and it runs pass 1 over every data symbol of the UE before it
starts pass 2. Running the passes in that order keeps each pass's weights in the array for the whole pass, and it
means the ordering rule costs a wait only once: by the time pass 2 reads symbol s, the pass-1 writes of s went
out eleven symbol passes earlier and have long had their responses. The rule is kept per symbol. The write DMA uses
one AXI ID, so responses return in order, and smo_idft records the write count at the last write of each symbol
and lets smo_rd_dma read that symbol's data once the response count has reached it. Phase 1 is fenced the same
way, so pass 1 of symbol 0 waits for the response of the last PRB's symbol-0 write and no longer.

The samples move in panels of whole 64-byte beats (16 samples of 16-bit I and Q). In both halves of the scratch
area a symbol is stored as ``ceil(M1/16)`` column groups, each of M2 beats, and beat (q, r) holds row r (k2 in
the first half, n2 in the second) and columns ``16q`` to ``16q + 15`` (k1). The byte address of sample (k1, k2)
of symbol s in the first half is::

   scratch_base + s * H + (k1 div 16) * M2 * 64 + k2 * 64 + (k1 mod 16) * 4,   H = ceil(M1/16) * M2 * 64

and the second half starts at ``n_symbols * H`` with the same layout for (k1, n2), so a TP UE needs a scratch
area of ``2 n_symbols H`` bytes (368,640 for the full carrier). A pass-1 panel is one column
group (16 vectors of M2 samples, M2 consecutive beats), and a pass-2 panel is 16 rows of every column group (16
vectors of M1 samples, ``ceil(M1/16)`` runs of 16 consecutive beats). Every read and every write of phase 2 is
then a run of whole beats. Phase 1 writes the 12 samples of a PRB and symbol in at most three pieces (a row end
and a column-group boundary can both fall inside them), each inside one beat. The row and column of each
sample come from running counters, so the address needs no divider.

Pass 2 hands its samples to smo_demap in time order within a panel: for each n1, the 16 samples
``n = M2 n1 + 16p`` to ``M2 n1 + 16p + 15`` of panel p. Each such run gives one contiguous LLR run of
``16 Q_m`` bytes. smo_demap takes two samples a cycle and the array gives eight, so the drain turn register
(below) feeds smo_demap while the array goes on with the next panel.

Hand-over between the units
---------------------------

Phase 2 touches most units, and these are the links between them. The item types are in ``rtl/smo_pkg.sv``, the
size table (M, M1, M2, column groups, beats per symbol and ``R_M`` of each of the 53 sizes) is the generated
``rtl/smo_tp_sizes_pkg.sv``, and every stream is valid/ready unless the table says otherwise.

==========================  ======================  ==================================================================
link                        item                    use
==========================  ======================  ==================================================================
jobq to every unit          ``smo_prb_cmd_t``       ``phase2`` is set on every command of a TP job with a TP UE. A TP
                                                    layer has ``layer[i].tp`` set, and its UE's context holds the
                                                    scratch area in ``run_addr``, H in ``sym_stride`` and the place
                                                    of the PRB's first subcarrier (k1, k2, M1, M2) in ``tp``
jobq to idft                ``smo_tp_cmd_t``        one per TP UE, in UE order, after the job's last PRB command
sinr to idft                ``smo_tp_scal_t``       ``x0``, ``eL`` and ``beta_TP`` of each TP UE, in UE order, once
                                                    the UE's last PRB is in, with the job tag of its slot
seq to demap                ``smo_dm_in_t``         a lane with ``tp`` set is a phase-1 estimate, and ``p1_end`` marks
                                                    the end of the job's PRB stream after its last value
demap to wr_dma             ``smo_llr_t``           a ``tp`` lane carries the phase-1 word, which the write DMA writes
                                                    to its place in the scratch area, and ``p1_end`` passes through
seq to idft                 ``smo_tp_go_t``         the job's PRB stream has left the array (``cancel`` after a read
                                                    error in phase 1)
wr_dma to idft              level signals           ``wr_idft_p1_done[slot]`` once every phase-1 write before
                                                    ``p1_end`` has its response, and ``wr_idft_ack_beats[slot]``, the
                                                    intermediate beats whose write responses have arrived
idft to rd_dma              ``smo_scr_rd_req_t``    scratch reads, each issued only after the writes it depends on
                                                    have their responses, and one request with ``last`` at the end
rd_dma to idft              ``smo_scr_rd_beat_t``   scratch beats in request order, ``err`` on a failed read
idft to wr_dma              ``smo_grid_beat_t``     intermediate-area beats, whole beats, address and length on the
                                                    first beat of each burst
idft to seq                 ``smo_cmac_op_t``       array operations while phase 2 holds the array, passed to the array
                                                    unchanged, with the results of ``cmac_seq_res`` back
idft to seq to demap        ``smo_dm_in_t``         ``tp_sample`` items, two consecutive time samples each, with the
                                                    UE's ``beta_TP`` in the lanes and the LLR address of lane 0
idft to seq                 done                    phase 2 of the job has handed its last sample and released the
                                                    array, so the job's end-of-job marker may follow
idft and tile               word port               one read (data a cycle later) and one write of a
                                                    ``smo_word8_t`` a cycle, at word addresses 0 to 159, while
                                                    ``idft_tile_own`` is set
==========================  ======================  ==================================================================

The order of events in a TP job is then as follows. smo_jobq sends the end-of-job command right after the last PRB
command and its TP commands after it, because smo_idft takes a TP command only when it starts that UE, long after
smo_rd_dma needs the end-of-job command to read the last PRB's IQ tiles. smo_rd_dma issues the job's channel and IQ reads as for any
detection job and, when it reaches the end-of-job command of a job with ``phase2`` set, holds that command and
serves smo_idft's scratch reads until the request marked ``last``. It issues no read of a later job before that
request, and then forwards the end-of-job marker behind the scratch beats. The end-of-job command of a job
that stopped at its group table carries FETCH_ERROR and is not held, because smo_seq cancels phase 2 only when
that marker reaches it. smo_rd_dma then takes the job's closing request after the marker. smo_seq applies the last PRB, sends
``p1_end`` down to the write DMA and ``smo_tp_go_t`` to smo_idft, and hands the array to smo_idft until its done
item. It forwards the job's end-of-job marker only after that item. smo_tile gives its buffers to smo_idft while
``idft_tile_own`` is set and takes no beat meanwhile, which is safe because every scratch beat lies ahead of the
next job's beats in smo_rd_dma's order.

smo_idft starts a TP UE once it holds the UE's command and scalars, ``smo_tp_go_t`` has arrived and
``wr_idft_p1_done`` is set. It counts the intermediate beats it has sent for each data symbol and reads a symbol in
pass 2 only once ``wr_idft_ack_beats`` has reached that count, so the ordering rule of :doc:`../interface` holds
without smo_rd_dma knowing about it. With ``cancel`` set, or after a scratch beat with ``err``, it sends only the
``last`` request (with ``empty`` set when nothing is left to read), lets its issued writes finish and reports done.
smo_rd_dma sets the end-of-job status to ``READ_ERROR`` when a scratch read failed and issues no scratch read after
the failed one.

Short IDFTs on the array
------------------------

Every short IDFT runs in matrix-vector mode. A product of q points is an ``APPLY`` whose weights are the q x q
IDFT matrix, with the vector's samples on the column bus and the outputs on the row sums. Up to eight points it
takes one word: copies of the matrix sit on the diagonal of one weight register (four 2-point, two 3-point or
4-point, one 5-point to 8-point copy), and ``first`` and ``last`` are set on every word, so a word of eight
samples goes in and up to eight outputs come out each cycle. From 9 to 16 points the product takes two words
and two output groups, with ``first`` and ``last`` spanning the two words, and all four weight registers. Longer
IDFTs are split, as prime-factor splits (no twiddles) where the two parts are coprime, and as Cooley-Tukey splits
with one twiddle step over the vector otherwise.

A twiddle step multiplies eight samples a cycle by eight twiddles. It is a ``WHITEN`` with the samples on the row
bus and the twiddles on the column bus, so the diagonal CMAC (c, c) gives ``sat16(rnd(x_c * t_c, 15))`` on
``white[c]``. The array needed no change for it, because its cells always form the full complex product, and
the cmac testbench checks ``WHITEN`` with random complex operands on both buses (:doc:`cmac`).

The weights come from a constant table of short-IDFT columns. A weight register is loaded by a ``WLOAD`` over
eight one-hot column words: step j puts column j of the matrix on the row bus and ``(2^s, 0)`` on lane j of the
column bus, so the accumulator of CMAC (i, c) ends with the entry (i, c) times ``2^s``, and the row shift s
takes it back. A register costs eight array cycles and no new mode. Because the four registers must hold every
product of a pass at once, a pass may use at most four weight blocks (one per product of up to eight points,
four for a product of 9 to 16 points). The model rejects any plan that needs more.

The model picks, for each size, the split M1 x M2 and the plan of each pass with the fewest cycles, then the fewest
rounding steps, then the fewest weight blocks. For the full carrier (N = 270, M = 3240) it picks M1 = 54 and
M2 = 60. Pass 1 runs ``3 x 4 x 5`` (three products, no twiddle inside the 60 points) and then the twiddle
step. Pass 2 runs ``3 * (3 * 6)``: 3-point products, a twiddle step, 3-point products, a twiddle step and
6-point products. The largest divisor (60 x 54) was 130 cycles a symbol slower, because pass 2 then
has a last panel of 6 rows whose 60 LLR runs are held up by the write DMA's 128 outstanding bursts.

In the table, ``a x b`` is a prime-factor split and ``a * b`` a Cooley-Tukey split of P = ab points, with the
left part run first and parentheses for nesting. A plan of one number is one product. The index maps are those
of the two passes, one level down:

* ``a * b``: input ``k = kb + b ka``. The a-point products run over ka for each kb, output na is multiplied by
  ``W_P^(-na kb)``, and the b-point products run over kb for each na, giving output ``n = a nb + na``.
* ``a x b``: input ``k = (b ka + a kb) mod P``. The a-point products run over ka for each kb, the b-point
  products over kb for each na, and output (na, nb) is the n with ``n mod a = na`` and ``n mod b = nb``.

For example, pass 2 of the full carrier, ``3 * (3 * 6)`` over 54 points, takes 3-point products over k1 in steps
of 18, multiplies by ``W_54``, and then runs the 18-point part ``3 * 6`` on each of the three results in the same
way.
"Twiddle steps" counts those inside both passes and the one of pass 1. "Array cycles" are the operations of one
symbol, and "cycles" the symbol's time in steady state, which also covers panel switches, smo_demap and the DMA
limits. Both are the model's (``make test T=gen_tp_cycle_model``, or ``python3 dv/gen/tp_cycle_model.py
--table``). The self-check also runs every plan in double precision through its own index maps and compares it
with ``numpy.fft.ifft``, within 1e-9.

===  ====  ==  ==  ==================  ==================  =============  ============  ======  ==========
N    M     M1  M2  pass 1 (M2 points)  pass 2 (M1 points)  twiddle steps  array cycles  cycles  per sample
===  ====  ==  ==  ==================  ==================  =============  ============  ======  ==========
1    12    12  1   none                12                  0              4             42      3.50
2    24    24  1   none                3 x 8               0              7             68      2.83
3    36    36  1   none                6 * 6               1              17            91      2.53
4    48    48  1   none                6 * 8               1              20            91      1.90
5    60    60  1   none                3 x 4 x 5           0              30            94      1.57
6    72    12  6   6                   12                  1              48            133     1.85
8    96    16  6   6                   16                  1              56            133     1.39
9    108   9   12  12                  9                   1              102           169     1.56
10   120   15  8   8                   15                  1              62            133     1.11
12   144   12  12  12                  12                  1              120           182     1.26
15   180   15  12  12                  15                  1              138           200     1.11
16   192   16  12  12                  16                  1              144           208     1.08
18   216   9   24  3 x 8               9                   1              186           294     1.36
20   240   15  16  16                  15                  1              154           226     0.94
24   288   12  24  3 x 8               12                  1              216           324     1.12
25   300   15  20  4 x 5               15                  1              230           371     1.24
27   324   9   36  6 * 6               9                   2              342           505     1.56
30   360   15  24  3 x 8               15                  1              246           371     1.03
32   384   48  8   8                   6 * 8               2              256           387     1.01
36   432   36  12  12                  6 * 6               2              420           530     1.23
40   480   30  16  16                  5 x 6               1              356           452     0.94
45   540   36  15  15                  6 * 6               2              471           605     1.12
48   576   36  16  16                  6 * 6               2              488           605     1.05
50   600   40  15  15                  5 x 8               1              435           595     0.99
54   648   54  12  12                  3 * (3 * 6)         3              816           909     1.40
60   720   48  15  15                  6 * 8               2              588           696     0.97
64   768   48  16  16                  6 * 8               2              608           720     0.94
72   864   36  24  3 x 8               6 * 6               2              768           962     1.11
75   900   60  15  15                  3 x 4 x 5           1              810           892     0.99
80   960   60  16  16                  3 x 4 x 5           1              840           920     0.96
81   972   36  27  3 * (3 * 3)         6 * 6               4              1431          1616    1.66
90   1080  36  30  5 x 6               6 * 6               2              1050          1235    1.14
96   1152  48  24  3 x 8               6 * 8               2              960           1182    1.03
100  1200  30  40  5 x 8               5 x 6               1              980           1221    1.02
108  1296  54  24  3 x 8               3 * (3 * 6)         3              1524          1635    1.26
120  1440  48  30  5 x 6               6 * 8               2              1320          1489    1.03
125  1500  50  30  5 x 6               2 x (5 * 5)         2              1770          1944    1.30
128  1536  64  24  3 x 8               8 * 8               2              1216          1576    1.03
135  1620  54  30  5 x 6               3 * (3 * 6)         3              2040          2178    1.34
144  1728  36  48  6 * 8               6 * 6               3              1752          1934    1.12
150  1800  60  30  5 x 6               3 x 4 x 5           1              1800          1914    1.06
160  1920  48  40  5 x 8               6 * 8               2              1664          1950    1.02
162  1944  54  36  6 * 6               3 * (3 * 6)         4              2664          2900    1.49
180  2160  36  60  3 x 4 x 5           6 * 6               2              2388          2605    1.21
192  2304  48  48  6 * 8               6 * 8               3              2208          2448    1.06
200  2400  60  40  5 x 8               3 x 4 x 5           1              2280          2474    1.03
216  2592  54  48  6 * 8               3 * (3 * 6)         4              3372          3484    1.34
225  2700  45  60  3 x 4 x 5           3 * (3 x 5)         2              3570          3682    1.36
240  2880  60  48  6 * 8               3 x 4 x 5           2              3000          3112    1.08
243  2916  54  54  3 * (3 * 6)         3 * (3 * 6)         5              4806          4976    1.71
250  3000  50  60  3 x 4 x 5           2 x (5 * 5)         2              3940          4093    1.36
256  3072  48  64  8 * 8               6 * 8               3              2816          3120    1.02
270  3240  54  60  3 x 4 x 5           3 * (3 * 6)         3              4512          4640    1.43
===  ====  ==  ==  ==================  ==================  =============  ============  ======  ==========

Pass planner
------------

The planner holds the table above as a constant table of 53 entries (M1, M2 and the two plans, each as a short
list of steps), indexed by the UE's N. For a UE it walks symbols, panels, steps and vectors with counters, and
for each step it gives the weight register, the gather and scatter orders and the twiddle lane indices. No size is
computed at run time.

In pass 1 a step runs over all vectors of the panel before the next step starts. A result is needed about 26
cycles after its vector's last operation (gather 8, apply 8, scatter 8, tile write and read 2), and a step of 16
vectors takes longer than that in every plan but the smallest, where the model counts the wait.

Pass 2 is paced by smo_demap. The last step of panel p runs in word order across the 16 rows, so that the drain
turn can give 16-sample runs, and the planner issues it only when the drain turn has room. Between its
operations the planner runs the other steps of panel p+1, four rows at a time, as the rows arrive in the words
that the last step of p has freed and in the 32 spare words. Four rows are enough to cover the 26 cycles when a
step takes at least seven cycles a row, which holds for every step of the full-carrier plans. The model takes a
panel of pass 2 as long as the larger of its operations and smo_demap's samples, and counts the waits of groups
of four rows.

Panel addressing and buffers
----------------------------

The panels live in the tile buffers, which are empty during phase 2 (smo_rd_dma issues no read of the next job
before phase 2's last scratch read has gone out). Their two channel RAMs and three IQ RAMs give 160 words of
eight samples. A panel takes at most 128 words, so the next panel fills into the other 32 and into words that
the current panel's last step has freed. The layout of a panel in the tile buffer is by vector: vector v holds
``ceil(L/8)`` words, where L is the vector's length.

All new storage is flops:

=====================  ==============================================================  ==============
register               use                                                             bits
=====================  ==============================================================  ==============
word addresses         a free-word list of the 160 tile words and the word addresses     about 3,300
                       of each row of two pass-2 panels
fill turn              pass 1 only: eight beats of a column group (8 rows x 16            8,192
                       columns) in, 16 words along k2 out, two banks
gather                 one vector (up to 64 samples) in, words in the order of the      4,096
                       step's products out, two banks
scatter                one vector's results in, written back in place, two banks        4,096
drain turn             16 vectors' word w in, 8 beats of 16 columns out (pass 1) or     8,192
                       16-sample runs to smo_demap (pass 2), two banks
twiddle units          smo_idft_tw and smo_idft_phase, by ``make synth``               4,713 + 421
panel exponents        one per pass-1 column group and symbol                           about 300
=====================  ==============================================================  ==============

That is about 33 Kibit of flops. Only the twiddle units' figure comes from synthesis, and the rest are counted
here. Pass 1 needs no address list, because the
fill of the next panel writes each word in the order and at the address that the twiddle step of the current panel
has just read. The fill turn could be smo_seq's transposer (two 8 x 8 banks), which phase 2 leaves idle. It
takes one word a cycle, so a 60-beat panel would fill in 120 cycles, about as long as the twiddle step it must
hide behind. The model assumes the full rate of one beat a cycle.

Synthesis refuses an inferred memory of more than 4,096 bits, so every bank is an array of its own. In the RTL
these are four vector banks of 64 x 32 bits (one per context), two fill turn banks of eight beats and two drain
turn banks of sixteen tile words, which ``make synth UNIT=smo_idft`` lists among its flop memories, and twelve
sample banks of 64 x 36 bits for the ring of exact results, which are plain registers.

Each panel of pass 1 carries one block-floating-point exponent per column group and symbol, and pass 2 aligns
the column groups of a row to one exponent as it fills. The rounding steps are every product and every twiddle
step, and each rounds to 16 bits. The exponent rule and the bits are those of :doc:`../arithmetic`. Note that
the scatter register sees a whole vector's results before it writes any back, so an exponent per vector and step
costs no cycle. It does cost width, because the scatter register must then hold the sums before rounding (about
2 Kibit more at 24 bits a part).

Twiddle pipeline
----------------

Twiddles are ``W_M^(-j)`` for an exact phase index j mod M. Inside a short IDFT of P points a twiddle
``W_P^(-x)`` is ``W_M^(-x M/P)``, so one generator with modulus M serves every step. Two small units make
them: the phase keeper ``smo_idft_phase`` holds the phase indices of eight lanes with their binary angles, and
the twiddle generator ``smo_idft_tw`` turns eight angles a cycle into twiddles, bit for bit as the twiddle
generator of :doc:`../arithmetic`. Both are in the uplink and precoder file lists, and their widths, latency and
types are in ``rtl/smo_idft_tw_pkg.sv``.

Phase keeper
~~~~~~~~~~~~

Lane c of the keeper holds a pair ``(j_c, a_c)`` with ``j_c < M`` and ``a_c = j_c R_M mod 2^32``. The keeper
changes a pair only by a modular add: it adds ``(d, d R_M)`` and, when the index reaches M, subtracts
``(M, M R_M)``, so the angle stays exact without a multiplier. ``R_M`` comes from the size table, and
``M R_M mod 2^32`` of each of the 53 sizes is a product of two constants that is evaluated at elaboration.

==============  =========  ========================  ==================================================
port            direction  type                      use
==============  =========  ========================  ==================================================
``size_valid``  in         ``logic``                 take the size of ``size_index``
``size_index``  in         ``logic [5:0]``           index into the size table (``smo_tp_cmd_t.size``)
``op``          in         ``smo_idft_phase_op_e``   operation of this cycle, ``HOLD`` when idle
``op_step``     in         ``smo_idft_phase_t``      the pair ``(d, d R_M mod 2^32)`` of a load or step
``lane``        out        ``smo_idft_phase_t`` x 8   the lanes' pairs
``stride``      out        ``smo_idft_phase_t``      eight times the step of the last load
``unit``        out        ``smo_idft_phase_t``      ``(1, R_M)`` of the size
``modulus``     out        ``smo_idft_phase_t``      ``(M, M R_M mod 2^32)`` of the size
==============  =========  ========================  ==================================================

==========  ===================================================================================
operation   effect, one cycle later
==========  ===================================================================================
``LOAD``    lane c gets ``c * op_step`` and the stride gets ``8 * op_step``, both mod M
``STEP``    every lane adds ``op_step``
``STRIDE``  every lane adds the stride
``HOLD``    nothing
==========  ===================================================================================

A load forms the eight multiples side by side. Because d is below M, the wrap count ``w = floor(c d / M)`` of
lane c is the number of k below c with ``c d >= k M``. Lane c compares ``c d`` with M to ``(c - 1) M`` at once,
takes ``c d - w M`` as its index and subtracts ``w M R_M mod 2^32`` from ``c d R_M mod 2^32`` for its angle. The
multiples of M and of ``M R_M`` are formed from ``modulus``, long before the step arrives. With M = 3240 and
d = 1000, for example, lane 7 finds 7000 at or above 3240 and 6480 but below 9720, so w = 2 and its index is 520.
The stride is formed the same way with c = 8. Every output is a register. ``op_step`` must be below M with its
exact angle, no operation may come in the cycle of a size load, and after a size load the first operation must
be a ``LOAD``. The bound checker asserts all three, and it asserts that every lane and the stride hold an exact
pair below M.

Read as signed, ``M R_M mod 2^32`` lies in ``[-2^11, 2^11)`` for every size, so the keeper holds 12 bits of it
and widens them by their sign. The bound checker asserts this over the whole size table at the start of a run.

Alone, the keeper has 422 registers and 917.7 um2. It meets 480 MHz by the layout estimate with 2 ps to spare and
misses by 100 ps under ideal clocks (``make synth UNIT=smo_idft_phase`` on 364d369). The same run on d48e022,
with the tree of modular adds three deep that a load used before, gave 421 registers, 763.5 um2, -233 ps and
-374 ps. The side-by-side compares (28 of 16 bits, where the tree had seven modular adds) cost the area. The
worst paths now run from the ``op`` and ``op_step`` ports, which the port budget gives half the period, through
the add of a step or a stride and through a load's compares and angle subtract into the lanes. Ideal clocks
also leave out the clock tree that the layout estimate counts ahead of the registers driving those ports. Inside
smo_idft both ports come straight from the registers ``phase_op_q`` and ``phase_step_q`` and have the whole
period. There ``make synth UNIT=smo_idft`` on 364d369 gives every path between registers at least 19 ps by the
layout estimate, and -154 ps into the lanes under ideal clocks, where 084e9f2 gave -3 ps and -428 ps.

In the twiddle step of pass 1, lane c of word w of vector k1 needs ``j = (8w + c) k1 mod M``. The planner keeps
``(k1, k1 R_M)`` by adding ``unit`` once a vector (k1 stays below M1, so it never wraps), loads it at the start
of the vector and issues a ``STRIDE`` with each word. Because ``n2 k1`` stays below M in pass 1, no lane wraps
there. For example, with M = 3240 (M1 = 54, M2 = 60) and k1 = 53 the load gives lane 1 the pair
(53, 70,257,171) and the stride (424, 562,057,368), and after seven strides lane 3 holds n2 = 59, the pair
(3127, 4,145,173,089). A wrap subtracts ``M R_M mod 2^32`` = 4,294,966,680 from the angle, which for this
size is the same as adding 616.

Inside a ``F * S`` split of P points the index of entry ``(nf, ks)`` is ``nf ks (M/P) mod M``, so the planner
loads ``nf (M/P)`` for the row and strides along ks. The pair ``(M/P, (M/P) R_M mod 2^32)`` of each split is a
constant of the planner's table, formed at elaboration like the keeper's ``M R_M``.

Twiddle generator
~~~~~~~~~~~~~~~~~

The generator takes one request a cycle and gives its result ``SMO_IDFT_TW_LAT`` = 9 cycles later, with no
handshake. Lane c turns ``(start, 0)`` by ``angle[c]``, a lane whose ``lane_valid`` bit is clear gives zero,
and the tag travels with the request.

==============  =========  ===========================  ===========================================
port            direction  type                         use
==============  =========  ===========================  ===========================================
``req_valid``   in         ``logic``                    a request in this cycle
``angle``       in         ``logic [7:0][31:0]``        binary angle of each lane, ``a = j R_M mod 2^32``
``start``       in         ``logic [14:0]``             ``x0`` of the UE, or 19897 for a unit twiddle
``lane_valid``  in         ``logic [7:0]``              lanes that carry a twiddle
``req_tag``     in         ``logic [TAG_W-1:0]``        returned with the result
``res_valid``   out        ``logic``                    a result in this cycle
``twiddle``     out        ``smo_cint16_t [7:0]``       the twiddles
``res_tag``     out        ``logic [TAG_W-1:0]``        the request's tag
==============  =========  ===========================  ===========================================

The nearest quarter turn and the rest of the angle need no arithmetic beyond a 2-bit add: h is the top two bits
of a plus bit 29, and r is the low 30 bits of a read as a signed number. X and Y then take the 16 shift-and-add
steps: step 0 in stage 1, step 1 in stage 2, steps 2 to 13 two to a stage in stages 3 to 8, and steps 14 and 15
in the output stage, which then rounds by 4 bits and applies the quarter turns.

The direction of a step depends on the angle alone, so the angle runs a stage ahead and X and Y always turn in
directions that a register holds. Stage 1 only holds r, because step 1 always turns against step 0: r lies in
``[-2^29, 2^29)`` and the angle of step 0 is 2^29. From stage 2 on, each stage takes the angles of two steps off
z in one add, whichever way the two turn, and registers the directions of the next two steps. The first of them
is the sign of the new z. The second is the sign of the new z less the next step angle or of the new z plus it,
both formed side by side, and the first direction picks one. For example, stage 3 takes steps 2 and 3 off z and settles the directions of steps 4 and 5
for stage 4. After step k the angle left lies in ``[-A(k-1), A(k-1))``, where ``A(k)`` is the angle of step k,
because no step angle is more than twice the next one. From stage 2 on, stage s therefore holds z in 34 - 2s
bits (30 bits in stage 2, 20 bits in stage 7), and the adds of a stage are exact in that width. The bound checker asserts
the fixed latency, a start of at most 19897 and that no part of a twiddle exceeds 32,766 in magnitude.

The twiddles of an operation are requested 10 cycles ahead of it in smo_idft (the register stage in front of
the keeper and the generator, then the generator's 9), so the keeper's lanes advance in step with the twiddle
step's words and the generator runs a fixed distance ahead of the array.

``make synth UNIT=smo_idft_tw`` gives 4,497 registers and 4,519.6 um2, +52 ps by the layout estimate and -75 ps
under ideal clocks (on 686839a). The worst paths under ideal clocks are now the two 20-bit X and Y adds of a
stage, which synthesis sizes against its layout estimate, and every input reaches the registers of stage 1
through at most a 2-bit add and a negation. The same run on d48e022, before the angle ran ahead, gave 4,713
registers, 5,056.3 um2, +48 ps and -285 ps. There the angle adds of a stage waited for the sign of the first
step's angle, and synthesis built them as ripple-carry chains behind the sign bit's unbuffered fan-out. Two
attempts came before: the second step formed for both directions, and one step a stage at latency 17, which was
dropped because a single 31-bit ripple add behind that fan-out already took the cycle and it doubled the
registers. Inside smo_idft the generator's worst path under ideal clocks is -404 ps (``make synth UNIT=smo_idft``
on 364d369, -431 ps on 084e9f2). Synthesis builds its X and Y adds there as ripple chains behind a step
direction's unbuffered fan-out, which the layout estimate takes as buffered.

The testbench ``dv/units/idft_tw/tb_smo_idft_tw.sv`` drives the generator from the keeper's lanes and checks
every twiddle against ``smo_tp_twiddle`` of the C model and every lane of the keeper against its own count of
the phase indices, with ``R_M`` from the model. It also checks each result's tag and latency, that a lane with
``lane_valid`` clear gives zero, and that the model reports no value outside its 20-bit and 31-bit ranges.

===============================  ==================================================================================
test                             stimulus
===============================  ==================================================================================
``idft_tw_named_spec``           the worked examples of :doc:`../arithmetic`: ``TW(1000)`` and ``TW(0)`` of
                                 M = 3240 with x0 = 13972, ``TW1(180)`` of M = 3240 and ``TW(0)`` of M = 12 with
                                 x0 = 17465, against the values the specification gives
``idft_tw_sweep_small_birch``    every phase index of the sizes N = 1 to 120 with the starts 19897, 9949, 13972
                                 and 17465, requests back to back
``idft_tw_sweep_large_cedar``    the same for N = 125 to 270, with random gaps between requests
``idft_tw_random_hazel``         20,000 random loads, steps and strides on random sizes, random lane masks and
                                 starts (0, 19897 and 9949 to 19897), random gaps
``idft_tw_reset_owl``            as the random test, with a reset while requests are in flight (six with this
                                 seed), none of which may come out, and the keeper cleared by it
===============================  ==================================================================================

Memory traffic
--------------

For the full-carrier job (one 256-QAM TP UE over 270 PRBs, 12 data symbols) the scratch area is
``2 * 12 * ceil(54/16) * 60 * 64 = 368,640`` bytes, with each half padded to whole column groups.

====================  ============  ============  ===================================================
part                  read (B)      written (B)   runs
====================  ============  ============  ===================================================
phase 1 scratch       0             155,520       1 to 3 pieces a PRB and symbol, each within a beat
pass 1                184,320       184,320       60-beat panels, read in bursts of at most 24 beats
                                                  and written in bursts of at most 16
pass 2 and LLRs       184,320       311,040       pass 2 reads 4 runs of 16 beats a panel; LLRs go
                                                  out as 54 runs of 128 bytes a panel
====================  ============  ============  ===================================================

Each pass holds the read ahead of the array by one panel. A pass-1 panel is 60 beats, well inside the reorder
buffer's 320, and its three bursts take 68 cycles of read IDs at 720 cycles of latency against 624 cycles of
compute. The 54 LLR runs of a pass-2 panel hold the write DMA's 128 outstanding bursts for 304 cycles at 720
cycles of latency (its writer needs 270, two cycles a run and one a beat), against 672 cycles of compute.

Full-carrier budget
-------------------

The job is one 1-layer 256-QAM TP UE over 270 PRBs, 12 data symbols, exact mode, against the test memory of
:doc:`../interface` with every latency at its largest (720 cycles). The figures are the model's, by
``make test T=gen_tp_cycle_model``. Array operations are the cycles in which the array is issued an operation.

==========================================================  ===========  ================
step                                                        cycles       array operations
==========================================================  ===========  ================
doorbell to the first apply: five control reads, the first  4,866        0
channel and IQ tiles, and PRB 0's weights with smo_ldl's
8-layer latency
phase 1: 270 PRBs at 630 cycles (576 apply, 40 engine       170,100      168,480
operations beside it, 14 from the first load to the next
apply, of which 8 are operations)
last phase-1 write response, first scratch read, first      1,018        24
panel, pass-1 weights
pass 1: 12 symbols of 2,116 cycles                          25,392       24,624
pass-2 weights                                              32           16
pass 2 and smo_demap: 12 symbols of 2,524 cycles            30,288       29,520
last LLR write to the interrupt (two write latencies)       1,540        0
total                                                       233,236      222,664 (95.5%)
==========================================================  ===========  ================

The total is 6,764 cycles inside the specification's 240,000. At 480 cycles of latency the model gives 230,854
and at 240 cycles 228,694. Of all 53 sizes the full carrier is the slowest 12-symbol job, and N = 243 has the
most cycles a symbol (4,976, with five twiddle steps).

smo_demap runs beside pass 2 at 432 cycles of a 672-cycle panel, so it never holds the array up in the
full-carrier job. In 19 of the sizes some panel is paced by smo_demap or by the write DMA instead of the array,
and the table's cycles include it. For example, each pass-2 panel of N = 256 takes 384 cycles for smo_demap
against 344 for the array.

Panel geometry
--------------

"Column groups" is ``ceil(M1/16)``. A pass-1 panel holds one column group of every row, and a pass-2 panel 16 rows
of every column group. Words are tile-buffer words of eight samples, and the tile buffers hold 160
(``python3 dv/gen/tp_cycle_model.py --geometry N ...``).

===  =======  =============  ========================  ========================  ====================  =======================
N    M1 x M2  column groups  pass-1 panels             pass-2 panels             half, per symbol (B)  scratch, 12 symbols (B)
===  =======  =============  ========================  ========================  ====================  =======================
1    12 x 1   1              none                      1 of 1 beats, 2 words     64                    1,536
5    60 x 1   4              none                      1 of 4 beats, 8 words     256                   6,144
6    12 x 6   1              1 of 6 beats, 12 words    1 of 6 beats, 12 words    384                   9,216
64   48 x 16  3              3 of 16 beats, 32 words   1 of 48 beats, 96 words   3,072                 73,728
128  64 x 24  4              4 of 24 beats, 48 words   2 of 64 beats, 128 words  6,144                 147,456
243  54 x 54  4              4 of 54 beats, 112 words  4 of 64 beats, 112 words  13,824                331,776
256  48 x 64  3              3 of 64 beats, 128 words  4 of 48 beats, 96 words   12,288                294,912
270  54 x 60  4              4 of 60 beats, 128 words  4 of 64 beats, 112 words  15,360                368,640
===  =======  =============  ========================  ========================  ====================  =======================

SRAM
----

Phase 2 adds no SRAM macro of its own. Its panels take at most 128 of the tile buffers' 160 words. The uplink
build holds 29.445 KiB (42 fakeregfile_64x64 and 47 fakeregfile_32x46), 2,616 bytes under the specification's
32 KiB (``make synth`` on 084e9f2). The new state of this unit is the flops
listed under "Panel addressing and buffers".

What the model assumes and leaves out
-------------------------------------

The model assumes:

* Phase 1 of a 1-layer PRB takes 630 cycles: the 576 apply cycles, whitening 4, Gram 32 and sizing 4 as extra
  array cycles, and 14 cycles from the first load to the next apply (four loads, the ``WLOAD`` write latency of
  6, four column scalings and the ``WSCALE`` write latency of 5). The same rule gives 714 cycles for 8 layers,
  where ``make test T=seq_full_rate_alder`` measured 711.
* Every read and write response takes the given latency, 720 cycles unless stated. Reads use 32 IDs and bursts
  of at most 24 beats, writes 128 outstanding bursts of at most 16 beats.
* The fill is five dependent control reads, the first channel read, then smo_ldl's 8-layer latency (416) and
  70 cycles of whitening setup. The tail is two write latencies and 100 cycles.
* A panel costs its array operations plus 16 cycles of switch, or the time of smo_demap, of its reads or of its
  writes if that is longer. Pass 2's next panel fills while smo_demap drains the last one.
* Tile-buffer bank conflicts cost nothing. The panel layout has to spread a vector over the five RAMs to make
  that true.

It leaves out:

* the 4 KiB page splits of reads and writes (at most one extra burst per run);
* phase-1 writes competing with LLR or report writes of other UEs in the same job;
* SSOR mode, other UEs beside the TP UE, and jobs with more than one TP UE;
* the time smo_ldl's scalar path takes for lambda_TP and beta at the end of phase 1, which is assumed to hide
  behind the start of pass 1;
* modulations other than 256-QAM, which give the same number of LLR runs with fewer beats, so they are not
  slower in the model;
* the arithmetic of each step, which is :doc:`../arithmetic`'s.

The RTL
-------

The unit is ``rtl/smo_idft.sv`` with its read walker ``rtl/smo_idft_rd.sv``, its package
``rtl/smo_idft_pkg.sv`` and the bound checker ``rtl/smo_idft_chk.sv``. It instantiates the twiddle generator
``smo_idft_tw`` and the phase keeper ``smo_idft_phase``. The plans live in ``rtl/smo_idft_plans_pkg.sv``, which
``rtl/gen/gen_idft_plans.py`` writes from the plans of ``dv/gen/tp_model.py``. Everything else is hand-written.

Plan table
~~~~~~~~~~

The generator flattens each of the 18 distinct plans into a list of steps that work in place on one vector of up
to 64 storage positions. Vector entry k starts at position k. A leaf step lists its products one after the other,
each as the q positions of its inputs, and its outputs go back to the same positions in output order. A twiddle
step lists its positions row by row (F rows of S entries for each ``F * S`` split), so row nf has the phase step
``nf M / (F S)``. One more list gives the position of each output of the plan, and for a pass-2 plan a last one
gives, for each output, the entry of the last step's list that produces it. For example, the 12-point leaf of
N = 1 has one step whose list is 0 to 11, and ``3 x 8`` lists the 3-point products first, with the inputs of
product ks at positions ``(8 kf + 3 ks) mod 24``.

Per size the table holds the plan of each pass, its step count, the leaf held in each weight register, and per
step the leaf size, the copies a word takes, the rounding guard, the register, and for a twiddle step F, S,
``M / (F S)`` and its angle ``M / (F S) * R_M mod 2^32``. ``gen_idft_plans.py --check`` runs the flattened steps
bit for bit on random words of all 53 sizes and compares every x(n) with ``tp_model.idft``.

Step engine
~~~~~~~~~~~

A vector sits in one bank of the gather register (four banks of 64 samples of 16-bit I and Q), and each bank
has a context of its own: the step, its shift, its scale, the OR of its results and the count of its
outstanding results. A leaf step of up to eight points issues one ``APPLY`` per word of ``floor(8 / q)``
products, gathering the inputs by their positions, and each row sum comes back eight cycles later with a tag
that names the context and the list entries. The sum is rounded by the step's shift and written back to its
position, and its magnitude goes into the OR that sets the next step's shift. A leaf of 9 to 16 points takes
four ``APPLY`` operations on the four registers, issued back to back. The weights are loaded at the start of
each pass by ``WLOAD`` over eight one-hot column words with a row shift of zero, so the registers hold the leaf
coefficients exactly.

The array takes one word of gathered samples a cycle, for a ``WHITEN`` when a twiddle result is in and for the
issuing leaf otherwise. We pick the context and its list entries first, look up their eight positions in the plan
table and read them from that context's bank alone, so the four banks share one gather. The eight positions
then move down a line of registers, and the operation's results are written to the positions it has in the line
ten cycles later for an ``APPLY`` and seven for a ``WHITEN``. The results therefore need no lookup of their own,
and the unit makes eight position lookups a cycle for the gather register. The checker looks each result's
position up again from its tag and asserts that the two agree (``a_result_position``). The sums of the second quarter of a
leaf above 8 points belong to the entries gathered by the first, so that quarter puts the first quarter's
positions into the line again. The positions of the row sums and of the ``WHITEN`` results are decoded once into a
word and a hit for each of the 64 positions, and a bank takes the word where it is hit and the result belongs to
its own context. A ``WHITEN`` result comes back three cycles sooner than an ``APPLY`` sum, so the two can arrive in
the same cycle for different contexts, and each has its own decode. The entries of a step's list are distinct
positions, so at most one lane of each kind hits a position. Beside these a bank takes the tile words the tile
engine loads, eight positions at a time, and gives the engine one word of eight samples a cycle to store.

The results reach the unit late in the cycle, 0.375 T after the edge by the budgets of ``syn/smo.sdc``, so we
register them on arrival together with the rounding and output shifts of their context, and round and write them in
the next cycle. Every result counts as in at its write, and a context's step ends in the cycle its last result is
written, ten cycles after the step's last operation. The magnitudes of the rounded sums join the context's OR a
cycle after their writes, so a step's shift is set two cycles after the step begins. The cycle after the begin adds
what joins then (the last rounded sum of the step before, or the last word of a pass-2 row's load) to the new step's
shift rather than to its own OR, and the cycle after that takes the bit length. The step's first result is back at
least nine cycles after its begin. The magnitude that goes into the OR is not the absolute value itself but a value
of the same bit length, which is all the shift needs. A negative part p stands for ``~p + 1`` by ``~p`` with its
lowest clear bit set, so no carry chain is needed. For example, p = -8 gives ``~p`` = 7 with bit 3 set, 15, whose
bit length of 4 is that of 8.

A twiddle step walks the rows of its list. Its first row's phase step is loaded into the phase keeper in the
cycle the step is picked, every later row's beside the last request of the row before, and each cycle sends
one request of eight lanes to the twiddle generator, striding along the row. The keeper's operations and the
requests pass through one register stage together, because the keeper's load takes most of a cycle behind its
step, so a twiddle result arrives ``SMO_IDFT_TW_LAT`` + 1 cycles after the walk sends its request. Each result
comes back with its tag and goes to the array as a ``WHITEN`` with the gathered samples on the row bus and the
twiddles on the column bus. The UE's twiddle after pass 1 is the same walk over one row per vector with the phase step k1, and
the ``TW(0)`` step ahead of a lone pass 2 walks with a phase step of zero.

In pass 1 the walk of a twiddle step that follows a leaf does not wait for the leaf's results, because its
twiddles do not depend on them. The walker may take such a vector in any cycle after the leaf's last operation.
Until the leaf ends, the walk takes its entry and kind from the panel's step, its requests are counted apart and
added to the context's count at the end, and the walker takes no other vector. The leaf's last result is
written ten cycles after its last operation, and the walk's first ``WHITEN`` reads the vector eleven cycles
after the walk starts, so at least twelve after that operation. The vector is then complete and its context
holds the twiddle step, as long as the leaf of the walk's context ends first among those that end in the same
cycle, which the step end sees to. The margin of one cycle rests on the generator's latency of nine against
the array's eight. The checker asserts both, that no twiddle result reaches a vector whose leaf has not ended
(``a_twiddle_after_leaf``) and that ``SMO_IDFT_TW_LAT`` is at least ``SMO_CMAC_SUM_LAT``
(``a_twiddle_latency``). For example, with M2 = 60 the 5-point leaf of a vector issues its twelve
operations, the walk of its UE twiddle can start the cycle after the last of them, and its eight ``WHITEN``
operations then begin two cycles after the leaf's last result is written.

Leaf products and twiddle walks have an issuer each, so a context can walk its twiddles while another issues
leaf products to the array. Each issuer goes round the contexts that are ready for its kind of step and picks
the next one in the cycle of the last operation before it, so the array sees no gap between two contexts. A
context starts its next step in the cycle its last result is written, and the walker may take a pass-1 vector
for its twiddle step in that cycle too. A twiddle result takes the array
ahead of a leaf operation. Neither looks at ``seq_idft_op_ready``, which comes late in the cycle. A UE starts
only a cycle after the unit has seen the ready, and smo_seq keeps it high while phase 2 holds the array, which
the checker asserts. A leaf of 9 to 16 points starts only when no twiddle result can arrive in its four cycles,
which the unit knows from the requests of the last nine cycles.

Passes
~~~~~~

Pass 1 takes a column group of one symbol at a time into the tile buffers, vector c at words ``8c`` to ``8c + 7``.
Its beats go through two banks of a turn register of eight rows each, which take a whole beat in one write. While
one bank is written to the tile buffers as sixteen vector words, the next eight rows come into the other. The banks
are free while a panel runs, so the first sixteen rows of the next panel come in during its last step, and their
magnitudes are held back until that panel starts. A beat's magnitudes join the panel's OR two cycles after the
beat, because its slot comes late in the cycle, so the beat's handshake is applied from a register. For the
same reason the magnitudes are taken in the cycle after the beat from the beat register, which holds every beat
that comes in, not only those of pass 2. The words of
the first four vectors also go into the four vector banks as they are written, so both pair slots are loaded when
the first step starts. Each leaf step then runs over the panel in pairs of vectors, with two pairs in the four
contexts. While one pair runs, the tile engine stores the other pair once it is done and loads the next pair into
the same banks, word by word, and the step's shift comes from the OR of every context over the whole panel. Once
the last pair of a step has been loaded, the first pair of the next step is loaded beside the store of the first
slot that is done and waits there for the next step's shift. A pair counts as done, and its store can start, in the
cycle its second context's step ends. A step ends once every result is in. If a pair still waits for its store
then, the next load takes that store with it. Both are safe in a panel of three pairs or more, because the pairs
loaded first are never those still waiting. Smaller panels store every pair before the step ends.

A twiddle step needs no shift, so each vector goes straight on to a twiddle step that follows its leaf, in its own
bank, and the panel makes one trip through the tile buffers for the two. The OR of such a leaf's results is not
taken, because the next shift comes from the twiddle's results. The plan's last leaf goes on to the UE's twiddle in
the same way. Each result of the UE's twiddle holds eight consecutive n2 of one vector, which is one tile word in
output order, so it goes to the tile buffers as it returns and the pair's banks load the next pair without a store.
The checker asserts that this never meets a store of the tile engine. The results are then read back sixteen vector
words at a time into the two drain banks of the turn register and written to the intermediate area, eight rows a
burst. The drain reads one word of the sixteen vectors a cycle and writes it whole into its bank, and the first
read of the next word goes with the hand-over of the word before to the beat output, so a word takes sixteen
cycles. The drain runs beside the turn of the next panel, the drain on the read port and the turn on the write
port. A word of the next panel is written no earlier than the cycle in which the drain reads the word in its place,
and it lands a cycle later, so the turn follows the drain one word behind. The drain has then read everything by
the time the next panel's first step needs the read port. For the full carrier the drain and the turn of a panel
take 128 cycles each, side by side.

Every tile write leaves a register, so that nothing runs from the unit's inputs to the tile's write port, and a
word lands one cycle after the unit chooses it. Each read of a word therefore has to come at least two cycles
after the choice of its write. The reads that follow writes most closely are the first load of a pass-2 panel
after its last fill word (two cycles), the first load of a step after the stores of a panel of two pairs or
fewer (four cycles) and the drain's first read after the UE's twiddle (five cycles). The checker asserts that
no tile word is read in the cycle it is written, which is the cycle such a hazard would show in. The turn's
writes go the other way round, and each lands at least a cycle after the drain's read of the same word.

The drain of a panel starts when the panel's last step ends, and it reads its first word into drain bank 0. The
last word of the panel before may still wait there for the write DMA, since AWREADY and WREADY can stay low for
any time. The end of the last step is therefore held until the drain before it has sent its last beat, and the
checker asserts that a drain never starts while the one before still offers a beat. Without a long stall that
drain has ended well before, and the figures under "Measured" did not change with the hold. For example, in a
job of N = 6 whose write ready stays low for 400 cycles from its first read, the second symbol's panel ends
while the first symbol's drain still waits, and the hold keeps it there until the drain is out.

For example, pass 1 of the full carrier has the plan ``3 x 4 x 5`` over 60 points. The 3-point and 4-point
steps each make a trip through the tile buffers, and the 5-point step goes on to the UE's twiddle in the same
trip. For N = 243 the plan ``3 * (3 * 6)`` has five steps, and its two twiddle steps ride with the leaves before
them, so the panel makes three trips instead of five.

Pass 2 reads a symbol only once ``wr_idft_ack_beats`` has reached the count of intermediate beats the UE had sent
by the end of that symbol. It fills up to sixteen rows of every column group into the tile buffers, aligned to the
symbol's smallest scale on the way in, and runs them in pairs of rows on the same two pair slots, the tile engine
loading the next pair while the other runs. The run writes no tile word, so the next panel fills beside it into the
words of rows that have already been loaded. Each vector is a block of its own, so its first shift comes from
its words as they load. The tile's read data arrive late in the cycle, so a loaded word is kept in a register of
its own and its magnitudes join the context's OR from there a cycle later. The last leaf gives exact sums,
which are scaled to ``x(n)`` as they return and kept in a ring of twelve sample banks. The g-th group of eight rows
to go out uses banks ``8g`` to ``8g + 7`` modulo 12, and once every pair of a group is done its samples go out
while the next pairs run. A bank holds its row by entry of the last step's list rather than by storage position.
The eight lanes of a result are consecutive entries, which fall into the eight columns of a bank one each, so the
lanes are rotated into place and decoded once for all twelve banks, and each bank has a single write port. The
samples are read in time order through the plan table's output entries. Because a group starts at a bank that is a
multiple of four, lane 0 of an item always reads an even bank and lane 1 the odd bank beside it, and the checker
asserts that every group starts so. A lone pass 2 has one row a group, which is written into both banks of its
pair, so that lane 1 reads the next sample from the odd one. The last step of a row waits until its group is the
one being collected. While the group before it goes out, only the first four rows of a group may run their last
step, because the other four share banks with the group going out. A pair that would complete its group stays in
its slot until the group before is out, because a group must not be complete before then. For example, the last
panel of a full-carrier symbol has twelve rows, and its last four rows run their last step while the eight before
them go out.

============================  =========================================================================
M2                            items to smo_demap
============================  =========================================================================
1                             one run of M1 samples, two consecutive samples an item
above 1                       for every n1 of a group, one run over the group's rows (n = M2 n1 + n2
                              for consecutive n2), two samples an item, and lane 1 clear in the last
                              item of a run of odd length
============================  =========================================================================

A pass-2 beat is taken into a register with its alignment shift, and its two tile words go out in the two cycles
after, so a beat can come every second cycle. The register holds the beat until its second word is out, so each
word is aligned in the cycle it goes out. Samples and intermediate beats leave through two-entry register slices
(``smo_skid``), because their readies come late in the cycle and their data is due early in it. A slice holds its
own copies, so the sample and drain banks behind it are free once an item is in, and the unit reports done only
once both slices are empty.

A group has eight rows except at the end of a panel, so the full carrier gives runs of eight samples
(5,184 runs in 12 symbols). Runs of sixteen need sixteen sample banks for one group and, by our estimate, about
as many again beside them so that the array keeps busy while a group goes out. That is about 45 Kibit more than
the twelve banks, so the runs stay at eight samples.

The read walker issues the reads ahead of the unit by up to 192 beats, which the read DMA's reorder buffer of 320
beats holds until the unit takes them. No other read goes through it during phase 2. The walk needs that lead
at 720 cycles of latency, because a short panel at the end of a symbol takes its 60 beats in far less time than
a full one. Pass 1 reads each symbol's half of the scratch area as one run, and pass 2 reads a panel's rows of
each column group as one run. The pass-2 walk follows the pass-1 walk at once, so the first
pass-2 beats are in the reorder buffer when pass 2 starts. Every request is cut at 4 KiB and at 64 beats, and to
the room left of the 192 beats once at least 16 beats of it are free. The walker offers each request from a
register and moves on in the cycle after the port takes it, so the read DMA's ready reaches only the request's
valid. The next request is chosen a cycle later again, on the moved walk and on a fence that has seen the
move, so a request goes out at most every third cycle. The shortest request is one beat (a lone pass 2 of one
row), and the reads run ahead of the unit, so this cost one cycle a symbol at N = 270 in
``idft_full_carrier_far_oak`` and none at the other sizes there. The fence register is
set from the comparison of the write count with each mark that the next cycle can bring, and the walk's events
only pick one of them. The intermediate writes go out eight rows a burst, as the drain reads them, and a burst
is cut at 4 KiB.

Errors and cancelled jobs
~~~~~~~~~~~~~~~~~~~~~~~~~

After a scratch beat with ``err`` the walker stops and the unit takes and drops every later beat of its slot.
A request that was already offered stays until it is taken, as the handshake requires, so at most one read
follows the failed beat. The unit then takes the commands of the job's remaining TP UEs without running them,
lets its issued operations and the drain finish and sends the closing request. It keeps ``idft_seq_busy`` set
until done, because smo_seq takes the array back as soon as busy falls, and a failed beat can come while the
running panel of pass 2 still has operations to issue (the next panel fills beside the run). A job whose
``smo_tp_go_t`` has ``cancel`` set goes the same way from the start, and it never raises ``idft_seq_busy``,
because smo_seq may still hold a PRB of that job in its engine. In both cases the unit drops the job's scalars
that still arrive.

A scalar of a failed job can come after the unit has reported the job done, and the next job of the same slot
may then find it waiting. The slot alone cannot tell the two jobs apart, so each scalar carries a job tag. The
unit keeps one tag bit per slot and flips it when it takes a go, and smo_sinr_tp keeps its own and flips it when
it takes a configuration with TP records. Every job with a TP UE brings one of each, so both count the same
jobs and the tags of a slot agree (see "Known limits"). Scalars are then sorted as follows:

=================================================  ==============================================================
scalar                                             handling
=================================================  ==============================================================
slot and tag of the running job                    taken with the UE's command, or dropped once the job is
                                                   cancelled or has failed
tag of its slot's last job, no longer running      late, dropped at once, in any state
the other tag                                      belongs to a job that has not had its go here yet, and waits
=================================================  ==============================================================

For example, job A of slot 0 fails with the scalar of its last TP UE still in smo_sinr_tp's chain. The unit
finishes A while the tag of slot 0 is 1, the scalar comes later with tag 1 and is dropped at once, and the next
job of slot 0 brings tag 0. Since smo_sinr_tp serves its jobs in order, at most two jobs of a slot can have
scalars on the way at a time, and one bit is enough. The checker keeps its own tags and asserts that a command
is taken only together with the scalar of its own job and UE, and that a dropped scalar belongs to a job that has
gone by or is cancelled.

Scratch beats need no tag. Every beat of a job comes out of smo_rd_dma ahead of that job's end-of-job marker, and
the unit takes and drops beats of another slot, and every beat while it holds no job.

Storage
~~~~~~~

The table counts the flops of the unit from the RTL, about 57 Kibit beside the twiddle pipeline's. Synthesis
gives 64,702 registers for the whole unit, twiddle units included, in 340,602 cells and 47,629 um2 (``make synth
UNIT=smo_idft`` on 9e7f2bb). Phase 2 adds no SRAM. The tile buffers hold at most 128
words of a panel.

Most of the unit's logic sits around these flops. The gather register has one gather of eight samples from the
bank of the operation's context, one word read for the tile engine's stores, and in each bank a write of one
word per position, whose word and hit are chosen once for the four banks.

=============================  ======  ==========================================================
register                       bits    use
=============================  ======  ==========================================================
gather register                8,192   four banks of 64 samples, one for each context
sample banks                   27,648  twelve banks of 64 values of 18-bit I and Q, by entry of the
                                       last step's list
turn register                  16,384  two fill banks of eight beats and two drain banks of sixteen
                                       tile words
panel scales                   560     one scale per column group and symbol
operation register             ~600    the array operation of the next cycle, only its control fields
                                       with a reset
position line                  480     positions of the operations of the last ten cycles
contexts and control           ~1,200  steps, shifts, scales, ORs and counters of the contexts
result registers               ~1,700  results on arrival, rounded sums and the magnitudes a cycle
                                       later, the captured shifts
write and request registers    ~850    the tile write, the beat and the read request
loaded tile word               ~270    a pass-2 word for its magnitudes, with its lanes and context
output slices                  ~1,580  two items each of samples (218 bits) and beats (571 bits)
=============================  ======  ==========================================================

Testbench
---------

``dv/units/idft/tb_smo_idft.sv`` runs the unit on the real smo_cmac, smo_idft_tw and smo_idft_phase, behind a
stand-in for smo_seq that hands the array over some cycles after ``smo_tp_go_t`` and takes it back at done. Like
smo_seq, it also takes the array back when ``idft_seq_busy`` falls, and it fails when that happens before done or
when a cancelled job raises ``idft_seq_busy``. It
has a model of the 160 tile words and a memory with random read and write latencies and random ready on every
port, which checks the ordering rule on every scratch beat it returns, that no read crosses 4 KiB, that reads
follow ``wr_idft_p1_done`` and that nothing but an offered request is read after a failed beat or after the
closing request. It takes write bursts as the write DMA does, at most 128 outstanding, and checks their framing,
length and 4 KiB rule. A test can hold its write ready low for a set number of cycles from the first read
request of each job. The ready of the read requests, the write beats and the samples can also be set apart
(``+read_ready``, ``+write_ready``, ``+sample_ready``), the write responses can have a latency of their own
(``+write_latency``), and the sample and write ready can be dropped for random spells (``+sample_hold``,
``+write_hold``). The phase-1 words are random (one part in 64 at full scale), and the places of the last column
group that phase 1 never writes hold random values. Every intermediate beat is compared with the C model's
``w(k1, n2)`` and every sample with its ``x(n)``, address, ``tp_odd``, symbol, beta and modulation, all with
four-state compares, and each sample must come exactly once. Every item must continue its run where the item
before it ended, from ``tp_run_first`` to ``tp_run_last``. No handshake may be unknown after reset. Jobs
alternate between the two slots unless a test keeps two on one slot. Scalars come from a queue of their own with
the job tag of their slot, flipped at each job as smo_sinr_tp does, and a late one waits until its job is done.
The modulation, ``x0``, ``eL`` and the areas are random. Every LLR run must cover exactly one group of rows for
one n1, as the items table under "Passes" gives, or the whole symbol when M2 is 1.

A test can also place one event at every stride-th point of a job, each time in a fresh job of the same sizes
that is followed by an ordinary one: a reset of the unit and its memory a given number of cycles into the job, a
failed read at a given beat, or write or sample ready held low for a set time from a given intermediate beat or
sample item. After a reset, every valid, ``idft_seq_busy`` and ``idft_tile_own`` must be low and the next job
must run as after power-up, with slot 0 and fresh job tags. With ``+profile`` the testbench counts each job's
array operations by kind and the cycles in which the array is held without an operation, and splits those of
pass 1 by the kind of operation before them.

===========================================  ========================================================================
test                                         stimulus
===========================================  ========================================================================
``idft_all_sizes_birch``                     all 53 sizes, two symbols each
``idft_all_sizes_full_scale_fir``            all 53 sizes at full scale, ready 35%, latency up to 300
``idft_full_carrier_larch``                  N = 1, 64, 243 and 270 with 12 symbols on ideal memory, for the cycle
                                             figures
``idft_full_carrier_far_oak``                the same with every latency at 720 cycles
``idft_two_ues_rowan``                       jobs of two TP UEs, every size
``idft_cancel_alder``                        cancelled jobs of two UEs, each followed by an ordinary job
``idft_read_error_spruce``                   a failed scratch read at a random beat of a two-UE job, every size, each
                                             followed by an ordinary job
``idft_read_error_pass2_yew``                a failed scratch read at a random beat of the first UE's pass 2, two-UE
                                             jobs of every size, each followed by an ordinary job
``idft_late_scalar_heron``                   a job that fails at its first read, whose last scalars come after its done,
                                             followed by a job on the other slot
``idft_late_scalar_same_slot_wren``          a cancelled job, or one that fails at its first read, whose last scalar
                                             comes after its done, followed at once by a job with the same UEs on the
                                             same slot
``idft_write_stall_cedar``                   write ready held low for 400 cycles from the first read of each job, on
                                             sizes whose last drain word sits in drain bank 0
``idft_random_init_hawk``                    five sizes from random flop values
``idft_sample_trickle_aspen``                all sizes, sample ready 8%, ideal memory otherwise
``idft_sample_hold_poplar``                  all sizes, sample ready dropped for up to 300 cycles at a time
``idft_write_hold_willow``                   all sizes, write ready dropped for up to 500 cycles at a time
``idft_write_trickle_linden``                all sizes, write ready 6%, the other ports at 100%
``idft_slow_acks_elm``                       all sizes, three symbols, reads at no latency and write responses at up
                                             to 1,500 cycles, so that pass 2 waits on the acknowledgements
``idft_fast_memory_ash``                     all sizes on memory with no latency and every ready high
``idft_two_ues_slow_maple``                  jobs of two TP UEs of different sizes, ready 35%, latency up to 300
``idft_read_error_pass2_stalls_hornbeam``    a failed read in the first UE's pass 2, every size, with the sample and
                                             write ready dropped at times
``idft_read_error_slow_acks_holly``          a failed read at a random beat of a two-UE job while write responses take
                                             up to 1,500 cycles
``idft_full_carrier_sample_hold_oak``        N = 243 and 270, four symbols, latency 720, sample ready dropped for up to
                                             400 cycles at a time
``idft_size_pairs_sumac``                    every ordered pair of 15 sizes from 1 to 270 as the two UEs of a job
``idft_size_pairs_slow_acks_teak``           every ordered pair of 11 sizes, two symbols, write responses at up to
                                             1,500 cycles
``idft_reset_sweep_laurel``                  a reset every 89 cycles into two-UE jobs of seven sizes
``idft_read_error_sweep_myrtle``             a failed read at every 13th beat of two-UE jobs of ten sizes
``idft_write_stall_sweep_olive``             write ready low for 300 cycles from every 9th intermediate beat, the same
                                             jobs
``idft_write_stall_short_sweep_sorrel``      write ready low for 17 cycles from every intermediate beat of N = 6, 9,
                                             36 and 125, whose panels are short or have an odd vector
``idft_sample_stall_sweep_medlar``           sample ready low for 200 cycles from every 29th item, the same jobs
``idft_full_carrier_steady_walnut``          N = 1, 64, 243 and 270 with 6 and then 12 symbols at latency 720, for the
                                             steady-state figures, with ``+profile``
``idft_planted_bugs``                        the deliberate test bugs below, in a copy of the unit
``gen_idft_plans_model``                     the flattened plans of all 53 sizes against the NumPy model
``gen_idft_plans_current``                   the committed table is what the generator writes
===========================================  ========================================================================

All run with ``make test T='idft_* gen_idft_plans_*'``. Every size is bit-exact with the C model in every
test that runs it. ``make soak T='soak_idft_*'`` runs the sweeps at finer strides and under held ready, outside CI.

``dv/units/idft/planted_bugs.py`` puts each of these deliberate test bugs into a copy of ``rtl/smo_idft.sv``
and runs the testbench on six sizes. These are test bugs, not options of the unit, and each one must be caught.
One of them is no longer caught (see "Known limits"), so ``idft_planted_bugs`` is marked as a known failure.
The sample checks are the comparison with ``x(n)``, the run order and the check that every sample comes once,
and which of them reports first depends on the seed.

==================================================  ==================================================================
deliberate test bug                                 caught by
==================================================  ==================================================================
pass 2 reads a symbol before its acknowledgements   the checker's ``a_intermediate_fenced``
leaf shift one bit larger                           the intermediate words against ``w(k1, n2)``
unit twiddles start from x0                         the samples against ``x(n)``
last step does not wait for the samples             the sample checks, with ready at 30%
last step of the next group does not wait           not caught
late rows of a group do not wait for the samples    the samples against ``x(n)``
a group completes while samples go out              the sample checks and the checker's ``a_sample_held``
pass-2 alignment shift dropped                      the samples against ``x(n)``
second row of a pair in the first row's bank        the samples against ``x(n)``
late scalar of a failed job not dropped             the testbench's cycle watchdog
next panel's drain starts under a stalled beat      the checker's ``a_drain_start_idle``, with
                                                    ``+write_stall=400``
twiddle walk goes ahead of a leaf still issuing     the checker's ``a_twiddle_after_leaf``
==================================================  ==================================================================

Measured
--------

The first two columns give the cycles of a UE of 12 data symbols, from the start of its phase 2 to its done,
divided by the symbols (``make test T=idft_full_carrier_larch`` for ideal memory, ``idft_full_carrier_far_oak``
for a latency of 720 cycles). They include the start and end of the UE, which the latency of 720 cycles lengthens
by about 700 cycles. The steady state is the difference between a UE of 12 symbols and one of six, divided by six,
at 720 cycles (``make test T=idft_full_carrier_steady_walnut``), and it is the figure that compares with the
model's, which is that of the table above.

=====  ===========  ===============  ============  =========
N      ideal        720 cycles       steady state  model
=====  ===========  ===============  ============  =========
1      51           109              37            42
64     1,063        1,127            1,028         720
243    6,071        6,134            6,026         4,976
270    5,723        5,783            5,685         4,640
=====  ===========  ===============  ============  =========

A step ends in the cycle its last result is written and the next step's first operation goes out two cycles later,
and a pass-1 twiddle walk starts ahead of its leaf's results, so the result registers and the later magnitudes add
no cycle to a step's turnaround. For the full carrier phase 2 takes about 69,400 cycles at 720 cycles of latency,
1,197 of them to start and end the UE, against the model's 56,730 (55,680 for the symbols, 1,018 to start the first
panel and 32 for the pass-2 weights). The steady state is 23% above the model's. The whole job takes 250,262
cycles against the specification's 240,000 (``make test T=top_tp_full_carrier`` on 084e9f2, 249,876 in the
precoder build). The test memory keeps the write DMA's limit of 128 outstanding bursts for the intermediate
writes, but the LLR runs go to the testbench, so the figures leave out the write DMA's time for them.

The array alone needs more cycles than the model assumes. The full carrier's pass 1 issues 2,052 operations a symbol
(54 vectors of 10, 8, 12 and 8) and its pass 2 2,700 (60 rows of 45), 4,752 in all against the model's 4,512,
because a twiddle row of 18 entries takes three requests of eight lanes and a 6-point product takes a whole word.
Most of the rest of the gap to the table's figure is in pass 1, where the array is held without an operation
about 860 cycles a symbol (``make test T=idft_full_carrier_steady_walnut``, which splits these cycles by the
operation before them). About 680 of them follow the 5-point step and the UE's twiddle. They hold the panel
turns, during which the array has nothing to do for about 128 cycles beside the drain of the panel before, and
the waits of the 5-point step and the twiddle on the latency of each vector's results, with only four vectors in
the gather register. The 4-point step's 128 operations a panel of 16 vectors match the tile port's one read and
one write a cycle, and it leaves about 30 cycles a panel idle. The 3-point step is bound by its own 160 operations
a panel and leaves only about 15 idle, at the change to the next step.

Known limits
------------

* The unit misses the full-carrier target. Its phase 2 takes about 22% more than the model's, where the
  job's budget allows about 12% more (see "Measured").
* For M2 above 1 an LLR run is at most eight samples long (5,184 runs for the full carrier against the
  model's 54 runs of 16 a panel, which is 2,592), so the write DMA writes about twice as many LLR bursts as the
  model assumes.
* The deliberate test bug that lets the last step of a row run before its group is the one being collected is
  not caught (``idft_planted_bug_group_wait``, known to fail). With two pair slots a row of the next group
  reaches its last step only after the rows before it are done, so the wait it removes does not come up in any
  test we ran. The wait stays in the unit, because it is what keeps the count of a group's rows right if the
  order ever changes.
* The cancelled path assumes that smo_jobq sends the command of every TP UE of a failed job. Beside smo_jobq
  that was run for jobs of one and of two TP UEs (``top_tp_error_before*``, ``top_tp_error_scratch_read*``).
* The job tags of smo_idft and smo_sinr_tp are counted apart, one at each go and one at each configuration
  with TP records. A job that brought one and not the other would leave the tags of its slot out of step for
  good, and the next TP job of the slot would wait for its scalars forever. The unit checkers cannot see both
  counts, so only the top-level tests would show such a job.
* The unit meets 480 MHz after layout by only 6.2 ps at WC. Its busy flag to smo_seq has 0.15 T after the edge
  while the unit's own clock tree at WC is about 160 ps later than the BC latency that its port delays count
  (:doc:`../known_issues`, "Layout"). By synthesis it meets by the layout estimate (+3 ps) and misses by 435 ps
  under ideal clocks inside the twiddle generator.

Open risks
----------

* In the cycle model the margin is 6,764 cycles (2.8%). Phase 1 is 73% of the job, so each cycle per PRB above the model's 630 costs
  270.
* A twiddle step inherits the whitening's rounding by 15 bits, so an arithmetic that rounds twiddle products by
  another shift needs that shift added to the array's whitening output.
* The arithmetic specification must follow the plans of the table, with a rounding after every product and
  twiddle step. Every split of M = 3240 has a factor above 32, and a product of more than 32 points cannot run
  as one exact matrix product at a useful rate on this array: each group of eight outputs accumulates over more
  than four words, so its blocks do not fit the four weight registers and would be reloaded for every vector.
  Products of 17 to 32 points could run exactly with the registers reloaded for every output group of a panel,
  which the model does not use, because the weights of a pass would then no longer stay in the array.
