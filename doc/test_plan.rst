Viborg-GDS test plan
====================

The bridge is verified at its top-level ports against the Viborg-GDS interface
specification. A C++ harness runs the Verilator model of ``vgd_top`` cycle by
cycle. Outside models stand in for the PCIe controller, the drives and the two
memories, a transaction-level reference model predicts every request, and a
scoreboard compares what the models saw with the predictions. SystemVerilog
checkers bound to ``vgd_top`` watch every handshake at the same time. Expected
values come from the reference model and the outside models, which are written
from the specification only.

This plan states what exists today and what is planned. Where a section says
"planned", nothing has been run for it.

Testbench
---------

Every model is a ``ClockedModel``. In each cycle the harness calls ``drive()`` on
every model, evaluates the design, calls ``sample()`` on every model, and then
raises the clock. A model sets inputs only in ``drive()`` and sees a transfer in
``sample()`` as the rising edge will, where valid and ready are both high. The
harness has a cycle watchdog per test, so a hang fails the test by cycle count,
not by wall clock.

Reset follows the edges of the interface specification (Clock, reset and
builds). ``Env::reset()`` holds ``rst_n`` low for at least 16 cycles, raises it
and runs the cycles up to D2, so a test continues in the first cycle after
reset. Every model's ``reset()`` is called in the first cycle with ``rst_n`` low,
and no model samples until reset ends. From the cycle after R4 to the cycle
after D1, the harness fails the test if any valid or ready output is high, if
``irq_group`` is non-zero, if ``qacceptn`` or ``qactive`` is low or if ``qdeny``
is high. The readys that the harness requires, such as the response readys of
the masters and ``ats_tcpl_ready`` in the second cycle of a completion, are
checked from the first cycle after reset. A test that offers transfers in the
cycles after D0 and D1 raises the pin with ``raise_rst_n()`` and steps those
cycles itself. A reset shorter than 16 cycles fails the test.

================================= =============================================
Part                              Role
================================= =============================================
Harness and host driver           register programming, ring memory, reset,
                                  watchdog, test registry
NVMe drive models (8)             fetch commands and PRP lists, write data in
                                  split and reordered bursts, post completions,
                                  fail, hang or delay commands on request,
                                  answer Aborts
Memory models (HBM, host)         answer descriptor reads, take data and record
                                  writes, report each write to the agent and
                                  the scoreboard
Translation agent                 page tables, translation completions,
                                  invalidations, page-request responses
Reference model                   predicts each request from its descriptor
Scoreboard                        checks observations against predictions
Outcome tracker                   follows requests through replay and recovery
                                  in place of the scoreboard
Bound checkers                    handshake rules and boundary invariants
================================= =============================================

The harness, the drive models and the memory models belong to the top-level
test environment and are described there. This plan covers how they report to
the scoreboard.

Translation agent
-----------------

The agent owns the page tables of every PASID, with 4 KiB, 64 KiB and 2 MiB
pages and read and write permission per page. Tests map, unmap, split a large
page into smaller ones over the same frames, change permissions, and mark a page
so that its translation is answered with UR or CA. ``translate()`` gives the
same answer the agent would send, and the reference model reads the same table.

Translation completions are first offered after a fixed latency (267 cycles for
the 800 ns targets) plus optional jitter. Each cycle a due completion is offered
with a set probability, in request order or in any order, and ``ats_treq_ready``
is driven low at random. The payload is taken from the page table when the
completion is first offered and is held until it is accepted. An unmapped page
is answered as a successful completion with neither permission, which the
specification defines as not present. A test can hold the next completions for
one page until a given cycle, and can arm an action to run a set number of
cycles after a condition first holds at the ports, which places an invalidation
at an exact cycle relative to a burst or a translation.

The agent fails the test when a request id is reused while outstanding, when a
request arrives without a PASID, or when ``ats_inv_ready`` or
``ats_prgrsp_ready`` is low in the second cycle of an offer after reset. A valid
that finds the ATS engine's clock gated waits one cycle for ready (Power), and
the check is off while the bridge is stopped and in the cycle it leaves the
stop.

Invalidations
~~~~~~~~~~~~~

Invalidations are queued by the test or drawn at random (range, range in every
PASID, whole PASID or global). One is offered at a time, on the lowest free
itag, and at most 32 are queued or outstanding. ``ats_invcpl_ready`` can be held
low to make completions wait. A completion with no itag, or naming an itag that
is not accepted, fails the test.

A test or a random invalidation can move a page to a new frame before it is
invalidated. The old frame is then retired. The completion fails the test if a
write to a retired frame is still unacknowledged, and once it is sent, any write
that a memory model reports to that frame fails the test until the frame is
mapped again.

The specification (Translation, Invalidation) requires each invalidation to
complete within 1,000 cycles of the later of its acceptance and the
acknowledgement of the last access translated before its clear, on any page.
The clear is not visible at the ports, so the agent takes the last B of a
translated write (any ``m_mem`` write, or an ``m_up`` write with AxUSER 2) seen
up to the completion in place of that acknowledgement. The latency is measured
from the ``ats_inv`` handshake to the ``ats_invcpl`` handshake that carries its
itag. The check is exact when no write is in flight, and weak under steady
traffic, where the last B is close to the completion. An invalidation still
open 5,000 cycles after the later of its acceptance and the last B, while no
translated write is in flight or offered on the masters, fails the test before
its completion. Each test that invalidates prints the worst latency on a
``FIGURE invalidation_latency`` line and requires a minimum number of
completions.

Page requests
~~~~~~~~~~~~~

Each page request opens a group. The response comes after a set latency plus
jitter, with code 0, 1 or 15 from the page's fault plan, from a test's own
handler, or no response at all. On success the default handler maps the page.
The agent fails the test when a page request is not a single read-write request
(``last``, ``read`` and ``write`` all 1), reuses the slot of an outstanding
group, opens a group beyond min(PRG_CREDITS, 32), or is sent with PRG_CREDITS 0.
The agent keeps its own copy of PRG_TIMEOUT and releases a timed-out group two
cycles before the bridge may, and it counts responses sent for no outstanding
group.

Reference model
---------------

The reference model takes the register values that the test programmed and one
descriptor, and returns a prediction. It applies these rules of the
specification:

==================================== ==========================================
Rule                                 Prediction
==================================== ==========================================
cpl_va not 16-byte aligned           ring halts with CPL_ALIGN, descriptor not
                                     consumed, no record; checked before the
                                     validation order
validation order                     first failing check gives INVALID and its
                                     detail (RESERVED, OPCODE, DRIVE, NSID,
                                     PASID, DST_ALIGN, LENGTH)
contained drive                      past DRIVE, DRIVE_CONTAINED with detail
                                     zero and no drive access, when the test
                                     has marked the drive contained
cpl_va without write translation     ring halts with CPL_FAULT, no record
command cuts                         first of request end, translation page
                                     end, next 128 KiB virtual boundary, MDTS
destination page not present or      TRANSLATION_FAULT after the commands cut
failed                               before it
PRP1, PRP2, PRP list                 for a given tag, entry i is page i + 2
                                     counting the first page as 1
data placement                       physical address and port of every
                                     destination byte, value from the drive's
                                     LBA contents (the block an NVMe Write
                                     stored, else the drive's pattern)
record                               tag, status, done, ring, detail, address
                                     and port
record page not present              translated again when the record is due,
                                     for valid and invalid descriptors alike;
                                     a page request grants the record's frame,
                                     and RECORD_FAULT follows when it fails,
                                     with PRG_CREDITS 0 or on an error
                                     completion
page granted too little              no record, halt or fault while a page is
                                     answered with success and without the
                                     permission it needs, or not answered
                                     with PRG_TIMEOUT 0, because the wait
                                     never ends
interrupt                            descriptor flag and ring enable, or any
                                     halt
first segment (flag SGL)             SGL_SEGMENT in place of DST_ALIGN when
                                     dst_va is not 16-byte aligned or the
                                     first segment crosses 4 KiB; bytes 18-19
                                     RESERVED without the flag
list walk                            descriptors in list order, read from
                                     memory through the page table, up to the
                                     one at which the running total reaches
                                     the request's length; each Data Block cut
                                     as a destination range, Bit Buckets
                                     advance the SLBA, zero lengths skipped
list errors                          SGL_FORMAT at the first broken rule,
                                     SGL_LENGTH when the list ends short,
                                     SGL_ERROR at the first descriptor of a
                                     beat answered with an error, with every
                                     Data Block before it cut and none after;
                                     TRANSLATION_FAULT for a segment page, with
                                     none after it
==================================== ==========================================

The model reads translations at the time of prediction. A test that moves a page
while the request is open tells the scoreboard, which then accepts either frame.
A test that pages out a record page after prediction tells the scoreboard once
the page's invalidation has completed, and the record is predicted again from
the page table and the page's fault plan. A record at the frame the page left is
then refused.
It also copies, at that time, every block of a READ request that an NVMe Write
has stored on the drive, so a READ must be predicted after the records of the
WRITEs it reads back.
For an invalid descriptor the record address is translated with the ring's
PASID.

The self-test (``dv/tb/ref/run_selftest.sh``) checks the model on cases worked by
hand from the specification, including the example request of the requirements
(ring 5, drive 3, nsid 1, slba 0x40000, nlb 255 at 512-byte LBAs, one 2 MiB
page, cpl_tag 9), which gives one 128 KiB command of 32 pages with PRP2 a list
pointer and a SUCCESS record. It also feeds the scoreboard a clean trace of that
request and eleven faulty ones (a corrupt byte, a byte landing twice, a record
before its data, a wrong PRP2, a second record, SUCCESS after a drive error,
missing bytes, a missing interrupt, an interrupt without a record, a stale
doorbell, and data accepted after the completion entry) and requires each
faulty one to be caught. Further cases check that a refused record and a
refused descriptor read predict RECORD_ERROR and FETCH_ERROR with their
interrupt and IRQ_STATUS bit, that a missing halt, a wrong cause, a missing
interrupt and a clear IRQ_STATUS bit are caught, and that a READ of a written
block predicts the stored bytes. A record page paged out after prediction moves
the record to the frame its page request grants, or predicts RECORD_FAULT when
the request fails, and a record at the old frame is caught.

Scoreboard
----------

The scoreboard takes observations from the outside models and checks the
following:

============================== ================================================
Observation                    Check
============================== ================================================
SQE fetched by a drive         matches an unsubmitted predicted command by
                               drive, nsid and SLBA; block count, PRP1 and
                               PRP2 for its tag; reserved dwords zero; a tag
                               is reused only after its command's completion
                               entry; tags 1016 to 1023 stay in the lower
                               64 KiB of their window
PRP list read                  every entry equals the synthesized list
SQE of a drive with FORMAT[24] PSDT 01, dwords 6-7 the address of the
                               command's first byte, dword 8 its length,
                               dword 9 zero; PSDT 0 for every other drive
inbound write and its B        OKAY exactly when a live command of that drive
                               covers the bytes and its completion entry has
                               not been posted; accepted bytes counted
memory write at its B          byte belongs to an open request, goes to the
                               predicted port, has the drive's value, lands
                               no more often than it was accepted, and is
                               acknowledged before the request's record
record write                   one whole 16-byte write; fields as predicted,
                               DRIVE_ERROR with the first failing status when
                               a completion failed; every command submitted
                               and completed; on SUCCESS every byte landed as
                               often as it was accepted; AW after the last
                               data B; exactly one per request
doorbell write                 index below the depth and different from the
                               last one; at the end the last SQ and CQ
                               doorbells equal the entries placed and consumed
irq_group each cycle           a bit rises only for a record or halt of its
                               group; the bit is high within 16 cycles of the
                               record's B
record write answered with an  fields as predicted, no interrupt of its own;
error B                        the ring must halt with RECORD_ERROR, and its
                               IRQ_STATUS bit and group bit rise within 16
                               cycles of the B
descriptor read answered with  the ring must halt with FETCH_ERROR, and its
an error                       IRQ_STATUS bit and group bit rise within 16
                               cycles of the response
halt read from ring STATUS     the cause of the first halt predicted for the
                               ring
IRQ_STATUS read                a bit set more than 16 cycles before reads
                               one, and a bit reads one only for a record or
                               halt not yet cleared
end of test                    every request ended with a record or its
                               predicted halt, every predicted command fetched,
                               every halt from an error response read back
============================== ================================================

A fetched SQE that matches no unsubmitted command is taken as a replay when a
command of the same drive, nsid and SLBA is bound to the same tag and its request
is open. The replay must follow the first issue's completion entry, carry the
next generation (modulo 64) and the same block count, PRP1 and PRP2, and have a
cause seen at the ports: a non-zero status with DNR clear, or accepted bytes
that never landed because they were discarded or answered with an error B. A
test can also allow a replay for a request. No byte of the command may have
landed more often than it was accepted, and the counts then restart, so the
last issue must land exactly what it was given.

A memory model fails the test when a byte outside the ring memory is written a
second time, unless the test allowed it or the scoreboard expects it. The
scoreboard expects a second write only for a byte of a command that has been
issued more than once.

When the agent moves a page, the scoreboard accepts the bytes and the record of
every open request, and of every request predicted later, at either frame. The
agent fails any write to the old frame after the invalidation completes.

A request that the test marks for replay may end with REPLAY_EXHAUSTED and may
miss bytes.

Outcome tracker
---------------

The replay and recovery tests detach the scoreboard and follow requests with the
outcome tracker (``dv/tb/env/outcome.cpp``). It logs every submission of every
command with its tag, generation and fetch cycle, the completion entry taken
for it, the Aborts the drives fetch, every byte that lands and every record
write. The test states the records it allows for each request, and the
reference model's record is the default.

============================== ================================================
Observation                    Check
============================== ================================================
SQE fetched                    matches a tracked command by drive, nsid and
                               SLBA; opcode, block count, PRP1 and PRP2 for its
                               tag; a resubmission keeps its tag, follows the
                               previous submission's completion entry and
                               carries the next generation; a request's
                               resubmissions stay within REPLAY_LIMIT as the
                               test set it
Abort fetched                  CID 0x4000 + tag of its target, CDW10 with the
                               drive's I/O queue ID and the CID of a submission
                               made to that drive, every other dword zero, at
                               most one Abort per submission
memory write at its B          byte of a tracked request, on the predicted
                               port, with the drive's value, before the
                               request's record
record write                   one whole 16-byte write, exactly once per
                               request
end of test                    outside models idle; every record is one the
                               test allows; on SUCCESS every command's last
                               completion entry is clean, every byte landed,
                               and a command submitted once landed each byte
                               exactly once
============================== ================================================

The memories allow every byte of a tracked request to be written again, so for a
command submitted more than once the tracker checks only that each byte landed
at least once with the right value.

Boundary checkers
-----------------

``vgd_top_checker`` is bound to ``vgd_top`` by ``dv/checkers/vgd_top_bind.sv``,
and the file list is ``dv/checkers/checkers.f``. Traffic rules are disabled
while ``rst_n`` is low. The reset rules have no disable. They count the edges at
which ``rst_n`` is sampled low and then high, and hold from R4 until D2, which
includes the three cycles with ``rst_n`` already high.

============================ ==================================================
Group                        Properties
============================ ==================================================
reset                        every valid and ready output low, irq_group
                             zero, qacceptn and qactive high and qdeny low in
                             every cycle from R4 until D2
                             (``reset_quiet_a``, ``reset_irq_a``,
                             ``reset_qchannel_a``)
reset clocks                 every clock-gate enable high from R2 until D2, so
                             that every clock runs from R3 (power monitor,
                             ``clocks_run_in_reset_a``)
response readiness           m_mem and m_up bready and rready high in every
                             cycle from the first cycle after reset
every channel                valid held until ready, payload held while
                             waiting, valid and ready known
s_axi                        one B per burst after its last W, in AW order
                             over all IDs; R in AR order, whole bursts, RLAST
                             on the last beat; drive WLAST checked too
m_mem, m_up                  INCR bursts, no 4 KiB crossing, AxSIZE 7 except
                             single-dword untranslated doorbells on m_up,
                             AWUSER 0 or 2, W burst length equal to AWLEN + 1,
                             B only after AW and last W and for an ID with a
                             write outstanding, R only for an outstanding ID
                             with RLAST on beat ARLEN + 1, no m_up read in the
                             read-only build, one doorbell per address
                             outstanding
s_axil                       B only after AW and W, R only after AR
ats_treq, ats_tcpl           PASID always valid, id not reused while
                             outstanding, a completion accepted within 64
                             cycles
ats_inv, ats_invcpl          an itag is not reused while open, and a
                             completion names at least one itag and only
                             open ones
ats_prq, ats_prgrsp          open groups below PRG_CREDITS, taken from the
                             register writes seen on s_axil
Q-channel                    in the run state in every cycle, in the build
                             without the power manager
============================ ==================================================

The specification requires ``ats_tcpl_ready`` high from the second cycle after
reset. The checker allows 64 cycles for a completion to be accepted, which is
looser than the specification.

The checkers are clean under ``verilator --lint-only -Wall`` together with the
RTL, and every top-level test runs with them bound.

Top-level tests
---------------

The tests are listed with their seeds in ``dv/tests/top/tests.list`` and run by
``make test``. Every test runs from random initial state with the bound checkers
and the memory models' landing checks. The replay and recovery tests check
outcomes with the outcome tracker, and every other test with the scoreboard.

================================ ================================================
Test                             Stimulus and checks
================================ ================================================
example_descriptor (and _64k,    the requirements' example request in 4 KiB,
_2m, _host)                      64 KiB and 2 MiB pages and into host memory;
                                 every byte, the record and the interrupt
descriptor_validation            one descriptor per detail code, in the order
                                 of the specification
halt_cpl_align, halt_cpl_fault,  each ring halt cause, HEAD, STATUS and the
halt_fetch_error,                interrupt; the scoreboard predicts the
halt_record_error                FETCH_ERROR and RECORD_ERROR halts from the
                                 error responses, and the tests check HEAD, the
                                 freed slot and the fetch after the clear
halt_irq_set_once                both builds: a CPL_FAULT halt with the ring's
                                 interrupt enable clear sets its IRQ_STATUS bit;
                                 cleared while the ring stays halted, the bit
                                 and irq_group stay clear for 4,000 cycles, and
                                 the request behind the halt completes after
                                 the clear without setting the bit
drive_error_status               NVMe errors with and without DNR; record status
                                 and nvme_status
translation_fault                error completions for a destination page
data_write_error                 an error B on a data write
inbound_refused_accesses         the rows of the inbound access rules
inbound_burst_type               FIXED and WRAP bursts on s_axi for an SQ read
                                 that INCR makes legal and for a CQ entry write,
                                 refused with SLVERR and zero data, counted, and
                                 no entry consumed
register_access_rules            ID and CAPS, the field widths of the global,
                                 ring, drive and mailbox registers, writes to
                                 read-only and unmapped offsets, strobes other
                                 than 4'hf and unaligned accesses refused with
                                 SLVERR and changing nothing, W1C of EVENT_STATUS
                                 and IRQ_STATUS, HEAD refused on an enabled ring,
                                 and a mailbox entry for a disabled drive
                                 discarded
register_lite_channels           AW before W, W before AW and a read beside a
                                 write, with AxPROT 7
register_ring_settings           ring SIZE 0 and 31 acting as 3 and 15 across a
                                 wrap, WEIGHT 0, a doorbell to a disabled ring,
                                 IRQ_STATUS cleared bit by bit under traffic,
                                 STATUS[26:16] up to CREDIT, pages on each side
                                 of HBM_BASE and HBM_LIMIT, no descriptor read in
                                 the first 1,024 cycles after reset, and
                                 ats_tcpl_ready in every cycle with a translation
                                 open
random_traffic (two seeds),      random requests over rings, drives, page sizes
random_traffic_backpressure      and frames, with and without back-pressure
backpressure_m_mem, _m_up,       back-pressure on each port and on the agent
_s_axi_responses, _s_axi_b,
_s_axil_and_agent
reset_mid_traffic (three seeds)  reset at a random cycle in traffic, then an
                                 access on every port in the first cycle after;
                                 the completion for no request is taken in the
                                 second cycle after reset
reset_idle (two seeds)           registers away from their reset values and a
                                 refused access counted, then a reset of 16 to
                                 63 cycles at an idle bridge; a register write
                                 taken in the first cycle after reset, every
                                 other register of the register map at its
                                 reset value, then 20 requests
reset_power_up (three seeds)     the reset at power-up from random initial state,
                                 16 to 95 cycles long; an ID read taken in the
                                 first cycle after reset, every register at its
                                 reset value, then 20 requests
reset_first_cycle_idle,          after an idle bridge or abandoned traffic, an
reset_first_cycle_traffic        access on every input port in the first cycle
                                 after reset: the AXI4-Lite write taken in that
                                 cycle, the inbound write and read refused with
                                 SLVERR or DECERR and zero data, the completion
                                 for no request taken in the second cycle, the
                                 invalidation and the page response for no group
                                 taken by the second cycle; REJECT_COUNT 2 and
                                 EVENT_STATUS[2] and [5] alone set
reset_offer_in_release (two      the same accesses offered from the cycle after
seeds)                           D0 (even seed) or D1 (odd seed) and held; none
                                 taken before the first cycle after reset, the
                                 AXI4-Lite write taken in that cycle and the
                                 completion in the next, and the same outcomes
reset_clocks_gated (two seeds)   traffic, registers away from reset, hysteresis
                                 4, then every unit clock closed before a reset
                                 of 16 to 31 cycles; the clocks run from R3, the
                                 ports are quiet from R4, and every register is
                                 at its reset value afterwards
reset_minimum_length             a reset of exactly 16 cycles in traffic; the
                                 register write in the first cycle after, every
                                 register at its reset value, then 40 requests
reset_page_groups_open (two      reset with three or more page-request groups
seeds)                           open; a response for the last group, offered
                                 in the first cycle after reset, is taken by the
                                 second cycle, dropped and counted
                                 (EVENT_STATUS[5] alone), no page request
                                 follows, every register is at its reset value,
                                 and six faulting requests then complete
commands_in_flight_1024          1,024 commands in flight, never more
request_over_1024_commands       one request of 1,025 commands
concurrent_large_requests        32 concurrent 256 KiB requests
ring_weights, ring_credit_limits weighted shares within one batch per round,
                                 and credit limits
doorbell_coalescing              one outstanding doorbell per queue, the last
                                 carrying the latest index
stale_and_duplicate_cqes         stale and duplicate entries dropped and counted
cqe_before_data_acknowledged     a completion entry before the data's B
master_stall_no_discard          a stalled master discards nothing
admin_mailbox,                   the mailbox round trip, and an Abort sent to a
mailbox_abort_live_command       live command through it
fetch_batches                    descriptor reads within a 512-byte line, the
                                 tail and the credit, at most four outstanding
                                 over both rings
fetch_stops_on_disable           no descriptor read once CTRL.enable or the
                                 ring's enable is clear, and a record for every
                                 descriptor already read
record_fault_invalid_descriptor  both builds: RECORD_FAULT for an invalid
                                 descriptor whose record page is absent or
                                 answered with an error
cpl_align_first                  CPL_ALIGN ahead of every detail code, with no
                                 slot taken; the slot of a CPL_FAULT freed
sq_depth_and_stale_sqhd          an SQ of depth 4 holds three entries, and the
                                 SQHD of a stale entry frees space
cq_phase_mismatch_ignored        an entry with the wrong phase at the CQ head is
                                 not consumed
doorbell_last_tail_wins          the last ring doorbell value decides the tail
ring_order_one_drive             two rings' commands each reach one drive's SQ
                                 once, in any order, with the count placed ahead
                                 of an earlier request of their ring reported
data_after_cqe_refused           data written after the completion entry lands
                                 before the record or is refused and counted;
                                 an AW 9 cycles after the entry's last beat is
                                 refused when nothing else is queued
same_address_writes_ordered      three writes to the same bytes each reach
                                 memory once, in any order, and memory holds
                                 one of them
inbound_window_and_queue_rules   data window and queue rows of the inbound rules
                                 that inbound_refused_accesses leaves out
prp_list_whole_slot              all 32 entries of the PRP list slot of commands
                                 of one, two, three and six pages
page_request_others_go_on        a request behind one waiting for a page
                                 response completes first
page_request_waiters_fill        48 requests wait on page responses held for
                                 50,000 cycles, 32 groups outstanding and the
                                 rest queued, while 80 requests to all eight
                                 drives complete before the first response
throughput_warm, throughput_cold the throughput targets below
================================ ================================================

Replay
~~~~~~

================================ ================================================
Test                             Stimulus and checks
================================ ================================================
replay_data_write_error          an error B on one data write; that command
                                 alone is submitted twice, REPLAY_COUNT reads 1,
                                 EVENT_STATUS[3] is set and the request succeeds
replay_retryable_status          statuses with DNR clear (one with no data
                                 written) are replayed once; a status with DNR
                                 set is not, and ends the request DRIVE_ERROR
replay_aborted_command           a hung command, and one that completes cleanly
                                 after its Abort, are each replayed once; one
                                 Abort per drive, TIMEOUT_COUNT 2, none contained
replay_limit_exhausted           REPLAY_LIMIT 2; a retryable status, refused
                                 writes and a hang are each submitted three
                                 times and end DRIVE_ERROR, REPLAY_EXHAUSTED and
                                 TIMEOUT; a healthy request is not replayed
replay_limit_zero                both builds: REPLAY_LIMIT 0; the same causes
                                 end their requests with their own status and
                                 no replay, and REPLAY_COUNT reads 1, for the
                                 command marked by the refused write alone
replay_whole_drive               every command of drive 2 (48 requests) fails
                                 once, the entries released together; each is
                                 submitted exactly twice while four drives run
replay_not_present_inbound       a page unmapped and invalidated after
                                 pre-translation; its command is replayed once
                                 after exactly one page request
replay_staging_timeout           a page invalidated about 450 cycles before its
                                 data, with 1,000-cycle translations; the
                                 command is replayed once, REPLAY_COUNT reads 1
replay_translation_fails         one page answered unsupported request and one
                                 unmapped, each invalidated after
                                 pre-translation; the marked commands are not
                                 submitted again and end TRANSLATION_FAULT, one
                                 page request (failed) for the unmapped page,
                                 REPLAY_COUNT reads 2
================================ ================================================

Recovery
~~~~~~~~

===================================== ===========================================
Test                                  Stimulus and checks
===================================== ===========================================
timeout_window                        TIMEOUT 6,000 and a hung command;
                                      TIMEOUT_COUNT rises no earlier than TIMEOUT
                                      after the descriptor read and by TIMEOUT
                                      plus 1,108 after the fetch; one Abort; a
                                      late entry inside TIMEOUT and a drive with
                                      TIMEOUT 0 are not aborted; a second answer
                                      to the Abort counts in STALE_CQE_COUNT
abort_limit                           Abort Command Limits 1 and 7, Aborts
                                      answered after 2,500 cycles; at most 2 and 4
                                      outstanding, all 14 commands aborted and
                                      replayed once, none contained
hung_drive_100_commands               100 commands hang and the drive stops; 1 to
                                      4 Aborts placed, then containment, CONTAINED,
                                      CTRL and EVENT_STATUS[7]; all 100 end
                                      DRIVE_CONTAINED, 40 requests on two other
                                      drives complete, and a new descriptor ends
                                      DRIVE_CONTAINED without an SQ doorbell
contained_drive_refused_and_reenabled SQ depth 8, Aborts answered but commands
                                      never completed; 12 short requests and one
                                      of 40 commands, most of them waiting for SQ
                                      space, end DRIVE_CONTAINED; data, CQ,
                                      SQ and reused-tag accesses from the drive
                                      are refused and counted exactly; after reset
                                      and disable CONTAINED clears and the drive
                                      completes new requests; a SUBMIT to it
                                      while contained ends at once with no admin
                                      SQ doorbell
prp_list_of_aborted_and_freed_tag     while aborted the PRP list is served and
                                      data is answered OKAY; once freed both are
                                      refused, REJECT_COUNT grows by 2
contained_page_response_waiter        a request of drive 5 waits for a page
                                      response due 10,000 cycles after its page
                                      request while the drive is contained; it
                                      ends DRIVE_CONTAINED, unsubmitted, after
                                      the response
reset_mid_recovery                    reset with Aborts outstanding, a drive
                                      contained and replays under way; a doorbell
                                      in the first cycle after reset is kept and
                                      the counters read zero
random_recovery (two seeds)           160 requests on six drives with retryable
                                      and final statuses, hangs, late entries and
                                      refused writes; records among the allowed,
                                      no replay after a DNR status
disabled_drive_abort_and_mailbox      drive 3 never answers its Aborts and is
                                      disabled between the finding of two of its
                                      four hung commands and the other two; its
                                      mailbox command ends (busy and done clear),
                                      mailbox commands of drives 1 and 5 finish
                                      within 3,000 cycles, drive 6's Abort comes
                                      within TIMEOUT + 1,100 of its fetch plus
                                      500, drive 3 is contained, its requests end
                                      DRIVE_CONTAINED, and once enabled again it
                                      fetches no dropped Abort; both builds
timeout_bound_events_stalled          60 hung commands on three drives, TIMEOUT
                                      6,000, found while m_mem and m_up refuse
                                      writes with inbound data filling staging,
                                      while the drives hold s_axi B and R, and
                                      while a register read response is held;
                                      TIMEOUT_COUNT read back to back never lags
                                      the commands placed more than TIMEOUT +
                                      1,100 cycles before, each placement bounded
                                      by the first SQ doorbell that covers it
containment_same_cycle_sweep          drive 2 answers its Abort without ending
                                      the command, six drives never answer, their
                                      TIMEOUTs set from calibration phases so
                                      that all meet their conditions within a
                                      few dozen cycles, over 32 phases that move
                                      drive 2's tag by one; every CONTAINED bit,
                                      CTRL, EVENT_STATUS[7] for each new bit and
                                      every request DRIVE_CONTAINED. A phase in
                                      which the recovery checker sees two drives
                                      meet their conditions in one cycle is run
                                      again with one CONTAINED read at each cycle
                                      from 4 before to 12 after that cycle; their
                                      bits must rise in cycles of their own,
                                      lowest drive first, and some phase must
                                      meet
abort_at_fence_completion_sweep       a one-burst command with its B held and its
                                      entry sent by the test, REPLAY_LIMIT 0; the
                                      entry sent at each cycle across the finding,
                                      then the B released at each cycle from 4
                                      before to 40 after that entry; not found
                                      gives SUCCESS, and a found command TIMEOUT
                                      or SUCCESS, never SUCCESS at a later
                                      release than a TIMEOUT; a release in which
                                      the completion checker sees the abort meet
                                      the command's fence completion must end
                                      TIMEOUT
stale_cqe_after_containment           drive 4 contained through an unanswered
                                      Abort while another command's data B is
                                      held and its entry ends a burst of 32, sent
                                      at each cycle from 12 before the containment;
                                      the burst is refused or its entries counted,
                                      31 or 32 stale, never a duplicate; then the
                                      same bursts with W held until 100 cycles
                                      after the containment, where a burst taken
                                      before it counts 31 stale
containment_release_at_last_end       drive 2, TIMEOUT 1,500, hangs six requests
                                      and never answers its Aborts; all end
                                      DRIVE_CONTAINED, the drive is reset and
                                      disabled right after the last record, and
                                      CONTAINED polled back to back must read
                                      clear from 1,100 cycles after the disable's
                                      B; enabled again, four new requests
                                      complete SUCCESS through the drive
containment_release_after_idle        drives 2 to 5 contained together and idle
                                      for 5,000 cycles, then disabled 256 cycles
                                      apart; each CONTAINED bit read once 1,100
                                      cycles after its own disable must be clear,
                                      then all four drives complete new requests
containment_release_aborts_answered   as containment_release_at_last_end, with
                                      the Aborts answered and the aborted
                                      commands never completed
containment_reenable_past_bound       CTRL[0] written 1 again 1,104 cycles after
                                      the disable without reading CONTAINED; no
                                      later read may see the bit set, and new
                                      requests complete SUCCESS
containment_reenable_early            CTRL[0] written 1 again 300 cycles after
                                      the disable and a request posted at once;
                                      the bit must still read clear from 1,100
                                      cycles after the disable, the request must
                                      end DRIVE_CONTAINED without an SQ entry if a
                                      read after its record sees the bit set, and
                                      new requests then complete SUCCESS
contained_drive_skips_checks          drive 2 contained and still enabled; six
                                      descriptors that pass DRIVE (one valid, and
                                      one each failing NSID twice, PASID, DST_ALIGN
                                      and LENGTH) end DRIVE_CONTAINED with detail
                                      zero and no SQ entry, and RESERVED and OPCODE
                                      still end INVALID with their detail; the
                                      reference model is told of the bit
contained_aborts_hold_stop            drive 2 contained with its Aborts unanswered
                                      and the other drives idle; a stop is denied
                                      twice, 2,000 cycles apart, with no input
                                      valid offered, and accepted once the bit has
                                      cleared after the disable
mailbox_contained_reenabled           drives 2 and 5 only; drive 2, TIMEOUT 1,200
                                      to 2,000, hangs six requests with its
                                      Aborts ignored or answered and is
                                      contained, then reset and disabled at t and
                                      enabled again at eight points from t + 43
                                      to t + 366 while CONTAINED[2] reads one; a
                                      SUBMIT then (t + 97 to t + 420, one at
                                      t + 288) must read busy and done clear at
                                      its first STATUS read, every STATUS read
                                      until the bit clears must be zero, and no
                                      admin SQ doorbell or admin SQ read may
                                      reach the drive until 500 cycles after the
                                      release; the next SUBMIT is fetched once
                                      with CID 0x8000, completes with done and
                                      CQE0..CQE3 equal to the drive's entry, and
                                      a READ on the drive ends SUCCESS with its
                                      data
mailbox_ended_by_containment          TIMEOUT 1,200 and 2,000; drive 2 hangs four
                                      requests and fetches a mailbox command it
                                      never answers, while drive 5 holds its own
                                      mailbox command unfetched; CONTAINED and
                                      drive 2's STATUS read in turn must show
                                      busy before the rise and busy and done
                                      clear from two cycles after the first read
                                      that sees the bit, with no disable; drive
                                      5 stays busy, then completes with its CQE,
                                      and drive 2's mailbox works after the
                                      release
mailbox_contained_never_disabled      drive 2 contained and left enabled; three
                                      SUBMITs 300 cycles apart each read busy and
                                      done clear at the first STATUS read, and in
                                      3,000 more cycles no admin SQ doorbell or
                                      read reaches the drive; after the disable
                                      and release the first SUBMIT is the only
                                      admin entry fetched
contained_page_wait_reenabled         drives 2 and 5; drive 2, TIMEOUT 1,200 to
                                      2,000, Abort Command Limit 0, hangs four
                                      requests and ignores their Aborts, then one
                                      to three one-page requests wait for page
                                      responses that the agent holds; after the
                                      rise the drive is reset, disabled (the bit
                                      must clear within 1,100 cycles) and enabled
                                      again, and the responses come 10 to 400
                                      cycles later in four cases; each waiting
                                      request must complete DRIVE_CONTAINED once,
                                      after its response, with no command and no
                                      fetch by drive 2, and four fresh requests
                                      to drive 2 then end SUCCESS with their data
contained_page_wait_disabled          as above with the drive left disabled until
                                      the answers; the I/O SQ tail of drive 2
                                      must stay at zero
contained_translation_wait_reenabled  as contained_page_wait_reenabled, with the
                                      destination page's translation completion
                                      held instead of a page response
contained_translation_wait_disabled   as above with the drive left disabled
contained_replay_wait                 a write to a page removed after the fetch
                                      marks the command for replay, and the
                                      replay's page response is held over the
                                      containment; the bit must read one until
                                      the response (1,500 to 4,000 cycles after
                                      the disable) and clear within 1,100 cycles
                                      of it, and the request ends DRIVE_CONTAINED
                                      with no second submission
contained_segment_wait                a list whose next segment page is absent,
                                      its page response held over the
                                      containment and the release, with the drive
                                      enabled again and left disabled; the
                                      request ends DRIVE_CONTAINED, nothing is
                                      sent, and EVENT_STATUS[5] stays clear
===================================== ===========================================

The three sweep tests run phases of their own after a reset each, with drive,
memory and agent timing made fixed, so that a phase run again repeats every
handshake in the same cycle. A calibration phase measures the cycle of the
event to meet, and each later phase moves one stimulus by one cycle. Each test
checks that its phases repeat the calibration where they should.

The recovery and completion checkers give two of these tests the cycle that
the ports do not show. ``containment_same_cycle_sweep`` reads which drives meet
a containment condition in a cycle, and ``abort_at_fence_completion_sweep``
reads whether an abort reaches the completion engine in the cycle its command
becomes done. Each test judges only what it reads at the ports in those
phases.

These tests were run with ``dv/run_top.sh`` on coverage builds of the design of
commit ``5c164e0``, which added them, and on copies of the design before each
fix (the RTL of the parent of
the fixing commit, 8546311 for the recovery unit and df4e6c0 for the
completion engine, with the probe of the current checkers added). On the
design of ``5c164e0`` ``containment_same_cycle_sweep`` met in five phases, each with
the lower drive's CONTAINED bit one cycle before the other's, and on the design
before the fix it failed with drives 2 and 5 rising in the same cycle.
``timeout_bound_events_stalled``, ``abort_at_fence_completion_sweep`` and
``stale_cqe_after_containment`` passed on both designs, for the reasons given
under Known gaps. Later commits registered the reset at the block's port and at
every unit and changed the ATC, the inbound router's staging and the submission
engine, and these comparisons were not repeated on them.

The five containment release tests were run with ``dv/run_top.sh`` in both
builds on the design of ``26f7173``, before the per-drive release of
``c8996b7``, and on the merge ``cf8d3cf`` that holds it. Before it, every
release came between 1,232 and 2,000 cycles after the disable, the four drives
of ``containment_release_after_idle`` all cleared in the same cycle, and a
drive enabled again 300 or 1,104 cycles after the disable was still contained
10,000 cycles after it. On ``cf8d3cf`` all ten runs passed. The polling tests
first read the bit clear 1,029 cycles after the disable, and the request posted
at the early re-enable ended DRIVE_CONTAINED without an SQ entry.

The three mailbox tests of a contained drive were run with ``dv/run_top.sh`` in
both builds on the design of ``9811803``, before the mailbox of a contained
drive was ended, and on ``750e4e9``, which ends it. On ``9811803`` all six runs
failed, with STATUS read busy three cycles after the SUBMIT or after the rise of
CONTAINED[2]. The failure of ``mailbox_contained_reenabled`` also showed that
an admin SQ doorbell reached the drive enabled again, that the drive's read of
its admin SQ was refused, and that busy stayed set past the release. A copy of
the tests that went on past a failure showed the same at all eight points and
for a SUBMIT to the drive never disabled. On ``750e4e9`` all six runs passed,
and so did ``contained_drive_refused_and_reenabled`` once its mailbox check was
changed from busy until the disable to the SUBMIT ending at once. All of them
passed on ``b09c4b4``, which also keeps the entry of such a SUBMIT from leaving
the registers, in ``make test`` of the CI run of commit 7481c3e.

The six tests of waiting parts were run with ``dv/run_top.sh`` in both builds
on the design of ``74c527d``, before the splitter kept a cancelled request
ended after the release, and on ``43e084f``, which keeps it, where all twelve
runs passed. They passed again in ``make test`` of the CI runs of commits
fdaadda and 7306b80. On ``74c527d`` every
one failed but ``contained_replay_wait``. A request answered after the release
completed SUCCESS with a command fetched by the drive enabled again, and with
the drive left disabled it had no record 8,000 cycles after its answer. Each
test stops at its first failing case, so only the first case of each was seen
failing. ``contained_replay_wait`` passed on both designs, because a pending
replay keeps its tag live and the release waits for it. It guards that rule
and does not show the repair. For a held translation the record must follow
the completion. For the list case the order of record and response is logged
only, and EVENT_STATUS[5] staying clear shows that the group was still open
when the response came.

A STATUS read on the register port is answered no earlier than three cycles
after the SUBMIT or the CONTAINED read that it follows, so these tests show
that the command has ended by then. They cannot tell an end two cycles after
the SUBMIT or the rise from an end three cycles after it.

Invalidation
~~~~~~~~~~~~

Every invalidation test checks the bound and the retired frames described under
Translation agent, and each request's record and data as the scoreboard
predicts them at either frame of a moved page.

================================ ================================================
Test                             Stimulus and checks
================================ ================================================
inv_latency_random (five         90 requests in two PASIDs while the agent
seeds)                           invalidates ranges, whole PASIDs and everything
                                 at random, moving the page in 45%; a chain of
                                 requests for one page that outlasts the
                                 256-cycle staging limit holds no more than two
                                 requests plus two for each invalidation open
                                 during it, and no command is replayed without
                                 a staging timeout. Staging timeouts
                                 (REPLAY_COUNT, since every page stays mapped)
                                 are reported, not failed, and are printed with
                                 the replays and re-sends as a figure
inv_remap_in_flight              every destination page of 24 requests moved
                                 once while its commands are in flight
inv_32_in_flight                 31 single pages and one 64 KiB sweep, then 32
                                 single pages, with completions held so that 32
                                 itags are outstanding at once under traffic
inv_hit_pipeline_sweep           a 4 KiB page moved 0 to 20 cycles after the AW
                                 of the first data burst to it, one offset per
                                 request
inv_record_page                  the record pages of four requests moved with
                                 their commands in flight; each record is
                                 written once at the new frame, never the old
inv_refill_race                  a page moved and its 64 KiB range invalidated
                                 from 6 cycles before to 5 cycles after its
                                 translation completion is offered
inv_long_b_latency               m_mem answers writes after 3,000 cycles while
                                 18 pages no request uses are moved, six at a
                                 time
inv_staging_timeout              a page invalidated at its command's fetch, its
                                 translation held past the staging limit; the
                                 command is replayed and the request succeeds
inv_cqe_while_staged             the same with the translation held 150 cycles;
                                 the completion entry comes before the last data
                                 B, and nothing is replayed
inv_progress_stalled             m_mem refuses writes for 6,000 cycles while 32
                                 pages are moved; translations complete during
                                 the stall, and 32 later moves complete with
                                 m_mem refusing writes and no write in flight
inv_reset_outstanding            reset with invalidations outstanding; one
                                 offered in the first cycle after reset is
                                 accepted by the next cycle
throughput_invalidate            throughput_cold with one page in sixteen moved
                                 at its first burst and REPLAY_LIMIT 15; every
                                 request succeeds, every move completes, and
                                 GB/s, replays and the most pages moved in one
                                 request are printed
inv_kinds_clear                  a cached page moved by the agent without an
                                 invalidation, then covered by a range in every
                                 PASID, a whole PASID, a 4 KiB range elsewhere in
                                 a 2 MiB page, or a global clear; the next
                                 request lands at the new frame only
inv_clear_exact                  from an empty ATC, at most eight 4 KiB pages and
                                 their record pages cached by one READ each, every
                                 one requested after the global clear, then one
                                 invalidation alone (64 KiB in either half of its
                                 128 KiB block, the upper one with a page of the
                                 other PASID inside, also with the same drive;
                                 8 KiB; 2 MiB; 1 GiB; 64 KiB in every PASID; one
                                 page by probes; whole PASID); a second READ per
                                 page from another drive makes a request for every
                                 page inside the range and none outside, and the
                                 counts are printed
inv_clear_shared_sweep           five cases from an empty ATC with at most eight
                                 translations, each requested before the clear:
                                 sweep ranges accepted four cycles apart while the
                                 first is open (two 64 KiB ranges 256 KiB apart in
                                 one PASID, two PASIDs, every PASID; 64 KiB, 8 KiB
                                 and an every-PASID 4 KiB range; a chain whose
                                 third range comes after the first completed and
                                 while the second is open); read again from
                                 another drive, pages inside a range are
                                 requested and pages outside the smallest aligned
                                 range holding the case's ranges are not; with two
                                 ranges the pages between them are all requested
                                 or none, and the cases that shared a sweep are
                                 printed; a set-up whose timing is not reached
                                 fails as needing new timing
inv_clear_probe_neighbours       60 rounds in random 2 MiB-aligned regions, each
                                 from an empty ATC with every page requested
                                 before the probe: a 4 KiB range with
                                 ``pasid_valid`` 1 on a target cached with three to
                                 five others (the pages beside it, pages of its
                                 64 KiB and 2 MiB blocks, the same address in
                                 another PASID); the target is requested again and
                                 no other page or record page is; every fourth
                                 round maps the target in a 64 KiB or 2 MiB page
atc_split_sweep_random           read-write build, five 2 MiB pages each split
                                 into 4 KiB pages while READ commands on four
                                 drives hold it, then swept by 2 MiB ranges,
                                 ranges in every PASID, whole PASIDs and global
                                 clears that keep joining, with 64 KiB and
                                 4 KiB ranges and moved pages among them, while
                                 up to eight requests write one 4 KiB page of
                                 each in slices under quick or slow
                                 translations; no assertion fires, every record
                                 and byte as predicted, REPLAY_LIMIT 15
================================ ================================================

``atc_split_sweep_random`` is listed with seeds 2005 and 2120, found by running
seeds 2000 to 2292 on the design of ``26f7173``. Five of them (2005, 2120,
2217, 2231 and 2247) fired the ATC checker's assertion that a fill overwrote a
way waiting for its re-request, and all five passed on ``cf8d3cf``, which holds
a fill behind a clear of its set (``e129ad1``). Seeds 2189 and 2282 ended one
request REPLAY_EXHAUSTED after 16 issues of its command on ``26f7173`` and
passed on ``cf8d3cf``. The test predicts SUCCESS for every request, although
sweeps that keep clearing a page could legally exhaust REPLAY_LIMIT 15, so a
new seed that ends REPLAY_EXHAUSTED must be examined before it is called a
design failure.

A request counts as sent again when it follows the completion of the previous
request for the same page within 16 cycles, and a chain is a request with the
re-sends that follow it. An invalidation covers it when its PASID matches and
its range overlaps the page's 2 MiB region. Every global invalidation and every
invalidation that the sweep applies (a whole PASID, a range above 4 KiB or a
range with ``pasid_valid`` 0) that is open during the chain is counted as
covering too, because a global invalidation covers every page and invalidations
that share a sweep cover their merged range (Invalidation rules, rule 3). A held entry that an invalidation cleared is
requested again once no clear is under way (Translation), which can be after that
invalidation completed, so a covering invalidation that completed since the
page's previous chain allows one more request. Because the agent answers within
90 cycles, a chain longer than the staging limit holds at least two re-sends.

An earlier form of the check did not count a 4 KiB range with ``pasid_valid`` 0
as a sweep, so it could count fewer covering invalidations than the
specification. In the run of seed 1003 on ``d0f8bf9`` (Soak runs, Results) it
counted none where the specification counts one. Seeds 40, 140, 1003, 1006,
1010 and 2028 pass with the corrected count on commit ``b497b94``.

A write whose SRAM lookup comes before the install of its page's completion, and
which reaches the miss table after that completion was accepted, makes a new
request for the page (Translation). The ports do not tell such a request from a
re-send, and the bound of two requests plus two per covering invalidation
allows for it. In seed 40, page 0x7f0001003000 of PASID 17 was requested four
times: two requests came from writes that raced an install, and one was the
re-send after the one covering probe. This was seen in a copy of the miss table
with display statements. Every install of the page took a way, so no set full
of held ways was involved. With the earlier rule, which marks a request stale at
each of a sweep's three sets, applied to a copy of the RTL, the check failed in
seed 140 (five requests with one covering invalidation) and passed in seed 40,
which had eight staging timeouts and chains of up to 414 cycles. The ATC unit
test ``install_race`` shows the race, and ``sweep_resend`` checks the marking
rule. A miss that finds its request already completed does not take the
completed translation. These runs used ``dv/run_top.sh`` on the read-only build,
and the commit was not recorded (the figures were first given with commit
``b7dccdc``).

Inbound misses are keyed at 4 KiB (ATC, Miss table), so after a 2 MiB page is
invalidated every 4 KiB page written before the new completion arrives makes a
request of its own. With the same runs, the earlier keying and the 4 KiB keying
gave these figures:

=========== ======================== ============= ============
Seed        Keying                   Translation   REPLAY_COUNT
                                     requests
=========== ======================== ============= ============
40          before                   3,203         8
40          4 KiB                    3,641         1
140         before                   3,695         5
140         4 KiB                    4,073         1
=========== ======================== ============= ============

Page sizes
~~~~~~~~~~

Both tests use 100-cycle translations, keep every byte at its frame when the
page size changes, and invalidate the page's 2 MiB region before the first data
write. The expected number of translation requests follows from the page
layout.

================================ ================================================
Test                             Stimulus and checks
================================ ================================================
atc_remap_4k_to_2m               eight 4 KiB pages pre-translated and held
                                 (eight requests), then made one 2 MiB page; the
                                 invalidation requests each held page again
                                 (eight requests, each answered with the 2 MiB
                                 page) and the writes, which come after the
                                 answers, make none. No replay, data and records
                                 as predicted, every completion for the page of
                                 size 2 MiB
atc_remap_2m_to_4k               two commands pre-translated on a 2 MiB page,
                                 which is then split into 4 KiB pages; one
                                 request for the held entry's first page, one
                                 for each of the 24 pages written and a second
                                 for a page only after its first completion (a
                                 write that raced the caching), no replay, data
                                 and records as predicted
================================ ================================================

Page requests
~~~~~~~~~~~~~

================================ ================================================
Test                             Stimulus and checks
================================ ================================================
prq_success, prq_invalid_request page 3 of 8 absent, answered with code 0, 1 or
prq_response_failure             15 after 600 cycles; one group, SUCCESS or
                                 TRANSLATION_FAULT after the three commands
                                 before it
prq_late_response                code 0 after 60,000 cycles
prq_timeout                      no response, PRG_TIMEOUT 3,000;
                                 TRANSLATION_FAULT, PRG_TIMEOUT_COUNT 1 and
                                 EVENT_STATUS[4]
prq_credits_one                  PRG_CREDITS 1 with 12 faulting requests; never
                                 more than one group outstanding
prq_credits_above_32             PRG_CREDITS 40 with 40 absent pages and
                                 4,000-cycle responses; more than 16 groups
                                 outstanding at once, never more than 32
prq_credits_zero                 PRG_CREDITS 0; no page request, each absent page
                                 fails at once
prq_stale_response               a response after PRG_TIMEOUT and one for no
                                 group each set EVENT_STATUS[5]
prq_timeout_window               PRG_CREDITS 1 and PRG_TIMEOUT 1,500;
                                 PRG_TIMEOUT_COUNT reads 0 before PRG_TIMEOUT
                                 and 1 after PRG_TIMEOUT plus 64, the next group
                                 goes out in the freed slot and its response
                                 100 cycles before its timeout is taken
cpl_va_translation_error         cpl_va answered unsupported request or
                                 completer abort; CPL_FAULT, HEAD past the
                                 descriptor, no record and no page request
prq_failure_mid_command          page 9 of 16 fails after 2,500 cycles; the
                                 drive keeps writing while the group is open
prq_cpl_va                       cpl_va absent, granted (record written) and
                                 refused (ring halts with CPL_FAULT)
prq_permission_upgrade           a read-only page made writable in place by one
                                 page request
atc_permission_miss              read-write build: a WRITE's source page cached
                                 read-only, then made writable by the agent
                                 without an invalidation; a READ into it makes
                                 one translation request with no_write clear and
                                 no page request, and a second READ none
prq_random                       70 requests with absent pages answered late,
                                 failed or never, and random invalidations
prq_backpressure                 16 requests with one absent page each while the
                                 agent takes ats_prq on one cycle in four; one
                                 group per request, every record and its data
                                 as predicted
record_page_request_success      both builds: a 2 KiB READ whose record page is
                                 paged out and invalidated while the drive holds
                                 the command; one page request (read 1, write 1)
                                 when the record is due, answered with success
                                 after 50 cycles, and the record written once at
                                 the new frame and never at the old one
record_page_request_failure      both builds: the same page request answered
                                 with code 15; STATUS 0x0401 (RECORD_FAULT), the
                                 IRQ_STATUS bit, the slot freed and no record
record_page_request_timeout      both builds: no response and PRG_TIMEOUT 3,000;
                                 RECORD_FAULT after the group times out and
                                 PRG_TIMEOUT_COUNT 1
record_page_invalid_granted,     both builds: a descriptor that fails NSID with
record_page_invalid_refused      its record page not mapped; one page request
                                 when the record is due, then the INVALID record
                                 at the granted frame, or RECORD_FAULT after a
                                 response with code 1
record_page_request_others       both builds: the response comes 8,000 cycles
                                 after the page request, and eight requests on
                                 two other rings posted once it is out all
                                 write their records before it
record_page_granted_read_only    both builds: as record_page_request_success,
                                 with the first response mapping the page read
                                 only at a host frame; a second page request
                                 (read 1, write 1) follows, its response maps
                                 the page writable at an HBM frame, and the
                                 record is written there once, with no halt
================================ ================================================

Power
~~~~~

The power tests drive the Q-channel from a probe model and read the clock
enables from the bound power monitor. Stopped cycles are clocked by the test
itself, with every model driven and sampled in the environment's order.

================================ ================================================
Test                             Stimulus and checks
================================ ================================================
power_idle_gating                traffic, then 2,000 idle cycles; at least 95%
                                 of the flop bits of the unit synthesis table
                                 behind a closed gate
power_wake                       inbound writes at a closed inbound clock and
                                 while stopped; AW accepted within 16 cycles of
                                 AWVALID or of the rise of qreqn
power_idle_after_bring_up        a stop asked for once the tables are cleared
                                 after bring-up, with no request made, is
                                 accepted; after 2,000 idle cycles every clock
                                 is closed and ``qactive`` low, and requests
                                 then complete
power_wake_translation           hysteresis 4 and 1,500-cycle translations;
                                 a translation completion is offered alone with
                                 the ATC clock gate closed, and each request
                                 ends as predicted (known failure)
power_qchannel                   accept in the cycle after qreqn falls at an idle
                                 bridge, every clock closed; deny under traffic,
                                 which goes on; accept once it has drained
power_qchannel_race              a doorbell, an inbound write and an
                                 invalidation offered 1 cycle before to 2 after
                                 qreqn falls; deny exactly when the valid comes
                                 no later than the fall
power_atc_retained,              warm pages across a stop; no new translation
power_atc_flushed                requests with POWER_POLICY[0] clear, new ones
                                 with it set
power_policy_register            fields, reset value, partial write refused; the
                                 register clock closes within hysteresis plus 16
                                 cycles of a read
power_reset_quiesced             reset while stopped; run state and accesses in
                                 the first cycle after reset and after a wake
power_random_traffic (two        80 random requests, hysteresis 4; every wake
seeds), power_random_quiesce     within 16 cycles; random stops, both accepted
                                 and denied, accepted only with nothing in flight
power_busy_after_reset           stops asked at five points from 1 to 2,000
                                 cycles after reset, while the bridge fills its
                                 free lists and clears its pin counts, are
                                 denied, and ``qactive`` stays high; a stop
                                 2,348 cycles after reset at an idle bridge is
                                 accepted
power_pending_descriptors        both builds: four descriptors behind the tail
                                 of ring 3 with its enable clear, CTRL.enable
                                 clear, CREDIT zero, and the ring halted by
                                 CPL_ALIGN; each time a stop at the otherwise
                                 idle bridge is accepted, and the descriptors
                                 complete once the ring may fetch again
power_wake_ports                 three rounds of one offer at each wake port
                                 (an ID read, a refused inbound write, an
                                 invalidation, a completion for no request and a
                                 page response for no group) at a fully gated
                                 bridge and while stopped; each taken within 16
                                 cycles of its valid or of the rise of qreqn,
                                 with the worst per port printed as a figure
power_wake_random                36 random requests on four rings, hysteresis 4,
                                 with register reads, refused writes and stops
                                 between them; every wake within 16 cycles
power_qreqn_early_rise           qreqn raised 1 to 9 cycles after its fall, with
                                 and without the flush; run state from the cycle
                                 after the rise, no stop or deny shown after it,
                                 and a register read, traffic and a normal stop
                                 afterwards. Assertions are off from the cycle
                                 before the rise to the one after it, because
                                 the bound checkers flag the early rise itself
power_wake_second_cycle          one offer at each wake port with every clock
                                 running, at a fully gated bridge and while
                                 stopped; a gated port takes it as a running
                                 one does but never in the cycle of its valid,
                                 and a stopped one as a running one does from
                                 the rise of ``qacceptn``
================================ ================================================

The last four tests also check, in every cycle, the rules of registered wake
that the bound monitor cannot see. ``qactive`` and the clock enables are sampled
after the rising edge and again after the cycle's inputs are applied, and must
not differ. ``qactive`` must be high in the cycle after an input valid. No input
ready may be high, and no transfer taken, while the clock of the unit behind the
port was closed at the edge. The units are those of the Power section of the
specification (registers, inbound router, ATC for ``ats_tcpl``, ATS engine for
``ats_inv`` and ``ats_prgrsp``).

Because the clock-gate enables come from flops, a valid that finds the clock
behind its port gated waits one cycle for ready (Power). In
``power_random_traffic`` seed 309 no gate closed while requests were in
flight, where the earlier combinational enables closed three gates for about 1%
of the run. No inbound write met a closed clock in that test with either
design, so the 16-cycle wake bound is measured on gated clocks by
``power_wake`` alone. The commit of these runs was not recorded.

Write path
~~~~~~~~~~

The write-path tests run on the read-write build (``dv/tests/top/tests_rw.list``),
with a representative set of the READ tests beside them. The drive models execute
NVMe Write commands by reading the command's data window at its PRP addresses,
post a retryable Data Transfer Error when a beat comes back with an error, and
store what they read at their LBAs. A Read of those LBAs returns the stored
blocks, from the same store. The memory models serve one-beat source
reads with latency, jitter, reordering across IDs, R stalls and injected errors.
The scoreboard checks every source beat against the memory under the
translation of its time, and every block of a successful WRITE request on the
drive against the source.

The reset tests run on this build too, because its inbound port serves reads of
the aperture and its power manager has one more clock. Their traffic is READ
requests only, and a reset with source reads in flight is the case of
``write_reset_mid_transfer``.

================================== ================================================
Test                               Stimulus and checks
================================== ================================================
write_example,                     the example descriptor as a WRITE from HBM, from
write_example_host,                host memory and from a 2 MiB page
write_example_2m
write_read_only_requests           sources mapped with read permission only;
                                   translation requests with no_write set
write_read_mixed                   READ and WRITE requests interleaved on one
                                   drive, then across every drive
write_read_sizes_and_ids           source reads of 128, 256 and 512 bytes, with
                                   distinct IDs and with one ID for all
write_backpressure_s_axi_r,        the drive stalls R; memory and the link stall
write_backpressure_m_mem_r,        their R beats
write_backpressure_m_up_r
write_backpressure_m_up_ar         24 WRITE requests from host memory while m_up
                                   refuses AR on three cycles in five; every
                                   request ends as predicted
write_read_error                   one SLVERR and one DECERR beat; each command is
                                   replayed once and succeeds
write_read_error_limit             every issue of a command meets an error; the
                                   request fails once its replays are used up
write_inv_in_flight                a source page moved while its reads are in
                                   flight; the invalidation completes only after
                                   they return, and no read reaches the old frame
write_source_not_present           a source page removed after pre-translation;
                                   the command replays and its page request maps
                                   the page again
write_prq_source                   a source not present at pre-translation, mapped
                                   by a read-only page request, and one whose page
                                   request fails (TRANSLATION_FAULT)
write_source_write_only_page       a source page mapped with write permission
                                   only; its completion counts as not present,
                                   the page request asks for read alone, and the
                                   request succeeds once the agent maps the page
                                   readable at the same frame
write_source_translation_timeout   a source page invalidated after
                                   pre-translation, its next completion held to
                                   about 170 or 330 cycles after the drive's
                                   first read; only the second passes the
                                   256-cycle staging limit, fails its beats and
                                   replays the command
write_refused_reads                every row of the Source reads table that
                                   refuses, each SLVERR with zero data and one
                                   REJECT_COUNT, beside an allowed read
write_marked_command_reads         reads of a WRITE command whose two source
                                   pieces memory failed; one mark, the pieces
                                   counted in neither REJECT_COUNT nor
                                   EVENT_STATUS[2], then OKAY and zero data
                                   without a memory read, with the
                                   refusing rows still applied first; the drive
                                   stores zeros, so the command replays once and
                                   ends as predicted
write_window_write_refused         an inbound write to a WRITE command's window is
                                   refused and never lands
write_reset_mid_transfer (two      reset with source reads in flight, a read in the
seeds)                             first cycle after it, then a clean second phase
write_read_back_random (two        24 ranges of 1 to 48 blocks on six drives,
seeds)                             each written, read back into other buffers once
                                   the WRITE's record is seen, rewritten in part
                                   and read back again; the scoreboard checks
                                   every byte, and each byte read back is also
                                   compared with the source of its last WRITE
write_random (three seeds)         mixed traffic while the agent invalidates, moves
                                   and clears pages at random; every request ends
                                   as predicted
write_throughput                   eight drives read 4 KiB commands as 256-byte
                                   reads from warm HBM; the rate over a
                                   30,000-cycle window, with no target
write_hbm_reads_m_up_stalled       m_up refuses every read and an eighth drive
                                   keeps seven one-piece reads of a host source
                                   waiting for it, then seven drives whose
                                   commands were fetched before read HBM
                                   sources; every HBM piece of the reads
                                   accepted on s_axi up to 500 cycles before the
                                   end of a 2,000-cycle window is read on m_mem,
                                   with m_up ARVALID high to the end
write_hbm_reads_m_up_stalled_limit the same with eight host pieces waiting; once
                                   m_up takes reads again, every HBM piece
                                   accepted on s_axi is read within 500 cycles
                                   and every request ends as predicted; the HBM
                                   pieces read during the stall are printed
write_refused_read_only            read-only build: a WRITE descriptor completes
                                   INVALID with detail OPCODE and is never read
write_split_64k_4k                 eight rounds of a 48 KiB WRITE from a 64 KiB
                                   page that is split into sixteen 4 KiB pages
                                   while the drive holds the command, each at
                                   another slot of its own fresh 64 KiB block,
                                   with one invalidation of the 64 KiB range and
                                   translations answered after 150 to 180 and
                                   150 to 700 cycles in turn; the drive reads
                                   one beat at a time front to back in every
                                   fourth round and 1 to 4 beats at a time,
                                   front to back or in random order, in the
                                   others; every source read at memory must
                                   map back through the page table to the
                                   virtual address of a piece in flight, and
                                   each record is SUCCESS with the drive
                                   holding the source
write_split_2m_4k,                 the same in four rounds, for 64 KiB of a
write_split_2m_64k                 2 MiB page split into 4 KiB pages in host
                                   memory and into 64 KiB pages in HBM
write_split_other_tenant           the 64 KiB case beside a READ of another
                                   PASID on the same drive at the same window
                                   offset of another tag, whose pages sit at
                                   the frames a piece would read with the old
                                   page size applied; no source read maps back
                                   to them
================================== ================================================

The reorder buffer of the write path has its own testbench (``dv/unit/wrp_rob``),
written from its port description in its unit document, and its ordering properties are also proved in
``make formal``.

The staging timeout and a completion entry arriving while its data waits in
staging are forced at the top level by holding a page's translation after its
invalidation (replay_staging_timeout, inv_staging_timeout and
inv_cqe_while_staged). The inbound router's unit testbench covers both too.

Scatter-gather lists
~~~~~~~~~~~~~~~~~~~~

The reference model walks a request's list when the request is predicted. It
reads the descriptors from the memory models through the agent's page table,
so a test writes its lists before it posts the descriptor, and it asks the
memory models how each segment beat will be answered. The prediction holds the
commands and placements of every Data Block that is cut, the record, and the
segment beats that the walk may read, in list order. It also holds the walker
cases that the request reaches, which the scoreboard counts when the record
matches (below).

Lists are laid out by ``SglBuilder`` (``dv/tb/env/sgl_builder.h``) on 4 KiB
pages that hold nothing else. The builder chains segments with Segment
descriptors and, when asked, a Last Segment descriptor for the last link, places
segments at random 16-byte offsets within a beat, and scatters a transfer over
Data Blocks in shuffled address order on 4 KiB, 64 KiB or 2 MiB pages in HBM and
host memory, with Bit Buckets and zero-length descriptors between them.
``SglBench`` (``dv/tests/top/sgl_common.h``) brings up a bridge for such tests.

``ListMemory`` (``dv/tb/mem/list_memory.h``) takes every read of a list page on
either master and fails the test, naming the request, when the read is not
exactly one INCR beat of 128 bytes at an aligned address, is on the wrong port
for the local window, has ARUSER other than ``2'b10`` on ``m_up``, or is not the
next beat that a predicted walk may read. A walk may read its next beat only
after its previous beat has returned, and never past the beat that holds the
descriptor at which the request's length is reached. After a broken rule the
rest of that segment may still be read, because the specification only forbids
beats after the length. A beat can be answered with SLVERR or DECERR at any
frame of its page. Segment reads are counted against invalidations like source
reads, and a list page that the agent moves keeps its contents.

The drive models take PSDT 01 commands and move the data at the Data Block's
aperture addresses. A drive fails the test when it gets PSDT 01 with
FORMAT[24] clear or PSDT 0 with it set. When asked, a drive reads the PRP list
slot of the tag of each PSDT 01 command once, and fails the test unless the
read is answered SLVERR with zero data.

The rules of the specification that left a choice were decided as follows,
and the tests that depend on each are named.

* A zero-length Data Block is not translated, and every test gives it an
  LBA-aligned address, so whether such a block must be aligned is not tested.
* A zero-length Bit Bucket in a WRITE request breaks the rule that forbids Bit
  Buckets in WRITE requests (``sgl_write_rules``).
* After a translation fault of a data page, the walk may still reach a broken
  rule or the end of the list first, so the scoreboard accepts the status of
  either, and likewise DRIVE_ERROR from a command that failed before a list
  error.
* A segment page that cannot be translated ends the request with
  TRANSLATION_FAULT once its submitted commands are done (Translation), so the
  Data Blocks before its Segment descriptor may or may not be cut. The
  scoreboard accepts any of them submitted and requires their bytes only as
  far as they were accepted, and no block after the Segment descriptor.

================================ ================================================
Test                             Stimulus and checks
================================ ================================================
sgl_multi_segment (both builds)  a three-segment list by hand with Segment and
                                 Last Segment links, Data Blocks out of address
                                 order across 4 KiB, 64 KiB and 2 MiB pages in
                                 HBM and host memory, Bit Buckets, a zero-length
                                 block to an unmapped page, and blocks cut at a
                                 page and at 128 KiB; then six random lists.
                                 Every byte, every record and the beats read
sgl_write_multi_segment          the same as WRITE requests (read-write build),
                                 without Bit Buckets; the drive's blocks equal
                                 the Data Blocks' sources
sgl_mdts_cuts                    MDTS of 8 KiB cuts inside Data Blocks, beside a
                                 128 KiB cut and a Bit Bucket
sgl_no_data_block                lists of Bit Buckets only, of zero-length
                                 descriptors and Bit Buckets, and of three
                                 segments without a Data Block complete SUCCESS
                                 with no command; zero-length descriptors between
                                 Data Blocks are skipped
sgl_past_length                  lists that go on past the length with a broken
                                 descriptor in the same beat and in the next
                                 one, a Segment descriptor to an unmapped page,
                                 segments on a page without read permission and
                                 on one answered CA, a Last Segment's target
                                 that breaks a rule, and a last Data Block used
                                 in part; each ends SUCCESS and reads exactly
                                 its beats. The memory model's check is also
                                 fed a beat read too early and one past the
                                 length, and must report both
sgl_validation (both builds)     SGL_SEGMENT for a misaligned first segment and
                                 for one crossing 4 KiB, 256 descriptors ending
                                 at the page end accepted, bytes 18-19 and flag
                                 bit 2 RESERVED, the validation order around
                                 SGL_SEGMENT, no LENGTH check of dst_va with the
                                 flag, and a WRITE with a list (OPCODE in the
                                 read-only build)
sgl_rules_walk (both builds)     each rule of the list broken in a second
                                 segment in host memory whose reads take 2,500
                                 cycles: type, sub-type, Segment not last, a
                                 link inside a last segment, segment address,
                                 three segment lengths, a segment crossing
                                 4 KiB, Data Block address, Data Block length,
                                 Bit Bucket length, a block passing 2^64, and
                                 two short lists. Each ends INVALID with
                                 SGL_FORMAT or SGL_LENGTH after its first
                                 segment's commands drain; a command of the
                                 request was fetched before the beat with the
                                 error returned, and no later Data Block is
                                 written
sgl_write_rules                  a Bit Bucket of 512 and of 0 bytes in a WRITE
                                 request, a bad length and a short list, as
                                 above (read-write build)
sgl_segment_errors (both builds) SLVERR and DECERR on the first beat of a second
                                 segment and on a beat in its middle, a second
                                 segment page answered UR, CA and not present
                                 with a failing page request (SGL_ERROR or
                                 TRANSLATION_FAULT after the first segment's
                                 Data Blocks), a second segment mapped by its
                                 page request (SUCCESS), and a first segment
                                 answered DECERR or not present (no drive
                                 access); segment page requests have write 0.
                                 A Data Block on a page answered UR ends the
                                 request TRANSLATION_FAULT after the block
                                 before it, and the block after it is not
                                 written
sgl_segment_wait_others (both    a list whose second segment waits 6,000 cycles
builds)                          for its page response; seven requests without a
                                 list and seven with lists on other drives
                                 complete within 5,500 cycles of the page
                                 request, and the list after the response
sgl_drive_pointers (both         drives 0 to 3 with FORMAT[24]: requests of one,
builds)                          two and five pages without a list and lists of
                                 three Data Blocks on every drive, WRITEs in the
                                 read-write build; PSDT and DPTR of every SQE,
                                 one refused PRP list read per PSDT 01 command,
                                 REJECT_COUNT equal to them and EVENT_STATUS[2].
                                 Every list read is answered before its
                                 command's completion entry in the read-only
                                 build, and at least one per drive in the
                                 read-write build, where list reads return
                                 behind source reads
sgl_random (three seeds, both    80 requests, seven in ten with lists, READ and
builds)                          in the read-write build WRITE, on drives with
                                 and without FORMAT[24], with back-pressure on
                                 every port and the agent, random invalidations
                                 that move pages (list pages included),
                                 retryable completions, and one list in five
                                 broken, short, with a failing segment read or
                                 a segment page that is never mapped; every
                                 request ends as predicted
================================ ================================================

Walker cases
~~~~~~~~~~~~

The scoreboard counts the walker cases of every request whose record matched
and prints them at the end of a test as ``COVER sgl.<case> <count>`` lines,
with ``COVER sgl.pointer_sqe`` for the SQEs with an SGL data pointer that it
checked. A test also fails when a request it built does not reach the cases it
was built for. These points are counted by the testbench, not by the bound
checkers, so ``make coverage`` does not report them.

=================================== ============================= ==============
Case                                Counted when                  Tests
=================================== ============================= ==============
``data_block``, ``bit_bucket``      a Data Block or Bit Bucket is sgl_multi_segment
                                    used
``zero_length``                     a zero-length descriptor is   sgl_multi_segment,
                                    skipped                       sgl_no_data_block
``segment``, ``last_segment``,      a Segment or Last Segment     sgl_multi_segment
``three_segments``                  link is followed, three or
                                    more segments walked
``out_of_order``                    a Data Block below the one    sgl_multi_segment
                                    before it
``beat_offset``                     a segment that does not start sgl_multi_segment
                                    a beat
``partial_last``, ``past_length``   the last descriptor used in   sgl_past_length
                                    part, descriptors after it
``no_data_block``                   SUCCESS without a Data Block  sgl_no_data_block
``cut_page``, ``cut_128k``,         a command inside a Data Block sgl_multi_segment,
``cut_mdts``                        ends at a page, 128 KiB or    sgl_mdts_cuts
                                    MDTS
``rule_type``, ``rule_subtype``,    each rule of the list format  sgl_rules_walk,
``rule_segment_not_last``,          broken                        sgl_write_rules
``rule_in_last_segment``,
``rule_segment_align``,
``rule_segment_size``,
``rule_segment_cross``,
``rule_data_align``,
``rule_data_length``,
``rule_bucket_length``,
``rule_data_wrap``,
``rule_bucket_write``
``short_list``                      SGL_LENGTH                    sgl_rules_walk
``read_error``                      SGL_ERROR                     sgl_segment_errors
``segment_fault``                   a segment page fails to       sgl_segment_errors
                                    translate
``data_fault``                      a data page fails to          sgl_segment_errors
                                    translate in a walk
``first_segment``                   SGL_SEGMENT at validation     sgl_validation
``pointer_sqe``                     an SQE with PSDT 01           sgl_drive_pointers
=================================== ============================= ==============

Scatter-gather list scenarios
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests put the walker under slow list reads, faults, replays, reset, the
Q-channel and full load. Lists are laid out with the list builder on pages that
hold lists only, so every read of such a page is checked as a list read. The
tests with replays, faults or containment check outcomes with the outcome
tracker, and the others with the scoreboard. All of them run in the read-only
build, and ``sgl_late_beat_list_error``, ``sgl_replay_retryable_status`` and
``sgl_segment_invalidation_race`` in the read-write build too.

=================================== ================================================
Test                                Stimulus and checks
=================================== ================================================
sgl_late_beat_length,               all 32 walk places are taken, four per drive,
sgl_late_beat_list_error,           by walks of 16 list beats at 4,000 cycles a
sgl_late_beat_read_error            read on m_up. The 32nd walk, on drive 2, ends
                                    by its length, by a broken descriptor at the
                                    end of its first beat, or by an SLVERR on its
                                    second beat, and the next walk on drive 2
                                    waits for its place. The beats the ended walk
                                    does not use name decoy buffers of no request.
                                    The next walk must read its list only after
                                    every list read of the ended walk has
                                    returned, every holder must still be walking
                                    then, and every byte and record must be as
                                    predicted. Whether a read of the ended walk
                                    came back after its record is printed.
sgl_late_beat_containment           the same places, with drive 2 contained by an
                                    unanswered Abort while its four walks wait for
                                    list reads (4,000 cycles, jitter 600). The
                                    driver resets, disables and re-enables the
                                    drive and posts the next walk on it, which may
                                    read its list only after one of those reads
                                    has returned. The drive's requests end
                                    DRIVE_CONTAINED.
sgl_stalled_drive                   list and PRP requests on eight drives, ring d
                                    for drive d, at 2,000-cycle drive latency. In
                                    a second phase after a reset, drive 3 fetches
                                    no SQ entry until the other seven drives are
                                    done, with 24 requests queued for it. The
                                    other drives must reach at least 95% of the
                                    rate of the first phase, measured from the
                                    doorbells to their last record and printed.
sgl_replay_staging_timeout,         one list of eight 4 KiB Data Blocks in a
sgl_replay_retryable_status,        Segment and a Last Segment, the fourth block
sgl_replay_timeout_abort            below the three before it in address order.
                                    Its command is marked by a staging timeout
                                    (translations of 1,000 cycles after an
                                    invalidation), completes with a retryable
                                    status, or hangs and is aborted after
                                    TIMEOUT 4,000. It must be replayed once with
                                    its own SLBA, no other command replayed, and
                                    every LBA must land at its place.
sgl_segment_not_present_success,    a 2 KiB list page of 128 Data Blocks read at
sgl_segment_not_present_fault       2,000 cycles a beat is unmapped and
                                    invalidated after six beats. Exactly one page
                                    request, for read only, must follow. With
                                    success the page is mapped at a new frame and
                                    every byte lands. With response failure the
                                    record is TRANSLATION_FAULT and some commands
                                    are never submitted.
sgl_segment_invalidation_race       24 requests of three segments, list pages
                                    moved to a new frame and invalidated 0 to 15
                                    cycles after a list read is offered, at least
                                    20 moves. The agent fails any list read of a
                                    retired frame after its invalidation and any
                                    invalidation beyond 1,000 cycles plus the
                                    drain, and the worst latency is printed.
sgl_reset_mid_walk                  reset with at least six list reads in flight
                                    at 3,000 cycles, then an access on every input
                                    port in the first cycle after reset, as
                                    reset_first_cycle_traffic checks, then eight
                                    list requests that must end as predicted.
sgl_qchannel_walk                   a stop requested at the first list read,
                                    during it and as it returns must be denied,
                                    and so must one requested after the record of
                                    a walk ended by a broken descriptor while one
                                    of its list reads is still in flight. Once
                                    the bridge is idle a stop must be accepted,
                                    and a list request after the exit must end as
                                    predicted.
sgl_throughput_prp,                 the throughput target with lists: 48 requests
sgl_throughput_sgl_pointers         of one segment of 32 Data Blocks of 4 KiB on
                                    pages of their own, over eight drives at
                                    100 us, warm ATC, measured as
                                    throughput_warm measures, with PRP data
                                    pointers and with FORMAT[24] set on every
                                    drive
=================================== ================================================

The late-beat tests reach a list read in flight at the end of a walk only when
the walker reads a beat before it has decoded the one before. The
specification allows that after a broken descriptor, because only receipt is
required, but not after the length is reached or after a read error, so
sgl_late_beat_length and sgl_late_beat_read_error check the hand-over of the
place and the rule that no beat past the length or the error is read.

All fifteen tests passed on commit ``fc3108d``, whose RTL is that of main at
``d8bf0b5``, run by ``dv/run_top.sh`` (the script of ``make test``) with the
seeds of the test lists, and so did the three listed in the read-write build.
The figures were:

================================== ============================================
Test and seed                      Result
================================== ============================================
``sgl_throughput_prp`` 2414        28.14 GB/s, WREADY low while WVALID high on
                                   0.26% of cycles
``sgl_throughput_sgl_pointers``    28.14 GB/s, WREADY low while WVALID high on
2415                               0.26% of cycles
``sgl_stalled_drive`` 2405         the other seven drives at 23.03 GB/s with
                                   drive 3 stalled and 20.38 GB/s without
``sgl_segment_invalidation_race``  worst 790 cycles over 63 invalidations
2411                               (read-write build, seed 2511: 644 cycles
                                   over 60)
================================== ============================================

The walker read no beat before it had decoded the one before, so in
sgl_late_beat_length, sgl_late_beat_list_error and sgl_late_beat_read_error no
list read of the ended walk was in flight when the next walk took its place. In
sgl_late_beat_containment all four walks of the contained drive had a read in
flight, and the next walk read its list only after one of them had returned.
The other drives ran faster with drive 3 stalled than without, which was not
looked into further.

Results
~~~~~~~

In the CI run of commit ``cf8a2a6``, whose RTL is that of the release,
``make test`` ran the top-level tests of both lists: 152 runs of the read-only
build and 69 of the read-write build. 220 passed, and
``power_wake_translation 312`` failed as its listed known failure (Cover
points): no translation completion met a closed ATC clock gate with no other
valid offered, by cycle 14,415. The target printed ``1 known failures`` and
``742 passed, 0 failed`` over the unit suites, the reference model self-test and
the top-level tests.

Every invalidation test met the agent's bound. The worst latency and the worst
latency beyond the drain are those that each test prints, and they may belong to
different invalidations.

============================== ========== ============= ============= ================
Test and seed                  Build      Invalidations Worst latency Beyond the drain
============================== ========== ============= ============= ================
``inv_32_in_flight`` 42        read-only  64            768           313
``inv_32_in_flight`` 42        read-write 64            768           313
``inv_hit_pipeline_sweep`` 43  read-only  21            100           13
``inv_kinds_clear`` 350        read-only  5             522           522
``inv_kinds_clear`` 350        read-write 5             522           522
``inv_latency_random`` 40      read-only  233           643           530
``inv_latency_random`` 140     read-only  231           634           523
``inv_latency_random`` 1003    read-only  239           637           530
``inv_latency_random`` 1006    read-only  281           658           535
``inv_latency_random`` 1010    read-only  245           640           536
``inv_latency_random`` 2028    read-only  252           636           529
``inv_latency_random`` 3019    read-only  272           637           530
``inv_long_b_latency`` 46      read-only  18            17,925        3
``inv_progress_stalled`` 49    read-only  64            7,006         168
``inv_record_page`` 44         read-only  4             96            5
``inv_refill_race`` 45         read-only  24            524           524
``inv_remap_in_flight`` 41     read-only  24            625           530
``inv_remap_in_flight`` 41     read-write 24            625           530
``inv_reset_outstanding`` 50   read-only  55            637           555
``inv_reset_outstanding`` 1007 read-only  69            626           568
``prq_random`` 71              read-only  61            626           13
``write_random`` 517           read-write 226           680           53
``write_random`` 617           read-write 339           882           542
``write_random`` 1022          read-write 196           723           532
============================== ========== ============= ============= ================

The worst latency beyond the drain was 568 cycles, in ``inv_reset_outstanding``
seed 1007. The longest latency of a test that does not hold writes back was 882
cycles, in ``write_random`` seed 617. ``inv_long_b_latency`` answers the writes
of ``m_mem`` after 3,000 cycles and ``inv_progress_stalled`` refuses them for
6,000 cycles, so their latencies are mostly drain.

``throughput_invalidate`` seed 51 passed at 28.14 GB/s in its window, with 39
pages moved, 38 commands marked for replay by the end of the window and 39 in
the whole run, each issued again. The seeds of ``inv_latency_random`` print
their staging figures rather than fail on them. Seeds 40, 1010 and 3019 each had
one staging timeout and one command replayed, and seed 3019 had the longest
chain of requests (394 cycles). The other four seeds had no staging timeout, and
their longest chains were 245 to 336 cycles.

An older run, on commit ``21e58d9``, is kept as a record of the failures that
led to cases 9 and R6 of the findings from the top-level tests. The run of
``cf8a2a6`` above is newer. On ``21e58d9`` the replay, recovery, invalidation
and page-request tests, with ``throughput_warm`` and ``throughput_cold``, were
run with ``dv/run_top.sh`` (the top-level part of ``make test``), given a list of
these tests and ``JOBS=2``. Of 44 runs, 38 passed and 6 failed:

================================ ================================================
Run                              Result
================================ ================================================
throughput_invalidate 51         request 43 ended REPLAY_EXHAUSTED, want SUCCESS;
                                 28.14 GB/s in the window, 38 commands marked and
                                 12 issued again by its end, 39 pages moved
inv_latency_random 40 and 140    a request ended REPLAY_EXHAUSTED, want SUCCESS
prq_random 71                    a request ended REPLAY_EXHAUSTED, want SUCCESS
random_recovery 52 and 152       a drive was contained, which the test forbids
================================ ================================================

The first three are case 9 of the findings from the top-level tests. The last
is the containment that section R6 of the same findings reports for
``random_recovery``. Both cases were closed by changes of the tests:
``throughput_invalidate`` writes REPLAY_LIMIT 15, ``inv_latency_random`` follows
moved record pages, and ``random_recovery`` sets TIMEOUT to 100,000 cycles. All
six runs pass in the run of ``cf8a2a6``.

Commit ``127fce4`` brings the array reads of the FIFO, the RAM wrappers, the
write port and the inbound counter and staging buffer in range (Synthesis,
section Checks). On it, the unit testbenches of every unit that holds one of
these files were run one at a time with ``JOBS=2`` (``dv/unit/UNIT/run.sh``, the
unit part of ``make test``), and all passed:

======== ======== ====== ========
Unit     Passed   Failed Seconds
======== ======== ====== ========
port     16       0      38
inb      98       0      111
wrp_rob  19       0      88
sub      6        0      38
ring     34       0      92
rcv      13       0      32
cpl      18       0      40
ats      17       0      12
atc      87       0      140
split    38       0      88
======== ======== ====== ========

``dv/run_top.sh`` then ran nine read-only and eight read-write tests, given as
lists (``TEST_LIST``, ``TEST_LIST_RW``) with ``JOBS=2``, and all 17 passed. The
read-only runs were ``example_descriptor`` 1, ``random_traffic`` 13,
``backpressure_m_mem`` 15, ``backpressure_m_up`` 16, ``reset_mid_traffic`` 20,
``throughput_warm`` 32, ``replay_data_write_error`` 40, ``timeout_window`` 46
and ``inv_remap_in_flight`` 41. The read-write runs were ``example_descriptor``
1, ``random_traffic`` 13, ``reset_mid_traffic`` 4012, ``write_example`` 501,
``write_reset_mid_transfer`` 516, ``write_random`` 517,
``write_read_back_random`` 520 and ``write_throughput`` 518. The figures that
these tests print match those of ``cf8a2a6``: 28.14 GB/s in
``throughput_warm``, 39.63 GB/s in ``write_throughput``, and the invalidation
latencies of ``inv_remap_in_flight`` and ``write_random`` in the table above.
The 19 proofs of ``make formal`` (``dv/formal/run.sh``, ``JOBS=2``) passed on
it too, and ``dv/mutants/run.sh --ids "m48 m49 m50 m51"``, the rows in the
changed inbound files, killed all four after a passing baseline. The other
top-level tests, coverage and the other mutants were not run on ``127fce4``.

Reset results
~~~~~~~~~~~~~

The reset tests of both builds were run with ``dv/run_top.sh``, given a list of
them and ``JOBS=2``, on the merge ``2452abf``. The read-only list also held
``reset_mid_recovery``, ``inv_reset_outstanding``, ``power_reset_quiesced``,
``power_idle_after_bring_up``, ``power_policy_register`` and
``example_descriptor`` (23 runs), and the read-write list
``write_reset_mid_transfer`` with two seeds and ``example_descriptor`` (10
runs). All 23 read-only runs passed. In the read-write build 9 passed and
``reset_power_up 802`` failed at R1 in the write path's checkers, which is case
RS1 of the findings from the top-level tests.

Because the harness's reset handling is shared by every test, the whole of both
lists was then run the same way on that merge. In the read-only build 114 runs
passed, ``power_wake_translation 312`` failed as its known failure, and
``request_over_1024_commands 24``, ``prq_invalid_request 61`` and
``power_random_quiesce 310`` failed at R1 in unit checkers, again case RS1. In
the read-write build 45 runs passed and ``reset_power_up 802`` failed as its
known failure.

Seeds 1100 to 1109 of ``reset_power_up``, ``reset_offer_in_release``,
``reset_first_cycle_traffic``, ``reset_clocks_gated``, ``reset_idle`` and
``reset_minimum_length`` in both builds, and of ``reset_page_groups_open`` and
``reset_first_cycle_idle`` in the read-only build, were also run with the
testbench on that merge. All 140 runs passed.

On the later merge ``97e43b0`` the reset lists were run again, with the three
read-only runs that had failed in unit checkers. All 26 read-only runs passed,
and in the read-write build 9 passed and ``reset_power_up 802`` still failed at
R1 in the write path's checkers. Once every unit checker waited for two low
samples of its registered reset, it passed in ``make test`` and is no longer
listed as a known failure.

On earlier merges the same checks failed where the design did not yet meet the
reset edges (cases RS2 and RS3 of those findings). With the reset registered at
the port alone, the harness failed ``example_descriptor`` on ``s_axil_awready``
high in the cycle after D0, and in a copy of the testbench without the
harness's check, ``reset_quiet_a`` failed in the same cycle.

Soak runs
---------

``make soak`` runs the random top-level tests over many seeds, outside CI. It
builds the top-level testbench of each build once, in the same way as
``make test``, and runs every test named in ``dv/tests/top/soak.list`` with the
builds given on its line. A test is placed in that list when its requests or
the timing of its events are drawn from the seed. These are the random traffic
and back-pressure tests, the reset and recovery tests under traffic, the random
invalidation, page-request and power tests, and the mixed and random write-path
tests. The seed also sets the outside models' latencies and the random initial
state of every test, but the directed tests draw at most a few requests from it
and are not in the list.

The lines of the list are run in order, with every seed of one test before the
next, and the shorter tests are placed first so that whole per-test results
come early. Seeds are taken from 1,000 upward. A seed that ``tests.list`` or
``tests_rw.list`` already gives for that test is skipped, so every test gets
its full number of new seeds.

============== ====================== ==========================================
Variable       Default                Meaning
============== ====================== ==========================================
SEEDS          50                     seeds per test and build
FIRST_SEED     1000                   first seed tried
JOBS           the number of CPUs     runs in parallel, and the compile's jobs
TEST_TIMEOUT   900                    wall-clock limit of one run, in seconds
SOAK_LIST      dv/tests/top/soak.list the tests and their builds
BUILD_DIR      build/soak             testbenches and logs
============== ====================== ==========================================

A line is printed for each failing seed as it ends, with the reason from the
test's result line, and each build closes with a ``N passed, N failed`` line.
A run that passes its wall-clock limit or ends without a result line fails.
The target exits non-zero on any failure, also of a test that is a known
failure in ``make test``. The log of each run is kept in
``build/soak/<build>/soak/``.

Every seed that fails in a soak is added to ``tests.list`` or ``tests_rw.list``
as a fixed-seed test, so that ``make test`` runs it from then on. A failure
that is not fixed carries the known flag there and a reason under Known issues
in the README.

Results
~~~~~~~

``make soak`` was run on commit ``d0f8bf9`` with ``JOBS=3``, at low priority on
a machine shared with other work. Seeds 1000 to 1049 were run, and for
``write_random`` 1000 to 1050 without 1022, which ``tests_rw.list`` already
gives. The run finished in 88 minutes, and the run queue was held for about 8 of
them while failing seeds were run again. All 29 test and build pairs ran 50
seeds. Ten of the 1,450 runs failed, all in the read-only build, and each failed
seed failed again when run alone.

=============================== ========== ========= ============
Test                            Build      Seeds run Seeds failed
=============================== ========== ========= ============
prq_random                      read-only  50        0
power_random_quiesce            read-only  50        0
power_wake_random               read-only  50        0
power_random_traffic            read-only  50        0
power_random_traffic            read-write 50        0
random_traffic_backpressure     read-only  50        0
random_traffic_backpressure     read-write 50        0
random_traffic                  read-only  50        0
random_traffic                  read-write 50        0
inv_latency_random              read-only  50        3
write_random                    read-write 50        0
random_recovery                 read-only  50        0
write_reset_mid_transfer        read-write 50        0
inv_remap_in_flight             read-only  50        0
inv_remap_in_flight             read-write 50        0
write_backpressure_s_axi_r      read-write 50        0
inv_reset_outstanding           read-only  50        1
backpressure_s_axil_and_agent   read-only  50        0
reset_mid_traffic               read-only  50        0
reset_mid_traffic               read-write 50        0
write_backpressure_m_mem_r      read-write 50        0
write_read_mixed                read-write 50        0
write_read_sizes_and_ids        read-write 50        0
write_backpressure_m_up_r       read-write 50        0
backpressure_s_axi_responses    read-only  50        0
inv_long_b_latency              read-only  50        0
backpressure_s_axi_b            read-only  50        6
backpressure_m_up               read-only  50        0
backpressure_m_mem              read-only  50        0
=============================== ========== ========= ============

The failures and what was changed after them:

.. list-table::
   :header-rows: 1
   :widths: 18 12 35 35

   * - Test
     - Seeds
     - Failure and cause
     - Change
   * - backpressure_s_axi_b
     - 1000, 1005, 1006, 1013, 1035, 1049
     - The drive model reported a completion entry at its B response. With
       BREADY held low by the link in 80% of cycles, the bridge took the entry,
       ended the command and wrote its record before that B, which the
       specification allows (Completion).
     - The drive model also reports an entry when the bridge takes its last
       beat. The scoreboard checks the record, the replay and the reuse of the
       tag against that, and data writes still at their own B. Seeds 1000 and
       1006 are in ``tests.list``.
   * - inv_latency_random
     - 1003, 1006
     - A check allowed no staging timeout while every run of translation
       requests stayed inside the 256-cycle staging limit, but the
       specification bounds the answer only for a lone miss. In seed 1003 a
       write to page 0x7f00008cc000 of PASID 17 missed while a request for
       another page was outstanding and four invalidations were open, waited
       83 cycles before its page was requested, and timed out. In seed 1006
       writes to page 0x7f1001436000 of PASID 23 waited across two runs of
       requests.
     - Such timeouts are reported instead of failed. Both seeds are in
       ``tests.list``. Why the write of seed 1003 waited 83 cycles for its
       request cannot be seen at the ports and was not looked into further.
   * - inv_latency_random
     - 1010
     - Page 0x7f0001a18000 of PASID 17 was requested five times in a row, from
       cycle 48093 to 48477, with one covering invalidation open, where the
       re-send bound allows four. Every write to the page in that time came
       from one drive, so the rule for a completion whose set is all held does
       not apply. The run was not traced.
     - None for this seed. It passes since the registered resets and the
       ATC's install that waits behind a probe of its own set, and is in
       ``tests.list``.
   * - inv_reset_outstanding
     - 1007
     - The ATC's checker reported an epoch advance into a busy epoch in cycle
       2827. It asserted that the ATS engine never asks for an advance while
       the next epoch drains, but the engine asks whenever it has an open
       batch, and the epoch itself waits until the next epoch is idle
       (Invalidation rules, rule 7), which the proof epoch_advance covers.
     - The checker asserts that the epoch does not move while the next epoch
       drains. Seed 1007 passes and is in ``tests.list``.

Once its timeouts were reported rather than failed, seed 1003 of
``inv_latency_random`` failed the re-send bound, with page 0x7f0004e7b000 of
PASID 17 requested four times from cycle 54372 to 54628. A copy of the ATC with
display statements showed the cause. The first request came from an inbound
miss, and the second from an inbound miss whose SRAM reads came before the
install of the first completion. A 4 KiB invalidation of every PASID had joined
the running sweep in cycle 54148, before both were sent. The lap reached the
page's 64 KiB set two cycles after the second completion was taken and its
4 KiB set three cycles after the third, each time while the entry waited for
its install, and each time it marked the entry invalidated, so the request was
sent a third and a fourth time. Rule 3 of the Invalidation rules allows
neither, because the request was sent after the invalidation started. A done
entry is now marked under the rule of an outstanding request, at most once and
only if its request was sent before the invalidation started. Seed 1003 then
passes with no run of requests over 256 cycles, and the ATC unit test
``sweep_done_entry`` fails on the earlier rule. The pipeline protocol model
follows the same rule (Protocol models, Pipeline model).

Two later soaks ran on the RTL of release 1.0 and of the commit before its
changes, both with ``JOBS=3`` at low priority on a machine shared with layouts
and other tests. The first ran seeds 2000 to 2049 of every pair of
``soak.list`` on commit ``aba747a``, 1,600 runs in 68 minutes, and one failed:
seed 2028 of ``inv_latency_random`` requested page 0x7f0005638000 of PASID 17
five times in a row with one covering invalidation, the fault of the done
miss-table entry described above. The second ran seeds 3000 to 3019 on commit
``d369922``, whose RTL is that of the release, 640 runs in 26 minutes, and one failed: seed
3019 of ``inv_latency_random`` requested page 0x7f0003475000 of PASID 17 three
times with no covering invalidation open. A copy of the ATC with display
statements showed that the third request was the re-request of the page's held
entry, which a sweep of three invalidations had cleared about 1,400 cycles
earlier and which the re-request drain reached 532 cycles after clearing ended,
as the specification allows (Translation). The re-send check now allows one
more request after a covering invalidation that completed since the page's
previous chain (Top-level tests, Invalidation). Seeds 2028 and 3019 pass on the
release RTL and are in ``tests.list``.

=============================== ========== ================= ================= =================
Test                            Build      aba747a run/fail  f44da44 run/fail  d39aad5 run/fail
=============================== ========== ================= ================= =================
backpressure_m_mem              read-only  50 / 0            20 / 0             50 / 0
backpressure_m_up               read-only  50 / 0            20 / 0             50 / 0
backpressure_s_axi_b            read-only  50 / 0            20 / 0             50 / 0
backpressure_s_axi_responses    read-only  50 / 0            20 / 0             50 / 0
backpressure_s_axil_and_agent   read-only  50 / 0            20 / 0             50 / 0
inv_latency_random              read-only  50 / 1            20 / 1             50 / 0
inv_long_b_latency              read-only  50 / 0            20 / 0             50 / 0
inv_remap_in_flight             read-only  50 / 0            20 / 0             50 / 0
inv_remap_in_flight             read-write 50 / 0            20 / 0             50 / 0
inv_reset_outstanding           read-only  50 / 0            20 / 0             50 / 0
power_random_quiesce            read-only  50 / 0            20 / 0             50 / 0
power_random_traffic            read-only  50 / 0            20 / 0             50 / 0
power_random_traffic            read-write 50 / 0            20 / 0             50 / 0
power_wake_random               read-only  50 / 0            20 / 0             50 / 0
prq_random                      read-only  50 / 0            20 / 0             50 / 0
random_recovery                 read-only  50 / 0            20 / 0             50 / 0
random_traffic                  read-only  50 / 0            20 / 0             50 / 0
random_traffic                  read-write 50 / 0            20 / 0             50 / 0
random_traffic_backpressure     read-only  50 / 0            20 / 0             50 / 0
random_traffic_backpressure     read-write 50 / 0            20 / 0             50 / 0
reset_mid_traffic               read-only  50 / 0            20 / 0             50 / 1
reset_mid_traffic               read-write 50 / 0            20 / 0             50 / 1
reset_offer_in_release          read-only  50 / 0            20 / 0             50 / 0
reset_offer_in_release          read-write 50 / 0            20 / 0             50 / 0
reset_power_up                  read-only  50 / 0            20 / 0             50 / 0
write_backpressure_m_mem_r      read-write 50 / 0            20 / 0             50 / 0
write_backpressure_m_up_r       read-write 50 / 0            20 / 0             50 / 0
write_backpressure_s_axi_r      read-write 50 / 0            20 / 0             50 / 0
write_random                    read-write 50 / 0            20 / 0             50 / 0
write_read_mixed                read-write 50 / 0            20 / 0             50 / 0
write_read_sizes_and_ids        read-write 50 / 0            20 / 0             50 / 0
write_reset_mid_transfer        read-write 50 / 0            20 / 0             50 / 0
=============================== ========== ================= ================= =================

A soak of the release RTL ran seeds 4000 to 4049 of every pair on commit
``d39aad5`` with ``JOBS=5`` at low priority on five CPUs of a machine shared with
a layout and other tests. Its 1,600 runs took 43 minutes, and two failed, seed
4011 of ``reset_mid_traffic`` in the read-only build and seed 4012 in the
read-write build. In each, a ring's record was acknowledged six cycles before
the test asserted reset, and the interrupt check of the first phase's
scoreboard, which still ran after reset ended, reported the group's interrupt
still low. Reset clears IRQ_STATUS (Clock, reset and builds), so the bridge was
right not to raise it. Both seeds failed in the same way on the RTL of commit
``264d7ac``. The scoreboard now drops the interrupts still due when reset is
asserted, and both seeds pass and are in ``tests.list`` and ``tests_rw.list``.
An earlier soak of commit ``264d7ac`` with the same seeds was stopped after 527
passing runs when the inbound router's done pick changed, and is not counted.

An earlier soak on commit ``24f4695``, before the ATC's page-size and re-send
changes, ran seeds from 1000 with ``JOBS=3`` and was stopped after 84 minutes.
21 of the 29 pairs reached 50 seeds, one more ran 2, and 7 were not run. 50 of
its 1,052 runs failed: 49 of the 50 seeds of ``inv_latency_random`` on the
re-send bound, which those ATC changes fixed, and seed 1022 of ``write_random``,
which passes since and is in ``tests_rw.list``.

Coverage
--------

``make test`` runs ``dv/run_tests.sh``, which builds every testbench with
Verilator's ``--coverage-line`` and ``--coverage-user`` and with assertions on.
One run of the tests therefore gives both the verdict and the coverage data:
the unit testbenches, the reference model self-test, and the top-level tests of
the read-only build (``rtl/vgd_ro.f``) and of the read-write build
(``rtl/vgd_rw.f``, ``WRITE_PATH`` 1). Everything is built below
``build/coverage``. The counters make the top-level tests take about 1.7 times
the CPU time of builds without them, and their builds about 1.5 times, which
is less than running the tests twice.

``make coverage`` runs ``dv/run_coverage.sh``, which reports from the data of
that run. A hash of every file under ``rtl/`` and ``dv/`` is kept with the data
in ``build/coverage/tree``, and when it no longer matches the sources, or there
is no data, the tests are run first. A change of the simulator or of the
Makefile alone therefore does not make the target run the tests again.
``--report-only`` reports from whatever
data is there.

``JOBS`` (default: the number of CPUs) limits the parallel work. The top-level
suite compiles its two testbenches at once and runs its tests ``JOBS`` at a
time. The unit suites run beside it, at most ``JOBS``/2 of them at once with
two compile jobs each.

The testbenches do not write coverage themselves. The scripts call the
simulator through ``$VERILATOR``, which the target points at
``dv/coverage/verilate.sh``. That wrapper adds the coverage options and
``dv/coverage/dump.cpp`` to the build, and makes the model's destructor write
its counters to a database named after the testbench binary. A run that ends
without destroying its model (a crash, a wall-clock time-out or an exit on a
failed check) therefore adds nothing.

The databases are merged with ``verilator_coverage``. The figures count the
files that ``rtl/vgd_ro.f`` and ``rtl/vgd_rw.f`` list under ``rtl/``, so
checkers, binds, memory models and testbenches are left out. A point is
identified by its file, line, column, type and label, and its hits are summed
over instances, testbenches and both builds. A point counts as covered when
it was hit at least once.

================= ============================================================
Figure            Points
================= ============================================================
line              Verilator's line points, one for each block of statements
branch            Verilator's branch points, one for each arm of an ``if``,
                  a ``case`` item or a ``?:``
================= ============================================================

Continuous assignments carry no point of either kind. Each figure is printed for every folder under ``rtl/`` and for the total. The
target is 90% for each of them. ``verilator_coverage --report summary`` must
give the same totals as the script, and the annotated sources are written to
``build/coverage/annotate``.

An exclusion is listed in ``dv/coverage/exclusions`` as a file and line range,
the text of its first line and its reason. The target fails when the first line
no longer reads as listed. It may name only code that cannot run by construction, and
the target fails when an excluded point was hit or when a line of the list
matches no point. A figure below the target or an unhit cover point fails the
target unless ``dv/coverage/known_shortfalls`` names it with its reason. So
does a missing database of any unit testbench or of either top-level build,
and a passing top-level run that left none.
The results of the tests are printed, but the coverage verdict does not depend
on them, because ``make test`` judges the tests.

Cover points
~~~~~~~~~~~~

The cover properties of the bound checkers are counted by their labels, which
``dv/coverage/cover_points`` maps to the points of this plan. A point marked
per instance must be hit in every instance of its checker.

================================== ===================================== ========
Cover point                        Cover property                        Scope
================================== ===================================== ========
transfer on every channel          ``transfer_c`` of the handshake       each
                                   checker
stall on every channel             ``stall_c`` of the handshake checker  each
two-beat inbound write             ``inbound_write_c`` of the slave      all
                                   checker
refused inbound write              ``refused_write_c`` of the slave      all
                                   checker
doorbell                           ``doorbell_c`` of the master checker  all
translation-completion             ``tcpl_backpressure_c``               all
back-pressure
all 32 translation ids outstanding ``treq_full_c``                       all
interrupt edge                     ``irq_rise_c``                        all
Q-channel request, accepted        ``stopped_c`` of the power monitor    all
Q-channel request, denied          ``denied_c`` of the power monitor     all
register write in the first cycle  ``lite_first_cycle_c``                all
after reset
reset released through D0 to D2    ``reset_released_c``                  all
invalidation between the ATC       ``inv_before_issue_c`` of the inbound all
lookup and the write issue         checker
completion entry while its data    ``cqe_while_staged_c`` of the inbound all
waits in staging                   checker
page-request failure while the     ``prq_failure_mid_command_c``         all
drive writes
doorbell, then quiesce request     ``doorbell_then_quiesce_c`` of the    all
                                   power monitor
doorbell and quiesce request in    ``doorbell_with_quiesce_c``           all
the same cycle
quiesce request, then doorbell     ``quiesce_then_doorbell_c``           all
invalidation, then quiesce request ``inv_then_quiesce_c``                all
invalidation and quiesce request   ``inv_with_quiesce_c``                all
in the same cycle
quiesce request, then invalidation ``quiesce_then_inv_c``                all
PRP list read of an aborted tag    ``aborted_list_read_c`` of the        all
                                   inbound checker
32 invalidations outstanding       ``inv_all_slots_c`` of the ATS        all
                                   checker
miss table full                    ``miss_table_full_c`` of the ATC      all
                                   checker
staging full                       ``staging_full_c`` of the inbound     all
                                   checker
all 1,024 tags in use              ``tags_all_in_use_c`` of the splitter all
                                   checker
ring at its credit limit           ``credit_limit_c`` of the ring        all
                                   checker
page-request credits used up       ``prg_credits_used_c`` of the ATS     all
                                   checker
Abort Command Limit reached        ``abort_limit_c`` of the recovery     all
                                   checker
request at its replay limit        ``replay_limit_c`` of the completion  all
                                   checker
command timeout found              ``timeout_c`` of the recovery checker all
Abort sent                         ``abort_sent_c``                      all
Abort completed                    ``abort_completed_c``                 all
drive contained                    ``contained_c``                       all
containment released               ``contain_released_c``                all
drive enabled after containment    ``reenabled_c``                       all
command found while a recovery     ``found_while_events_wait_c``         all
event waits for its consumer
two drives meeting a containment   ``contain_same_cycle_c``              all
condition in one cycle
replay of discarded data           ``replay_discarded_c`` of the         all
                                   completion checker
replay of a retryable status       ``replay_retryable_c``                all
replay of a timed-out command      ``replay_timeout_c``                  all
abort in the cycle its command's   ``abort_at_done_c`` of the            all
fence completion retires           completion checker
wake from the register port        ``wake_lite_c`` of the power monitor  all
wake from the inbound port         ``wake_inbound_c``                    all
wake from ``ats_inv``              ``wake_inv_c``                        all
wake from ``ats_tcpl``             ``wake_tcpl_c``                       all
wake from ``ats_prgrsp``           ``wake_prgrsp_c``                     all
clock gate closed after the        ``gate_closed_c`` of the power        all
hysteresis                         manager checker
stop with the ATC retained         ``atc_retained_c``                    all
stop with the ATC flushed          ``atc_flushed_c``                     all
================================== ===================================== ========

The translation limit of 32 requests outstanding is the point ``treq_full_c``
above. The corner-case points are defined as follows, so that each is a single
cycle a checker can see:

* An invalidation between lookup and issue is a write whose translation epoch,
  taken at its micro-TLB hit or fill, is older than the ATC's epoch when its
  AW is started.
* A completion entry while its data waits is a fence arm for a tag that owns a
  staging slot still waiting for its translation.
* A page-request failure while the drive writes is a group response other than
  success, for a group that was open while the inbound port took a W beat.
* A race of a quiesce request counts a valid offered in the cycle before
  ``qreqn`` falls, rising in the same cycle, or rising while ``qreqn`` has been
  low for a cycle. A doorbell is an AXI4-Lite AW to a ring doorbell.
* A wake is a valid offered at one input port alone while the bridge runs and
  the clock of the unit behind that port is closed. The units are those of the
  table in the Power section of the specification (registers for ``s_axil``,
  inbound router for ``s_axi``, ATC for ``ats_tcpl``, ATS engine for
  ``ats_inv`` and ``ats_prgrsp``).
* A gate closed after the hysteresis is a fall of a unit enable while ``qreqn``
  was high in this cycle and the one before, so that a stop does not count.

A stall cannot occur on a channel whose ready the interface specification or
the bound checkers hold high out of reset, which are the B and R channels of
both masters. These four instances are listed in
``dv/coverage/known_shortfalls`` with that reason, and a shortfall can be listed
there for a single instance as ``cover:NAME@INSTANCE``. The readys of
``ats_inv`` and ``ats_prgrsp`` are low while the ATS engine's clock is gated
(Translation requests and completions), so their stalls are reachable and are
not listed.

The stall of ``ats_prq`` is reached by ``prq_backpressure``, and the stall of
``m_up`` AR by ``write_backpressure_m_up_ar`` in the read-write build.

Each wake point requires the clock of the unit behind its own port to be
closed. A translation completion that is due never meets a closed ATC clock,
because the interface specification keeps that clock running while a
translation request is outstanding. The wake from ``ats_tcpl`` is therefore
reached by the completion for no request that ``power_wake_ports`` offers to a
fully gated bridge. ``power_wake_translation`` asks for a due completion at a
closed ATC clock, which the specification rules out, and no such completion
came in its 14,410 cycles with hysteresis 4. It stays listed as a known failure
in ``tests.list``.

The top-level checker's own Q-channel cover, ``qreq_seen_c``, exists only
where the checker is bound for a build without the power manager. Both builds
bind it with the power manager, so a Q-channel request is shown by the
power monitor's accept and deny covers.

Results
~~~~~~~

The figures below are those of the CI run of commit ``cf8a2a6``, whose RTL is
that of the release. ``make test`` collected the data, and ``make coverage``
reported it in 15 s without running the tests again, because the sources were
unchanged since. Every unit testbench left its databases, and the top-level
tests left 152 databases in the read-only build (151 passing runs and the known
failure) and 69 in the read-write build (69 passing runs). The two listed exclusions, the constant functions of the two RAM
wrappers with 4 points each, were applied. The target ended with
``coverage: every figure met or listed``.

====== ======================= =======================
Unit   Line                    Branch
====== ======================= =======================
atc    99.0% (192 of 194)      99.7% (319 of 320)
ats    100.0% (70 of 70)       100.0% (114 of 114)
cpl    100.0% (94 of 94)       100.0% (180 of 180)
inb    100.0% (148 of 148)     100.0% (252 of 252)
lib    100.0% (17 of 17)       97.5% (39 of 40)
port   100.0% (14 of 14)       100.0% (18 of 18)
pwr    100.0% (19 of 19)       100.0% (20 of 20)
rcv    100.0% (47 of 47)       100.0% (66 of 66)
regs   100.0% (126 of 126)     100.0% (80 of 80)
ring   100.0% (70 of 70)       100.0% (122 of 122)
split  100.0% (88 of 88)       100.0% (176 of 176)
sub    100.0% (54 of 54)       100.0% (62 of 62)
wrp    100.0% (76 of 76)       100.0% (110 of 110)
total  99.8% (1,015 of 1,017)  99.9% (1,558 of 1,560)
====== ======================= =======================

The two ATC lines not run are the ``default`` arms of the state ``case`` of
``vgd_atc_fill.sv`` and of ``vgd_atc_walk.sv``, as the annotated sources show.
The report does not locate the branch points not taken, one in the ATC and one
in the library.

The report counts 100 cover points of the plan, one for each of the 26
transfer and 26 stall instances and 48 others. In the run of ``cf8a2a6`` all were
hit except the stalls of the B and R channels of ``m_mem`` and ``m_up``, which
are listed in ``dv/coverage/known_shortfalls``. The hit counts below are those
of the earlier CI run of commit ``8000bb8``. The stalls of ``ats_inv`` and ``ats_prgrsp``,
which that file then also listed as unreachable, were hit 19 and 15 times. The
specification lets these readys fall while the ATS engine's clock is gated, and
the checker counts a stall from the rise of ``rst_n``, so the hits can come from
a gated clock or from the first cycles after reset. The runs that hit them were
not traced, and both instances have since left the file. Every
transfer instance was hit at least 147 times (``ats_prq``), and every stall
that was hit at least twice (``ats_invcpl``). The stalls of ``ats_prq`` and
``m_up`` AR were hit 11 and 2,196 times. The unit testbenches bind the same
checkers, so the counts below include their hits.

================================== =========
Cover point                        Hits
================================== =========
two-beat inbound write             621,512
refused inbound write              175
doorbell                           55,448
translation-completion             113
back-pressure
all 32 translation ids outstanding 7,734
interrupt edge                     150
Q-channel request, accepted        61
Q-channel request, denied          129
register write in the first cycle  356
after reset
reset released through D0 to D2    392
invalidation between the ATC       21,212
lookup and the write issue
completion entry while its data    932
waits in staging
page-request failure while the     23
drive writes
doorbell, then quiesce request     1
doorbell and quiesce request in    1
the same cycle
quiesce request, then doorbell     3
invalidation, then quiesce request 1
invalidation and quiesce request   1
in the same cycle
quiesce request, then invalidation 8
PRP list read of an aborted tag    1
32 invalidations outstanding       65,533
miss table full                    18,836
staging full                       215,622
all 1,024 tags in use              151,127
ring at its credit limit           710,580
page-request credits used up       128,605
Abort Command Limit reached        152,662
request at its replay limit        3,561
command timeout found              24,037
Abort sent                         34,515
Abort completed                    23,875
drive contained                    529
containment released               5
drive enabled after containment    4
command found while a recovery     2,852
event waits for its consumer
two drives meeting a containment   37
condition in one cycle
replay of discarded data           2,712
replay of a retryable status       2,642
replay of a timed-out command      922
abort in the cycle its command's   1
fence completion retires
wake from the register port        35
wake from the inbound port         23
wake from ``ats_inv``              8
wake from ``ats_tcpl``             3
wake from ``ats_prgrsp``           6
clock gate closed after the        2,446
hysteresis
stop with the ATC retained         768
stop with the ATC flushed          385
================================== =========

The race points and the PRP-list point were hit one to eight times, and the
abort in its command's fence completion cycle once. A change to the tests
written for them (``power_qchannel_race``, ``prp_list_of_aborted_and_freed_tag``
and ``abort_at_fence_completion_sweep``) can lose them.

The report also lists the cover properties of the checkers that are not points
of the plan. One of them, line 166 of the reorder buffer's checker, was hit
3,284 times in the reorder buffer's unit testbench and never in the read-write
top level.

An earlier run on commit ``94e2288``, before the read-write test list and the
reorder-buffer testbench existed, left the write path at 89.6% of lines and
72.0% of branches, with no transfer on ``m_up`` AR and R. It is older than the
run of ``8000bb8`` above.

Targets
-------

The targets are the requirements' figures and are measured by ``make test``.

================================== ============================================
Target                             Measurement
================================== ============================================
28 GB/s of 256-byte writes, warm   bytes forwarded per cycle at 333 MHz, and
ATC, inbound ready low under 1%    cycles with s_axi_awready or s_axi_wready
of cycles                          low while the drive offers data
24 GB/s with one page in sixteen   same, with the agent at 267 cycles
cold at 800 ns
invalidation within 1,000 cycles   agent check at every completion, from the
plus the drain                     later of the acceptance and the last B of a
                                   translated write; worst printed on each
                                   invalidation test's result
95% of flop bits gated after       power_idle_gating, from the clock enables and
2,000 idle cycles                  the per-unit flop table of the build's own
                                   flattened synthesis
inbound write accepted within 16   power_wake and the random power tests, from
cycles of wake                     AWVALID or the rise of qreqn to the AW
                                   handshake
28 GB/s of SGL READs, 4 KiB Data   as for PRP requests, by sgl_throughput_prp
Blocks, 32 per segment, warm ATC,  and sgl_throughput_sgl_pointers
ready low under 1% of cycles
================================== ============================================

The results below are those of the CI run of commit ``cf8a2a6``, whose RTL is
that of the release, measured by ``make test``. Every figure printed met its
target.

================================== ============================================
Target                             Result
================================== ============================================
28 GB/s warm, ready low under 1%   ``throughput_warm`` 32: 28.14 GB/s, WREADY
                                   low while WVALID high on 0.00% of cycles
24 GB/s cold                       ``throughput_cold`` 33: 28.14 GB/s, WREADY
                                   low while WVALID high on 0.26% of cycles
invalidation within 1,000 cycles   every invalidation of every test met the
plus the drain                     bound; worst 568 cycles beyond the drain
                                   (``inv_reset_outstanding`` 1007); worst 768
                                   cycles in all with 32 outstanding
                                   (``inv_32_in_flight`` 42)
95% of flop bits gated             ``power_idle_gating`` 301 on the RTL and
                                   flop tables of ``b09c4b4``: 99.9% of
                                   183,172 flop bits in the read-only build
                                   and 99.9% of 213,945 in the read-write
                                   build
inbound write within 16 cycles of  ``power_wake`` 302: 1 cycle at worst;
wake                               ``power_wake_random`` 321: 1 cycle over 16
                                   wakes; ``power_wake_ports`` 320: 1 cycle at
                                   every port, gated and after a stop
================================== ============================================

Each throughput test measures a 30,000-cycle window with a drive latency of
33,300 cycles and a translation latency of 267 cycles. 28.14 GB/s is the rate
that the test's link offers (84.5 bytes per cycle at 333 MHz), so both tests
show that the bridge took every byte offered, not the most it can take. The
printed ready figure counts only WREADY, while the target also counts AWREADY.
The debug line of the same window reports the link's AW blocked in 6 cycles
(warm) and 196 cycles (cold) of the 30,000, and the share of cycles with either
ready low was not printed. The test checks the 1% limit in the warm case only.
The gating figure is not from the CI run of ``cf8a2a6``. It was measured by
the top-level part of ``make test`` (``dv/run_top.sh`` with a list of that test
alone) on the RTL of ``b09c4b4``, with the flop tables of ``make synth`` of the
same commit. In ``power_idle_gating`` the flop table's row ``top`` (1 bit) has
no gate and is counted as ungated, and the always-on power manager holds 196
flop bits in the read-only build and 213 in the read-write build. The CI run of
commit ``8000bb8`` gave the same throughput and wake figures as that of
``cf8a2a6``.

The invalidation latencies of every test are given in the section Top-level
tests, Results.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 62 one-line RTL faults. They
are deliberate test bugs, and the table header says so. Each row gives the unit,
file, line, old and new text, operator, line kind and the test that must catch
the fault, which is the unit's own testbench ``dv/unit/<unit>/run.sh``. The test
may give that script an argument naming one of its variants (``wp0``, the
read-only build, of ``dv/unit/atc/run.sh``, ``ro`` of the inbound, ring and
splitter testbenches, ``write`` of the port testbench) or, for the write-path
rows, one top-level test of ``dv/tests/top/run_write_path.sh``. A row names
such a narrower test only where that run alone kills the fault, because each
mutant needs a build of its own. Waived rows keep the whole testbench.

``draw.sh`` takes the lines of ``rtl/<unit>/*.sv`` other than packages,
checkers and binds (interfaces, library and top level live outside the unit
folders). A line is a control line when it holds a condition, a comparison, a
case label, a state name, a reset assignment, a one-bit constant, or an
assignment to a flag such as a valid, ready, enable, hit or fire. Every other
line is a datapath line. Half the rows of a draw, and the odd one, are control
lines. The rows of each kind are shared out over the drawn units in proportion
to the lines of their files (all lines, as ``wc -l`` counts them) and drawn with
``shuf``. The operator of each row is picked with a seed of its own from those
that apply to its line. Lines already in the table are never drawn again.

Package lines are never drawn, so a fault in a package function is caught only
where a test was written for it. A fault in the ATC's clear mask (``range_mask``
in ``rtl/atc/vgd_atc_pkg.sv``, with ``>`` made ``>=``, which doubles every range
that the ATC clears) was applied by hand to a copy of commit ``5c4c1cb``. It is
caught by ``inv_clear_exact`` and ``inv_clear_shared_sweep`` in both builds and
by the ATC unit test ``inv_range_sizes`` in both variants, and passes
``inv_clear_probe_neighbours``, because a probe reads only the three sets that
can hold its page and the doubled range reaches a neighbouring 4 KiB page only
in those sets. It is not a row of the table, because rows come from draws only.

=================== ===========================================================
Operator            Fault
=================== ===========================================================
invert-condition    ``if (c)`` becomes ``if (!(c))``
swap-equality       ``==`` and ``!=`` are swapped
constant-by-one     a literal outside an index is moved by one, or ``'0`` and
                    ``'1`` are swapped
swap-and-or         ``&&`` and ``||`` are swapped
drop-reset          an assignment in a reset branch is removed
less-to-less-equal  ``<`` becomes ``<=`` and ``>`` becomes ``>=``
swap-state          an enumeration member becomes the next one of its type
swap-plus-minus     a binary ``+`` and ``-`` are swapped
swap-bitwise-and-or a bitwise or reduction ``&`` and ``|`` are swapped
=================== ===========================================================

The table was drawn in the steps below, each recorded in the table by its
command line and commit. Every draw used ``--commit HEAD``. The first draw took
the inbound router's rows from its decode and counter files only, because the
staging buffer was being added. Rows m8, m13, m17, m1 and m38 later left the table
because their lines were gone, and m9 (port) and m40 (write path) because the
registered reset at those units removed their lines. m2 (ATC), m24 (port) and
m39 (power manager) left when the walker's lookup client in the ATC, its
segment-read clients on the master ports and its clock gate replaced their lines
(commits ``330c961``, ``fc3b600`` and ``a664a70``). The waiver of m24 left with
its row.

==== ================================================================ ======== ====
Seed Options                                                          Commit   Rows
==== ================================================================ ======== ====
1    ``--only inb=vgd_inb_decode.sv,vgd_inb_count.sv``                c943895  30
2    ``--count 1 --units atc``, the same for ``inb`` and ``split``    bf7edda  3
2    ``--count 4 --units "ats rcv"``                                  bf7edda  4
2    ``--count 2 --units pwr``                                        8e7b49f  2
3    ``--count 2 --units wrp --only wrp=vgd_wrp_rob.sv --tests        cbc27af  2
     dv/mutants/wrp_rob_tests.tsv``
4    ``--count 4 --units wrp --only wrp=vgd_wrp.sv,vgd_wrp_decode.sv, cbc27af  4
     vgd_wrp_xlate.sv,vgd_wrp_issue.sv --top-test
     dv/tests/top/run_write_path.sh``
5    ``--count 8 --units inb``                                        24f4695  8
5    ``--count 2 --units split``                                      24f4695  2
5    ``--count 3 --units "ats rcv"``                                  24f4695  3
11   ``--count 6 --units sgl``                                        d0238a7  6
12   ``--count 4 --units split --only split=vgd_split_walk.sv,        d0238a7  4
     vgd_split_actions.sv``
13   ``--count 2 --units atc --only atc=vgd_atc_answer.sv,            d0238a7  2
     vgd_atc_lookup.sv``
14   ``--count 2 --units "ring sub" --only ring=vgd_ring_check.sv     d0238a7  2
     --only sub=vgd_sub.sv``
==== ================================================================ ======== ====

The sixth draw (seeds 11 to 14) took the walker's files and, of the splitter,
ATC, ring and submission engine, only the files that carry scatter-gather lists.
Both rows of seed 14 fell on the submission engine, so no ring line was drawn.

Shares of the units
~~~~~~~~~~~~~~~~~~~

A unit's lines below are the non-blank, non-comment lines of the files that
``draw.sh`` draws from. Shares by ``wc -l`` differ from these by at most 0.5
points. Before the fifth draw the inbound router, the ATS engine and the
splitter held fewer rows than their share of the lines, and recovery held about
its share. The ATC was 0.8 points below its share too. The fifth draw gave
those four units 13 rows, 7 on control lines, and no rows to the ATC, the power
manager or the write path, which were being changed.

===== ====== ======== ============= ============= ============
Unit  Lines  Share of Rows before   Rows after    Share of
             lines    fifth draw    fifth draw    rows after
===== ====== ======== ============= ============= ============
atc   2,796  19.8%    8             8             14.5%
ats   794    5.6%     2             4             7.3%
cpl   1,924  13.6%    6             6             10.9%
inb   2,414  17.1%    2             10            18.2%
port  614    4.4%     2             2             3.6%
pwr   248    1.8%     2             2             3.6%
rcv   631    4.5%     2             3             5.5%
regs  595    4.2%     2             2             3.6%
ring  912    6.5%     4             4             7.3%
split 1,618  11.5%    4             6             10.9%
sub   588    4.2%     2             2             3.6%
wrp   971    6.9%     6             6             10.9%
total 14,105          42            55
===== ====== ======== ============= ============= ============

The table gives the shares at the fifth draw. At that draw the ATC was 5.3
points below its share of the lines, the completion engine 2.7 points, and the
port, register and submission units 0.6 to 0.8 points. The sixth draw was not
shared over whole units, because it was limited to the files named above. Since
the fifth draw m1 and m2 (ATC), m38 and m39 (power manager), m9 and m24 (port)
and m40 (write path) have left the table, and the sixth draw added 6 walker
rows, 4 splitter rows, 2 ATC rows and 2 submission rows. The table now holds 8
ATC rows, 10 splitter rows, 4 submission rows, 6 walker rows, 5 write-path rows
and no port or power-manager row, and every other unit as many rows as it had
after the fifth draw. The lines of the units were not counted again with the
walker, so this document gives no shares for the table as it stands.

Running
~~~~~~~

``dv/mutants/run.sh`` copies the repository once for each row under
``build/mutants``, applies the fault to the copy and runs the row's test, up to
``nproc`` copies at a time with two compile jobs each. Each test named in the
selected rows is also run on an unmutated copy, and a row counts only if that
baseline passes. The copies share one compiler cache (ccache, in
``build/ccache``), and a mutant is built only after the baseline of its test,
so that the files its fault leaves unchanged are taken from the cache. A fault
changes the generated header of its module, which most generated files of a
unit testbench include, so the cache saves most for the top-level rows. In
one count, 6 of the 56 compiles of an ATC mutant and 44 of the 49 compiles of a
top-level mutant came from the cache (``make mutants``, commit not recorded). A failing check, a bound checker assertion, a crash of the
simulation or the testbench's own cycle watchdog is a kill. A build error, a
line that no longer matches, and the wall-clock limit of one build and test
(``--wall``, 900 s under ``make mutants``) are never kills. A surviving row
with an eqy script ``dv/mutants/proofs/<id>.eqy`` is handed to
``dv/mutants/prove.sh``, which builds the design as gold and the faulty copy as
gate and counts the row as equivalent only when eqy reports the designs proved
equivalent. The last line is ``N passed, M failed``, where killed, equivalent
and waived rows pass and survivors, time-outs and baseline failures fail.
``dv/mutants/waivers.tsv`` holds at most two waived rows, each with its reason.

CI runs every row through ``make mutants``::

   dv/mutants/run.sh --wall 900 --units "regs ring split sgl atc ats sub inb cpl port rcv pwr wrp"

Results
~~~~~~~

The rows of the sixth draw and the older rows of every unit whose RTL changed
for scatter-gather lists were run with ``dv/mutants/run.sh`` and ``--wall 900``
on the RTL of ``d8bf0b5``, the table's own commit, while the table still held
65 rows. The three runs below ran 53 of them. The 12 rows of the ATS engine,
recovery and the write path, whose RTL did not change, were not run. Run 3 was
started with one job, so that it and run 2 together stayed near three CPUs. The
load of the machine from other jobs was between 11 and 25.

==== ====================================== ======== ==== ==================== ======
Run  Options                                Commit   Rows Printed              Wall
==== ====================================== ======== ==== ==================== ======
1    ``--ids "m59 ... m72" --jobs 3``       d8bf0b5  14   13 passed, 1 failed  931 s
2    ``--units "split atc ring inb regs     d8bf0b5  43   40 passed, 0 failed  2515 s
     cpl port pwr" --jobs 3``
3    ``--units sub --jobs 1``               ac53563  4    4 passed, 0 failed   674 s
==== ====================================== ======== ==== ==================== ======

Commit ``ac53563`` changes only the submission engine's testbench. Every
baseline passed, and no row ended with a build error or a time-out. Run 2
printed ``rows to take out of the table: m2 m24 m39``, and those rows have left
the table, as said above. m65 to m70 ran in runs 1 and 2 and were killed in
both, and m71 and m72 ran in runs 1 and 3. Of the 50 rows run that are still in
the table, 48 are killed and m53 and m62 are proved equivalent. In run 2 m53
was proved by ``proofs/m53.eqy`` as before, m69 and m18 (ATC) were killed by
the cycle watchdog before the ATC testbench ended with a segmentation fault,
and every other older row by a failed check or a bound checker assertion.

===== ===== ======= =================== ========== ============================================
Row   Unit  Kind    Operator            Result     Caught by
===== ===== ======= =================== ========== ============================================
m59   sgl   control constant-by-one     killed     ``segments_ahead``, an element of
                                                   0x107000 where 0x108000 was due, and
                                                   time-outs in 12 more tests
m60   sgl   control swap-state          killed     ``random_3``, ``not_present`` and
                                                   ``reset_mid_walk``, a translation fault
                                                   where a page not present was due
m61   sgl   control constant-by-one     killed     ``random_3``, a slot not freed after its
                                                   walk drained
m62   sgl   data    constant-by-one     equivalent eqy proof ``proofs/m62.eqy``
m63   sgl   data    swap-plus-minus     killed     ``segments_ahead`` time-out and the
                                                   checker's ``a_segment_ahead``
m64   sgl   data    constant-by-one     killed     ``segments_ahead``, ``random_1`` and
                                                   ``random_2``, a decoded Segment
                                                   descriptor not given priority
m65   split control constant-by-one     killed     ``split_sgl_lists`` and the other list
                                                   tests, cycle watchdog
m66   split control constant-by-one     killed     ``split_page_request_success``, a fresh
                                                   lookup without a page response, and
                                                   the cycle watchdog of the random tests
m67   split data    constant-by-one     killed     ``split_random_light_backpressure``, a
                                                   pinned lookup outside the request
m68   split data    constant-by-one     killed     ``split_random_light_backpressure``, an
                                                   unpinned lookup not of ``cpl_va``
m69   atc   control constant-by-one     killed     ``inbound_basic``, cycle watchdog, and
                                                   ``miss_merge``, misses to one page not
                                                   merged, in both builds
m70   atc   data    constant-by-one     killed     ``larger_page``, smaller hints not
                                                   answered from the 2 MiB entry
m71   sub   control constant-by-one     killed     run 3, ``sub_random_light_backpressure``,
                                                   idle low after two quiet cycles
                                                   (survived run 1)
m72   sub   data    constant-by-one     killed     ``sub_random_light_backpressure``, the
                                                   reserved SQE bits read back as ones
===== ===== ======= =================== ========== ============================================

The two rows that survived run 1 were answered as follows.

* m62 (the default of the walker's owed-epoch pick, ``'0`` becomes ``'1``) is
  equivalent. The pick is read only in a cycle in which some epoch is owed, and
  then the loop below the default sets it. ``dv/mutants/proofs/m62.eqy`` proves
  ``vgd_sgl_read`` with the fault equal to the design, with the SAT strategy on
  each of its 343 partitions. The pick and ``release_load`` are left unmatched,
  because the pick differs by design while nothing is owed, and a matched
  ``release_load`` would be cut free of the owed counts. As a check of the proof
  itself, the same script given a fault that picks the neighbouring epoch
  (``e ^ 1``) failed on the partitions of ``owed``. The proof was written while
  run 1 was going, and the script read it when it counted the row.
* m71 (``sq_write_even`` reset to 1 in the submission engine) writes the even
  SQ bank and the page RAM of list reads in reset and in the first cycle after
  it, at the row and tag that the write registers hold. A drive reads only
  entries behind a doorbell, and after a reset each of those is written again
  first, so the only effect at the ports is that ``idle`` rises a cycle late
  after every reset. The submission engine's testbench did not look at
  ``idle``. It now checks ``idle`` in every cycle against the unit's rule, and
  the new test ``sub_idle`` adds quiet stretches after resets and drains
  (Submission engine, section Unit testbench). The unmutated design passed all
  seven tests of ``dv/unit/sub/run.sh``, and run 3 killed m71 in the first test,
  at cycle 7.

The runs below are older and a record of the commits named.

In the CI run of commit ``cf8a2a6``, whose RTL is that of the release,
``make mutants`` ran all 51 rows of the table and printed ``51 passed, 0
failed``. Every baseline passed, and no row ended with a build error, a line
that no longer matches or a time-out. 48 rows were killed, m53 was proved
equivalent by ``proofs/m53.eqy``, and m24 and m37 are waived as listed in
``dv/mutants/waivers.tsv``. m11 was killed by ``load_sizing``, and m47 and m50 by
the inbound testbench ending without its summary line, as in the runs below. The
result line of m18 (ATC, read-only build) names a segmentation fault of the ATC
testbench, which came after ten of its tests had failed on the cycle watchdog,
so the row counts as killed by the watchdog. m49, whose line moved with the
registered group of the inbound counter's done pick, was killed by
``random_power_up_1``.


In the CI run of commit ``8000bb8``, ``make mutants`` ran all 51 rows of the
table and printed ``50 passed, 1 failed``, so the target failed and ``.ci/run``
stopped with it. Every one of the 15 baselines passed, and no row ended with a
build error, a line that no longer matches or a time-out.

=========== ===== ===========================================================
Result      Rows  Rows named
=========== ===== ===========================================================
killed      47    every row not named below
equivalent  1     m53, by the eqy proof ``proofs/m53.eqy``
waived      2     m24 and m37, as listed in ``dv/mutants/waivers.tsv``
survived    1     m11
=========== ===== ===========================================================

m11 (ring, ``if (fetch_state == FETCH_LOAD)`` becomes ``!=`` at line 178 of
``vgd_ring_fetch.sv``) survived ``dv/unit/ring/run.sh ro``, whose 16 tests all
passed with the fault, although the earlier counts below had it killed. m47 and
m50 were counted as killed because the inbound testbench ended without its
summary line in both builds, after 86 and 10 passing tests. The testbench's own
logs were removed with the copies, so what ended it was not read in that run.
The killing line of every other row was in the ``results.tsv`` of that run.

The ring unit test ``load_sizing`` was then added for m11. It sizes every
descriptor read from the ring state of the load cycle.

The three rows were run again on commit ``264d7ac``, whose RTL is that of the
release (``f44da44``), with
``taskset -c 0,1 dv/mutants/run.sh --ids "m11 m47 m50" --jobs 1 --keep``. The
run used the script's default wall-clock limit of 300 s and kept the copies, so
the testbenches' own logs could be read. Both baselines passed, with 98
inbound tests and 17 ring tests. The script printed ``1 passed, 2 failed``.

===== ===== ========= ==========================================================
Row   Unit  Result    What ended the test
===== ===== ========= ==========================================================
m11   ring  killed    ``load_sizing``, the only one of the 17 ring tests to fail:
                      ``ring 1 read at 1001000000 len 1, expected 1001000000 len
                      2 from head 0 tail 5 fetch 0 outstanding 0 (cycle 1127)``
m47   inb   time-out  read-only build: ``vgd_inb_checker.sv:147: Assertion
                      failed`` in ``random_power_up_3``, after 43 passing tests;
                      the limit was then reached while the read-write testbench
                      was built
m50   inb   time-out  read-only build: ``vgd_inb_checker.sv:225: Assertion
                      failed`` in ``miss_fill``, after 5 passing tests; the limit
                      was then reached while the read-write testbench was built
===== ===== ========= ==========================================================

m11 is therefore killed by ``load_sizing``. A time-out is no kill, so this run
does not count m47 and m50 as killed, although each fault fired a bound
checker assertion of the inbound router in the read-only build. The assertion
at line 147 requires the unit's outputs to be quiet in every cycle after an
edge with the registered reset low, which the stage-two valid of m47, left out
of the reset, breaks from a random power-up state. The assertion at line 225
forbids a miss ticket to be sent while its fill is owed. The inbound
``run.sh`` prints only the PASS and FAIL lines of its testbench, so the
script's detail for these rows is ``FAIL inb_run ended without its summary``
and the assertion is read in the testbench's log of the kept copy.

m47 and m50 were then run with the same RTL and testbenches and the limit of
``make mutants``, as
``taskset -c 0,1 dv/mutants/run.sh --ids "m47 m50" --jobs 1 --wall 900``,
without keeping the copies. The inbound baseline passed again. m47 was killed.
The testbench ended without its summary line in both builds, each time after
``random_power_up_2`` and 43 passing tests, as in the first run and in the run
of ``8000bb8``. m50 was killed in the same way, each time after ``fence`` and 5
passing tests. The script printed ``2 passed, 0 failed``. The logs of the testbenches were not
kept in this run, so what ended them there was not read. In the read-only build
it was the assertion above in the first run, which stopped in the same test, and
the read-write build was read in neither run.

The inbound testbench now records a failed assertion of its bound checker as a
failure of the test that is running, and its ``run.sh`` prints the simulator's
message under that test's result line. A copy of the tree with an assertion added
to the checker that fails at the first B response (a deliberate test fault, not
committed) printed ``FAIL decode_errors cycle 12: assertion failed in the
checker`` followed by the message, where the script before the change printed
only ``FAIL inb_run ended without its summary``. m47 and m50 were then run on
commit ddae7a2 with
``dv/mutants/run.sh --ids "m47 m50" --jobs 1 --wall 900 --keep``, which printed
``2 passed, 0 failed``. m47 was killed by ``random_power_up_3`` with the message
of the assertion at line 147, and m50 by ``miss_fill`` (``ticket reused before
its fill``, in the cycle in which the assertion at line 225 failed).

The results below are older than the run of ``8000bb8`` and are a record of the
commits named.

The 42 rows that the table held before the fifth draw stood at 40 killed and 2
waived (m24 and m37) when ``make mutants`` last counted them before that draw,
on a commit that this document does not record. m24 (the AxUSER of an idle
read channel) and m37 (a two-bit count compared only for equality) are waived
as equivalent by reading the RTL. No equivalence proof was run for them. They were not run again with
the fifth draw. Four of them (m1, m38, m9 and m40) have left the table since.

The 13 rows of the fifth draw were first run on commit ``c68a46d``, the table's
own commit, with ``dv/mutants/run.sh --ids "m46 ... m58" --jobs 3 --wall 900``.
Nine were killed, m47, m49 and m53 survived, and m48 reached the wall-clock
limit. After the new test, the proof and a faster end of failing inbound tests,
all 13 were run again in the same way on commit ``85a4b75``, which printed
``13 passed, 0 failed`` after 19 minutes. The results and times below are those
of the second run. They are a record of commit ``85a4b75``: later commits
registered the reset at every unit and changed the inbound router's staging
(moving the line of m48), so they are not results of the current RTL. A time is the row's build and test, from the copy to the
result, with three rows at once on six CPUs (``taskset -c 2-7``) of a machine
whose load from other jobs was between 11 and 25.

===== ===== ======= =================== ========== ====== ================================================
Row   Unit  Kind    Operator            Result     Time   Caught by
===== ===== ======= =================== ========== ====== ================================================
m46   inb   control constant-by-one     killed     204 s  ``cqe_forward``, a good CQ beat answered SLVERR
m47   inb   control drop-reset          killed     297 s  ``random_power_up_3``, a burst never accepted
                                                          answered after reset
m48   inb   control swap-equality       killed     242 s  ``miss_fill``, filled bursts on the wrong route
m49   inb   control drop-reset          killed     310 s  ``random_power_up_1`` to ``_4``, PRP list read
                                                          of a tag without a command forwarded
m50   inb   data    swap-bitwise-and-or killed     166 s  bound checker assertion: a miss ticket sent
                                                          while its fill is owed
m51   inb   data    constant-by-one     killed     321 s  ``fence``, idle tag not answered in 12 cycles
m52   inb   data    constant-by-one     killed     300 s  ``aperture_reads`` drain watchdog
m53   inb   data    swap-plus-minus     equivalent 259 s  eqy proof ``proofs/m53.eqy``, 108 s more
m54   split control swap-and-or         killed     109 s  ``split_random_light_backpressure``
m55   split data    swap-plus-minus     killed     125 s  ``split_random_light_backpressure``
m56   ats   control drop-reset          killed     42 s   ``reset_mid_traffic``
m57   rcv   control invert-condition    killed     77 s   ``rcv_containment``
m58   ats   data    swap-bitwise-and-or killed     38 s   ``inv_sweep``
===== ===== ======= =================== ========== ====== ================================================

The baselines took 289 s (inbound router), 184 s (splitter), 93 s (recovery)
and 46 s (ATS engine). Every inbound row builds its testbench twice, for the
read-only and the read-write build. No row was timed on two cores, where the
builds get fewer compile jobs and rows run one or two at a time.

The rows that were not killed in the first run were answered as follows.

* m47 (``s2_valid`` left out of the decode pipeline's reset) and m49 (``live``
  left out of the tag state's reset) survived, because the testbench built its
  model with every flop at zero. The unit document requires every control flop
  to be reset, so the inbound testbench now runs ``random_power_up_1`` to
  ``_4``, which start the model from four random states (the simulator's random
  reset, seeds 7,919 to 31,676) and check the outcome as usual. m49 fails all
  four, with a PRP list read of a tag that has no command forwarded. m47 fails
  state 3, in which the stage-two valid left high by the power-up sends a burst
  that was never accepted, and the other three states pass it.
* m48 (fills of the other route pushed into a route's ready queue) failed 16
  inbound tests in the first run, but each failing test ran on until its drain
  limit, and the testbench reached the 900 s wall-clock limit, which is no
  kill. A test of the inbound testbench now ends in the cycle after its first
  failed check.
* m53 (``now - 256`` becomes ``now + 256`` in the timer wheel) is equivalent,
  because the wheel index is nine bits wide. ``dv/mutants/proofs/m53.eqy``
  proves ``vgd_inb_wheel`` with the fault equal to the design, with the SAT
  strategy on each of its 844 partitions. As a check of the proof itself, the
  same script given ``now + 256 + 1`` failed on the partition of
  ``read_index``.

CI run
------

``.ci/run`` was run on a clean clone of commit ``cf8a2a6``, whose RTL is that of
the release, with an empty home folder (``env -i PATH=$PATH HOME=$(mktemp -d)``),
on all eight CPUs of a machine with no other work. It passed. The times below
are those of the script's ``took`` lines. The steps took 1,296 s (21.6 minutes)
of wall time together, 6,407 s of user CPU time and 388 s of system CPU time.
The whole script, with the installation of ccache from Debian's packages, took
21.7 minutes. The target is 30 minutes on eight cores and under 120 minutes on
two.

==================================================== ====== ======== ========
Step                                                 Wall   User CPU System
                                                                     CPU
==================================================== ====== ======== ========
``make lint``                                        19 s   18 s     0 s
``make elab``                                        5 s    4 s      0 s
``make formal`` (19 proofs)                          203 s  641 s    7 s
``make test`` (742 tests and the known failure)      512 s  3292 s   138 s
``make coverage`` (report from the data of the test) 15 s   14 s     0 s
``make mutants`` (51 rows)                           542 s  2438 s   243 s
==================================================== ====== ======== ========

The same commit was run again on two CPUs (``taskset -c 0,1``, so ``nproc`` and
the default ``JOBS`` were 2) of the same machine, from its own clean clone with
a cold compiler cache, while documents were edited. It passed in 50.7 minutes.
The steps took 3,038 s together, 5,545 s of user CPU time and 335 s of system
CPU time.

==================================================== ====== ======== ========
Step                                                 Wall   User CPU System
                                                                     CPU
==================================================== ====== ======== ========
``make lint``                                        23 s   23 s     0 s
``make elab``                                        5 s    4 s      0 s
``make formal`` (19 proofs)                          344 s  669 s    7 s
``make test`` (742 tests and the known failure)      1451 s 2784 s   114 s
``make coverage`` (report from the data of the test) 12 s   11 s     0 s
``make mutants`` (51 rows)                           1203 s 2054 s   214 s
==================================================== ====== ======== ========

An earlier run, on commit ``8000bb8``, was also made on two CPUs (``taskset -c 2,3``)
of a machine shared with other work. It took 2,090 s (34.8 minutes) of wall time
over its steps, with ``make test`` at 1,136 s for 737 tests and ``make mutants``
at 710 s, and failed in ``make mutants`` on the surviving row m11 (Mutants,
Results), after every earlier step had passed. In the runs on two CPUs the
compiles of the two top-level coverage testbenches are the longest part of
``make test``, and in ``make mutants`` the cold build of the write-path baseline
holds back the write-path mutants, which start only after it.

The RTL with scatter-gather lists was run the same way, on a clean clone of
commit ``bc3ec77`` with an empty home folder on all eight CPUs of a machine
with no other work. It passed in 30.9 minutes, including the installation of
ccache from Debian's packages. The steps took 1,800 s of wall time together,
8,195 s of user CPU time and 598 s of system CPU time. It was not run on two
CPUs.

==================================================== ====== ======== ========
Step                                                 Wall   User CPU System
                                                                     CPU
==================================================== ====== ======== ========
``make lint``                                        29 s   28 s     0 s
``make elab``                                        4 s    4 s      0 s
``make formal`` (20 proofs and 2 bounded checks)     316 s  777 s    10 s
``make test`` (899 tests and the known failure)      663 s  4294 s   213 s
``make coverage`` (report from the data of the test) 10 s   10 s     0 s
``make mutants`` (62 rows)                           778 s  3082 s   375 s
==================================================== ====== ======== ========

The present RTL (split source pages, record page requests, the containment
release and the ATC fill hold) was run the same way on a clean clone of commit
``3d547aa`` with an empty home folder, on eight CPUs that two unit layouts and a
soak were also using. It passed in 20.4 minutes of wall time, with 4,711 s of
user CPU time and 339 s of system CPU time. It was not run on two CPUs.

==================================================== ====== ======== ========
Step                                                 Wall   User CPU System
                                                                     CPU
==================================================== ====== ======== ========
``make lint``                                        21 s   21 s     0 s
``make elab``                                        2 s    2 s      0 s
``make formal`` (20 proofs and 2 bounded checks)     170 s  500 s    8 s
``make test`` (943 tests and the known failure)      562 s  2754 s   121 s
``make coverage`` (report from the data of the test) 10 s   7 s      0 s
``make mutants`` (61 rows)                           453 s  1422 s   206 s
==================================================== ====== ======== ========

With the tests of the clear range, a clean clone of commit ``50f5eeb`` was run
the same way with an empty home folder on eight CPUs, which a run of three
top-level tests on another copy also used during ``make formal``. It passed in
27.3 minutes of wall time over its steps, with 7,169 s of user CPU time and
467 s of system CPU time. A clean clone of commit ``6d52581``, whose tests share
one request log, passed the same way on eight otherwise idle CPUs in 28.5
minutes (lint 23 s, elab 4 s, formal 314 s, test 611 s with 1,022 tests and the
known failure, coverage 15 s, mutants 740 s), with 7,878 s of user CPU time and
489 s of system CPU time. Neither was run on two CPUs. With the registered
read mark of the inbound router, a clean clone of commit ``ee22c21`` passed the
same way on eight otherwise idle CPUs in 26.7 minutes (lint 22 s, elab 3 s,
formal 269 s, test 553 s with 1,023 tests and the known failure, coverage 13 s,
mutants 742 s), with 7,305 s of user CPU time and 470 s of system CPU time. It
was not run on two CPUs.

==================================================== ====== ======== ========
Step                                                 Wall   User CPU System
                                                                     CPU
==================================================== ====== ======== ========
``make lint``                                        21 s   20 s     0 s
``make elab``                                        3 s    2 s      0 s
``make formal`` (24 checks)                          332 s  912 s    11 s
``make test`` (1,022 tests and the known failure)    528 s  3654 s   151 s
``make coverage`` (report from the data of the test) 11 s   11 s     0 s
``make mutants`` (62 rows)                           744 s  2570 s   305 s
==================================================== ====== ======== ========

Design review coverage
----------------------

The Design review document lists every finding of the two reviews, the later
findings in the RTL and the specification, the timing and layout cases and the
recovery and testbench cases, each with the tests and runs that cover it and
what they check.

Known gaps
----------

* The invalidation bound is measured from the last B of any translated write,
  because the clear is not visible at the ports. Under steady traffic that B is
  close to the completion, so the check is weak there. It is exact only when no
  write is in flight.
* Case 8 of the findings from the top-level tests (Findings from the top-level
  tests, section Invalidation and page requests) is not marked closed, and case
  10 is marked closed only for ``random_recovery``. Case 9 is closed for
  ``throughput_invalidate`` by a REPLAY_LIMIT of 15 chosen from seed 51, so a
  seed that moves more pages of one request would end it REPLAY_EXHAUSTED, as
  specified, and fail the test.
* throughput_invalidate prints its rate and replay count but checks no rate.
* For a command submitted more than once, the outcome tracker checks only that
  every byte landed at least once with the right value.
* No top-level test checks that other drives go on while a page response is
  slow. prq_failure_mid_command checks only that the drive of the waiting
  request keeps writing.
* The power tests clock the stopped cycles themselves, outside the environment's
  step and its ready checks.
* The re-send bound of ``inv_latency_random`` sees only the ports. A page that
  cannot be cached because its set is full of pinned ways is asked for again
  and counts as sent again, and every sweep open during a chain is counted as
  covering it, because sweeps that share a lap cover their merged range.
  Staging timeouts are reported rather than failed, because the specification
  bounds the answer only for a lone miss and the time a miss spends in the
  bridge before its request is sent is not visible at the ports.
* The count of seven host pieces that may wait for a stalled ``m_up`` was
  found by runs of the design with 4 to 8, 12, 16 and 24 host pieces and then written into the interface
  specification (Write path, Source reads), so no test checks it against an
  independent figure. How the count was found is given in the Design review
  document, section Recovery and testbench cases, case 8. Beats return to the
  drives in AR order, so the HBM rate behind a stuck host read is bounded by
  the reads outstanding, and ``write_hbm_reads_m_up_stalled`` checks that those
  reads are served rather than a rate. ``write_hbm_reads_m_up_stalled_limit``
  checks only that held pieces go once ``m_up`` takes reads again, not that
  they are held.
* The write-path tests change source memory only by page moves, never by a
  write during a test.
* The rule for data written after a completion entry (Inbound access rules) was
  measured by a sweep of the AW from 0 to 60 cycles after the entry's last
  beat, with nothing else queued. It was run once and is not in the suite.
  Every AW up to 8 cycles was accepted, and ``data_after_cqe_refused`` checks
  the refusal at 9. That a write arriving after the tag has been placed for
  its next command is taken as a write of that command was read from the RTL,
  and no test drives it.
* The random power-up test of the reorder buffer (``random_state``) most likely
  runs its four states from one start state. Verilator takes a model's
  reset values from the thread's context, which is fixed by the first model
  built, so the seeds of the later contexts are not used. This was found by
  reading the simulator's runtime and by a trial in the ATS testbench that was
  not kept. The reorder buffer's test itself was not run to confirm it.
* The interrupt check allows 16 cycles from a record's B to its group bit. The
  specification says the output is registered but gives no bound.
* The walker cases are counted by the scoreboard and printed by each test, but
  ``make coverage`` neither collects nor judges them.
* In development runs of ``sgl_rules_walk``, the second segment of each of 15
  requests waited for a translation that the agent held back for 1,500
  cycles, or in another run for a page response after 2,500 cycles. Until the
  waits ended, the bridge placed one command for the 30 Data Blocks of their
  first segments. The specification has the request wait for a page response
  and does not bound the effect of a late translation, so no test fails on it,
  and the walk-error tests put their commands in flight with slow segment
  reads instead. Requests on other drives do go on while a list waits for a
  segment's page response (``sgl_segment_wait_others``).
* The memory models tell walks apart by their beats, so two open walks may not
  share a 128-byte beat of list memory. The builder never lays lists out so,
  and the models fail a test that does.
* No test gives a zero-length Data Block an address that is not a multiple of
  the LBA size, because the specification does not say whether the rule for
  Data Block addresses covers it.
* The scoreboard cannot tell which of several failing commands the bridge saw
  first when a translation fault and a drive error meet in one request, so it
  accepts either status.
* Three recovery cases are not brought about at the ports in a way that tells
  the design before their fixes from the design after them, so their tests pass
  on both. The recovery and completion unit tests show these fixes.

  A command found while an event of the recovery unit waits for its consumer
  was seen once, in ``timeout_bound_events_stalled``, but no stall at the ports
  held an event long enough to push a finding past TIMEOUT + 1,100 cycles. With
  every stall tried, every command was found within that bound: the three that
  ``timeout_bound_events_stalled`` keeps, and in development runs of it
  one-beat inbound bursts at full rate, m_mem W or B held, m_up B after 4,000
  cycles, back-to-back register writes, Aborts answered after 3,000 or 5,000
  cycles under an Abort Command Limit of 0, an idle hysteresis of one cycle, and
  one run with writes refused, s_axi B and R held and translation requests
  refused at once under one-beat inbound bursts.

  An abort that meets its command's fence completion needs the command to
  become done in the abort's own cycle. At the ports only the entry and the
  write acknowledgement can be moved. An entry that arrives before the command
  is found keeps it from being found, and for every entry from the first cycle
  at which the command is found, the abort reached the completion engine before
  the command became done, at each of 45 B releases from 4 cycles before the
  entry to 40 after it (all TIMEOUT, none seen by the completion checker). The
  specification lets an abort trail its finding by more than a few cycles only
  when the other units take the recovery unit's events slowly, and none of
  these stimuli did so. The ends of many commands of a contained drive do
  (Containment), and no test combines them with a finding. A development run that also sent a burst
  of 32 stale entries from another drive, at one of seven cycles from 12 before
  to 2 after the first entry cycle at which the command is found, with the
  entry at each of the 11 cycles from that one on, ended TIMEOUT in all 77
  phases with no meeting.

  A completion entry for a command that containment has ended is not seen at
  the ports. The drive's accesses are refused from the cycle CONTAINED reads one, and an
  inbound write racing a containment is handled wholly before or after it
  (Ordering). A burst of entries whose AW was taken before the containment,
  with its W beats held until 100 cycles after it, was still handled as before
  it, so its last entry completed its command.
* The unit testbenches of the completion engine, inbound router, recovery unit,
  register file, ring and splitter leave the unit's ``idle`` output
  unconnected, so a fault that changes only ``idle`` in those units is left to
  the top-level power tests. The submission engine's testbench checks ``idle``
  in every cycle since mutant m71 (Mutants, Results).
