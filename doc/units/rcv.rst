Recovery (vgd_rcv)
==================

The recovery unit times every NVMe command from its submission to its
completion. A command older than its drive's TIMEOUT is aborted: the inbound
router is told to discard its data, the completion engine is told to end it
with TIMEOUT, and an NVMe Abort is placed in the drive's admin SQ. A drive that
does not answer its Aborts, or does not complete an aborted command, is
contained until the driver disables it. The unit also merges the register
mailbox entries with its Aborts onto the admin SQ channel of the submission
engine.

Ports
-----

=============== ============ ========================= ===========================================
Port            Direction    Type                      Use
=============== ============ ========================= ===========================================
cfg             input        ``vgd_cfg_if.rcv``        drive enable, TIMEOUT, Abort Command Limit,
                                                       queue ID
command         monitor      ``command_t``             arms a tag on each handshake
tag_free        monitor      tag                       ends a tag's command
cqe_seen        sink         tag                       disarms a tag, ready outside reset
abort_cqe       sink         ``admin_cqe_t``           Abort completions, ready outside reset
mailbox_sqe     sink         ``admin_sqe_t``           mailbox entries from the registers
admin_sqe       source       ``admin_sqe_t``           mailbox entries and Aborts to the SQ
recovery        source       ``recovery_event_t``      timeout (cancel 0) and cancel (cancel 1)
abort_mark      source       ``cid_t``                 command whose later data is discarded
contain         output       ``vgd_contain_if``        contained bit and phase per drive
stats           output       ``vgd_stats_if``          timeout, contained and stale_admin pulses
=============== ============ ========================= ===========================================

``rst_n`` is registered once in ``u_reset``, and every flop of the unit and its
submodules is reset from that register. ``rst_n`` reaches no other logic. The
flop ``running`` is cleared in reset and set at the first edge after it, so it is
high from the first cycle after reset (as defined in the interface specification,
section Clock, reset and builds). ``cqe_seen.ready`` and ``abort_cqe.ready`` are
``running``, and the room of the output queue, which is also
``mailbox_sqe.ready``, is gated by it, because the queue is empty and would show
room in reset. Every valid output comes from a flop or FIFO cleared in reset.

Tag state
---------

Each of the 1,024 tags has three flags and a two-bit abort state in flops, and
two rows in memories.

=========== ============================== ================================================
State       Storage                        Meaning
=========== ============================== ================================================
armed       flop                           command handshake seen, no CQE and no tag free
live        flop                           command handshake seen, tag not yet freed
abort state 2 flops                        none, found (timeout counted, events owed),
                                           sent (events queued, Abort owed) or placed
                                           (Abort queued for the drive)
cancelled   flop                           a cancel event has been sent
issue row   1,024 x 42 memory (1r1w)       drive, generation and submission time
abort row   1,024 x 33 memory (1r1w)       time the Abort was queued
=========== ============================== ================================================

The issue row is written only by the command handshake and the abort row only
by the scan, so neither memory has two writers. The command handshake, tag free
and ``cqe_seen`` update the flops directly and are never held back. A command
clears the abort state and cancelled, and takes priority over a tag free or CQE
in the same cycle.

Time is a free-running 33-bit cycle counter. An age is the counter minus a
stored time, taken modulo 2^33. The counter has one bit more than TIMEOUT, so an
armed command is compared many times before its age can wrap.

Scan
----

A pointer visits one tag per cycle and reads both memory rows. The rows and the
drive's TIMEOUT are registered, and each age is then formed and compared with
TIMEOUT over three more stages (vgd_rcv_age), which split the 33-bit subtract
and the compare into halves. In the action stage, five cycles after the read,
the flops of the tag are read and one of these actions is taken:

================================================ ======================================================
Condition in the action stage                    Action
================================================ ======================================================
armed, drive contained, not cancelled            recovery {tag, generation, cancel=1} if the recovery
                                                 queue has room, set cancelled
armed, TIMEOUT non-zero, age >= TIMEOUT,         ``stats.timeout``, state found
state none
found (now or earlier), both event queues have   recovery {tag, generation, cancel=0} and abort_mark
room                                             {generation, tag}, state sent
sent (now or earlier), an Abort slot is free     take the slot, state placed
placed, Abort age >= TIMEOUT                     contain the drive
================================================ ======================================================

All rows but the first apply only while the drive is not contained.

A stage whose tag received a command handshake since its memory read holds
stale rows and takes no action. A ``cqe_seen`` or tag free for the stage's tag
in the same cycle also suppresses the action, so no Abort is sent for a command
whose CQE has arrived.

The scan never stops. Every tag is visited once per 1,024 cycles, so a timeout
is found between TIMEOUT + 3 and TIMEOUT + 1,026 cycles after the command
handshake, and ``stats.timeout`` follows one cycle later, whatever the recovery
and abort-mark sinks do. The two event queues are four entries deep. An event
that does not fit stays owed in the tag's state and is queued on a later visit,
so it is delayed but never lost while the command is armed. The Abort is placed
only after the command's events are queued, so the completion engine and the
inbound router learn of the abort before the drive does. A found command whose
CQE arrives while its events are still owed is not aborted: it ends by its CQE
and no Abort is sent. Nothing is done for a command on a contained drive apart
from its cancel.

Aborts
------

Each drive has four Abort slots. A slot holds the tag and the time the Abort
was queued. A new Abort is accepted while fewer than min(ACL + 1, 4) slots of
the drive are busy, the four-entry Abort queue has room and no busy slot of the
drive holds the same tag. Otherwise the command stays aborted and not placed,
and the scan tries again on its next visit. An ``abort_cqe`` frees the slot of
its drive whose tag matches CID bits [9:0] when CID bits [15:10] equal those of
0x4000. An Abort completion that matches no busy slot pulses
``stats.stale_admin``.

The Abort entry is built when it leaves the queue:

========== ================================================================
Dword      Value
========== ================================================================
0          opcode 0x08 in [7:0], CID 0x4000 | tag in [31:16]
10         {generation, tag} of the aborted command in [31:16], the drive's
           queue ID in [15:0]
others     zero
========== ================================================================

A queued Abort whose drive has been contained or disabled meanwhile is dropped
at the head of the Abort queue. The mailbox entries and the Aborts take turns
for a two-entry output queue. Its room depends only on its own count, because
the submission engine's ready depends on the drive of the entry it is offered.
The submission engine never takes an entry of a disabled drive, and a contained
drive refuses every access until its release ends, also after it is enabled
again. An entry at the head of the output queue whose drive is disabled or
contained is therefore dropped there, with ``admin_sqe.valid`` held low. This
covers mailbox entries sent to a contained drive and Aborts that were already in
the output queue when their drive was contained. Neither drop frees the Abort's
slot, so the slot ages and contains the drive as an unanswered Abort would,
unless the drive is released first.

A second scan visits one slot per cycle and contains the drive when a busy
slot is older than the drive's TIMEOUT. Its age is compared over the same three
stages. The slot is then checked again against its busy bit and a two-bit count
of its placements, so an Abort completion or a new Abort in between wins.

Containment and release
-----------------------

A drive is contained by either scan, as described above. Both scans can ask in
the same cycle for different drives, so requests are kept in a wait vector and
taken one per cycle, lowest drive first. The drive's bit in
``contain.contained`` is set in the cycle after it is taken, together with one
pulse of ``stats.contained``, so every containment has its own pulse. The
drive's bit of ``contain.phase`` toggles in the same cycle and at no other time,
so the ring front end and the splitter can tell whether a containment has
happened since a request was validated. A waiting
request is taken even if the Abort completion that would have prevented it
arrives while it waits, at most seven cycles.

The release of a contained drive opens in the first cycle of the containment in
which the drive's enable is low, which is its first cycle if the drive was
already disabled. It stays open if the driver sets
the enable again, so a drive enabled before its bit has cleared is still
released. While the release is open, a counter of the drive runs once per scan
row. It restarts on every row that shows a live tag of the drive and on every
command handshake for the drive, and the containment is released when it reaches
NUM_TAGS + SCAN_DEPTH + 1 (1,030) clean rows. A row whose tag was written while
it was in flight is not counted against the drive that held the tag before. The
SCAN_DEPTH + 1 rows beyond the lap cover that tag, which is next seen at most
that much later than the write that restarted the counter. The bit therefore
falls at most 1,031 cycles after the later of the disable and the tag free of
the drive's last command. The drive's Abort slots are cleared at the release,
so a late Abort completion is then counted as stale.

Idle
----

``idle`` is the unit's report to the power manager (see the Power manager document, section Idle of
a unit). It is a flop that is set only after two cycles in a row in which the unit holds no work and
none of its channels carries a valid or a pulse, so it is low in the cycle after any transfer.
Recovery holds work while any command is armed (the scan and the time base run only then), while an
Abort is outstanding or queued, while the release of a contained drive is open,
while a containment waits to be taken, and while a recovery event, an abort mark, an admin entry or a
statistics pulse is queued.

Assertions
----------

The checker ``vgd_rcv_checker`` is bound to the unit in simulation, with the
unit's registered reset ``unit_rst_n`` as its reset. A cycle counts as reset from
the first edge that samples it low up to and including the cycle after it rises.
The checks outside reset are armed only once that reset has been sampled low at
two edges in a row, because it and the register ahead of it start from random
values at power-up.

===================== ==============================================================
Property              Meaning
===================== ==============================================================
a_quiet_in_reset      every valid and ready output and ``stats.contained`` low in
                      reset
a_cqe_seen_ready      ``cqe_seen.ready`` is high in every cycle out of reset
a_abort_cqe_ready     ``abort_cqe.ready`` is high in every cycle out of reset
a_admin_sqe_stable    ``admin_sqe`` stays stable until taken, unless its drive is
                      disabled or contained
a_admin_sqe_enabled   ``admin_sqe`` is offered only for an enabled drive that is
                      not contained
a_recovery_stable     ``recovery`` stays stable until taken
a_abort_mark_stable   ``abort_mark`` stays stable until taken
a_abort_entry         an Abort entry has only dwords 0 and 10 non-zero
a_contained_pulse     ``stats.contained`` pulses exactly when a contained bit rises
a_contain_one         at most one contained bit rises in a cycle
a_abort_limit         a slot is taken only below the drive's Abort limit
a_release_bound       a contained drive that has been disabled since its containment
                      and has no live tag, by the checker's own count from the
                      command and tag-free handshakes, is released within 1,100
                      cycles
a_release_quiet       a contained bit falls only after a cycle in which the drive
                      was in that state
===================== ==============================================================

Unit testbench
--------------

``dv/unit/rcv/run.sh`` builds the unit with its checker and runs twenty tests
on fixed seeds. A reset of the harness holds ``rst_n`` high for two more cycles
after it rises, because the unit's reset register ends the reset one edge later
and the flops leave their reset values at the next edge. The harness plays the splitter (commands held until their
handshake, with random ready), the completion engine (``cqe_seen``, tag frees
and the end of cancelled commands), the submission engine (admin ready only for
an enabled drive), the drives and the driver. Each drive can answer commands or
not, answer Aborts promptly, late or never, follow an Abort completion with the
aborted command's CQE or not, or stop entirely. Two probes in the testbench top
read the unit's action-stage tag, which names the command behind each
``stats.timeout`` pulse, and the containment requests of each cycle. The
harness checks the following from its own model:

* every ``stats.timeout`` pulse against the window TIMEOUT to TIMEOUT + 1,100
  cycles after the command handshake, and in every cycle that no armed command
  of an enabled, uncontained drive with TIMEOUT non-zero is older than TIMEOUT +
  1,100 cycles without having been found, in every test and whatever the event
  sinks do;
* that no timeout is found for a command whose CQE arrived earlier, that none is
  found twice, and that every timeout event names a found command;
* every Abort entry's dwords, its CID and queue ID, and that one Abort at most
  is sent per command;
* the number of Aborts outstanding per drive against min(ACL + 1, 4);
* every containment against its conditions (no earlier than TIMEOUT - 8 cycles
  after the Abort left the unit or the timeout was found, and no later than
  TIMEOUT + 1,164 cycles after an Abort left the unit);
* that at most one contained bit rises in a cycle, each with its own
  ``stats.contained`` pulse;
* in every cycle, each bit of ``contain.phase`` against a model that starts at
  zero after reset and toggles the bit only in the cycle its contained bit rises;
* a cancel event for every armed command of a contained drive within 1,164
  cycles (11,000 cycles when the sinks are slow) and for no other command;
* every release against the live commands of the drive, and that the drive's
  enable was low at some cycle since its containment;
* that a contained drive is released within 1,100 cycles of the later of its
  first disable since the containment and the tag free of its last command;
* every ``stats.stale_admin`` pulse against the Abort completions sent;
* every mailbox entry, in order and unchanged, except that an entry whose drive
  was disabled or contained after it was taken may be missing;
* that no admin entry is offered while its drive's contained bit is set;
* that every timeout has its abort mark and every Abort its timeout, and that a
  found command still armed at the end had its events sent.

============================ ====================================================================
Test                         Content
============================ ====================================================================
rcv_timeout_window           eight drives, TIMEOUT 2,000 to 5,500 or zero, 30% of commands never
                             answered
rcv_cqe_race                 CQEs spread from TIMEOUT to TIMEOUT + 1,100, so some arrive in the
                             cycle their tag is checked
rcv_abort_limit              drives that never answer commands and answer Aborts late, ACL 0 to 7,
                             each drive's limit must be reached
rcv_containment              an Abort never answered, an Abort answered without the CQE and a
                             stopped drive, with five healthy drives
rcv_reenable                 contain, disable, drain, release and enable a drive, which then
                             times out normally
rcv_release_waits            the release waits for tag frees that come 9,000 cycles late
rcv_release_after_last_end   three stopped drives, each disabled in the cycle after the tag free
                             of its last command, at different points of the scan
rcv_release_idle             three stopped drives idle for 6,000 cycles, then disabled 337
                             cycles apart
rcv_release_aborts_answered  two drives that answer their Aborts but never the aborted commands,
                             one disabled while its commands are live, one after they ended
rcv_reenable_before_release  two stopped drives enabled again 100 and 200 cycles after the
                             disable, one with its commands live; both must be released and
                             then answer and time out commands
rcv_stale                    random Abort completions with CIDs in and out of the Abort range
rcv_mailbox_merge            mailbox entries and Aborts with the admin SQ ready half the time
rcv_backpressure             recovery and abort_mark ready 30% of the time
rcv_reset_mid_recovery       reset with Aborts outstanding, then a command in the first cycle
                             after reset that must time out
rcv_detection_stalled        recovery and abort_mark ready held low for 20,000 cycles under
                             traffic, at least 1,000 timeouts must be found meanwhile, then the
                             owed events must follow
rcv_disabled_drive_abort     an Abort of drive 3 waits at the admin output when the drive is
                             disabled; mailbox entries of the other drives must leave within 64
                             cycles, the Abort must never reach drive 3, and drive 3 must be
                             contained, released and used again
rcv_contain_same_cycle       a slot-scan containment of drive 1 and a tag-scan containment of
                             drive 2 requested in one cycle (the tag of drive 2 is moved until
                             the probe sees it); drive 1 must be contained first and drive 2 in
                             the next cycle
rcv_contain_phase            drives 1 and 2 contained in consecutive cycles as in
                             rcv_contain_same_cycle, both released and enabled again, then
                             drive 1 contained a second time; the phase bits must read 0x6
                             after the pair, through the release and the new enable, and 0x4
                             after the second containment
rcv_contained_abort_drop     Aborts of drive 2 wait at the admin output, with the admin SQ not
                             ready, until drive 2 is contained while enabled; they must be
                             dropped and never offered, and a mailbox entry of drive 5 must
                             then leave within 16 cycles
rcv_contained_mailbox_drop   drive 2 is contained, disabled for 50 cycles and enabled again
                             while its release waits for late tag frees; four mailbox entries
                             of drive 2 must be dropped and never offered, while an entry of
                             drive 5 behind each must leave within 16 cycles, and after the
                             release an entry of drive 2 must leave again
============================ ====================================================================

The last three tests fail on the RTL before commit df4e6c0, in which the scan
waited for the sinks, Aborts and entries of disabled drives were not dropped and
containments were not taken one per cycle. ``rcv_backpressure`` fails there too
on the window it now checks. All thirteen passed under ``make test`` in the CI
run of commit 8000bb8, whose RTL is that of f44da44 (Viborg-GDS test plan,
section Top-level tests, Results).

``rcv_release_after_last_end``, ``rcv_release_idle``,
``rcv_release_aborts_answered``, ``rcv_reenable_before_release`` and
``rcv_reenable`` fail on the release logic before commit c8996b7, which cleared
a bit only at the end of a whole lap with the enable low. Those releases took
more than 1,100 cycles, and a drive enabled again was never released. Each test
prints the longest release it saw. Run with ``dv/unit/rcv/run.sh``, every
release came 1,030 cycles after its disable or earlier, and all seventeen tests
passed.

``rcv_contained_abort_drop`` and ``rcv_contained_mailbox_drop`` check the drop of
admin entries of a contained drive added in commit 750e4e9. Run with
``dv/unit/rcv/run.sh`` on that RTL, all nineteen tests passed. On the RTL of
9811803, before the change, both new tests failed with an admin entry offered
for a contained drive, the first in the cycle drive 2 was contained and the
second in the cycle after drive 2 was enabled again, when its mailbox entry
reached the output. The other seventeen passed there. An Abort cannot reach the
output queue after its drive is contained, because the Abort queue drops it
first, so the Abort case is checked only for a drive contained while enabled.
All nineteen tests passed in ``make test`` of the CI run of commit 7481c3e.

The phase check was added with commit cefdc9a, which gave ``vgd_contain_if`` the
phase bits. ``dv/unit/rcv/run.sh`` passed all twenty tests. The testbench was
also run on copies of the RTL with deliberate test bugs, each in a wrapper around
a renamed copy of ``vgd_rcv`` that changes the phase at the unit's boundary. The
copies were deleted after the runs. A wrapper without a bug passed all twenty
tests.

=================================== ===========================================
Deliberate test bug                 Tests that failed
=================================== ===========================================
phase always zero                   14, every test with a containment
phase toggled one cycle after the   14, every test with a containment
rise
phase toggled at the release too    9, every test with a release, among them
                                    rcv_contain_phase
drive d shows the phase of drive    14, every test with a containment
d + 1
=================================== ===========================================

Limitations
-----------

* A command armed while its TIMEOUT was zero for more than 2^33 cycles can be
  timed out up to 2^33 cycles late once TIMEOUT is set.
* With slow sinks a timeout or cancel event can leave after its command has
  ended. The harness then checks only that a late timeout names a command that
  was found, and accepts a late cancel without checking its drive.
