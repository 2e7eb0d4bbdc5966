Completion engine (vgd_cpl)
===========================

The completion engine consumes the drives' completion queues, fences each
command on its outstanding data writes, keeps the request table, writes the
16-byte completion records and the CQ head doorbells, and releases request
slots to the ring front end. It is built from four blocks behind the unit's
port list.

============== ================================================================
Module         Contents
============== ================================================================
vgd_cpl_cq     CQ memories, per-slot phase bits, heads and expected phases,
               consumer, doorbell state per queue
vgd_cpl_tag    two copies of the tag fields the unit needs, submitted and
               received bits per tag, entry check, fence completion
vgd_cpl_req    request table and its read-modify-write pipeline
vgd_cpl_record record translation, record and doorbell writes, responses,
               retirement of requests
============== ================================================================

Memories and tables
-------------------

=============================== ============== ===============================
Store                           Size           Kind
=============================== ============== ===============================
I/O CQs                         1,024 x 128    vgd_ram_1r1w, {drive, slot}
Admin CQs                       64 x 128       vgd_ram_1r1w, {drive, slot}
Phase bit per CQ slot           1,024 + 64     flops
Tag check copy (rid, gen)       1,024 x 16     vgd_ram_1r1w
Tag fence copy (rid, slot, pin) 1,024 x 22     vgd_ram_1r1w
Submitted, received per tag     2 x 1,024      flops
Request table                   1,024 x 147    vgd_ram_1r1w
Record slots                    32 x 81, 32 x  flops, indexed by translation
                                58, 32 x 3     id
=============================== ============== ===============================

A request table row holds the ring, cpl_tag, cpl_va[63:4], PASID, interrupt
flag, first failing status, detail, NVMe status field, the count of commands
cut and not yet done (11 bits), whether the last command has been cut, and a
drop flag. Every table is updated by index. Nothing is searched.

Completion queues
-----------------

A ``cqe`` transfer writes the entry into its CQ memory at the given slot and
copies its phase bit (dword 3 bit 16) into a flop. The entry at a queue's head
is new when that flop equals the queue's expected phase, so the check needs no
memory read. ``cqe`` is always accepted out of reset.

The consumer picks one queue with a new head entry per cycle by round robin
over the sixteen queues (eight I/O, eight admin) and advances its head at once.
The memory read of the picked slot is issued from flops in the next cycle, so the
memory address does not depend on the arbiter. The head wraps at ``depth_m1`` for
I/O queues and at 7 for admin queues, and the expected phase flips at each wrap.
The next head of every queue is formed before the pick, and the grant only selects
it. A queue is picked only while the four-entry output FIFO has room for its entry
and for the two reads already in flight.

A rising ``cfg.drive[d].enable`` clears the drive's phase flops, sets both heads
to zero and the expected phases to one, and clears pending doorbells. Clearing
the phase flops is what keeps entries left in the memory from an earlier use of
the queue from being taken as new.

Entry check
-----------

The check stage reads the tag check copy at the CID's tag and compares the
generation in the next cycle. A tag write in the cycle of that read is
forwarded, because the memory returns the old row. Every consumed entry sends
``sq_head`` with its SQHD (admin=1 for the admin queue).

================================ ==============================================
I/O entry                        Result
================================ ==============================================
tag not submitted, or generation stale: dropped, ``stats.stale_cqe`` pulse
differs
tag already has its entry        duplicate: dropped, ``stats.duplicate_cqe``
                                 pulse
otherwise                        tag marked received, status event to the
                                 request table
================================ ==============================================

An admin entry with CID 0x8000 goes to ``admin_cqe``. Any other admin CID is
counted as stale. Those are Abort completions, which belong to the recovery
unit and are not handled in this release.

Request table pipeline
----------------------

Four sources update the table: ``open``, ``cut``, status events from the entry
check and done events from the fence stage. One event is taken per cycle. An
open always goes first and the other three take turns by round robin. An open
is accepted before the splitter can send the request's first cut, but the two
inputs have separate skid buffers, so without this priority a cut could reach
the table ahead of its open.

The table is read in the grant cycle and written one cycle later. The row
written in the previous cycle is forwarded when the same RID is read again,
because the memory returns old data for a row written in the cycle of the
read.

========== =================================================================
Event      Update
========== =================================================================
open       row rewritten. With immediate=1 the status and detail are taken
           from the open, the last flag is set and the request is done.
cut        count plus ``command``, last flag set on ``last``, a non-zero
           status is kept when no failure is recorded yet, ``halt`` sets the
           drop flag. Done when ``last`` leaves the count at zero.
status     a non-zero status field records DRIVE_ERROR and the field if no
           failure is recorded yet. ``fence_arm`` is sent from this stage.
done       count minus one. ``replay`` records REPLAY_EXHAUSTED if no failure
           is recorded yet. Done when the count reaches zero after the last
           cut.
========== =================================================================

Because ``fence_arm`` leaves only after the status is in the table, a command's
done event can never overtake its own status. The first failure to reach the
table wins. A done request is pushed with its whole row into a four-entry
finish FIFO. A request can only become done on the event that brings it there,
so it completes exactly once.

Fence stage
-----------

``fence_done`` reads the tag fence copy (again with the tag write forwarded),
clears the submitted bit, and sends ``tag_free``, ``unpin`` when the tag was
pinned, and a done event. ``fence_done`` is accepted while the three FIFOs have
room, which depends on flops only.

Records
-------

A finished request takes one of 32 record slots. The slot number is the
translation id, and ``record`` is asked for cpl_va with need_write=1 and
pin=0. The answer is stored by id. A round robin picks one translated slot per
cycle, forms the physical address from the page base and the cpl_va bits below
the page size, and in the next cycle routes it. Pages in
[``hbm_base``, ``hbm_limit``) go to ``mem_wr``, all others to ``up_wr`` with
aw_user AT_TRANSLATED. The write is one beat with AxSIZE 7, the 16-byte
record repeated in every lane and the strobes selecting its 16 bytes. The
AXI id is the slot number with bit 5 clear. NOPIN is treated as a hit.

A response records OKAY or not in the slot. A round robin over written slots
and two other sources (dropped requests from the finish FIFO and record
translation faults) takes turns into a single retirement register.

=========================== ==================================================
Outcome                     Messages, in order
=========================== ==================================================
record B OKAY               ``release_record``, ``irq`` when the descriptor
                            asked for it and ``cfg.ring[r].irq_enable`` is
                            set, then ``release_rid``
record B not OKAY           ``release_record``, ``halt`` RECORD_ERROR, then
                            ``release_rid``
NOT_PRESENT or FAULT        ``halt`` RECORD_FAULT, then ``release_rid``
cut with halt=1             ``halt`` CPL_FAULT, then ``release_rid``, no
                            translation and no record
=========================== ==================================================

``release_rid`` is offered only after the other messages of the request have
been taken. At best one request retires every three cycles, when no output is held
back.

Doorbells
---------

Each of the sixteen queues has a dirty bit, set when the consumer advances the
head, and a busy bit, set while its doorbell write awaits its B. A round robin
picks a dirty queue that is not busy and writes the current head to
``cq_doorbell << 2`` or ``acq_doorbell << 2`` on ``up_wr`` with AxSIZE 2,
aw_user AT_UNTRANSLATED and the head in bits [15:0] of the addressed dword. The
AXI id is {1, 0, admin, drive}. A head that moves while the write is
outstanding leaves the queue dirty, so a new doorbell follows the B. The
upstream write slot alternates between doorbells and records when both wait.

Reset and handshakes
--------------------

Every control flop is reset, including the phase flops and the record slot
states. Every valid output and every ready is combined with ``rst_n``, so all
are low in every cycle of reset. ``open`` and ``cut`` enter through skid
buffers, so their ready is registered.

Assertions
----------

vgd_cpl_checker is bound to vgd_cpl by vgd_cpl_bind. It checks that every
source holds valid and data until ready, that the request count never
underflows or overflows and no cut follows the last one, that translation
answers and write responses match a slot in the right state, that
``release_rid`` is never offered beside ``irq`` or ``halt``, the shape of
record and doorbell writes, and that nothing is offered or accepted in reset.

Unit testbench
--------------

dv/unit/cpl/run.sh builds tb_cpl_top and tb_cpl.cpp with the checker and runs
eight tests on fixed seeds. The harness models the ring (opens), the splitter
(tag writes and cuts), the drives (entries in order with phase, random status,
stale and duplicate entries, admin entries, doorbell-limited queue space), the
inbound router (fence with random delay and replay), the ATC record port
(random result, page size, epoch and latency) and both memories (random B
latency and errors). An independent model checks each request: one record
after every command is done, the record bytes and address, a status that no
other recorded failure provably precedes, and the order of release, interrupt
and halt messages. It also checks SQHD and admin entries per queue, stale and
duplicate counts, doorbell values and coalescing, unpins, tag frees and epoch
releases.

=================== ===========================================================
Test                Content
=================== ===========================================================
directed_one_drive  one drive, no errors, full ready
random_traffic      eight drives, random depths, all error kinds
small_queues_wrap   depths 2 to 4, so heads wrap and phases flip often
errors_and_halts    high rates of every error, stale and duplicate entry
backpressure        every ready at 25%
reset_mid_traffic   four resets under traffic, an open and an admin entry in
                    the first cycle after each
drive_reenable      idle drives disabled and enabled again under traffic
completion_rate     immediate requests with full ready, must retire at least
                    one per four cycles
=================== ===========================================================

All eight pass (``dv/unit/cpl/run.sh``, 3.44 cycles per request in
completion_rate). Two faults were applied to copies of the RTL to see the tests
fail: without the request table forwarding, six tests fail, and without the
phase clear on enable, drive_reenable fails.

Limits of this release
----------------------

Replay is not built. A ``fence_done`` with replay=1 fails the request with
REPLAY_EXHAUSTED as if the replay limit were zero. Admin completions other than
the mailbox CID are counted as stale until the recovery unit exists. The design
assumes that the splitter hands over a command's cut before the command reaches
the submission engine, so that a done event never reaches the table ahead of
the cut that counted it.
