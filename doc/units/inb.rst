Inbound write router (vgd_inb)
==============================

The inbound write router is the AXI4 slave for drive traffic into the 128 MiB
aperture. Write bursts pass a three-stage hit pipeline that decodes the aperture
and translates the address through the stream's micro-TLB. Every data burst is
then stored in the 128 KiB staging buffer and issued from there as one output
burst to ``m_mem`` or ``m_up``, once its translation is known and its master has
room. Completion queue writes are unpacked into ``cqe`` transfers, reads of
submission queues and PRP lists are forwarded to the submission engine, and
per-tag counters hold the fence of every command until its writes are
acknowledged. In the read-write build (``WRITE_PATH = 1``) data-window reads are
forwarded to the write path, which returns their beats, and writes to the data
window of a WRITE command are refused. The recovery unit can mark a command
aborted and can contain a drive, which shuts its requester out of the aperture.

Submodules
----------

=================== ==========================================================
Module              Contents
=================== ==========================================================
vgd_inb_decode      AW admission, tag table copy, pipeline stages one to
                    three, decided-burst queue
vgd_inb_write       W routing, CQ burst buffer and unpacking, B queue
vgd_inb_stage       staging banks, slots, fill resolution, ready and discard
                    queues, reader lanes, late releases
vgd_inb_wheel       miss queue and timer wheel of staging
vgd_inb_issue       one per output master: ID pool, AW queue, beat queue, B
                    handling and epoch release
vgd_inb_count       per-tag counters, fence, live, fenced, replay and aborted
                    bits, command generations, abort and read marks
vgd_inb_read        AR decode, aperture reads, SGL data pointer bits,
                    forwarding to the write path, R ordering
vgd_inb_pick        lowest set bit of a vector, 32-bit groups with a summary
vgd_inb_slot_fifo   slot-number queue with two push ports
vgd_inb_checker     bound assertions (simulation only)
=================== ==========================================================

Write pipeline
--------------

========= ===================================================================
Cycle     Work
========= ===================================================================
AW        handshake, tag table read
stage 1   aperture, requester, burst and window checks
stage 2   fenced check, micro-TLB lookup (counted by the ATC on a hit)
stage 3   physical address, route, push to the decided queue, count
W         beats of the burst at the head of the decided queue
========= ===================================================================

AW is accepted while the decided queue (8 entries) has a slot for every burst
already in the three stages, so the stages never stall and each burst is looked
up exactly once. W beats are taken for the burst at the head of the decided
queue. Refused bursts have their beats consumed and dropped, CQ bursts go to
the CQ buffer and data bursts to staging. The B response is queued (4 entries)
when the last beat is accepted, whatever happens to the data later.

The physical address is the 4 KiB physical page from the translation with the
4 KiB offset of the virtual address ``{command va[63:17], offset[16:0]}``. The ATC
answers a micro-TLB lookup and a fill with the 4 KiB page that holds the address,
whatever the size of the page it found, so the router needs no page size and a
burst never crosses a 4 KiB boundary. Pages in
``[hbm_base, hbm_limit)`` go to ``m_mem``, all others to ``m_up`` with
``aw_user = AT_TRANSLATED``.

Staging
-------

Staging holds 1,024 beats of 1,152 bits (data and strobes) in two banks of 512
beats, each a one-port ``vgd_ram_1p``. The reader chooses its beat first, and the
writer then writes into the other bank, so one beat in and one beat out proceed
in every cycle. When the reader is idle the writer alternates between banks.
Each bank has a free bit per beat, and the writer takes the lowest free beat of
its bank. The writer stalls only when its bank is full.

A burst takes one of 256 slots at its first beat and keeps it until it has been
read out or discarded and its fill, if any, has been answered. The slot number
is also the ``miss`` ticket, so a ticket is never reused before its fill. At the
last beat the burst descriptor (tag, length, beat numbers, page, page offset and
epoch) is written to a 256-entry descriptor RAM. A burst that hit in the
micro-TLB is then queued for its route. A burst that missed is queued for the
ATC (4 entries) and sent on ``miss`` with its slot as the ticket.

Every data burst is stored and forwarded, including hits whose master is idle.
An output burst is therefore started only when all its data is in the bridge,
so the master port is never held waiting for link data, and back-pressure from
either master is absorbed until staging is full. By construction a hit burst
appears on its master's AW channel three cycles after its last beat is
accepted, when its lane is free.

Each route has a ready queue of slots in the order they became ready, so hits to
one route leave in link order. Two reader lanes, one per route, each hold one
burst. A lane loads its next descriptor in the cycle it reads the last beat of
the current one, so one-beat bursts leave at one per cycle. The two lanes share
the descriptor read port with the discard queue in rotation, and share the beat
read in alternate cycles when both have work. A lane reads beat zero only when
its master can take the output AW, and reads a beat only when the master's
beat queue (3 entries) has room for it counting the beat in flight. A stalled
master therefore holds only its own lane.

Misses and timeout
------------------

Fills are registered and resolved one cycle later against the slot. The route of
a fill is decided from its 4 KiB page against the HBM window as the fill is
registered, so the window compares stay off the ready queues' write enables. Let
M be the cycle of the ``miss`` handshake and F the cycle of its fill.

=============================== ============================================
Fill                            Outcome
=============================== ============================================
HIT, F - M <= 256               burst queued for the route of its page,
                                issued with the fill's page and epoch
NOT_PRESENT or FAULT,           burst discarded, count released, command
F - M <= 256                    marked for replay
none by F - M = 257             burst discarded, count released, command
                                marked for replay
HIT, F - M >= 257               epoch released on an idle release port
any other, F - M >= 257         slot freed
=============================== ============================================

The timeout is found by a timer wheel of 512 entries in a ``vgd_ram_1r1w``. The
slot of a miss is written at the entry of the handshake cycle, and the entry of
cycle M is read back in cycle M + 256, so the slot is checked in cycle M + 257.
A fill resolved in that same cycle (F = M + 256) takes priority. The bound is
exact, with no slack. Each slot also records the wheel entry of its own miss,
so a slot reused within 256 cycles cannot be timed out by an older entry.

Discarded bursts go to the discard queue. Its descriptor read frees the burst's
beats and sends the decrement with a replay mark. ``stats.replay_mark`` pulses
when a command is first marked. A late HIT marks its slot, and marked slots are
released one per cycle on ``release_mem`` when it is idle, otherwise on
``release_up``.

Decode rules
------------

Checks are applied in the order of the table. The first failing one decides.

================================================ ===========================
Condition                                        Result
================================================ ===========================
AxADDR[63:27] differs from the aperture base     DECERR
no enabled drive has REQUESTER equal to AxUSER   SLVERR
requester's drive contained (see Recovery)       SLVERR
AxBURST not INCR, AxSIZE not 7, AxLEN over 3,    SLVERR
or the burst crosses 4 KiB
control chunk of another drive, or a write that  SLVERR
does not start in the I/O CQ or admin CQ
data window: tag not live, another drive, or     SLVERR
addressed bytes outside ``[va, va + length)``
data window of a WRITE command (read-write       SLVERR
build)
data window of a command marked for replay or    OKAY, discarded
aborted
data window of a tag whose fence was issued      SLVERR (stage two)
otherwise                                        OKAY, forwarded
================================================ ===========================

The read-write build stores one more bit per tag in the tag table copy, set
when the command's opcode is ``OPCODE_WRITE``. A write refused for it has its
beats dropped and pulses ``stats.reject``, like every other refusal, and it is
refused also when the command is marked for replay or aborted.

The window range check uses the bytes addressed by the burst, from AxADDR to the
end of its last beat. Because command ranges are multiples of the LBA size, this
matches a check of the enabled bytes for every burst that a drive can issue.

A fence is issued into the counters only in a cycle where no data burst that
passed the fenced check is in stage two or three. While a fence waits, AW
admission stops, so the wait lasts a few cycles. A write whose AW handshake is
in the cycle before the ``fence_arm`` handshake of its tag, or later, is refused
with SLVERR. Every earlier write is counted before the fence compares the
counts, so no write is counted after ``fence_done``.

The fenced bit of a burst is read in stage one and registered, with the
accepted fence and the ``tag_write`` of that cycle applied, so stage two sees
the value a direct read would give. This keeps the 1,024-way select out of
``fence_arm_ready``, which depends only on stage two and three registers.

Completion queue writes
-----------------------

A CQ burst is held whole in a 4-beat buffer. Every 16-byte entry of a beat must
have all or none of its strobes set, and every entry with strobes must lie in
the I/O CQ below the drive's depth or in the admin CQ. A beat that fails turns
the burst's B into SLVERR, and no entry of the burst is delivered. A good burst
is released at its last beat, and its entries leave on ``cqe`` one per cycle in
address order. A following CQ burst waits until the buffer is empty. Data
bursts never wait for it, and CQ bursts never wait for staging.

Reads
-----

A read is forwarded to the submission engine when it is a legal burst of an
enabled drive that is not contained and one of the following holds.

* I/O SQ of the drive's own chunk, where the first entry addressed by every beat
  is below the depth.
* Admin SQ of the drive's own chunk, within its 512 bytes.
* PRP lists, where every list touched (at most three) belongs to a live tag of
  the reading drive whose command has PRP data pointers.

A command with an SGL data pointer has no PRP list. The read path keeps one bit
per tag, written from the tag entry's ``sgl`` on every ``tag_write``, and a list
of a tag with the bit set fails the list check above. Such a read is refused like a read of a list of a free tag. The
bit is not reset, because it is read only together with the tag's live bit.

In the read-write build a read of a data window (an aperture address outside
every control chunk) is forwarded to the write path when it is a legal burst of
an enabled drive that is not contained, its tag is live and the tag's command
belongs to that drive. Everything else is answered with SLVERR (DECERR outside
the aperture), every beat with zero data, and pulses ``stats.reject``. The
read-only build answers every data-window read with SLVERR.

The AR handshake is followed by one decode cycle, in which the tag state is
looked up and the read is pushed into the order queue and, when forwarded, into
a 4-entry request queue for its destination. AR is accepted while the order
queue and every request queue have room for the read in the decode cycle. The
order queue holds 64 reads in the read-write build and 4 in the read-only build.

R bursts leave in AR order, whole bursts, whatever their source. The order queue
records for each read whether its beats come from ``aperture_rdata``, from
``wrp_rdata`` or from the router itself. The beats of the head read pass from
their channel to R in the same cycle, and the other channel waits. A read whose
beats arrive with ``refused`` set is counted once, on its last beat, in
``stats.reject``.

Write path
----------

=========== ======================= ===========================================
Port        Kind                    Contents
=========== ======================= ===========================================
wrp_read    ``vgd_stream_if``       ``wrp_read_t``, one per forwarded
            source                  data-window read
wrp_rdata   ``vgd_stream_if`` sink  ``wrp_beat_t``, the beats of forwarded
                                    reads in ``wrp_read`` order
read_mark   ``vgd_stream_if`` sink  ``cid_t`` {generation, tag} of a command
                                    to mark for replay
=========== ======================= ===========================================

A forwarded read carries its AXI ID, the requesting drive as ``stream``, the
tag from address bits [26:17], the window offset from bits [16:0] and the burst
length minus one. ``discard`` is the tag's replay bit or aborted bit as seen in
the decode cycle. The write path checks the rest of the source-read rules
(alignment, opcode, byte range). The ID of ``wrp_rdata`` beats is not used,
because R takes its ID from the order queue.

A read mark is applied like the router's own replay marks. Its tag's
generation is read from the generation RAM in the cycle of the handshake and
compared in the next cycle, as for an abort mark. If the tag is live with that
generation, its replay bit is set, so later reads of the command are forwarded
with ``discard`` set and its ``fence_done`` reports ``replay = 1``, including a
``fence_done`` loaded in the compare cycle. ``stats.replay_mark`` pulses only
for the first replay mark of a command, own or read, and never for an abort
mark. The router's own mark and a read mark can both be new in one cycle for
different commands, so in the read-write build the pulses are registered and
pass through a counter, and come two cycles later than in the read-only build.

Abort marks have priority on the read port of the generation RAM and are always
accepted. A read mark taken in the cycle of an abort mark handshake is held in a
one-entry register and reads the generation in the first later cycle without an
abort mark handshake. ``read_mark`` is ready out of reset in every cycle except
while a mark is held, which is from the cycle after its handshake up to and
including its generation read, so no second mark is taken while one waits. The
ready comes from that register and not from the recovery unit's valid. Let H be
the cycle of the read-mark handshake, with abort marks taken in cycles H to
H + n - 1 and none in H + n.

============= =============== ============ ================================
Abort marks   Generation read Compare      ``read_mark`` low
============= =============== ============ ================================
none in H     H               H + 1        never
n >= 1        H + n           H + n + 1    H + 1 to H + n
============= =============== ============ ================================

The generation read of a held mark forwards a ``tag_write`` of the same cycle,
as for an abort mark. A ``tag_write`` of the tag while the mark is held
therefore gives the new command's generation, and a mark for the earlier
command is ignored. A read mark and an abort mark of one command in one cycle
both take effect. The command is aborted and marked for replay, its later
writes are discarded as for any abort mark, its ``fence_done`` reports
``replay = 1``, and ``stats.replay_mark`` pulses once, for the read mark.

In the read-only build none of this logic is elaborated. ``wrp_read`` stays
invalid, ``wrp_rdata`` and ``read_mark`` are never ready, and the order queue,
the tag table copy and the replay-mark pulse are those of the unit without the
write path.

Counters and fence
------------------

The outstanding count of a tag is the difference of two 11-bit counters, one
incremented per counted burst and one per acknowledged or discarded burst. Each
counter lives in two ``vgd_ram_1r1w`` copies (1,024 x 11 bits each), one read by
its own read-modify-write pipeline and one read by the other pipeline, so one
increment and one decrement are applied every cycle. Writes of the current and
previous cycle are forwarded. A fresh bit per tag and counter, cleared by
``tag_write``, makes a counter read as zero until it is first written, so the
RAMs need no clearing after reset. The fresh bits are sampled in the cycle of
the RAM read, so the forwarding covers the same writes for both.

Each pipeline has three cycles: the RAM read, the compare and the update. The
compare result is registered and written to the armed and done bits in the
update cycle, because decoding the tag over 1,024 flops in the compare cycle
does not meet the clock. The decrement compare therefore forwards the update in
flight. A tag armed by the previous fence compare counts as armed, and a tag
made done by the previous decrement counts as not armed. A ``tag_write`` in the
compare cycle cancels the update of its tag.

A fence enters the increment pipeline only in the cycle of its ``fence_arm``
handshake, which is a cycle without an increment. A fence held back by a burst
in stage two is not compared until it is accepted, because an early compare of
an idle tag would mark it done twice. If the counts match, the tag is marked
done. Otherwise it is armed and the decrement that makes them match marks it
done. Done tags are picked by a 32 x 32 priority search and sent on
``fence_done`` with the tag's replay bit or aborted bit, and the tag stops
being live in the cycle before ``fence_done`` is offered. The lowest group that
holds a done tag is chosen from the flags of the previous cycle and registered
(``group_pick``), and the lowest done tag of that group is picked. The group
summary is kept out of the path from the done flags back into themselves
because that path missed the clock in synthesis. A group that has emptied since
it was chosen gives one cycle without a pick.

Decrements come from the B responses of both masters and from discarded bursts.
Each master's B is written into a 64-entry queue in the cycle it arrives, and the
epoch of the burst is released on ``release_mem`` or ``release_up`` in the next
cycle. An output ID returns to its pool only when its decrement leaves the
queue, so the queue cannot overflow. A non-OKAY B carries a replay mark.
``stats.reject`` pulses once per refused access through a counter, because a
write and a read can be refused in the same cycle.

Recovery
--------

============ ======================= ========================================
Port         Kind                    Contents
============ ======================= ========================================
abort_mark   ``vgd_stream_if.sink``  ``cid_t`` {generation, tag} of a command
                                     to mark aborted
contain      ``vgd_contain_if.unit`` ``contained[7:0]``, one bit per drive
============ ======================= ========================================

The generation of every tag's command is written from ``tag_write`` into a
1,024-entry RAM. An abort mark is always accepted out of reset. Its tag's
generation is read in the cycle of the handshake and compared in the next
cycle, with a ``tag_write`` of the handshake cycle forwarded. If the tag is live
and the generations match, the tag's aborted bit is set. A mark for another
generation or for a tag that is not live is ignored, and a ``tag_write`` in the
compare cycle wins over the mark. Read marks of the write path use the same
compare (see `Write path`_). The aborted bit acts like the replay bit: a
data write whose AW handshake is in the cycle after the mark's handshake, or
later, is answered OKAY and discarded, and ``fence_done`` reports
``replay = 1``. A mark compared in the cycle that loads the tag's
``fence_done`` is included in it. Abort marks do not pulse
``stats.replay_mark``, and a later inbound replay mark of the same command still
does. Writes accepted before the mark are counted, forwarded and acknowledged
as usual.

The ``contain`` bits are registered, and each AW and AR handshake takes the
registered bits with it. An access whose handshake is in the cycle after its
requester's bit is first high, or later, is refused with SLVERR while the bit
stays high. The requester is the drive found by the decode (the lowest enabled
drive whose REQUESTER equals AxUSER). Refused writes have their beats dropped,
refused CQ writes deliver no entry, refused reads return zero data, and each
refusal pulses ``stats.reject`` once. Bursts of the drive that were accepted
earlier are counted and drain normally, so their commands' fences complete.

Memories
--------

========================== ================= ==============================
Memory                     Size              Wrapper
========================== ================= ==============================
staging banks              2 x 512 x 1,152   vgd_ram_1p
staging descriptors        256 x 118 bits    vgd_ram_1r1w
fill pages                 256 x 54 bits     vgd_ram_1r1w
timer wheel                512 x 8 bits      vgd_ram_1r1w
tag table copy             1,024 x 107 bits  vgd_ram_1r1w
                           (108 read-write)
command generations        1,024 x 6 bits    vgd_ram_1r1w
increment counters         2 x 1,024 x 11    vgd_ram_1r1w
decrement counters         2 x 1,024 x 11    vgd_ram_1r1w
beat free bits             2 x 512 bits      flops
slot state, wheel entry,   256 x 27 bits     flops
page bits, late epoch
ready and discard queues   3 x 256 x 8 bits  flops
CQ burst buffer            4 x 1,024 bits    flops
live, replay, aborted,     8 x 1,024 bits    flops
armed, done, fenced,
fresh bits
tag drive copy             1,024 x 3 bits    flops
SGL data pointer bits      1,024 x 1 bit     flops (in ``vgd_inb_read``)
read order queue           4 x 19 bits       flops
                           (64 x 20 in the
                           read-write build)
write-path request queue   4 x 41 bits       flops (read-write build)
========================== ================= ==============================

Reset
-----

The unit registers its ``rst_n`` port in vgd_reset_reg, and every control flop
and submodule takes the registered reset. The unit reads the ``inb`` view of the
configuration channel (aperture base, HBM window, and the enable, requester and
depth of each drive).

Every valid output comes from a queue or a register that is cleared in reset. A
``running`` flop is cleared in reset and set at the first edge at which the
registered reset is high. It gates the readys that would be high in an empty
unit: ``s_axi_awready``, ``s_axi_arready``, ``fence_arm.ready``,
``abort_mark.ready`` and ``read_mark.ready``. The valids of ``fence_arm`` and
``read_mark`` are gated by it on their way into the counters, so that the
counters see only transfers that took place. The other readys (``s_axi_wready``
and ``wrp_rdata.ready``) follow a burst or read that was accepted after
``running`` rose. Every valid and ready output is therefore low from the second
edge with ``rst_n`` low until ``running`` rises, and no output depends on a reset
net through logic. In the block the unit's ``rst_n`` is the block's registered
reset, so the inbound port accepts an access in the first cycle after reset as
the interface specification defines it.

The inputs without a ready (``tag_write``, micro-TLB fills and the B channels)
are not gated, because their sources are units that are quiet until the same
edge.

Idle
----

``idle`` is the unit's report to the power manager (see the Power manager document, section Idle of
a unit). It is a flop that is set only after two cycles in a row in which the unit holds no work and
none of its channels carries a valid or a pulse, so it is low in the cycle after any transfer. The
inbound router holds work while a burst is in the decode pipeline or waiting for its write data,
while a staging slot is held or a late release is owed, while a write response, a read or a
completion-queue burst is in progress, while a write is queued or outstanding on either master port,
while a fence is armed or its answer pending, while a read mark is held for its generation read,
while an abort or read mark is being compared, and while a refusal or replay-mark pulse is queued.
A read waiting for the write path's beats holds work through the order queue.

Assertions
----------

The bound checker takes the registered reset and checks nothing before its first
low sample, because the reset register starts from a random value at power-up.
It asserts that every valid and
ready output is low in each cycle that follows an edge with the registered reset
low,
that every source output holds its valid and payload until accepted, that epoch
releases are never refused, and that none of the internal queues (decided
bursts, B, both decrement queues, miss queue, both beat queues, read requests
and read order) is pushed while full. For staging it asserts that a ticket is
sent only when no fill is owed for it, that every fill answers an owed ticket,
that a beat is written only when free and read only when in use. It keeps its
own armed bit per tag and asserts that ``fence_done`` names an armed tag and
that a tag is never armed twice. It also asserts that the registered fenced bit
of stage two equals a direct read of the tag's fenced bit.

For the write path it asserts that ``wrp_read`` holds its valid and payload
until accepted and that ``wrp_read``, ``wrp_rdata`` and ``read_mark`` are quiet
in reset. In the read-write build it keeps its own flag for a held read mark
and asserts that ``read_mark`` is ready out of reset exactly when no mark is
held. From its own copy of each tag's opcode it asserts that a data write to a
WRITE command is never forwarded. In the read-only build it asserts that the
three channels are never valid or ready.

For recovery it asserts that ``abort_mark`` is ready in every cycle after the
end of the first reset. It keeps its own generation and aborted bit per tag and asserts that a
data burst of an aborted command is never forwarded and that the
``fence_done`` of an aborted command reports a replay. It asserts that a write
or read taken in the cycle after its requester's contained bit was high is
refused.

Verification
------------

``dv/unit/inb/run.sh`` builds the unit with its checker under Verilator twice,
in the read-only and in the read-write build, and runs the same bench on each.
The read-only build runs 46 tests and the read-write build the same 46 and 9
more, all on fixed seeds. Tests of the read-write build carry the prefix
``rw_``. The harness models the ATC (same-cycle micro-TLB answers, miss latency
and results, epoch counts), both output masters (random ready, B latency and
order between IDs, error responses), the completion engine (``fence_arm``,
``cqe``), the submission engine, the recovery unit (``abort_mark``,
``contain``) and the write path (random ``wrp_read`` ready, beats returned in
order after random delays, refused reads, error beats, read marks), and checks
every outcome against a model of the port rules above. Every test of the
read-only build also checks that the write-path channels stay idle. In the
read-write build every test checks ``read_mark`` ready in each cycle against
the bench's own model of the held mark, and the bench changes the ``read_mark``
payload while its valid is low. A test ends in the cycle after its first failed
check, so that a faulty design fails quickly.
The bench follows the registered reset. It checks that every valid and ready is
low from the second edge with ``rst_n`` low until the second edge with ``rst_n``
high, and it starts traffic in the cycle after that edge.

All 98 tests passed under ``make test`` in the CI run of commit ``8000bb8``, 45
in the read-only build and 53 in the read-write build. On the current tests
``dv/unit/inb/run.sh`` passed all 101, 46 in the read-only build and 55 in the
read-write build.

Copies of the unit with deliberate test faults were run with the same bench.
They are not part of the design.

=============================================== ================================
Fault in the copy                               Result of ``dv/unit/inb/run.sh``
=============================================== ================================
list check ignores the bit of the middle list   sgl_list_refused fails
``read_mark`` ready in exactly the cycles       nine tests of the read-write
without an abort mark, with the checker of      build fail at the bench's check
that rule                                       of ``read_mark`` ready,
                                                read_marks_with_aborts and
                                                read_mark_meets_abort among them
the same, with the bench's check of             read_marks_with_aborts and
``read_mark`` ready taken out                   read_mark_meets_abort fail at
                                                their own checks of the
                                                handshake cycle, the other 53
                                                tests pass
=============================================== ================================

=================== ============================================================
Test                Checks
=================== ============================================================
decode_errors       every DECERR and SLVERR case of the write decode
hit_routes          4 KiB, 64 KiB and 2 MiB pages, both routes, partial strobes
cqe_forward         I/O and admin CQ entries, partial entry, depth, order
aperture_reads      SQ, admin SQ and PRP reads, refusals, R order and data
sgl_list_refused    list reads of commands with an SGL data pointer refused
                    alone, first, last and in the middle of a three-list
                    burst, while PRP lists beside them are forwarded; a tag
                    that changes between the two kinds; 300 random list
                    reads over 64 tags of which about one in three has an
                    SGL data pointer
fence               fence of an idle tag within 12 cycles, fence held by B
miss_fill           misses filled within the timeout
miss_fault_replay   NOT_PRESENT or FAULT fill, replay mark, later write dropped
stage_timeout       fills after 256 cycles, replay mark, late epoch release
b_error_replay      error B responses mark the command
random_*            six seeds of mixed traffic with back-pressure
throughput_*        128-byte and 256-byte bursts with hits and no back-pressure
reset_mid_traffic   reset under traffic, access in the first cycle after reset
staged_rate_*       every burst misses, fills after 50 to 200 cycles, full rate
hits_pass_staged    hits of another command land before a staged burst's fill
backpressure\_      both masters stopped for 400 cycles, 400 beats taken with
absorbed            ``s_axi_wready`` high throughout
cqe_while_staged    CQE delivered before the staged data's fill, fence_done
                    after it
timeout_fill_256    fill at F - M = 256 issues the burst
timeout_fill_257    fill at F - M = 257 discards it, marks the command and
                    releases the fill's epoch
late_fill_release   fill 700 cycles after the miss released within 4 cycles
staging_full        masters stopped, 4-beat bursts, accepted beats stop
                    between 1,024 and 1,030, then every byte lands once
fence_race          writes sent around the fence of their tag, each counted
                    before fence_done or refused
fence_held          fences of idle tags offered while bursts of another tag
                    are in decode, each answered once
fence_align         a write of the fenced tag swept over 16 alignments around
                    the fence handshake
cq_bad_later_beat   multi-beat CQ bursts, bad later beat delivers no entry
reset_with_staged   reset with staged bursts and stalled masters, access in
                    the first cycle after reset, traffic again
abort_match         abort mark of the live generation, later writes discarded
                    with OKAY, replay flag set, no replay-mark pulse, another
                    command unaffected
abort_stale         stale generation, tag not live, mark after fence_done, and
                    marks in and before the cycle of a tag_write
abort_race_data     marks swept over the AW handshakes of a stream of writes
abort_race_cqe      marks swept from the CQE through the fence to fence_done
contain_refuse      contained drive's data, CQ and admin CQ writes and SQ,
                    admin SQ and PRP reads refused, another drive unaffected,
                    staged writes drain, access again once the bit clears
contain_race        contained bit raised around write and read handshakes
random_recovery_*   two seeds of mixed traffic with random abort marks (live
                    and stale generations) and containment
order_depth         80 reads whose data is held back: exactly 64 accepted in
                    the read-write build and 4 in the read-only build, then all
                    answered in order
random_power_up_*   four random power-up states: 256 PRP list reads of tags
                    without a command, each from a random drive, refused, then
                    mixed traffic with misses
=================== ============================================================

The read-write build adds these tests.

======================= ========================================================
Test                    Checks
======================= ========================================================
source_reads            data-window reads forwarded with their fields and beats
                        returned in AR order among SQ and list reads, refusals
                        (another drive, free tag, 4 KiB crossing, narrow beats,
                        control tag), windows of READ commands and unaligned or
                        out-of-range reads forwarded for the write path to judge
source_refused          six refused reads of one to four beats counted once
                        each, error beats passed with no count
source_discard          reads forwarded with ``discard`` after a read mark, an
                        abort mark and the router's own mark, and without it
                        after a stale mark
write_window_refused    writes to a WRITE command's window refused and never
                        landed, also once the command is marked, while writes to
                        a READ command land
read_marks              generation compare, second mark, tag not live, mark of a
                        command the router marked, mark after fence_done, and a
                        read mark swept over ten cycles around the router's own
                        mark of one command, each command counted once
read_marks_with_aborts  a read mark taken beside the first of 20 stale abort
                        marks is held with ``read_mark`` low until its
                        generation read, the next mark is taken in the cycle
                        after, and a data-window read swept over the compare
                        cycle gets ``discard`` from the read decoded after it
read_mark_meets_abort   a read mark and an abort mark of one command in one
                        cycle (aborted and marked, later writes discarded with
                        OKAY, ``replay = 1``, one replay-mark pulse), a read
                        mark in the cycle after the abort mark, a mark held
                        across six abort marks of its own and other commands,
                        a ``tag_write`` of the tag in each cycle of the wait,
                        and ``fence_done`` loaded from four cycles before to
                        two after the compare
source_random_seed*     two seeds of data-window, SQ, illegal and write traffic
                        with a slow write path that refuses reads, returns error
                        beats and sends read marks
======================= ========================================================

Every test checks that each forwarded byte lands once at its physical address
and route, that fence_done follows the last acknowledgment, the replay flag, the
epoch counts, and the reject and replay-mark pulse counts. The harness decides a
timeout from the unit interfaces alone (no fill 257 cycles after the miss handshake).

The throughput tests (``throughput_*`` and ``staged_rate_*``) print the share of
W cycles with ``s_axi_wready`` low. In the ``make test`` run of commit
``8000bb8`` every one of them gave the figure below in both builds.

============================================ =======================
Measurement (``dv/unit/inb/run.sh``)         ``s_axi_wready`` low
============================================ =======================
hits, 128-byte and 256-byte bursts           0.000% of W cycles
every burst staged, 128-byte and 256-byte    0.000% of W cycles
bursts, fills after 50 to 200 cycles
============================================ =======================

Limitations
-----------

* Staging holds at most 256 bursts as well as 1,024 beats, so with 256-byte
  bursts only 512 beats are used, and shorter bursts behind a stalled master
  fill the slots with fewer beats still. One-beat bursts at the full rate whose
  fills all take close to 256 cycles would need 257 slots and stall the link
  briefly. With ``m_mem`` stalled the port stops accepting once all 256 slots are
  held, and when the drives' bursts average under two beats, fewer than half of
  the 1,024 beats are then in use.
* The miss queue holds 4 bursts. If the ATC holds ``miss_ready`` low longer
  than that, data bursts that missed back-pressure the link.
* Every data beat is written to and read from staging once, hits included.
* ``discard`` is taken in the read's decode cycle. A mark compared after that
  does not change a read already forwarded, and the write path answers that read
  from memory.
* A read mark compared after the command's ``fence_done`` was loaded is
  ignored, as the tag is no longer live. This includes a mark taken before the
  load and held beside abort marks past it. The write path must send the mark
  before the drive can see the failed beat and complete the command.
* A read mark compared in the cycle of a ``tag_write`` to its tag sets no
  replay bit, because the ``tag_write`` wins, but it still pulses
  ``stats.replay_mark``, so REPLAY_COUNT counts a mark that no command keeps.
  A probe test run outside the suite showed this. No test of the suite covers
  the case.
* The random bench does not compare ``discard``, because a read mark may cross a
  read's decode there. Directed tests compare it.
* ``make synth`` of commit d39aad5, the release RTL, meets the clock in both
  builds, with a worst slack in this unit of +186 ps in the read-only build and
  +247 ps in the read-write build (Synthesis, section Final RTL). On commit
  f44da44, before the group of the done pick was registered, the read-only build
  missed by 143 ps from the finished-command flags through the pick of one among
  1,024 and back into the flags.
* At the default 40% utilization the read-only layout of the unit on commit
  d39aad5 failed in global routing, with the wires crowded at the die's left
  edge beside the macros of the generation memory. At 32% both builds met
  (commit c912ac1), with a worst setup slack of 273 ps (read-only) and 110 ps
  (read-write) at WC and a worst hold slack of 7 ps at BC (Synthesis, section
  Layout).
* The read-write build registers the read refusals and the replay-mark pulses
  before their counters, because a synthesis run of the read-write build on the
  RTL before commit a82cca6 gave -181 ps from the read decode into the 16-bit
  refusal counter. The write refusal is registered
  in both builds and sent straight from that register when no refusal waits, so
  REJECT_COUNT moves in the same cycle as it would without the register.
* In the read-write build ``stats.reject`` pulses one cycle later for read
  refusals, and ``stats.replay_mark`` two cycles later, than in the read-only
  build.
