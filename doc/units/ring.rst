Ring front end (vgd_ring)
=========================

``vgd_ring`` holds the state of the 64 request rings, chooses which ring to fetch
from, reads descriptors in batches over ``mem_rd``, validates them in order and
hands each one to the completion engine (``open``) and, when valid, to the
splitter (``request``) with a request ID (RID). It also keeps the per-ring count
of requests in flight and raises halts.

Datapath
--------

A descriptor moves through five stages.

1. Arbitration picks a ring and sizes a batch of up to eight descriptors.
2. One AXI read fetches the batch into a buffer slot.
3. When the oldest slot is complete, its descriptors are streamed one per cycle
   through a three-stage check pipeline.
4. The last stage consumes the descriptor (HEAD advances) or halts the ring.
5. A consumed descriptor waits in a four-entry queue until a RID is free and the
   completion engine takes the open. A valid one then goes through a two-entry
   queue to the splitter.

The splitter receives the descriptor's opcode unchanged, so a WRITE accepted in
the read-write build reaches it as a WRITE.

===================== ===========================================================
Module                Contents
===================== ===========================================================
``vgd_ring``          ring state, buffer slots, check pipeline, rewinds and halts
``vgd_ring_fetch``    arbitration, batch sizing and the descriptor read
``vgd_ring_check``    validation checks of one descriptor
``vgd_ring_out``      accepted-descriptor queue, ``open`` and the request queue
``vgd_ring_rid_pool`` RID free list
===================== ===========================================================

Ring state
----------

==================== ========= ==========================================
State                Width     Meaning
==================== ========= ==========================================
head                 16        next descriptor to consume (HEAD register)
tail                 16        last doorbell value (TAIL register)
fetch pointer        16        next descriptor to read from memory
halted, halt cause   1, 8      STATUS[0] and STATUS[15:8]
outstanding          11        descriptors consumed and not yet released
balance              10        signed arbitration balance
==================== ========= ==========================================

Descriptors between head and the fetch pointer are in flight in memory reads or
buffers. Outstanding rises when the check pipeline consumes a descriptor, valid
or not, and falls on ``release_rid``. It therefore covers the short time between
consumption and the RID grant, which keeps the credit limit exact.

A ring is a candidate for arbitration when every condition below holds. The
candidate vector is registered, so it lags the state by one cycle.

* CTRL.enable, the ring's enable and the RID list initialization are done;
* the ring is not halted;
* tail differs from the fetch pointer;
* outstanding plus in-flight descriptors is below CREDIT.

Weighted round robin
--------------------

Arbitration is deficit round robin over the rings in index order. Each ring has
a signed balance, initially zero. WEIGHT zero counts as one.

1. The arbiter grants the next candidate after the current ring, wrapping at 63.
   On the grant the ring's WEIGHT is added to its balance. If the balance is then
   zero or less, the ring passes its turn and the arbiter moves on.
2. While the granted ring is a candidate and its balance is positive, it issues
   one batch at a time, and each batch of n descriptors subtracts n from the
   balance. The balance can end as low as -7, and that debt is carried into the
   ring's next turn.
3. The grant moves on when the balance is no longer positive or the ring stops
   being a candidate. A ring that leaves for lack of work or credit with a
   positive balance loses that balance, so an idle ring does not save up turns.

A batch is never cut to the remaining balance, so batching holds at any weight.
With every ring backlogged and enough credit, ring r takes WEIGHT(r) descriptors
per round on average, and after any number of rounds its count differs from that
by less than one batch (eight descriptors) plus its own weight.

Batch sizing and fetch
----------------------

The arbiter is a small state machine (pick, grant, load, size, issue) that
issues at most one read every four cycles, while each read carries up to eight
descriptors. Load reads the ring's state and configuration. Size computes:

* n = min(8 - (slot mod 8), tail - fetch pointer, CREDIT - outstanding -
  in-flight), with slot = fetch pointer mod 2^SIZE;
* the address, aligned down to 128 bytes: base + 128 x (slot div 2);
* ``ar_len`` = ((slot mod 2) + n - 1) div 2, with ``ar_size`` 7.

The first term keeps a batch inside one 512-byte group of the ring, which also
keeps it inside the ring because the ring holds at least eight entries. SIZE
values below 3 are treated as 3 and values above 15 as 15. When the first slot is
odd the read also returns the descriptor before it, and when the batch ends on an
even slot the read returns the one after it. Both are ignored.

A read needs a free buffer slot, and at most DESC_READS (four) reads are
outstanding over all rings. A read is outstanding from its AR handshake until
its last beat arrives, and the count is a register, so a new read is raised in
the second cycle after a last beat at the earliest. A slot is held longer, until
its descriptors have entered the check pipeline, so the eight slots let four
reads be in flight while the batches of four earlier ones are checked. The read
ID is the slot number. The slot count is registered
with a one-cycle delay on frees, and the free test subtracts a slot freed in the
previous cycle, so a freed slot can be reused in the next cycle as before. R beats of different IDs may
interleave and are written into the buffer as they arrive. The R channel is never
stalled. A non-OKAY response on any beat marks the whole slot as failed.

==================== ========================== ========================
Memory               Size                       Port use
==================== ========================== ========================
descriptor buffer    32 x 1,024 bits            write one R beat, read one row
(vgd_ram_1r1w)       (8 slots x 4 beats)        per descriptor
RID free list        1,024 x 10 bits            write on init and release,
(vgd_ram_1r1w)                                  read to refill a 4-entry queue
==================== ========================== ========================

The RID free list is written with 0 to 1,023 during the first 1,024 cycles after
reset. ``release_rid.ready`` is the pool's ``init_done`` and stays low, and no ring
is a candidate, until that ends.

Reset
-----

``rst_n`` is registered once in ``u_reset``, and every flop of the unit and its
submodules is reset from that register. ``rst_n`` reaches no other logic. The
flop ``running`` is cleared in reset and set at the first edge after it, and
``halt.ready`` is ``running``, so the halt sink is ready from the first cycle
after reset (as defined in the interface specification, section Clock, reset and
builds). Every valid output comes from a FIFO or a flop that is cleared in reset.

Configuration
-------------

The unit reads the ``ring_unit`` view of the configuration interface: the global
enable, the ring records, ``ring_irq_enable`` and the drive fields enable,
namespace size and LBA shift.

Check pipeline
--------------

Slots are retired in the order they were allocated, so descriptors of a ring are
checked in ring order. A slot is streamed only when all of its beats have
arrived. The ring and last descriptor position of the oldest slot are copied
into registers one cycle ahead, which keeps the slot decode out of the retire
decision. A copy taken in the cycle that allocates the slot is stale for one
cycle, which is harmless because that slot cannot yet be complete. Streaming also waits until the consumed-descriptor queue has room for
every descriptor already in the pipeline, so the pipeline never stalls.

============ =========================================================
Stage        Work
============ =========================================================
P1           buffer row read, half select
P2           ring PASID and interrupt enable, drive enable, contained bit and
             phase, NS_COUNT and LBA size of the descriptor's drive
P3           validation checks and their priority
accept       consume, mark invalid, or halt
============ =========================================================

The first failing check sets the detail code. The completion address check comes
first, because a record cannot be written to a misaligned cpl_va.

===== ============ ====================================================
Order Result       Check
===== ============ ====================================================
1     CPL_ALIGN    cpl_va[3:0] is not zero: the ring halts instead
2     RESERVED     flags[7:2], byte 3, pasid[31:20] or bytes 42-63 non-zero,
                   or bytes 18-19 non-zero without flag SGL
3     OPCODE       opcode is not READ (nor WRITE in the read-write build)
4     DRIVE        ssd >= 8 or the drive is disabled
4a    (contained)  the drive is contained: status DRIVE_CONTAINED, detail 0
5     NSID         nsid is 0 or above NS_COUNT
6     PASID        pasid differs from the ring's PASID
7     DST_ALIGN    without flag SGL, dst_va not a multiple of 2^lba_shift
7     SGL_SEGMENT  with flag SGL, dst_va[3:0] non-zero or dst_va[11:0] +
                   16 x (sgl_count + 1) above 4,096
8     LENGTH       slba + nlb exceeds 2^64 - 1, or without flag SGL
                   dst_va + (nlb + 1) x 2^lba_shift - 1 does
===== ============ ====================================================

Both overflow checks look only at a carry out of the low part (16 bits for slba,
32 bits for dst_va) together with all upper bits set, because nlb is 16 bits and
the byte span is below 2^32. The first segment is checked in 16-byte units as
dst_va[11:4] + sgl_count <= 255, a 17-bit sum, so every 16-bit count is
covered without overflow.

A valid descriptor with flag SGL reaches the splitter with ``sgl`` set and
``sgl_bytes`` = 16 x (sgl_count + 1), which is 16 to 4,096. Without the flag
both fields are zero.

The open carries the ring's PASID rather than the descriptor's, so a record is
never written into another address space. ``irq`` is flags[0] and the ring's
interrupt enable, for invalid descriptors too. An invalid descriptor gets status
INVALID with ``immediate`` set and is not sent to the splitter.

A descriptor that passes the first four checks on a drive whose bit in
``contain.contained`` is set is completed the same way, with status
DRIVE_CONTAINED and detail 0, and the later checks are not applied to it. The
drive is never accessed for it. Every request sent to the splitter carries in
``contain_phase`` the drive's bit of ``contain.phase`` sampled in P2 with the
contained bit, so the splitter can cancel a request validated before a
containment that it takes only after the release.

Rewind
------

Any of the events below rewinds a ring. The fetch pointer returns to the head,
every buffer slot of that ring is marked to drop, and check pipeline entries of
that ring are cancelled. The descriptors are read again later.

* a CPL_ALIGN halt in the accept stage (the head stays at that descriptor);
* a failed slot reaching the front of the retire order (FETCH_ERROR), handled
  only when the check pipeline is empty so that earlier descriptors of the ring
  are consumed first and the head is the first descriptor of the failed read;
* a halt from the completion engine;
* a head write;
* every cycle in which the ring is disabled or halted.

The level rewind of disabled and halted rings also cancels a fetch that was sized
from a candidate bit one cycle old. If ``ar_valid`` is already high, the read
completes on the bus and its slot is dropped.

An entry in the accept stage is not consumed in a cycle in which its ring is
rewound by any other event. So at most one halt source acts on a ring per cycle,
and a cpl halt always wins over the ring's own halt of the same cycle.

Halts
-----

A halt sets the halted flag and, if the ring was not already halted, the cause.
A second halt of a halted ring keeps the first cause. A halt clear resets both,
and a halt in the same cycle as the clear wins. Every halt also sets a bit in a
64-bit pending vector. The lowest pending ring is sent as one
``halt_event_valid`` pulse per cycle, so halts of several rings in one cycle are
all reported. Two halts of one ring before its event leaves give one event.

Descriptors consumed before a halt complete normally. A halted or disabled ring
consumes nothing and fetches nothing. A doorbell to a disabled ring only updates
the tail, so the ring fetches once enabled. A head write sets head, tail and
fetch pointer to the value. Clearing CTRL.enable stops new reads but lets
descriptors already read be consumed.

Synthesis
---------

``make synth`` of commit d39aad5, the release RTL, gives the unit 7,895 flop
bits and a worst slack of +264 ps in the read-only build and +190 ps in the
read-write build (Synthesis, section Final RTL).

The split of the fetch arbiter and the output queues into their own modules was
measured by ``make synth-units`` (ASAP7 slow corner, 3,000 ps clock) on the RTL
of commit e0a0654. For the run the synthesis file list was brought in step with
``rtl/common.f``, which had gained the read-translation interface.

============================ ===========================================
Figure                       e0a0654
============================ ===========================================
worst slack, static timing   +316 ps against 3,000 ps
worst path                   grant_ring to fetch_ptr (arbitration), 33 cells
cells                        49,056
area                         12,456 um2
flop bits                    8,263
macros                       16 fakeregfile_64x64, 8 fakeregfile_128x64
============================ ===========================================

The RTL before the split (the parent of commit 62d652a), run the same way,
measured +337 ps (worst path from retire_ptr to itself), 47,356 cells, 12,348 um2
and the same flops and macros. Units that were not changed moved by similar amounts between
the two runs, so the difference is not attributed to the split.

Idle
----

``idle`` is the unit's report to the power manager (see the Power manager document, section Idle of
a unit). It is a flop that is set only after two cycles in a row in which the unit holds no work and
none of its channels carries a valid or a pulse, so it is low in the cycle after any transfer. The
ring front end holds work until its RID free list is filled after reset, while any ring is eligible
for a fetch, while the fetch state is not pick or a grant is held, while a descriptor read is
outstanding or a buffer is in use, while the check pipeline, the accepted queue or the request queue
holds a descriptor, and while a halt is pending. Eligibility follows a doorbell by one cycle, which
the second quiet cycle covers. A ring with descriptors but no credit is not eligible, so it does not
hold the unit awake. The release that restores its credit comes from the completion engine.

Assertions
----------

``vgd_ring_checker`` is bound by ``vgd_ring_bind.sv``. Its reset is the unit's
registered reset ``unit_rst_n``, and a cycle counts as reset from the first edge
that samples it low up to and including the cycle after it rises. The checks
outside reset are armed only once that reset has been sampled low at two edges
in a row, because it and the register ahead of it start from random values at
power-up.

=================== ====================================================
Property            Meaning
=================== ====================================================
a_ar_stable         AR holds valid, ID, address and length until ready
a_ar_shape          size 7, at most four beats, 128-byte aligned, inside one
                    512-byte group
a_r_allocated       every R beat belongs to a busy slot that has not seen its
                    last beat
a_reads_limit       at most four reads between AR handshake and last beat,
                    counted by the checker from the port
a_reads_count       the unit's read count equals the checker's
a_open_stable       ``open`` holds valid and data until ready
a_request_stable    ``request`` holds valid and data until ready
a_request_opened    a request's RID was opened (non-immediate) before it
a_sgl_segment       a request with ``sgl`` has a 16-byte aligned dst_va and
                    ``sgl_bytes`` a non-zero multiple of 16 that keeps the
                    first segment inside its page
a_sgl_bytes         ``sgl_bytes`` is zero on a request without ``sgl``
a_accepted_room     the consumed-descriptor queue has room on every push
a_release_count     no release for a ring with no request outstanding
a_rid_count         never more than 1,024 free RIDs
a_buffer_count      the slot count equals the number of busy slots
a_retire_copy       the copied ring and last position match the oldest slot
                    whenever that slot is complete
a_quiet_in_reset    AR, open, request and halt-event valid and both readies
                    low in reset
=================== ====================================================

Unit testbench
--------------

``dv/unit/ring/run.sh`` builds the unit with its checker under Verilator twice, as
the read-only build and as the read-write build (``WRITE_PATH`` = 1), and runs
twenty tests on fixed seeds in each. The read-write build reports its results
with the suffix ``_rw``. The validation model accepts WRITE only in the
read-write build. The C++ harness models ring memory (descriptors
made from a hash of seed, ring and index, with per-index overrides), random AR
acceptance, random latency with interleaved R beats and injected error beats, the
completion engine (random open and request ready, RID release after a random
delay, random halts), the registers (doorbells, head writes, halt clears) and
the recovery unit (``contain.contained`` and ``contain.phase`` of each drive).
An independent model of the validation rules classifies each descriptor.

A reset of the testbench holds ``rst_n`` low and then high for two more cycles,
because the unit's reset register ends the reset one edge after ``rst_n`` rises
and the flops leave their reset values at the next edge. The outputs are checked
to be quiet after every edge of the reset but the first and the last.

Every test checks continuously:

* opens arrive for each ring in ring order and only for consumed descriptors,
  with the fields, status, detail, PASID and interrupt flag of the model;
* each valid open is followed by a request with the same RID and fields
  (``sgl`` and ``sgl_bytes`` included), no RID is used twice, and requests in
  flight never exceed a ring's CREDIT;
* every read is 128-byte aligned, four beats at most, inside one 512-byte group
  and inside its ring, uses an ID not outstanding, and none starts before 1,024
  cycles after reset;
* no read is raised for a halted ring, HEAD does not move while halted, every
  halt has a halt event, a completion-engine halt sets its cause, and a ring's
  own halt is either CPL_ALIGN on a misaligned cpl_va at HEAD or FETCH_ERROR with
  a failed read that covered HEAD;
* at the end every descriptor written was consumed exactly once and every RID
  came back;
* every request's ``contain_phase`` against the phase of its drive in the cycle
  the descriptor was validated (see below).

The validation cycle is not visible at the ports, so the harness bounds it. A
descriptor is validated after the first read beat that carried it and before
its open, and opens leave in validation order at one descriptor per cycle. The
outcome of the open shows which contained bit was sampled whenever the drive
check was reached, so the bound also excludes the cycles with the other value.
The harness records both inputs of every drive in every cycle. A request is
checked against the phase of the cycles left in its bound. When the phase
differs between those cycles the request is counted as ambiguous and its phase
is not checked. The three phase tests print how many requests were checked
and how many were ambiguous, and each fails when no request was checked with
a phase of zero, none with a phase of one, or no descriptor ended with
DRIVE_CONTAINED. An open is checked against DRIVE_CONTAINED or
against the other rules according to the contained bit of those cycles, and
either is accepted when the bit changed within them.

=========================== ============================================
Test                        Stimulus
=========================== ============================================
basic_flow                  four rings, batches of 1 to 32
init_window                 doorbell during RID initialization
validation                  49 edited descriptors reaching every detail code,
                            priority between checks and boundary values, and
                            two WRITEs (one with a list) that must reach the
                            splitter as WRITEs in the read-write build only.
                            The 18 list cases cover segments that end exactly
                            at the page end or 16 bytes past it, 256 and 257
                            descriptors, counts up to 0xffff, an 8-byte
                            aligned segment, a dst_va near 2^64, and
                            SGL_SEGMENT against the checks before and after
                            it. The number of list requests that reach the
                            splitter is checked.
contained_drive             11 descriptors on contained, disabled and other
                            drives, with reserved, opcode, NSID, PASID and
                            alignment errors, six expected DRIVE_CONTAINED
                            (seven in the read-write build, with the WRITE)
cpl_align_halt              three misaligned cpl_va, fixed and cleared
fetch_error                 15% of reads with an error beat
cpl_halt                    completion-engine halts, one on a halted ring
credit                      CREDIT 1, 3 and 0, then raised
batching                    memory latency 150 to 250 cycles, exactly four
                            reads outstanding, 120 descriptors in 15 reads
wrr_shares                  eight backlogged rings, weights 1, 2, 3, 4, 8, 16,
                            0 and 5, shares checked against the bound above
disable_and_head_write      doorbell to a disabled ring, disable in mid-traffic,
                            head write, restart
global_enable               CTRL.enable low holds every read
random_traffic_a, _b, _c    64 rings with random size, credit, weight and
                            enable, 20% descriptors with a list (about one in
                            eight of them with a first segment past its page),
                            15% invalid descriptors, misaligned cpl_va,
                            fetch errors, random halts, back-pressure
reset_mid_traffic           reset under traffic, doorbell in the first cycle
                            after reset, traffic again
load_sizing                 four rings of SIZE 3 to 6 and CREDIT 6 to
                            64, with doorbells in the grant cycle so
                            that TAIL moves in the load cycle. The
                            count, address and ``ar_len`` of every read
                            are computed from HEAD, TAIL, fetch pointer
                            and outstanding count sampled in the load
                            cycle (white box). At least 20 reads must
                            see a TAIL change there and at least 20 a
                            size that the change alters.
contain_phase_hold          24 rounds in which requests wait at the output
                            with ``request.ready`` low while the drive of
                            the first one is contained and released, in
                            half of them with another drive contained in
                            the next cycle, and in every third round with
                            the output drained before the release. At
                            least 24 checked requests must have waited
                            across a phase change of their drive.
contain_phase_random        16 rings of random traffic for 30,000 cycles
                            while drives are contained at random for 1 to
                            8 or 1 to 300 cycles, at most one rise per
                            cycle, with splitter stalls of 100 to 500
                            cycles. At least 50 checked requests must have
                            waited across a phase change of their drive.
contain_phase_stream        eight backlogged rings with every ready high,
                            so that the check pipeline streams, while a
                            random drive is contained every 40 to 80
                            cycles for 20 to 60 cycles. Many rises then
                            meet a descriptor of their drive validated in
                            the cycle before.
=========================== ============================================

The first sixteen tests passed in both builds under ``make test`` in the CI run
of commit 8000bb8, whose RTL is that of f44da44 (Viborg-GDS test plan, section
Top-level tests, Results). load_sizing was added after that run, and
``dv/unit/ring/run.sh`` on commit 264d7ac, whose RTL is also that of f44da44,
passed all seventeen in both builds (34 runs).

With the list checks, ``dv/unit/ring/run.sh`` passed all seventeen in both
builds (34 runs). The same run on a copy whose page check allowed segments of
up to 8 KiB failed validation and the three random traffic tests.

The phase checks were added with commit cefdc9a, which gave ``request_t`` the
field ``contain_phase``. ``dv/unit/ring/run.sh`` passed all twenty tests in both
builds (40 runs). The table gives, for each phase test in either build, the
requests whose phase was checked, those of them expected with a phase of one,
those that waited at the output across a phase change of their drive, and the
ambiguous requests.

==================== ======= ========= ====== =========
Test                 checked phase one waited ambiguous
==================== ======= ========= ====== =========
contain_phase_hold   1,304   589       37     198
contain_phase_random 8,286   3,480     73     427
contain_phase_stream 8,026   4,064     69     0
==================== ======= ========= ====== =========

The read-only build of the same testbench was also run on copies of the RTL
with deliberate test bugs. Each bug sits in a wrapper around a renamed copy of
``vgd_ring`` that changes the phase at the unit's boundary. The copies were
deleted after the runs. A wrapper without a bug passed all twenty tests in both
builds.

================================ ==============================================
Deliberate test bug              Tests that failed
================================ ==============================================
``contain_phase`` of a request   contain_phase_hold, contain_phase_random,
taken from the live phase at the contain_phase_stream
output
``contain_phase`` always zero    contain_phase_hold, contain_phase_random,
                                 contain_phase_stream
phase sampled one cycle after    contain_phase_random, contain_phase_stream
the contained bit
phase sampled one cycle before   none
the contained bit
================================ ==============================================

The last bug cannot be seen while the phase follows the recovery unit's rule.
The phase then changes only in the cycle its contained bit rises, and a
descriptor validated in that cycle completes with DRIVE_CONTAINED and never
becomes a request. So a phase sampled one cycle early always has the value of
the cycle the contained bit was sampled.

Known limits
------------

* The accept stage can consume a descriptor and push it to the RID queue whose
  RID grant then waits on the completion engine, so HEAD may lead the opens seen
  by the completion engine by up to four descriptors plus the request queue.
* A request whose bound on the validation cycle holds both phases of its
  drive is not checked. These are mostly descriptors that waited in a buffer
  through a whole containment while the splitter held ``request.ready`` low.
* A tail written more than 2^SIZE ahead of HEAD is a driver error. The unit then
  fetches whatever the slots hold.
* The descriptor buffer (32 x 1,024 bits) and RID free list use the RAM wrapper's
  macro mapping, and their macros are counted in the cells and area of the
  synthesis figures.
