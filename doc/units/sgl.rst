SGL walker (vgd_sgl)
====================

The walker reads the scatter-gather lists of requests with flag SGL and hands
their descriptors to the splitter one element at a time. The splitter starts a
walk on a free slot, gives it each segment once the segment's page has been
pre-translated, and takes elements as it needs them. For every beat of a
segment the walker looks up the page in the ATC, reads the beat from
accelerator or host memory, checks the descriptors against the list rules,
keeps the running total of Data Block and Bit Bucket lengths and cuts the
element that reaches the request's length. Up to 32 walks run at once, at most
four of them on one drive. The unit is the same in both builds.

Ports
-----

================= ========================================== ===========================================
Port              Type (modport)                             Use
================= ========================================== ===========================================
``clk``,          logic                                      gated unit clock, synchronous reset
``rst_n``
``cfg``           ``vgd_cfg_if`` (sgl)                       ``hbm_base`` and ``hbm_limit`` for the route
``walk``          ``vgd_sgl_if`` (walker)                    starts, segments, takes, resumes and
                                                             finishes from the splitter, elements and
                                                             slot flags back
``xlate``         ``vgd_xlate_if`` (client)                  lookup of each beat's page, ID = slot
``release_mem``   ``vgd_stream_if`` of the epoch (source)    release of each hit read on ``mem_rd``
``release_up``    ``vgd_stream_if`` of the epoch (source)    release of each hit read on ``up_rd``
``mem_rd``        ``vgd_axi_rd_if`` (master), 6-bit IDs      one-beat reads of the local window
``up_rd``         ``vgd_axi_rd_if`` (master), 6-bit IDs,     one-beat translated reads upstream
                  2 user bits
``idle``          output logic                               high after two quiet cycles
================= ========================================== ===========================================

Structure
---------

=================== ===============================================================
Module              Contents
=================== ===============================================================
``vgd_sgl``         slot registers, buffer halves, element registers, slot flags,
                    beat buffer, idle
``vgd_sgl_read``    lookup register, answer stage, AR registers of both ports,
                    epoch releases
``vgd_sgl_scan``    one per read port: checks and sums of a returned beat
``vgd_sgl_decode``  in-order decode of one descriptor per cycle over all slots
``vgd_sgl_pick``    round-robin pick of one slot, used for the lookup, both AR
                    ports and the decode
``vgd_sgl_pkg``     sizes, half and read states, descriptor fields and the rule
                    check shared by scan and decode
``vgd_sgl_checker`` bound assertions (simulation only)
=================== ===============================================================

``vgd_sgl_pick`` is written to give the same grants as the library arbiter
(``vgd_rr_arbiter``) in every cycle from reset. It finds the lowest request and
forms the mask of the next turn with prefix ORs, and encodes the index as an OR,
because synthesis built the arbiter's increment and index loop as ripple chains
of up to 32 cells in the walker's picks.

Each slot is read strictly one beat at a time. A slot has two buffer halves,
used in turn. While the splitter takes the elements of the beat in one half, the
next beat is read into the other. A beat is looked up only when every earlier
beat of the walk has returned and been scanned, and the scan found the running
total still below the request's length, so the read rule of the specification
holds by construction.

Memories and registers
----------------------

The beat buffer holds two beats per slot. It is split into two
``vgd_ram_1r1w`` of 64 x 1,024 bits, one written by each read port at the
address given by the R ID, because R is never refused and both ports can return
a beat in the same cycle. Both are read at the same address by the decode,
which selects the bank of the port that filled the half. Each RAM maps onto
sixteen 64 x 64 register-file macros.

Everything else is in flops, per slot:

=========================== ====================================================
Registers                   Contents
=========================== ====================================================
walk                        in use, finished, drive, PASID, lba_shift, write
read side                   state, beat address, bytes left in the segment,
                            Last Segment flag, length left after the beats read,
                            ``fresh``, next half to fill, lookup and read open
halves (two)                state (free, busy, full), content (beat, read error,
                            not present, fault), first and last descriptor in
                            the beat, segment end, Last Segment, Segment
                            presented, port
decode side                 half and descriptor index, past the segment's end,
                            length left, ended
elements                    the next element in list order (121 bits) and a
                            Segment presented ahead (78 bits)
read module                 physical beat address, epoch and half of the read
=========================== ====================================================

Slots
-----

``start`` claims a slot and clears ``slot_free`` for it in the next cycle. The
slot waits for ``segment``, which sets the beat address, the segment's length
and its Last Segment flag. ``finish`` ends the walk in any state. It clears the
element registers at once, so ``elem_ready`` is low in the next cycle, and the
slot is freed in the first cycle in which it has no lookup open, no read open
or in scan and no descriptor in the decode. A lookup answered after the finish
is not read. A beat that returns after the finish is written to the buffer and
scanned, and its results are dropped.

``slot_free``, ``elem_ready`` and ``drive_full`` are registered from the
next-state values of the slots, so each shows the pulses of the cycle before.
``slot_free`` stays low until the cycle after the unit leaves reset. A drive
count per drive goes up on a start and down by the number of slots of the drive
freed in the cycle. ``drive_full[d]`` is high while the count is four.

Reading
-------

A slot asks for a lookup when it is reading, its next half is free, and no
lookup or read of it is open. A round-robin pick loads one request per cycle
into the lookup register (``need_write`` 0, ``pin`` 0, ``fresh`` set on the
first lookup after a ``resume``). Loading the register reserves the half and
records the beat's first and last descriptor within the segment.

The answer is registered, and in the next cycle the physical page is formed from
the answer's page at its size and the looked-up address below it.

============== ================================================================
Answer         Outcome
============== ================================================================
HIT            the read is set pending on ``mem_rd`` when the page is in
               ``[hbm_base, hbm_limit)``, else on ``up_rd``; the beat address
               moves on
NOT_PRESENT    the half holds a NOT_PRESENT element; the slot waits for
               ``resume`` and then looks up the same beat again
FAULT          the half holds an ERROR element with TRANSLATION_FAULT; reading
               stops
HIT after a    epoch released on the port of the page, no read
finish
============== ================================================================

Each port has a pending mask, a round-robin pick, a register of the chosen
slot and an AR register. The pick loads the chosen slot when that register
is empty or passes its slot on in the same cycle, and the AR register reads the
slot's address and half from it, so the pick and the 32-way select of the
address fall in separate cycles. The read is one beat (``ar_len`` 0, ``ar_size`` 7) at ``{page, line, 7'b0}`` with ID
``{slot, half}``. ``up_rd`` drives ``ar_user`` ``AT_TRANSLATED``. Since a slot
has at most one read open, its address and epoch are kept per slot. Every hit
owes one release on its port, when its R beat returns or when it is not read.
A returned beat is counted in the cycle it returns. A hit that is not read is
counted a cycle after its answer, from a register, to keep the compare against
``[hbm_base, hbm_limit)`` out of the counters. Releases are counted per epoch
and leave one per cycle from a registered output, lowest epoch first.

Beat scan
---------

Every R beat is written into its port's bank and scanned by that port's scan
pipeline in the same cycle. A beat returned in cycle t is complete in cycle
t + 4, and its results are written into the slot at the end of that cycle.

======= ======================================================================
Stage   Work
======= ======================================================================
arrival the beat, its half's geometry and the slot's ``write`` and ``lba_shift``
        registered
1       rule check of each descriptor inside the segment, four pair sums of the
        lengths of the Data Blocks and Bit Buckets, fields of the beat's last
        descriptor
2       two sums of four, the slot's length left read from its register
3       beat sum (35 bits), the length left compared with the two sums of four
4       length left after the beat; results written into the slot
======= ======================================================================

The R ID selects the geometry, ``write`` and ``lba_shift`` through a 32-way
select, so these are registered with the beat before any check uses them. In
stage 1 each pair of lengths is summed whole while the mask of the segment's
Data Blocks and Bit Buckets is formed, and the mask then picks the sum, one
length or zero.

The length left is read in stage 2 and compared with the beat in stage 3, and
the result of the compare is registered. The 32-way select of the slot's
register and the compare are then kept out of stage 4, which loads the slot's
read state from that flop. The length left cannot change before stage 4,
because a slot has at most one beat in the two scans.

========================================== ======================================
Scan result                                Next for the read side
========================================== ======================================
R answered SLVERR or DECERR                half holds an SGL_ERROR element; stop
a descriptor breaks a rule                 stop
length left is zero                        stop
beat does not end the segment              next beat
segment ends with a Segment or Last        the Segment element is presented
Segment descriptor that passes its rules   ahead; wait for ``segment``
segment ends otherwise                     stop
========================================== ======================================

The walker reads no beat after one with a broken rule, because the walk ends at
or before that descriptor.

Decode
------

The in-order decode serves the slots whose next half is full and whose
in-order element register is empty. A round-robin pick chooses one slot per
cycle, and its grant is registered. The slot's fields (half, descriptor index,
past-end flag, length left, ``write``, ``lba_shift`` and beat address) are
selected in the next cycle by the registered one-hot grant, so the request
logic, the pick and the 32-way select never share a cycle. The grant is held
in eight copies, each of which selects sixteen bits of the fields. The copies
carry the ``keep`` attribute, because synthesis would otherwise join them.

A slot is not picked again while one of its descriptors is in the pipeline. The
busy mask is the OR of one-hot slot masks registered along the stages, and no
slot number is decoded for it. A slot advances by at most one descriptor every
five cycles, and a descriptor picked in cycle t is written into its slot at the
end of cycle t + 4. The fields do not change between the pick and the fetch,
because nothing writes them while the slot is busy. The beat address of a
NOT_PRESENT half moves only after ``resume``, which the splitter may send only
after it has taken the element.

======= ======================================================================
Stage   Work
======= ======================================================================
pick    requests, round-robin pick, grant registered
fetch   slot fields selected by the grant, buffer read at ``{slot, half}`` in
        both banks
read    bank of the half's port, descriptor at the index selected
select  rule check, cut against the length left
result  element, next index and length left written into the slot
======= ======================================================================

One pass handles one descriptor or one marker:

================================= ===================================================
Descriptor or marker              Element
================================= ===================================================
NOT_PRESENT marker                NOT_PRESENT with the beat's address; the half is
                                  freed
FAULT marker                      ERROR, TRANSLATION_FAULT; the walk ends
read error marker                 ERROR, SGL_ERROR; the walk ends
breaks a rule                     ERROR, INVALID, SGL_FORMAT; the walk ends
Data Block or Bit Bucket,         none
length 0
Data Block or Bit Bucket          DATA {address, length} or BUCKET {length}; the
                                  length is cut to the length left, and the element
                                  that reaches it has ``last`` set and ends the walk
Segment or Last Segment           none; it was presented ahead
past the end of a segment with    ERROR, INVALID, SGL_LENGTH; the walk ends
no Segment descriptor
================================= ===================================================

The pass after the last descriptor of a half frees the half and moves to the
other one.

List rules
----------

A descriptor is checked only when it lies inside its segment, and its result
counts only before the running total reaches the length.

====================== ==========================================================
Type                   Passes when
====================== ==========================================================
Data Block (0)         address and length are multiples of the LBA size and
                       address + length does not pass 2^64
Bit Bucket (1)         the request is a READ and the length is a multiple of the
                       LBA size
Segment (2), Last      it is the segment's last descriptor, the segment was not
Segment (3)            reached through a Last Segment, and the segment it gives is
                       16-byte aligned, 16 to 4,096 bytes in a multiple of 16 and
                       does not cross 4 KiB
other types            never
====================== ==========================================================

The sub-type must be 0 for every type. These checks apply to a descriptor of
length 0 as well, and it is skipped only when it passes them. Bytes 12 to 14 are
ignored.

Elements
--------

A take in cycle t gives ``elem_valid`` and the element in t + 1, from a
register loaded from the slot. A Segment presented ahead goes first. The
splitter sees ``elem_ready`` for a slot while either element register is full.

A Segment descriptor is presented ahead only when its beat has been scanned,
every descriptor of its segment passes its rule and the total before it is
below the length. The condition is stronger than the total alone, so that a
broken rule earlier in the list ends the walk before the next segment's page is
pre-translated, and the first failure in list order decides the status. A
Segment element carries the descriptor's address, its length in bytes and
``last`` for a Last Segment. DATA and BUCKET carry ``last`` on the element that
reaches the length.

Idle
----

``idle`` is a flop. It rises after two cycles in a row in which no slot is in
use, the read module holds nothing (lookup, answer, pending or AR read, unread
hit not yet counted, owed or offered release), no scan or decode stage is busy,
and no pulse, element, translation answer or R beat is seen on any channel. The
walker has no wake input.

Reset
-----

The unit registers ``rst_n`` in ``vgd_reset_reg``, and every control flop takes
the registered reset synchronously. In reset every slot is free, every half is
free, the decode has ended on every slot and every valid output is low.
``slot_free``, ``elem_ready`` and ``drive_full`` are low in reset, and
``slot_free`` rises at the second edge after the registered reset rises. The
walk registers, half geometry, element contents and the read module's address
and epoch registers have no reset, because they are only read under a state
flop that does.

Assertions
----------

The checker's reset is the unit's registered reset. Checks outside reset are
armed only once that reset has been sampled low at two edges in a row.

========================== ========================================================
Property                   Meaning
========================== ========================================================
a_quiet_in_reset           every valid output and every slot flag low in reset
a_req_stable,              offers held until taken
a_release_mem_stable,
a_release_up_stable,
a_mem_ar_stable,
a_up_ar_stable
a_mem_ar_shape,            one aligned beat of 128 bytes, ``AT_TRANSLATED``
a_up_ar_shape              upstream
a_lookup_shape             lookups without ``need_write`` and ``pin``
a_start_allowed            start only on a free slot of a drive below its cap
a_take_ready               take only while ``elem_ready``
a_segment_live,            segment, resume and finish only for a slot in use
a_resume_live,             and not finished
a_finish_live
a_start_shown              ``slot_free`` low the cycle after a start
a_elem_once                one element exactly in the cycle after each take, for
                           the slot taken
a_finish_quiet             ``elem_ready`` low the cycle after a finish
a_after_last               nothing offered after an ERROR or a last DATA or BUCKET
a_segment_waited           a segment only for a slot waiting for one
a_resume_waited            a resume only for a slot waiting for one
a_segment_ahead            the decode meets a Segment descriptor that passes its
                           rule only after it was presented
a_scan_length_held         the length left that a scan read in stage 2 is still
                           the slot's when the scan's result is written
a_slot_free_flops          ``slot_free`` is the inverse of the slots in use
a_ready_finished,          no ``elem_ready`` on a finished or free slot
a_ready_free
a_drive_full, a_drive_cap  ``drive_full`` matches four slots of the drive, never
                           more than four
a_lookup_unique,           one lookup per slot, for a slot in use, each answered
a_rsp_open                 once
a_mem_id_unique,           read IDs unique over both ports until their beat,
a_up_id_unique,            reads only for a slot in use
a_ids_apart, a_mem_r_open,
a_up_r_open
a_read_slot_used,          no lookup or read open on a free slot, nor on a slot
a_lookup_slot_used,        that is started
a_start_quiet
a_one_read,                at most one lookup or read per slot
a_lookup_or_read
a_release_mem_owed,        no release without a returned read or an unread hit
a_release_up_owed          on its port
a_idle_quiet               nothing in use, open, owed or offered while ``idle``
========================== ========================================================

Cover properties mark the rarer cases: a Segment element (c_ahead), a
NOT_PRESENT element (c_not_present), beats on both ports in one cycle
(c_both_returns), a beat of a finished walk (c_late_return), a full drive
(c_drive_full) and a hit that is not read (c_unread_hit).

Unit testbench
--------------

``dv/unit/sgl/run.sh`` builds the unit with its checker once, because both
builds hold the same walker, and runs sixteen tests on fixed seeds. The harness
plays the splitter, the ATC and both memories. The splitter model starts walks
on the lowest free slot of a drive below its cap, gives each segment after a
random delay, takes elements at random, resumes or fails after NOT_PRESENT, and
finishes after the last element or an ERROR, after a failed segment
pre-translation, or at a random point. The ATC model answers after a random
delay and out of order, with HIT, NOT_PRESENT or FAULT by page, in an epoch
that advances every 97 cycles. Two answers in five give a 64 KiB or 2 MiB page
whose base holds the page looked up, with random bits below the base. A page
found not present becomes present when the page request succeeds. The memory models answer each read after a random
latency, in any order among reads, with SLVERR or DECERR at a set rate, and
``ar_ready``, ``req_ready`` and the release readies are random.

The expected elements of each walk come from a model of the list written from
the specification (section Scatter-gather lists), which walks the list in the
testbench's memory and gives the elements in list order, each with its beat,
and the beats that may be read. Each element taken is compared with it (kind,
address, length, ``last``, status, detail). A SEGMENT may come ahead of the DATA
and BUCKET elements before it, only after its beat returned, and it must come
within 12 cycles of that beat when elements are still taken. NOT_PRESENT,
TRANSLATION_FAULT and SGL_ERROR must follow the lookup answer or read error
that caused them, after every element of earlier beats and before any of their
own beat. Every lookup must be for the next beat in list order, of the walk's
PASID, with ``fresh`` exactly on the first lookup after a resume, and every
read must follow a HIT for that beat at the answered page, on the right port,
only once every earlier beat was received and while the total before it is
below the length. The harness also checks ``slot_free`` against the walks and
their open lookups and reads (a slot must be freed within 12 cycles of its
last return), ``drive_full`` against the slots of each drive, ``elem_ready``
after the end of a walk, ``idle``, the quiet outputs in reset, and that no
epoch is released before its reads return and that every hit is released once
by the end.

====================== ===========================================================
Test                   Content
====================== ===========================================================
single                 one segment of three Data Blocks
length_cut             the length ends inside a Data Block, followed by a broken
                       descriptor that must not count; a Bit Bucket in the middle
segments_ahead         six segments of nine Data Blocks with a Last Segment, slow
                       takes, so Segments are presented ahead
length_short           a list that ends before the length (SGL_LENGTH)
format_rules           one broken rule of each kind in a second segment, and a
                       Segment descriptor in a last segment, crossing 4 KiB or
                       of a length that is not a multiple of 16
buckets_and_zero       Bit Buckets only, and Data Blocks of length zero
random_1               1,000 random walks
random_2               800 walks, 40% with a broken descriptor, 20% short
random_3               800 walks with broken descriptors, pages not present,
                       read errors, failed segment pre-translations and early
                       finishes
ar_backpressure        400 walks with ``ar_ready`` at 15%, lookup and release
                       readies at 30%, half the pages upstream
not_present            120 walks with 40% of pages not present, 15% of page
                       requests failing and 5% of pages faulting
read_errors            150 walks with 8% of reads answered with an error
late_beats             300 walks with memory latencies of 300 to 1,200 cycles and
                       finishes at random points, each slot started again in
                       the cycle it is freed
drive_cap              60 walks on one drive with slow memory; four slots must be
                       reached and ``drive_full`` set
reset_mid_walk         four resets under traffic, then 30 more walks
throughput             96 walks of 125 Data Blocks of 4 KiB in segments of 32
                       descriptors, local memory latency of 60 to 100 cycles,
                       and a splitter that takes one element every eight cycles;
                       fails above 49 cycles per element
====================== ===========================================================

Synthesis
---------

The walker is synthesized for the slow corner of ASAP7 (RVT cells) at the
3,000 ps clock. ``make pnr-unit PNR_BUILD=vgd_ro PNR_UNIT=vgd_sgl
PNR_STOP=synth`` synthesizes it alone, as the top of its own layout, with the
port delays of a unit laid out alone. ``make synth-units`` synthesizes the
read-only build with every unit kept as a module, and ``make synth`` both
builds flattened. The last two report the slack of the paths that end in each
unit. Slacks are those of the static timing report, which leaves high fan-out
nets unbuffered. The runs on a138a6c and de6eaee used ``PNR_CORES=2`` or
``SYNTH_THREADS=2``.

==================================== ======= ========= ========== ===== =====
Run                                  Commit  Flop bits Slack (ps) Cells Path
==================================== ======= ========= ========== ===== =====
``make pnr-unit``                    a138a6c 18,020    +84        43    (1)
``make synth-units``                 de6eaee 18,008    +124       41    (1)
``make synth-ro``                    3c24cf9           +317
``make synth-rw``                    3c24cf9           +336
==================================== ======= ========= ========== ===== =====

(1) The read module's response register (``u_read.rsp``), through the window
compare of the answered page, into the pending mask of the upstream read port
(``u_read.pending``). In the unit run the walker's other paths within 200 ps of
the clock also start at that register and end in the halves, the half states
and the read state. The address registers of both read ports, the decode and
the scan's first stage are not among its 400 worst endpoints, which end at
+426 ps.

The flop bits, depth and endpoints of the worst paths of the flattened runs on
3c24cf9 are not given here. On 3da66f0 the flattened runs gave +118 ps and
+159 ps, on a path from the length left read in the scan, through the scan
result, into the read state of a slot. Since b212305 the read state is loaded
from the registered compare of stage 3 instead.

The unit layout of 3c24cf9 (``make pnr-unit PNR_BUILD=vgd_ro
PNR_UNIT=vgd_sgl``) met timing with a worst setup slack of 501 ps at WC and a
worst hold slack of 6 ps at BC.
