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

The specification requires ``ats_tcpl_ready`` high from the second cycle after
reset. The checker allows 64 cycles for a completion to be accepted, which is
looser than the specification.

The checkers are clean under ``verilator --lint-only -Wall`` together with the
RTL, and every top-level test runs with them bound.

Top-level tests
---------------

The tests are listed with their seeds in ``dv/tests/top/tests.list`` and run by
``make test``. Every test runs with the bound checkers, the scoreboard and the
memory models' landing checks, from random initial state.

================================ ================================================
Test                             Stimulus and checks
================================ ================================================
example_descriptor (and _64k,    the requirements' example request in 4 KiB,
_2m, _host)                      64 KiB and 2 MiB pages and into host memory;
                                 every byte, the record and the interrupt
descriptor_validation            one descriptor per detail code, in the order
                                 of the specification
halt_cpl_align, halt_cpl_fault,  each ring halt cause, HEAD, STATUS and the
halt_fetch_error,                interrupt
halt_record_error
drive_error_status               NVMe errors with and without DNR; record status
                                 and nvme_status
translation_fault                error completions for a destination page
data_write_error                 an error B on a data write
inbound_refused_accesses         the rows of the inbound access rules
random_traffic (two seeds),      random requests over rings, drives, page sizes
random_traffic_backpressure      and frames, with and without back-pressure
backpressure_m_mem, _m_up,       back-pressure on each port and on the agent
_s_axi_responses, _s_axi_b,
_s_axil_and_agent
reset_mid_traffic (three seeds)  reset at a random cycle in traffic, then an
                                 access on every port in the first cycle after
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
throughput_warm, throughput_cold the throughput targets below
================================ ================================================

The staging timeout and a completion entry arriving while its data waits in
staging cannot be forced from the ports, because pre-translation keeps every
inbound translation cached. The inbound router's unit testbench covers both.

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

Measured by ``make test``: ``throughput_warm`` absorbed 28.14 GB/s with inbound
ready low on 0.00% of the cycles in which data was offered, and
``throughput_cold`` absorbed 28.14 GB/s. Each measures a 30,000-cycle window with
eight drives at 100 us latency, in which the link offered 84.5 bytes per cycle.
The other three targets wait for the invalidation engine and the power manager.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 30 one-line RTL faults. They
are deliberate test bugs, and the table header says so. Each row gives the unit,
file, line, old and new text, operator, line kind and the test that must catch
the fault, which is the unit's own testbench ``dv/unit/<unit>/run.sh``. The table
was drawn once, from commit ``c943895``, with::

   dv/mutants/draw.sh --seed 1 --commit HEAD --only inb=vgd_inb_decode.sv,vgd_inb_count.sv

``draw.sh`` takes the lines of ``rtl/<unit>/*.sv`` other than packages,
checkers and binds (interfaces, library and top level live outside the unit
folders). A line is a control line when it holds a condition, a comparison, a
case label, a state name, a reset assignment, a one-bit constant, or an
assignment to a flag such as a valid, ready, enable, hit or fire. Every other
line is a datapath line. Fifteen rows are drawn with ``shuf`` from each kind,
shared out over the units in proportion to the lines of their files, and the
operator of each row is picked with a seed of its own from those that apply to
its line.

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

The inbound router was being extended with its staging buffer when the table
was drawn, so its rows come only from the decode and counter files and its
share is two rows. A row whose line has moved is applied at its new place. A
row whose line is gone, or whose fault does not build, is taken out of the
table, and a later draw (same command, another seed and ``--count``) adds rows.

``dv/mutants/run.sh`` copies the repository once for each row under
``build/mutants``, applies the fault to the copy and runs the row's test, up to
``nproc`` copies at a time. Each test named in the selected rows is also run on
an unmutated copy, and a row counts only if that baseline passes. A failing
check, a bound checker assertion, a crash of the simulation or the
testbench's own cycle watchdog is a kill. A build error, a line that no longer matches, and the 300 s wall-clock
limit of one build and test are never kills. ``--units`` runs the rows of some
units only. The last line is ``N passed, M failed``, where killed and waived
rows pass and survivors, time-outs and baseline failures fail.
``dv/mutants/waivers.tsv`` holds at most two waived rows, each with its reason.

Results
~~~~~~~

All 30 rows were run with ``dv/mutants/run.sh`` on commit ``3e16627`` on 8
cores, which printed ``29 passed, 1 failed`` in 617 s. The machine was shared
with other simulation jobs during the run. Every row but m23 had finished
after 470 s, and m23 ran into the wall-clock limit.

===== ===== ======= =================== ========== ======================================
Row   Unit  Kind    Operator            Result     Caught by
===== ===== ======= =================== ========== ======================================
m1    atc   control swap-bitwise-and-or killed     ``inbound_basic`` lookup check
m2    atc   control invert-condition    killed     ``probe_sizes`` answer check
m3    atc   control swap-and-or         killed     ``invalidate_global``
m4    atc   control swap-and-or         killed     ``miss_merge`` cycle watchdog
m5    cpl   control invert-condition    killed     bound checker assertion
m6    cpl   control swap-and-or         killed     ``small_queues_wrap``
m7    cpl   control constant-by-one     killed     ``directed_one_drive``
m8    inb   control invert-condition    killed     ``decode_errors``
m9    port  control swap-and-or         killed     ``up_random`` reset check
m10   regs  control swap-state          killed     unique-case assertion
m11   ring  control swap-equality       killed     ``random_traffic_a``
m12   ring  control swap-equality       killed     ``basic_flow``
m13   split control swap-and-or         killed     ``split_random_heavy_backpressure``
m14   split control swap-state          killed     ``split_random_light_backpressure``
m15   sub   control swap-and-or         killed     bound checker assertion
m16   atc   data    constant-by-one     killed     bound checker assertion
m17   atc   data    constant-by-one     waived     equivalent, see below
m18   atc   data    swap-bitwise-and-or killed     ``inbound_basic`` cycle watchdog
m19   atc   data    constant-by-one     killed     ``probe_sizes`` answer check
m20   cpl   data    constant-by-one     killed     bound checker assertion
m21   cpl   data    constant-by-one     killed     ``directed_one_drive``
m22   cpl   data    constant-by-one     killed     ``directed_one_drive``
m23   inb   data    constant-by-one     time-out   not decided, see below
m24   port  data    constant-by-one     waived     no transfer carries it, see below
m25   regs  data    constant-by-one     killed     ``w1c_and_counters``
m26   ring  data    swap-plus-minus     killed     ``validation``
m27   ring  data    swap-plus-minus     killed     bound checker assertion
m28   split data    constant-by-one     killed     bound checker assertion
m29   split data    swap-plus-minus     killed     ``split_random_light_backpressure``
m30   sub   data    constant-by-one     killed     bound checker assertion
===== ===== ======= =================== ========== ======================================

No test was added, because no row survived that a test could catch. The answers
to the three rows that were not killed are these:

* m17 (``rerequest_way = '0`` becomes ``'1`` in ``vgd_atc``) is waived as
  equivalent. The default is read only while no re-request is pending, and then
  ``alloc_valid`` is low, so the miss table ignores the re-request fields. This
  was shown by reading the RTL. No eqy proof was run, because ``vgd_atc`` has
  interface ports and would need a wrapper with flat ports.
* m24 (``m_up_aruser`` tied to ``'1`` in ``vgd_up_port``) is waived. The
  upstream read channel is idle in the read-only build, with ``m_up_arvalid``
  tied low, so no transfer carries the field, and the interface specification
  gives no value for it.
* m23 (``s1_decided = '0`` becomes ``'1`` in ``vgd_inb_decode``) makes
  ``miss_fill``, ``miss_fault_replay`` and ``stage_timeout`` fail. The inbound
  testbench then does not finish ``random_misses_seed4`` before the wall-clock
  limit, so the row is not decided and counts as failed. The likely cause,
  not confirmed, is the wait for the AW queue in ``random_traffic``, which has
  no cycle bound.

The inbound testbench now has a cycle watchdog in every test, and m23 is killed
by ``miss_fill``. CI runs every row through ``make mutants``::

   dv/mutants/run.sh --units "regs ring split atc sub inb cpl port"

Design review coverage
----------------------

=== ============================================= ==============================
#   Finding                                       Test
=== ============================================= ==============================
1   epoch counted after the translation read      pipeline model; ATC unit
                                                  tests; top level planned with
                                                  invalidation
2   record translation held for the request       planned: invalidate the record
                                                  page mid-request
3   refill installs after a clear                 pipeline model; ATC unit test
                                                  of refill against probe and
                                                  sweep
4   tags held until the request completes         request_over_1024_commands,
                                                  concurrent_large_requests
5   splitter slots held through other waits       splitter unit test of a
                                                  stalled drive
6   epoch wraps while an older epoch drains       pipeline model; top level
                                                  planned with invalidation
7   invalidation budget with 32 in flight         planned with invalidation
8   staging timeout below translation latency     throughput_cold; inbound unit
                                                  timeout tests
9   staging needs two accesses per cycle          inbound unit test with every
                                                  burst staged; throughput_warm
10  per-tag counter update rate                   throughput_warm, B on both
                                                  masters
11  Abort flood on a hung drive                   planned with recovery
12  pin count underflow                           ATC unit test and assertion
13  late DMA after re-enable                      planned with containment
=== ============================================= ==============================

The cases of the second review of the plan are covered as follows.

=== ============================================= ==============================
#   Case                                          Test
=== ============================================= ==============================
1   late 2 MiB completion after a 4 KiB           message model; ATC unit test
    invalidation in its region                    ``case1_stale_region``
2   merged waiters given a split page             message model; ATC unit test
                                                  ``case2_covered_waiters``
3   uninstalled completion missed by the drain    message model; ATC unit test
                                                  ``case3_walk_invalidate``
4   waiting requests of a contained drive         planned with recovery: a drive
                                                  stops with a full SQ and
                                                  requests waiting for SQ space;
                                                  each completes once with
                                                  DRIVE_CONTAINED after its
                                                  commands drain
5   read-only entry after a write grant           message model; ATC unit test
                                                  ``case5_permission_upgrade``;
                                                  the page-response half is
                                                  planned with page requests
=== ============================================= ==============================

Known gaps
----------

* The agent's invalidation and page-request paths, and the retired-frame check,
  have been compiled but not exercised, because the design holds those
  channels idle.
* The interrupt check allows 16 cycles from a record's B to its group bit. The
  specification says the output is registered but gives no bound.
* The scoreboard cannot tell which of several failing commands the bridge saw
  first when a translation fault and a drive error meet in one request, so it
  accepts either status.
