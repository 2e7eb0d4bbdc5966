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
cfg             input        ``vgd_cfg_if.unit``       drive TIMEOUT, Abort Command Limit, queue ID
command         monitor      ``command_t``             arms a tag on each handshake
tag_free        monitor      tag                       ends a tag's command
cqe_seen        sink         tag                       disarms a tag, ready in every cycle
abort_cqe       sink         ``admin_cqe_t``           Abort completions, ready in every cycle
mailbox_sqe     sink         ``admin_sqe_t``           mailbox entries from the registers
admin_sqe       source       ``admin_sqe_t``           mailbox entries and Aborts to the SQ
recovery        source       ``recovery_event_t``      timeout (cancel 0) and cancel (cancel 1)
abort_mark      source       ``cid_t``                 command whose later data is discarded
contain         output       ``vgd_contain_if``        one contained bit per drive
stats           output       ``vgd_stats_if``          timeout, contained and stale_admin pulses
=============== ============ ========================= ===========================================

Tag state
---------

Each of the 1,024 tags has five flags in flops and two rows in memories.

=========== ============================== ================================================
State       Storage                        Meaning
=========== ============================== ================================================
armed       flop                           command handshake seen, no CQE and no tag free
live        flop                           command handshake seen, tag not yet freed
aborted     flop                           the command timed out
placed      flop                           its Abort has been queued for the drive
cancelled   flop                           a cancel event has been sent
issue row   1,024 x 42 memory (1r1w)       drive, generation and submission time
abort row   1,024 x 33 memory (1r1w)       time the Abort was queued
=========== ============================== ================================================

The issue row is written only by the command handshake and the abort row only
by the scan, so neither memory has two writers. The command handshake, tag free
and ``cqe_seen`` update the flops directly and are never held back. A command
clears aborted, placed and cancelled, and takes priority over a tag free or CQE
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
armed, drive contained, not cancelled            recovery {tag, generation, cancel=1}, set cancelled
armed, TIMEOUT non-zero, age >= TIMEOUT,         recovery {tag, generation, cancel=0}, abort_mark
not aborted                                      {generation, tag}, stats.timeout, set aborted
aborted or timing out now, not placed            take an Abort slot if one is free, set placed
placed, Abort age >= TIMEOUT                     contain the drive
================================================ ======================================================

A stage whose tag received a command handshake since its memory read holds
stale rows and takes no action. A ``cqe_seen`` or tag free for the stage's tag
in the same cycle also suppresses the action, so no Abort is sent for a command
whose CQE has arrived. The recovery and abort-mark queues are four entries deep.
When an event does not fit, the scan stops and returns to the stalled tag, so an
event is delayed but never lost. Without stalls every tag is visited once per
1,024 cycles, so a timeout is acted on between TIMEOUT + 3 and TIMEOUT + 1,026
cycles after the command handshake, and ``stats.timeout`` follows one cycle
later. Nothing is done for a command on a contained drive apart from its
cancel.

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

A queued Abort whose drive has been contained meanwhile is dropped. The
mailbox entries and the Aborts take turns for a two-entry output queue. Its
room depends only on its own count, because the submission engine's ready
depends on the drive of the entry it is offered.

A second scan visits one slot per cycle and contains the drive when a busy
slot is older than the drive's TIMEOUT. Its age is compared over the same three
stages. The slot is then checked again against its busy bit and a two-bit count
of its placements, so an Abort completion or a new Abort in between wins.

Containment and release
-----------------------

A drive is contained by either scan, as described above. Its bit in
``contain.contained`` is set in the next cycle together with one pulse of
``stats.contained``. The containment is released at the end of a full tag lap
in which the drive's enable was low in every cycle, no live tag of the drive was
visited and no command for the drive was seen. The drive's Abort slots are
cleared at the release, so a late Abort completion is then counted as stale.

Idle
----

``idle`` is the unit's report to the power manager (see the Power manager document, section Idle of
a unit). It is a flop that is set only after two cycles in a row in which the unit holds no work and
none of its channels carries a valid or a pulse, so it is low in the cycle after any transfer.
Recovery holds work while any command is armed (the scan and the time base run only then), while an
Abort is outstanding or queued, while a contained drive is disabled and waits for its bit to clear,
and while a recovery event, an abort mark, an admin entry or a statistics pulse is queued.

Assertions
----------

The checker ``vgd_rcv_checker`` is bound to the unit in simulation:

===================== ==============================================================
Property              Meaning
===================== ==============================================================
a_cqe_seen_ready      ``cqe_seen.ready`` is high in every cycle out of reset
a_abort_cqe_ready     ``abort_cqe.ready`` is high in every cycle out of reset
a_admin_sqe_stable    ``admin_sqe`` stays stable until taken
a_recovery_stable     ``recovery`` stays stable until taken
a_abort_mark_stable   ``abort_mark`` stays stable until taken
a_abort_entry         an Abort entry has only dwords 0 and 10 non-zero
a_contained_pulse     ``stats.contained`` pulses exactly when a contained bit rises
a_abort_limit         a slot is taken only below the drive's Abort limit
===================== ==============================================================

Unit testbench
--------------

``dv/unit/rcv/run.sh`` builds the unit with its checker and runs ten tests on
fixed seeds. The harness plays the splitter (commands held until their
handshake, with random ready), the completion engine (``cqe_seen``, tag frees
and the end of cancelled commands), the drives and the driver. Each drive can
answer commands or not, answer Aborts promptly, late or never, follow an Abort
completion with the aborted command's CQE or not, or stop entirely. The harness
checks the following from its own model:

* every timeout against the window TIMEOUT to TIMEOUT + 1,100 cycles after the
  command handshake, using the ``stats.timeout`` pulse of the event;
* that no timeout or cancel is sent for a command whose CQE arrived earlier, or
  twice for one command;
* every Abort entry's dwords, its CID and queue ID, and that one Abort at most
  is sent per command;
* the number of Aborts outstanding per drive against min(ACL + 1, 4);
* every containment against its conditions (no earlier than TIMEOUT - 8 cycles
  after the Abort left the unit, and no later than TIMEOUT + 1,164 cycles);
* a cancel event for every armed command of a contained drive within 1,164
  cycles and for no other command;
* every release against the enable bit and the live commands of the drive;
* every ``stats.stale_admin`` pulse against the Abort completions sent;
* every mailbox entry, in order and unchanged;
* that every timeout has its abort mark and every Abort its timeout.

======================= ====================================================================
Test                    Content
======================= ====================================================================
rcv_timeout_window      eight drives, TIMEOUT 2,000 to 5,500 or zero, 30% of commands never
                        answered
rcv_cqe_race            CQEs spread from TIMEOUT to TIMEOUT + 1,100, so some arrive in the
                        cycle their tag is checked
rcv_abort_limit         drives that never answer commands and answer Aborts late, ACL 0 to 7,
                        each drive's limit must be reached
rcv_containment         an Abort never answered, an Abort answered without the CQE and a
                        stopped drive, with five healthy drives
rcv_reenable            contain, disable, drain, release and enable a drive, which then
                        times out normally
rcv_release_waits       the release waits for tag frees that come 9,000 cycles late
rcv_stale               random Abort completions with CIDs in and out of the Abort range
rcv_mailbox_merge       mailbox entries and Aborts with the admin SQ ready half the time
rcv_backpressure        recovery and abort_mark ready 30% of the time, window relaxed to
                        TIMEOUT + 2,200
rcv_reset_mid_recovery  reset with Aborts outstanding, then a command in the first cycle
                        after reset that must time out
======================= ====================================================================

Limitations
-----------

* With the recovery or abort-mark sink slow, the scan stalls and the detection
  window can be exceeded. The backpressure test checks the relaxed window only.
* An Abort already in the output queue when its drive is disabled waits for
  the submission engine, which holds ready low for a disabled drive. It blocks
  mailbox entries for other drives until the drive is enabled again, and the
  re-enabled drive then receives it and its completion is counted as stale.
* A command armed while its TIMEOUT was zero for more than 2^33 cycles can be
  timed out up to 2^33 cycles late once TIMEOUT is set.
* Two containments in the same cycle, one from each scan, give one
  ``stats.contained`` pulse.
