Formal proofs
=============

Fourteen blocks are checked in 24 jobs with SymbiYosys at small sizes: the
library FIFO (``vgd_fifo``), the round-robin arbiter (``vgd_rr_arbiter``), the
ATC epoch counters (``vgd_atc_epoch``), the write-path reorder buffer
(``vgd_wrp_rob``), the ring's RID pool (``vgd_ring_rid_pool``), the splitter's
tag lists (``vgd_split_tags``) and output queues (``vgd_split_out``), the
inbound router's slot queue (``vgd_inb_slot_fifo``), staging buffer
(``vgd_inb_stage``) and outstanding-write counters (``vgd_inb_count``), the
page-request unit (``vgd_ats_prq``), the recovery unit (``vgd_rcv``), the SGL
walker (``vgd_sgl``) and its slot pick (``vgd_sgl_pick``). Twenty-two jobs are
unbounded proofs. The walker's element
order and length sums are checked by bounded model checking only, to the depths
given in the Properties table. These are the properties that random simulation misses most easily: ordering,
exclusive ownership with nothing lost or duplicated, a bound on waiting, and
counters that stay exact.

Each block is instantiated by a wrapper in ``dv/formal`` that fixes its size,
states the assumptions on its inputs, and keeps a model of the block built only
from the handshakes at its ports. The proofs compare the block with that model.
Most wrappers follow one element (a RID, a tag, a group slot or a queue entry)
chosen freely in reset, so that the proof covers every element.

Several blocks take their sizes from ``vgd_pkg`` rather than from parameters. For
these, the job's script copies the package and sets the sizes named in the
Properties table with ``shrink_package.py``, which stops the job when a name is
not found exactly once. The RTL of the block itself is read unchanged.
Yosys reads the wrappers through its SystemVerilog front end, which takes
immediate assertions and a clocked ``assert property`` of one expression, so the
proofs are written as immediate assertions under ``FORMAL``. The same properties
are written as concurrent assertions in a checker module per wrapper, which
``vgd_formal_bind.sv`` binds to the wrapper for simulation.

Running
-------

``make formal`` runs ``dv/formal/run.sh``. Each property is one task of a job
file (``fifo.sby``, ``arbiter.sby``, ``epoch.sby``, ``rob.sby``, ``rid.sby``,
``tags.sby``, ``cut.sby``, ``slots.sby``, ``stage.sby``, ``prq.sby``,
``count.sby``, ``rcv.sby``, ``sgl.sby`` and ``pick.sby``) and is proven on its own, with only its own
assertions compiled in (and, for the proofs by k-induction, the induction
invariants described below). The script prints one PASS or FAIL line per
property and a final ``N passed, N failed`` line, and exits non-zero on any
failure. A proof passes only when the engine proves it, the job was read with
the property's define (``PROP_`` and the property name), and the elaborated
model holds at least one assertion. A bounded job passes when bmc finds no
counterexample up to its depth, and its line says ``bounded`` with that depth. A
counterexample, an undecided proof, an
error, or a proof that runs past the limit of its job file is a FAIL. The limit
is 280 s, and 900 s for the four staging proofs, which took up to 157 s on a
loaded machine and ran past 280 s on two CPUs shared with other work, and for the
walker's jobs, whose bmc runs are the longest of the set. ``JOBS``
sets the number of proofs run at once (the number of cores by default), and the
work folders are placed under ``build/formal``.

``dv/formal/run.sh --mutants`` applies each deliberate test bug of
``dv/formal/mutants.tsv`` to a copy of the RTL under ``build/formal/mutants`` and
expects the property named beside it to fail with a trace from reset. A failed
induction step is no such trace, so the copies of the jobs proven by k-induction
run pdr instead, without the induction invariants, and the bug must then fail
the property itself. The page-request bound fails at the earliest 66 cycles
after a page request, deeper than pdr reaches within the limit, so the copies of
``prq.sby`` run bmc to depth 72 instead (the ``bounded`` list of the script).
The copies of ``stage.sby`` run bmc to depth 12, which covers a miss, its fill
and the discard that follows, and the copies of ``sgl.sby`` run bmc to depth 31,
the depth of sgl_length, which covers the second DATA element of a walk. A bug counts as found only when the engine reports
a counterexample. The line names the failed assertion when the trace could be
written. For some jobs (test bugs 1, 2, 7, 8, 10, 17 and 18 in the last run) the
conversion of the trace stops on an internal error of the witness tool, so the
job ends as ERROR after the engine's FAIL, and the line names no assertion.

``make formal-sim`` builds the wrappers, their checkers and a random testbench
(``vgd_formal_tb``) on the simulator and runs 200,000 cycles. The script is kept
in ``tools/``. The simulation reads the real package, so the wrappers of blocks
sized by the package run there at the design's sizes.

Properties
----------

All proofs are unbounded except sgl_order and sgl_length, which are bounded. The
engine is ``abc pdr`` or k-induction with ``smtbmc`` and yices, as listed, except
the staging proofs, which use bitwuzla because yices did not finish their
induction steps within the limit. Sizes
marked "package" are set in the job's copy of ``vgd_pkg`` (for staging, also of
``vgd_inb_pkg``).

============== ======================== ================================================ ===================
Property       Block and size           Proven                                           Engine
============== ======================== ================================================ ===================
fifo_order     ``vgd_fifo``, WIDTH 8,   every entry leaves after exactly the entries     pdr
               DEPTH 3                  pushed before it, with its data; ``count``,
                                        ``push_ready`` and ``pop_valid`` follow the
                                        pushes and pops
arb_grant      ``vgd_rr_arbiter``,      the grant is one-hot and goes to a requester,    pdr
               WIDTH 4                  ``grant_valid`` is any request, and
                                        ``grant_index`` points at the grant
arb_wait       ``vgd_rr_arbiter``,      a held request sees at most WIDTH - 1 grants to  pdr
               WIDTH 4                  others taken (``advance``) before its own
pick_grant     ``vgd_sgl_pick``,        as arb_grant                                     pdr
               WIDTH 32
pick_wait      ``vgd_sgl_pick``,        as arb_wait                                      pdr
               WIDTH 32
epoch_count    ``vgd_atc_epoch``,       each inbound and write-path counter equals the   pdr
               COUNT_W 3, WRITE_PATH 1  accesses counted in its epoch and not yet
                                        released, so no counter wraps; ``epoch_idle``
                                        agrees
epoch_advance  ``vgd_atc_epoch``,       the epoch changes only after ``advance``, by     pdr
               COUNT_W 3, WRITE_PATH 1  one, and into an epoch with no access
                                        outstanding on either counter set
rob_order      ``vgd_wrp_rob``,         beats leave in allocation order, each once,      k-induction,
               BEATS 8                  with the ID, ``last`` and ``refused`` of its     depth 1
                                        read and the response of its fill; allocations
                                        start at the model tail and never exceed BEATS;
                                        ``empty`` agrees; a beat not taken is held
rob_fill       ``vgd_wrp_rob``,         no beat leaves before it is filled               k-induction,
               BEATS 8                                                                   depth 1
rob_progress   ``vgd_wrp_rob``,         a read that fits is accepted, and a filled head  k-induction,
               BEATS 8                  beat is offered within four cycles               depth 1
rid_ownership  ``vgd_ring_rid_pool``,   a RID is given out only while no one holds it,   k-induction,
               package NUM_RIDS 8       and a free RID is given out in its turn: the     depth 1
                                        fill order after reset, then behind every RID
                                        free when it was given back; ``free_count``
                                        equals the RIDs not held once the fill is done
tag_ownership  ``vgd_split_tags``,      a tag is given out only while no one holds it,   k-induction,
               package NUM_TAGS 8       main tags only from the main list and in their   depth 1
               (6 main, 2 control),     turn, control tags lowest first and whenever one
               GEN_W 2                  is free after the fill; each time a tag is given
                                        out its generation is one above the generation
                                        it last had or was renewed to
cut_order      ``vgd_split_out``        a command that has a cut is offered to the       pdr
                                        submission engine only after that cut was taken
                                        by the completion engine
slot_order     ``vgd_inb_slot_fifo``,   with two pushes a cycle, every entry leaves      pdr
               WIDTH 3, DEPTH 8         after exactly the entries pushed before it (the
                                        first push of a cycle ahead of the second), with
                                        its data; ``count`` and ``pop_valid`` follow
                                        the pushes and pops
stage_take     ``vgd_inb_stage``,       a slot is taken only while not held, owed or     k-induction,
               package STAGE_SLOTS 64,  late, and then sits in no place; it is pushed    depth 1
               STAGE_BEATS 128,         into a queue only while held (or taken in the
               WHEEL_W 3,               same cycle), once, and never while already in a
               STAGE_TIMEOUT 4,         queue; a held slot sits in exactly one place and
               DATA_W 8                 a free one in none; only a held slot is freed,
                                        and never by both frees of a cycle; a held slot
                                        that is owed or late and no longer waiting is in
                                        the discard queue or its descriptor read
stage_free     ``vgd_inb_stage``, as    the slots taken on the beat port less those      k-induction,
               above                    given back (a last beat on an out port, a new    depth 1
                                        discard offer) equal the held slots plus the
                                        give-backs of this cycle; no miss push is
                                        dropped
stage_count    ``vgd_inb_stage``, as    the held slots are the bursts being written,     k-induction,
               above                    the queued slots (ready, discard and miss        depth 1
                                        queues and the waits for a fill) and the slots
                                        being read (descriptor read and lanes)
stage_flags    ``vgd_inb_stage``, as    a waiting slot is owed and held; a late slot is  k-induction,
               above                    neither owed nor waiting, and a slot is never    depth 1
                                        owed and late unless held; the owed slots are
                                        the tickets out at the ATC and the fill in the
                                        stage register, and a fill is resolved only
                                        against an owed slot; no ready or discard
                                        queue passes STAGE_SLOTS
prq_bound      ``vgd_ats_prq``,         a group waits for its response only after its    k-induction,
               package PRG_SLOTS 4      page request was sent, and leaves the wait       depth 8
                                        within PRG_TIMEOUT + 64 cycles of it
count_fence    ``vgd_inb_count``,       a tag's fence completion is offered only while   k-induction,
               package NUM_TAGS 32,     its command is live and fenced and every write   depth 1
               OUTSTANDING_W 3          counted for it has its B response
rcv_window     ``vgd_rcv``, package     a command is found (counted in TIMEOUT_COUNT)    k-induction,
               NUM_TAGS 8,              only while it is placed and not completed, no    depth 1
               NUM_DRIVES 2             earlier than its expiry, and no later than
                                        NUM_TAGS + 76 cycles after it
sgl_ownership  ``vgd_sgl``, package     a slot shown free (``slot_free``) has no live    k-induction,
               SGL_SLOTS 2,             walk, no lookup at the ATC and no read at        depth 1
               SGL_DRIVE_SLOTS 1,       either port, so a start never meets a lookup or
               NUM_DRIVES 2,            read of an earlier walk; ``elem_ready`` is set
               CLIENT_ID_W 2            only for a live walk and every element follows
                                        the take of a live walk; per drive the slots
                                        shown taken never pass SGL_DRIVE_SLOTS, and
                                        ``drive_full`` is set exactly at that count
sgl_order      ``vgd_sgl``, as above    one element per take, in the next cycle and for  bounded,
                                        its slot; no element and no ``elem_ready``       bmc to
                                        after a walk's ERROR or last element; DATA       depth 29
                                        elements come from the current walk in list
                                        order, and a SEGMENT element lies after every
                                        DATA and SEGMENT element presented before it
                                        (the depth reaches the first DATA element, but
                                        not a second one of the same walk)
sgl_length     ``vgd_sgl``, as above    every DATA and BUCKET element has a non-zero     bounded,
                                        length, the walk's sum of them never passes the  bmc to
                                        request length, and ``last`` is set exactly when depth 31
                                        the sum reaches it (the depth reaches a second
                                        DATA element of one walk)
============== ======================== ================================================ ===================

The FIFO model follows one entry, chosen freely by the ``watch`` input at its
push, and counts the entries ahead of it. Because any entry may be chosen, the
proof covers every entry. The arbiter wrapper counts, per requester, the grants
taken by others while its request is held, and clears the count when the request
drops or is granted. The epoch wrapper counts the outstanding accesses of each
epoch in wider counters from the count and release inputs.

The reorder-buffer model holds, per beat, its allocation, fill, ID, ``last``,
``refused`` and response, and the head, tail and used count, as the unit's own
checker does. The three reorder-buffer proofs are closed by k-induction with
invariants that tie the buffer's registers to the model (``ROB_INVARIANTS``):
tail, used count and free-space flags, the read pointer and its one-hot copy, the
filled flag and fields of every beat not yet read, the fill register, and the
fields of the read in flight and of each output FIFO entry. A beat not yet read is
filled in the model exactly when its own filled flag is set or a valid entry of
the fill register holds its index, and never both. No entry of the fill register
holds a beat that is free or already read, no two valid entries hold the same
beat, and each holds the response the model recorded for it.

One more invariant bounds the stall count of rob_progress. While the model's head
beat is filled and no beat is offered, the output FIFO is empty, and the stall
count plus the cycles the head beat still needs is at most three. The head beat
needs one cycle from the read in flight, two from its filled flag and three from
the fill register. All these invariants are asserted and proven in each of the
three tasks, not assumed.

The RID pool and tag models count, for the followed element, the free elements
ahead of it (``ahead``). A take must then be that element exactly when
``ahead`` is zero, so a RID or tag cannot be lost, handed out twice or passed
over. The induction invariants (``RID_INVARIANTS``, ``TAG_INVARIANTS``) place the
followed element in the free list: in the RAM between the pointers, in a read in
flight, in the prefetch or head register, in the return register or among the
tags not yet written by the fill, at position ``ahead`` and nowhere else.

The cut model keeps the waiting flag of each queued command and the number of
cuts with a command taken ahead of their commands. The page-request model times
the followed group slot from the acceptance of its page request on ``ats_prq``,
and reads the group's wait state from the unit. Its invariants tie the unit's
split time base, send deadline, the slot's deadline and its expired flag to that
count. Depth 8 covers the round-robin pick among expired groups.

The counter model follows one tag from its tag write to the acceptance of its
fence completion, with its fence and the writes counted and not yet acknowledged.
The invariants (``COUNT_INVARIANTS``) tie the two copies of each count RAM, the
values read by the increment, fence and decrement stages with their forwarding,
and the armed, done and update state of the tag to that count.

The staging wrapper reads the slot flags (``held``, ``owed``, ``waiting`` and
``late``), the queue storage and pointers, the descriptor read and the reader
lanes from inside ``vgd_inb_stage``. A slot is in one of these places from its
take to its free: the burst being written, the miss queue, the wait for its fill
(``waiting``), a ready queue, the discard queue, the descriptor read and a reader
lane. The wrapper follows one slot, chosen freely in reset, through these places,
and keeps from the ports the tickets out at the ATC (misses accepted less fills)
and the slots taken on the beat port less those given back, seen as a last beat
on an out port or a new discard offer. A slot owed to the ATC but no longer held
stays out of the free list until its fill, and a HIT fill after the timeout
keeps it out (``late``) until its epoch is released.

The four staging jobs share one set of invariants, and each job proves its own
group while it assumes all groups one cycle earlier, through registers. A cycle's
proof so rests on earlier cycles only, and the four jobs together are an
induction over time: they stand or fall together, and a FAIL of any one of them
leaves the others unproven. stage_take proves the places and flags of the
followed slot (``STAGE_PLACE_INVARIANTS``), with the facts about every slot that
the counts need (a freed slot is held and not waiting, a missed slot is held and
neither waiting, owed nor late, and the slots of one cycle's frees and miss
differ). These are proven for the followed slot, which is free, so they hold for
every slot. stage_free proves the counts of held and waiting slots per group of
eight, kept from the takes, frees, misses, fills and timeouts, and the port model
(``STAGE_COUNT_INVARIANTS``). stage_count proves that the held slots are those
written, queued and read (``STAGE_PLACE_COUNT_INVARIANTS``). stage_flags proves
the queues, whose live entries are kept as marks set by a push and cleared by a
pop and tied to the pointers and count, the registers of the descriptor read and
lanes, and the flags of all slots (``STAGE_QUEUE_INVARIANTS``). Room in the
queues follows from the counts of the same cycle, so stage_flags assumes the two
count groups in the same cycle, which is sound because their jobs do not rest on
stage_flags in that cycle. The counts are kept per group of eight slots and by
place because bitwuzla proves each small step quickly but not one count over all
64 slots.

The recovery model follows one tag from its placement (the ``command`` handshake)
until its completion entry is seen, its tag is freed or it is found, and records
whether its drive was contained meanwhile. The invariants (``RCV_INVARIANTS``)
tie the scan pipeline's tags, the issue RAM, the row registers and the three
stages of the age compare to the placement time, and bound the cycles until the
scan next reaches the tag.

The walker wrapper drives ``vgd_sgl`` through its interface ports and keeps a
model of each walk from the pulses and handshakes alone: the walk is live from
its start to its finish, a segment is owed after the start and after a SEGMENT
element, a resume after a NOT_PRESENT element, and the wrapper counts the
lookups at the ATC per slot and the reads per port and read ID, the elements
presented, the walk's sum of DATA and BUCKET lengths and whether the walk has
ended. The memory answers each beat with eight descriptors built from a free
kind (three bits, so four valid and four invalid types), a free 12-bit length and
free low 12 address bits. The wrapper writes a tag into address bits 32 to 47 of
each descriptor: the walk's generation bit, the number of the read within the
walk and the descriptor's index in the beat. A walk reads its beats in list
order, one at a time, so the tag of a DATA or SEGMENT element orders the
descriptor it came from within the walk.

The ownership proof leaves the read data of the two beat buffers free, and also
the scan's byte counts, its Segment fields and the window compare, because slot
ownership needs none of them and a free value only adds behaviours. Its
invariants (``SGL_INVARIANTS``) tie the slot registers to the model: ``used``,
``finished``, the read state, the lookup and read flags, the half reserved by
the lookup, the element registers and the drive counts. Each lookup of a slot
sits in exactly one place (request register, ATC, response register), and so
does each read (pending flag, address register, port, scan stage), always for
the reserved half. A page found not present is one token per slot (its full
half, its element, the resume owed), and so is a Segment presented ahead.

The decode carries a slot through four stages (fetch, read, select and result),
each with its own valid flag, slot number and one-hot busy mask. The invariants
require each mask to be the one-hot of its stage's slot, a slot to be in at most
one stage, and a slot in any stage to have no element waiting and a full half at
its decode position. In the fetch stage every copy of the registered grant must
equal the stage's mask, because the slot's fields are selected by those copies.
The read and select stages carry the fields of that half unchanged.

The order and length jobs need the descriptors, so there the beat buffers' read
data is rebuilt from a narrow copy of each entry kept in the wrapper
(``SGL_MIRROR``), because the buffers' 8,192 bits made bmc too slow. The
``sgl_reach`` task of ``sgl.sby`` covers the elements, and is run by hand
(``sby -f sgl.sby sgl_reach``, at depth 31). Changes of the walker's pipeline
have moved the elements to later steps, so the cover is run again after such a
change, and the bounded depths must stay past the steps it gives.

================================ ================== =========== ===========
Element first reached            before ``d428d45`` ``d428d45`` ``3c24cf9``
================================ ================== =========== ===========
slot started again               7                  7           7
NOT_PRESENT and ERROR            15                 16          16
SEGMENT                          18                 18          19
first DATA, also the walk's last 22                 23          24
second DATA of one walk          27                 29          30
================================ ================== =========== ===========

A bmc depth of N checks steps 0 to N - 1, so a step S needs a depth of at least
S + 1. sgl_length at depth 31 reaches every row of the table. sgl_order at depth
29 reaches the first DATA element and four steps after it, but not a second
DATA element of one walk, so the list order of two DATA elements of a walk is
not checked by bmc. At depth 31, which would reach it, sgl_order took 564 s of
its 900 s limit with three jobs on the shared machine, which is too slow for
``make formal``. Beside one other job, depth 29 took 234 s and depth 30 took
391 s.

``vgd_rcv`` registers its reset once more at its boundary, so the recovery wrapper
resets its model from that register (``u_rcv.unit_rst_n``) rather than from
``rst_n``, and the model and the unit leave reset at the same edge. The wrapper
also holds that register low in the first cycle, because it has no reset of its
own, and the checker bound to the wrapper takes it as its reset.

Assumptions
-----------

Every wrapper holds ``rst_n`` low in the first cycle and leaves it free after
that, so resets at any time are covered.

============== ==================================================================
Wrapper        Assumption on the inputs
============== ==================================================================
fifo, arbiter  none (the arbiter wrapper also serves the pick jobs)
epoch          a release never exceeds the accesses outstanding in its epoch, and
               no more than 2\ :sup:`COUNT_W` - 1 accesses are outstanding in an
               epoch
rob            a fill is of an allocated beat that is not yet filled (it may be
               allocated in the same cycle), and ports that fill in the same cycle
               use different indexes
rid            a RID is taken only while offered, and given back only while held
tags           a tag is taken only while offered, at most one take or renewal a
               cycle; only a held tag is renewed or freed, and not both in one
               cycle
cut            a push is made only with room; a cut with a command is pushed in
               exactly the cycle of a command that waits for its cut (as
               ``vgd_split_actions`` does at commit)
slots          the pushes never take the queue past its depth, because a slot is
               queued at most once
prq            PRG_TIMEOUT does not change after reset
count          a tag is written again only after its fence completion was taken;
               writes are counted only for a live command before its fence is
               accepted, and at most 2\ :sup:`OUTSTANDING_W` - 1 are outstanding;
               the B responses offered for a tag never exceed its outstanding
               writes; one fence is armed per command
rcv            the drive settings do not change after reset, and a tag is placed
               again only after it was freed
sgl            a start only for a slot shown free and a drive not full, with a
               request length of one or more whole blocks; a segment only while
               one is owed, 16-byte aligned, not empty and within its 4 KiB page;
               a take only while ``elem_ready`` is set; a resume only after a
               NOT_PRESENT element of a live walk; a finish only of a live walk;
               an ATC answer only for a lookup asked and not answered, and an R
               beat only for a read issued and not returned; a walk issues at
               most 15 reads (the address handshake is held back after that), so
               that the tags do not wrap
stage          ``beat_first`` is set exactly on the first beat of a burst, as the
               writer sets it; a fill names a ticket (a slot) that was sent on
               ``miss`` and not yet filled, with the upper ticket bits zero
============== ==================================================================

Limits
------

The proofs hold at the sizes in the table only. The epoch counters are proven
with WRITE_PATH at 1, not in the read-only configuration, and the proof covers
``vgd_atc_epoch`` alone, not the registered release ports of ``vgd_atc`` in front
of it.

The reorder buffer's data banks at BEATS 8 map to register-file macros, which
are read as black boxes with free outputs, so beat data is not proven. The
``beat`` port is taken off the proof model, and the held-beat check covers the
ID, ``last``, ``refused`` and response only. In simulation the concurrent hold
check compares the whole beat, data included, but no check here compares beat
data with the data of its fill.

The arbiter bound counts grants, not cycles, because ``advance`` is an input.
The walker's pick is proven with the arbiter's wrapper and properties
(``SGL_PICK`` set), at the walker's 32 slots. Its grants are not compared with
those of ``vgd_rr_arbiter`` here, and ``make formal-sim`` runs the arbiter
wrapper with the library arbiter only.
The four-cycle bound of rob_progress needs no assumption on ``beat_ready``,
because it counts only cycles in which no beat is offered.

The blocks sized by the package are proven at the sizes of their job's package
copy. ``vgd_inb_count`` is proven at 32 tags, because its done pick works in
groups of 32. The count proof covers the read-only configuration (WRITE_PATH 0),
whose write-path replay marks are tied off.

The staging proofs run at 64 slots, the fewest that the slot and beat picks
allow, because they work in groups of 32. The read data of the descriptor, fill,
wheel and bank RAMs is left free (a cut point), since slot ownership needs none
of it. A burst's length, its beat references and the slot that the wheel names
when a miss is due are then free in the proof, so the timeout of a miss may come
early for any waiting slot, and the beat free lists are not proven. The timeout
itself and the order of the wheel are not proven. The jobs other than stage_take
also leave free the slot numbers read out of the queues, which only adds
behaviours, because their invariants count slots rather than name them. The slot
queues inside the stage are the proven ``vgd_inb_slot_fifo``, and the staging
proofs show that its assumption holds there, since no slot is queued twice and
no queue passes its depth. The count of free, held, owed and late slots is
proven as a partition of the slots (a slot is never owed and late without being
held), and the counted form (their sum is STAGE_SLOTS) is checked in simulation
only. The staging jobs use bitwuzla. With yices, and with one induction over all
the invariants, the jobs did not finish within the limit, and pdr did not finish
stage_take in the two minutes it was given.

cut_order covers ``vgd_split_out`` only. The pairing of a cut with its command is
an assumption taken from ``vgd_split_actions``, and is not proven on the
splitter as a whole.

prq_bound reads the group's wait state, and rcv_window reads the find (the
strobe that feeds TIMEOUT_COUNT) and the tag of the action stage, from inside
the unit. Neither is visible at a port per group or per tag. The bound of
rcv_window is the lap of the scan (NUM_TAGS cycles) and 76 cycles more, which is
the stated 1,100 cycles at 1,024 tags. It is proven for commands whose drive was
not contained since placement and whose TIMEOUT is non-zero, as the
specification states the bound. The no-earlier check is proven for the same
commands. The age compare is 33 bits wide and pipelined over three cycles, so
for a command that waits 2\ :sup:`33` cycles, which only a contained drive can
make happen, the age can wrap between the compare and the action.

The walker is proven at two slots, two drives and a cap of one slot per drive.
sgl_order and sgl_length are bounded. Their depths cover the first elements of
each walk (NOT_PRESENT, ERROR, SEGMENT, and DATA up to the walk's last element),
but sgl_length stops before a second DATA element of one walk, so the sum over
several elements is checked only in simulation. The descriptors are limited to
the fields the wrapper leaves free: subtype and reserved bits are zero, lengths
are below 4 KiB, and the address bits above bit 11 hold zero or the tag, so a
Data Block that passes the end of the 64-bit space is never tried. BUCKET,
NOT_PRESENT and ERROR elements carry no tag, so only their count per take, the
end of the walk and the length sum are checked for them, not their place in the
list. A descriptor that should be presented but is skipped is not detected by
these properties. The segment pulses are free within the interface rules rather
than the echo of the SEGMENT element taken, which only adds behaviours. The slot
ownership proof reads the walker's slot registers for its invariants only, and
its properties use the ports and the model.

Simulation
----------

``vgd_formal_tb`` drives the wrappers with random inputs that keep to the
assumptions, the parameterized blocks at the proven sizes and the blocks sized by
the package at the design's sizes. The reset is raised after four cycles and
pulsed at random about once in 4,096 cycles. The assumptions are checked as
assertions in simulation (labels ``env_*``). A property passes when none of its
assertions fired during the whole run and the run reached its cases, counted in
the testbench's events.

Reorder-buffer fills go to allocated beats in random order, but never in the
cycle of their allocation. Write and record releases of the epoch counters are
limited to the count less the releases not yet applied, because the counters
take them a cycle late. The counter and recovery stimulus use eight and sixteen
tags, and the followed tag is chosen among them, so that the followed command is
often busy. The recovery stimulus takes its events slowly (5% ready) and answers
no Abort, so drives are contained and the bound no longer applies to them until
the next reset.

The staging stimulus writes bursts of one to four beats, 60% of them translated,
and answers each miss after 1 to 40 cycles or, for one miss in ten, after 250 to
300 cycles, past the 256-cycle timeout, so that timeouts and late fills occur.
One fill in five is not a HIT. The followed slot is chosen among the lowest
eight, which the lowest-first pick hands out most often.

The walker runs at its design size (32 slots, a cap of four per drive, eight
drives). The stimulus starts walks of 1 to 24 blocks of 512 bytes on free slots
of drives below their cap, pulses segments, takes, resumes and finishes at
random within the interface rules, and finishes a walk soon after its last
element or ERROR. The ATC answers each lookup after 1 to 8 cycles, 85% of them
HIT, and each port returns a read after 1 to 12 cycles in any order, 2% of the
beats with an error response. Most descriptors are DATA or BUCKET with lengths in
512-byte steps, so that walks run to their length over several elements.

Deliberate test bugs
--------------------

These are deliberate test bugs, one line each, kept in ``dv/formal/mutants.tsv``
and applied only to copies of the RTL. Each must make its property fail.

== ============== ========================== ==================================================
#  Property       File                       Bug
== ============== ========================== ==================================================
1  fifo_order     ``vgd_fifo.sv``            the pointers run past DEPTH - 1 instead of wrapping
2  fifo_order     ``vgd_fifo.sv``            ``push_ready`` held high, so a full FIFO takes a
                                             push
3  arb_grant      ``vgd_rr_arbiter.sv``      every picked request is granted, not the first
4  arb_wait       ``vgd_rr_arbiter.sv``      the priority never rotates
5  epoch_count    ``vgd_atc_epoch.sv``       ``release_up`` decrements every epoch
6  epoch_advance  ``vgd_atc_epoch.sv``       ``advance`` looks only at the inbound counter of
                                             the next epoch
7  rob_order      ``vgd_wrp_rob.sv``         ``last`` is set on the first beat of a read
8  rob_order      ``vgd_wrp_rob.sv``         the read credit lets a fourth read into the
                                             three-entry output FIFO
9  rob_fill       ``vgd_wrp_rob.sv``         the head beat is read without waiting for its
                                             fill
10 rob_progress   ``vgd_wrp_rob.sv``         the free-space flags need one beat more than the
                                             read takes
11 rid_ownership  ``vgd_ring_rid_pool.sv``   the prefetch is read once more when it is full,
                                             so a RID is dropped
12 tag_ownership  ``vgd_split_tags.sv``      the first control tag is also returned to the
                                             main list when freed
13 cut_order      ``vgd_split_out.sv``       every cut taken counts as a credit, not only a
                                             cut with a command
14 slot_order     ``vgd_inb_slot_fifo.sv``   a second push alone is written one entry too far
15 prq_bound      ``vgd_ats_prq.sv``         a sent group is never timed
16 count_fence    ``vgd_inb_count.sv``       the increment stage does not forward the
                                             previous cycle's count write
17 rcv_window     ``vgd_rcv_age.sv``         the low half of the age compare is taken as
                                             always reached
18 rob_progress   ``vgd_wrp_rob.sv``         the fill register drops the fills of port 2, so
                                             their beats are never offered
19 stage_take     ``vgd_inb_stage.sv``       the slot pick leaves out the held flag, so a
                                             held slot is taken again
20 stage_free     ``vgd_inb_stage.sv``       a discarded burst keeps its slot held
21 stage_flags    ``vgd_inb_stage.sv``       a miss sets its slot waiting but not owed
22 sgl_ownership  ``vgd_sgl.sv``             a finished slot is freed while its read is still
                                             out
23 sgl_length     ``vgd_sgl_decode.sv``      a DATA or BUCKET element keeps the descriptor's
                                             length where it reaches the request length
24 pick_grant     ``vgd_sgl_pick.sv``        the search for the first request above the last
                                             grant skips a bit, so two requests are granted
25 pick_wait      ``vgd_sgl_pick.sv``        the last grant stays first in the next turn, so
                                             its requester is granted again
== ============== ========================== ==================================================

Results
-------

On the branch of the walker's jobs (commit ``dff55f3``), ``make formal`` was run
with ``JOBS=2`` on a machine shared with other work and gave ``20 passed, 2
failed`` in 9 min 42 s. The 17 earlier proofs other than epoch_count and
epoch_advance passed. Those two end with a counterexample at step 3, because
``vgd_atc_epoch`` gained the walker's count and release ports (commit
``330c961``) and ``vgd_formal_epoch`` leaves them undriven, so the proof sees
releases of accesses that were never counted. Their wrapper was not changed
with the walker's jobs. The walker's jobs gave:

============== ============================ ===== ========== =======
Property       Engine                       Depth Assertions Seconds
============== ============================ ===== ========== =======
sgl_ownership  ``smtbmc`` with yices        1     113        8
sgl_order      ``abc bmc3``, bounded        28    9          274
sgl_length     ``smtbmc`` with bitwuzla,    24    3          101
               bounded
============== ============================ ===== ========== =======

Test bugs 22 and 23 were run alone (``--mutants`` with a copy of the table that
lists only them). Each job ended with a counterexample of bmc, at the check that
a free slot has no read out (step 12) and at the length sum (step 22).

``make formal-sim`` (200,000 cycles, seed 1) on the same commit gave ``22
passed, 0 failed``. The walker's run started 12,416 walks on slots used before,
presented 1,557 DATA elements after an earlier DATA element of the same walk and
1,696 last elements.

The walker's decode pick was then registered, with its fields selected a cycle
later (commit ``d428d45``), the scan reads the slot's length left a stage early
(commit ``bd1e0d8``) and unread hits are counted a cycle after their answer
(commit ``ec2dc18``). On that RTL the induction step of sgl_ownership failed at
the check that the read stage carries its slot's half, because the invariants
knew no fetch stage. With the invariants of the four decode stages described
above, ``dv/formal/run.sh`` was run with ``JOBS=2`` with a copy of the script
that lists only the walker's jobs, and gave ``3 passed, 0 failed`` in 4 min 14 s:

============== ============================ ===== ========== =======
Property       Engine                       Depth Assertions Seconds
============== ============================ ===== ========== =======
sgl_ownership  ``smtbmc`` with yices        1     129        8
sgl_order      ``abc bmc3``, bounded        28    9          254
sgl_length     ``smtbmc`` with bitwuzla,    24    3          60
               bounded
============== ============================ ===== ========== =======

The same copy of the script was also run with sgl_order at depth 30, which
reaches the second DATA element of one walk. It passed, but sgl_order took 723 s
of its 900 s limit on the loaded machine, so ``sgl.sby`` keeps the depth of 28.

Test bugs 22 and 23 were run alone again on that RTL and ended with a
counterexample of bmc at step 12 and at step 23.

``make formal-sim`` (200,000 cycles, seed 1, ``JOBS=1``) and its script with seed
2 were run on the same RTL, and each gave ``0 passed, 22 failed``. Both runs stopped in cycle 20 or 21 at the assumption
check ``env_epoch_release`` of the epoch wrapper, with none of the walker's
counted events seen, so the walker's concurrent properties were not exercised
in simulation on this RTL.

The walker's read ports were then changed to register the slot chosen for each
port before its address is read (commit ``a138a6c``). The ownership invariants
now count that chosen slot among the places of a read, and require it to carry
the half reserved at its lookup. sgl_ownership was then proved again by
k-induction at depth 1, and sgl_length passed its bound, each run alone by
SymbiYosys on commit ``5b8c003``. The formal simulation failed because the
epoch wrapper's testbench and checker had not been given the walker's ports and
the wider count of read releases. With both given (the walker's counts held idle
in that testbench), ``make formal-sim`` (200,000 cycles, seed 1) on ``5b8c003``
gave ``22 passed, 0 failed``, with 12,532 walks started on slots used before,
1,606 DATA elements after an earlier DATA element of the same walk and 1,718
last elements.

The walker's scan then registered its length compare a stage earlier (commit
``b212305``), its window compares were built as prefix trees (commit
``ea7d7cf``) and its four picks were given ``vgd_sgl_pick`` (commit
``3c24cf9``). On that RTL test bug 23 passed bmc at depth 24, because the first
DATA element had moved to step 24 (see the cover table above). sgl_length and
the test-bug copies of ``sgl.sby`` were then given depth 31 and sgl_order depth
29, and the pick jobs were added. On commit ``0a53e8f``, whose RTL
is that of ``3c24cf9``, a copy of ``dv/formal/run.sh`` that lists only the
walker's jobs and the pick jobs was run with ``JOBS=2`` and gave ``5 passed, 0
failed`` in 284 s:

============== ============================ ===== ========== =======
Property       Engine                       Depth Assertions Seconds
============== ============================ ===== ========== =======
sgl_ownership  ``smtbmc`` with yices        1     133        5
sgl_order      ``abc bmc3``, bounded        29    9          284
sgl_length     ``smtbmc`` with bitwuzla,    31    3          182
               bounded
pick_grant     ``abc pdr``                  none  5          1
pick_wait      ``abc pdr``                  none  32         33
============== ============================ ===== ========== =======

Test bugs 22 to 25 were run alone on commit ``065cf84`` (``--mutants`` with a
copy of the table that lists only them), which differs from ``0a53e8f`` only in
the depth of sgl_order, a depth that the test-bug copies replace. They gave ``4
passed, 0 failed`` in 193 s.
Bugs 22 and 23 ended with a counterexample of bmc, at the check that a free
slot has no read out (step 13) and at the length sum (step 24). Bugs 24 and 25
ended with a counterexample of pdr, at the one-hot check of the grant (step 1)
and at the wait bound (step 56).

``dv/formal/run.sh`` was then run in full on ``0a53e8f`` with ``JOBS=3`` on the
shared machine and gave ``24 passed, 0 failed`` in 5 min 44 s of wall time and
809 s of user CPU time. The longest proofs were sgl_order (252 s), sgl_length
(173 s) and stage_free (103 s), and pick_wait took 27 s. The 19 proofs other
than the walker's and the pick's ran with the engines and assertion counts of
the CI run below, except count_fence, which has 20 assertions.

``make formal`` passed all 19 proofs in the CI run of commit ``8000bb8``
(``19 passed, 0 failed``), whose RTL is that of release 1.0 (commit
``f44da44``). The step took 216 s of wall time and 418 s of user CPU time. The engine is the one
that the job's log reports, the depth is that of the induction, and the time is
the wall time of the job as ``dv/formal/run.sh`` prints it.

============== ======================== ===== ========== =======
Property       Engine                   Depth Assertions Seconds
============== ======================== ===== ========== =======
fifo_order     ``abc pdr``              none  5          1
arb_grant      ``abc pdr``              none  5          0
arb_wait       ``abc pdr``              none  4          1
epoch_count    ``abc pdr``              none  12         2
epoch_advance  ``abc pdr``              none  4          5
rob_order      ``smtbmc`` with yices    1     153        47
rob_fill       ``smtbmc`` with yices    1     144        28
rob_progress   ``smtbmc`` with yices    1     145        43
rid_ownership  ``smtbmc`` with yices    1     35         7
tag_ownership  ``smtbmc`` with yices    1     55         5
cut_order      ``abc pdr``              none  3          1
slot_order     ``abc pdr``              none  3          11
prq_bound      ``smtbmc`` with yices    8     12         20
count_fence    ``smtbmc`` with yices    1     19         6
rcv_window     ``smtbmc`` with yices    1     50         14
stage_take     ``smtbmc`` with bitwuzla 1     10         72
stage_free     ``smtbmc`` with bitwuzla 1     3          119
stage_count    ``smtbmc`` with bitwuzla 1     2          22
stage_flags    ``smtbmc`` with bitwuzla 1     9          23
============== ======================== ===== ========== =======

That run covers two proven blocks that changed after the runs described next.
``vgd_inb_stage`` decides a staged fill's route as the fill is registered
(commit ``b7bc5e7``), and ``vgd_atc_epoch`` registers its counts before the
counter adders (commit ``0ee5ac3``). CI runs neither the deliberate test bugs
nor ``make formal-sim``, so their latest results are the older ones below, made
before those two changes.

The runs below are older than the CI run of ``8000bb8`` and are a record of the
commits named. The table was measured after the reorder buffer's fill register
was added (commit ``d99d8c4``), before the staging proofs existed, with two
proofs at a time (``JOBS=2``) on shared cores. Times vary with the load. Before
that change, with three proofs at a time on six shared cores, the 15 proofs took
2 min 20 s, and the longest were rob_fill (109 s) and rob_order (99 s). On one
core (``JOBS=1``) ``make formal`` took 3 min 8 s before that change, and was not
run after it.

========================================= ========================================= ======================
Run                                       Result                                    Target
========================================= ========================================= ======================
proofs                                    15 passed, 0 failed in 2 min 31 s; the    ``make formal``
                                          longest were rob_fill (69 s), rob_order
                                          (53 s), rob_progress (49 s) and
                                          prq_bound (40 s)
deliberate test bugs                      18 of 18 found, in 3 min 16 s             ``dv/formal/run.sh
                                                                                    --mutants``
simulation, 200,000 cycles, seed 1        19 passed, 0 failed, with the staging     ``make formal-sim``
                                          wrapper
========================================= ========================================= ======================

The four staging proofs came after the proof and test-bug runs of the table, and
were run on their own, one at a time (``JOBS=1``, with a copy of the script that
lists only them), on the same machine shared with other jobs at a load of about
twice its cores. All four passed, and stage_take took 88 s, stage_free 157 s,
stage_count 22 s and stage_flags 29 s. ``make formal`` was then run as a whole
with ``JOBS=1`` on the same loaded machine, on the branch of the staging proofs
(commit ``595d8a5``), and gave 19 passed, 0 failed in 6 min 20 s, with
stage_take at 63 s, stage_free at 156 s, stage_count at 22 s and stage_flags at
23 s. Test bugs 19 to 21 were run alone in the same way (``--mutants`` with a
copy of the table that lists only them). Each job ended with a counterexample of
bmc, at the check that a taken slot is not held, the port count of held slots,
and the check that a waiting slot is owed, in under half a minute for the three.

The simulation was also run by hand on the copies with test bugs 2, 4, 5, 7 and
9. Each run stopped at a concurrent assertion of the wrappers' checkers:
``fifo_order_count``, ``arb_wait_bound``, ``epoch_count_exact``, and
``rob_order_head`` for both 7 and 9. Bugs 1, 3, 6, 8 and 10 were not run in
simulation. The copies with test bugs 11 to 18 stopped at
``rid_ownership_count``, ``tag_ownership_turn``, ``cut_order_after``,
``slot_order_head``, ``prq_bound_wait``, ``count_fence_done``,
``rcv_window_early`` and ``rob_progress_offer``. The copies with test bugs 19 to
21 stopped at ``stage_take_free``, ``stage_free_count`` and
``stage_flags_waiting``.
