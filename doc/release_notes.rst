Release notes
=============

This tree: release 1.1 with its repairs
---------------------------------------

This tree carries repairs to release 1.1, with BUILD unchanged. Each has its row in :doc:`design_review` ("Review
of release 1.1") and its tests:

* A late TP scalar of a cut-short TP job can no longer reach the next TP job of its slot, because TP scalar items
  carry a job tag of their slot.
* A TP job whose group table fails on its second read completes FETCH_ERROR instead of hanging the block.
* A job stopped before its first PRB no longer leaves its whitening factors to the next job of its slot.
* A write stall during phase 2 no longer changes an intermediate-area beat before the write DMA takes it.
* The write DMA keeps a token unchanged while it offers it, under any AW stall.
* smo_rd_dma raises no read of a job once a bad beat of that job has come back.
* The unit port budgets of ``syn/smo.sdc`` add up across every join between units, with a window for each path
  through a unit, and the statistics handshake no longer runs through three units in one cycle. smo_jobq registers
  the array's busy flag before its PERF_ARRAY counter.
* smo_rd_dma keeps the UE contexts of its stored commands in an array of their own, within the flow's limit of
  4,096 bits for one flop array, so it synthesizes, and the whole top with it.
* smo_idft takes pipeline registers toward 480 MHz, and its tile write leaves registers. It keeps them without
  the cycles they cost: a step ends with its last result's write, and a pass-1 panel turns beside the drain of the
  one before.
* The mutants m104 and m108 of smo_idft, and m92 of the write DMA packer, are proved equivalent with eqy on
  scopes cut out of their units (:doc:`formal`), so ``make mutants`` passes.
* ``make pnr`` lays out every unit of both builds in one call and fails if any layout misses. The clock trees are
  built with their skew bounded to 40 ps and hold is repaired 20 ps past zero, for every unit alike, and each
  unit's port latency is that of its tree under the bound. On the tree before, smo_seq's hold repair gave up and
  smo_cmac of the precoder build missed hold at BC by 1.3 ps. Both now meet.
* smo_idft holds its banks behind one write each and gathers an operation's samples once, which takes it from
  75,032 to 47,629 um2, below the array's, and lets it route. Its twiddle generator and phase keeper have
  shorter paths, the data registers that leave it early in the cycle have no reset, and the magnitudes of late inputs
  are taken from registers. It has a port latency, and its layout meets, by 6.2 ps of setup at WC
  (:doc:`known_issues`, "Layout").
* smo_ldl's netlists and smo_idft's are proved equal to their RTL, smo_ldl's with its local reset stage cut out
  of the check and proved apart.

The figures of this tree that moved from release 1.1 are below. Every other figure of this tree is in the README
and :doc:`signoff`, and every miss in :doc:`known_issues`.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Figure
     - This tree
     - Measured by
   * - Full-carrier TP job, doorbell to interrupt (target 240,000 cycles)
     - 250,262 cycles, array busy 90.1% (missed), 249,876 in the precoder build
     - ``make test T=top_tp_full_carrier`` on 084e9f2
   * - Whole top, synthesized at 480 MHz, slow corner
     - -64 ps (uplink) and -67 ps (precoder build) by the layout estimate, -427 ps and -423 ps under ideal clocks
     - ``make synth``, ``make synth BUILD=precoder`` on c12b8fa
   * - SRAM, uplink / precoder build (limit 32 KiB, uplink)
     - 29.445 KiB / 33.445 KiB, release 1.0.1's and the five fakeregfile_32x46 (0.898 KiB) that smo_seq gained in
       release 1.1
     - ``make synth``, ``make synth BUILD=precoder`` on 084e9f2
   * - smo_idft, synthesized alone
     - 47,629 um2, +3 ps by the layout estimate, -435 ps under ideal clocks
     - ``make synth UNIT=smo_idft`` on 9e7f2bb
   * - Layout of every unit at both corners
     - met by every unit of both builds (:doc:`signoff`, "Sign-off of release 1.1")
     - ``make pnr`` on 16ced73, ``make pnr UNIT=smo_idft`` on c51e90e
   * - Line, branch and cover-bin coverage
     - 97.7%, 96.3%, 225 of 225 bins
     - ``make coverage`` in ``.ci/run`` on 71c2d85
   * - ``.ci/run`` on a clean clone, 8 cores
     - 2,643 s, every step passing, past the 40 minutes (:doc:`known_issues`)
     - ``make ci`` on 71c2d85

Release 1.1
-----------

Release 1.1 adds transform precoding (DFT-s-OFDM) to detection, in both builds. A job of type 2 may hold UEs sent
with transform precoding, each with one layer on one contiguous run of N PRBs (the 53 sizes ``2^a 3^b 5^c`` from 1
to 270) and QPSK to 256-QAM or pi/2-BPSK. Phase 1 equalizes the TP layer per subcarrier beside every other UE's
layers and writes its estimates to the UE's scratch area. Phase 2 follows the job's PRB stream and takes the
M-point IDFT of each data symbol on the array in two passes through memory, then demaps in the time domain with
the UE's own lambda and beta (:doc:`interface`, "Transform-precoded detection jobs", :doc:`arithmetic`,
"Transform precoding"). Jobs of type 0 and 1 run exactly as in release 1.0.1, whatever their reserved bytes hold.

* smo_idft is the new phase-2 unit: the pass planner with a constant table of the 53 plans, short IDFTs as
  matrix-vector products on the array, twiddle steps as the array's WHITEN product with a complex column operand,
  and a twiddle generator of adds and shifts (:doc:`units/idft`). It adds no multiplier and no SRAM.
* smo_jobq validates rules 21 to 25, reads the scratch entry with the UE table, lays out the scratch areas and
  sends one phase-2 command per TP UE after the job's end-of-job command. smo_rd_dma serves the scratch reads and
  holds every read of a later job until phase 2's last. smo_tile lends its buffers to smo_idft, smo_seq lends it
  the array, smo_ldl and smo_ssor form the TP row at the fixed scale 2^13, smo_sinr sums the per-PRB statistics
  and computes the UE's scalars and record, smo_demap writes the phase-1 words and demaps pi/2-BPSK, and
  smo_wr_dma writes the scratch and the time-domain LLRs.
* BUILD reads 0x00010100 in the uplink build and 0x00010101 in the precoder build (RELEASE_PATCH 0).

.. list-table::
   :header-rows: 1
   :widths: 16 12 36 36

   * - Register
     - Offset
     - Uplink build
     - Precoder build
   * - BUILD, release 1.1
     - 0x004
     - 0x00010100
     - 0x00010101

Release 1.1 was measured as below. Every top-level TP test passed in both builds, bit-exact with the model, but
the full-carrier cycle target. The detection and precoding figures were those of release 1.0.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Figure
     - Release 1.1
     - Measured by
   * - Full-carrier TP job, doorbell to interrupt (target 240,000 cycles)
     - 252,415 cycles, array busy 89.4% (missed)
     - ``make test T=top_tp_full_carrier``, recorded at f3d165c
   * - TP SINR against the double-precision reference, 0 to 30 dB, exact mode (target 0.25 dB)
     - reported within 0.0005 dB, delivered within 0.115 dB
     - ``make test T='model_case_tp_accuracy_*'``, recorded at 3c575ef
   * - smo_idft, synthesized alone
     - 73,177 um2, past the array's, and 2,345 ps short of 480 MHz by the layout estimate
     - ``make synth UNIT=smo_idft``, recorded at 6a0196b
   * - Synthesis of smo_rd_dma and of the whole top
     - stopped at smo_rd_dma's command store, a flop array over the flow's limit of 4,096 bits, so the SRAM and
       multipliers of release 1.1 were not measured
     - ``make synth``, ``make pnr UNIT=smo_rd_dma``
   * - Layout
     - met by every unit laid out again (smo_ldl +101.6 ps at WC, +157.6 ps in the precoder build), while smo_seq
       could not place its pins, and smo_idft and smo_rd_dma were not laid out
     - ``make pnr UNIT=<unit>`` on 2bfc5d7 and f10eb50
   * - Routed netlists equal to their RTL
     - proved for smo_ssor, smo_sinr, smo_demap, smo_jobq, smo_wr_dma and smo_tile, and smo_ldl's checks gave no
       answer
     - ``make pnr UNIT=<unit>`` on 2bfc5d7 and f10eb50
   * - Line, branch and cover-bin coverage
     - 97.7%, 96.6%, 225 of 225 bins
     - ``make coverage`` in ``.ci/run`` on e8c6c07
   * - ``.ci/run`` on a clean clone, 8 cores
     - 2,486 s, over the 40 minutes: 717 tests passed and 48 known to fail, mutants 85 passed (74 killed,
       11 proved equivalent, 2 waived)
     - ``make ci`` on e8c6c07

Release 1.0.1
-------------

Release 1.0.1 fixes faults found in release 1.0 and adds no feature. Jobs run as in 1.0 except where a fix below
changes an output, and every fix has its row in :doc:`design_review` and its test or run.

* smo_ldl is laid out on the configuration every other unit uses and meets setup and hold at both corners. Its
  register file is banked by the lane that reads it, so no lane reads the whole file, its reset is released from a
  local stage behind the block's synchronizer, and its Gram input is registered before the conversion
  (:doc:`ldl`, :doc:`units/ldl`). The factorization unit leaves reset one cycle after the other units, which
  changes nothing at the block's ports (:doc:`interface`).
* lambda is capped per modulation in exact and SSOR mode, so that x and beta scale together and a saturated x
  keeps every LLR's sign. At a high SINR with a large ``llr_scale`` release 1.0 wrote LLRs at +-127 with the wrong
  sign (:doc:`arithmetic`).
* BUILD gains RELEASE_PATCH in bits 31:24, which reads 1.
* Every testbench's verdict follows every error it saw, a bound checker's assertion included. The sequencer's
  checker ends a dropped Gram pass where the engine does, so ``seq_release_wait_passes_lime`` passes.
* ``make ci`` runs its six steps side by side, the tests longest first.

The specification, the models and the phase-2 plan of transform precoding were in release 1.0.1, but its RTL was
not, so release 1.0.1 completes a job of type 2 with DESC_ERROR and detail 17 as release 1.0 does.

.. list-table::
   :header-rows: 1
   :widths: 16 12 36 36

   * - Register
     - Offset
     - Uplink build
     - Precoder build
   * - BUILD, release 1.0.1
     - 0x004
     - 0x01010000
     - 0x01010001

Release 1.0.1 was measured as below. The other figures were those of release 1.0.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Figure
     - Release 1.0.1
     - Measured by
   * - smo_ldl, synthesized alone, uplink / precoder build
     - 21,913 / 22,154 um2
     - ``make synth UNIT=smo_ldl`` (``BUILD=precoder``)
   * - smo_ldl, layout at 480 MHz
     - setup at WC +150.6 ps, hold at BC +6.8 ps, core 43,729 um2 (less than half of the array's), and in the precoder build
       +141.4 ps and +5.5 ps, core 44,261 um2, both routed with no DRC or antenna violation
     - ``make pnr UNIT=smo_ldl`` (``BUILD=precoder``), configurations 6a34061 and e6be44e
   * - smo_ldl's netlists equal to their RTL
     - no answer (exit 2) from every check, no difference found
     - ``make eq UNIT=smo_ldl``, ``make pnr-eq UNIT=smo_ldl``
   * - SRAM of the uplink build (limit 32 KiB)
     - 28.547 KiB
     - ``make synth`` on cb48699
   * - ``.ci/run`` on a clean clone, 8 cores shared with a layout and a check of smo_ldl
     - 1,763 s: 530 tests passed and 45 known to fail, mutants 62 passed
     - ``make ci`` on 7e403dc

Release 1.0
-----------

Release 1.0 is the soft-output MMSE MIMO detector for a 32-port, 8-layer 5G NR uplink, built from one top,
``smo_top``, in two builds. The uplink build (``PRECODER = 0``) detects in exact mode and in SSOR mode. The
precoder build (``PRECODER = 1``) adds a reciprocity-based RZF downlink precoder on the same complex-MAC array
and factorization unit, and runs detection and precoding jobs from one descriptor ring. The block is specified by
:doc:`interface` with :doc:`arithmetic`, :doc:`ldl`, :doc:`ssor` and :doc:`precoder`, and software uses
``sw/include/smo_regs.h``.

Telling the build
~~~~~~~~~~~~~~~~~

The ID register identifies the block, and BUILD gives the release and the build. BUILD holds RELEASE_MAJOR in bits
23:16 and RELEASE_MINOR in bits 15:8, and its bit 0 is set in the precoder build. The header names the fields
``SMO_BUILD_MAJOR``, ``SMO_BUILD_MINOR`` and ``SMO_BUILD_PRECODER``, and the release ``SMO_RELEASE_MAJOR`` and
``SMO_RELEASE_MINOR``.

.. list-table::
   :header-rows: 1
   :widths: 16 12 36 36

   * - Register
     - Offset
     - Uplink build
     - Precoder build
   * - ID
     - 0x000
     - 0x534D4F01
     - 0x534D4F01
   * - BUILD
     - 0x004
     - 0x00010000
     - 0x00010001

The uplink build completes a precoding job UNSUPPORTED with detail 1, so a driver should read BUILD bit 0 before
it queues one.

Contents
~~~~~~~~

Both builds contain:

* exact-mode MMSE detection per PRB, with noise whitening, the LDL^H factorization of G + I in binary32 and any
  layer count from 1 to 8
* QPSK to 256-QAM per layer, mixed in one PRB, with max-log LLRs saturated to 8 bits and written in NR codeword
  order per UE
* SSOR mode for short jobs, with one to four sweeps, sharing the two job slots with exact jobs
* per-column shifts and per-row exponents of the weights, and a noise floor at 2^-6 of the median port's, so a
  layer far below the others or a dead port costs the rest no precision
* per-layer SINR and EVM report records, the completion ring and a level interrupt
* up to 64 PRB groups, 32 UEs and 64 UE layers per job, two job slots, and read and write errors confined to
  their own job

The precoder build adds RZF precoding per PRB, with each layer's column normalized to unit power, written as a
32-port output grid.

The RTL of each build is listed in ``rtl/smo_uplink.f`` and ``rtl/smo_precoder.f``, and the simulation models of
the SRAM macros in ``rtl/macros/macros.f``. The build lists also hold the bound checkers (the files
ending in ``_chk.sv``), which synthesis leaves out.

Measured figures
~~~~~~~~~~~~~~~~

The figures below were measured on release 1.0, with the requirement beside each one. This tree's figures are in
:doc:`signoff`.

.. list-table::
   :header-rows: 1
   :widths: 32 18 24 26

   * - Figure
     - Requirement
     - Measured
     - Measured by
   * - Full-slot detection job, one 8-layer UE, 256-QAM, doorbell to interrupt
     - at most 220,000 cycles
     - 200,059 cycles
     - ``make test T=top_full_slot_one_ue``
   * - The same job as eight 1-layer UEs
     - at most 220,000 cycles
     - 210,723 cycles
     - ``make test T=top_full_slot_eight_ues``
   * - Array busy during the full-slot job
     - at least 65%
     - 96.6% (one UE), 91.7% (eight UEs)
     - the same two tests
   * - Reported per-layer SINR against double-precision MMSE, 0 to 30 dB, i.i.d. and rho 0.7
     - within 0.25 dB
     - within 0.0005 dB
     - ``make test T='top_case_accuracy_*'``
   * - Effective SINR of QPSK layers from the LLRs, both channel models
     - within 0.25 dB
     - within 0.082 dB
     - ``make test T='top_case_effective_sinr_*'``
   * - Eight layers of one PRB spread over 0 to 30 dB, SINR the weights deliver
     - within 0.25 dB
     - 0.001 dB (i.i.d.), 0.002 dB (rho 0.7)
     - ``make test T='top_case_layer_spread_*0to30db'``
   * - A dead port beside 31 ports, delivered SINR, exact and SSOR
     - within 0.25 dB
     - worst 0.109 dB
     - ``make test T=gen_noise_floor_dead_port``
   * - SSOR with two sweeps, per-layer SINR against double-precision MMSE
     - within 1 dB of exact mode
     - within 0.023 dB of MMSE
     - ``make test T='top_case_ssor_accuracy_*'``
   * - SSOR against exact mode, 273 PRBs, 2 data symbols
     - SSOR not slower than exact
     - 393,936 against 171,572 cycles (missed)
     - ``make test T=top_ssor_speed_2sym``
   * - smo_ssor state
     - at most 6 KiB of flops
     - 39,982 bits by the RTL count
     - ``make synth UNIT=smo_ssor``
   * - smo_ssor area
     - at most half of smo_cmac's (24,938 um2)
     - 27,931 um2 (missed)
     - ``make synth UNIT=smo_ssor``
   * - Full-slot precoding job, 273 PRBs, one 8-layer group, 14 symbols
     - at most 240,000 cycles
     - 230,969 cycles
     - ``make test T=top_precoder_full_slot``
   * - The same job as eight 1-layer UEs
     - at most 240,000 cycles
     - 231,881 cycles
     - ``make test T=top_precoder_full_slot_eight_ues``
   * - Precoding, per-layer SINR at each UE against double-precision RZF, 0 to 30 dB, i.i.d. and rho 0.7
     - within 0.25 dB
     - within 0.0053 dB
     - ``make test T='top_case_precoder_accuracy_*'``
   * - SRAM of the uplink build
     - at most 32 KiB
     - 28.547 KiB
     - ``make synth``
   * - Real 16x16 multipliers in the array
     - exactly 256
     - 256
     - ``make synth``
   * - Multipliers of the precoder build
     - equal to the uplink build's
     - equal
     - ``make synth BUILD=precoder``
   * - Line, branch and functional coverage
     - 90% each, and every cover bin
     - 97.5% of lines, 95.8% of branches, 187 of 187 bins
     - ``make coverage``
   * - Layout of each unit at 480 MHz, setup and hold at both corners, no router DRC or antenna violation
     - no negative slack, no violation
     - met by every unit of both builds but smo_ldl, which routes with no violation and holds, but misses setup at
       WC by 117.7 ps (uplink) and 33.5 ps (precoder build) after two attempts
     - ``make pnr UNIT=<unit>`` (``BUILD=precoder``)
   * - Routed netlist of each unit equal to its RTL
     - every unit proved
     - proved for every routed unit, smo_ldl of the precoder build on a second run after its first check gave no
       answer. A check of that netlist from a reset held for two cycles gave no answer and is not counted
     - ``make pnr UNIT=<unit>``, ``make pnr-eq UNIT=smo_ldl BUILD=precoder``
   * - Synthesized netlist of each unit equal to its RTL
     - every unit proved
     - proved for every unit, in both builds where the unit differs. The whole top gave no answer
     - ``make eq UNIT=<unit>`` (``BUILD=precoder``)

What 1.0 does not meet
~~~~~~~~~~~~~~~~~~~~~~

The layout was not signed off, because smo_ldl missed setup at the slow corner in both builds. The failing tests
were marked ``expect=known-fail`` and counted apart. Release 1.0 missed or left open:

* SSOR speed: SSOR mode is slower than exact mode, an exact job behind an SSOR job waits for all of it, and
  smo_ssor is above its area limit (table above).
* Cases outside the specified conditions: a layer 60 dB below the others, a rank-deficient three-layer channel
  under SSOR, a clipped full-scale port beside a zero port, a quiet port under SSOR, and a precoding alpha far below
  1 given to smo_ldl alone.
* One sequencer unit case, in which smo_seq's checker and the engine disagreed on when a dropped Gram pass ends.
* Precision: a port 20 dB or more quieter in noise than the rest, and layers spread over more than 40 dB, cost
  exact mode more than 0.25 dB.
* Timing: both tops missed 480 MHz under ideal clocks after synthesis and met it by the synthesis layout estimate.
* Sign-off steps: no layout of the wiring between units, no KLayout DRC or LVS, and no routed netlist of the top.
