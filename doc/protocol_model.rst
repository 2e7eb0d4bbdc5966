Protocol models
===============

The invalidation, in-flight translated write and replay protocol of the bridge was
checked in two small Murphi models before its RTL was written. The message model
(``dv/model/vgd_inval_msg.m``) follows the messages between the translation agent, the
ATC, the inbound write router and the completion engine. The pipeline model
(``dv/model/vgd_inval_pipe.m``) follows the inbound hit pipeline, the SRAM port and the
epoch logic cycle by cycle. Both are explicit-state models for rumur.

The method is that of *Formal verification of the TTCAN protocol* (Leen and Heffernan),
sections "Criteria and restriction used in the verification of the TTCAN protocol" and
"Verification of the TTCAN protocol model". Every restriction of a model is written
down, always and never invariants are checked over every reachable state, and the
models are checked for deadlock. Rumur liveness properties are added. A liveness
property holds when a state satisfying it can be reached from every reachable state,
which catches livelock as well as deadlock.

Running the models
------------------

``make model`` runs ``dv/model/run_models.sh`` through the make fragment
``dv/model/Makefile.model``. It runs outside CI. It needs rumur (the Debian package
``rumur``) and a C compiler and fails at once if rumur is missing. It installs nothing.
The generated C is compiled with ``-O2 -mcx16``. The verifiers run one checker thread
(``$MODEL_THREADS``, default 1), so a failing variant stops at the same state in every
run. Build products go to ``$MODEL_BUILD``
(default ``$TMPDIR/vgd_model``), and the summary table is written to
``summary.txt`` there.

Each model runs once with its default rules, which must report no error. The
message model runs a second time with two miss-table entries and without the
replay (the run ``two_entries``). Each earlier rule found faulty is kept behind
a boolean constant, and the script runs every such variant as well. A variant
must fail with its own property, so a model that stops finding a known fault
also fails the target. Every run is stopped after 300 seconds
(``MODEL_TIME_LIMIT``, where 0 turns the limit off), and a run stopped that way
is a failure.
Deadlock detection runs in its ``stuck`` mode, in which a state with no enabled
rule is a deadlock. The message model has an explicit ``quiescent`` rule for the
state in which the request has completed and every channel is empty.

Two more variables serve runs at other sizes. ``MODEL_SIZES`` sets constants of
the models in every run (for example ``MISSES=2``), and ``MODEL_ONLY`` names
the runs to make (for example ``vgd_inval_msg_default``). A size or a run name
that matches nothing fails the target. The summary lists the sizes set in each
run.

Message model
-------------

Contents
~~~~~~~~

The translation agent holds the page table of one 2 MiB region made of two 4 KiB pages.
The region starts either as one 2 MiB page or as two 4 KiB pages, with read-only or
read-write permission. Each page has two physical frames, one mapped and one free. The
agent can split the 2 MiB page, remap one 4 KiB page to its free frame (which splits a
2 MiB page first), and remove write permission. Each of these sends one invalidation
(4 KiB for one page, 2 MiB for the region). The old frame of a remapped page is freed
when the agent receives the completion of that invalidation. The agent answers
translation requests at any later time with the mapping current at that time, and it
answers page requests with Success (after granting write permission) or Response
Failure. It gives the same answer for every page request of one run. Invalid Request is
not modelled, because the bridge fails the page for it exactly as for Response Failure
(Viborg-GDS interface specification, section Page requests).

The bridge side holds:

* the ATC as one set of one way, with its pin count;
* one micro-TLB entry, refilled on an SRAM hit;
* one miss-table entry (two in the run ``two_entries``) with stale marking and miss
  merging;
* invalidation slots, applied on receipt, batched into epochs and completed once the
  older epochs drain;
* the 2-bit epoch with one counter per epoch;
* one command of two inbound writes, one to each page, with its per-tag outstanding-write
  count, its CQE, its replay mark and one replay (none in ``two_entries``).

Pre-translation looks up page 0 without a known size. It pins the entry it finds and
records the page size in the tag table. Inbound lookups take an entry of any size that
holds the page, in the micro-TLB and in the SRAM. A miss merges into an outstanding entry for the
same 4 KiB page, or for any page when both are 2 MiB lookups. A completion without write
permission counts as a page that is not present. For pre-translation it sends a page
request and holds the command. For an inbound write it discards the write, marks the
command for replay and sends a page request. The command is done when its CQE has
arrived and its count is zero. It then completes, or is replayed once, or completes with
a translation fault if a page request failed.

A translation carries a ghost field, the number of invalidations the agent had sent when
it made the translation. A translation is revoked once the completion of an invalidation
sent after it and overlapping it has been sent. As in ATS, an invalidation of
any part of a translation covers the whole translation.

Sizes
~~~~~

========================== =====
item                       size
========================== =====
pages (4 KiB, one region)  2
frames per page            2
inbound writes             2
invalidations              2
epochs                     4
miss-table entries         1 (2 in ``two_entries``)
ATC ways                   1
micro-TLB entries          1
replays                    1 (0 in ``two_entries``)
========================== =====

Restrictions
~~~~~~~~~~~~

1. The agent sends invalidations only after a page-table change. Spontaneous
   invalidations of unchanged pages are left out, because they cost a factor of two in
   states and only clear more than needed.
2. The agent never unmaps a page. A read-only page stands for a page without the needed
   permission, because a not-present page and a read-only page take the same path for a
   write.
3. Translation completions with an error status are left out.
4. Each invalidation is applied to the ATC and the micro-TLB when it is received. Probes,
   the sweep and SRAM port arbitration are in the pipeline model.
5. The completion of an invalidation is received by the agent in the same step in which
   it is sent.
6. Writes are not split, reordered by the drive or retried by the link. A write is
   accepted, looked up, staged or held, and then issued and acknowledged, in separate
   steps. Issue and write response are one step (see State-space reductions).
7. The staging timeout is a nondeterministic event on any staged write. A not-present
   inbound write is discarded at once instead of waiting in staging for the timeout.
8. A replay starts only after the page response of the write that marked the command.
9. The request has one command, which spans both pages whatever page size pre-translation
   found. A write outside the pre-translated page misses and requests its own
   translation. This adds misses and does not remove any.
10. Re-requests after a pinned entry is cleared are left out. They affect throughput
    only.
11. Inbound misses of a command recorded at 2 MiB merge across its two pages. The RTL
    keys inbound misses at 4 KiB, so it merges fewer of them, but its write-path misses
    still merge at their page size, which this rule stands for.
12. One miss-table entry in the default run. A write that finds the entry busy with
    another page waits in staging until it frees or the timeout fires. The run
    ``two_entries`` has two entries, and a write then waits only when both are busy.
    It has no replay, so a command that lost a write ends with a failed completion
    once any page response it waits for has arrived, and the replayed writes, their
    pre-translation and restriction 8 are left out of that run. The sizes of the
    two-entry model that were tried are given under Results.
13. The drive posts its CQE in the step of its last data write (see State-space
    reductions).

The page-request rule follows item 9 of the Invalidation rules of the Viborg-GDS
interface specification.
In the design the page request for a not-present inbound write is sent by the
pre-translation of the command's replay, as the Translation section states. The model
lets the not-present write send it and holds the replay until the response, which gives
the same order of page request, response and replayed writes.

State-space reductions
~~~~~~~~~~~~~~~~~~~~~~

The message model is checked at the sizes above, the smallest at which its requests
collide. The following reductions keep it within the five-minute limit on one core of
a loaded machine. None of them changes a rule of the protocol.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - reduction
     - what it leaves out and why that is safe
   * - bank symmetry
     - The two frames of a page are a scalarset, and rumur merges states that differ
       only by swapping the frame numbers of both pages together. Nothing is left out,
       because no rule names a frame by its number.
   * - ghost generations
     - After every step, the generation of each translation is raised past the sent
       invalidations that do not overlap it, and the range of a completed invalidation
       is undefined once no translation older than it is left. Nothing is left out,
       because ``revoked`` gives the same answer for every translation before and after.
   * - idle fields
     - The page-request answer is undefined once the request has completed, because no
       page request can follow. Nothing is left out.
   * - Invalid Request
     - Left out, because the bridge takes the same path for it as for Response Failure.
   * - issue with write response
     - A held write is issued and acknowledged in one step, so the state in which a write
       is on the bus and its B response is due is left out. A separate issue step
       would change only the write's own state, and only the write response reads the
       difference between held and issued. Any trace in which an invalidation
       completes while a write is issued therefore has a reordering in which the write is
       still held at that point, which the first invariant checks. A master that holds a
       write is modelled cycle by cycle in the pipeline model.
   * - CQE with the last write
     - The drive posts its CQE in the step of its last data write, so the states between
       those two events are left out. Posting the CQE changes only the CQE flag, and only
       the rule that ends the command reads it, so a later CQE only delays that rule. The
       invariant on the CQE still checks that no CQE is recorded before every write was
       sent, but with this reduction the model cannot break it.

Properties
~~~~~~~~~~

================================================================ ============
property                                                         kind
================================================================ ============
no write holds a translation after its invalidation completion   always
no cached translation survives its invalidation completion       always
epoch counters match the counted writes                          always
command count matches its writes in flight                       always
every frame is mapped by exactly one page version                always
completion entry only after every write was sent                 always
write issued without write permission                            never
write lands in another page                                      never
write lands in a frame the agent has freed                       never
request completes with writes outstanding or data unacknowledged never
request completes twice                                          never
successful request with a byte not written                       never
translation completion for an entry that is not waiting          never
page response with no page request waiting                       never
second translation request on one miss entry                     never
no deadlock                                                      deadlock
every request completes                                          liveness
every invalidation completes                                     liveness
================================================================ ============

A message that its receiver does not expect ends the run with an error. The
receive rules for translation completions, invalidation requests and page responses are
guarded only by the presence of the message. No inbound write state can hold them back,
and the liveness property on invalidations shows that every invalidation completes from
every reachable state. Together these check that inbound posted traffic never blocks
translation completions or invalidations.

Four cover properties show that the four cases listed under Counterexamples are reached with the
fixed rules: a late 2 MiB completion after a 4 KiB invalidation elsewhere in the region,
a merged waiter outside a returned 4 KiB page, a waiter taking a translation that was not
installed, and a successful page response while a read-only entry is cached. An unreached
cover is an error.

Pipeline model
--------------

Contents
~~~~~~~~

One rule firing is one clock cycle. The inputs of the cycle are chosen by rule
parameters: an inbound burst to either page, an invalidation request (a 4 KiB probe of
either page or a sweep), a translation completion, a write response, a staging timeout
and whether the master accepts the stage 3 write.

================ ==============================================================
stage            work in the cycle
================ ==============================================================
stage 1          aperture decode and tag table read
stage 2          micro-TLB lookup, and on a hit the count in the current epoch
stage 3          physical address and issue, held while the master is not ready
staged lookup    SRAM read, counted in the current epoch in the cycle of the read
staged drain     issue in the cycle after the SRAM read
refill           micro-TLB install two cycles after the SRAM read
================ ==============================================================

A stage 3 stall holds stages 1 and 2 and the arrival of a new burst. A micro-TLB miss
leaves the pipeline for staging and stalls nothing. The SRAM has one port. Invalidation
work goes first, but gives way every other cycle while a fill or a staged lookup waits.
Fills go before staged lookups. A probe clears its page's set in one cycle. A sweep
clears one set per granted cycle from the shared sweep pointer and completes one lap
after it joined. The micro-TLB entries of a set are cleared in the cycle that the SRAM
set is cleared. A refill is dropped when a clear of its page falls between its SRAM read
and its install. One translation request is outstanding at a time. Its completion
waits as a fill until the port writes it into its set.

The request and the fill are marked stale by the rule of the ATC's miss table. An
invalidation starts with its first applied item, which is the probe itself or the
first sweep item after the sweep joined. That item notes a sent request, or a fill
not yet written, as owed a mark, and a fill keeps the note of its request. A probe
marks the request and the fill when it is applied. A sweep item marks an owed
request or fill only in the set that the completion installs into, and the mark
clears the note. Sending a request clears it as well. An invalidation therefore marks a request
or a fill at most once, and never one whose request was sent after it started. A
stale fill is dropped and requested again.

An invalidation whose clears are done joins the open batch in the next cycle. The epoch
advances from the registered counters when the batch is not empty and the next epoch's
counter is zero. The batch then waits for every epoch that was non-zero at the advance,
other than the new one. A waited epoch is released once its registered counter reads
zero. Completions are sent when every waited epoch is released.

Sizes
~~~~~

=========================== =====
item                        size
=========================== =====
pages (4 KiB)               3
SRAM sets, one way each     3
micro-TLB entries           1
bursts                      2
invalidations               2
epochs                      4
outstanding translations    1
refill pipeline             2 cycles
=========================== =====

Three sets are the fewest at which a fill can wait for the port while the lap
reaches its set with its request sent during the lap. At two sets the variant
``mark_done_unowed`` passes (see Results).

Restrictions
~~~~~~~~~~~~

1. The staging timeout of 256 cycles is a nondeterministic event on any staged burst.
   The model has no cycle counter.
2. One page size. Page sizes, splits and merging are in the message model, and a 4 KiB
   probe stands for the three probes of one request. A request therefore has one set,
   and the RTL's rule of marking it at the first of its three sets that the lap reaches
   is modelled only for that set. That a completion of a request sent before the lap,
   installed in a set the lap has already passed, is always marked rests on the
   argument of the ATC document, section Miss table, not on this model. For the same
   reason a sweep reaches the set of a request once per lap, and the model checks the
   once-per-invalidation rule only as the rule that a request sent after every sweep
   of the lap began is never marked.
3. The translation agent is a ghost. A completion carries the translation of the
   generation at which its request was sent, the oldest the agent could have given,
   because an invalidation can reach the bridge ahead of an older completion. A
   translation is revoked once the completion of a later overlapping invalidation
   has been sent. The model therefore needs the mark of a fill whose request was sent
   before a sweep began and which was answered during the lap. A copy of the model
   in which a fill does not keep the note of its request fails the second invariant,
   and so does a copy whose sweep never marks a fill. The first copy passes with the
   earlier agent, which answered with the current generation.
4. Replay, command completion and the per-tag counters are left out. A discarded burst
   simply finishes.
5. The staged drain has its own path to the master and is never held.
6. The SRAM holds one way per set. Pins and replacement are in the message model.
7. The ATS engine's join stages are left out. A sweep joins when it arrives, and its
   first item is the next sweep item. In the RTL the first item comes later, which
   only notes more requests as owed.

Properties
~~~~~~~~~~

========================================================================== ==========
property                                                                   kind
========================================================================== ==========
no write in flight under a translation whose invalidation has completed    always
no cached translation survives its invalidation completion                 always
entries sit in their own set                                               always
epoch counters match the counted writes                                    always
at most three epochs drain at once                                         always
write issued under a revoked translation                                   never
staged write issued under a revoked translation                            never
sweep marks a request sent after it began                                  never
sweep marks a fill whose request was sent after it began                   never
every burst finishes                                                       liveness
every invalidation completes                                               liveness
========================================================================== ==========

The two mark properties read ghost flags, set when a request is sent, that record
which invalidations had begun by then. A sweep mark of a request or fill that is not
yet stale must be owed to a sweep of the current lap that began after the request
was sent. The clock rule is always enabled, so deadlock is checked by the two
liveness properties.

Results
-------

The figures below were measured by ``make model`` on commit ``8ce0f28``, on an
8-core machine shared with other work (load average between 6 and 14), with rumur
2025.02.02. The verifiers were generated with ``--pack-state off`` and one checker
thread. The models describe the protocol, not the RTL, so later RTL changes do not
touch these figures unless a model changed with them. CEX means the variant failed
with its expected property.

================ ======================= ======= =========== =======
model            variant                 result  states      seconds
================ ======================= ======= =========== =======
vgd_inval_msg    default                 PASS    1,368,144   56
vgd_inval_msg    stale_by_address        CEX     2,332       0
vgd_inval_msg    release_all_waiters     CEX     35,505      1
vgd_inval_msg    count_at_fill           CEX     16,570      1
vgd_inval_msg    retry_read_only_hit     CEX     913,709     37
vgd_inval_msg    two_entries             PASS    2,120,763   101
vgd_inval_pipe   default                 PASS    85,996      37
vgd_inval_pipe   count_at_issue          CEX     62,339      12
vgd_inval_pipe   keep_stale_install      CEX     43,360      5
vgd_inval_pipe   mark_sent_unowed        CEX     6,856       0
vgd_inval_pipe   mark_done_unowed        CEX     30,897      3
================ ======================= ======= =========== =======

The message model gave the state counts of its earlier runs, because it has not
changed. Before the reductions its default run explored 5,441,111 states. About a third of a reduced run is the liveness pass that follows the search.
The variant ``retry_read_only_hit`` fails a liveness property, which is found only
after the whole space has been searched, so it takes nearly as long as the default
run.

The two-entry message model was tried at the sizes below, on the same commit and
machine. The size without the replay is the run ``two_entries`` of the table above.
The other two were run by ``make model`` with ``MODEL_ONLY=vgd_inval_msg_default``
and the sizes in ``MODEL_SIZES``, the full size with ``MODEL_TIME_LIMIT=0``. The
full size passes but runs past the five-minute limit, so ``make model`` runs the
size without the replay. Before the reductions the full size had 15.8 million
states without the liveness check.

.. list-table::
   :header-rows: 1
   :widths: 28 8 14 9 41

   * - sizes
     - result
     - states
     - seconds
     - left out, beyond the default run
   * - ``MISSES=2``
     - PASS
     - 6,027,877
     - 333
     - nothing
   * - ``MISSES=2 REPLAY_LIMIT=0``
     - PASS
     - 2,120,763
     - 101
     - the replay, with its pre-translation and replayed writes
   * - ``MISSES=2 INVALS=1``
     - PASS
     - 141,732
     - 5
     - a second invalidation, so no two invalidations meet in one run

The pipeline model was also run at two sets
(``MODEL_SIZES=PAGES=2``). Its default run passed with 21,158 states in 6 s and
``mark_sent_unowed`` failed as expected, but ``mark_done_unowed`` passed, which
is why the model has three sets.

Counterexamples and the rules that close them
---------------------------------------------

Each variant below keeps the earlier rule behind a constant, and false selects it. The
default is the fixed rule.

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - variant (constant)
     - failing property
     - case and closing rule
   * - ``stale_by_address`` (``STALE_BY_REGION``)
     - no cached translation survives its invalidation completion
     - A 2 MiB page and a pre-translation miss on page 0. The agent answers with the 2 MiB page, then remaps page 1 and invalidates 4 KiB at page 1. The invalidation arrives first. The miss address does not overlap it, so the miss is not marked stale, and the late completion installs the 2 MiB entry after the invalidation was applied. The invalidation completes with that entry still cached, and the entry maps the freed frame of page 1. Closed by marking a miss stale when an invalidation overlaps the 2 MiB-aligned region of its address.
   * - ``release_all_waiters`` (``RELEASE_COVERED_ONLY``)
     - write lands in another page
     - Pre-translation finds the 2 MiB page. The agent splits it and the invalidation clears the entry. Both writes miss at 2 MiB and merge. The completion returns the 4 KiB page of page 0, and the write to page 1 takes it. Closed by releasing only the waiters inside the returned page and requesting again for the others.
   * - ``count_at_fill`` (``COUNT_AT_TAKE``)
     - no write holds a translation after its invalidation completion
     - Pre-translation pins a 4 KiB entry of page 0 in the only way. The write to page 1 misses. Its completion finds the way valid and pinned, and it is handed to the write without being installed or counted. The agent remaps page 1, and the invalidation completes while the write is held. Closed by keeping the miss entry subject to invalidation until its last waiter leaves, counting each waiter in the current epoch when it takes the translation, and requesting again when the entry is invalidated first.
   * - ``retry_read_only_hit`` (``PERM_HIT_IS_MISS``)
     - every request completes (liveness)
     - A read-only page. Pre-translation installs the read-only entry and sends a page request. After Success the retry hits the same read-only entry and sends another page request, forever. Closed by treating a hit without the needed permission as a miss, and by forcing a new translation request, which replaces the entry, after every successful page response.
   * - ``count_at_issue`` (``COUNT_AT_READ``, pipeline)
     - no write in flight under a translation whose invalidation has completed
     - A burst hits the micro-TLB in stage 2 just before a probe clears its page. Counted only at issue, it is missed by the epoch advance, and the completion is sent while the write is in flight. Closed by counting in the cycle of the read that gives the translation.
   * - ``keep_stale_install`` (``DROP_STALE_INSTALL``, pipeline)
     - no cached translation survives its invalidation completion
     - A staged burst reads page 1 from the SRAM. A probe of page 1 clears the set in the next cycle, and the refill installs page 1 in the micro-TLB a cycle later. Closed by dropping an install when a covering clear fell between its read and its install.
   * - ``mark_sent_unowed`` (``MARK_SENT_ONCE``, pipeline)
     - sweep marks a request sent after it began
     - A burst to page 1 arrives with a probe of page 1, which clears set 1. A sweep arrives, and its first item clears set 0 while the burst, staged with set 1 empty, sends its request. The next item reaches set 1 and marks that request, which the agent answers with a translation newer than the sweep. In the RTL each of a request's three sets marked it again. Closed by marking only a request that its invalidation's first item found sent, once, and by clearing that note when a request is sent.
   * - ``mark_done_unowed`` (``MARK_DONE_ONCE``, pipeline)
     - sweep marks a fill whose request was sent after it began
     - Bursts to pages 1 and 2 arrive, and a probe of page 1 clears set 1. A sweep arrives and its first item clears set 0. The burst to page 1, staged with set 1 empty, sends its request after that item. A staged lookup of page 2 takes the port in the next cycle, the completion arrives, and the sweep's item for set 1 then marks the fill waiting to be written. Closed by marking a fill only when it was waiting at the sweep's first item or its request was noted as owed.

The counterexample traces are in the ``.log`` file of each variant under
``$MODEL_BUILD``.

What the models leave out
-------------------------

* Timing. Neither model measures the 1,000-cycle invalidation bound or throughput.
* The 64 KiB page size, PASIDs other than one, global invalidations and whole-PASID
  invalidations in the message model.
* More than one command, request or drive, and therefore tag reuse, CID generations,
  stale CQEs, aborts, timeouts and drive containment.
* Completion records and their translation, and the write path of the read-write build.
* Page-request group credits beyond one outstanding request.
* Q-channel quiescence and the always-on wake slice.
* Reset.
