Inbound write router (vgd_inb)
==============================

The inbound write router is the AXI4 slave for drive traffic into the 128 MiB
aperture. Write bursts pass a three-stage hit pipeline that decodes the aperture,
translates the address through the stream's micro-TLB and issues one output burst
to ``m_mem`` or ``m_up``. Completion queue writes are unpacked into ``cqe``
transfers, reads of submission queues and PRP lists are forwarded to the
submission engine, and per-tag counters hold the fence of every command until its
writes are acknowledged.

Submodules
----------

=================== ==========================================================
Module              Contents
=================== ==========================================================
vgd_inb_decode      AW admission, tag table copy, pipeline stages one to
                    three, decided-burst queue
vgd_inb_write       W routing, miss and fill handling, timeout, CQE unpacking,
                    B queue
vgd_inb_issue       one per output master: ID pool, AW queue, W skid buffer,
                    B handling and epoch release
vgd_inb_count       per-tag counters, fence, live and replay bits
vgd_inb_read        AR decode, aperture reads, R ordering
vgd_inb_checker     bound assertions (simulation only)
=================== ==========================================================

Write pipeline
--------------

========= ===================================================================
Cycle     Work
========= ===================================================================
AW        handshake, tag table read
stage 1   aperture, requester, burst and window checks
stage 2   micro-TLB lookup (counted by the ATC in this cycle on a hit)
stage 3   physical address, route, push to the decided queue, count
W         beats accepted for the burst at the head of the decided queue
========= ===================================================================

AW is accepted while the decided queue (8 entries) has a slot for every burst
already in the three stages, so the stages never stall and each burst is looked
up exactly once. A W beat is accepted only for the burst at the head of the
decided queue. Refused bursts have their beats consumed and dropped. Data beats
go through a two-entry skid buffer to the chosen master, and the output AW is
queued (4 entries) when the first beat is accepted. The B response is queued
(4 entries) when the last beat is accepted, whatever happens to the data later.

The physical address is the page base from the translation with the page offset
of the virtual address ``{command va[63:17], offset[16:0]}``. Pages in
``[hbm_base, hbm_limit)`` go to ``m_mem``, all others to ``m_up`` with
``aw_user = AT_TRANSLATED``.

Decode rules
------------

Checks are applied in the order of the table. The first failing one decides.

================================================ ===========================
Condition                                        Result
================================================ ===========================
AxADDR[63:27] differs from the aperture base     DECERR
no enabled drive has REQUESTER equal to AxUSER   SLVERR
AxBURST not INCR, AxSIZE not 7, AxLEN over 3,    SLVERR
or the burst crosses 4 KiB
control chunk of another drive, or a write that  SLVERR
does not start in the I/O CQ or admin CQ
data window: tag not live, another drive, or     SLVERR
addressed bytes outside ``[va, va + length)``
data window of a command marked for replay       OKAY, discarded
otherwise                                        OKAY, forwarded
================================================ ===========================

The window range check uses the bytes addressed by the burst, from AxADDR to the
end of its last beat. Because command ranges are multiples of the LBA size, this
matches a check of the enabled bytes for every burst that a drive can issue.

Completion queue writes are checked per beat. Every 16-byte entry of a beat must
have all or none of its strobes set, and every entry with strobes must lie in
the I/O CQ below the drive's depth or in the admin CQ. A beat that fails turns
the burst's B into SLVERR, and later beats of the burst are dropped. Good
entries leave on ``cqe`` one per cycle in lane order. A new beat is accepted
when the previous one has been unpacked.

Reads
-----

A read is forwarded when it is a legal burst of an enabled drive and one of the
following holds. Everything else is answered with SLVERR (DECERR outside the
aperture), every beat with zero data.

* I/O SQ of the drive's own chunk, where the first entry addressed by every beat
  is below the depth.
* Admin SQ of the drive's own chunk, within its 512 bytes.
* PRP lists, where every list touched (at most three) belongs to a live tag of
  the reading drive.

Data-window reads are refused in this build. An order queue (4 entries) returns
R bursts in AR order. Forwarded beats pass from ``aperture_rdata`` to R, refused
bursts are generated locally. The read path shares nothing with the write path
except the live and drive bits of the tag state.

Counters and fence
------------------

The outstanding count of a tag is the difference of two 11-bit counters, one
incremented per counted burst and one per acknowledged or discarded burst. Each
counter lives in two ``vgd_ram_1r1w`` copies (1,024 x 11 bits each), one read by
its own read-modify-write pipeline and one read by the other pipeline, so one
increment and one decrement are applied every cycle. Writes of the current and
previous cycle are forwarded. A fresh bit per tag and counter, cleared by
``tag_write``, makes a counter read as zero until it is first written, so the
RAMs need no clearing after reset.

A fence enters the increment pipeline in a cycle without an increment, so every
burst counted before it is applied first. If the counts match, the tag is marked
done. Otherwise it is armed and the decrement that makes them match marks it
done. Done tags are picked by a 32 x 32 priority search and sent on
``fence_done`` with the tag's replay bit, and the tag stops being live.

Decrements come from the B responses of both masters and from discarded bursts.
Each master's B is written into a 64-entry queue in the cycle it arrives, and the
epoch of the burst is released on ``release_mem`` or ``release_up`` in the next
cycle. An output ID returns to its pool only when its decrement leaves the
queue, so the queue cannot overflow. A non-OKAY B carries a replay mark.

Misses and timeout
------------------

A burst that misses the micro-TLB waits at the head of the decided queue. It
sends ``miss`` with the next free ticket (tickets are used in order, and a
ticket is reused only after its fill). A HIT fill within 256 cycles of the miss
handshake issues the burst with the fill's page and epoch. A NOT_PRESENT or
FAULT fill, or no fill by the 257th cycle, discards the burst, releases its count
and marks the command for replay. A HIT fill that arrives after the burst was
discarded is released at once on whichever release port is idle.

Replay marks are set by the decrement pipeline. ``stats.replay_mark`` pulses
when a command is first marked. ``stats.reject`` pulses once per refused access
through a counter, because a write and a read can be refused in the same cycle.

Memories
--------

========================== ================ ==============================
Memory                     Size             Wrapper
========================== ================ ==============================
tag table copy             1,024 x 107 bits vgd_ram_1r1w
increment counters         2 x 1,024 x 11   vgd_ram_1r1w
decrement counters         2 x 1,024 x 11   vgd_ram_1r1w
live, replay, armed, done, 6 x 1,024 bits   flops
fresh bits
tag drive copy             1,024 x 3 bits   flops
ticket busy bits           512 bits         flops
========================== ================ ==============================

Assertions
----------

The bound checker asserts that every valid and ready output is low in reset,
that every source output holds its valid and payload until accepted, that epoch
releases are never refused, and that none of the internal queues (decided
bursts, B, both decrement queues, late releases, read requests and read order)
is pushed while full.

Verification
------------

``dv/unit/inb/run.sh`` builds the unit with its checker under Verilator and runs
18 tests on fixed seeds. The harness models the ATC (same-cycle micro-TLB
answers, miss latency and results, epoch counts), both output masters (random
ready, B latency and order between IDs, error responses), the completion engine
(``fence_arm``, ``cqe``) and the submission engine, and checks every outcome
against a model of the port rules above.

=================== ============================================================
Test                Checks
=================== ============================================================
decode_errors       every DECERR and SLVERR case of the write decode
hit_routes          4 KiB, 64 KiB and 2 MiB pages, both routes, partial strobes
cqe_forward         I/O and admin CQ entries, partial entry, depth, order
aperture_reads      SQ, admin SQ and PRP reads, refusals, R order and data
fence               fence of an idle tag within 12 cycles, fence held by B
miss_fill           misses filled within the timeout
miss_fault_replay   NOT_PRESENT or FAULT fill, replay mark, later write dropped
stage_timeout       fills after 256 cycles, replay mark, late epoch release
b_error_replay      error B responses mark the command
random_*            six seeds of mixed traffic with back-pressure
throughput_*        128-byte and 256-byte bursts with hits and no back-pressure
reset_mid_traffic   reset under traffic, access in the first cycle after reset
=================== ============================================================

Every test checks that each forwarded byte lands once at its physical address
and route, that fence_done follows the last acknowledgment, the replay flag, the
epoch counts, and the reject and replay-mark pulse counts. With hits and no
back-pressure ``s_axi_wready`` was low on 0.000% of the cycles with W valid for
both burst sizes (measured by ``dv/unit/inb/run.sh``).

Limitations
-----------

* The 128 KiB staging SRAM is not built. A missing burst waits at the head of
  the decided queue and holds ``s_axi_wready`` low until its fill or its timeout,
  so a miss stalls the link, later CQ writes wait behind it, and output
  back-pressure stalls the link directly.
* A write accepted between the fence check and ``fence_done`` of its tag is
  counted after the fence has completed. Drives do not write a command's data
  after its CQE, so this is not exercised.
* A CQ burst of more than one beat whose later beat fails keeps the entries of
  its earlier beats. The testbench issues single-beat CQ writes only.
* Data-window reads are refused with ``WRITE_PATH`` set as well.
