Viborg-GDS interface specification
==================================

Viborg-GDS moves NVMe read data from up to eight drives straight into accelerator
memory (HBM) or host memory. GPU kernels post 64-byte read descriptors into 64
request rings in accelerator memory and ring a doorbell. The bridge fetches the
descriptors, cuts each request into NVMe commands, translates destination
addresses through its ATS translation cache, and places the commands in NVMe
submission queues held in its own SRAM. The drives fetch the commands and write
their data peer-to-peer into a 128 MiB BAR aperture owned by the bridge. Each
inbound write is mapped from its command tag and offset to a virtual address,
translated, and forwarded to HBM or upstream. When every command of a request is
done, the bridge writes a 16-byte completion record and raises the ring group's
interrupt.

This document specifies release 1.1 of the block, whose VERSION register reads
0x00010001, as seen at its ports and registers. Release 1.1 adds scatter-gather
lists (see `Scatter-gather lists`_). Unit internals are described in
the unit documents.

Clock, reset and builds
-----------------------

The block has one clock, ``clk``, the accelerator fabric clock at 333 MHz, and one
synchronous active-low reset, ``rst_n``. There is no second clock or reset domain,
so a reset of the clock domain is a reset of the whole block.

``rst_n`` must be held low for at least 16 cycles. It is registered once at the
block's port and once more at the boundary of every unit, so that no output
depends on ``rst_n`` through logic and every reset tree starts at a flop. In what
follows, R0 is the first rising edge of ``clk`` at which ``rst_n`` is sampled low,
R1 the next, and so on, and D0 is the first rising edge at which it is sampled
high again, followed by D1 and D2.

The registers of a unit whose clock runs take their reset values at R2. A unit
whose clock is gated when reset begins is reset at R4, because every clock gate
is opened at R2 and the unit's boundary register first samples the reset at R3.
Registers and clock-gate latches that start from unknown values at power-up
reach their reset values by the same edges. Until R4 the ports therefore behave
as they did before reset. A transfer may still be offered or taken in those
cycles, and whatever is taken is then forgotten. From R4 until D2:

* every valid and ready output is low, including ``m_mem_bready``,
  ``m_mem_rready``, ``m_up_bready`` and ``m_up_rready``;
* ``irq_group`` is zero, ``qacceptn`` and ``qactive`` are high and ``qdeny`` is
  low;
* every transfer offered on an input port is ignored.

Reset returns every register to its reset value and forgets every request,
command, translation and queue. Transfers in flight on any port when reset is
asserted are abandoned, and the environment must abandon its side of them too.

Reset ends at D2. The first cycle after reset is the cycle that follows D2, and
every count of cycles after reset in this document starts there. In the first
cycle after reset the AXI4-Lite port accepts an access, the translation-completion
port holds ready low (from the second cycle on it accepts, and drops a completion
for a request it never sent), and the inbound port answers any access according to
the register values, which are at reset (aperture base zero, no drive enabled), so
an access is refused with SLVERR or DECERR. The tag and request free lists are
filled during the first 1,024 cycles after reset, and descriptors are not fetched
before then, which is invisible to software because the driver must first program
the rings. The translation pin counts are cleared during the first 2,048 cycles
(see `Power`_).

Two builds ship from one source. The read-only build (``rtl/vgd_ro.f``) accepts
READ descriptors only. The read-write build (``rtl/vgd_rw.f``, top parameter
``WRITE_PATH = 1``) adds NVMe Write (see `Write path`_). Everything else in this
document holds for both builds.

Ports
-----

All ports are synchronous to ``clk``. Valid/ready handshakes follow the AXI rule:
a transfer happens in a cycle where valid and ready are both high, and a source
never withdraws valid or changes its payload before the transfer.

Registers: AXI4-Lite slave
~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ====== ========= ==========================================
Signal              Dir    Width     Notes
=================== ====== ========= ==========================================
s_axil_aw*          in     16 addr   ``awprot`` is ignored
s_axil_w*           in     32 data   ``wstrb`` must be ``4'hf``
s_axil_b*           out    2 resp
s_axil_ar*          in     16 addr   ``arprot`` is ignored
s_axil_r*           out    32 data
=================== ====== ========= ==========================================

AW and W may arrive in either order. One write and one read are handled at a time.
Accesses must be 32-bit aligned, and an unaligned access is answered SLVERR.

Inbound: AXI4 slave ``s_axi``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Drive traffic to the aperture: reads of submission queues and PRP lists, and
writes of data and completion queue entries.

============ ===== ===================================================
Field        Width Notes
============ ===== ===================================================
AxID         8     returned on B and R
AxADDR       64    byte address, inside the aperture
AxLEN        8     at most 3 (4 beats)
AxSIZE       3     must be 7 (128-byte beats)
AxBURST      2     must be INCR
AxUSER       16    PCIe requester ID of the drive
WDATA, RDATA 1024
WSTRB        128   any pattern, per beat
============ ===== ===================================================

Exactly one B response is returned per write burst, after its last W beat, in the
order the bursts were accepted on AW, for all IDs together. Read data is returned
in the order the reads were accepted on AR, a whole burst at a time. The bridge
answers a data write's B as soon as its last beat is accepted. The write is
posted, and the B does not wait for it to reach memory.

Accelerator memory: AXI4 master ``m_mem``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Descriptor reads, segment reads of scatter-gather lists, data writes and
completion-record writes to physical addresses in the local HBM window. IDs are 8 bits. The bridge may use any ID and may have
several bursts of one ID outstanding, so the memory must keep AXI ordering within
an ID. Bursts are INCR with AxSIZE 7. Write data follows AW order.
``m_mem_bready`` and ``m_mem_rready`` are high in every cycle in which the block
is out of reset, is not stopped and has a request outstanding on the port, so
responses are never refused. With nothing outstanding they may be low while the
clock of the master ports is gated (see `Power`_).

Upstream: AXI4 master ``m_up``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Translated data and record writes to host memory, translated segment reads of
scatter-gather lists, and drive doorbell writes. The
signals are those of ``m_mem`` plus AxUSER. Bursts are INCR with AxSIZE 7, except
for the single-dword doorbell writes described in `Drive doorbells`_. AxUSER
takes these values:

=========== ===== =============================================================
AxUSER      Value Meaning
=========== ===== =============================================================
``2'b00``   0     untranslated address (drive doorbells, AWUSER only)
``2'b10``   2     translated address (data and completion records on AWUSER,
                  segment reads and the write path's source reads on ARUSER)
=========== ===== =============================================================

The read channels of ``m_mem`` and ``m_up`` carry segment reads in both builds
and the write path's source reads in the read-write build, and every read on
``m_up`` has ARUSER ``2'b10``. The upstream link must not
make its progress depend on the inbound port. The bridge accepts B responses at
once, and the link model of the testbench never waits on ``s_axi`` to accept an
upstream write.

Translation requests and completions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The PCIe controller delivers ATS messages already decoded. Each channel is a
valid/ready channel with the fields below.

``ats_treq`` (out), a translation request:

============== ===== ==========================================================
Field          Width Meaning
============== ===== ==========================================================
id             5     request identifier, echoed by the completion
pasid_valid    1     always 1
pasid          20    process address space ID
vpn            52    untranslated address bits [63:12]
no_write       1     1 if only read permission is needed, 0 for the re-request
                     of a cleared held entry
============== ===== ==========================================================

``ats_tcpl`` (in), a translation completion:

============== ===== ==========================================================
Field          Width Meaning
============== ===== ==========================================================
id             5     id of the request answered
status         2     0 success, 1 unsupported request, 2 completer abort
ppn            52    translated page base bits [63:12], aligned to the page size
page_size      2     0 4 KiB, 1 64 KiB, 2 2 MiB
read, write    1, 1  permissions granted
============== ===== ==========================================================

At most 32 requests are outstanding. Each id is used by one request at a time and
every request receives exactly one completion. A completion whose id has no
request outstanding is dropped. From the second cycle after reset
``ats_tcpl_ready`` depends only on the power state of the ATC (see `Power`_) and
never on the inbound port or the output masters. It is high in every cycle in
which a translation request is outstanding and the bridge is not stopped.

``ats_inv`` (in) and ``ats_invcpl`` (out), invalidation requests and completions:

============== ===== ==========================================================
Field          Width Meaning
============== ===== ==========================================================
itag           5     invalidation tag, one of 32
pasid_valid    1     0 invalidates the range in every PASID
pasid          20
global         1     1 invalidates every entry of every PASID
vpn            52    untranslated address bits [63:12], aligned to the size
size_log2      6     range is 2^size_log2 bytes, 12 to 62; 63 means the whole
                     64-bit address space and vpn is ignored
itags          32    completion: one bit per invalidation completed
============== ===== ==========================================================

A whole-PASID invalidation is sent with pasid_valid 1 and size_log2 63. At most 32
invalidations are outstanding, each with its own itag, and an itag is reused only
after its completion has been sent. One ``ats_invcpl`` transfer may complete
several itags, and each itag is completed exactly once. ``ats_inv_ready`` is high
in every cycle from the second cycle after reset except while the clock of the ATS
engine is gated (see `Power`_).

``ats_prq`` (out) and ``ats_prgrsp`` (in), page requests and page-request group
responses:

============== ===== ==========================================================
Field          Width Meaning
============== ===== ==========================================================
prg_index      9     page-request group index: {generation[3:0], slot[4:0]}
pasid          20
vpn            52    page address bits [63:12]
read, write    1, 1  access needed
last           1     last request of the group
code           4     response: 0 success, 1 invalid request, 15 response failure
============== ===== ==========================================================

Every group holds one page, so every page request has last 1. Read and write are
both 1, except for a source page of the write path and a segment page of a
scatter-gather list, which are requested with read 1 and write 0 (see
`Write path`_ and `Scatter-gather lists`_). The slot field names one of 32 group slots and
the generation field counts its uses. ``ats_prgrsp_ready`` is high in every cycle
from the second cycle after reset except while the clock of the ATS engine is
gated. A response whose prg_index and pasid do not match a group that is
outstanding is dropped and counted (EVENT_STATUS[5]). See `Page requests`_.

Q-channel and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~

``qreqn`` (in), ``qacceptn``, ``qdeny`` and ``qactive`` (out) form an AMBA
Q-channel. The bridge samples ``qreqn`` without a synchronizer, and the
controller must drive it from a register clocked by ``clk``. All three outputs
are registered, so none of them glitches. Each changes one cycle after the input
that causes it, except that with the ATC flush of POWER_POLICY[0] ``qacceptn``
falls once the flush has ended. The handshake and its states are given in
`Power`_.

``irq_group[g]`` (out) is a level interrupt for rings 8g to 8g+7. It is high while
any of those rings' bits in IRQ_STATUS is set, one cycle late because it is
registered. It rises 6 cycles after the cycle in which the B response of the
record that sets the first of those bits is taken, or later when other records
complete in the same cycles. It falls in the cycle after the one in which
``s_axil_bvalid`` rises for the write that clears the last of them.

Register map
------------

Addresses are byte offsets on the AXI4-Lite port. Unlisted offsets and bits read
zero. A read of an unmapped offset returns zero with SLVERR. A write to an
unmapped or read-only offset, an unaligned write, and a write with ``wstrb`` other
than ``4'hf`` change nothing and are answered SLVERR. W1C bits are cleared by
writing one. A field whose values act as others (ring SIZE and WEIGHT,
PRG_CREDITS, the Abort Command Limit) reads back the value written, not the
value it acts as. Every counter is 32 bits wide, stops at 0xffffffff and is
cleared only by reset.

Global registers
~~~~~~~~~~~~~~~~

========= ================== ====== ========== ========================================
Offset    Name               Access Reset      Fields
========= ================== ====== ========== ========================================
0x0000    ID                 RO     0x56474401 block identifier, ASCII "VGD" in
                                               [31:8] and 0x01 in [7:0] (the
                                               release is given by VERSION)
0x0004    CAPS               RO                [7:0] rings (64), [15:8] drives (8),
                                               [16] write path present, [17]
                                               scatter-gather lists (1)
0x0008    CTRL               RW     0          [0] enable: descriptors are fetched
                                               only while set
0x000c    VERSION            RO     0x00010001 [31:16] major version (1), [15:0]
                                               minor version (1)
0x0010    APERTURE_LO        RW     0          [31:27] aperture base bits [31:27]
0x0014    APERTURE_HI        RW     0          [31:0] aperture base bits [63:32]
0x0018    HBM_BASE_LO        RW     0          [31:12] local window base [31:12]
0x001c    HBM_BASE_HI        RW     0          [31:0] base [63:32]
0x0020    HBM_LIMIT_LO       RW     0          [31:12] local window limit [31:12]
0x0024    HBM_LIMIT_HI       RW     0          [31:0] limit [63:32]
0x0028    REPLAY_LIMIT       RW     4          [3:0] replays before a request fails
0x002c    PRG_CREDITS        RW     16         [9:0] page-request groups in flight;
                                               values above 32 act as 32
0x0030    POWER_POLICY       RW     0x01000000 [0] flush the ATC on quiesce,
                                               [31:16] idle hysteresis in cycles
0x0034    PRG_TIMEOUT        RW     0x00100000 [31:0] cycles a page-request group
                                               waits for its response; 0 waits for
                                               ever
0x0040    IRQ_STATUS_LO      W1C    0          bit r for ring r, rings 0 to 31
0x0044    IRQ_STATUS_HI      W1C    0          bit r-32 for ring r, rings 32 to 63
0x0050    EVENT_STATUS       W1C    0          [0] stale CQE dropped, [1] duplicate
                                               CQE dropped, [2] inbound access
                                               refused, [3] replay mark counted in
                                               REPLAY_COUNT, [4] page-request group
                                               timed out, [5] page response
                                               dropped, [6] command timed out, [7]
                                               drive contained
0x0054    STALE_CQE_COUNT    RO     0          [31:0] stale I/O and admin completion
                                               entries, saturating
0x0058    DUP_CQE_COUNT      RO     0          [31:0] duplicate completion entries,
                                               saturating
0x005c    REJECT_COUNT       RO     0          [31:0] inbound accesses refused (SLVERR
                                               or DECERR), saturating
0x0060    REPLAY_COUNT       RO     0          [31:0] commands marked for replay by
                                               the inbound router or the write path,
                                               once per placement in the SQ however
                                               often marked, saturating. Retryable
                                               statuses and timeouts are not
                                               counted.
0x0064    CONTAINED          RO     0          [7:0] one bit per contained drive
0x0068    TIMEOUT_COUNT      RO     0          [31:0] commands timed out, saturating
0x006c    PRG_TIMEOUT_COUNT  RO     0          [31:0] page-request groups timed out,
                                               saturating
========= ================== ====== ========== ========================================

A physical page P is local when HBM_BASE <= P < HBM_LIMIT (both compared as
addresses with bits [11:0] zero). Local writes go to ``m_mem``, all others to
``m_up`` as translated writes.

Ring registers
~~~~~~~~~~~~~~

Ring r has a block at 0x1000 + 0x40 r.

======= ============ ====== ===== ============================================
Offset  Name         Access Reset Fields
======= ============ ====== ===== ============================================
0x00    BASE_LO      RW     0     [31:12] ring base [31:12], 4 KiB aligned
0x04    BASE_HI      RW     0     [31:0] ring base [63:32]
0x08    SIZE         RW     0     [4:0] log2 of the number of entries; values
                                  outside 3 to 15 act as the nearest bound
0x0c    PASID        RW     0     [19:0] PASID of every descriptor of the ring
0x10    WEIGHT       RW     1     [7:0] arbitration weight, 0 acts as 1
0x14    CREDIT       RW     0     [10:0] maximum requests in flight
0x18    CTRL         RW     0     [0] enable, [1] interrupt enable
0x1c    HEAD         RW     0     [15:0] head index; a write sets both head
                                  and tail, and is refused with SLVERR while
                                  the ring is enabled
0x20    TAIL         RO     0     [15:0] tail index
0x24    STATUS       RW     0     [0] halted (write 1 to clear the halt and
                                  its cause), [15:8] cause of the first halt,
                                  [26:16] requests in flight (RO)
======= ============ ====== ===== ============================================

Ring indices are 16-bit and free-running. The ring holds tail - head (mod 65,536)
pending descriptors, at most 2^SIZE. Index i lives at BASE + 64 (i mod 2^SIZE),
a physical address in accelerator memory read through ``m_mem``. A ring with
CREDIT zero fetches nothing.

Every ring register except HEAD can be written while the ring is enabled.
WEIGHT and CREDIT apply from the next fetch decision, and BASE and SIZE from the
next batch read, although a read already being prepared when the write is
answered may still use the old values, so the driver changes BASE and SIZE only
while the ring holds no pending descriptor. PASID applies to every descriptor whose
read data arrives after the write's B response, and a request keeps the PASID it
was validated with. A request raises its interrupt only when
the interrupt enable is set both at its validation and at its record's B
response.

Ring doorbells
~~~~~~~~~~~~~~

The doorbell of ring r is at 0x2000 + 4 r. A write of [15:0] sets the ring's tail.
A read returns the tail. A doorbell to a disabled ring is recorded and acted on
when the ring is enabled. The tail is never checked against SIZE. A tail more
than 2^SIZE past the head is a driver error. The bridge fetches every index up
to it, reading the same slots again for the later indices, so their descriptors
are carried out again.

Drive registers
~~~~~~~~~~~~~~~

Drive d has a block at 0x3000 + 0x80 d. REQUESTER, the eight doorbell address
registers, QUEUE and FORMAT must be written while the drive is disabled. A
write to them while the drive is enabled is answered OKAY and takes effect at
once, and commands of the drive in flight are then handled with a mix of old
and new values, which the bridge does not define. CTRL,
NS_COUNT and TIMEOUT can be written at any time. NS_COUNT applies to every
descriptor whose read data arrives after the write's B response. A changed
TIMEOUT applies to commands already placed as well, but the detection bound of
`Timeouts and Abort`_ is only given for commands placed after the change.

======= ============ ====== ===== ============================================
Offset  Name         Access Reset Fields
======= ============ ====== ===== ============================================
0x00    CTRL         RW     0     [0] enable, [1] contained (RO, see
                                  `Containment`_)
0x04    REQUESTER    RW     0     [15:0] PCIe requester ID of the drive
0x08    SQ_DB_LO     RW     0     [31:2] I/O SQ tail doorbell address
0x0c    SQ_DB_HI     RW     0     [31:0] doorbell address [63:32]
0x10    CQ_DB_LO     RW     0     [31:2] I/O CQ head doorbell address
0x14    CQ_DB_HI     RW     0     [31:0] doorbell address [63:32]
0x18    ASQ_DB_LO    RW     0     [31:2] admin SQ tail doorbell address
0x1c    ASQ_DB_HI    RW     0     [31:0] doorbell address [63:32]
0x20    ACQ_DB_LO    RW     0     [31:2] admin CQ head doorbell address
0x24    ACQ_DB_HI    RW     0     [31:0] doorbell address [63:32]
0x28    QUEUE        RW     0     [15:0] I/O queue ID, [22:16] I/O queue
                                  depth minus one (1 to 127)
0x2c    NS_COUNT     RW     0     [31:0] valid namespace IDs are 1 to
                                  NS_COUNT
0x30    FORMAT       RW     0     [3:0] lba_size, log2 of the LBA size (9 to
                                  12), [11:8] mdts (0: no limit below 128 KiB,
                                  n: 2^n x 4 KiB), [19:16] Abort Command Limit
                                  (0-based), [24] SGL data pointers (see
                                  `Scatter-gather lists`_)
0x34    TIMEOUT      RW     0     [31:0] command timeout in cycles, 0
                                  disables
======= ============ ====== ===== ============================================

Enabling a drive (CTRL[0] from 0 to 1) starts its I/O and admin queues empty:
submission tails and heads at zero, completion heads at zero with an expected
phase of one. The driver must create the drive's queues at the aperture addresses
given in `Aperture map`_ before enabling it, with the same depth.

Admin mailbox
~~~~~~~~~~~~~

Drive d has a mailbox at 0x4000 + 0x80 d, through which the driver sends admin
commands (queue creation, Abort) to the drive's admin queue held by the bridge.

======= ============ ====== ===== ============================================
Offset  Name         Access Reset Fields
======= ============ ====== ===== ============================================
0x00    SQE0..SQE15  RW     0     the 64-byte submission entry, dword 0 first
0x40    SUBMIT       WO           any write submits and clears done; SLVERR
                                  while busy; reads zero
0x44    STATUS       RW     0     [0] busy (RO), [1] done (W1C)
0x50    CQE0..CQE3   RO     0     the completion entry of the last command
======= ============ ====== ===== ============================================

The bridge replaces the command identifier (dword 0 bits [31:16]) with 0x8000,
places the entry at the admin SQ tail and rings the admin doorbell. When the drive
posts the completion with CID 0x8000, the entry is copied to CQE0..CQE3, busy
clears and done is set. Only one mailbox command per drive is in flight.

Mailbox entries and the bridge's own Aborts (see `Timeouts and Abort`_) share
one path into the admin SQs of all drives, and an entry for one drive never
waits for another drive. An entry whose drive is disabled or contained when it
reaches the admin SQ is discarded, and a SUBMIT to such a drive sends nothing.
Disabling
a drive ends its mailbox command, whether it is still on its way or already in
the admin SQ, and so does the drive's containment, because a contained drive's
accesses are refused. In every case busy clears and done stays clear within
two cycles of the SUBMIT, the write of CTRL[0] or the rise of CONTAINED[d],
whichever is last. A drive's queues start empty when it is enabled again, so no
completion can come for that command. A mailbox completion that arrives while
its drive's busy is clear is discarded, and CQE0..CQE3 and done keep their
values.

A contained drive is not reachable until CONTAINED[d] clears, even when it has
been enabled again (see `Containment`_). A SUBMIT to it in that time ends as
above and sends nothing to the drive, so the driver waits for the bit to clear
before it submits the drive's first admin command.

Descriptor and completion record
--------------------------------

Descriptor
~~~~~~~~~~

Descriptors are 64 bytes, little-endian.

====== ====== ============ ======================================================
Bytes  Width  Field        Meaning
====== ====== ============ ======================================================
0      8      opcode       0x02 READ; 0x01 WRITE in the read-write build
1      8      flags        [0] interrupt on completion, [1] SGL: dst_va is a
                            scatter-gather list; other bits reserved
2      8      ssd          drive index, 0 to 7
3      8      reserved
4-7    32     nsid         namespace ID
8-15   64     slba         first logical block
16-17  16     nlb          number of logical blocks minus one
18-19  16     sgl_count    with flag SGL, descriptors in the first segment
                            minus one; otherwise reserved
20-23  32     pasid        [19:0] PASID, [31:20] reserved
24-31  64     dst_va       destination virtual address, or with flag SGL the
                            first segment of the list
32-39  64     cpl_va       completion record virtual address
40-41  16     cpl_tag      copied to the record
42-63         reserved
====== ====== ============ ======================================================

A request transfers (nlb + 1) x 2^FORMAT.lba_size bytes from drive ssd starting at
slba to dst_va in the address space of pasid, or to the buffers that its
scatter-gather list gives (see `Scatter-gather lists`_).

Completion record
~~~~~~~~~~~~~~~~~

The record is 16 bytes, little-endian, written as one beat (AxSIZE 7) whose
strobes select the 16 bytes at cpl_va's physical address.

====== ============ ============================================================
Bytes  Field        Meaning
====== ============ ============================================================
0-1    cpl_tag      from the descriptor
2      status       bridge status, below
3      done         always 1
4-5    nvme_status  [14:0] the status field (CQE dword 3 bits [31:17]) of the
                    first failing NVMe command, else zero. A command whose
                    retryable status is followed by a successful replay is
                    not failing, and a SUCCESS record carries zero.
6      ring         ring index
7      detail       validation failure code for status INVALID, else zero
8-15   reserved     zero
====== ============ ============================================================

====== ====================== =================================================
Code   Status                 Meaning
====== ====================== =================================================
0x00   SUCCESS                all data written and acknowledged
0x01   INVALID                the descriptor failed validation, or its
                              scatter-gather list broke a rule (detail
                              SGL_FORMAT or SGL_LENGTH) after drive accesses
                              for the Data Blocks before the broken rule
0x02   DRIVE_ERROR            a command ended with a non-zero NVMe status
0x03   TRANSLATION_FAULT      a destination page could not be translated
0x04   TIMEOUT                a command timed out and was aborted
0x05   DRIVE_CONTAINED        the drive was contained
0x06   REPLAY_EXHAUSTED       data was discarded more often than REPLAY_LIMIT
0x07   SGL_ERROR              a segment read of the scatter-gather list was
                              answered with an error
====== ====================== =================================================

When several commands of a request fail, the status is that of the first failure
observed by the bridge.

Request processing
------------------

Fetch and arbitration
~~~~~~~~~~~~~~~~~~~~~

A ring takes part in arbitration when CTRL.enable is set, the ring is enabled and
not halted, it has pending descriptors, and its requests in flight are fewer than
CREDIT. Rings are served by deficit round robin in index order. Each ring keeps
a signed balance, zero after reset. When a ring is granted, WEIGHT is added to
its balance, and while the balance is positive and the ring is still eligible it
issues batches, each batch of n descriptors subtracting n. The grant then passes
to the next eligible ring. A balance left negative by the last batch (at most
-7) is carried into the ring's next turn, and a positive balance is dropped when
the ring stops being eligible, so an idle ring saves no turns. Over a long run
with every ring backlogged and enough credit, ring r's share of accepted
descriptors is WEIGHT(r) over the sum of weights, within one batch per round.

Clearing CTRL.enable or a ring's enable stops new reads. Descriptors already read
are still validated and accepted.

Descriptors are read in batches of up to eight, one read per batch. At most four
descriptor reads are outstanding over all rings together, a read counting from
its AR handshake until its last beat. A batch never crosses a 512-byte boundary
of the ring, never goes past the tail, and never holds more descriptors than the
ring's remaining credit.

Validation
~~~~~~~~~~

The completion address is checked first. A descriptor whose cpl_va is not
16-byte aligned halts the ring with cause CPL_ALIGN. It is not consumed: HEAD
stays at it, it takes no request slot, and no record is written. Descriptors
fetched after it are discarded and fetched again once the halt is cleared.

Each other descriptor is checked in the order below, and the first failure decides.
A descriptor that fails takes a request slot and completes with status INVALID
and the detail code, with no drive access. Its record is translated in the
ring's PASID, like every record of the ring.

====== ============ ============================================================
Detail Name         Check
====== ============ ============================================================
0x01   RESERVED     every reserved field and flag bit is zero (bytes 18-19
                    are reserved without flag SGL)
0x02   OPCODE       opcode is READ (or WRITE in the read-write build)
0x03   DRIVE        ssd is below 8 and the drive is enabled
0x04   NSID         1 <= nsid <= NS_COUNT of the drive
0x05   PASID        pasid equals the ring's PASID
0x06   DST_ALIGN    dst_va is a multiple of the drive's LBA size (without
                    flag SGL)
0x08   SGL_SEGMENT  with flag SGL, in place of DST_ALIGN: dst_va is 16-byte
                    aligned and the first segment does not cross 4 KiB
0x07   LENGTH       slba + nlb does not overflow 64 bits, nor, without flag
                    SGL, dst_va + length - 1
====== ============ ============================================================

A descriptor for a contained drive that passes RESERVED, OPCODE and DRIVE
completes with status DRIVE_CONTAINED and detail zero, without the later checks.

Commands
~~~~~~~~

A valid request first has its completion address checked. The cpl_va must
translate with write permission, after a page request when the page is not
present (see `Page requests`_). If it does not, the request is dropped without a record, its
slot is freed and the ring halts with cause CPL_FAULT. HEAD is already past the
descriptor.

The destination range is then cut into NVMe commands (for a request with a
scatter-gather list, each Data Block in turn, see `Scatter-gather lists`_).
Each command starts where the previous one ended and ends at the first of:

* the end of the request;
* the end of the translation page that holds its first byte (4 KiB, 64 KiB or
  2 MiB, as reported by the translation agent);
* the next 128 KiB boundary of the virtual address;
* the point where the command reaches the drive's MDTS limit in length, when
  FORMAT.mdts is non-zero.

Each command gets one of 1,024 tags and a 6-bit generation. Its NVMe command
identifier is CID = {generation, tag}. A command is given to the drive's I/O SQ
as an NVMe Read:

====== ====================================================================
Dwords Contents
====== ====================================================================
0      opcode 0x02 in [7:0], PRP data pointers (PSDT 0), CID in [31:16];
       for a drive with FORMAT[24] set see `Scatter-gather lists`_
1      NSID
6-7    PRP1
8-9    PRP2
10-11  SLBA of the command
12     [15:0] number of blocks minus one
other  zero
====== ====================================================================

The SQ never holds more than depth - 1 entries. The bridge tracks the SQ head from
the SQHD field of completions. After placing entries it writes the new tail to the
drive's SQ doorbell (see `Drive doorbells`_).

Tags are freed as soon as their own command is done, so a request may have more
than 1,024 commands. Up to 1,024 commands are in flight across all drives.

Completion
~~~~~~~~~~

A command is done when its completion queue entry has arrived and every data
write that the drive made to the command's window has been acknowledged by the
memory it went to. When every command of a request is done, cpl_va is translated
again and the record is written to the physical address it gives, to ``m_mem`` or
``m_up`` by the local window. After the record's B response, the ring's bit in
IRQ_STATUS is set if the descriptor's interrupt flag and the ring's interrupt
enable are both set, and the request slot is freed (the ring's credit is returned).
Records of different requests are written in any order.

When the record's page is not present (the completion grants no write
permission), a page request is sent for it (see `Page requests`_), and after a
successful response the page is translated again. If that page request fails,
the translation ends in an error completion, or the record's B response is not
OKAY, no interrupt is raised for it, the slot is freed, and the ring halts with
cause RECORD_FAULT or RECORD_ERROR.

Completion queues
~~~~~~~~~~~~~~~~~

The drive writes 16-byte completion entries into the CQ in the aperture. The
bridge consumes each queue in order from its head. The entry at the head is new
when its phase bit (dword 3 bit 16) equals the expected phase, which is one after
the drive is enabled and toggles each time the head wraps. The bridge writes the
new head to the drive's CQ doorbell after consuming entries.

An I/O completion whose CID names a tag with no command, or whose generation does
not match the tag's current command, is stale. It is dropped and counted in
STALE_CQE_COUNT and EVENT_STATUS[0]. A command that was ended by the containment
of its drive (see `Containment`_) before its completion arrived has no
completion of its own any more, so a completion that arrives for it later is
stale too, even while its tag still waits for its writes. A second completion
for a command that already has one is dropped and counted in DUP_CQE_COUNT and
EVENT_STATUS[1]. The SQHD of a stale or duplicate completion is still used.

A completion whose status field is non-zero with DNR (dword 3 bit 31) set makes
the request fail with DRIVE_ERROR. One with DNR clear is retryable, and its
command is replayed (see `Replay`_).

Admin completions with CID 0x8000 belong to the mailbox. Those with CID
0x4000 + t (t a tag, 0 to 1,023) answer the bridge's Abort of tag t. Any other
admin completion, and an Abort completion for which no Abort is outstanding, is
stale and counted in STALE_CQE_COUNT and EVENT_STATUS[0].

Drive doorbells
~~~~~~~~~~~~~~~

SQ tail and CQ head doorbells are 4-byte writes on ``m_up`` with AxUSER 0
(untranslated) and AxSIZE 2, to the address in the drive registers, carrying the
new index in bits [15:0] of the addressed dword. Doorbells are coalesced per queue:
at most one doorbell write per queue is outstanding, and when its B response
arrives a new one is written if the index has moved. The last doorbell written for
a queue always carries its latest index.

Aperture map
------------

The aperture is 128 MiB at APERTURE (aligned to 128 MiB). An aperture offset
splits into the tag in bits [26:17] and the byte offset within the tag's 128 KiB
window in bits [16:0]. A command never crosses a 128 KiB boundary of its virtual
address, so the virtual address of a byte at window offset o of tag t is the
command's virtual base with bits [16:0] replaced by o.

Control chunks
~~~~~~~~~~~~~~

The upper 64 KiB of the windows of tags 1016 to 1023 hold the queues of drive
d = tag - 1016 and the PRP lists. Those eight tags are only given commands that lie
in the lower 64 KiB of their window, so all 1,024 tags stay usable.

========= ========= ================================ ==========================
Chunk     Size      Contents                         Access
offset
========= ========= ================================ ==========================
0x0000    8 KiB     I/O SQ, 128 x 64 B               read by drive d
0x2000    2 KiB     I/O CQ, 128 x 16 B               written by drive d
0x3000    512 B     admin SQ, 8 x 64 B               read by drive d
0x4000    128 B     admin CQ, 8 x 16 B               written by drive d
0x8000    32 KiB    PRP lists of tags 128 d to       read by the tag's drive
                    128 d + 127, 256 B each
========= ========= ================================ ==========================

Entries at or beyond the configured depth, and every other chunk offset, are
reserved. With an odd I/O SQ depth the 128-byte beat that holds the last entry
also holds the reserved entry past the depth. Such a beat is answered OKAY, and
the entry past the depth reads as any value.

PRP entries
~~~~~~~~~~~

PRP1 is the aperture address of the command's first byte. When the command
touches one 4 KiB page, PRP2 is zero. When it touches two, PRP2 is the aperture
address of the second page. When it touches three or more, PRP2 points to the
command's PRP list at APERTURE + ((1016 + t / 128) << 17) + 0x18000 +
256 (t mod 128). Entry i of the list (8 bytes) is the aperture address of the
command's page i + 2, counting its first page as page 1, for every page after
the first. Later entries read zero. Lists are synthesized when read and never
stored. A command of a drive with SGL data pointers (FORMAT[24]) has no PRP
list.

Inbound access rules
~~~~~~~~~~~~~~~~~~~~

The requester of an access is the enabled drive whose REQUESTER matches AxUSER.

================================================ ==============================
Access                                           Outcome
================================================ ==============================
address outside the aperture                     DECERR, data discarded
no enabled drive matches AxUSER                  SLVERR, data discarded
any access from a contained drive                SLVERR, data discarded
AxSIZE not 7, AxBURST not INCR, more than four   SLVERR, data discarded
beats, or crossing 4 KiB
write to a data window whose tag has no live     SLVERR, data discarded
command, or of another drive, or outside the
command's byte range
write to the data window of a WRITE command      SLVERR, data discarded
(read-write build)
write to a READ command marked for replay or     OKAY, data discarded
aborted
write to a data window otherwise                 OKAY, data forwarded
write to the drive's own CQ or admin CQ, whole   OKAY, entries consumed
16-byte entries
CQ write with a partial entry, or to another     SLVERR, discarded
drive's chunk or a reserved offset
any other write in the aperture                  SLVERR, discarded
read of the drive's own SQ or admin SQ           OKAY, queue contents
read of a PRP list of a live tag of the drive    OKAY, synthesized entries
whose command has PRP data pointers (an
aborted command's tag stays live until its
completion entry is consumed)
read of a PRP list of a command with an SGL      SLVERR
data pointer
read of a data window (read-only build)          SLVERR
read of a data window (read-write build)         see `Write path`_
any other read in the aperture                   SLVERR
================================================ ==============================

Refused read bursts return every beat with the error and zero data. Each refused
access is counted in REJECT_COUNT and EVENT_STATUS[2].

A tag is live from the moment its command is placed in the SQ until the bridge
has checked the command's completion queue entry, or until the command is ended
by containment. A write whose AW is accepted after that is refused. The entry is
checked after it has passed the inbound CQ buffer, the completion queue and the
completion engine's request table. With no other entry, recovery event or
request update queued ahead of it, a write whose AW handshake comes 9 or more
cycles after the entry's last W beat is refused. Queued work delays the check
further.

A data write that the drive sends after its completion entry but whose AW is
accepted before the check is counted against the command and forwarded like any
other write. The record is written only after its B response, so such data
reaches memory before the record or not at all. The aperture address carries no
generation, so a write that arrives once the tag has been placed in the SQ for
its next command is taken as a write of that command if it lies in its byte
range. A replayed command makes its tag live again under the next generation
when it is placed in the SQ.

Translation
-----------

Every destination address and every completion address is translated through the
ATC, which asks the translation agent on ``ats_treq`` when it has no entry. The
ATC holds 2,048 entries of 4 KiB, 64 KiB and 2 MiB pages, tagged by PASID. A
translation completion with read or write permission is cached with its
permissions. An access never uses an entry without the permission it needs. It
counts as a miss and asks the agent again, and a new completion of the same
page size replaces the entry. A completion without the needed permission means
the page is not present. An error completion fails the access.

Each command is translated before it is placed in the SQ (pre-translation), and
the completion address is checked once before the request's first command. A
page that is not present at pre-translation leads to a page request (see
`Page requests`_). A destination page whose translation fails, or whose page
request fails, ends the request with TRANSLATION_FAULT once its submitted
commands are done. A completion address that fails in the same ways halts the
ring with cause CPL_FAULT.

An inbound write whose translation is not cached waits in the 128 KiB staging
buffer. If it has waited more than 256 cycles, or its translation comes back not
present or failed, it is discarded and its command is marked for replay
(EVENT_STATUS[3], REPLAY_COUNT). Later writes to a marked command are discarded
and answered OKAY. No page request is made from the inbound path, because the
replay's pre-translation makes it. An inbound write whose translation takes the agent
800 ns (267 cycles), which is longer than the staging limit, is therefore
discarded unless the translation was already requested, for example by the
pre-translation of its command.

A translation completion carries the size of its page, and the ATC caches the
translation at that size. Inbound writes and pre-translation use any cached entry
whose page holds the address, whether that page is smaller or larger than the size
that pre-translation recorded for the command. An inbound write whose translation
comes back with a page that holds its address takes that translation, whatever its
size, and is not replayed for it. A destination that is remapped while its command
is in flight, from 4 KiB pages to a 2 MiB page or the other way, therefore costs no
replay when the agent answers within 200 cycles. A lone miss is answered at most 20
cycles later than the agent's latency after its handshake, and the rest of the
staging limit is left for misses that queue behind others. The bridge asks the agent
for the pages of the new mapping as follows:

* A write to a page already held in the ATC makes no request.
* A write that finds no cached entry holding its address joins an outstanding
  request for the same 4 KiB page, and otherwise makes its own request.
* A request is answered with the page that holds its 4 KiB page, which then serves
  every later write within it.

With 4 KiB recorded and a 2 MiB page returned, each 4 KiB page first written before
the completion of the first request arrives makes one request, and later writes
within the 2 MiB page make none. With 2 MiB recorded and 4 KiB pages returned, each
4 KiB page written makes one request.

A request stops being outstanding when its completion is accepted, and the
translation is cached a few cycles later, or later still when other completions
wait to be cached. A write whose lookup is made before the translation is
cached and finds the request already completed joins nothing and makes a new
request for its page. This is a new request, not the same request sent again.
Once the translation is cached with write permission, writes within its page
make no request until an invalidation, a flush or a replacement removes it, or a
completion of the same page and size without write permission replaces it.
Without an invalidation, such a write therefore adds at most one request for its
4 KiB page, sent after the first request's completion was accepted, to the
counts above.
Each invalidation that covers the page adds at most two more requests to a run
of requests for it that follow each other's completions: the same request sent
again (or a write's request after the invalidation cleared the page) and one from
a write that races the caching of the next completion. Such a run therefore holds
at most two requests plus two for each covering invalidation.

The ATC places each translation in one of 256 sets of eight entries, chosen
from the PASID, the page number and the page size, so translations of one
address at different sizes are separate entries. A completion for a page that is
cached at the same size replaces that entry with the completion's permissions,
even when the entry is held or the completion grants less. Any other completion
takes an unused entry of its set when there is one, and otherwise replaces an
entry that is not held. A held entry that an invalidation cleared stays in use
until its new request has been made (see below). A translation is therefore
never replaced while at most seven others are cached and no cleared held entry
waits for its request.

The translation that pre-translation finds for a command's destination is held
in the ATC until the command is done. When an invalidation clears it first, its
entry stays held until then, and a translation later cached in that entry is
held with it. A completion whose set of eight entries is all held is not cached
except in the answering drive's micro-TLB, so writes from other drives to its
page each make a request. When an invalidation clears a held entry,
the bridge requests it again at once, without waiting for a write, so that the
command's later writes find the new translation cached or on its way. One
translation request is sent for the first 4 KiB page of each held entry cleared
(the base of a 2 MiB or 64 KiB entry), once no invalidation is being cleared.
This request is treated as a write that missed in that 4 KiB page. Writes and
pre-translations of the same 4 KiB page join it, a write to another 4 KiB page
of the cleared entry makes its own request unless a completion already holds
it, and no request is sent when one for the same 4 KiB page is already
outstanding. The requests that follow an invalidation are therefore one for
each held entry that it cleared plus those that the rules above give for the
writes. With eight held 4 KiB pages remapped into one 2 MiB page and no write
before the completions, that is eight requests. With one held 2 MiB page split
into 4 KiB pages, it is one request for the first 4 KiB page and one for each
other 4 KiB page written.

Invalidation
~~~~~~~~~~~~

An invalidation covers every cached translation of its PASID (or of every PASID
when pasid_valid is 0, or of everything when global is 1) whose page overlaps
the range. Clearing starts at once. Once every covered entry is cleared, the
invalidation waits until every access that was translated before the clear has
been acknowledged (data and record writes by their B response, source reads of
the write path and segment reads by their read beat), whichever page it used,
and then its itag is completed on ``ats_invcpl``. The bridge counts accesses per
translation epoch, not per page, so an invalidation also waits for slow accesses
to pages it does not cover. Invalidations are completed in batches, so several
itags often complete in one transfer.

No write is issued under a translation after the completion of an invalidation
that covers it. Accesses translated after the clear use a new translation.

Global invalidations and ranges of at most 4 KiB with pasid_valid 1 clear exactly
the translations they cover. Every other invalidation is applied by a sweep over
every set of the ATC. One that is accepted when no earlier invalidation applied
by the sweep is still open starts a sweep of its own, which clears exactly what
it covers while no other invalidation joins it. One accepted while an earlier
invalidation applied by the sweep is still open can join that sweep. A sweep
with several invalidations clears, until it has none left to apply, every
translation whose page overlaps the smallest naturally aligned range that holds
the ranges of all invalidations that joined it since it last had none, in every
PASID unless all of them have pasid_valid 1 and the same PASID. An invalidation
clears no other translation, so a translation cached outside these ranges stays
cached and writes within its page make no request. A completion that has not yet
been installed when an invalidation is applied can still be dropped
(`Invalidation rules`_, rule 3).

Every invalidation completes within 1,000 cycles of its acceptance, or within
1,000 cycles of the acknowledgement of the last access translated before its
clear, whichever is later, with up to 32 outstanding and in any mix. A staged
write that has not yet been given its translation does not delay an
invalidation. An invalidation therefore waits for an output master that refuses
writes only while a write translated before its clear is held there.

Page requests
~~~~~~~~~~~~~

A destination page or a completion address that is not present at
pre-translation (the completion grants no write permission) is sent as a page
request in a group of its own, and the request that needs it waits, holding no
translation slot, SQ entry or tag. A completion record whose page is not present
when the record is written is requested the same way, and its request keeps its
slot until the record is written or the ring halts. Other requests and
drives go on. At most
min(PRG_CREDITS, 32) groups are outstanding, and further page requests wait in order.
With PRG_CREDITS 0 no page request is sent and the page fails at once.

A response with code 0 (success) is followed by a new translation request for
the page, which merges with no earlier request and whose completion replaces any
cached entry. Every other code fails the page: 1 (invalid request), 15 (response
failure) and the reserved codes 2 to 14.
When the translation after a successful response again grants too little (the
page is gone again, or the permission is missing), another page request is sent.
While PRG_TIMEOUT is non-zero, a group whose response has not arrived PRG_TIMEOUT
cycles (plus at most 64) after its page request was sent fails as if it had
received response failure, is counted in PRG_TIMEOUT_COUNT and EVENT_STATUS[4],
and its slot is used again. A response that arrives for it later is dropped. A
non-zero PRG_TIMEOUT therefore bounds how long a missing response can hold a
request. With PRG_TIMEOUT 0 a group waits for its response for ever.

Replay
~~~~~~

A command is replayed when:

* the inbound router marked it (staging timeout, an inbound translation not
  present or failed, or a data write answered with an error B);
* the write path marked it (a source read whose translation timed out, was not
  present or failed, or that memory answered with an error);
* its completion has a non-zero status with DNR clear;
* it was aborted after a timeout (see `Timeouts and Abort`_).

A command is replayed only when it is done, that is when its completion entry
has arrived (or it was aborted and then completed) and every data write it was
counted for has been acknowledged. The same range, SLBA and drive are sent again on the same tag
with the next generation, after a new pre-translation (page requests apply). A
replay needs no tag other than its own and holds no translation slot while it
waits, so replays cannot deadlock against other requests' tags or slots, and a
ring whose requests are replaying does not stop other rings.

Each request may replay REPLAY_LIMIT times in all. A command that needs a replay
beyond the limit is done with status TIMEOUT if it was aborted, else DRIVE_ERROR
with its NVMe status if its status was retryable, else REPLAY_EXHAUSTED. A replay
whose pre-translation or page request fails ends the command with
TRANSLATION_FAULT. The request's status is that of its first failure.

An abort can reach the completion engine in the cycle in which its command
becomes done. The command counts as aborted when its abort arrives in that cycle
or earlier. It is then replayed, and past the limit it ends with TIMEOUT. An
abort that arrives in a later cycle is ignored, because the command has already
been decided. The command then ends as its completion status and the inbound
router's mark decide, so past the limit its status is DRIVE_ERROR or
REPLAY_EXHAUSTED.

Every accepted inbound byte lands at exactly one physical address, or is
discarded because its command is replayed.

Timeouts and Abort
~~~~~~~~~~~~~~~~~~

A command is timed from the cycle it is placed in its SQ until its completion
entry arrives. Its timeout expires TIMEOUT cycles (drive register, 0 disables)
after it was placed. The bridge visits one tag per cycle and finds a command
whose timeout has expired no earlier than the expiry and no later than 1,100
cycles after it. A command is found when it is counted in TIMEOUT_COUNT and
EVENT_STATUS[6] is set. The bound holds while TIMEOUT is non-zero and unchanged
since the command was placed and the drive is not contained (the commands of a
contained drive are ended by the containment instead). It does not depend on how
fast the bridge's other units take the recovery unit's events.

A found command is then aborted. Every later data write to it is discarded and
answered OKAY, and an Abort is placed in the drive's admin SQ. When the other
units take the recovery unit's events slowly, the abort follows the finding by
more than a few cycles. A found command whose completion entry arrives before
it has been aborted ends by that entry, and no Abort is sent for it. It stays
counted in TIMEOUT_COUNT.

How fast the other units take these events is not visible at the ports. They
take them slowly while the commands of a contained drive are being ended (see
`Containment`_), and no other stimulus at the ports is known that makes them
slow. An abort that meets its command's done cycle is a rule for the units
inside the bridge that a test at the ports cannot force.

An Abort is placed in the admin SQ with the dwords below.

====== ====================================================================
Dwords Contents
====== ====================================================================
0      opcode 0x08 in [7:0], CID 0x4000 + tag in [31:16]
10     [15:0] the drive's I/O queue ID, [31:16] the CID of the aborted
       command
other  zero
====== ====================================================================

At most min(Abort Command Limit + 1, 4) Aborts are outstanding per drive. Other
timed-out commands wait for one, already aborted. The aborted command is replayed
once its completion arrives and its writes are acknowledged, whatever its status.

An Abort whose drive is disabled when it reaches the admin SQ is discarded. It
is not counted, and it does not hold back mailbox entries or Aborts of other
drives. It never reaches the drive, even if the drive is enabled again. The
Abort still holds its place under the Abort Command Limit and counts as an
Abort that is never answered. A disabled drive posts no completions and starts
with empty queues when it is enabled again, so the aborted command cannot
complete, and the drive is contained as described in `Containment`_. The
command then ends with DRIVE_CONTAINED.

Containment
~~~~~~~~~~~

A drive is contained when an aborted command's completion has not arrived
TIMEOUT cycles after its Abort was placed, or an Abort has no completion after
TIMEOUT cycles. Then, from the cycle CONTAINED[d] reads one (EVENT_STATUS[7] is
set with it):

* new descriptors for the drive complete with status DRIVE_CONTAINED and no
  drive access;
* every access from the drive's requester is refused with SLVERR and counted;
* every command of the drive whose completion has not arrived ends as if it had
  completed with DRIVE_CONTAINED, and its tag is freed. It ends no earlier than
  its acknowledged writes have drained. The bridge visits one tag per cycle, so
  it reaches each of these commands within 1,024 cycles of the rise. It ends the
  command at that visit if its queues toward the completion records have room,
  and otherwise at a later visit, 1,024 cycles on for each visit without room.
  One such command, with no other completion record under way, ends within
  1,100 cycles of the later of the rise and the drain. Where several end at
  once, their completion records fill those queues, and some of the commands
  wait one or more further laps, as many as the memory's latency for the records
  requires. No bound on the end is given that holds for every memory latency;
* every part of a request on the drive that was not yet submitted, and every
  pending replay on it, is cancelled, including those waiting for translation,
  SQ space or a tag. A part waiting for a page response keeps its page-request
  group open and is cancelled when that response arrives or the group times out,
  without being submitted;
* each request completes exactly once, with DRIVE_CONTAINED unless an earlier
  failure was recorded.

Every containment is reported on its own. At most one CONTAINED bit rises in a
cycle, and EVENT_STATUS[7] is set in the cycle in which each bit rises. Drives
that meet a containment condition in the same cycle are contained one per cycle,
lowest drive number first.

Other drives and rings are not affected. To use the drive again the driver resets
it, which ends all of its old DMA, and clears CTRL[0] in the drive's own register
block. The contained bit clears within 1,100 cycles once that enable is low and
every command of the drive has ended. Setting the enable again before the bit
clears does not stop the release. The bit still clears within that bound, and
until it does the drive's new descriptors complete with DRIVE_CONTAINED and its
accesses are refused. No Abort and no mailbox entry is sent to a contained
drive, and its commands are not timed. Setting the drive's enable again starts
its queues empty. A mailbox command outstanding to the drive ends when the
drive is contained, and a SUBMIT ends at once until the bit clears (see
`Admin mailbox`_).

The release does not wait for parts of requests, and it does not end their
cancellation. A part of a request that was accepted before the drive was
contained is never sent to the drive, whether its answer arrives before or
after the bit clears and whether or not the drive is enabled again. Its
request completes with DRIVE_CONTAINED (or its earlier failure) once the
part's translation, page response or group timeout arrives, or, for a part
waiting for SQ space or a tag, once the part is next woken. This holds for a
request that was still queued between validation and the splitter when the
drive was contained. A command whose replay is pending has not ended, so the
release waits until that replay has been cancelled.

A completion entry for a command that containment has ended cannot reach the
bridge. From the cycle CONTAINED[d] reads one the drive's accesses are refused,
and a write that races the containment is handled either wholly before it or
refused with the drive's other accesses (see `Ordering`_).

Invalidation rules
~~~~~~~~~~~~~~~~~~

The invalidation, in-flight write and replay protocol was model-checked before
its RTL was written (Protocol models, section Counterexamples and the rules that
close them). The checks established the rules below, which the design keeps.

1. An access is counted in the current epoch in the cycle of the micro-TLB or
   SRAM read that gives its translation, and stays counted until its B response,
   or for a source read of the write path until its read beat returns.
2. An install into the micro-TLBs or the SRAM is dropped when a clear that
   covers it was applied between its read and its install. Micro-TLB entries are
   cleared no later than the SRAM set that holds them.
3. An invalidation marks stale every outstanding translation request whose
   2 MiB-aligned region overlaps the invalidated range, because its completion
   may return a 2 MiB page. A stale completion is discarded and the translation
   requested again. A request whose completion has been accepted but not yet
   installed is marked by the same rule, whatever the size of the page that it
   returned. That completion is not installed, and only the waiters that have
   not yet taken it are requested again, so a later access to its page can make
   a request even when the page lies outside the invalidated range. An
   invalidation marks a request at most once, and never one sent after the
   invalidation started to be applied. A sweep marks such a request when it
   visits the first of the three sets its completion can be installed in after
   the invalidation joined the sweep. A completion taken before that visit is
   cleared later in the same lap if it was installed before the visit, and is
   not installed if the visit marked it first. A translation request is
   therefore sent again at most once for each invalidation that covers it, where
   invalidations that share a sweep cover their merged range. Ranges of more
   than 4 KiB, ranges with pasid_valid 0 and whole-PASID invalidations are
   applied by the sweep. A global invalidation clears every entry and marks
   every request at once, and other ranges are applied by targeted probes.
4. A completion is handed only to the waiters whose addresses lie inside the
   returned page. Every other waiter is requested again at its own address.
5. A request stays subject to invalidation until its last waiter has taken the
   translation and its completion has been installed or dropped, and each waiter
   is counted in the current epoch when it takes it, whether or not the
   translation could be cached.
6. An entry without the permission an access needs counts as a miss.
7. The epoch advances from registered counters at least one cycle after the last
   clear of a batch, and never into an epoch whose counter is non-zero. A batch's
   completions wait until every epoch that was non-zero at the advance reads
   zero.
8. A successful page response always leads to a new translation request, which
   merges with no earlier request and whose completion replaces the entry.
9. The replay of a command whose inbound write found its page not present is
   submitted only after the page response for that page, which the replay's own
   pre-translation requests (see `Translation`_). A failed response turns the
   replay into a translation-fault completion.
10. Translation completions, invalidation requests and page responses are
    accepted whatever the inbound path, staging and the output masters are doing.

Power
-----

Each unit runs on its own gated copy of ``clk``. A small always-on power manager
closes a unit's clock once the unit and every unit that sends to it have been
idle for POWER_POLICY[31:16] consecutive cycles, counting a sender whose clock runs
as busy while one of its own senders is busy.
The enables of the clock gates and ``qactive`` come from flops, so a clock opens
in the cycle after the sign of work that needs it, such as a valid at an input
port or a busy unit upstream. Every clock runs from R3 of a reset until reset
ends (see `Clock, reset and builds`_).

A valid at any of the nine wake inputs (AXI4-Lite AW, W and AR; inbound AW, W and
AR; ``ats_inv``, ``ats_tcpl`` and ``ats_prgrsp``) opens every unit clock from the
next cycle on. The ready of an input port is low in every cycle in which the
clock of the unit behind it is gated, so no transfer is ever taken by gated
logic:

=============================== ===================
Input port                      Unit behind it
=============================== ===================
``s_axil`` AW, W and AR         registers
``s_axi`` AW, W and AR          inbound router
``ats_tcpl``                    ATC
``ats_inv`` and ``ats_prgrsp``  ATS engine
``m_mem`` and ``m_up`` B and R  master ports
=============================== ===================

A valid offered while the clock behind its port is gated therefore sees ready low
in its first cycle. From its second cycle on, the port's ready is the one it would
have with every clock running, unless the bridge is stopped. A valid offered while
that clock runs can be taken in its first cycle. The clock of the master ports
runs while a request is outstanding on ``m_mem`` or ``m_up``, and the ATC clock
while a translation request is outstanding, so a response or a completion that is
due is never held. Apart from this one cycle, gating is invisible at the ports,
and every transfer is taken and answered as with the clocks running.

An inbound write is accepted within 16 cycles of its AWVALID when the bridge
runs with its clocks gated, and within 16 cycles of the rise of ``qreqn`` when
the bridge was stopped. After 2,000 idle cycles at least 95% of the bridge's
flop bits, counted from the per-unit flop counts of synthesis, are behind a
closed clock gate.

The Q-channel follows the AMBA rules, and the controller must too: ``qreqn`` is
high when reset ends, and after a fall it rises again only in a cycle that follows
a cycle with ``qacceptn`` low or ``qdeny`` high.

========== ============================================================================
State      Behaviour
========== ============================================================================
run        ``qacceptn`` high, ``qdeny`` low. When ``qreqn`` falls, the bridge accepts
           if nothing is in flight (no request, walk, command, staged write, translation,
           invalidation, page request or outstanding access) and no valid is offered
           at an input port. Otherwise it denies. Pending descriptors are in flight
           from their doorbell on while their ring may fetch them, and not while the
           ring's enable or CTRL.enable is clear, its CREDIT is zero or it is halted.
           An Abort that a contained drive has not answered is in flight until the
           drive's contained bit clears, and so is the drive once it has been disabled.
accept     With POWER_POLICY[0] set the ATC is flushed first, so every cached
           translation is dropped. With it clear the ATC keeps its entries. Then
           ``qacceptn`` falls and the bridge is stopped.
stopped    Every unit clock is off and every ready output is low, so no transfer is
           taken. ``qactive`` is high from the cycle after an input valid is
           offered.
exit       When ``qreqn`` rises, ``qacceptn`` rises in the next cycle and the clocks
           run again. A transfer offered while the bridge was stopped can be taken
           in the cycle in which ``qacceptn`` rises.
deny       ``qdeny`` rises and stays high until ``qreqn`` rises, and falls in the
           cycle after. The bridge keeps running throughout.
========== ============================================================================

The bridge is busy, and denies a stop, while it fills its tag and request free
lists and clears its translation pin counts, that is during the first 2,048
cycles after reset (see `Clock, reset and builds`_).

``qactive`` is high in the cycle after any cycle in which a unit is busy or an
input valid is offered (AXI4-Lite AW, W or AR; inbound AW, W or AR; ``ats_inv``,
``ats_tcpl`` or ``ats_prgrsp``), in every state, and low otherwise. It comes from
a flop and never glitches. It is high from R4 of a reset until reset ends.

A quiesce request racing a doorbell, an inbound write or an invalidation is
decided by the cycle in which ``qreqn`` is seen low. If the valid is offered in
that cycle or the bridge is still busy with it, the request is denied. If the
valid comes later, the bridge is already stopped, ``qactive`` rises in the next
cycle, and the transfer is taken after the controller raises ``qreqn``. With
POWER_POLICY[0] set the decision is taken again once the flush is done, a few
cycles later, and a valid offered or taken during the flush also leads to a deny.

A rise of ``qreqn`` before the bridge has answered is a controller error. This
includes a rise during the ATC flush and a rise in the first cycle in which
``qacceptn`` is low or ``qdeny`` is high. The bridge then finishes the step under
way and answers for the new level of ``qreqn``:

* When ``qreqn`` rises during the flush or in the cycle after the flush, the
  request is decided once the flush is done, on the level ``qreqn`` has then.
  With ``qreqn`` high the bridge returns to run with ``qacceptn`` high and
  ``qdeny`` low, and neither stops nor denies.
* An answer already registered when ``qreqn`` rises is shown for that one cycle
  and withdrawn in the next, as after a normal exit or deny.

No transfer is lost or taken with a clock gated in either case.

Scatter-gather lists
--------------------

A descriptor with flag SGL (bit 1) gives its data buffer as an NVMe
scatter-gather list in the request's own address space instead of one
contiguous range at dst_va. Such a request still transfers (nlb + 1) x
2^FORMAT.lba_size bytes from consecutive blocks starting at slba, and the list
says where each part of them lands (READ) or comes from (WRITE, read-write
build). dst_va is then the address of the first segment of the list, and bytes
18-19 of the descriptor hold the number of descriptors in that segment minus
one. The bridge reads the list while it cuts the request into commands and
never copies it. SGL requests are allowed in both builds, for READ and, in the
read-write build, for WRITE.

List format
~~~~~~~~~~~

A segment is an array of 16-byte SGL descriptors, little-endian:

====== ============ ============================================================
Bytes  Field        Meaning
====== ============ ============================================================
0-7    address      buffer or segment address (ignored for a Bit Bucket)
8-11   length       length in bytes
12-14  reserved     ignored
15     identifier   [7:4] type, [3:0] sub-type, which must be 0 (address)
====== ============ ============================================================

====== ============== ===========================================================
Type   Name           Meaning
====== ============== ===========================================================
0      Data Block     the next length bytes of the transfer are at address
1      Bit Bucket     the next length bytes of the transfer are skipped (READ
                      only)
2      Segment        the list continues in the segment at address, of length
                      bytes
3      Last Segment   as Segment, and that segment is the last of the list
====== ============== ===========================================================

The first segment is dst_va with 16 x (bytes 18-19 + 1) bytes. A segment ends
either with a Segment or Last Segment descriptor, which leads to the next
segment, or without one, in which case the list ends there. Descriptors are used
in list order, and the blocks of the transfer are assigned to them in that
order: a Data Block of length L takes the next L / 2^lba_size blocks and a Bit
Bucket skips them.

The list obeys these rules:

* Every segment, the first included, is 16-byte aligned, 16 to 4,096 bytes long
  in a multiple of 16, and does not cross a 4 KiB boundary, so one translation
  covers it.
* A Segment or Last Segment descriptor is allowed only as the last descriptor of
  its segment. The segment that a Last Segment descriptor leads to holds none.
* The address of every Data Block, and the length of every Data Block and Bit
  Bucket, are multiples of the drive's LBA size. A Data Block's address plus its
  length does not pass 2^64.
* A Bit Bucket is not allowed in a WRITE request.
* Only types 0 to 3 with sub-type 0 are allowed.

A Data Block or Bit Bucket of length zero transfers nothing, and the address
rule still applies to such a Data Block. A Data Block may span any number of
pages.

Length
~~~~~~

The list is read only as far as the request's length, (nlb + 1) x
2^FORMAT.lba_size bytes. The walk keeps a running total of the Data Block and Bit
Bucket lengths it has passed, and the descriptor at which the total reaches the
request's length is the last descriptor of the walk. Only the part of it up to
the request's length is used. Nothing after it is read, checked or followed: a
later descriptor that breaks a rule, and a Segment descriptor after it whose
page is not mapped, cannot fail the request. The list may therefore be longer
than the transfer. If the list ends before the total reaches the request's
length, the request fails with detail SGL_LENGTH.

A request whose list holds no Data Block before its last descriptor (only Bit
Buckets, or Data Blocks of length zero) completes with SUCCESS and no drive
access.

Validation and cutting
~~~~~~~~~~~~~~~~~~~~~~

At validation (see `Validation`_) the first segment is checked in place of
DST_ALIGN: dst_va must be 16-byte aligned and the 16 x (bytes 18-19 + 1) bytes
from it must not cross a 4 KiB boundary, otherwise the request completes with
INVALID and detail SGL_SEGMENT (0x08) and no drive access. Every other rule of
the list is checked while the list is walked.

After the completion address has been checked, the request's commands are cut as
in `Commands`_, with one more limit: a command also ends at the end of its Data
Block. A Bit Bucket makes no command, so the drive never reads the blocks it
skips, and the next command's SLBA is advanced past them. Every command
therefore lies inside one Data Block and one 128 KiB-aligned range of virtual
addresses, and it is submitted, mapped in the aperture, counted, replayed and
completed like a command of a request without a list. Commands are cut in list
order, and they may be submitted to the drive and completed in any order, as
for every request.

The request's commands have been cut when the walk reaches the request's length,
or when the request ends with an error.

Segment reads and translation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each segment's page is pre-translated with read permission before the segment is
read, like a destination page: a page that is not present leads to a page
request with ``read`` 1 and ``write`` 0, a page request that fails or an error
completion ends the request with TRANSLATION_FAULT, and the request waits for a
page response without holding a translation slot, tag or SQ entry. The first
segment is pre-translated after the completion address has been checked, and the
next segment as soon as the walk has decoded the Segment or Last Segment
descriptor that leads to it, while the descriptors before it are still being
cut.

Segments are read in 128-byte beats. Each read is one beat (AxLEN 0, AxSIZE 7,
INCR) at a 128-byte aligned physical address, and the descriptors of the beat
that lie outside the segment are ignored. A beat is read only when every
descriptor of the list before it has been received and the running total of
those descriptors is still below the request's length. A beat is read from
``m_mem`` when its page is inside the local window, otherwise from ``m_up`` with
ARUSER ``2'b10``. Every beat read is translated again through the ATC, with read
permission, once the read can be issued. It is counted against the
current translation epoch from that translation until its read beat returns, so
an invalidation of a segment page completes only after every segment read
translated before its clear has returned, and no segment read is issued under a
translation after the completion of an invalidation that covers it. A segment
page that is not cached is requested from the agent. A segment page that has
become not present while the list is walked leads to a page request as at
pre-translation, and the request waits for its response: on success the read is
translated again, and on failure the request ends with TRANSLATION_FAULT.
Descriptors already read stay in use after an invalidation of their page,
because they were read before its completion.

At most 32 requests are walked at once, and at most four of them on one drive. A
further request with a list waits, holding no translation slot, tag or SQ
entry, until a walk ends, and requests without a list pass it. A walk ends when
the request's commands have been cut, on an error, or on the containment of the
drive, and its place is given to another request once every segment read of the
walk has returned. The data of such a read is discarded.

Errors of a list
~~~~~~~~~~~~~~~~

The first descriptor in list order that breaks a rule, or the end of the list
before the request's length, ends the walk. Every Data Block before it in list
order is transferred, and no command is cut for it or any later descriptor.
Commands already cut complete and drain, and the record then carries INVALID
with detail SGL_FORMAT (0x09) for a broken rule or SGL_LENGTH (0x0a) for a short
list. A segment read answered with SLVERR or DECERR ends the walk the same way
at the first descriptor of the segment in that beat, and the record carries SGL_ERROR (0x07).
Unlike other INVALID records, these follow drive accesses for the Data Blocks
before the error. A segment page that cannot be translated ends the request with
TRANSLATION_FAULT instead. Because the next segment is pre-translated while the
Data Blocks before its Segment descriptor are still being cut, any number of
those Data Blocks, from none to all, may have been transferred when that happens. An earlier failure of the request, such as a translation fault
of a data page or a failing NVMe command, keeps its status (see `Completion
record`_).

Drive-side SGL data pointers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

FORMAT[24] of a drive selects SGL data pointers for that drive's commands,
whether or not their request has a list. It must be written while the drive is
disabled, like the rest of FORMAT. A command of such a drive is placed in the SQ
with PSDT 01 (dword 0 bits [15:14]) and a data pointer that holds one Data Block
descriptor for the command's whole range in the aperture:

====== ====================================================================
Dwords Contents
====== ====================================================================
0      opcode in [7:0], PSDT 01 in [15:14], CID in [31:16]
6-7    aperture address of the command's first byte (as PRP1)
8      length of the command in bytes
9      zero (SGL identifier 0x00: Data Block, sub-type address)
====== ====================================================================

Dwords 1 and 10 to 12 are as for PRP data pointers. Such a command has no PRP
list, and a read of its tag's PRP list address is refused with SLVERR and
counted like any access outside a live mapping (see `Inbound access rules`_).
The drive reads and writes the command's data window exactly as for PRPs.

Scatter-gather lists and other operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============================================ =================================
Operation meeting a walk                     Outcome
============================================ =================================
invalidation of a segment page               segment reads translated before
                                             the clear are counted against
                                             it, later ones are translated
                                             again; buffered descriptors stay
                                             in use
page request for a segment page              the request waits for the
                                             response; other requests go on
replay of a command of an SGL request        the command's own range, SLBA and
                                             drive are sent again; the list
                                             is not read again
timeout and Abort of such a command          as for any command, then replay
containment of the drive                     the walk ends, no further command
                                             is cut, the request completes
                                             with DRIVE_CONTAINED unless an
                                             earlier failure was recorded
reset                                        every walk is forgotten, and
                                             segment reads in flight are
                                             abandoned like every other
                                             transfer
Q-channel request during a walk              denied, because a request is in
                                             flight
============================================ =================================

Write path
----------

The read-write build serves WRITE descriptors (opcode 0x01). A WRITE request
moves (nlb + 1) x 2^FORMAT.lba_size bytes from dst_va, the source, to drive ssd
starting at slba. It is validated, cut, submitted and completed exactly as a READ
request, with these differences:

* pre-translation needs read permission, and a page whose completion grants no
  read permission is not present and leads to a page request with ``read`` set
  and ``write`` clear;
* the command is an NVMe Write (dword 0 bits [7:0] = 0x01), with the same PRP
  entries, SLBA and block count as a Read of the same range;
* the drive reads the command's data window on ``s_axi`` instead of writing it.

A command is done when its completion entry has arrived, as for a READ command.
The read-only build refuses a WRITE descriptor at validation with status INVALID
and detail OPCODE.

Source reads
~~~~~~~~~~~~

A drive reads data of a WRITE command at the aperture addresses of its PRP
entries. In the read-write build a read of a data window (any aperture address
that is not in a control chunk) has the outcome below. The first matching row
decides, after the rules of `Inbound access rules`_ that come before the data
window rows (aperture, requester, containment and burst shape).

================================================ ==============================
Read                                             Outcome
================================================ ==============================
address not a multiple of 128                    SLVERR, counted as refused
tag has no live command, or the command belongs  SLVERR, counted as refused
to another drive
the command is a READ, or the burst is not       SLVERR, counted as refused
inside the command's byte range
the command is marked for replay or aborted      OKAY, zero data, no memory
                                                 access
otherwise                                        OKAY, data read from memory
                                                 beat by beat, below
================================================ ==============================

A write to the data window of a WRITE command is refused with SLVERR and its
data is discarded.

Each beat of an accepted read is a piece of 128 bytes. The piece at window offset
o of tag t reads the virtual address formed from the command's virtual base with
bits [16:0] replaced by o, in the command's PASID, with read permission. Each
drive has its own 16-entry write-path micro-TLB in front of the ATC. A piece is
read from its physical address as one beat (AxLEN 0, AxSIZE 7, INCR), from
``m_mem`` when the address is inside the local window and from ``m_up`` with
AxUSER ``2'b10`` otherwise. The pieces of one burst, and of different bursts, may
be issued and may return in any order. Beats are returned to the drive in order,
whole bursts in the order the reads were accepted on AR, as for every read of the
aperture.

A piece waits for room only on the port it is read from. While ``m_up`` accepts
no reads, pieces read from ``m_mem`` keep flowing at full rate. Pieces are
routed in translation order, however. Up to seven pieces can wait for a stalled
``m_up``, counting the one offered on its AR channel. A further translated piece
for ``m_up`` holds the pieces behind it until ``m_up`` takes reads again.

A piece whose translation is not cached waits for it without stopping other
pieces. If the translation has not arrived 256 cycles after the piece asked for
it, or it comes back not present (no read permission) or failed, the beat is
answered SLVERR with zero data and the command is marked for replay (see
`Replay`_). The replay's pre-translation makes the page request. A piece that
memory answers with SLVERR or DECERR is answered SLVERR with zero data, and its
command is marked for replay too. Such a faulted piece is not counted as
refused in REJECT_COUNT or EVENT_STATUS[2]. A marked command is counted in
REPLAY_COUNT and EVENT_STATUS[3] once per placement in the SQ, however often it
is marked, as for the inbound router.

Every source read is counted against the translation epoch of the translation
it used, in the cycle of the micro-TLB or ATC read that gave it, until its read
beat returns. An invalidation therefore completes only after every source read
translated before its clear has returned, and no source read is issued under a
translation after the completion of an invalidation that covers it.

At most 64 reads of the aperture are outstanding in the read-write build
(4 in the read-only build), and further reads wait for AR ready. Reads of SQ entries
and PRP lists share the R channel order with source reads, so they return after
source reads accepted before them.

Ordering
--------

The rules below fix the outcome wherever two operations meet on one address or
resource.

* Doorbells of one ring are applied in the order the register writes complete,
  and the last tail written wins.
* Descriptors of one ring are validated in ring order, and HEAD passes them in
  that order. A request's commands are placed in the SQ once its own
  translations have returned, and a request that waits for a page request holds
  back no other (see `Page requests`_), so requests of one ring, like those of
  different rings, reach the drives in any order. Requests, and records of
  different requests, complete in any order.
* Commands of one request may be submitted to the drive in any order, and the
  drive may execute them in any order.
* Inbound writes are counted against their command when their AW is accepted, so a
  drive that posts its completion entry after its data writes always has that data
  counted before the entry is seen. Data written after the entry is counted too
  while the entry has not been checked, and refused after that (see
  `Inbound access rules`_). It never reaches memory after the record.
* Every forwarded data write reaches memory once, at the physical address its
  translation gives. Forwarded writes reach memory in any order, two writes to
  the same address included, because every output burst takes an AXI ID of its
  own and the B on ``s_axi`` is sent before the write reaches memory. When a
  drive writes the same bytes twice, memory ends up holding either write's
  data.
* A request's record is written only after every data write of the request has
  been acknowledged, and its interrupt only after the record's B response.
* A stale or duplicate completion entry never changes a request's outcome.
* Translation completions, invalidation requests and page responses are accepted
  whatever the state of the inbound port, staging and the output masters.
* An inbound write translated before an invalidation's clear is counted against
  that invalidation, which completes only after the write's B response. A write
  translated after the clear uses the new translation. Which of the two a write
  racing the clear gets is free.
* Completions of invalidations accepted in different cycles may be sent in any
  order and together.
* A completion entry that arrives while data of its command waits in staging does
  not end the command before that data has been written or discarded.
* Page-request groups are sent in the order the waiting requests asked for them.
  Responses may arrive in any order.
* A doorbell, a descriptor or an inbound write racing a drive's containment is
  handled either as before or as after it, never partly.
* Drive reads of SQ entries and PRP lists never wait behind inbound writes.
* A source read translated before an invalidation's clear is counted against
  that invalidation, which completes only after the read's beat returns.
* Completion queue writes are never queued behind staged data.
* Completion records and doorbells share the master ports with data under
  round-robin arbitration, so none of them is starved.
* Segment reads share the read channels of the master ports with descriptor
  reads and source reads under round-robin arbitration. They may return in any
  order, and the walk uses the descriptors in list order.
* The commands of a request with a scatter-gather list are cut in list order and
  may be submitted and completed in any order. Requests with a list and
  requests without one, and walks of different requests, proceed in any order.
* A segment read translated before an invalidation's clear is counted against
  that invalidation, which completes only after the read's beat returns.

Errors
------

============================================== ================================
Event                                          Outcome
============================================== ================================
descriptor validation failure                  record INVALID with the detail
cpl_va not 16-byte aligned                     ring halts, CPL_ALIGN
cpl_va cannot be translated before submission  ring halts, CPL_FAULT, no record
descriptor read answered with an error         ring halts, FETCH_ERROR; HEAD
                                               stays at the first descriptor of
                                               the read
destination translation or page request fails  record TRANSLATION_FAULT
NVMe completion with DNR set                   record DRIVE_ERROR, nvme_status
NVMe completion with DNR clear                 command replayed; past the
                                               limit DRIVE_ERROR, nvme_status
staging timeout or failed inbound translation  command replayed; past the
                                               limit REPLAY_EXHAUSTED
data write answered with an error B            command replayed, as above
source read translation times out or fails     SLVERR beat, command replayed,
                                               as above
source read answered with an error             SLVERR beat, command replayed,
                                               as above
command timeout                                Abort, command replayed; past
                                               the limit TIMEOUT
drive stops answering                          drive contained, requests
                                               DRIVE_CONTAINED
record page request fails or error completion  ring halts, RECORD_FAULT
record write answered with an error B          ring halts, RECORD_ERROR
first segment misaligned or crossing 4 KiB     record INVALID, SGL_SEGMENT
scatter-gather list breaks a rule              record INVALID, SGL_FORMAT,
                                               after the Data Blocks before it
scatter-gather list shorter than the request   record INVALID, SGL_LENGTH
segment page not translatable                  record TRANSLATION_FAULT
segment read answered with an error            record SGL_ERROR
stale or duplicate completion entry            dropped and counted
refused inbound access                         SLVERR or DECERR, counted
============================================== ================================

A ring sets its IRQ_STATUS bit once, at the halt, whether or not its interrupt
enable is set, and does not hold it while it stays halted. A request already
accepted that meets CPL_FAULT, RECORD_FAULT or RECORD_ERROR while the ring is
halted sets the bit again. A halted ring fetches nothing until the halt is
cleared. Requests already accepted complete normally.

Halt causes in the ring STATUS register:

====== ===============
Code   Cause
====== ===============
0x01   FETCH_ERROR
0x02   CPL_ALIGN
0x03   CPL_FAULT
0x04   RECORD_FAULT
0x05   RECORD_ERROR
====== ===============
