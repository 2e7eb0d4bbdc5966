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
"planned", nothing has been run.

Testbench
---------

Every model is a ``ClockedModel``. In each cycle the harness calls ``drive()`` on
every model, evaluates the design, calls ``sample()`` on every model, and then
raises the clock. A model sets inputs only in ``drive()`` and sees a transfer in
``sample()`` as the rising edge will, where valid and ready are both high. The
harness has a cycle watchdog per test, so a hang fails the test by cycle count,
not by wall clock.

================================= =============================================
Part                              Role
================================= =============================================
Harness and host driver           register programming, ring memory, reset,
                                  watchdog, test registry
NVMe drive models (8)             fetch commands and PRP lists, write data in
                                  split and reordered bursts, post completions,
                                  fail commands on request
Memory models (HBM, host)         answer descriptor reads, take data and record
                                  writes, report each write to the agent and
                                  the scoreboard
Translation agent                 page tables, translation completions,
                                  invalidations, page-request responses
Reference model                   predicts each request from its descriptor
Scoreboard                        checks observations against predictions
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
specification defines as not present.

The agent fails the test when a request id is reused while outstanding, when a
request arrives without a PASID, when an invalidation completion names an itag
that is not in flight, or when a page-request group opens beyond the group
credits.

Invalidations are queued by the test or drawn at random (range, whole PASID or
global). A random range invalidation can first move the page to a new frame.
The old frame is then retired: once the invalidation completion is sent, any
write that a memory model reports to that frame fails the test, and the
completion itself fails the test if a write to the frame is still
unacknowledged. The latency of each invalidation is measured from the
``ats_inv`` handshake to the ``ats_invcpl`` handshake that carries its itag and
must not exceed 1,000 cycles plus the drain. The drain is the time from the
``ats_inv`` handshake to the last B response of a write to a covered frame.

Page-request groups are collected until ``last``. The response comes after a set
latency and plus jitter, with code 0, 1 or 15 by set percentages or by a test's
own handler. On success the default handler maps the requested pages.

The invalidation and page-request channels are held idle by the design in this
release, so these parts of the agent have only been compiled and run against an
idle port.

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
cpl_va without write translation     ring halts with CPL_FAULT, no record
command cuts                         first of request end, translation page
                                     end, next 128 KiB virtual boundary, MDTS
destination page not present or      TRANSLATION_FAULT after the commands cut
failed                               before it
PRP1, PRP2, PRP list                 for a given tag, entry i is page i + 2
                                     counting the first page as 1
data placement                       physical address and port of every
                                     destination byte, value from the drive's
                                     LBA contents
record                               tag, status, done, ring, detail, address
                                     and port
interrupt                            descriptor flag and ring enable, or any
                                     halt
==================================== ==========================================

The model reads translations at the time of prediction. A test that moves a page
while the request is open tells the scoreboard, which then accepts either frame.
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
faulty one to be caught.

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
end of test                    every request ended with a record or its
                               predicted halt, every predicted command fetched
============================== ================================================

A request that the test marks for replay may end with REPLAY_EXHAUSTED and may
miss bytes.

Boundary checkers
-----------------

``vgd_top_checker`` is bound to ``vgd_top`` by ``dv/checkers/vgd_top_bind.sv``,
and the file list is ``dv/checkers/checkers.f``. Traffic rules are disabled in
reset. The reset rules have no disable.

============================ ==================================================
Group                        Properties
============================ ==================================================
reset                        every valid and ready output low and irq_group
                             zero in every cycle rst_n is low
response readiness           m_mem and m_up bready and rready high in every
                             cycle rst_n is high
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
ats_inv, ats_invcpl          completion names only open itags
ats_prq, ats_prgrsp          open groups below PRG_CREDITS, taken from the
                             register writes seen on s_axil
this release                 invalidation and page-request channels idle,
                             Q-channel in the run state
============================ ==================================================

The specification requires completions to be accepted within a bounded number
of cycles but gives no figure. The checker uses 64, which is its own choice.

The checkers are clean under ``verilator --lint-only -Wall`` and slang with a
port-only stand-in for ``vgd_top``. Against the real RTL the lint could not run
yet because the RTL does not elaborate.

Top-level tests
---------------

All tests below are planned. The top-level test environment owns their names
and code.

=============================== ===============================================
Test                            Stimulus and checks
=============================== ===============================================
example read                    the requirements' example request; scoreboard
                                and checkers
random reads                    64 rings, 8 drives, random sizes, page sizes,
                                local and host frames, random back-pressure on
                                every port and translation channel
validation                      one descriptor per detail code, in the order of
                                the specification, plus CPL_ALIGN and
                                CPL_FAULT halts
drive errors                    failed, split, reordered and duplicated
                                completions, stale CIDs; record status and
                                counters
translation errors              UR, CA and not-present destination pages at
                                first, middle and last command
inbound refusals                every row of the inbound access rules
reset in traffic                reset at random cycles during random reads,
                                then an access in the first cycle after reset
large requests                  one request of more than 1,024 commands, and
                                32 concurrent large requests
cold pages                      one page in sixteen cold at 800 ns; replays
                                counted and REPLAY_EXHAUSTED allowed
=============================== ===============================================

Cover points
------------

The bound checkers cover a transfer and a stall on every channel, a two-beat
inbound write, a refused inbound write, a doorbell, translation-completion
back-pressure, all 32 translation ids outstanding, an interrupt edge, a Q-channel
request and a register write in the first cycle after reset. Coverage is read
from the coverage database of the coverage target. None has been collected yet.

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
invalidation within 1,000 cycles   agent latency check on every invalidation
plus the drain
95% of flop bits gated after       planned with the power manager
2,000 idle cycles
inbound write accepted within 16   planned with the power manager
cycles of wake
================================== ============================================

No target has been measured yet.

Mutants
-------

``dv/mutants/draw.sh`` draws one-line faults with ``shuf`` over the lines of the
units' RTL (every ``rtl/<unit>/*.sv`` except the package, interfaces, library,
top level, checkers and binds), half on control lines, and picks each fault
from a fixed list of operators: invert a condition, swap ``==`` and ``!=``,
change a constant by one, swap ``&&`` and ``||``, drop a reset assignment,
change ``<`` to ``<=``, and swap two state names. Rows are appended to
``dv/mutants/mutants.tsv`` with the unit, file, line, old and new text,
operator, line kind and the test named for the unit (or the top-level test).
The table has not been drawn yet.

``dv/mutants/run.sh`` applies each row to its own copy of the repository under
``build/mutants``, builds it and runs the named test with the cycle watchdog.
The named test must pass on an unmutated copy first. A test failure is a kill.
A build error, a line that no longer matches and a wall-clock time-out are
reported as not decided and never count as kills. ``--units`` runs only the
rows of the given units, so a unit's rows join CI when its own tests pass. At
most two survivors can be waived, each with a reason in
``dv/mutants/waivers.tsv``. Both scripts were tried on a throwaway copy with
a toy unit and a temporary table, which gave kills, survivors, a waiver, a
build error and a stale line as expected.

Design review coverage
----------------------

=== ============================================= ==============================
#   Finding                                       Test
=== ============================================= ==============================
1   epoch counted after the translation read      planned: invalidation on each
                                                  cycle of the hit pipeline
2   record translation held for the request       planned: invalidate the record
                                                  page mid-request
3   refill installs after a clear                 planned: refill against probe
                                                  and sweep
4   tags held until the request completes         large requests
5   splitter slots held through other waits       planned: hung drive with slow
                                                  page responses
6   epoch wraps while an older epoch drains       planned: back-to-back
                                                  invalidations, long B latency
7   invalidation budget with 32 in flight         planned: 32 in flight, worst
                                                  mix
8   staging timeout below translation latency     cold pages
9   staging needs two accesses per cycle          28 GB/s target, cold micro-TLB
10  per-tag counter update rate                   28 GB/s target, B on both
                                                  masters
11  Abort flood on a hung drive                   planned with recovery
12  pin count underflow                           planned with invalidation
13  late DMA after re-enable                      planned with containment
=== ============================================= ==============================

Known gaps
----------

* The RTL does not elaborate yet, so no checker, model or scoreboard has run
  against the design.
* The agent's invalidation and page-request paths, and the retired-frame check,
  have been compiled but not exercised, because the design holds those
  channels idle.
* The interrupt check allows 16 cycles from a record's B to its group bit. The
  specification says the output is registered but gives no bound.
* The scoreboard cannot tell which of several failing commands the bridge saw
  first when a translation fault and a drive error meet in one request, so it
  accepts either status.
