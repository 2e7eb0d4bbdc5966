ATC
===

The ATC (``vgd_atc``) caches ATS translations for the splitter, the completion
engine, the SGL walker and the inbound router. It holds 2,048 entries in 256 sets of 8 ways, a
16-entry micro-TLB per inbound stream, a 32-entry miss table with merging, the
pin counts and the epoch counters. In the read-write build (parameter
``WRITE_PATH = 1``) it also translates the write path's source reads through a
second set of micro-TLBs (see Write-path port).

Structure
---------

================== ================================================ ==========================
Submodule          Contents                                         Storage
================== ================================================ ==========================
vgd_atc            micro-TLB lookups, flush and idle                flush and idle flops
vgd_atc_answer     answer routing, pins from answers, micro-TLB     answer and install
                   installs                                         registers
vgd_atc_agent      miss and re-request selection, holds             none of its own
                   vgd_atc_rerequest and vgd_atc_miss
vgd_atc_lookup     request registers of pre, record and walk        inbound queue 4 deep
                   lookups, port arbiter, two-stage SRAM pipeline,
                   way compares
vgd_atc_victim     valid bits, tree pseudo-LRU, fill way choice     valid 256 x 8 flops,
                                                                    LRU 256 x 7 flops
vgd_atc_rerequest  cleared pinned ways, their SRAM reads and        256 x 8 flops, one row
                   re-requests                                      of 8 entries
vgd_atc_array      one bank per way, one set per row                8 x vgd_ram_1p 256 x 128
vgd_atc_utlb       one micro-TLB (instantiated once per stream)     16 entries in flops
vgd_atc_read       write-path micro-TLBs, answers, installs and     8 x 16 entries in flops
                   releases (read-write build only)
vgd_atc_miss       miss table, agent requests                       32 entries in flops
vgd_atc_walk       waiter lists and waiter walk                     waiters and links in
                                                                    vgd_ram_1r1w 608 deep
                                                                    (640 read-write)
vgd_atc_fill       install queues and fill engine                   two queues of 32 ids
vgd_atc_pin        pin and unpin queues, read-modify-write of       vgd_ram_1r1w 2,048 x 11
                   counts
vgd_atc_epoch      current epoch, four access counters and four     8 x 16-bit counters
                   read counters, their registered increments and
                   the release registers
================== ================================================ ==========================

An SRAM entry holds the PASID, the virtual page at its own size, the physical page,
the page size and the read and write permissions (128 bits). One bank per way lets
a fill write its entry in one cycle, because the RAM wrapper has no write mask. The
set index is ``atc_set_index(pasid, vpn, size)`` from the package. The entry type,
the SRAM operations, the waiter type and the pseudo-LRU functions are in
``vgd_atc_pkg``.

SRAM pipeline
-------------

One operation is granted per cycle, in this order: invalidation work, fill read or
fill write, inbound or write-path lookup, pre, record and walk lookups, re-request read.
Invalidation work is held back in a cycle that follows an invalidation grant whenever another
requester waits, so it gets exactly one cycle in two under load. In the first stage the granted
operation reads the set (or writes one bank for a fill). In the second stage the
row is compared with the valid bits as they stand in that cycle, and the result is
applied.

================= ==================================================================
Operation         Second stage
================= ==================================================================
inbound lookup    tag, size and write permission compare at the hint size. A hit
                  answers ``fill`` with HIT, refills the stream's micro-TLB and counts
                  the access. A miss reads the sets of the two other sizes in turn,
                  the larger first, and a hit in either answers the same way. After
                  the third read without a hit the request goes to the miss table.
pre, record or    three reads in turn (2 MiB, 64 KiB, 4 KiB sets). The first read
walk              with a permitted hit answers at once, the later ones are ignored.
                  A record or walk hit is counted. After the third read without a
                  hit the request goes to the miss table. A fresh lookup never
                  hits.
fill read         finds an entry for the same page to replace in place
INV_PROBE,        clears the matching ways of the set, the matching micro-TLB entries
INV_SWEEP         and marks overlapping miss-table entries. Cleared pinned ways are
                  marked for a re-request.
INV_GLOBAL        clears every valid bit and micro-TLB entry (no SRAM read) and marks
                  every valid pinned way for a re-request
re-request read   copies the set's marked ways into the re-request row and unmarks
                  them
================= ==================================================================

A way matches invalidation work when the PASID matches (or ``pasid_valid`` is 0)
and its page overlaps the work's range. The range is taken as aligned to its size,
as ``ats_inv`` delivers it. The six-bit ``size_log2`` carries the whole address
space (64) as 0, which masks every page bit. ``work_done`` is asserted in the cycle
after the second stage, when the clears are visible. A hit is answered in the second stage, so a
clear applied after the read always finds the answer already counted in the old
epoch, and a read after the clear sees the cleared valid bit.

An inbound, pre, record or walk lookup is started only while the miss table has a free
entry for each lookup still in flight, so a miss never finds the table full.

Pre, record and walk lookups each wait in a one-place request register and share
one probe register, which holds a lookup for its three SRAM reads. A pre lookup
takes every other turn when another client waits, and the record and walk lookups
share the remaining turns between them in alternation. A walk lookup therefore
has the priority of a record lookup, and once in its register it waits for at most
one pre and one record lookup after the one in the probe register. The walk
request register takes ``need_write`` and ``pin`` as 0, whatever the walker sends.

An inbound lookup costs one SRAM read when the page is cached at its hint size and
three when it is not. An inbound lookup that misses at its hint waits in a two-place
queue and takes the inbound slot ahead of new inbound and write-path lookups, so the
port order is unchanged: invalidation work and fills still go first, pre, record and
walk lookups and re-request reads after. Invalidation work keeps one cycle in two under
load, and the queued lookups keep their miss-table reservations. Two places are
enough because a second lookup is queued only in a cycle whose grant went to a fill
or to invalidation work, and the second stage then holds no inbound lookup in the
next cycle. The two extra reads cost a lookup that misses its hint at most two cycles
of the 256-cycle staging limit plus the wait for higher-priority work. The extra
reads are made only by lookups that the micro-TLB did not answer and that miss at
their hint, so an inbound stream whose pages are cached at their recorded size
makes one read per lookup, as before.

Micro-TLBs
----------

The lookup compares the stream's 16 entries with the request in the same cycle and
returns the 4 KiB physical page that holds the request's address and the current
epoch. An entry matches when its PASID is the request's and it holds the request's
page at its own size, whatever the request's size. The inbound router uses the
4 KiB page as it is, so an entry of any size gives the right address. A hit is
counted in that cycle.

Only translations with write permission are installed, at the size of the SRAM
entry or completion that answered, whatever the hint. An install takes the
entry for the same page and size, else a free entry, else an entry that it
conflicts with, else the round-robin victim. Entries of the same PASID that overlap
the installed page and map the overlap to other physical pages conflict with it,
and every one of them is cleared by the install. An older entry can disagree with a
new translation while the invalidation of the old one is still on its way. Entries
that agree (a 64 KiB page and a 4 KiB entry taken from it) are kept, so the entries
matching one lookup always give the same address and their physical pages are ORed.

Installs are registered and reach the micro-TLBs in the cycle after the answer, so
the second-stage compare does not drive the install. An install is dropped when an
invalidation cleared in that same cycle covers its page, because the clear sees
only the entries already written.

Fills and replacement
---------------------

A fill is installed only if the completion grants read or write permission. The
way is chosen in the write cycle from flops: the entry for the same page found by
the fill read, else the first invalid way not marked for a re-request, else the
pseudo-LRU way among valid unpinned ways. A pin that the waiter walk takes in the
same cycle counts as pinned, whether or not the walk yields its answer port in
that cycle. A pin from a second-stage probe and a clear from second-stage
invalidation work are not looked at. Instead the fill write waits for one cycle
while a probe or invalidation work of its own set, or a global invalidation, is in
the second stage. By the next cycle the pin is in the pin summary, and a way that
the invalidation cleared reads invalid and, if it was pinned, is marked for a
re-request. The entry for the same page found by the fill read is therefore never
replaced in the cycle of its clear, and a fill for that page goes to another way
while the marked way keeps the old entry for its re-request. This keeps the tag
compare of the second stage off the victim choice and the SRAM enables. A lookup hit updates the pseudo-LRU state of its set one cycle after the
second stage (a register stage keeps the way compare off the update), so a fill
written in that cycle can still choose the way just hit. The valid bits and pins
are never delayed as their readers see them. An install registers its set and
way and sets the valid flop and touches the pseudo-LRU state in the next cycle,
ahead of any hit touched in that cycle, so the victim choice stays off the valid
bit update. Every reader of the valid bits, and the victim choice of the next
cycle, sees the install already applied. If no way qualifies the fill is not installed. A marked way
still holds the entry that its re-request needs, which is why it is not reused. A
fill is dropped if its entry was marked invalidated since the completion was
accepted (see Miss table), including by an item applied in the write cycle itself.

Miss table
----------

Each entry holds the PASID, the requested page, the merge key size, the completion
and the head and tail of its waiter list. A miss from the second stage, or a
re-request, is held in a register for one cycle before the table is searched, so
the search starts from flops. It then merges into an open entry of the same PASID
whose key region (the write-path request's page size, or 4 KiB for inbound, pre,
record and walk lookups and re-requests) contains its address. Inbound misses are keyed at 4 KiB whatever
their hint, because a waiter merged on a larger hint whose returned page does not
hold it would wait for a second request and time out in staging. Otherwise it takes a free entry and a
request is queued for ``ats_treq`` (id = entry index). ``no_write`` is set when the
entry was opened by a miss that needs read permission only (a walk lookup, a pre
lookup with ``need_write`` clear or, in the read-write build, a write-path miss).
This holds in both builds, because segment pages need read permission only. A miss that needs write permission never merges into such an
entry and opens its own, because the agent may answer a ``no_write`` request
without write permission. A fresh lookup merges only into an entry whose request has not yet been loaded for
``ats_treq``.

The free count drops when a miss enters that register and is given back if the
miss merges. The lookup reservations therefore also cover the miss held there.
An invalidation applied in the cycle in which the held miss takes a new entry does
not see that entry, which is harmless because the entry has not sent its request.

A miss whose SRAM reads came before the install of its page's completion, and
which is held after that completion was accepted, finds the entry done or free and
opens a new entry, so the page is requested again. The unit test ``install_race``
shows this window. Merging such a miss into the done entry is not done, because the
walk reads a done entry's list and an entry without waiters is not walked at all.

Waiters are numbered 0 to 511 (inbound tickets), 512 to 543 (pre ids), 544 to
575 (record ids), 576 to 607 (walk ids) and, in the read-write build, 608 to 639
(write-path ids). Their
address, hint size, permission and pin request are written into a RAM when they
join, and the lists are linked through a second RAM, so no RAM
is searched. A merge links its waiter to the entry's old tail in the cycle after the
table match, from registers, so the match does not reach the link RAM's write
address. Only the lists of done entries are read, and an entry completed in the
cycle of a merge is walked three cycles later at the earliest, after the link is
written.

================= ===================================================================
Entry state       Event
================= ===================================================================
open, not sent    merges allowed. Invalidations are ignored because the request has
                  not left.
open, sent        an invalidation overlapping the 2 MiB region of the requested
                  address marks the entry stale. A stale completion is discarded and
                  the request is sent again.
done              completion stored, queued for the engine. No merges. An overlapping
                  invalidation that started before the request was sent marks the
                  entry invalidated.
================= ===================================================================

A work item carries ``first``, which the ATS engine sets on the first item of a
probe or global invalidation and on the first sweep item of the lap of each join.
Such an item, and every global item, notes each sent or done entry whose region
it overlaps as owed a mark. An item marks a sent entry stale, or a done entry
invalidated, only when the entry is owed a mark or the item notes it in that
cycle. A probe or global item marks every overlapping entry. A sweep item marks an
overlapping entry only when its set is one of the three sets that the entry's
completion can be installed in (the 4 KiB, 64 KiB and 2 MiB sets of the requested
address, held per entry). The mark clears the owed flag, and so does sending the
request, because a request sent after the item with ``first`` was applied cannot
return a translation older than the invalidation.

An entry still outstanding when the lap reaches the first of its three sets is
therefore marked, and a completion taken earlier is cleared from the SRAM later in
the lap and from the micro-TLBs by the next item, which clears by range. Its waiters
are counted in the epoch that the batch drains. A completion of a request sent
during the lap is never marked by it, also when the lap reaches one of its sets
while the entry waits for its install or walk. Its fill is installed, and the lap
clears it from the SRAM only if it has yet to reach the set of the install. A
request is sent again at most once for each invalidation that covers it, or each
join into a running sweep whose merged range covers it. Marking at each of the
three sets would send a request made during a lap again up to three times, past the
256-cycle staging limit of the writes that wait for it.

A kept completion makes its entry done. In the next cycle the entry is queued for
the waiter walk if it has waiters or needs no install, and for the install
(``vgd_atc_fill``) if the completion grants read or write permission. The two run
side by side, and the entry stays done, and subject to invalidation, until both
have ended.

The install takes entries with waiters first and entries without waiters
(re-requests of pinned entries) after them, each in completion order. It reads the
set (fill read), then writes the entry (fill write), and takes the next entry in
the cycle of the fill write. The set index of the fill is registered from the
install's flops, so the fill read is requested from the second cycle after the
entry is taken, and an entry holds the SRAM port in two of its four cycles.

The walk takes entries in completion order and answers their waiters at one per
cycle. It spends a cycle reading the head of the list and a cycle finishing the
entry, in which it takes the next one, so an entry with n waiters takes n + 2
cycles when no answer waits. An entry with a pin waiter (a pre lookup with
``pin``) is walked only after its install, because the pin needs the installed
slot. Other entries are walked whether or not their install has run. When the
walk ends first, the install frees the entry in its fill write cycle. The entry is
then free from the next cycle, in which the install makes no SRAM request, so a
waiting lookup can take it before a re-request does. A walk that ends first with
kept waiters waits for the install before it reopens the entry.

Completions taken in consecutive cycles therefore reach the waiter of the j-th
entry with waiters within 5 + 3j cycles of the first of them, when each entry has
one waiter, none is a pin waiter and no answer waits. A full table of 32 such
entries is handed over in at most 98 cycles, whatever installs are still queued.
The unit test ``handover_rate`` (``make test``) checks this bound.

Each waiter is answered only if the entry is not
invalidated and the waiter's address lies in the returned page (the requested 4 KiB
page for an error completion). Other waiters are relinked into a new list, and the
entry reopens with the first kept waiter's address, so they are requested again
without needing another entry. A walk answer waits a cycle when the second stage
answers on the same port, and a relink waits when a merge writes its link.

============================================== =================
Waiter and completion                          Result
============================================== =================
error completion (UR or CA)                    FAULT
needed permission missing                      NOT_PRESENT
pre with pin, fill not installed               NOPIN
otherwise                                      HIT
============================================== =================

An inbound HIT returns the 4 KiB physical page that holds the waiter's address,
whatever the returned size and the hint. It refills the micro-TLB at the returned
size and is counted in the epoch current at the answer. A record or walk HIT is
counted the same way. A command whose destination was remapped to a larger page therefore finds
its next 4 KiB pages in the micro-TLB or, from another stream, in the SRAM, and a
command whose destination was remapped to smaller pages takes each of them without
a replay.

Fresh lookups
-------------

A pre, record or walk lookup with ``fresh`` set follows the page request of its page, so
neither a cached entry nor a request already sent may answer it. Its three SRAM
reads never hit, and its miss merges only into an entry that has not sent its
request. Otherwise it takes a new entry. Its completion is installed like any fill,
so it replaces the entry for the same page found by the fill read.

Pins and re-requests
--------------------

Pins come from pre answers with ``pin`` set. Unpins come from ``unpin_split`` and
``unpin_cpl``. One update per cycle is made to the count RAM, pins first, with a
bypass for an update of the slot written in the previous cycle. A flop per slot
records a non-zero count for replacement. The counts are cleared in the 2,048
cycles after reset, and ``pre.req_ready`` stays low until then.

When an invalidation clears pinned ways, each is marked in a flop per way
(probes and sweeps mark the hit pinned ways of their set, a global invalidation
every valid pinned way). The entry stays in the SRAM, and the fill victim choice
skips marked ways, so no mark is ever lost. Once no invalidation work is pending or
accepted, the lowest marked set is read through the SRAM port at the lowest
priority. Its marked ways are unmarked and copied into a row register, and one
re-request per cycle goes to the miss table while no second-stage miss needs it and
the table has room beyond the lookup reservations. A re-request asks for the first 4 KiB
page of the cleared entry and is keyed at 4 KiB like an inbound miss, so only misses
of that 4 KiB page merge into it. Keyed at the size of a cleared 2 MiB entry it
would collect the misses of the whole region, a 4 KiB answer would send them back
one page at a time, and later misses of the same pages would open entries of their
own, so a page would be requested twice. The next set is read when the
row is empty. A request made while invalidation work is pending would be made stale
by the rest of the same invalidation, which is why the reads wait.

Walker port
-----------

The SGL walker translates each segment beat it reads through the port ``walk`` and
returns the epoch of every beat it read under a HIT on one of two release streams.
The port and the streams are present and live in both builds.

==================== ====== ==========================================================
Signal               Dir    Meaning
==================== ====== ==========================================================
walk.req_valid,      in/out lookup of ``walk.req`` (id = walk slot). ``need_write``
req_ready                   and ``pin`` are taken as 0, ``fresh`` as sent
walk.rsp_valid       out    one per accepted lookup, no ready
walk.rsp.result      out    HIT, NOT_PRESENT (no read permission) or FAULT
walk.rsp.ppn,        out    physical page and size of the entry or completion
page_size
walk.rsp.epoch       out    epoch a HIT is counted in
release_walk_mem     in     one transfer per HIT whose read went to ``m_mem``,
                            carrying its epoch, ready while ``active``
release_walk_up      in     as ``release_walk_mem``, for reads on ``m_up``
==================== ====== ==========================================================

A walk lookup is served like a record lookup (see SRAM pipeline and Miss table).
Its SRAM HIT is answered and counted in the current epoch in the second stage, the
cycle of the read that gives it, and a waiter HIT in the cycle the walk answers it.
The epoch of the count is the one in the response. A completion without read
permission answers NOT_PRESENT and an error completion FAULT, and neither is
counted. A walk answer waits a cycle when the second stage answers a walk lookup in
the same cycle, as for the other clients.

Write-path port
---------------

The read-write build adds the port ``read_xlate`` and the release streams
``release_read_mem`` and ``release_read_up``. With ``WRITE_PATH = 0`` none of this
logic is elaborated and the outputs are constant.

==================== ====== ==========================================================
Signal               Dir    Meaning
==================== ====== ==========================================================
lookup_valid         in     lookup of ``lookup`` in the micro-TLB of ``lookup.stream``
lookup_hit           out    same cycle, counted in the current epoch when asserted
lookup_ppn           out    4 KiB physical page holding ``lookup.vpn``
lookup_epoch         out    current epoch
miss_valid, ready    in/out miss with the write path's ``id``
answer_valid         out    one per accepted miss, no ready
answer.result        out    HIT, NOT_PRESENT (no read permission) or FAULT
answer.ppn           out    4 KiB physical page holding the miss address
answer.epoch         out    epoch a HIT is counted in
release_read_mem     in     one transfer per counted read, carrying its epoch
release_read_up      in     as ``release_read_mem``, for the upstream port
==================== ====== ==========================================================

Read-only build constants: ``lookup_hit``, ``lookup_ppn``, ``lookup_epoch``,
``miss_ready`` and ``answer_valid`` are 0, and both release streams are always
ready.

Each drive stream has its own 16-entry write-path micro-TLB, a second instance of
``vgd_atc_utlb`` with the same lookup, install and clear rules as the inbound ones.
The lookup's page size is the size recorded in the tag table and plays the role of
the inbound hint. Only HIT answers, which need read permission, are installed, so
every entry grants read. Invalidation work and the flush clear these entries in the
same cycle as the inbound ones, and an install covered by a clear in its own cycle
is dropped. ``lookup_ppn`` and ``answer.ppn`` are both the 4 KiB page, so the write
path can use either without the page size.

A miss waits in a four-deep queue beside the inbound miss queue. The two take the
inbound slot of the SRAM port in turn when both are waiting, and both need the same
miss-table reservation. The second stage compares the row with the read permission
and the miss's page size. A hit is answered in the next cycle, installed in the
stream's micro-TLB and counted. A miss enters the miss table as waiter 608 + id with
``need_write`` clear and its page size as the hint. The walk answers it like a record
waiter (the table in Miss table) and yields to a second-stage write-path answer in
the same cycle. A walk HIT is installed at the returned size.

Epochs
------

The access counters take up to three increments (micro-TLB hit, inbound fill HIT,
record HIT, all in the current epoch) and three releases per cycle. Releases are
registered at the ports, because they arrive late in the cycle from the inbound
router, and reach the counters one cycle after their handshake. ``advance`` moves
to the next epoch only if that epoch is idle, and is ignored otherwise. The
ATS engine asks for an advance whenever it has an open batch, so the epoch waits
while the next epoch drains.

The inbound increments come from the tag compare late in the cycle, so they are
registered before they reach the counter adders. The idle test and the count
seen outside (``count``) add the registered increments back, so an access
counts there from the cycle after its read, as if it had been added then.

A second set of four read counters counts the walker's segment reads and, in the
read-write build, the write path's source reads. It takes up to three increments
(walk HIT, write-path micro-TLB hit and write-path HIT answer) and four releases
(``release_walk_mem`` and ``release_walk_up``, registered like the others, and
``release_read_mem`` and ``release_read_up``). Separate counters leave the adders
of the access counters, which end the inbound router's lookup path, as short as
they were before the reads were added. ``epoch_idle[e]`` is asserted when access
counter e, its registered increments and read counter e are zero.

Flush
-----

The power manager can flush the ATC before the bridge stops. A one-cycle ``flush`` enters the
lookup pipeline as a global invalidation, ahead of any further invalidation work (``work_ready`` is
low in that cycle). It clears every valid bit and every micro-TLB entry, and pinned entries are
re-requested as after any global invalidation. ``flush_done`` is a one-cycle pulse in the cycle
after the clears are visible, at the time ``work_done`` would be, and the flush sends no
``work_done``.

Reset
-----

``rst_n`` is registered once in ``u_reset``, and every flop of the unit and its
submodules is reset from that register. ``rst_n`` reaches no other logic. The
flop ``active`` is cleared in reset and set at the first edge after it, so it is
high from the first cycle after reset (as defined in the interface specification,
section Clock, reset and builds). The readies of the request, unpin and release
channels are gated by it, as are the release readies of the write path, which the
read-only build ties to ``active``. ``ats_tcpl_ready`` comes from a second flop,
``tcpl_open``, that follows ``active`` one cycle later, so the completion port is
closed in the first cycle after reset and open from the second, as the interface
specification requires. Every valid output comes from a flop or FIFO cleared in
reset.

The ATC reads no configuration and has no ``cfg`` port.

Idle
----

``idle`` is the unit's report to the power manager (see the Power manager document, section Idle of
a unit). It is a flop that is set after a cycle in which the unit holds no work and none of its
channels carries a valid or a pulse, so it is low in the cycle after any transfer. Unlike the other
units the ATC needs no second quiet cycle, because every occupancy flop it has is set in the cycle
after the transfer that fills it. ``flush_done`` goes only to the power manager and does not count,
so ``idle`` is high again in the cycle after ``flush_done``, where the power manager decides. The
ATC holds work until its pin counts are cleared after reset, while the lookup pipeline holds an
invalidation, a flush, an inbound miss, a pre, record or walk request or a probe, while a miss-table
entry is in use or a waiter answer, micro-TLB install or epoch release is registered, and while a pin or
unpin is queued. In the read-write build a write-path lookup, miss, answer, install or release
holds it too. Pinned entries and non-zero epoch counts do not by themselves hold the ATC awake,
because the unit holding the pin or the counted access is busy until it sends the unpin or release.

Assertions
----------

``vgd_atc_checker`` is bound to ``vgd_atc`` by ``vgd_atc_bind.sv``, with the
unit's registered reset ``unit_rst_n`` as its reset. A cycle counts as reset from
the first edge that samples it low up to and including the cycle after it rises.
The checks outside reset are armed only once that reset has been sampled low at
two edges in a row, because it and the register ahead of it start from random
values at power-up.

* a miss never finds the miss table full, and its free count stays in range;
* a fill never writes a way marked for a re-request, and no way of the fill's set
  is both valid and marked;
* an unpin never finds a count of zero and a pin never wraps a count;
* the pin queue never overflows;
* the epoch does not move while the next epoch is not idle, nor in a cycle
  after one without ``advance``, and no epoch counter (inbound or write-path)
  wraps;
* ``ats_treq`` and ``inv.work`` hold valid and data until ready;
* a micro-TLB hit only answers a lookup;
* every micro-TLB entry that matches a lookup maps it to the page that the inbound
  router forms from the answer;
* every valid and ready output, ``work_done`` and ``flush_done`` are low in every
  cycle of reset;
* ``ats_tcpl_ready`` is low in the first cycle after reset and high in every
  cycle after that;
* every walk answer has an outstanding walk lookup of its id and is never NOPIN;
* in the read-write build, a write-path micro-TLB hit only answers a lookup, no
  write-path entry that matches a lookup maps it elsewhere, and every write-path
  answer has an outstanding miss of its id;
* in the read-only build, the write-path outputs stay constant.

Deviations and limits
---------------------

* ``unpin_split`` and ``unpin_cpl`` are queued 16 deep and ready drops when a queue
  is full. The pin RAM takes one update per cycle, so a sustained combined unpin
  rate above one per cycle is not absorbed.
* A completion granting read but not write permission is cached with its
  permissions. A write lookup treats it as a miss.
* A write-path SRAM lookup reads only the set of its own page size, so a page cached
  at another size is requested from the agent again. The write-path micro-TLBs take
  an entry of any size, as the inbound ones do.
* Re-requests wait while invalidation work keeps arriving, and their SRAM reads
  take only cycles that no other operation wants.
* A ``no_write`` request (walk lookups, pre lookups without ``need_write`` and,
  in the read-write build, write-path misses) may be answered without write
  permission. Its fill replaces an SRAM entry of the same page that had write
  permission, and the next inbound lookup of that page asks the agent again.

Verification
------------

The unit testbench is ``dv/unit/atc/run.sh``. A reset of the harness holds
``rst_n`` high for two more cycles after it rises, because the unit's reset
register ends the reset one edge later and the flops leave their reset values at
the next edge, and it requires every valid and ready output low from the second
edge of the reset to its end. Its C++ harness keeps an agent page
table in 2 MiB regions of 4 KiB, 64 KiB or 2 MiB pages, answers requests after a
random latency with back-pressure on ``ats_treq_ready`` (without write permission
when ``no_write`` is set), and acts as the ATS engine
(three probes for a range of at most 64 KiB, a 256-set sweep for a 2 MiB range,
global). Every answer is checked against the current page table and the tables
replaced by invalidations whose work is not yet all done. An inbound answer is
checked where the inbound router places it, with the page bits below the hint taken
from the virtual page. A translation from a
replaced table is an error from the cycle its last ``work_done`` is seen. The
harness also models the four epoch counters, with releases taking effect a cycle
after their handshake, and checks ``epoch``, ``epoch_idle``
and the epoch of every counted answer each cycle.

========================== =============================================================
Test                       Checks
========================== =============================================================
inbound_basic              agent fill, micro-TLB refill per stream, SRAM hit for a second stream
probe_sizes                pre and record lookups of each page size, cached after the first
miss_merge                 20 misses to one page make one request
invalidate_probe           probe clears the SRAM entry and the micro-TLB
invalidate_global          global clear of SRAM and micro-TLBs
flush                      ``flush`` empties the micro-TLBs and the SRAM, idle is low
                           in the cycle after the request and high in the cycle after
                           the single ``flush_done``
refill_race                SRAM refill against a probe at eight offsets
nopin                      ninth pin in a full set is NOPIN, then HIT after unpins
replacement_keeps_hit      fill of a ninth page in a full set keeps the entry hit last
pinned_rerequest           clearing a pinned entry requests it again, and it is installed
epochs                     counts, releases and advances with one epoch held busy
case1_stale_region         invalidation in the 2 MiB region of an outstanding miss
case2_covered_waiters      waiter outside the returned page requested at its own address
                           (a pre lookup merged into a 2 MiB write-path miss; the read-only
                           build checks that an inbound miss does not merge it)
case3_walk_invalidate      invalidation during the walk of 48 waiters
case5_permission_upgrade   hit without write permission goes to the agent and is replaced
fresh_lookup               fresh pre and record lookups skip the SRAM and a request sent
                           before the page became present, and replace the cached entry
fresh_merge                fresh lookups merge only into an entry whose request is unsent
rerequest_bursts           two probe bursts and a region sweep clear ten pinned pages in
                           several sets, and every one is requested again and installed
global_rerequest           a global invalidation requests its pinned pages again, and no
                           others
pasid_rerequest            a whole-PASID sweep (``size_log2`` 0) clears only its PASID and
                           requests its pinned pages again
inv_range_sizes            sweep work of every ``size_log2`` (12 to 63, and 0 for the whole
                           address space) with ``pasid_valid`` 1 and 0, and the three
                           probes of a 4 KiB range, clear exactly the 4 KiB, 64 KiB and
                           2 MiB pages that overlap the range, among pages at its first and
                           last page, beside it, in its sibling block and in the first
                           page's set, in the work's PASID and in another PASID with the
                           same set index
smaller_page               a 4 KiB page returned for a 2 MiB or 64 KiB hint is taken and
                           installed at 4 KiB, also when it is off its offset in the hint
smaller_page_utlb          after a 64 KiB range is remapped to 4 KiB pages off their
                           offsets, 4 KiB micro-TLB entries installed for a 4 KiB hint
                           answer 64 KiB and 2 MiB lookups of their pages with the right
                           page, miss next to them, and no request is made
smaller_page_sram          4 KiB pages in the SRAM answer 64 KiB and 2 MiB misses of a
                           stream whose micro-TLB does not hold them, with no request, and
                           are installed in its micro-TLB
larger_page                a 2 MiB page returned for a 4 KiB hint is installed at 2 MiB,
                           answers later 4 KiB lookups in the micro-TLB and 4 KiB and 64 KiB
                           misses of other streams from the SRAM; after a region of 4 KiB
                           pages is remapped to one 2 MiB page, eight 4 KiB writes make
                           one request
rerequest_count            eight pinned 4 KiB pages remapped to one 2 MiB page are requested
                           again once each, a miss in one of them joins its re-request, a
                           miss in another page of the region makes its own, and later
                           misses make none
rerequest_split            a pinned 2 MiB page split into 4 KiB pages is requested again at
                           its first page only, misses of three other pages each make their
                           own request while it is outstanding, and no page is requested
                           twice
install_race               a second miss of a page presented 0 to 15 cycles after the
                           completion is accepted makes a new request at some offsets (its
                           SRAM read came before the install and the entry was done) and
                           none after the install, and every miss is answered HIT
sweep_pinned_fill          a pinned page is fetched twice by fresh record lookups during a
                           2 MiB sweep that remaps it, the second completion taken at 16
                           cycles around the lap's item for its set: no fill is written into
                           the cleared pinned way, the page is requested once after the lap,
                           and the new translation is then cached
utlb_disagreeing_entries   agreeing 4 KiB and 64 KiB entries both answer, and a 64 KiB
                           install clears a 4 KiB entry that maps its page elsewhere
utlb_probe_keeps_others    a 4 KiB probe of one of six pages in a stream's micro-TLB
                           leaves the other five and another PASID's entry for the same
                           page answering lookups in their cycle with no request to the
                           agent, while the probed page misses and is fetched again
sweep_miss                 six misses sent while four 2 MiB sweeps of their region run are
                           each answered HIT within 256 cycles of their handshake
sweep_resend               a request sent before a 2 MiB sweep is sent at most twice, and one
                           sent during its lap once, while the agent holds its answers until
                           the lap passes each of the page's three sets
sweep_done_entry           a request sent during a 2 MiB sweep is sent once and answered HIT
                           when its completion is taken 0 to 9 cycles before the lap reaches
                           the first of the page's sets, with at least one completion taken
                           at most 2 cycles before that set's item
miss_overhead              eight lone 2 MiB-hint misses of 4 KiB pages, each answered within
                           20 cycles beyond a 100-cycle agent latency after its handshake
handover_rate              20 entries with one staged waiter each complete in consecutive
                           cycles behind eight pinned re-requests, and the waiter of the
                           j-th is answered within 5 + 3j cycles of the first completion
                           (Miss table), then every completion is found installed
reset_mid_traffic          reset in random traffic, lookup and record request in the first cycle
random_seed_1 to 3         30,000 cycles each of random traffic, remaps and invalidations
read_hit_miss              a read-only page is requested with ``no_write``, refills only
                           its stream's write-path micro-TLB, serves another stream from
                           the SRAM, and is not present to the inbound router
read_sizes                 each page size under each hint, where the answer, the lookup and a
                           neighbour page give the 4 KiB page
read_results               no read permission is NOT_PRESENT, an error completion is FAULT,
                           neither is installed; a write-only SRAM entry is not used, a
                           readable one is
read_merge                 ten read misses to one page make one request, a later inbound
                           miss makes its own, and read misses join an inbound one sent ten
                           cycles earlier (an inbound miss makes three SRAM reads first)
read_refill_race           write-path installs from the SRAM and from the agent against a
                           covering probe at twelve offsets each
read_epochs                write-path hits hold their epoch until released on each port
read_flush                 the flush empties the write-path micro-TLBs and the SRAM
read_share                 inbound and write-path misses sent every cycle for 600 cycles
                           to pages in the SRAM each get at least 250 answers
read_random_1 and 2        30,000 cycles each of mixed write-path, inbound, pre and record
                           traffic with remaps, invalidations, flushes and epoch turns
walker_hit_miss            walk lookups of 4 KiB, 64 KiB and 2 MiB pages miss with
                           ``no_write`` set and are answered HIT, then hit in the SRAM with
                           the same page, a fresh walk lookup goes to the agent, and an
                           entry filled for the inbound router serves the walker
walker_merge               ten walk misses to one page make one request, a pre lookup that
                           needs write opens its own, and a walk miss joins an inbound miss
                           sent ten cycles earlier
walker_results             no read permission is NOT_PRESENT, an error completion is FAULT,
                           neither is cached, and a write-only SRAM entry is not used
walker_epochs              a SRAM HIT and an agent HIT hold their epoch through three
                           advances until released on ``release_walk_mem`` and
                           ``release_walk_up``
walker_invalidate          a probe of the page 0 to 11 cycles after a walk lookup, answered
                           from the SRAM and from the agent, and the next lookup finds the
                           new page
walker_share               pre, record and walk lookups sent back to back for 900 cycles:
                           pre takes every other turn, record and walk differ by at most
                           two answers
walker_random_1 and 2      30,000 cycles each of the random traffic with walk lookups (fresh
                           one in sixteen)
read_port_ignored          read-only build: the write-path port driven every cycle changes
                           nothing and its outputs stay constant
========================== =============================================================

``run.sh`` builds the testbench twice. The read-write build runs every test. The
read-only build runs the tests of the read-only ports, named with the prefix ``ro_``,
and ``read_port_ignored``. Every step of both builds checks that no write-path
output moves in the read-only build.

The random tests also send fresh pre and record lookups (one in eight).

``dv/unit/atc/plan_rules.sh`` applies an earlier rule to a copy of the RTL and
checks that the test named for it fails on it. The nine rules are the four review
cases, a micro-TLB that keeps disagreeing entries, an inbound lookup that reads only
its hint's set (``larger_page``), a sweep that marks a request at each of its
three sets (``sweep_resend``), a sweep that marks a done entry at each of its
three sets (``sweep_done_entry``) and a re-request keyed at its entry's page size
(``rerequest_split``). It is not part of ``run.sh`` because it builds nine models.
