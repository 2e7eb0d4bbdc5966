Completion engine (vgd_cpl)
===========================

The completion engine consumes the drives' completion queues, fences each
command on its outstanding data writes, decides whether a finished command is
replayed, keeps the request table, writes the 16-byte completion records and the
CQ head doorbells, and releases request slots to the ring front end. It is built
from six blocks behind the unit's port list.

============== ================================================================
Module         Contents
============== ================================================================
vgd_cpl_cq     CQ memories, per-slot phase bits, heads and expected phases,
               consumer, doorbell state per queue
vgd_cpl_tag    two copies of the tag fields the unit needs, per-tag state
               bits, retryable status per tag, entry and recovery event
               check, fence completion
vgd_cpl_req    request table and its read-modify-write pipeline, replay
               decision
vgd_cpl_replay replay queue in front of the ``replay`` source
vgd_cpl_record record translation, record and doorbell writes, responses,
               retirement of requests
vgd_cpl_page   page requests for record pages that are not present, and the
               match of their answers to the waiting slots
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
Retryable status per tag        1,024 x 15     vgd_ram_1r1w
Submitted, received, aborted,   4 x 1,024      flops
contained per tag
Request table                   1,024 x 151    vgd_ram_1r1w
Replay queue                    1,024 x 20     vgd_ram_1r1w
Record slots                    32 x 81, 32 x  flops, indexed by translation
                                55, 32 x 63,   id
                                32 x 4
=============================== ============== ===============================

A request table row holds the ring, cpl_tag, cpl_va[63:4], PASID, interrupt
flag, first failing status, detail, NVMe status field, the count of commands
cut and not yet done (11 bits), the replay count (4 bits), whether the last
command has been cut, and a drop flag. Every table is updated by index. Nothing
is searched.

Channels
--------

The channels below were added for replay, recovery and record page requests.
The others are listed in the interface specification.

=================== ======== ================= =====================================
Port                Kind     Type              Use
=================== ======== ================= =====================================
``replay``          source   replay_t          a done command to re-issue on its tag
``replay_end``      sink     replay_end_t      a replay the splitter could not place
``recovery``        sink     recovery_event_t  abort (cancel=0) or cancel (cancel=1)
                                               of one command generation
``cqe_seen``        source   logic [TAG_W-1:0] one transfer per I/O entry accepted
                                               for its live command
``abort_cqe``       source   admin_cqe_t       admin entries with CIDs 0x4000 to
                                               0x43ff
``record_page_req`` source   page_req_t        page request for a record page that
                                               is not present, waiter {0, RID}
``record_page_rsp`` sink     page_rsp_t        its answer from the ATS engine
=================== ======== ================= =====================================

``replay_end`` and ``recovery`` enter through skid buffers, so their ready is
registered. ``cqe_seen`` and ``abort_cqe`` leave from four-entry FIFOs and
honour ready, although the recovery unit always takes them.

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

A rising ``cfg.drive_enable[d]`` clears the drive's phase flops, sets both heads
to zero and the expected phases to one, and clears pending doorbells. Clearing
the phase flops is what keeps entries left in the memory from an earlier use of
the queue from being taken as new.

Entry check
-----------

The check stage takes either a consumed entry or a recovery event in each
cycle. When both wait they alternate, so a burst of cancels never holds back
the completion queues for more than every other cycle. The stage reads the tag
check copy at the CID's tag (or the event's tag) and compares the generation in
the next cycle. A tag write in the cycle of that read is forwarded, because the
memory returns the old row. Every consumed entry sends ``sq_head`` with its SQHD
(admin=1 for the admin queue). A command is live when its tag is submitted and
the generation matches.

================================ ==============================================
I/O entry                        Result
================================ ==============================================
tag not submitted, or generation stale: dropped, ``stats.stale_cqe`` pulse
differs
command contained (its cancel    stale: dropped, ``stats.stale_cqe`` pulse
took effect)
tag already has its entry        duplicate: dropped, ``stats.duplicate_cqe``
                                 pulse
otherwise                        tag marked received, ``cqe_seen``, status
                                 event to the request table, retryable status
                                 written to the per-tag store
================================ ==============================================

The status field (dword 3 bits [31:17]) of an accepted entry is retryable when
it is non-zero and DNR (bit 31) is clear. A retryable field is kept per tag and
decided on when the command is done. Only a field with DNR set travels with the
status event.

An admin entry with CID 0x8000 goes to ``admin_cqe``, and one with a CID from
0x4000 to 0x43ff goes to ``abort_cqe``. Any other admin CID is counted as stale.

================================ ==============================================
Recovery event                   Result
================================ ==============================================
command not live                 ignored
cancel=0                         tag marked aborted
cancel=1, entry already received ignored
cancel=1, no entry yet           tag marked received and contained, status
                                 event with no status, so the fence is armed
================================ ==============================================

An entry that arrives after a cancel has taken effect is stale, because the
containment has ended the command in place of its entry. A command ends when
its fence returns, so an event that reaches the check stage after that finds
the tag not submitted and is ignored. The done event reads the tag's aborted
bit in the cycle after the fence completion is taken, which is also the cycle
in which the abort bit of an abort in the check stage would only be written.
That abort is therefore forwarded into the done event, so an abort checked in
that cycle counts and one checked a cycle later is ignored.

Request table pipeline
----------------------

Five sources update the table: ``open``, ``cut``, status events from the entry
check, done events from the fence stage and ``replay_end``. One event is taken
per cycle. An open always goes first and the other four take turns by round
robin. An open
is accepted before the splitter can send the request's first cut, but the two
inputs have separate skid buffers, so without this priority a cut could reach
the table ahead of its open.

The table is read in the grant cycle and written one cycle later. The row
written in the previous cycle is forwarded when the same RID is read again,
because the memory returns old data for a row written in the cycle of the read.
The match is found in the grant cycle and kept in a flop, and the results
(``fence_arm``, ``tag_free``, replays and finished rows) are pushed from
registers one cycle after the update. Both keep the update stage within the
clock.

========== =================================================================
Event      Update
========== =================================================================
open       row rewritten, replay count cleared. With immediate=1 the status
           and detail are taken from the open, the last flag is set and the
           request is done.
cut        count plus ``command``, last flag set on ``last``, a non-zero
           status is kept when no failure is recorded yet, together with
           the cut's ``detail`` when that status is INVALID. ``halt`` sets
           the drop flag. Done when ``last`` leaves the count at zero.
status     a status field with DNR set records DRIVE_ERROR and the field if
           no failure is recorded yet. ``fence_arm`` is sent from this stage.
done       the replay decision below.
replay_end count minus one, ``tag_free``, the event's status recorded if no
           failure is recorded yet. Done when the count reaches zero after
           the last cut.
========== =================================================================

A done event carries the inbound mark (``fence_done.replay``), the retryable
status field and the aborted and contained bits of the tag.

=============================================== ===============================
Done event                                      Update
=============================================== ===============================
contained                                       count minus one, ``tag_free``,
                                                DRIVE_CONTAINED
a cause (aborted, retryable status or mark) and replay count plus one,
replay count below ``cfg.replay_limit``         ``replay`` {tag, rid}, count
                                                and tag kept
a cause and the replay count at the limit       count minus one, ``tag_free``,
                                                TIMEOUT, else DRIVE_ERROR with
                                                the field, else
                                                REPLAY_EXHAUSTED
no cause                                        count minus one, ``tag_free``
=============================================== ===============================

Statuses are recorded only when no failure is recorded yet. A request is done
when a count decrement reaches zero after the last cut.

A cut with ``command`` 0 and ``last`` 1 ends a request without a command of its
own. The splitter sends it at the end of a scatter-gather walk, with SUCCESS
when the walk's last element was a Bit Bucket, with INVALID and detail
SGL_FORMAT or SGL_LENGTH for a broken list, or with SGL_ERROR or
TRANSLATION_FAULT. It is handled like any other last cut, so the record is
written once every command cut before it is done, or at once when none is
outstanding. A request whose only cut is such a SUCCESS cut completes with
SUCCESS. The detail of a cut is used only with INVALID, and the record's detail
is zero for every other status. A replayed command comes
back through ``tag_write`` with the next generation and then runs like any
other command. Its tag stays allocated throughout, and the cut count is not
touched.

Because ``fence_arm`` leaves only after the status is in the table, a command's
done event can never overtake its own status. The first failure to reach the
table wins. A done request is pushed with its whole row into a four-entry
finish FIFO. A request can only become done on the event that brings it there,
so it completes exactly once.

Fence stage
-----------

``fence_done`` reads the tag fence copy (again with the tag write forwarded) and
the retryable status, clears the submitted bit, and sends ``unpin`` when the tag
was pinned and a done event. The pin is dropped whether or not the command is
replayed. ``tag_free`` leaves from the request table once the replay decision
is made. ``fence_done`` is accepted while the two FIFOs have room, which
depends on flops only.

Replay queue
------------

Replays leave through a queue of 1,024 rows, one per tag. A tag has at most one
replay waiting, because it is replayed again only after the splitter has
re-issued it, so the queue never fills and the request table never waits for
``replay``. The splitter can hold ``replay`` low for any time without stopping
completion queue consumption, fences or records of any drive. The queue sends
at most one replay every three cycles. The checker asserts that it never
overflows.

Records
-------

A finished request takes one of 32 record slots. A free slot is reserved one
cycle ahead, so the slot arbiter does not drive the slot writes. The slot number
is the translation id, and ``record`` is asked for cpl_va with need_write=1 and
pin=0. The answer is stored by id, with the record's page already formed from
the page base and the cpl_va bits below the page size. A round robin picks one
translated slot every other cycle into a register. The slot's tables are read
from that register in the next cycle, and the write is routed one cycle later. Pages in
[``hbm_base``, ``hbm_limit``) go to ``mem_wr``, all others to ``up_wr`` with
aw_user AT_TRANSLATED. The write is one beat with AxSIZE 7, the 16-byte
record repeated in every lane and the strobes selecting its 16 bytes. The
AXI id is the slot number with bit 5 clear. NOPIN is treated as a hit.

A NOT_PRESENT answer puts the slot in the page state instead. A round robin
picks one such slot into a register, the slot's PASID and page are read from
that register, and ``record_page_req`` is sent with waiter {0, RID} and write=1.
The slot then waits, and every other slot goes on. ``record_page_rsp`` is taken
in every cycle once ``running`` is set and registered, and in the next cycle its
RID is compared with the RID of every waiting slot. At most one matches, because
a RID belongs to one request until its ``release_rid``. A successful answer
marks the slot for a new translation with fresh=1. A round robin picks these
slots into a register, and the register goes to ``record`` ahead of the next
finished request, so a new record waits at most one translation request. A
translation that is again NOT_PRESENT sends another page request. A failed
answer makes the slot translated with no hit, so it leaves as a record fault.
With PRG_CREDITS 0 the ATS engine answers failure at once.

A response records OKAY or not in the slot. A round robin picks one written
slot into a staging register, which frees the slot. The staging register and
two other sources (dropped requests from the finish FIFO and record
translation faults) takes turns into a single retirement register.

=========================== ==================================================
Outcome                     Messages, in order
=========================== ==================================================
record B OKAY               ``release_record``, ``irq`` when the descriptor
                            asked for it and ``cfg.ring_irq_enable[r]`` is
                            set, then ``release_rid``
record B not OKAY           ``release_record``, ``halt`` RECORD_ERROR, then
                            ``release_rid``
FAULT or failed page answer ``halt`` RECORD_FAULT, then ``release_rid``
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

The unit registers its ``rst_n`` port in vgd_reset_reg, and every control flop
and submodule takes the registered reset, including the phase flops and the
record slot states. The unit reads the ``cpl`` view of the configuration
channel.

Every valid output comes from a FIFO or a register that is cleared in reset. The
readys that would be high in an empty unit (``open``, ``cut``, ``replay_end``,
``recovery``, ``cqe`` and ``fence_done``) are gated by a ``running`` flop, which
is cleared in reset and set at the first edge at which the registered reset is
high, and the matching input valids are gated by it as well. Every valid and
ready output is therefore low from the second edge with ``rst_n`` low until
``running`` rises, and no output depends on a reset net through logic. In the
block the unit's ``rst_n`` is the block's registered reset, so ``running`` rises
at the edge that ends the reset as the interface specification defines it.
``open``, ``cut``, ``replay_end`` and ``recovery`` enter through skid buffers,
so their ready is registered apart from the ``running`` gate.

The inputs without a ready (``tag_write``, ``record`` answers and the B
channels) are not gated, because their sources are units that are quiet until
the same edge.

Idle
----

``idle`` is the unit's report to the power manager (see the Power manager document, section Idle of
a unit). It is a flop that is set only after two cycles in a row in which the unit holds no work and
none of its channels carries a valid or a pulse, so it is low in the cycle after any transfer. The
completion engine holds work while any tag is submitted and not yet retired, while its
completion-queue, check, request-table, fence or record stages hold an entry, while a record slot is
in use (the slot reserved ahead of the next finished request does not count), and while a
completion-queue doorbell is owed or in progress. A record that waits for its page response holds
its slot, so the unit is busy and a Q-channel request is denied until the record is written or
its ring halts.

Assertions
----------

vgd_cpl_checker is bound to vgd_cpl by vgd_cpl_bind. It checks that every
source holds valid and data until ready, that the request count never
underflows or overflows and no cut follows the last one, that translation
answers and write responses match a slot in the right state, that
``release_rid`` is never offered beside ``irq`` or ``halt``, that every
``record_page_req`` asks for write under the RID of exactly one waiting slot and
every ``record_page_rsp`` matches one, the shape of record and doorbell writes,
that ``abort_cqe`` carries only Abort CIDs, that the replay queue never overflows, and that nothing is offered or accepted in any
cycle that follows an edge with the registered reset low. The checker takes the
registered reset and checks nothing before its first low sample, because the
reset register starts from a random value at power-up.

Timing
------

The record slots' round robins feed registers only. The free slot is reserved
ahead, the translated and written picks are registered before the slot tables
are read, and the written pick carries the slot's interrupt flag, OKAY bit,
ring, RID and epoch, so the slot is freed as it is staged. The page-request and
fresh-translation picks are registered in the same way before the slot's PASID
and page are read, and an answer on ``record_page_rsp`` is registered before its
RID is compared with the 32 slots. ``make synth-ro`` of commit d117f9c, which
adds the record page requests, gives the unit 16,046 flop bits and a worst slack
of +420 ps in the read-only build, on a path from the slot states back into
them. The read-write build was not synthesized with these changes.

``make synth`` of commit f44da44 gives the unit a worst slack of +304 ps in the
read-only build and +447 ps in the read-write build (Synthesis, section Final
RTL). An earlier ``make synth-units`` run on the RTL of commit e7a529c, with the
new ports looped back in a local top, gave +194 ps on the path from the slot
states through the written-slot arbiter into the staging register. The slack of
a unit moves between runs by up to about 130 ps (Synthesis, section Results).

Unit testbench
--------------

dv/unit/cpl/run.sh builds tb_cpl_top and tb_cpl.cpp with the checker and runs
twenty-two tests on fixed seeds, eighteen random and four directed. The harness
models the ring (opens), the splitter
(tag writes, cuts, a last cut without a command ending a request with SUCCESS,
INVALID and a list detail or SGL_ERROR, a random detail on every cut that is
not INVALID, re-issue of replays on the next generation and replay_end
with TRANSLATION_FAULT or DRIVE_CONTAINED), the drives (entries in order with
phase, random status with and without DNR, stale and duplicate entries, mailbox,
Abort and other admin entries, doorbell-limited queue space), the inbound router
(fence with random delay and mark), the recovery unit (aborts and cancels of
live commands, and events for stale generations and ended commands), the ATC
record port (random result, page size, epoch and latency), the ATS engine's
record page port (random ready, latency and success) and both memories (random
B latency and errors).

The harness follows the registered reset. It checks that every valid and ready
is low from the second edge with ``rst_n`` low until the second edge with
``rst_n`` high, and it offers and counts transfers only from the cycle after
that edge, which it takes as the first cycle after reset.

An independent model checks each request: one record after every command is
done, the record bytes and address, a status that no other recorded failure
provably precedes with the detail of that failure (zero unless it is an INVALID
cut), and the order of release, interrupt and halt messages. It
decides each command from its own state when the outcome appears: a replay must
have a cause, must not be contained and must keep the request's replays within
REPLAY_LIMIT, and a request whose command ended with a cause must have used
exactly REPLAY_LIMIT replays. A NOT_PRESENT record translation must be followed
by one page request with the record's page, PASID, write=1 and waiter {0, RID},
a successful answer by one translation with fresh=1 (and no other translation
may have it), and a failed answer by RECORD_FAULT and no record. It also checks
SQHD, mailbox and Abort entries per queue, ``cqe_seen`` against the accepted
entries, stale and duplicate counts, doorbell values and coalescing, unpins, tag
frees and epoch releases.

The model knows when an event is taken, not when it takes effect, so the
harness avoids the two orders it cannot see. It holds a command's
``fence_done`` until 64 cycles after an abort of it was taken, and a cancelled
command's ``fence_done`` until its own entry has been consumed. Whether a cancel
won the race with the entry is read from ``cqe_seen``, which the tests with
cancels take in every cycle.

==================== ==========================================================
Test                 Content
==================== ==========================================================
directed_one_drive   one drive, no errors, full ready
random_traffic       eight drives, random depths, all error kinds
small_queues_wrap    depths 2 to 4, so heads wrap and phases flip often
errors_and_halts     high rates of every error, stale and duplicate entry
backpressure         every ready at 25%
reset_mid_traffic    four resets under traffic, an open and an admin entry in
                     the first cycle after each
drive_reenable       idle drives disabled and enabled again under traffic
completion_rate      immediate requests with full ready, must retire at least
                     one per four cycles
replay_causes        REPLAY_LIMIT 4, marks, retryable statuses and aborts
replay_limit_reached REPLAY_LIMIT 1 with high cause rates, so limits are hit
replay_limit_zero    REPLAY_LIMIT 0, every cause ends its command
replay_end           REPLAY_LIMIT 15, 40% of replays ended with replay_end
abort_and_cancel     aborts, cancels and 40% events for no current command
cancel_races         cancels at a high rate with short drive latency, so
                     cancels meet entries in flight
abort_completions    admin entries with Abort CIDs routed to ``abort_cqe``
replay_stall         ``replay`` ready held low for 8,000 cycles under traffic,
                     at least 500 entries must be consumed meanwhile
abort_meets_fence    directed, REPLAY_LIMIT 0: one command whose fence
                     completion carries the inbound mark, and its abort taken
                     three, two and one cycles before the fence completion, in
                     the same cycle and one cycle after. Aborts taken one cycle
                     before reach the check stage in the cycle the fence
                     retires (a probe must see this). The record must say
                     TIMEOUT for the first three and REPLAY_EXHAUSTED for the
                     last two
contained_entry\_    directed: a cancelled command's entry must pulse
stale                ``stats.stale_cqe`` and not ``cqe_seen``, its record must
                     say DRIVE_CONTAINED, and a repeated entry of a normal
                     command must still count as a duplicate
list_end_directed    directed: requests ended by a cut without a command alone
                     (SUCCESS with a non-zero detail on the cut, INVALID with
                     SGL_FORMAT and SGL_LENGTH, SGL_ERROR), after a command
                     whose record must wait for the command to be done, and
                     after a command that ended REPLAY_EXHAUSTED, which keeps
                     its status and a zero detail
list_end_random      40% of requests ended by a cut without a command after 0
                     to 3 commands, with drive errors and replays. Records of
                     SUCCESS, INVALID, SGL_ERROR and DRIVE_ERROR must all occur
                     for them, and at least one SUCCESS with no command
record_page\_        directed: a NOT_PRESENT record translation must send a
directed             page request and wait while the record of another request
                     is written and released and the unit reports busy, then a
                     successful answer must lead to a fresh translation and
                     the record at the new page. A failed answer must end with
                     RECORD_FAULT and no record, a second NOT_PRESENT must send
                     a second page request, and a FAULT answer must halt at
                     once without one
record_page_random   25% of record translations NOT_PRESENT and 25% FAULT,
                     75% of page answers successful after up to 300 cycles.
                     At least 100 successful and 30 failed answers must occur
==================== ==========================================================

Each of the random replay and recovery tests also fails when its case did not
occur often enough (for example fewer than 100 replays in replay_causes). The
first eight tests run with REPLAY_LIMIT 0 and no recovery events. The model
expects a contained command's own entry, and any repeat of it, to be counted as
stale.

All eighteen passed under ``make test`` in the CI run of commit 8000bb8, whose
RTL is that of f44da44 (Viborg-GDS test plan, section Top-level tests, Results).
``dv/unit/cpl/run.sh`` on commit 264d7ac, whose RTL is also that of f44da44,
passed all eighteen, with 3.14 cycles per request in completion_rate.
On the RTL before commit 8f10c55, in which an abort meeting the fence completion
was not forwarded and contained commands' entries were not counted as stale,
abort_meets_fence, contained_entry_stale, abort_and_cancel and cancel_races fail.

With the cut's detail, ``dv/unit/cpl/run.sh`` passed all twenty. A copy that
took the cut's detail with every failing status failed sixteen of them.

With the record page requests, ``dv/unit/cpl/run.sh`` passed all twenty-two,
with 3.14 cycles per request in completion_rate. On the RTL before them, with
the two record page ports tied off, record_page_directed fails (no page
request, RECORD_FAULT instead) and so does record_page_random, together with
fifteen of the older random tests, whose model now expects a page request for
every NOT_PRESENT answer.

The deliberate test faults below were applied one at a time to copies of the RTL
of commit e7a529c, when the testbench held the first sixteen tests, and each
made at least one test fail.

=================================================== ==========================
Deliberate test fault                               Failing tests
=================================================== ==========================
replay while the count equals the limit             13 of 16
contained commands replayed                         abort_and_cancel,
                                                    cancel_races
retryable status ahead of abort                     replay_causes,
                                                    replay_limit_reached,
                                                    replay_limit_zero,
                                                    cancel_races
cancel applied after the entry                      abort_and_cancel,
                                                    cancel_races
abort applied to any generation                     replay_causes,
                                                    abort_and_cancel,
                                                    cancel_races
``cqe_seen`` also for duplicates                    14 of 16
replay_end status not recorded                      replay_end
Abort CIDs counted as stale                         abort_completions
no request table forwarding                         directed_one_drive,
                                                    random_traffic, then the
                                                    checker's underflow
                                                    assertion stops the run
=================================================== ==========================

Limits of this release
----------------------

The design assumes that the splitter hands over a command's cut before the
command reaches the submission engine, so that a done event never reaches the
table ahead of the cut that counted it. The random harness still holds a
command's ``fence_done`` for 64 cycles after its abort was taken, so the abort
meeting the fence completion is covered by the directed test only.
