Splitter and pre-translator (vgd_split)
=======================================

The splitter takes each accepted request from the ring front end, checks that its
completion address translates, and cuts its destination range into NVMe
commands. Every command is translated and pinned in the ATC, given a tag and an
SQ slot, written to the tag table and passed to the submission engine. Pages that
are not present are brought in through page requests. A command that the
completion engine replays is issued again on its own tag, and the work of a
contained drive is ended. A request with a scatter-gather list is cut one Data
Block at a time, with the elements of its list delivered by the SGL walker.

Structure
---------

Per-request state is kept in memories indexed by RID, so the splitter can hold
every request the ring front end can send and a stalled drive never blocks
intake. Work items are called entries: a request is {1'b0, RID} and a replay is
{1'b1, tag}, the same encoding as a page-request waiter. An entry is always in
exactly one place: the run queue, a translation slot, the engine, one wait list,
parked on a page request, or parked on its walk slot.

============================ ======================================================
Module                       Contents
============================ ======================================================
``vgd_split``                intake, commit decision, idle
``vgd_split_actions``        engine actions of each state: memory writes, run
                             queue and list pushes, outputs
``vgd_split_events``         engine state, choice of the next event, event registers
``vgd_split_store``          context, lookup and range memories
``vgd_split_xlate``          translation slots, lookup issue, answer queue
``vgd_split_cutter``         command length, block count, next row sums, replay
                             page size
``vgd_split_lists``          wait lists, their links and wake conditions
``vgd_split_pages``          ``page_req`` register and page-response queue
``vgd_split_out``            output queues, cut-before-command order, ``tag_write``
``vgd_split_walk``           walker pulses, slot choice, parked walks, SLBA and
                             bytes left of the walk held by the engine
``vgd_split_tags``           tag free list and control-class tags
``vgd_split_cancel``         per-RID flag of requests cancelled by a containment
``vgd_split_table``          memory with a registered write stage
``vgd_split_fifo``           memory-backed FIFO with the head fetched ahead
``vgd_split_pkg``            row and answer types shared by these modules
============================ ======================================================

================ ================= ================================================
Memory           Size              Contents
================ ================= ================================================
context          1,024 x 255 bits  opcode, drive, nsid, PASID, next VA, next SLBA,
                                   bytes left, list flag, walk slot, bytes left
                                   in the Data Block
lookup           2,048 x 95 bits   per entry: PASID, page to look up next, cpl_va
                                   checked, fresh, drive, RID, list flag, page
                                   kind, walk slot, and in the read-write build a
                                   read-only bit (96 bits)
range            1,024 x 152 bits  per tag: VA, length, SLBA and generation of its
                                   last command
run queue        2,048 x 11 bits   entries waiting for a translation slot
wait links       2,048 x 11 bits   next entry in the same wait list
page responses   32 x 12 bits      page responses not yet handled (flops)
cancel flags     1,024 x 4 bits    per RID: drive and cancelled flag (flops)
tag free list    1,024 x 16 bits   free tags 0 to 1015 with their generation
tag generations  1,024 x 6 bits    generation of each main tag as last given out
walk slots       32 x 13 bits      RID and drive of each walk slot (flops)
================ ================= ================================================

Writes to the context, lookup and range memories are registered at the memory
inputs (``vgd_split_table``) and reach the memory one cycle after they are
issued. There is no forwarding, because an entry whose rows were just written is
read again only after a pass through the run queue (at least three cycles), a
wait list, or a new translation answer. The checker asserts that no context or
lookup row is read in the cycle after its write.

The run queue and the tag free list are memory-backed FIFOs with the head fetched
ahead into a register (``vgd_split_fifo``). A pop is followed by one cycle
without a head. The tag free list is filled with tags 0 to 1015 at generation 0
over 1,016 cycles after reset, and ``request.ready`` and ``tag_free.ready`` stay
low until it is full. Tags 1016 to 1023 form the control class, held in flops
with their generations. Their windows hold the queues and PRP lists in the upper
64 KiB.

Translation
-----------

Up to 32 entries are in translation at once (PRE_SLOTS), one lookup each. An
entry popped from the run queue takes the lowest free slot, its lookup row is
read, and the request goes out on ``xlate`` with the slot number as its ID and
``need_write`` set, except as described in WRITE commands below. The first lookup of a request is of cpl_va with ``pin`` clear.
Every later lookup is of the page of the next command start with ``pin`` set. A
replay looks up the first page of its range with ``pin`` set. ``fresh`` is set
only on the first lookup after a successful page request. Answers go into a
32-entry queue with the entry, RID and phase of their slot. A slot is freed only
when the engine takes its answer, which bounds the queue. The engine also reads
lookup rows, for page responses and page-list wakes. It does so in the cycle
after it takes the event, from registered state, and the run queue is not popped
in that cycle. This keeps the choice of the next event off the memory's read
address.

WRITE commands
--------------

The drive reads the data of a WRITE command from accelerator memory, so its data
pages need read permission only. In the read-write build (parameter
``WRITE_PATH``) the lookup row carries a read-only bit, set from the opcode when
the row is written. A lookup of a row with the bit and cpl_va checked goes out
with ``need_write`` clear, and a page request for such a row has ``write`` clear.
This covers the first lookup of every command, the fresh lookup after a page
response and the lookups of a replay. The cpl_va check of a WRITE still asks for
write permission, because the completion record is written there. Cutting, pins,
wait lists, replay and the SQ reservation are the same as for a READ, and the
opcode is passed to the submission engine in ``command``. The read-only build
stores no read-only bit and always sets ``need_write`` and ``write``. It still
elaborates the opcode compare for WRITE commands, which no READ uses.

Engine
------

One engine handles page responses, answers, wake-ups and replays one at a time.
Page responses go first, and the other three take turns when more than one is
waiting. An answer that hits takes five cycles: the context row is read, the page, window and
MDTS limits are registered together with the row's address, SLBA, byte count,
LBA shift and replay range, the command length, block count and last and
low-half flags are formed from those registers alone and registered, the command is committed or parked, and the next
context and lookup rows are written. The next row's address, SLBA and byte count
are summed while the commit is offered and written in the cycle after it, which
keeps the 64-bit adders off the path from the reservation grant. Other answers
are handled in the read cycle. An entry that ends (a fault, a failed page
request or a contained drive) spends one more state that waits for room for its
last cut or ``replay_end`` and for its ``unpin``.

The command ends at the first of the request end, the end of the translation
page holding its first byte, the next 128 KiB virtual boundary, the drive's
MDTS limit (128 KiB when ``mdts`` is zero, otherwise 2^mdts x 4 KiB) and, for a
request with a list, the end of the Data Block. The SLBA advances by length >>
lba_shift, and nlb is that block count minus one. The command is the last of its
request when no limit is below the bytes left. It stays in the lower 64 KiB of
its window when any of the limits is within the room left below 64 KiB. Both
flags are decided in parallel with the length, and so is the flag that the
command reaches the end of its Data Block.

A Data Block never reaches past the request end, so its bytes left replace the
request's bytes left as a limit. The limit is chosen from the context row when
the limits are registered, and the length is still the least of four registers.
The Data Block's bytes left for the next row are subtracted in the sum stage with
the other sums.

Commit follows this order:

#. A tag is chosen. A command whose window range lies in the lower 64 KiB takes a
   control-class tag if one is free, otherwise any command takes the head of the
   main free list.
#. The reservation is offered on ``sq_reserve`` for one cycle.
#. When it is granted, in the same cycle the tag is taken, ``tag_write`` is
   loaded into its output register, the command and its cut are pushed into
   two-entry output queues, and the tag's range row is written.
#. In the next cycle the context and lookup rows advance and the RID returns to
   the run queue, unless this was the final command.

``command.sgl`` and ``tag_entry.sgl`` are the drive's ``drive_sgl`` bit, for
every command including replays.

``tag_write`` is valid in the cycle after the grant, which is the first cycle in
which the command can be offered to sub. Sub holds an accepted command for two
cycles before its SQ write, so the tag entry is in the inbound and completion
engines before any drive can see the command.

A command is offered on ``command`` only after its cut has been taken on ``cut``,
so the completion engine has counted it before any done event for it can
arrive. The command queue carries a flag for commands that have a cut, and a
two-bit count of command cuts taken ahead of their commands gates the queue
head. Replays have no cut and are not held.

A request that cannot commit holds nothing. Without a free tag, or without a
granted reservation, its pin is dropped on ``unpin`` and the RID joins the tag
list or its drive's SQ list. It is translated and pinned again when woken. The
reservation is offered only after a tag is known to be available, so a granted
slot is always used in that cycle and no reservation is ever returned.

Wait lists
----------

Twelve linked lists share the wait-link memory: one per drive for SQ space, one
for tags, one for NOPIN answers, one for page requests and one for walk slots.
Waking a list moves its head entry to the run queue, except for the page list,
whose head is sent on ``page_req``, and the slot list, whose head goes to the
engine to take a walk slot. Lists are woken in turn, one wake every two cycles at
most. Replays never wait for a tag. The heads, tails and busy flags are kept for
all sixteen list numbers, so no list index can pass the end of an array. The list
woken is the first ready list from the wake pointer on, or else the first ready
list. Both are picked in parallel from the ready vector, each by isolating its
lowest bit and encoding it with OR trees, so the choice has no chain over the
lists.

=========== ==========================================================================
List        Woken when
=========== ==========================================================================
SQ, drive d a tag last used by drive d is freed, every 256 cycles, or always
            while drive d is contained
tag         the main free list is not empty, a control tag has been freed, or a
            containment sweep is running
NOPIN       once per freed tag and once every 256 cycles (credit counter up to
            31), or a containment sweep is running
page        the ``page_req`` register is empty
slot        a walk slot has been freed or a drive has left its cap, for one sweep of
            the list while some slot is free, or a containment sweep is running
=========== ==========================================================================

The head of the slot list may belong to a drive that is still at its cap. Such an
entry goes back to the tail of the list, and each freed slot sweeps the list once,
so every waiting entry is offered the slot.

The splitter does not see the SQ head, so the freed tag of a drive stands in for
SQ space on that drive, and the timer covers every other case.

Answers
-------

============ ===================== ============================ ======================
Answer       cpl_va check          data page                    replay
============ ===================== ============================ ======================
HIT          request goes on       command cut and committed    command committed
NOPIN        request goes on       RID joins the NOPIN list     entry joins the NOPIN
                                                                list
NOT_PRESENT  page request          page request                 page request
FAULT        cut halt=1, last=1    cut command=0, last=1,       ``replay_end``
                                   status TRANSLATION_FAULT     TRANSLATION_FAULT
============ ===================== ============================ ======================

Commands already issued for a failing request still complete.

Page requests
-------------

A NOT_PRESENT answer, for the cpl_va check or for a data page, puts the RID on
the page list. It holds no translation slot, pin, tag or SQ reservation there.
The list is served in order. When the ``page_req`` register is empty, the head is
woken, its lookup row is read, and ``page_req`` is loaded with:

=========== ================================================
Field       Value
=========== ================================================
waiter      {1'b0, RID}
pasid       PASID of the request
vpn         the page that answered NOT_PRESENT
write       0 for a data page of a WRITE in the read-write build,
            otherwise 1
=========== ================================================

After the handshake the entry is parked until ``page_rsp`` names it. A replay
asks with waiter {1'b1, tag}. ``page_rsp.ready`` is high from the first cycle
after reset. Responses wait in a 32-entry queue, which cannot overflow
because the ATS engine holds at most 32 page requests. The engine reads the
lookup row of a response in the cycle after taking it and acts in the next. On
success the lookup
row is rewritten with ``fresh`` set and the entry returns to the run queue. Every
answer that hits or gives NOPIN rewrites the row with ``fresh`` clear, so only
one lookup is fresh. On failure the entry ends as on a FAULT answer: a halt cut
for the cpl_va check, a cut with command=0, last=1 and status TRANSLATION_FAULT
for a data page, and ``replay_end`` with TRANSLATION_FAULT for a replay.

Scatter-gather lists
--------------------

A request with ``request.sgl`` set has its cpl_va checked as any other. It then
needs one of the walker's 32 walk slots. The engine takes the lowest free slot
when ``drive_full`` is clear for the drive. Otherwise the request joins the slot
list, holding no translation slot, tag or SQ entry. Requests without a list never
wait for a slot. The ``start`` pulse carries the slot, drive, PASID, request
length in bytes, LBA shift and the WRITE flag, and the slot, RID and drive are
kept in flops.

The context row of such a request holds the walk slot and, in its ``block``
field, either the bytes left in the current Data Block at ``va`` or the length and
Last Segment flag of a segment at ``va`` whose page is still to be translated. The
lookup row holds a page kind.

=========== ====================================== ================================
Page kind   Lookup                                 Page request
=========== ====================================== ================================
data        as for any request                     as for any request
segment     ``need_write`` 0, ``pin`` 0            ``write`` 0, then a fresh lookup
walker      none                                   ``write`` 0, then ``resume``
=========== ====================================== ================================

The first segment is pre-translated right after ``start``. A segment answer that
hits gives the ``segment`` pulse {slot, va, bytes, last}, and so does NOPIN,
which the unpinned lookup does not expect. NOT_PRESENT puts the
entry on the page list, and FAULT or a failed page request ends the request with
TRANSLATION_FAULT. After the pulse, and whenever a command reaches the end of its
Data Block, the engine asks for the next element. With ``elem_ready`` set for the
slot it sends ``take`` and handles the element two cycles later. Otherwise the
request is parked on its slot. Its SLBA and bytes left are written to the context
row and it holds no translation slot. A parked request is woken when
``elem_ready`` rises or its drive is contained.

================ ===============================================================
Element          Action
================ ===============================================================
DATA             the Data Block's address and length go to the context row, and
                 the entry joins the run queue to cut it
BUCKET           the SLBA advances by length >> lba_shift and the bytes left by
                 length, then the next element is taken
SEGMENT          the segment goes to the context row and its page is
                 pre-translated
NOT_PRESENT      a page request (``write`` 0) for the page. On success ``resume``
                 is sent and the next element is taken, and on failure the
                 request ends with TRANSLATION_FAULT
ERROR            the request ends with a cut {command 0, last 1, status, detail}
================ ===============================================================

A request ends in the usual ways, and each end of a request that holds a walk
slot also sends ``finish``. The last command of the walk is committed with its
cut's ``last`` set. When the walk ends on a Bit Bucket the request ends with a cut
{command 0, last 1, status SUCCESS}, which is the only cut of a request whose list
holds no Data Block.

The walker's pulses leave from registers, one per cycle at most, because the
engine sends them one state at a time. ``finish_slot`` comes from the context row
at a commit, and from the engine's finish registers, which also keep the cut's
detail, in every other end.

=================== ============================================================
Engine state        Work
=================== ============================================================
``ENGINE_SLOT``     take a walk slot and send ``start``, or join the slot list
``ENGINE_TAKE``     send ``take``, or park the request
``ENGINE_WAIT``     the take is on its way to the walker
``ENGINE_ELEMENT``  act on the element
``ENGINE_BUCKET``   low half of the SLBA sum and the bytes left
``ENGINE_CARRY``    high half of the SLBA, end of the walk or the next take
``ENGINE_PICK``     read the context row of a parked request
``ENGINE_LOAD``     load its SLBA and bytes left
=================== ============================================================

A parked walk that can be woken is taken in the walk turn after a replay, in a
replay turn with no replay waiting, and in any cycle in which no answer or replay
waits and no list could be woken in the cycle before. The set of walks that can
be woken is registered, and the choice is made from flops and the replay port
alone, so it stays off the wake choice. While no parked walk can be woken the
events are chosen as without lists.

The slot choice uses copies of ``slot_free`` and ``drive_full`` registered a cycle
late, to keep the walker's flops off the wake choice. A start reaches these
copies before the next slot choice, because the engine makes its slot choices at
least three cycles apart.

Replay
------

Every commit writes the range row of its tag: VA, length, SLBA and generation.
``replay`` {tag, rid} is taken by the engine, which reads the range row and the
request's context row. The lookup row of entry {1'b1, tag} is written with the
first page of the range and the entry joins the run queue. From there a replay
is translated, parked and woken like a request, with these differences:

* It is committed as exactly one command of the same range, SLBA and drive, on
  the same tag with the generation one above the range row's. The range row and
  the tag free list's copy of the generation are updated, so the tag comes back
  with the generation after that.
* It needs no tag, so it never joins the tag list, and it pushes no cut.
* A replay of a command of a request with a list uses the range row alone and
  never meets the walker.
* The tag entry's page size is the answer's, or 4 KiB when the range does not
  fit in the answered page from its offset.
* It ends with ``replay_end`` {tag, rid, status} when its translation faults, its
  page request fails or its drive is contained. The completion engine then frees
  the tag.

A waiting replay holds no translation slot, tag or reservation, so replays
cannot deadlock with requests on slots or tags. A replay and the answer of a
replay's lookup are not taken in the cycle after a context write, because they
read the context row of a request that may still be cutting.

Containment
-----------

An entry is ended as contained when ``contain.contained`` is set for its drive,
or when it is a request whose cancelled flag is set. The entry then ends with a
cut command=0, last=1 and status DRIVE_CONTAINED, or with ``replay_end``
DRIVE_CONTAINED for a replay, and a pin it holds is dropped on ``unpin``. The
checks are made when a replay is taken, when an answer is read, at the commit
(so no command of d is committed once the bit is seen), when a page response is
taken, when the page list is woken (no page request is sent for d), and when a
walk slot is chosen or a parked walk is taken. Earlier failures keep their
status, because an entry that has ended is not seen again.

The cancelled flag keeps a request ended after the release, because a part can
wait for a translation or a page response far longer than a containment lasts.
``vgd_split_cancel`` holds the drive of every RID, written at intake, and a
flag per RID. The recovery unit toggles ``contain.phase[d]`` when the bit of d
rises. The unit compares the phase with a copy from the cycle before, not the
contained bit, so a containment and release while the clock is gated is still
seen, and on a change it sets the flag of every RID whose drive is d. At intake
the flag is set if the drive is contained or if the request's
``contain_phase``, which the ring front end samples at validation, differs from
the drive's phase now. A request waiting between validation and intake sees at
most one change, because the drive gets no new command until every request
ahead of it in that queue has been taken. The flag of the event's entry is
registered, from the answer when one is taken and from the event's entry
otherwise, and it includes a change of that cycle, so it is never late. Replays
need no flag, because a replay keeps its tag live in the recovery unit, so the
release waits until the replay has ended, which it does while the contained bit
is still set.

The memories are never searched. Instead the lists holding entries of d are
woken so that each entry reaches a check:

Containment of a drive also ends its walks. ``finish`` is sent for each request
of the drive that holds a walk slot.

======================= =============================================================
Where the entry waits   How it reaches a check
======================= =============================================================
run queue, slot         its answer is read
slot list               on each newly set contained bit, the list is swept once
parked on a walk slot   woken while its drive is contained
SQ list of d            the list is woken whenever it is chosen while d is contained
tag and NOPIN lists     on each newly set contained bit, each list is swept once:
                        as many wakes as it held entries
page list               in order, as the ``page_req`` register empties
parked page request     when its page response is taken
======================= =============================================================

Ready lists take turns in the wake choice, and apart from page responses the
engine gives wakes at least one event in three. With the outputs not stalled, an
event takes at most eight cycles (a commit with a two-cycle wait for the head of
the free list). An entry at position p of the SQ list of d or of a swept list
therefore reaches a check within (p + 1) x 3 x 11 x 8 cycles plus one
translation, not counting page responses, of which at most 32 are outstanding. Entries on the
page list and parked page requests depend on the ATS engine, which answers every
page request within PRG_TIMEOUT.

Throughput
----------

An answer that hits commits in five engine cycles plus one idle cycle. The
translation path issues a lookup every three cycles. In the
``split_32_concurrent_large_requests`` test of ``dv/unit/split/run.sh`` (ATC
latency up to 40 cycles, tag returns up to 2,000 cycles), run on the read-only
build at commit 264d7ac, whose RTL is that of f44da44, the splitter cut 6,762
commands in 57,568 cycles. That is about one command per 8.5 cycles against the
one per 49 cycles needed at 28 GB/s of 4 KiB commands. The RTL of commit df5af38
took 58,318 cycles for the same test, and the RTL of commit d7a3257, which has
the SGL path, took 57,568 cycles for the same 6,762 commands.

A request with a list costs the engine three states per element beyond those of
its command (``ENGINE_TAKE``, ``ENGINE_WAIT`` and ``ENGINE_ELEMENT``) when the
element is ready, and one more lookup per segment. In the ``split_sgl_throughput``
test (4 KiB Data Blocks on separate 4 KiB pages, segments of 32 descriptors,
eight drives, ATC latency up to 8 cycles, no back-pressure, elements of a
segment ready 1 to 2 cycles apart in the harness's walker), run by
``dv/unit/split/run.sh`` at commit d7a3257 in both builds, the splitter handled
8,448 elements in 69,010 cycles, about one element per 8.2 cycles against the
one per 49 cycles needed.

Synthesis
---------

The figures below predate the SGL path. The SGL path has not been run through
``make synth`` or ``make synth-units``, because the top does not yet connect the
splitter's walker port.

``make synth`` of commit d39aad5, the release RTL, meets the clock with a worst
slack of +225 ps in the read-only build and +195 ps in the read-write build, with
7,809 and 7,833 flop bits (Synthesis, section Final RTL).

The WRITE rule and the module split were measured by ``make synth-units`` on the
read-only build at the slow corner, on the RTL of commit e0a0654. For the run
the synthesis file list was brought in step with ``rtl/common.f``, which had
gained the read-translation interface.

============================ ==================================================
Figure                       e0a0654
============================ ==================================================
worst slack, static timing   -98 ps against 3,000 ps (violated)
worst path                   context memory read to the context write stage,
                             45 cells
cells                        35,617
area                         42,249 um2
flop bits                    7,684
macros                       136 fakeregfile_128x64
============================ ==================================================

The RTL before the WRITE rule and the module split (the parent of commit
3f86090), run the same way, failed on the same path at -81 ps with 34,710
cells, 42,200 um2 and the same flops and macros. Units that were not changed
moved by similar amounts between the two runs (1,021 cells in the registers
unit), so the difference is not attributed to the change. The replay range
memory and the doubled lookup, run queue and wait-link memories account for 56
of the macros.

Idle
----

``idle`` is the unit's report to the power manager (see the Power manager document, section Idle of
a unit). It is a flop that is set only after two cycles in a row in which the unit holds no work and
none of its channels carries a valid or a pulse, so it is low in the cycle after any transfer. The
splitter holds work until its tag free lists are filled after reset, while the run queue, a
translation slot, the answer queue or the engine holds an entry, while any wait list holds an entry
(the wake timers run only then), while a page request or response is queued, while an output
queue, a command waiting for its cut or a cut credit is held, and while a walk is parked, a walker
pulse is in its register or an element arrives.

Reset
-----

``rst_n`` is registered once in ``u_reset``, and every flop of the unit and its
submodules is reset from that register. ``rst_n`` reaches no other logic. The
flop ``running`` is cleared in reset and set at the first edge after it, so it is
high from the first cycle after reset (as defined in the interface
specification, section Clock, reset and builds). ``request.ready``,
``page_rsp.ready`` and the take of a replay, which is ``replay.ready``, are gated
by it, because the engine's reset state would otherwise take a replay offered in
reset. ``tag_free.ready`` follows the free-list fill count, and every valid output
comes from a flop or FIFO that is cleared in reset.

The unit reads the ``split`` view of the configuration interface, which holds the
LBA shift and MDTS of each drive.

Assertions
----------

The checker's reset is the unit's registered reset ``unit_rst_n``, and a cycle
counts as reset from the first edge that samples it low up to and including the
cycle after it rises. The checks outside reset are armed only once that reset
has been sampled low at two edges in a row, because it and the register ahead of
it start from random values at power-up.

============================= ===================================================
Property                      Meaning
============================= ===================================================
a_request_held_in_init        no request is accepted while the free list fills
a_xlate_stable, a_command_*,  outputs stay stable until taken
a_cut_stable, a_unpin_stable
a_answer_room                 an answer always finds room in the answer queue
a_answer_for_slot             answers arrive only while a slot is busy
a_xlate_slot_held             a lookup carries the ID of a busy slot
a_run_room                    the run queue never overflows
a_tag_unique                  a tag is never given out while in use, except to
                              a replay taken for it, with the next generation
a_replay_in_use               a replay names a tag in use
a_replay_end_pending,         ``replay_end`` names a replay taken, with
a_replay_end_status,          TRANSLATION_FAULT or DRIVE_CONTAINED, and stays
a_replay_end_stable           stable until taken
a_contained_no_commit         no commit of a drive whose contained bit was set
a_cancelled_no_commit         no tag is written for a request whose drive was
                              contained after its validation, counted by
                              phase changes per drive; it takes the ring front
                              end's sample on trust and assumes at most one
                              change before intake, as the design does
a_cut_before_command          a command with a cut is first offered only after
                              more command cuts were taken than such commands
                              offered
a_tag_free_in_use             only tags in use are returned
a_control_tag_low_half        tags 1016 to 1023 only cover the lower 64 KiB
a_length_range                0 < length <= 128 KiB
a_inside_window               a command never crosses its 128 KiB window
a_lba_boundary                command start and length are whole LBAs
a_command_nlb                 (nlb + 1) << lba_shift equals the length
a_context_write_settled,      no context or lookup row is read in the cycle
a_lookup_write_settled        after its write
a_tag_write_first             a command is offered no earlier than the
                              ``tag_write`` of its tag and generation
a_cut_shape                   a halt cut is last and carries no command
a_page_req_stable,            ``page_req`` stays stable until taken and asks
a_page_req_shape              for write access in the read-only build, except
                              for the pages of a list
a_read_only_lookup            a pinned lookup without ``need_write`` occurs
                              only in the read-write build
a_page_rsp_ready              ``page_rsp.ready`` is high outside reset
a_quiet_in_reset              every valid and ready output and every walker
                              pulse low in reset
a_response_room               a page response always finds room in its queue
a_cut_detail                  a cut with a detail carries INVALID and no command
a_walk_start_free             ``start`` names a free slot of a drive below its
                              cap
a_walk_take_ready             ``take`` names a walking slot with ``elem_ready``
                              and no element on its way
a_walk_element_taken,         an element arrives exactly in the cycle after its
a_walk_element_follows        take, for the slot taken
a_walk_finish_once            ``finish`` names a walking slot with no take or
                              element on its way, once per ``start``
a_walk_segment_due            ``segment`` follows ``start`` or a SEGMENT element
a_walk_resume_walking         ``resume`` names a walking slot
a_walk_one_pulse              at most one walker pulse in a cycle
============================= ===================================================

Unit testbench
--------------

``dv/unit/split/run.sh`` builds the unit with its checker twice, as the read-only
build and as the read-write build (``WRITE_PATH`` = 1), and runs thirty-five tests
on fixed seeds in each. A reset of the testbench holds ``rst_n`` high for two
more cycles after it rises, because the unit's reset register ends the reset one
edge later and the flops leave their reset values at the next edge. The read-write build reports its results with the suffix
``_rw``. The harness models the ATC (random latency, page sizes of 4 KiB,
64 KiB and 2 MiB per 2 MiB region, NOPIN, NOT_PRESENT and FAULT), the ATS engine's
page requests (a credit limit, random ready, responses after a random delay),
the submission engine (reservations granted at random, one drive can be
stalled) and the completion engine (tags freed after a random delay once the
command is taken, with their pins, or replayed once the request is fully cut). A page that is not present answers NOT_PRESENT until a page request for it
succeeds. In a fault region the answer is NOT_PRESENT or FAULT, and the page
request fails. Every
``tag_write``, command and cut is compared with an independent cutting model
built from the request when it is created. The harness also checks tag
uniqueness and generations, the low-half rule, and that every pin taken is
dropped exactly once by ``unpin`` or by the completion model. Page requests are
checked against the order of NOT_PRESENT answers, their PASID and page, and the
``fresh`` bit of every lookup against the page responses given. The
``need_write`` bit of every lookup and the ``write`` bit of every page request
are checked against the request's opcode, the lookup's kind and the build. A replay's
``tag_write`` and command are compared with the command it repeats, its
generation with the tag's, and its page size with the rule above. Every
``replay_end`` must follow a fault or failed page request that the harness gave
to a replay lookup of that request, or a containment. A request's RID is reused
only after its last cut, the return of all its tags and the ``finish`` of its
walk. The ``sgl`` bit of every command and tag entry must be the drive's
``drive_sgl`` bit, which is set on a fixed random set of drives in each test.

The harness models the recovery unit. It raises a drive's contained bit and
toggles the drive's phase in the same cycle, and at the release it lowers the
contained bit alone. A request carries the phase of its drive from the cycle it
is made, which stands for its validation, and it is cancelled by the first
containment of its drive after that, whether it is still queued, in the
splitter or waiting. A DRIVE_CONTAINED cut or ``replay_end`` is accepted only
for a cancelled request, and a ``tag_write`` of a cancelled request whose grant
came in or after the cycle of the rise fails the test.

The release tests hold a part of a drive 0 request where it waits, contain the
drive, release it, and only then let the part go on. The harness can hold the
translation answers of a request from a given lookup on, its page responses,
or the request itself ahead of the splitter, and the tests refuse the drive's
reservations or hold every tag for the other places. In these tests every
cancelled request must end with a cut {command 0, last 1, status
DRIVE_CONTAINED}, and no reservation may be offered for drive 0 from the cycle
after the rise until a new request is offered. A request of drive 0 made after
the release and the requests of the other drives must complete with all their
commands and status SUCCESS.

For lists the harness models the walker from the interface rules alone. A list is
generated as Data Blocks and Bit Buckets of random LBA multiples, in segments of
random size joined by Segment descriptors, the last one a Last Segment
descriptor, and cut at the request length. Some lists are longer than the
transfer, and some hold only Bit Buckets. Into the list order the harness can put
an ERROR element (each of the four status and detail pairs), or a NOT_PRESENT
element whose page request succeeds or fails. Each segment page can hit, be not
present and then found, be not present and fail, or fault, and a data page can
fault. The elements of a segment become ready one by one at random delays after
its ``segment`` pulse, a SEGMENT element goes ahead of the elements before it once
it is ready, and nothing after a NOT_PRESENT element is ready until ``resume``.
The model frees a slot at a random delay after ``finish`` and raises
``drive_full`` at four slots of a drive.

The harness checks every pulse: ``start`` only on a free slot of a drive below its
cap and with the request's drive, PASID, length, LBA shift and WRITE flag,
``segment`` only after its page hit and with the segment's fields, ``take`` only
with ``elem_ready``, ``resume`` only after a successful page response of a
NOT_PRESENT element, and ``finish`` exactly once per ``start``, only after the
walk's last element, an ERROR element, a failure given to the request or a
containment, and never followed by a take. Segment lookups must ask for read
permission without a pin, and page requests for walker and segment pages must
have ``write`` clear. The cutting model cuts each Data Block with the four other
limits and advances the SLBA over Bit Buckets, and every command must lie in one
Data Block. The request must end with the last command cut, or with one cut
without a command carrying SUCCESS (a walk ending on a Bit Bucket), the ERROR
element's status and detail, or TRANSLATION_FAULT, after all commands of the
elements before it. After a segment or data page failure any prefix of the
commands is accepted, because a SEGMENT element may be taken before the Data
Blocks ahead of it.

===================================== ==============================================
Test                                  Content
===================================== ==============================================
split_random_light_backpressure       400 mixed requests with faults, 90% ready
split_random_heavy_backpressure       300 mixed requests with faults, 30% ready
split_request_over_1024_commands      one request of 1,500 commands of 4 KiB
split_32_concurrent_large_requests    32 requests of 1.2 to 2 MiB at once
split_stalled_drive_wait_list         drive 0 refuses every reservation while 200
                                      requests on the other drives complete
split_reset_mid_traffic               three resets under traffic, then a request
                                      offered in the first cycle after reset
split_page_request_success            200 requests, 60% with a data page and 20%
                                      with cpl_va not present, all found
split_page_request_failure            200 requests with fault regions, half of whose
                                      answers are NOT_PRESENT and fail
split_page_request_credits            two credits and 30% ready on ``page_req``;
                                      the limit must be reached
split_cpl_va_page_request             cpl_va not present, found or failing
split_replay_reissue                  250 requests, 40% of commands replayed up to
                                      twice, all re-issued
split_replay_page_request_and_fault   as above with replay lookups answered FAULT,
                                      NOT_PRESENT then found, or NOT_PRESENT then
                                      failed
split_replay_page_size                replay lookups answered with other page
                                      sizes; both outcomes of the 4 KiB rule occur
split_contain_drive                   drive 0 stalled with requests in its SQ, page,
                                      NOPIN and run lists and replays pending, then
                                      contained; all its work must end within
                                      20,000 cycles while other drives go on
split_cut_before_command              cut ready 5%, command ready 100%
split_contain_tag_list                every tag held by the completion model, half
                                      the requests on drive 0 waiting for tags, then
                                      drive 0 contained; the sweep must end them
                                      within 20,000 cycles
split_replay_during_cut               40 requests of 256 KiB to 1.3 MiB with 40% of
                                      commands replayed while the request is still
                                      being cut
split_write_read_permission           200 requests, half of them WRITE, with data
                                      and cpl_va pages not present and fault
                                      regions, with read-only lookups and page
                                      requests in the read-write build only
split_write_replay                    as split_replay_page_request_and_fault with
                                      half of the requests WRITE
split_sgl_lists                       300 requests, 75% with lists, 30% WRITE;
                                      WRITE commands and walks ending on a Bit
                                      Bucket must occur
split_sgl_errors                      300 requests, 80% with lists, with ERROR and
                                      NOT_PRESENT elements, segment pages not
                                      present, failing or faulting, data page and
                                      cpl_va faults; each kind of end must occur
split_sgl_bit_buckets                 half of the descriptors Bit Buckets, a fifth
                                      of the lists only Bit Buckets; at least 20
                                      walks end on a Bit Bucket
split_sgl_slot_cap                    120 lists on two drives with slow walks beside
                                      100 requests without lists; a drive must
                                      reach its cap and never pass it
split_sgl_parked_holds_no_slot        40 lists whose elements come after 40,000
                                      cycles fill all 32 walk slots, then 150
                                      requests without lists must complete within
                                      35,000 cycles before any element is taken
split_sgl_replay                      250 requests with lists, 40% of commands
                                      replayed up to twice, all re-issued with
                                      their own range
split_sgl_contain                     20 lists on drive 0, whose elements come
                                      after 60,000 cycles, parked and waiting for a
                                      slot, then drive 0 contained; all must end
                                      within 20,000 cycles while other drives go on
split_sgl_throughput                  64 READ lists of 128 Data Blocks of 4 KiB on
                                      separate pages, segments of 32 descriptors,
                                      eight drives; must reach one element per 49
                                      cycles
split_release_translation_answer      answers held for the cpl_va check, the first
                                      data page, and the third data page after two
                                      commands were sent; contained for 40 cycles,
                                      released, answered 300 cycles later
split_release_page_response_success   a data page and a cpl_va page not present,
                                      their page responses held over a
                                      containment of 40 cycles, then successful
split_release_page_response_failure   as above with failing page responses
split_release_sq_wait                 drive 0 refuses reservations to 8 requests,
                                      is contained for 2 cycles, and takes
                                      reservations again 600 cycles after the
                                      release; a request must still wait at the
                                      release
split_release_tag_wait                every tag held, drive 0 contained for 2
                                      cycles, tags returned 600 cycles after the
                                      release
split_release_queued_request          3 requests of drive 0 made before a
                                      containment and offered 40 cycles after
                                      its release
split_release_twice_page_wait         a page response held over two containments,
                                      and a request made between them offered
                                      after the second release; the new request
                                      carries the waiting request's phase
split_release_sgl_walk                the first segment lookup of one list held and
                                      3 walks parked on their slots over a
                                      containment of 2 cycles; a walk must still be
                                      parked at the release
===================================== ==============================================

Not covered
-----------

The harness tells replay lookups from request lookups only once a request is
fully cut. Replays alongside the cutting of their own request are therefore
tested with HIT and NOPIN answers only (``split_replay_during_cut``), and the
page requests, faults and page sizes of replays only after the cutting. The
containment bound above is derived from the design, and only the test figures
were measured.

The walker model presents a SEGMENT element ahead of earlier elements but never
ahead of an ERROR element before it in the list, and it puts at most one ERROR
or NOT_PRESENT element into a list. Walker reads that fail with SLVERR or DECERR
appear only as the ERROR elements they produce. Data pages of a list are never
answered NOT_PRESENT, and replays of list commands are tested with HIT and NOPIN
answers only.

The harness has no page-request group timeout, so a cancelled part that waits
for a page response always ends on that response. A request still queued ahead
of the splitter over two containments of its drive would carry the drive's
phase again. Section Containment explains why a second containment cannot come
before that request is taken, and no test holds a queued request over more
than one containment.
