Submission engine (vgd_sub)
===========================

The submission engine owns the I/O and admin submission queues of the eight
drives. It turns each command from the splitter into an NVMe Read entry, writes
it at the drive's SQ tail, rings the drive's SQ tail doorbell upstream and answers
the drives' reads of their queues and PRP lists.

Queue accounting
----------------

Each drive has a tail, a head and a held count in flops. The held count is the
number of reserved slots plus the entries in the queue. A reservation is granted
while held is below ``depth_m1``, so the queue never holds more than depth - 1
entries. A command moves a slot from reserved to occupied and leaves held
unchanged. A new head from ``sq_head`` lowers held by the entries it frees,
counted modulo the configured depth. While a drive is disabled its tail, head,
held count, admin indices and last doorbell value are held at zero, so a
re-enabled drive starts with empty queues.

``sq_reserve.ready`` is a combinational function of the presented drive. The
splitter offers a reservation for one cycle and takes the offer back when it is
not granted. This differs from the generic stream rule and is used only on this
channel. ``admin_sqe.ready`` is likewise a function of the presented drive and is
low while that drive's admin SQ holds seven entries. Whether each admin SQ is
full is kept in a flop, computed from the indices of the next cycle, so the
presented drive only selects one of eight flags. ``command`` and ``sq_head``
are always accepted once out of reset.

``rst_n`` is registered once in ``u_reset``, and every flop of the unit and its
submodules is reset from that register. ``rst_n`` reaches no other logic. Every
ready output is gated by a flop ``running`` (the aperture reader has its own),
which is cleared in reset and set at the first edge after it, so the readies are
low from the unit's first reset edge and high from the first cycle after reset
(as defined in the interface specification, section Clock, reset and builds).
The unit reads the ``sub`` view of the configuration interface: the aperture
base and each drive's enable, queue depth and doorbell addresses.

Entry build
-----------

An accepted command is first registered at the input. In the next cycle the
entry is built at the drive's tail, the tail advances, and the entry, its row and
bank are registered at the memory inputs. The memory write follows one cycle
later, so the entry is in the SQ two cycles after the command is accepted. The
doorbell logic reads a copy of each tail delayed by one cycle, so a doorbell
never names an entry before it is written. PRP1 is the aperture address of the first byte. PRP2 depends on the 4 KiB
pages the command touches in its window:

========= ==========================================================
Pages     PRP2
========= ==========================================================
1         zero
2         aperture address of the second page of the window
3 or more list pointer, chunk of tag / 128, offset 0x18000 + 256 (tag mod 128)
========= ==========================================================

All three are concatenations of the aperture base, the tag and page bits, so no
adder sits on the write path apart from the last-byte sum and a 5-bit page increment. The first and last
window page of the tag are written to a 1,024 x 10 bit memory with the entry.
A list read returns entry i as the page first + 1 + i while that page is at most
the last page, and zero after it. Entry 0 is therefore the second page of the
command, as NVMe requires when PRP2 is a list pointer.

A command with ``sgl`` set (its drive has FORMAT[24] set) gets an SGL data
pointer instead. The entry then differs from a PRP entry in three fields:

====== ===========================================================
Dwords Contents
====== ===========================================================
0      PSDT 01 in bits [15:14]
8      command length in bytes
9      zero, the identifier of a Data Block with sub-type address
====== ===========================================================

Dwords 6 and 7 still carry the aperture address of the first byte, and PRP2 is
not written. The page memory is written for such a command too. Its list is
never read because the inbound router refuses list reads of a tag with an SGL
data pointer.

Admin entries (mailbox commands from the registers and Aborts from the recovery
unit) are written at the admin tail as they arrive. Their senders set the CID:
0x8000 for the mailbox, 0x4000 + tag for an Abort.

Memories
--------

=================== ================ ============================================
Memory              Size             Use
=================== ================ ============================================
I/O SQ, even bank   512 x 512 bits   entries with even index, row {drive, index/2}
I/O SQ, odd bank    512 x 512 bits   entries with odd index
admin SQ, two banks 32 x 512 bits    same split for the admin queues
list pages          1,024 x 10 bits  first and last window page per tag
=================== ================ ============================================

Every memory is a one-read one-write wrapper. The even and odd banks let one
128-byte read beat take two entries in one cycle, and commands and mailbox
entries only use the write ports, so drive reads never wait on writes.

Aperture reads
--------------

The reader takes one ``aperture_read`` at a time and steps its beat address once
per issued beat. The chunk offset selects the I/O SQ (0x0000), the admin SQ
(0x3000) or the PRP lists (0x8000). Any other offset is answered with zero data
and SLVERR, although the inbound router is expected to have refused it already.
The memories are read in the issue cycle, and the beat is assembled from the
memory outputs in the next cycle and pushed into a three-entry output queue.
A beat is issued only while the queue has room for it and the beat already in
flight. That sustains one beat per cycle while ``aperture_rdata`` is ready and
stops at once when it is not. ``aperture_read.ready`` rises in the cycle the last
beat of the current burst issues, so single-beat reads also run back to back.
Bytes are returned at their aperture byte lanes and a beat always carries the
whole 128-byte line.

Doorbells
---------

Sixteen queues (eight I/O SQs and eight admin SQs) share one write engine. A
queue is due when its drive is enabled, its tail differs from the value last
written and no doorbell of the queue is outstanding. A round-robin picker loads
one due queue into the AW and W registers, records the tail it sends and marks
the queue outstanding until a B with its ID returns. The AXI ID is the queue
number. The write is a single 4-byte beat (``aw_size`` 2, ``aw_len`` 0,
``aw_user`` untranslated) to the configured doorbell address with the tail in
bits [15:0] of the addressed dword and strobes for those four bytes only. When
the B returns and the tail has moved on, the queue is due again, so the last
doorbell of a queue always carries its newest tail.

Idle
----

``idle`` is the unit's report to the power manager (see the Power manager document, section Idle of
a unit). It is a flop that is set at the end of the second of two cycles in a row in which the unit holds
no work and none of its channels carries a valid or a pulse, and at no other time, so it is low in
the cycle after any transfer. The
submission engine holds work while a command is being written into its SQ, while a doorbell write is
due, in progress or waiting for its response, and while an aperture read is being served. Entries
waiting in an SQ for the drive do not hold the unit awake, because the drive's fetch arrives on the
inbound port, which wakes the bridge.

Assertions
----------

The checker ``vgd_sub_checker`` is bound to the unit in simulation, with the
unit's registered reset ``unit_rst_n`` as its reset. A cycle counts as reset from
the first edge that samples it low up to and including the cycle after it rises.
The checks outside reset are armed only once that reset has been sampled low at
two edges in a row, because it and the register ahead of it start from random
values at power-up.

============================= ===================================================
Property                      Meaning
============================= ===================================================
a_held_limit                  held never exceeds depth_m1 on an enabled drive
a_occupied_within_held        occupied entries never exceed held
a_tail_in_depth               the tail stays inside the configured depth
a_command_reserved            every command lands on a reserved slot, checked
                              where the tail advances
a_admin_room                  no admin entry is written into a full admin SQ
a_reserve_enabled             no reservation is granted on a disabled drive
a_rdata_stable                read beats stay stable until taken
a_aw_stable, a_w_stable       doorbell channels stay stable until taken
a_one_doorbell_per_queue      at most one doorbell per queue is outstanding
a_doorbell_id                 doorbell IDs name one of the sixteen queues
a_quiet_in_reset              every valid and ready output low in reset
============================= ===================================================

Unit testbench
--------------

``dv/unit/sub/run.sh`` builds the unit with its checker and runs seven tests on
fixed seeds. A reset of the harness holds ``rst_n`` high for two more cycles after
it rises, because the unit's reset register ends the reset one edge later and the
flops leave their reset values at the next edge. The harness plays the splitter, the completion engine, the drives'
queue reads and the upstream port. It checks every reservation against its own
occupancy model (granted exactly while occupied + reserved < depth - 1), every
entry and list entry read back through the aperture against entries it builds
from the command (one command in four has an SGL data pointer), every
doorbell's fields and strobes, that no queue has two
doorbells outstanding, and that after traffic stops the last doorbell of every
queue carries its tail.

The harness also checks ``idle`` in every cycle. Its model counts a cycle as
quiet when no channel carries a valid and the unit holds none of the work listed
under Idle: a command taken in either of the two cycles before, an aperture read
not yet answered in full, an enabled queue whose tail differs from the tail of
its last doorbell, or a doorbell not yet taken or not yet answered. Cycles in
reset are not quiet, and the first cycle after the reset register releases the
unit is. ``idle`` must be high exactly after two quiet cycles in a row.

===================================== ==============================================
Test                                  Content
===================================== ==============================================
sub_random_light_backpressure         random traffic, 90% ready on the outputs,
                                      at least 50 SGL entries read and compared
sub_random_heavy_backpressure         random traffic, 25% ready, long B delays,
                                      at least 50 SGL entries read and compared
sub_reservation_limits                depths 2 to 128, reserve until refused, free
sub_admin_mailbox                     fill every admin SQ to seven, entry held
sub_reenable_restarts_queues          disable and re-enable two drives, new depth
sub_reset_mid_traffic                 three resets under traffic, accesses in the
                                      first cycle after each
sub_idle                              six resets, each followed by eight quiet
                                      cycles, a burst of traffic, a drain and four
                                      more quiet cycles, with at least 12 rises
                                      of idle
===================================== ==============================================

Entries of the I/O SQ are compared only while they lie between head and tail,
and a list is compared only for a tag whose command is still in the queue. Both
are compared only once a doorbell covering the entry has been received, because
a drive reads no entry before its doorbell.

``dv/unit/sub/run.sh`` passed all six tests with SGL data pointers in the
random traffic. The same run on a copy whose dword 8 carried the length minus
one failed five of them on the entries read back.
