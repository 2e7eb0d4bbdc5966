Registers (vgd_regs)
====================

``vgd_regs`` is the AXI4-Lite slave of the bridge. It holds every configuration
register, drives the configuration interface seen by the other units, forwards
doorbells, head writes and halt clears to the ring front end, owns the interrupt
and event status, and runs the eight admin mailboxes. The register map itself is
specified in the interface specification, section Register map.

Access handling
---------------

The write and read channels are independent. Each holds at most one access.

* A write latches AW and W separately, in either order or in the same cycle. AW
  and W ready drop once their half is held and rise again after the B handshake.
  When both halves are held the address is decoded and the write is applied at
  the next clock edge, which also raises ``bvalid``. The response stays until
  ``bready``.
* A read latches AR, decodes and selects the data in the next cycle, and
  registers ``rdata`` and ``rresp`` together with ``rvalid``. The data stays until
  ``rready``.

Both channels share one decoder that maps a byte address to a field code and a
ring, drive or dword index. The decoder answers "unmapped" for an address with
bits [1:0] non-zero, for any offset that the map does not list, and for ring,
drive and mailbox indices outside the implemented range.

============================ ===================================================
Condition                    Response
============================ ===================================================
unmapped or unaligned read   zero data, SLVERR
unmapped or unaligned write  SLVERR, nothing changes
write to a read-only field   SLVERR, nothing changes (ID, CAPS, VERSION,
                             counters, CONTAINED, ring TAIL, mailbox CQE)
write with ``wstrb != 4'hf`` SLVERR, nothing changes
ring HEAD write while the    SLVERR, no head write is forwarded
ring is enabled
SUBMIT while the mailbox is  SLVERR, nothing is sent
busy
============================ ===================================================

Reads of the mailbox SUBMIT offset return zero with OKAY.

Reset
-----

``rst_n`` is registered once in ``u_reset``, and every flop of the unit and of the
mailboxes is reset from that register. ``rst_n`` reaches no other logic. The flop
``running`` is cleared in reset and set at the first edge after it. Every ready
output is ``running`` combined with the holding flag where there is one, so the
readies are low from the unit's first reset edge and high in the first cycle after
reset (as defined in the interface specification, section Clock, reset and
builds). A transfer offered in that cycle is accepted. The valids and
``irq_group`` come from flops that are cleared in reset.

Storage
-------

Ring and drive fields are kept in one flop array per field, so every array stays
below the 4,096-bit limit for flops. The configuration interface needs all 64
rings and all 8 drives in parallel, so none of them can sit in a RAM.

=============================== ============ ===========
Array                           Entries      Bits
=============================== ============ ===========
ring base [63:12]               64           3,328
ring size, PASID, weight,       64 each      5, 20, 8,
credit, enable, irq enable                   11, 1, 1
drive fields (14 arrays)        8 each       2,920 total
mailbox SQE dwords              8 x 16       4,096
mailbox CQE dwords              8 x 4        1,024
=============================== ============ ===========

The ring HEAD, TAIL and STATUS fields are not stored here. Reads take them from
the ring front end through ``vgd_ring_ctrl_if``, and a doorbell read returns the
ring's tail the same way.

Ring control
------------

Doorbell, head and halt-clear writes become one-cycle pulses on
``vgd_ring_ctrl_if``, registered at the edge that applies the write and so
visible in the cycle in which ``bvalid`` rises. The ring front end updates its
state at the next edge, so a read issued after the B handshake sees the new value.

=================== ================================================
Write               Pulse
=================== ================================================
DOORBELL r          ``doorbell_valid``, ring r, tail = wdata[15:0]
ring HEAD r         ``head_write_valid``, ring r, value = wdata[15:0]
                    (only while the ring is disabled)
ring STATUS r, [0]  ``halt_clear_valid``, ring r
=================== ================================================

Interrupts and events
---------------------

IRQ_STATUS has one bit per ring. A bit is set by an ``irq`` transfer from the
completion engine (the sink is always ready outside reset) or by
``halt_event_valid`` from the ring front end. The eight EVENT_STATUS bits are set
by the pulses of ``vgd_stats_if``, bit 0 by ``stale_cqe`` or ``stale_admin``. Both
registers are cleared by writing one. A set and a clear
of the same bit in one cycle leave the bit set, so no event is lost.

``irq_group[g]`` is the OR of IRQ_STATUS bits 8g to 8g+7, registered once. It
follows IRQ_STATUS by one cycle and is low in reset.

The six event counters (STALE_CQE_COUNT, DUP_CQE_COUNT, REJECT_COUNT,
REPLAY_COUNT, TIMEOUT_COUNT and PRG_TIMEOUT_COUNT) increment by one on their
pulse and stop at 0xffffffff. A write to EVENT_STATUS does not clear them.

Admin mailbox
-------------

Each drive has 16 writable SQE dwords, a busy and a done flag, and four CQE
dwords. One output register feeds ``admin_sqe``.

1. A write to SUBMIT of an idle mailbox copies the 16 dwords into the output
   register, with dword 0 bits [31:16] replaced by the mailbox CID 0x8000, sets
   busy and clears done. The entry sent is the one present at SUBMIT. Later
   writes to the SQE dwords do not change it.
2. ``admin_sqe.valid`` stays high until the submission engine accepts the entry.
3. An ``admin_cqe`` transfer (always accepted outside reset) of a busy mailbox
   copies the entry into the drive's CQE dwords, clears busy and sets done. A
   completion for a mailbox that is not busy belongs to a command already ended
   and is discarded.
4. While a drive's CTRL enable is low or its ``contain.contained`` bit is set,
   its busy flag is cleared and done is left unchanged. A disabled drive answers
   nothing, and its admin queue starts empty when it is enabled again, so its
   mailbox command ends when the driver disables the drive. A contained drive
   refuses every access until its bit clears, also after it is enabled again,
   so its command ends at the containment.
5. A SUBMIT in either state clears done, leaves busy clear and sends nothing on
   ``admin_sqe``, so a command ended here never reaches the drive. An entry sent
   before a containment is dropped by the recovery unit, which drops every entry
   whose drive is disabled or contained when it reaches the head of its output
   queue.

Only one entry can wait in the output register. A SUBMIT to another idle mailbox
while it is occupied is held, with its B response delayed, until the register
empties. This keeps the sent entry equal to the one written without a second copy
of each mailbox.

The mailboxes sit in their own module, ``vgd_regs_mailbox``, and the field
codes and address decoder in the package ``vgd_regs_pkg``. The entry leaves on
``admin_sqe`` to the recovery unit, which merges it with Aborts.

Configuration outputs
---------------------

``vgd_cfg_if`` is driven straight from the flops. The ring records carry base,
size, PASID, weight, credit and enable. The ring interrupt enables travel only as
the vector ``ring_irq_enable``, which the ring front end and the completion
engine read. Ring WEIGHT is passed as written, and the ring front end treats zero
as one. SIZE is passed as written,
and the ring front end clamps it to 3..15. CONTAINED and drive CTRL[1] read the
recovery unit's ``contain.contained`` bits directly.

FORMAT[24] of each drive is one bit of the vector ``drive_sgl`` and selects SGL
data pointers for the drive's commands. Like the rest of FORMAT it is stored as
written and takes effect at once. CAPS[17] reads one in both builds, because
both accept scatter-gather lists, and VERSION reads ``VERSION_VALUE`` of the
package (0x00010001, release 1.1).

Idle
----

``idle`` is the unit's report to the power manager (see the Power manager document, section Idle of
a unit). It is a flop that is set only after two cycles in a row in which the unit holds no work and
none of its channels carries a valid or a pulse, so it is low in the cycle after any transfer. The
registers hold work while an AXI4-Lite access is in progress (from its first valid to the handshake
of its response), while a mailbox command is pending or outstanding at a drive, and while a ring
control pulse, a halt event, an interrupt, an admin entry or a statistics pulse is on a channel. An
interrupt or counter update that follows a pulse by a cycle is covered by the second quiet cycle.

Assertions
----------

``vgd_regs_checker`` is bound to every ``vgd_regs`` instance by
``vgd_regs_bind.sv`` and watches the following. Its reset is the unit's
registered reset ``unit_rst_n``, and a cycle counts as reset from the first edge
that samples it low up to and including the cycle after it rises. The checks
outside reset are armed only once that reset has been sampled low at two edges
in a row, because it and the register ahead of it start from random values at
power-up.

===================== ==========================================================
Property              Meaning
===================== ==========================================================
a_b_stable            B stays valid with the same response until ``bready``
a_r_stable            R stays valid with the same data until ``rready``
a_admin_sqe_stable    ``admin_sqe`` holds valid and data until ready
a_bresp_legal         B is OKAY or SLVERR
a_b_after_aw_and_w    B only after both AW and W were accepted
a_r_after_ar          R only after AR was accepted
a_no_second_aw        no second AW while a write is held
a_no_second_ar        no second AR while a read is held
a_quiet_in_reset      every ready and valid output and ``irq_group`` low in reset
a_mailbox_abandon     a mailbox of a disabled or contained drive is not busy in
                      the next cycle unless it was just submitted
===================== ==========================================================

Unit testbench
--------------

``dv/unit/regs/run.sh`` builds the unit with its checker under Verilator twice,
as the read-only build and as the read-write build (``WRITE_PATH`` = 1), and
runs twelve tests on fixed seeds in each. The read-write build reports its
results with the suffix ``_rw`` and expects CAPS[16] set. Expected values come from a table of the register
map written from the interface specification and from a model of the
configuration fields, not from the RTL. The drive fields are read from the
per-field arrays of the configuration interface and the ring interrupt enables
from ``ring_irq_enable``.

A reset of the testbench holds ``rst_n`` low and then high for two more cycles,
because the unit's reset register ends the reset one edge after ``rst_n`` rises
and the flops leave their reset values at the next edge. Every cycle the
testbench requires the readies low when ``rst_n`` was low two edges before, and
``irq`` and ``admin_cqe`` ready otherwise.

====================== =========================================================
Test                   What is checked
====================== =========================================================
reset_values           every register's reset value, CAPS (with [17] set) and
                       VERSION 0x00010001, mailbox status, configuration
                       outputs, ``irq_group``
read_write             every RW register with random and inverted data through
                       its write mask, and the matching configuration field
                       (FORMAT[24] against ``drive_sgl``)
slverr                 unmapped, unaligned, read-only and partial-strobe accesses,
                       with no side effect
w1c_and_counters       IRQ_STATUS from ``irq`` and halt events, W1C, EVENT_STATUS
                       [3:0] and their four counters, set winning over clear
irq_group              group output per ring group, one cycle behind the status
ring_control           HEAD, TAIL, STATUS and doorbell reads, doorbell, head-write
                       and halt-clear pulses, HEAD refused while enabled
mailbox                SQE round trip with CID replacement, busy, SUBMIT refused
                       while busy, CQE capture, done W1C, two back-to-back
                       submits, a completion while idle discarded
containment            CONTAINED and CTRL[1] follow ``contain``, CTRL[1] is
                       read-only, a containment ends the mailbox commands of
                       two enabled drives with done clear while a drive that is
                       not contained stays busy, a SUBMIT to a contained drive
                       (enabled throughout, or disabled and enabled again) ends
                       with done clear and sends nothing on ``admin_sqe``,
                       disabling a drive that is not
                       contained ends its command, SUBMIT sets busy again once
                       the bit clears, TIMEOUT_COUNT, STALE_CQE_COUNT and
                       EVENT_STATUS[0], [6] and [7] from the recovery pulses
channel_order          AW before W, W before AW, same cycle
backpressure           random B and R ready delays on random registers
reset_mid_access       reset with AW held and R pending, an access in the first
                       cycle after reset, a stale W dropped by reset
random_traffic         2,000 random reads, writes, partial writes and refused
                       accesses against the model
====================== =========================================================

Counter saturation at 0xffffffff is not exercised, because reaching it takes
2^32 pulses and the testbench has no access to the counter flops. The testbench
ties ``stats.prg_drop`` and ``stats.prg_timeout`` low, so EVENT_STATUS[4] and [5]
and PRG_TIMEOUT_COUNT are checked only at their reset values.

All twelve tests passed under ``make test`` in the CI run of commit 8000bb8,
whose RTL is that of f44da44 (Viborg-GDS test plan, section Top-level tests,
Results). With FORMAT[24], CAPS[17] and VERSION 0x00010001,
``dv/unit/regs/run.sh`` passed all twelve in both builds (24 runs).

On the RTL of commit b09c4b4, ``dv/unit/regs/run.sh`` passed all twelve tests
in both builds (24 runs). On the RTL of 750e4e9, which sent the entry of a
SUBMIT to a contained drive and took a completion while idle, ``containment``
and ``mailbox`` failed in both builds on those two checks, and on the RTL of
9811803 ``containment`` failed on the mailbox of a contained enabled drive,
which still read busy.
