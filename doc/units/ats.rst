ATS engine (vgd_ats)
====================

The ATS engine (``vgd_ats``) carries out the translation agent's invalidation
requests against the ATC and sends the page requests of the splitter and of the
completion engine to the agent. It
turns each invalidation into work items for the ATC, waits until every access
that may still use an old translation has ended, and reports the itags on
``ats_invcpl``. Page requests are held in 32 group slots until their response,
their timeout or, with no credits, at once.

Structure
---------

================ ================================================== ==========================
Submodule        Contents                                           Storage
================ ================================================== ==========================
vgd_ats          wiring and the statistics pulses                   none
vgd_ats_inv      intake, probe and join queues, sweep, work issue,  probe queue 32 x 102,
                 batches, epoch advance, completions                join queue 32 x 85,
                                                                    owner queue 8 x 16 flops
vgd_ats_prq      group slots, send queue, responses, timers,        send queue 32 x 82 flops,
                 answers to the splitter and the completion engine  32 group slots in flops
================ ================================================== ==========================

Ports
-----

================== ========= ===================================================
Port               Direction Use
================== ========= ===================================================
cfg                in        ``ats`` view: ``prg_credits`` and ``prg_timeout``
inv                ats       work items, ``work_done``, ``advance``, ``epoch``,
                             ``epoch_idle``
page_req           sink      page requests from the splitter (``page_req_t``)
page_rsp           source    answers to the splitter (``page_rsp_t``)
record_page_req    sink      page requests for completion records, waiter
                             {0, RID} (``page_req_t``)
record_page_rsp    source    answers to the completion engine (``page_rsp_t``)
stats              ats       ``prg_timeout`` and ``prg_drop`` pulses
ats_inv            in        invalidation requests, ready from the first cycle
                             after reset
ats_invcpl         out       mask of completed itags, registered
ats_prq            out       page requests, registered
ats_prgrsp         in        page-group responses, ready from the first cycle
                             after reset
================== ========= ===================================================

``rst_n`` is registered once in ``u_reset``, and every flop of the unit is reset
from that register. ``rst_n`` reaches no other logic. ``ats_inv_ready`` and
``ats_prgrsp_ready`` come from one flop each, cleared in reset and set at the
first edge after it, so they are high from the first cycle after reset (as
defined in the interface specification, section Clock, reset and builds). Every
valid and ready output is low from the unit's first reset edge, and every
control flop is reset.

Invalidation
------------

An accepted request marks its itag busy and is registered. In the next cycle it
is decoded into one of three classes and queued.

========================================== ===================================
Request                                    Work
========================================== ===================================
``global_inv`` = 1                         one INV_GLOBAL item
``pasid_valid`` = 1, ``size_log2`` = 12    three INV_PROBE items, one per page
                                           size, at ``atc_set_index``
any other                                  joins the sweep
========================================== ===================================

Probe and global requests wait in the probe queue, which holds the three set
indexes computed at decode. Sweep requests wait in the join queue with their
aligned base and size. ``size_log2`` = 63 is taken as the whole address space,
which goes to the ATC as a work ``size_log2`` of zero, because the six-bit field
cannot carry 64.
A request whose itag is still busy is ignored, and the checker flags it.

Sweep
~~~~~

The sweep walks the 256 sets in a circle with one INV_SWEEP item per set. A
9-bit sequence number counts sweep items, and its low eight bits give the set.
The match parameters are held as a base, a mask of ignored vpn bits, a size and
a PASID.

A join passes through three registered stages, and a new join starts every
second cycle. The first stage decodes the size into a mask of ignored vpn bits.
In the second the XOR of the running base and the new base is spread down to
every lower bit by a prefix OR and ORed with both masks. This gives the smallest
aligned range covering both. In the third the parameters are written, the slot
is marked in the sweep, and its lap end is set to the sequence number of the
next sweep item plus 255. The second stage of a join always reads the parameters
written by the join before it. If no slot is in the sweep in that cycle, the slot's own range replaces the
parameters. PASID matching stays on only while every joined slot has the same
PASID.

A slot leaves the sweep when the ``work_done`` of the item with its lap end
arrives. Items issued before the join, including one held in the output
register, do not count towards the lap. The sweep stops issuing once the lap end
of every slot in it has been issued.

Each slot keeps its own lap end, and a later join changes only its own entry. A
slot is therefore applied one lap after its join however many slots join after
it, although the widened parameters apply to the rest of its lap.

The first sweep item of a lap, the first item issued after a join wrote its
parameters, carries ``first`` = 1, and so does the first of a probe's three items
and every global item. The ATC marks an outstanding translation request stale at
most once after each such item (see the ATC document, Miss table).

Work issue
~~~~~~~~~~

Work goes out from one output register. When both a probe or global item and a
sweep item are waiting they alternate, so neither starves the other. A global
item has ``pasid_valid`` = 0. Every issued item is pushed into an eight-entry
owner queue with its itag, its class, whether it is the slot's last item and,
for a sweep item, its sequence number. Each ``work_done`` pops one entry. No item
is loaded while seven are in the ATC, so the owner queue cannot overflow.

Batches and completion
~~~~~~~~~~~~~~~~~~~~~~

A slot is applied when its last item is done (probe or global) or its lap ends
(sweep). Applied slots form the open batch. ``advance`` is a flop set in the
cycle after a slot is applied while the batch is open and a drain register is
free. The ATC takes the advance in a cycle where ``epoch_idle[epoch+1]`` is set,
and the engine sees the same signals. In that cycle the open batch moves into
one of three drain registers with the set of epochs that read non-zero. Each
epoch bit clears in any later cycle where that epoch reads idle, and slots
applied in the advance cycle start the next batch.

The advance does not wait for sweep or probe work still queued or in the ATC, so
a probe applied behind a running sweep leaves with the next advance. A batch
waits only for the epochs it recorded. Because every batch records every old
epoch that is still busy, one long access holds all batches behind it, and they
are then released together.

A drain register with no epoch left non-idle releases its itags into the
completion register. ``ats_invcpl_itags`` carries every itag released since the
last transfer, so several batches may share one transfer. The itags become free
when the transfer is taken.

In the unit testbench the worst case tried (31 probe requests and one sweep
request in 32 cycles, the ATC taking work every other cycle, no access in flight)
completed every itag within 672 cycles against the limit of 1,000 (inv_latency,
``dv/unit/ats/run.sh`` on commit 264d7ac, whose RTL is that of f44da44). The
RTL of commit 8599182 gave the same figure.

The unit tests inv_sweep_joined and inv_probe_behind_sweep repeat two top-level
patterns with the ATC taking work every other cycle. In the first an 8 KiB range
is joined by two 16 KiB ranges about 360 and 400 cycles later and followed by two
4 KiB probes, or joined by a whole-PASID range near its lap end. It must complete
within one lap of two-cycle grants plus 40 cycles (552 cycles). In the second,
4 KiB probes accepted while a 2 MiB range sweeps must complete within 40 cycles.

Page requests
-------------

``page_req`` and ``record_page_req`` share the group slots and the credit limit.
One request is accepted per cycle while fewer groups are held than the credit
limit, min(PRG_CREDITS, 32), or 32 when PRG_CREDITS is 0. When both sources
offer, the one not accepted last goes first, so neither is passed over twice. A
group is held from its acceptance to the handshake of its answer, so a slot is
always free when a ready is high. Each slot keeps a bit for its source, and
credits, timeouts, response codes and counters treat both sources alike. With PRG_CREDITS = 0 the slot is marked answered with ``success`` = 0
and nothing is sent. Otherwise the slot's number, generation, PASID and page
enter the send queue, and ``ats_prq`` is sent in acceptance order with
``prg_index`` = {generation, slot}, ``read`` = 1, ``last`` = 1 and ``write`` from
the request.

The credit limit and the timeout are registered from ``cfg``. A write to
PRG_CREDITS or PRG_TIMEOUT therefore applies to page requests accepted (for the
limit) or sent (for the timeout) from the second cycle after the register
write. A group already waiting keeps the timeout it was sent with.

Free slots are taken round robin, starting after the slot taken last. A slot
that is passed over is held by a group accepted before the slot's previous use,
and at most c - 1 other groups are held at an acceptance, where c is the credit
limit. Between two uses of a slot at least 32 - c other groups are therefore
accepted while c is unchanged, and a slot's prg_index comes back only after
16 x (33 - c) accepted groups (512 with one credit, 272 with the reset value of
16). With c = 32 the bound falls to 16 uses of the slot.

================ ================================================================
Group state      Meaning
================ ================================================================
free             slot available, generation kept
queued           accepted, ``ats_prq`` not yet sent
wait             sent, timer running
ready            response or timeout recorded, ``success`` set
answer           held in the ``page_rsp`` or ``record_page_rsp`` register
================ ================================================================

A response is registered, then compared in the next cycle with the slot given by
the low five bits of ``prg_index``. It hits when the slot is in wait and its
generation and PASID agree. The hit is registered and matches in the following
cycle if the slot is still in wait, which drops a duplicate that follows a
response by one cycle and a response that lost to the timeout. ``success`` is
``code`` == 0, so Invalid Request, Response Failure and any other non-zero code
fail. A response that does not match, such as a duplicate, a wrong generation or
PASID, a response after a timeout, or one for a group not yet sent, is dropped
with a ``prg_drop`` pulse. The generation advances when the slot is freed.

A free-running 32-bit cycle counter times the groups. At the send each group
records a deadline, the count of the cycle before the send plus PRG_TIMEOUT. The
sum is registered one cycle ahead and formed from two 16-bit halves, the upper
one selected by the lower carry, to keep the adder short. The deadline is
compared with the count of the previous cycle, so the group expires exactly
PRG_TIMEOUT cycles after the send, and the expiry is registered. Expired groups
are taken round robin, one per cycle, each with a ``prg_timeout`` pulse. A
response that matches in the same cycle wins. A group sent while PRG_TIMEOUT is
0 has no deadline and waits for its response without limit.

With a constant PRG_TIMEOUT no two groups expire in the same cycle, so every
``prg_timeout`` pulse comes two cycles after the expiry. After a change of
PRG_TIMEOUT, groups sent with different timeouts may expire together and wait at
most 31 further cycles.

Each answer goes out on the channel of its source. Each channel has its own
round robin over the ready slots of that source and its own output register, so
a channel whose taker holds ready low never delays the other. Answers are not
kept in request order.

``make synth-ro`` of commit d117f9c gives the unit 12,899 flop bits and a worst
slack of +91 ps in the read-only build, on the path from the slot states through
the free-slot round robin and the generation of the granted slot into the send
queue. The same path gave +141 ps in an earlier run (Synthesis, section Final
RTL), and the slack of a unit moves between runs by up to about 130 ps.

Idle
----

``idle`` is the unit's report to the power manager (see the Power manager document, section Idle of
a unit). It is a flop that is set only after two cycles in a row in which the unit holds no work and
none of its channels carries a valid or a pulse, so it is low in the cycle after any transfer. The
ATS engine holds work while any invalidation slot is in use (from acceptance until its completion is
sent), while any page-request group is outstanding (the group timers run only then), and while work,
an advance request, a done pulse or a statistics pulse is on a channel.

Assertions
----------

``vgd_ats_checker`` is bound to ``vgd_ats`` by ``vgd_ats_bind.sv``, with the
unit's registered reset ``unit_rst_n`` as its reset. The checks outside reset are
armed only once that reset has been sampled low at two edges in a row, because it
and the register ahead of it start from random values at power-up. The checker
asserts that:

* ``inv.work``, ``ats_invcpl``, ``ats_prq``, ``page_rsp`` and ``record_page_rsp``
  hold valid and data until ready;
* at most one of ``page_req`` and ``record_page_req`` is ready in a cycle, and
  neither source is passed over twice in a row while it waits;
* ``page_rsp`` carries only groups of the splitter and ``record_page_rsp`` only
  groups of the completion engine, by the source bit of the slot in the answer
  register;
* no invalidation is accepted for a busy itag;
* a completion transfer is not empty and carries only busy itags, and every
  applied slot is busy;
* ``advance`` is asserted only with an applied slot in the open batch, and every
  ``work_done`` finds an item in the owner queue;
* the held groups never exceed 32 and a page request is accepted only below
  the PRG_CREDITS value of the previous cycle;
* every valid and ready output is low in the cycle after each edge that samples
  the registered reset low, and ``ats_inv_ready`` and ``ats_prgrsp_ready`` are
  high from the second cycle in which it is high.

Deviations and limits
---------------------

* ``ats_prq.write`` repeats the request's ``write`` bit (1 for every data page
  the splitter sends and for every record page).

Verification
------------

The unit testbench is ``dv/unit/ats/run.sh``. A reset of the harness holds
``rst_n`` high for two more quiet cycles after it rises, because the unit's reset
register ends the reset one edge later and the flops leave their reset values at
the next edge. Its C++ harness drives the ATC side
of ``vgd_inv_if`` (random ``work_ready`` except in the cycle after an acceptance,
``work_done`` one or two cycles after acceptance in order, four epoch counters
fed by accesses that start in the current epoch and end after a random latency,
advance taken only when the next epoch is idle). It also plays the agent
(random ``ats_invcpl_ready`` and ``ats_prq_ready``, responses early, late, failed,
invalid, with odd codes, missing, duplicated, with a wrong generation or PASID)
the splitter (random ``page_rsp_ready``) and the completion engine (page
requests with waiters below 1,024, random ``record_page_rsp_ready``). Every check comes from the
harness's own model of the rules above.

* Each itag completes once, only after every set it needs was visited by an item
  accepted after the request and covering its range and PASID (a global item
  covers everything), and only after every access that started by the cycle of
  its last ``work_done`` has ended. An advance must have taken effect after that
  cycle.
* ``advance`` is asserted only after a ``work_done`` in an earlier cycle since the
  last advance that took effect.
* With accesses in flight, each itag completes within 1,000 cycles plus twice
  the longest access, the harness's allowance for the drain of the old epochs.
* A sweep item never covers more than the merge of the range requests
  outstanding since the last time none was, and a lone range request takes
  exactly 256 sweep items, one per set.
* Page requests go out in acceptance order with their fields. A ``prg_index``
  is never reused while its group is held, a slot's next use has another
  generation, and at least 32 - c other groups are accepted between two uses of
  a slot under one credit limit c. Each answer echoes a held waiter with the
  result of the first matching response, or failure after at least the
  PRG_TIMEOUT the group was sent with. The ``prg_drop`` and ``prg_timeout`` pulse
  counts equal the model's, and every timeout comes within PRG_TIMEOUT + 4
  cycles (PRG_TIMEOUT + 36 in prq_settings).
* ``page_req`` is accepted only below the credit limit and is not refused for
  more than three cycles while a credit is free. With both sources, at most one
  request is accepted per cycle, neither source is passed over twice, and an
  answer found on the channel of the other source fails the test. The model applies PRG_CREDITS
  and PRG_TIMEOUT one cycle after it drives them on ``cfg``.

========================== =============================================================
Test                       Checks
========================== =============================================================
inv_probe                  probe requests with accesses in flight
inv_global                 global and probe requests
inv_sweep                  one lone range request, then range requests of 4 KiB to
                           4 PiB, with and without PASID
inv_latency                three bursts of 32 requests (probes and one sweep, half
                           sweeps, all sweeps), each itag within 1,000 cycles
inv_epochs                 accesses of 100 to 700 cycles holding epochs, 20 advances
inv_backpressure           ``ats_invcpl_ready`` at 8%, several itags per transfer
inv_advance_held           an access holds the next epoch busy, and the last request
                           waits for the advance into it
inv_sweep_joined           a range sweep joined by later ranges and probes, or by a
                           whole-PASID range, within 552 cycles (see Invalidation)
inv_probe_behind_sweep     4 KiB probes behind a 2 MiB sweep, each within 40 cycles
inv_random                 every class with random back-pressure on both sides
prq_credits                PRG_CREDITS 0, 1, 16 and 40, the limit reached
prq_responses              every response kind with PRG_TIMEOUT 600
prq_timeout                PRG_TIMEOUT 1, 63, 64, 65, 130 and 1,000 without responses,
                           then 0 with eight groups waiting 20,000 cycles
reset_mid_traffic          eight resets in traffic, then an invalidation and a page
                           request from the first cycle after each
whole_space                whole-PASID invalidation reaches the ATC as the whole space
prq_round_robin            PRG_CREDITS 1, 8, 16 and 31 with silent groups, then one
                           credit: a group times out, 15 more are answered, and its
                           late response with the same PASID is dropped while the
                           sixteenth group waits
prq_settings               PRG_CREDITS and PRG_TIMEOUT changed 600 times in traffic,
                           with groups waiting across each change and page requests
                           accepted and sent next to it
prq_record_source          both sources at once with PRG_CREDITS 0, 2, 5 and 32, mixed
                           codes, timeouts and duplicates, and slow takers of both
                           answer channels. At least 100 answers per source and 50
                           acceptances with both offering. Then record requests take
                           all eight credits and hold back a splitter request
========================== =============================================================

All seventeen tests passed in that run. With the record page requests
``dv/unit/ats/run.sh`` passed all eighteen. On the RTL before them, with the record ports tied off,
prq_record_source fails (a record page request passed over twice). Set ``ATS_TEST`` to run one test and
``ATS_SEED`` to move every test to other seeds.
