Write path (vgd_wrp)
====================

The write path serves the drives' reads of the data windows of WRITE commands
in the read-write build. The inbound router forwards each such read on
``wrp_read`` after its own checks. The write path checks the read against its
copy of the tag table, allocates its beats in a reorder buffer, and cuts it into
pieces of one beat. Each piece is translated through the drive's write-path
micro-TLB in the ATC, read from accelerator or host memory as one 128-byte beat,
and written into its reorder-buffer slot. Beats leave on ``wrp_rdata`` in the
order the reads were accepted. Pieces that cannot be read are answered SLVERR
with zero data, and their commands are marked for replay on ``read_mark``.

The unit exists only in the read-write build. The top level instantiates it in
its ``WRITE_PATH`` branch.

Ports
-----

==================== ======================================= =========================================
Port                 Type (modport)                          Use
==================== ======================================= =========================================
``clk``, ``rst_n``   logic                                   gated unit clock, synchronous reset
``cfg``              ``vgd_cfg_if`` (wrp)                    ``hbm_base`` and ``hbm_limit`` for the route
``tag_write``        ``vgd_tag_if`` (reader)                 tag-table writes of the splitter
``wrp_read``         ``vgd_stream_if`` of ``wrp_read_t``     forwarded reads (sink)
``wrp_rdata``        ``vgd_stream_if`` of ``wrp_beat_t``     read beats in read order (source)
``read_mark``        ``vgd_stream_if`` of ``cid_t``          commands to mark for replay (source)
``read_xlate``       ``vgd_read_xlate_if`` (reader)          micro-TLB lookups, misses and answers
``release_read_mem`` ``vgd_stream_if`` of the epoch          release of pieces read on ``mem_rd``
``release_read_up``  ``vgd_stream_if`` of the epoch          release of pieces read on ``up_rd``
``mem_rd``           ``vgd_axi_rd_if`` (master)              one-beat reads of the local window
``up_rd``            ``vgd_axi_rd_if`` (master), 2 user bits one-beat translated reads upstream
``idle``             output logic                            high when nothing is in flight
==================== ======================================= =========================================

Submodules
----------

================= ===============================================================
Module            Contents
================= ===============================================================
vgd_wrp_decode    tag-table copy, read checks, reorder-buffer allocation, piece
                  generator
vgd_wrp_xlate     lookup stage, miss queue, miss table and timeout, answer queue,
                  route and hold stages
vgd_wrp_issue     one per read port: piece queue, ID pool, AR register, R
                  handling, epoch release, error marks
vgd_wrp_rob       reorder buffer of 128 beats
vgd_wrp_pkg       sizes, piece types and the lowest-set-bit pickers
vgd_wrp_checker   bound assertions (simulation only)
================= ===============================================================

Decode
------

The tag-table copy holds, for each of the 1,024 tags, the opcode, virtual
address, length, PASID, page size and generation of the command last written on
``tag_write``. It is a 1,024 x 118-bit ``vgd_ram_1r1w``. The copy is read in
the cycle of the ``wrp_read`` handshake. A table write to the same tag in that
cycle is passed to the read, so the read sees the newest command.

In the next cycle the read is checked. The first failing check decides.

=============================================== ===============================
Condition                                       Result
=============================================== ===============================
offset not a multiple of 128                    refused
opcode is not WRITE                             refused
first byte below ``va[16:0]``, or last byte at  refused
or beyond ``va[16:0] + length``
``discard`` set by the inbound router           every beat OKAY with zero data
otherwise                                       read beat by beat
=============================================== ===============================

Every beat of a refused read is answered SLVERR with zero data and has
``refused`` set, so the inbound router counts one reject for the read. The tag's
liveness and drive are checked by the inbound router before forwarding.

A checked read is allocated in the reorder buffer as one read of ``len + 1``
beats, in acceptance order. The read then moves to the piece generator, which
emits one beat per cycle. Beats of refused and discarded reads are written
straight into their reorder-buffer slots on the buffer's third fill port. All
other beats become pieces. The generator takes the next read in the cycle it
emits the last beat of the current one, so one piece per cycle flows when
translations hit and memory keeps up.

Piece of beat k of a read at offset o of tag t:

============== ==================================================================
Field          Value
============== ==================================================================
window offset  o + 128 k
virtual page   command ``va[63:17]`` with bits [16:12] of the window offset
line           bits [11:7] of the window offset
slot           allocated index + k, modulo 128
command        {generation, tag} from the tag-table copy
============== ==================================================================

Translation
-----------

A piece is registered in the lookup stage and looked up in the micro-TLB of its
drive, which answers from an entry of any size. The page size from the tag table
goes with a miss to the ATC. ``lookup_valid`` is raised only in
a cycle in which the piece moves on whether it hits or misses: the route stage
is empty or moving on, the miss queue has room, a miss ID is free, no hit answer
takes the route stage in that cycle, and neither port owes 128 or more epoch
releases. A hit is counted by the ATC in ``lookup_epoch`` and goes to
the route stage with that epoch.

A miss takes the lowest free miss ID (32) and is queued (4 entries) for the
``miss`` channel. The miss table keeps, per ID, the piece's slot, line and
command and the cycle of the ``miss`` handshake. An ID is free again only after
its answer has been taken and any SLVERR fill and mark of its piece have been
sent. Answers are queued (32 entries, one per ID, so never full) and handled in
order. Let M be the cycle of the ``miss`` handshake and F the cycle in which the
answer arrives.

============================== ===================================================
Answer                         Outcome
============================== ===================================================
HIT, F - M <= 256              piece goes to the route stage with the answer's
                               page and epoch
NOT_PRESENT or FAULT,          beat filled SLVERR with zero data, command marked
F - M <= 256
none by F - M = 256            beat filled SLVERR with zero data, command marked,
                               in cycle M + 256
HIT, F - M >= 257              epoch released on the port of its route, no read
any other, F - M >= 257        ID freed
============================== ===================================================

The timeout is kept per ID by comparing its handshake cycle with a free-running
9-bit cycle count, so the bound is exact. An answer arriving in cycle M + 256
takes priority over the timeout.

The route stage registers the physical page. A micro-TLB hit and an answer both
give the 4 KiB page that holds the piece's address, whatever the size of the
entry or completion behind them, so the page size recorded for the command is
not applied to either. Pages in
``[hbm_base, hbm_limit)`` go to ``mem_rd``, all others to ``up_rd``. The
page and its port are registered in the hold stage, which passes the piece to
its port's piece queue once that queue has room. A hit answer after the timeout
leaves the hold stage at once. The route stage moves on whenever the hold stage
is empty or moving on.

A piece waits only for room on the port it uses, so a full upstream queue
alone never holds a piece bound for ``mem_rd``. Pieces pass the lookup, route
and hold stages in order, however. A piece for ``up_rd`` that waits in the hold
stage also holds the pieces behind it, whatever their port, until the upstream
queue has room.

Read ports
----------

Each port has a piece queue (4 entries), a pool of 64 IDs and an AR register. A
piece leaves the queue when a free ID exists and the AR register is empty or
being accepted. The lowest free ID is taken, and the ID's slot, command and
epoch are recorded. The read is one beat: ``ar_len`` 0, ``ar_size`` 7, address
``{page, line, 7'b0}``. ``mem_rd`` drives ``ar_user`` 0 and ``up_rd`` drives
``AT_TRANSLATED``. Reads may return in any order. R is always taken.

An R beat fills its slot on the port's own fill port. An OKAY beat carries its
data and frees the ID. A SLVERR or DECERR beat fills SLVERR with zero data,
and the ID is held until the command's mark has been sent.

Every counted piece owes one release on its port's release stream: when its R
beat returns, or at once for a hit answer after the timeout. Releases are kept
as a count per epoch (four 8-bit counters) and leave one per cycle from a
registered output, lowest epoch first, so R is never held by the release
stream.

Marks and empty beats
---------------------

Three sources raise marks: the miss table (timeout, not present, fault) and the
two ports (error R). A round-robin arbiter loads one per cycle into the
registered ``read_mark`` output. The miss table's SLVERR fill goes out on the
third fill port in the cycle its mark is loaded. While the miss table has a fill
waiting, the generator holds the beats of refused and discarded reads, so the
two never meet on that port.

Reset and idle
--------------

The unit registers its ``rst_n`` port in vgd_reset_reg, and every control flop
and submodule takes the registered reset synchronously. A ``running`` flop is
cleared in reset and set at the first edge at which the registered reset is high.
``wrp_read.ready`` is gated by it, because the decoder would otherwise be ready
in reset with its check stage empty. Every valid output comes from a queue or a
register that is cleared in reset, so every valid and ready output is low from
the second edge with ``rst_n`` low until ``running`` rises, and no output
depends on a reset net through logic. ``idle`` is high when the decode stages, lookup, route and hold stages, miss
table, both ports (queues, AR registers, IDs, owed releases) and the reorder
buffer are empty and no mark is waiting.

Checker
-------

``vgd_wrp_checker`` is bound to ``vgd_wrp``. It asserts that every source holds
its offer until the handshake, that nothing is offered or accepted in any cycle
that follows an edge with the registered reset low, that the reads on both ports
are one beat of 128 bytes and upstream reads carry ``AT_TRANSLATED``, that
internal queues never refuse a push, that miss and read IDs are unique until
answered, that every allocated beat is filled exactly once, that beats leave in
read order with ``last`` and ``refused`` as allocated and zero data on errors,
that every counted piece is released once in its own epoch, and that nothing is
in flight while ``idle`` is high. It takes the registered reset and checks
nothing before its first low sample, because the reset register starts from a
random value at power-up.

