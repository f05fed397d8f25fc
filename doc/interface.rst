Sotkamo-MIMO interface specification
====================================

Sotkamo-MIMO is driven through memory. Software writes 64-byte job descriptors into a ring, writes the new ring
tail to a doorbell register, and the block fetches each descriptor, reads the tables, channel estimates and IQ
samples it names, and writes 8-bit LLRs, per-layer reports and a completion entry back to memory. This document
gives everything that can be seen at the block's ports: signals, registers, memory formats, arithmetic results,
ordering and errors. The arithmetic itself is specified in :doc:`arithmetic`, which is part of this specification,
and the weight formation of SSOR jobs in :doc:`ssor`, which is part of it too.

Ports
-----

The top module is ``smo_top``. Parameter ``PRECODER`` selects the build: 0 is the uplink detector, 1 adds the
downlink precoder.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - The only clock, 480 MHz
   * - ``rst_n``
     - in
     - 1
     - Active-low reset, asserted asynchronously, released through a two-flop synchronizer inside the block
   * - ``s_axil_*``
     - sub
     - 12 / 32
     - AXI4-Lite subordinate for the registers: ``awvalid awready awaddr awprot wvalid wready wdata wstrb
       bvalid bready bresp arvalid arready araddr arprot rvalid rready rdata rresp``
   * - ``m_axi_ar*``, ``m_axi_r*``
     - mgr
     - 48 / 512
     - AXI4 read channels: ``arvalid arready arid[4:0] araddr[47:0] arlen arsize arburst arlock arcache arprot
       arqos rvalid rready rid rdata rresp rlast``
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - mgr
     - 48 / 512
     - AXI4 write channels: ``awvalid awready awid[4:0] awaddr[47:0] awlen awsize awburst awlock awcache awprot
       awqos wvalid wready wdata wstrb[63:0] wlast bvalid bready bid bresp``
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``OR(IRQ_STATUS & IRQ_ENABLE)``

Register port
~~~~~~~~~~~~~

The register port accepts one write and one read per cycle. Address bits 1:0 are not decoded. AW and W may arrive in
either order or together, and B is returned once both have been taken. A register write takes effect at the first
clock edge after both its AW and W have been transferred, or later while two write responses wait for BREADY. WSTRB
is ignored, so every write writes the whole 32-bit register. An access to an offset not in the register table
returns SLVERR. A read of it returns 0 and a write has no effect. A read and a write that reach the same register in
the same cycle are ordered write-after-read: the read returns the value before the write. Reads and writes on
separate channels are otherwise unordered with respect to each other, as AXI4-Lite allows.

Memory port
~~~~~~~~~~~

Every burst is INCR with 64-byte beats (``AxSIZE = 6``), ``AxCACHE = 0011``, ``AxPROT = 000``, ``AxLOCK = 0`` and
``AxQOS = 0``, and no burst crosses a 4 KiB boundary.

Reads use IDs 0 to 31 with at most one burst outstanding per ID, so at most 32 reads are outstanding. A read burst
is at most 24 beats. Responses of different IDs may return in any order and their R beats may interleave. A beat
with ``rresp`` SLVERR or DECERR is a read error of that beat.

Writes all use ID 0, so their responses return in order. Up to 128 write bursts are outstanding. A write burst is
at most 16 beats, W beats follow AW order, and ``wstrb`` marks exactly the bytes the block writes. AWADDR is
the first byte the burst writes, so it may be unaligned, and the first beat is then strobed from that byte on. A write response
of SLVERR or DECERR is a write error.

Reset
~~~~~

There is one clock domain and one reset, so a reset always resets the whole block. While ``rst_n`` is low, and for
three rising edges of ``clk`` after it rises, every ready and valid output of both AXI ports and ``irq`` are low
and no transfer is accepted. The first transfer can be accepted at the fourth rising edge after ``rst_n`` rises.
After reset every register holds its reset value, both rings are empty and no job is held.

Inside the block the factorization unit (smo_ldl) leaves reset one rising edge after the other units, because it
takes its release from a register of its own behind the synchronizer. Its ready outputs stay low until then, so
it can first take a job configuration, a Gram entry or a scalar request at the fourth rising edge after ``rst_n``
rises. Nothing changes at the ports of the block. The first transfer is still accepted at the fourth rising edge,
and no job can reach smo_ldl that early, because its configuration follows a doorbell write and the fetch of its
descriptor from memory.

An AXI manager cannot abandon transactions, so the block must be reset together with the memory fabric it talks
to, or once ``STATUS.IDLE`` is set. Software reaches idle by clearing ``CTRL.ENABLE`` and waiting for the jobs
already fetched to complete. A reset with transactions in flight leaves those transactions to the fabric's reset.

Registers
---------

All registers are 32 bits wide. Reserved bits read as 0 and ignore writes, and a write to a read-only register
is ignored and answered OKAY. A DESC_SIZE or CPL_SIZE value above 12 is stored as 12. BUILD gives the release of
the block in RELEASE_MAJOR, RELEASE_MINOR and RELEASE_PATCH, which read 1, 1 and 0 for release 1.1.0, so the
uplink build reads 0x00010100 and the precoder build 0x00010101.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 12 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x534D4F01
     - Block identifier and version
   * - 0x004
     - BUILD
     - RO
     - 0x00010100 + PRECODER
     - bit 0 PRECODER: precoder present; bits 15:8 RELEASE_MINOR; bits 23:16 RELEASE_MAJOR; bits 31:24
       RELEASE_PATCH
   * - 0x008
     - CTRL
     - RW
     - 0
     - bit 0 ENABLE: descriptors are fetched while set
   * - 0x00C
     - STATUS
     - RO
     - 0x1
     - bit 0 IDLE: no job held and no transaction outstanding; bit 1 HALTED; bits 3:2 number of jobs held (0 to 2).
       A job is held from its descriptor fetch until its completion entry is acknowledged, whatever its status,
       refused jobs included.
   * - 0x010
     - DESC_BASE_LO
     - RW
     - 0
     - Descriptor ring base, address bits 31:6 (bits 5:0 read 0)
   * - 0x014
     - DESC_BASE_HI
     - RW
     - 0
     - bits 15:0: address bits 47:32
   * - 0x018
     - DESC_SIZE
     - RW
     - 0
     - bits 3:0: log2 of the number of descriptor entries, 0 to 12
   * - 0x01C
     - DESC_TAIL
     - RW
     - 0
     - bits 11:0 tail index, bit 16 wrap. A write is the doorbell.
   * - 0x020
     - DESC_HEAD
     - RO
     - 0
     - bits 11:0 index of the next descriptor the block fetches, bit 16 wrap
   * - 0x030
     - CPL_BASE_LO
     - RW
     - 0
     - Completion ring base, address bits 31:6
   * - 0x034
     - CPL_BASE_HI
     - RW
     - 0
     - bits 15:0: address bits 47:32
   * - 0x038
     - CPL_SIZE
     - RW
     - 0
     - bits 3:0: log2 of the number of completion entries, 0 to 12
   * - 0x03C
     - CPL_TAIL
     - RO
     - 0
     - bits 11:0 index of the next entry the block writes, bit 16 wrap
   * - 0x040
     - CPL_HEAD
     - RW
     - 0
     - bits 11:0 index of the next entry software reads, bit 16 wrap
   * - 0x050
     - IRQ_STATUS
     - RO
     - 0
     - bit 0 DONE, bit 1 JOB_ERROR, bit 2 RING_ERROR, bit 3 FATAL
   * - 0x054
     - IRQ_ENABLE
     - RW
     - 0
     - Enable of each IRQ_STATUS bit
   * - 0x058
     - IRQ_CLEAR
     - WO
     - n/a
     - Writing 1 to a bit clears that IRQ_STATUS bit; reads return 0
   * - 0x060
     - ERR_LOG
     - RW
     - 0
     - bits 7:0 status, 15:8 detail, 28:16 descriptor index with its wrap bit in bit 28, bit 31 valid. Any write
       clears it.
   * - 0x070
     - PERF_BUSY
     - RO
     - 0
     - Cycles in which at least one job was held (as STATUS counts jobs held), wrapping
   * - 0x074
     - PERF_ARRAY
     - RO
     - 0
     - Cycles in which the complex-MAC array issued a multiply, wrapping
   * - 0x078
     - PERF_CTRL
     - WO
     - n/a
     - Writing 1 to bit 0 clears both performance counters; reads return 0

Rings
~~~~~

Both rings hold ``N = 2^SIZE`` entries of 64 bytes at a 64-byte-aligned base. A ring pointer is an index below N
with a wrap bit that toggles each time the index wraps. Taking ``{wrap, index}`` as a number modulo 2N, the
occupancy is ``(tail - head) mod 2N``. The ring is empty when head equals tail and full when the indices are equal
and the wrap bits differ.

The ring registers (DESC_BASE_LO, DESC_BASE_HI, DESC_SIZE, CPL_BASE_LO, CPL_BASE_HI, CPL_SIZE) take a write only
while ``CTRL.ENABLE`` is clear and ``STATUS.IDLE`` is set. At any other time the write is ignored and still answered
OKAY. A write to DESC_SIZE that is taken also sets DESC_HEAD and DESC_TAIL to zero, and one to CPL_SIZE sets
CPL_HEAD and CPL_TAIL to zero.

A doorbell (a write to DESC_TAIL) is accepted when the index bits at and above DESC_SIZE are zero and the occupancy
from DESC_HEAD to the new tail is at least the current occupancy and at most N. The tail therefore never moves
backwards and never passes the ring size. Writing the current tail again is accepted and changes nothing. Any other
doorbell is ignored and sets ``IRQ_STATUS.RING_ERROR``. Doorbells are accepted whatever ``CTRL.ENABLE`` is. Software
must write a descriptor before the doorbell that covers it, and the block may read any descriptor between head
and tail as soon as the doorbell is accepted. A doorbell written while the block is reading the ring only extends
the range it reads.

A write to CPL_HEAD is accepted under the same rule against CPL_TAIL (the occupancy from the new head to CPL_TAIL
must not exceed the current one), and otherwise ignored with ``RING_ERROR`` set.

Interrupt
~~~~~~~~~

``IRQ_STATUS.DONE`` is set each time a completion entry has been written and acknowledged, and ``JOB_ERROR`` as well
when that entry's status is not OK. ``RING_ERROR`` marks a rejected doorbell or CPL_HEAD write. ``FATAL`` marks a
completion write that failed. When a cause arises in the same cycle as a write to IRQ_CLEAR for the same bit, the
bit stays set. CPL_TAIL, IRQ_STATUS and ERR_LOG take a completion at the first clock edge after the B transfer of
its entry's write. ``irq`` is a level and stays high while any enabled status bit is set. It is registered, so it
follows IRQ_STATUS and IRQ_ENABLE one cycle later.

``ERR_LOG`` records the first job since it was last cleared whose completion status is not OK.

Memory formats
--------------

Memory is little-endian. Base addresses use bits 47:0. Bits 63:48 of every 64-bit address field and bits 5:0 of
every base address are ignored. Samples are int16 I followed by int16 Q.

Descriptor
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 64

   * - Offset
     - Field
     - Type
     - Meaning
   * - 0x00
     - iq_base
     - u64
     - IQ grid, detection jobs; downlink layer symbols, precoding jobs
   * - 0x08
     - chan_base
     - u64
     - Channel estimates
   * - 0x10
     - noise_base
     - u64
     - Noise table, detection jobs. Precoding jobs: bits 31:0 alpha as binary32, bits 35:32 output shift
   * - 0x18
     - group_base
     - u64
     - PRB group table
   * - 0x20
     - ue_base
     - u64
     - UE table
   * - 0x28
     - report_base
     - u64
     - Report records, detection jobs; downlink output grid, precoding jobs
   * - 0x30
     - iq_stride
     - u32
     - Bytes from one OFDM symbol of the IQ grid (or of the layer symbols of a precoding job) to the next; bits 5:0
       ignored
   * - 0x34
     - port_mask
     - u32
     - Bit p enables receive port p
   * - 0x38
     - symbol_mask
     - u16
     - Bit l set: OFDM symbol l (0 to 13) carries data; bits 15:14 ignored
   * - 0x3A
     - n_groups
     - u8
     - Number of PRB groups, 1 to 64
   * - 0x3B
     - n_ues
     - u8
     - Number of UEs, 1 to 32
   * - 0x3C
     - mode
     - u8
     - bits 1:0 job type (0 detection, 1 precoding, 2 detection with transform precoding), bit 2 SSOR, bits 6:4
       SSOR sweeps (1 to 4); bits 3 and 7 ignored
   * - 0x3D
     - omega
     - u8
     - SSOR relaxation factor, value/128 (1 to 255, so the factor lies in (0, 2))
   * - 0x3E
     - llr_scale
     - u16
     - Q8.8, LLR LSBs per nat. Precoding jobs: grid_stride, the bytes from one OFDM symbol of the output grid to
       the next in units of 64

Tables and data
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Object
     - Layout
   * - Group entry, 16 B
     - 0x0 first_prb u16, 0x2 prb_count u16, 0x4 n_ue u8, 0x5 to 0x7 reserved, 0x8 to 0xF ue[0..7] u8 (UE
       indices). Entry g is at ``group_base + 16g``.
   * - UE entry, 16 B
     - 0x0 llr_base u64, 0x8 prb_total u16, 0xA n_layers u8, 0xB tp u8, 0xC qm u32 where bits 4v+3:4v hold
       Qm of layer v (2 QPSK, 4 16-QAM, 6 64-QAM, 8 256-QAM, and 1 pi/2-BPSK in TP jobs). Entry u is at
       ``ue_base + 16u``. Only TP jobs read ``tp``, and every other job type treats it as reserved.
   * - Noise table, 128 B
     - 32 u32 values, port p at ``noise_base + 4p``, noise variance in IQ LSB squared
   * - Channel estimates
     - Sample of port p, layer slot j, PRB n at ``chan_base + 1024n + 128j + 4p``
   * - IQ grid
     - Sample of port p, subcarrier k of PRB n, OFDM symbol l at ``iq_base + l*iq_stride + 128(12n + k) + 4p``
   * - Layer symbols
     - Precoding jobs. Symbol of layer slot j, subcarrier k of PRB n, OFDM symbol l at
       ``iq_base + l*iq_stride + 32(12n + k) + 4j``, eight slots (32 B) per subcarrier
   * - Output grid
     - Precoding jobs. Sample of port p, subcarrier k of PRB n, OFDM symbol l at
       ``report_base + 64*l*grid_stride + 128(12n + k) + 4p``
   * - Report record, 16 B
     - Record r at ``report_base + 16r``: 0x0 sinr binary32, 0x4 mse binary32, 0x8 re_count u32, 0xC prb_count u32
   * - Completion entry, 64 B
     - 0x0 status u8, 0x1 detail u8, 0x2 descriptor index u16 (bits 11:0 index, bit 12 wrap), 0x4 cycles u32,
       0x8 llr_bytes u32, 0xC report_count u32, 0x10 to 0x3F zero

A group's layers are its UEs' layers, taken in the order the group lists its UEs and within a UE in layer order. A
group with L layers uses channel layer slots 0 to L-1 in that order. The sum of layers over a group's UEs is at
most 8. Modulation belongs to the UE, so a UE has the same modulation per layer in every group it appears in.

A disabled port (port_mask bit clear) takes no part in the job. An enabled port whose noise variance is 0 is treated
as having variance 1. The enabled ports' variances are then floored once per job at about 2^-6 of their lower
median (in powers of four, :doc:`ldl`), so a dead port with a zero estimate cannot cost the other ports precision.
A port above the median keeps its own variance. The reported SINR of a job with a floored port is that of the
floored variances.

Report records follow UE order and layer order: the record of layer v of UE u is ``r = (n_layers of UEs 0 to u-1)
+ v``. ``sinr`` is the mean over the layer's non-erased PRBs of the linear SINR the block computed for that PRB
(0 when there is none) and ``prb_count`` the number of those PRBs. ``mse`` is the mean squared error per resource
element relative to unit symbol energy, measured against the hard decision over the layer's REs that are not
erased and have a nonzero ``beta`` (0 when there is none), and ``re_count`` the number of those REs. A layer whose
channel column is zero on every enabled port is kept with ``beta`` 0 and a SINR near 0, so it counts in ``sinr``
and ``prb_count`` but gives no EVM sample. :doc:`arithmetic` gives the exact computation.

The completion entry's ``cycles`` field counts clock cycles from the cycle the block requested the descriptor read
to the cycle it requested the completion write. Both are counted between the block's internal requests, so it can
differ from the AR and AW handshakes by the time either request waits inside the block. ``llr_bytes`` counts the
LLR bytes the block issued, including those of bursts answered with an error, and ``report_count`` the report
records written.

LLR order
~~~~~~~~~

The LLRs of UE u go to its own buffer at llr_base in the order of NR layer mapping and frequency-first resource
mapping, so that the buffer is the UE's codeword ready for the decoder. Let ``N_u = 12 * prb_total`` be the UE's
allocated subcarriers and ``B_u`` the sum of Qm over its layers. For data symbol l (the count of data symbols before
it in symbol_mask), allocation subcarrier k (the UE's PRBs in ascending order, 12 subcarriers each) and layer v, the
Qm LLRs of that resource element and layer are the bytes starting at

``llr_base + (l * N_u + k) * B_u + sum of Qm(v') for v' < v``

in the bit order b(0) to b(Qm-1) of TS 38.211 section 5.1. One (UE, PRB, data symbol) is a contiguous run of
``12 * B_u`` bytes, and the runs of neighbouring PRBs of the same UE and data symbol abut. Each byte of
``prb_total * 12 * n_data_symbols * B_u`` is written exactly once and no other byte of the buffer is written.

A UE of five to eight layers gets one stream over all its layers in this order. It is not split into the two
codewords of TS 38.211.

An LLR is a signed 8-bit value from -127 to 127, and -128 is never written. A positive value means bit 0 is more
likely.

Jobs
----

Normal operation
~~~~~~~~~~~~~~~~

While ``CTRL.ENABLE`` is set, ``HALTED`` is clear and a job slot is free, the block fetches the descriptor at
DESC_HEAD and then advances DESC_HEAD. There are two job slots, so the next job's descriptor and tables are read
while the current job is in the datapath. Jobs take the slots alternately, starting with slot 0 after reset.

An exact job and an SSOR job may hold the two slots together. The weights of every PRB of one mode are formed
before the first PRB of the other mode starts its weight formation, so a job of either mode sees the same results
as if it ran alone. Only the timing shows the change of mode.

For each job the block reads, in this order, the descriptor, the UE table (``ceil(n_ues/4)`` beats), the group table
(``ceil(n_groups/4)`` beats, a validation pass that keeps nothing) and, for detection jobs that passed validation,
the noise table (2 beats). It then works through the groups in table order, the PRBs of each group in ascending
order and, for each PRB, its data symbols in ascending order. It reads each group table beat a second time while it
generates that work, so software must leave the group table unchanged until the job completes. The UE table, the
noise table and the descriptor may be reused once the job's last PRB has been read, which software cannot observe,
so in practice they too stay unchanged until completion.

The per-PRB processing, which PRB's weights are formed when, and which reads are in flight at a time, are not
visible at the ports except through timing and the order of reads. The channel estimates of a PRB are read before
the IQ samples of the PRB before it.

Writes of different (UE, PRB, data symbol) runs may be issued in any order. Runs of neighbouring PRBs can share a
beat. Each run is written by its own bursts with only its own bytes strobed, so the result is the same in any
order. Every run is split at each 4 KiB boundary it crosses.

A detection job writes its report records once its last LLR has been computed. Their bursts may go out before,
among or after the job's LLR bursts. They are 64-byte beats holding four records each, with only the job's records
strobed. Reports are written by every detection job that completes
with OK, READ_ERROR after its noise table was read, or WRITE_ERROR. A job that completes with any other status,
or whose noise read failed, writes no report and its completion entry has ``report_count`` 0.

A job completes when all of its LLR and report writes have their responses and every job before it in the ring has
completed. Then the block writes its completion entry at CPL_TAIL. When that write's response is OKAY, CPL_TAIL
advances and IRQ_STATUS is updated. Jobs therefore complete in ring order. If the completion ring is full the block
waits, holding the job, until software advances CPL_HEAD, and the datapath then backs up behind it.

Clearing ``CTRL.ENABLE`` stops the fetching of new descriptors. Jobs already fetched run to completion. A
descriptor read that the block requested before the clear took effect still goes out, and its job runs. A register
write during a job changes only what the register table says it changes: ring registers ignore writes while the
block is enabled or busy, doorbells extend the work, and IRQ and ERR_LOG writes take effect at once.

Validation
~~~~~~~~~~

A detection job is checked before any of its data is read. The descriptor is checked first, then the UE table, then
the group table entry by entry, and last the UE PRB totals. When a check fails, the job reads nothing more, writes
no LLR and no report, and completes with status DESC_ERROR and the rule number below as its detail. When several
rules fail within one of those four steps, any of them may be reported.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Detail
     - Rule that failed
   * - 1
     - n_groups is 0 or more than 64
   * - 2
     - n_ues is 0 or more than 32
   * - 14
     - SSOR mode with omega 0 (1 to 255 give a factor in (0, 2))
   * - 15
     - SSOR mode with sweeps 0 or more than 4
   * - 16
     - no data symbol: ``symbol_mask[13:0]`` is zero
   * - 17
     - job type 3, and job type 2 in releases before 1.1
   * - 18
     - precoding job whose alpha is not a binary32 from 1 to below 2^64 (sign set, or exponent field below 127 or
       above 190, which takes in zero, subnormal, infinite and NaN values)
   * - 19
     - precoding job with the SSOR bit set
   * - 10
     - a UE with n_layers 0 or more than 8
   * - 11
     - a layer below n_layers whose Qm is not 2, 4, 6 or 8
   * - 13
     - more than 64 layers over all UEs
   * - 3
     - a group with prb_count 0
   * - 4
     - a group with n_ue 0 or more than 8
   * - 5
     - a group whose first_prb is below the previous group's first_prb + prb_count (not ascending, or overlapping)
   * - 6
     - a group whose first_prb + prb_count exceeds 273
   * - 7
     - a UE index at or above n_ues
   * - 8
     - a UE listed twice in one group
   * - 9
     - a group whose UEs have more than 8 layers together
   * - 12
     - a UE whose prb_total differs from the sum of prb_count over the groups that list it
   * - 20
     - precoding job with more than one symbol in its mask whose ``64 * grid_stride`` is below
       ``1536 * (first_prb + prb_count)`` of its last group

Reserved fields are not checked. A precoding job in a build without the precoder unit completes with status
UNSUPPORTED and detail 1, after the descriptor read and without reading tables. In that build a precoding job with
the SSOR bit set also reports detail 1 (the precoder build rejects it with rule 19). SSOR mode is built in both
builds, so an SSOR detection job never completes UNSUPPORTED. The descriptor rules (1, 2 and 14 to 17) are checked
first, so a descriptor that breaks one of them completes with DESC_ERROR instead.

Completion status
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - The job ran and every write was acknowledged OKAY
   * - 1
     - DESC_ERROR
     - Validation failed; detail is the rule
   * - 2
     - FETCH_ERROR
     - A read of the descriptor, UE table or group table (either pass) returned an error
   * - 3
     - READ_ERROR
     - A read of the noise table, channel estimates, IQ samples, layer symbols or scratch area returned an error
   * - 4
     - WRITE_ERROR
     - An LLR, report, grid or scratch write returned an error
   * - 5
     - UNSUPPORTED
     - The build lacks the unit for the job; detail 1 precoding (detail 2 is no longer used)

When several apply, the status is the first in the order DESC_ERROR, UNSUPPORTED, FETCH_ERROR, READ_ERROR,
WRITE_ERROR. The detail is 0 for every status but DESC_ERROR and UNSUPPORTED.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Outcome
   * - Descriptor or table fails validation
     - DESC_ERROR; no noise, channel or IQ read; no LLR or report written
   * - Read error on the UE table
     - FETCH_ERROR. The group table may still be read, and no noise, channel or IQ read follows; no LLR or report
       written
   * - Read error on the descriptor or the group table
     - FETCH_ERROR. If it hits the group table during the second pass, the job's work stops there; LLRs already
       issued are written and no report is written
   * - Read error on the noise table
     - READ_ERROR; no channel or IQ read, no LLR or report written
   * - Read error on channel or IQ data
     - The job's data from the failing beat on, in the order the block requested it, is dropped. No further read is
       issued for the job. From the cycle in which the failing beat is taken no AR of the job is raised, and an AR
       raised before it completes. Reads in flight drain, writes already issued complete, reports are written, and the job
       completes with READ_ERROR. Bytes of the LLR buffer that are written hold the values they would have had
       without the error; which bytes are written is not specified. The next job is unaffected.
   * - Write error on an LLR or report write
     - The job runs to its end and completes with WRITE_ERROR
   * - Write error on a completion entry
     - Fatal: HALTED and FATAL are set, no further descriptor is fetched, every job in flight finishes its datapath
       and writes and is then dropped without a completion entry, and CPL_TAIL stops. STATUS.IDLE sets once they
       are done. Only a reset clears HALTED
   * - Doorbell or CPL_HEAD write outside the ring rules
     - Ignored; RING_ERROR set

A job slot is reused only after every read of the job has returned and every write has been acknowledged, so a
late beat never reaches a later job.

Precoding jobs
--------------

A precoding job (job type 1) forms a regularized zero-forcing precoder for each PRB from the group's channel
estimates, with the regularizer alpha from the descriptor, and applies it to the downlink layer symbols of every
symbol in the symbol mask. It writes the 32-port output grid and nothing else. :doc:`precoder` gives the arithmetic
and is part of this specification. The precoder build (``PRECODER = 1``) runs precoding jobs, and a build without
the precoder completes them UNSUPPORTED as stated under Validation.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Descriptor field
     - Use in a precoding job
   * - iq_base, iq_stride
     - Layer symbols, and the bytes from one OFDM symbol of them to the next
   * - chan_base
     - Channel estimates, as in a detection job
   * - noise_base
     - Bits 31:0 alpha as binary32 in channel LSB squared, bits 35:32 the output shift (0 to 15), bits 63:36
       ignored. No noise table is read
   * - report_base
     - Output grid
   * - llr_scale (0x3E)
     - grid_stride, the bytes from one OFDM symbol of the output grid to the next in units of 64, so at most just
       under 4 MiB
   * - group_base, ue_base, n_groups, n_ues, port_mask, symbol_mask
     - As in a detection job. Of a UE entry only n_layers is used, and llr_base, prb_total and qm are ignored
   * - mode, omega
     - Job type 1 with the SSOR bit clear. Sweeps and omega are ignored

The block reads the descriptor, the UE table and the group table as for a detection job. It then takes the groups
in table order and the PRBs of each group in ascending order. For each PRB it reads the channel of the group's L
layer slots and, for each symbol of the mask in ascending order, the 384 bytes of layer symbols of the PRB's 12
subcarriers, and it writes the 1,536 bytes of the PRB's 12 subcarriers of the grid in that symbol. The group's
layers take layer symbol slots 0 to L-1 in the order they take the channel's layer slots, and slots L to 7 are read
and ignored. Disabled ports are written as zero. PRBs outside the groups and symbols outside the mask are neither read
nor written.

Each (PRB, symbol) run of the grid is 24 beats at a 64-byte-aligned address, with every byte strobed. The run is
cut at each 4 KiB boundary it crosses, and each piece is written in bursts of at most 16 beats, all but its last of
exactly 16. A run therefore takes two or three bursts. Runs may be issued in any order. Rule 20 keeps the symbols of the grid apart, so no
byte is written twice. A precoding job completes when every one of its grid writes has its response, and its
completion entry holds the grid bytes written in ``llr_bytes`` (1,536 per PRB and symbol when the job completes OK)
and 0 in ``report_count``. No report records are written.

Validation follows the steps of a detection job with these differences, in the precoder build:

* Rules 11 and 12 are not checked, because a precoding job ignores qm and prb_total.
* Rules 18 and 19 are descriptor rules. A precoding job with the SSOR bit set and omega 0 or bad sweeps breaks
  rule 14 or 15 as well, and may report any of them.
* Rule 20 is checked last, in place of rule 12. A job with one symbol in its mask may have any grid_stride.

A build without the precoder checks only the descriptor rules 1, 2 and 14 to 17 of a precoding job and then
completes it UNSUPPORTED with detail 1.

Read errors on the channel or the layer symbols, and write errors on the grid, are handled as for a detection job.
Grid bytes that are written after a read error hold the values they would have had without it.

Both job slots may hold a detection job and a precoding job together, so the next job is fetched and checked
whatever the type of the job in the datapath. A job whose type differs from the type of the job before it in ring
order starts its first PRB only after that job has been reported done, that is after its last write response.
The array, the sequencer and the write DMA therefore never hold work of both directions, and each job gets the
results it would get alone. The change of direction costs about one PRB's apply and one write-response latency.

Transform-precoded detection jobs
---------------------------------

A detection job of job type 2 (a TP job) may hold UEs that were sent with transform precoding (DFT-s-OFDM). Such
a TP UE has one layer on one contiguous run of ``N`` PRBs, so ``M = 12N`` subcarriers, and its modulation
symbols were spread by an M-point DFT before resource mapping. We detect it in two phases. In phase 1 the TP
layer is equalized per subcarrier in the ordinary PRB-major flow, beside any other UE's layers in the same PRBs,
and the biased MMSE estimates are written to the UE's scratch area in memory instead of going to the demapper.
When the job's PRB stream has ended, phase 2 takes the M-point IDFT of each data symbol on the array, in two
passes through the scratch area, and demaps the time-domain values into the UE's LLR buffer. :doc:`arithmetic`
gives both phases bit for bit. TP jobs run in exact and in SSOR mode, in both builds. UEs without the TP flag
are detected exactly as in a type 0 job.

Transform precoding is part of release 1.1, which reads RELEASE_MINOR 1 in BUILD, so the uplink build reads
0x00010100 and the precoder build 0x00010101. Releases 1.0 and 1.0.1 read the descriptor of a job of type 2 and
no table, and complete it with status DESC_ERROR and detail 17, as a job of type 3 (another descriptor rule that
fails as well may be reported instead). A job of type 0 or 1 reads neither ``tp`` nor the scratch entry, so a job
written for release 1.0 runs on release 1.1 exactly as on 1.0, whatever its reserved bytes hold.

Fields
~~~~~~

A TP job uses the descriptor and tables of a detection job with these additions.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Use in a TP job
   * - mode bits 1:0
     - 2. The SSOR bit, sweeps and omega have their detection meaning
   * - UE entry 0xB, ``tp``
     - Bit 0 set makes the UE a TP UE. Bits 7:1 are ignored
   * - UE entry 0xC, ``qm``
     - Bits 3:0 of a TP UE take 1 for pi/2-BPSK or 2, 4, 6, 8 as for any layer. Code 1 is allowed on no other UE
   * - Scratch entry
     - Entry ``n_ues`` of the UE table, the 16 bytes after the last UE entry: 0x0 ``scratch_base`` u64 (bits 5:0
       ignored), 0x8 ``scratch_size`` u32 in bytes, 0xC to 0xF reserved

The UE table of a TP job is read as ``ceil((n_ues + 1)/4)`` beats, so the scratch entry is fetched and checked
with it. A TP job with no TP UE reads the scratch entry, ignores it, and gives the same reads of data, writes,
reports and completion entry as the same job with type 0.

Scratch area
~~~~~~~~~~~~

Each TP UE gets its own area, and the areas follow each other from ``scratch_base`` in UE order with no gap. Phase
2 splits the UE's ``M = 12 N`` subcarriers as ``M = M1 * M2`` (table below) and writes the frequency index as
``k = k1 + M1 k2`` with ``k1 < M1``. Sixteen consecutive k1 of one k2 make one 64-byte beat, so one data symbol
takes ``H = 64 * M2 * ceil(M1 / 16)`` bytes, and the area of a UE in a job of ``L`` data symbols takes ``2 L H``
bytes. It starts at ``scratch_base`` plus the ``2 L H`` of every TP UE before it. Its first half is the phase-1
area and its second half the intermediate area.

The phase-1 area holds the estimate of allocation subcarrier k (0 to M-1, the UE's PRBs in ascending order with
12 subcarriers each) in data symbol l as int16 I followed by int16 Q at

``area + l * H + 64 * (M2 * floor(k1 / 16) + k2) + 4 * (k1 mod 16)``.

Every sample of it is written once, an erased PRB's samples as zero, and after a job that completes OK it holds
exactly the phase-1 words of :doc:`arithmetic`. The intermediate area holds the first pass's output ``w(k1, n2)``
of data symbol l at the same offset from ``area + L * H + l * H``, with n2 in place of k2. It is written only when
``M2 > 1``. When M1 is not a multiple of 16, the places of ``k1 >= M1`` in the last group of the phase-1 area
are never written. In the intermediate area they are written, because its beats go out whole, and their values are
not specified. Software must not rely on the intermediate area or on those places after the job.

=====  ====  ====  ==========
N      M1    M2    H (bytes)
=====  ====  ====  ==========
1      12    1     64
2      24    1     128
3      36    1     192
4      48    1     192
5      60    1     256
6      12    6     384
8      16    6     384
9      9     12    768
10     15    8     512
12     12    12    768
15     15    12    768
16     16    12    768
18     9     24    1,536
20     15    16    1,024
24     12    24    1,536
25     15    20    1,280
27     9     36    2,304
30     15    24    1,536
32     48    8     1,536
36     36    12    2,304
40     30    16    2,048
45     36    15    2,880
48     36    16    3,072
50     40    15    2,880
54     54    12    3,072
60     48    15    2,880
64     48    16    3,072
72     36    24    4,608
75     60    15    3,840
80     60    16    4,096
81     36    27    5,184
90     36    30    5,760
96     48    24    4,608
100    30    40    5,120
108    54    24    6,144
120    48    30    5,760
125    50    30    7,680
128    64    24    6,144
135    54    30    7,680
144    36    48    9,216
150    60    30    7,680
160    48    40    7,680
162    54    36    9,216
180    36    60    11,520
192    48    48    9,216
200    60    40    10,240
216    54    48    12,288
225    45    60    11,520
240    60    48    12,288
243    54    54    13,824
250    50    60    15,360
256    48    64    12,288
270    54    60    15,360
=====  ====  ====  ==========

For example, one TP UE over 270 PRBs with 12 data symbols has ``M1 = 54``, ``M2 = 60`` and ``H = 15,360`` bytes,
so its area takes 368,640 bytes. Its sample ``k = 1000`` is ``k1 = 28``, ``k2 = 18``, in the beat
``60 * 1 + 18 = 78`` of its row at byte ``4 * 12 = 48``. A UE of 5 PRBs in the same job has ``M1 = 60``,
``M2 = 1`` and ``H = 256``, which is its row of 60 samples in natural order padded to four beats.

The block checks that the areas fit within ``scratch_size`` (rule 24). It does not check that they avoid the
job's other buffers, and an overlap gives results that are not specified.

Validation
~~~~~~~~~~

A TP job is checked in the steps of a detection job. Rule 11 admits code 1 in bits 3:0 of a TP UE's qm, and the
rules below are added. Rules 21 to 24 belong to the UE table step and rule 25 to the group table step, and like
every rule they give DESC_ERROR with the rule as detail before anything else is read or written.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Detail
     - Rule that failed
   * - 21
     - a TP UE whose n_layers is not 1
   * - 22
     - a UE without the TP flag that has code 1 (pi/2-BPSK) in the qm of a layer below its n_layers
   * - 23
     - a TP UE whose prb_total is not one of the 53 sizes ``2^a 3^b 5^c`` from 1 to 270
   * - 24
     - a TP UE with no scratch area, that is one whose area would end beyond ``scratch_base + scratch_size``
   * - 25
     - a group that lists a TP UE whose PRBs do not continue the UE's run, that is one whose first_prb differs
       from ``first_prb + prb_count`` of the previous group that lists the same UE

The 53 sizes that pass rule 23 are 1, 2, 3, 4, 5, 6, 8, 9, 10, 12, 15, 16, 18, 20, 24, 25, 27, 30, 32, 36, 40,
45, 48, 50, 54, 60, 64, 72, 75, 80, 81, 90, 96, 100, 108, 120, 125, 128, 135, 144, 150, 160, 162, 180, 192, 200,
216, 225, 240, 243, 250, 256 and 270 PRBs. Rules 12 and 25 together make the UE's groups one run of exactly
``prb_total`` PRBs, and a TP UE may share each of its groups with other UEs' layers up to the limit of rule 9.

Order of work
~~~~~~~~~~~~~

Phase 1 is the job's ordinary PRB stream. For each PRB and data symbol the 12 estimates of the TP layer are
written to their places in the phase-1 area, at most three pieces of consecutive k1, each by a burst of its own
with only its bytes strobed. These writes may be issued in any order.

Phase 2 takes its place in the read stream after the IQ samples of the job's last PRB. It runs once per TP UE in
UE order, and for each UE it takes every data symbol through both passes. Phase 2 reads and writes the scratch
area in whole 64-byte beats, with every byte strobed on its writes to the intermediate area. Its reads obey
these rules, which a memory that checks them can verify:

* A beat of the scratch area is read only after every write the job has issued to any byte of that beat has its
  response. The reads of the phase-1 area therefore follow the responses of the phase-1 writes, and the second
  pass's reads follow the responses of the first pass's writes.
* No channel or IQ read of any later job is issued before the AR of phase 2's last scratch read. The
  descriptors and tables of later jobs are still fetched meanwhile.

Phase 2 holds the array from its first pass to its last, so the next job's first PRB waits for it. Its reads
take in the unwritten places of the last group, whose values are ignored.

The LLRs of a TP UE are written in phase 2 as runs of consecutive time samples, in any order, each run by its own
bursts with only its bytes strobed. A TP job completes when all of its LLR, scratch and report writes have their
responses, and ``llr_bytes`` counts its LLR bytes but not the scratch bytes.

LLR order of a TP UE
~~~~~~~~~~~~~~~~~~~~

The formula of the LLR order holds with k read as the time index n of the IDFT's output (0 to M-1) and with
``B_u = Qm``, so the Qm LLRs of sample n in data symbol l are the bytes from ``llr_base + (l * M + n) * Qm`` on,
in the bit order of TS 38.211 section 5.1. A pi/2-BPSK UE has ``Qm = 1`` and one byte per sample. Each of the
``M * L * Qm`` bytes is written once and no other byte of the buffer is written.

Report record of a TP UE
~~~~~~~~~~~~~~~~~~~~~~~~

The TP UE's one layer has its record at the usual place. Its fields describe the time-domain symbols:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value for a TP UE
   * - sinr
     - The SINR after the IDFT, one value for the UE computed from all N PRBs (not a mean of per-PRB SINRs)
   * - mse
     - The mean squared error of the hard decisions on the time-domain values, relative to unit symbol energy
   * - re_count
     - ``M * L`` when the UE's beta is nonzero, else 0
   * - prb_count
     - The number of the UE's PRBs in which the TP layer was not erased

A TP UE whose PRBs are all erased gets LLRs of zero and a record of zeros. :doc:`arithmetic` defines the values.

Errors and reset
~~~~~~~~~~~~~~~~

A read error anywhere in a TP job (noise table, channel, IQ or scratch) cancels the job's phase 2. When it comes
before phase 2 has started, phase 2 reads and writes nothing, so no LLR of a TP UE is written. On a scratch read
in phase 2 the block issues no further read (as for a channel or IQ read error), the writes already issued complete, and bytes of a TP UE's buffer
that are written hold the values they would have had without the error (which bytes are written is not
specified). In both cases the job completes with READ_ERROR. When the job writes its reports, every TP UE's
record has sinr, mse and re_count zero and ``prb_count`` as far as it was counted, and the other UEs' records
are as for any detection job with a read error. The next job is unaffected.

A read error on the group table's second pass cancels phase 2 as well. The job completes with FETCH_ERROR, no LLR
of a TP UE is written and, as for any job with that status, no report is written.

A write error on a scratch write lets the job run to its end, and it completes with WRITE_ERROR. Every LLR byte is
still written once, but the LLRs and the record of the TP UE whose scratch write failed are not specified.

A reset during phase 2 acts as at any other time. The block must be reset together with the fabric or when idle,
the job is lost without a completion entry, and the scratch areas and LLR buffers hold whatever was written.

Test memory
-----------

The performance figures hold for a memory whose read latency, from the AR handshake to the burst's first R beat,
and write-response latency, from the last W beat to B, are each uniform from 240 to 720 cycles and independent per
burst, with R beats of a burst delivered back to back unless another burst's beats interleave. A longer-tailed
distribution with the same mean needs a larger reorder buffer than the block has.

Performance
-----------

A full-slot job (273 PRBs, 12 data symbols, 8 layers, 256-QAM, exact mode) completes within 220,000 cycles of its
doorbell against the test memory, with PERF_ARRAY at least 65% of the job's cycles. The measured figures and the make
target that measured them are in :doc:`signoff`.

A full-slot precoding job (273 PRBs, one group of 8 layers, all 14 symbols) completes within 240,000 cycles of its
doorbell against the test memory. Its transposed apply alone takes 183,456 array cycles, four for each subcarrier,
so the weights of a PRB must be formed while the PRB before it is applied.

A full-carrier TP job (one 1-layer 256-QAM TP UE over 270 PRBs, 12 data symbols, exact mode) completes within
240,000 cycles of its doorbell against the test memory.
