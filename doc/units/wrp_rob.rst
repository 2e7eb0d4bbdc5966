Reorder buffer
==============

The reorder buffer (``vgd_wrp_rob``) returns the beats of forwarded source reads
to the inbound router in the order the reads were accepted on AR. The write path
issues the pieces of a read to memory and upstream in any order, and they return
in any order. Each read takes one to four consecutive beats of a circular buffer
of BEATS beats when it is accepted, and every beat is filled once, from memory R,
from upstream R or without data. The beat at the head leaves as soon as it is
filled. The module is instantiated by ``vgd_wrp``.

Ports
-----

============== ====== ==================== =================================================
Port           Dir    Width                Meaning
============== ====== ==================== =================================================
alloc_valid    in     1                    a read to allocate
alloc_ready    out    1                    ``alloc_len + 1`` beats are free
alloc_id       in     S_ID_W               AXI ID of the read
alloc_len      in     2                    beats of the read minus one
alloc_refused  in     1                    read refused by the table, copied to every beat
alloc_index    out    INDEX_W              index of the read's first beat
fill_valid     in     3 x 1                beat result on port 0 (memory R), 1 (upstream
                                           R) or 2 (no data)
fill_index     in     3 x INDEX_W          index of the filled beat
fill_data      in     2 x DATA_W           beat data of ports 0 and 1
fill_resp      in     3 x 2                AXI response of the beat
beat_valid     out    1                    head beat offered
beat_ready     in     1                    head beat taken
beat           out    ``wrp_beat_t``       id, data, resp, last and refused of the beat
empty          out    1                    no beat allocated
============== ====== ==================== =================================================

BEATS is 128 by default and INDEX_W is ``$clog2(BEATS)``. BEATS need not be a
power of two, and must be at least four.

Allocation
----------

The tail index is a register and drives ``alloc_index``, so the index is known in
the cycle of the allocation. Beat k of a read sits at ``alloc_index + k`` modulo
BEATS. The read's ID and refused flag are written into every one of its beats,
and ``last`` into the final one.

``alloc_ready`` is high when at least ``alloc_len + 1`` beats are free, so all
BEATS beats can be in use. It depends on ``alloc_len`` and on a four-bit register
that holds, for one to four beats, whether that many are free. It does not depend
on ``alloc_valid``. A beat stays allocated until it has been taken on the beat
channel, and ``empty`` is high when no beat is allocated.

Fills and storage
-----------------

Every beat has a filled flag, its source (memory, upstream or none), its response,
its ID, ``last`` and ``refused``. These 15 bits per beat are held in flops. The
three fill ports can write three different beats in one cycle, and a beat can be
filled in the cycle it is allocated.

The write path looks up the fill index of a memory or upstream beat from its
returned AXI ID late in the cycle, so the fill ports are registered before they
are decoded against the beats. The filled flag, source and response of a beat are
written from the fill register one cycle after the fill.

============== ============= ===========================================
Register       Width         Content
============== ============= ===========================================
pending_valid  3 x 1         a fill on the port in the previous cycle
pending_index  3 x INDEX_W   index of that fill's beat
pending_resp   3 x 2         AXI response of that fill
============== ============= ===========================================

A beat stays allocated until it has left, and it is not read before its filled
flag is set, so the register changes neither the free-space rule nor the order of
a fill and the read of its beat. It adds a cycle to the time each beat is held,
which at one beat per cycle takes one beat of the buffer's capacity.

Beat data is held in two banks, one per data fill port, each a ``vgd_ram_1r1w``
of BEATS x DATA_W. Both data ports can write in the same cycle and a fill is never
refused, because each port writes its own bank. The data is written in the cycle
of the fill, not from the fill register. The recorded source of a beat
selects the bank its data is taken from. A beat filled on port 2 takes zero data
instead. At BEATS = 128 each bank maps to 16 register-file macros of 128 x
64 bits.

Output
------

A read pointer runs ahead of the head, and a one-hot copy of it picks the filled
flag of its beat. In every cycle in which a beat is allocated and the output FIFO
has a free entry, both banks are read at the read pointer and the beat's fields are registered. The read
is kept when the beat is filled. Its filled flag is then cleared and the pointer
moves on. The next cycle the data of the recorded bank, or zero, is joined with
the fields and pushed into a three-entry ``vgd_fifo``, which drives ``beat_valid``
and ``beat``. A free entry is one that is neither occupied nor owed to the read in
flight, so the read decision depends on registers only and not on ``beat_ready``,
and the macro enables do not wait for the multiplexer on the read pointer. With
``beat_ready`` held high and the head beats filled, one beat leaves every cycle.
The fill register, the filled flag, the bank read and the FIFO push each take one
cycle, so when the beat at the head of an otherwise empty buffer is filled in
cycle n, ``beat_valid`` rises in cycle n + 4.

``beat`` stays stable and ``beat_valid`` stays high until the beat is taken,
because they come from the FIFO.

Reset
-----

The tail, the read pointer and its one-hot copy, the used count, the free-space
register, the filled flags, the valid bits of the fill register, the read in
flight and the FIFO are reset synchronously. The per-beat fields, the index and
response of the fill register, the registered fields of the read and the data
banks are not reset, because they are used only after a fill.
``beat_valid`` comes from the output FIFO and is low from the first reset edge.
``alloc_ready`` follows the free-space register, which is all ones in reset, so
it is high in reset. The decoder offers no allocation until the write path
leaves reset, and the write path gates its own ready toward its source.

Assertions
----------

``vgd_wrp_rob_checker`` is bound to the module by ``vgd_wrp_rob_bind``. It keeps a
model of the allocated and filled beats and checks:

* that ``beat_valid`` is low in every cycle that follows an edge with ``rst_n`` low;
* that ``beat_valid`` is held and ``beat`` is stable until the beat is taken;
* that no allocation goes past BEATS beats, that ``alloc_index`` follows the model
  tail, and that a read that fits is accepted;
* that each fill is of an allocated beat that is not yet filled, and that ports
  filling in the same cycle use different indexes;
* that each beat leaves in allocation order with the ID, ``last`` and ``refused``
  of its read and the response and data of its fill, and that a filled head beat
  is offered within four cycles;
* that ``empty`` matches the model and that the output FIFO is never pushed when
  full.
