Master port arbiters (vgd_mem_port, vgd_up_port)
================================================

The two arbiters merge the units' AXI write clients, the ring front end's
descriptor reads, the SGL walker's segment reads and, in the read-write build, the
write path's source reads onto the block's master ports. Both are built on one
write arbiter, vgd_port_write, and a round-robin arbiter, vgd_rr_arbiter. Each has
a parameter ``WRITE_PATH`` (default 0) and two read clients
(``vgd_axi_rd_if.slave``, with ``USER_W = UP_USER_W`` on vgd_up_port): ``sgl_rd``
for the walker, live in both builds, and ``wrp_rd`` for the write path, live in
the read-write build only.

====== ========================= =========================
Number m_mem client              m_up client
====== ========================= =========================
0      ring_rd (AR)              none
1      inb_wr (AW)               inb_wr (AW)
2      cpl_wr (AW), sgl_rd (AR)  cpl_wr (AW), sgl_rd (AR)
3      wrp_rd (AR, read-write    sub_wr (AW), wrp_rd (AR,
       build)                    read-write build)
====== ========================= =========================

The master ID is {client number, client ID[5:0]}, which fills the eight bits of
``M_ID_W``. B and R are routed back by the top two bits. Read and write IDs are
separate spaces, so number 2 names ``cpl_wr`` on AW and ``sgl_rd`` on AR, and
number 3 names ``sub_wr`` on AW and ``wrp_rd`` on AR of ``m_up``.

Write path
----------

Clients that offer AW are granted by round robin, one per cycle, while the AW
output buffer and the write-order FIFO both have room. A client waits through
at most one grant to every other client. The grant goes into a two-entry skid
buffer that drives ``m_*_aw*`` from flops, and the client number goes into an
eight-entry order FIFO.

The W channel serves the client at the head of the order FIFO, so write data
follows AW order. The client's beats pass through a second skid buffer that
drives ``m_*_w*`` from flops, and the FIFO entry is popped on ``w_last``. A
client may offer W before its AW is granted. Its ``w_ready`` depends only on
the FIFO head and the skid buffer state, and one client can send a beat every
cycle.

AWBURST and ARBURST are INCR. ``m_up_awuser`` is the client's aw_user, which
carries the PCIe address type.

Responses
---------

``m_*_bready`` and ``m_*_rready`` are high whenever the arbiter is out of reset
(see Reset). B and R are registered for one cycle and delivered to the client
named by the ID prefix, which must take them in that cycle. R is never refused.
On ``m_mem`` the walker and the write path each read the R ID from a register
of their own, kept apart in synthesis, because each of them selects per-slot
state with it, which gives a shared ID register too large a fan-out.

Reads
-----

On ``m_mem`` the readers ``ring_rd``, ``sgl_rd`` and ``wrp_rd`` offer AR to a
three-way round robin, and on ``m_up`` the readers ``sgl_rd`` and ``wrp_rd`` offer
AR to a two-way round robin. One reader is granted per cycle while the port's AR
skid buffer has room, and the grant is written into it with the reader's prefix.
A reader therefore waits through at most one grant to every other reader of its
port. On ``m_up`` each read carries its reader's own ``ar_user`` (the walker and
the write path drive ``AT_TRANSLATED``), and ``m_mem`` has no read user. R beats
are registered once and passed to the reader named by their prefix, and a beat
with a prefix of no reader is dropped. Both ports take one AR per cycle when the
master keeps ``arready`` high.

In the read-only build the write path's request is tied low, so ``wrp_rd`` is
never ready and never valid and only ``ring_rd`` and ``sgl_rd`` share ``m_mem``.
The walker is then the only reader of ``m_up``.

Reset
-----

Each arbiter registers its ``rst_n`` port in its own vgd_reset_reg, and every
register and submodule takes the registered reset. The skid buffers, the order
FIFO and the arbiter pointers are reset.

A ``running`` flop is cleared in reset and set at the first edge at which the
registered reset is high. It gates every ready that would otherwise be high in
reset (``m_*_bready``, ``m_*_rready``, the AW grant and the AR inputs) and the
capture of B and R beats, so that a beat offered while the ready is low is not
taken. The valid outputs come from the skid buffers and the B and R holding
flops, which are low in reset. No output depends on a reset net through logic.

=================== ====================================================
Edge of the port    State
=================== ====================================================
first low sample    registered reset falls
second              registers and ``running`` cleared, outputs low
first high sample   registered reset rises, ``running`` still low
second              ``running`` set, ports open from the next cycle
=================== ====================================================

In the block the arbiters' ``rst_n`` is the block's registered reset, so the
ports open in the first cycle after reset as the interface specification
defines it.

Idle
----

Each arbiter drives its own ``idle`` for the power manager (see the Power manager document, section
Idle of a unit), and the manager combines the two for the shared ``port`` gate. Each is a flop that
is set only after two quiet cycles, in which no client offers an address or data beat, the skid
buffers and the write-order queue are empty and no response is held or arriving (``m_*_rvalid``,
``m_*_bvalid``). An access outstanding at memory does not hold the port awake by itself, because its
client counts it and stays busy until the response.

Assertions
----------

vgd_port_checker is bound to vgd_port_write by vgd_port_bind. It checks that
the master holds AW and W until ready, that ``aw_ready``, ``w_ready`` and the
client B valids are one-hot, that no client is granted without a valid, that
the order FIFO never overflows or underflows. It checks nothing before the first
low sample of the arbiter's registered reset, which starts from a random value
at power-up.

vgd_port_reset_checker is bound to vgd_mem_port and vgd_up_port. It takes the
arbiter's registered reset and checks that every valid and ready output of the
arbiter, on the master port and toward every client, is low in each cycle that
follows an edge with the registered reset low. This covers every cycle of the
reset from the arbiter's first reset edge up to the edge at which ``running``
rises. The read paths have no other bound assertions. The read bench below
checks them.

Synthesis
---------

The synthesis figures of the release RTL (commit d39aad5) are given in the
Synthesis document, section Final RTL.

The read clients were measured when they were added. ``make synth-units`` with
two synthesis threads was run on the read-only build at commit 6def17a, before
the read clients, and at commit 8fcf28f, with them (and a top-level wiring of
them kept outside the repository). Area is in square micrometres.

============== ================================ ================================
Unit           6def17a (cells, area, flop bits) 8fcf28f (cells, area, flop bits)
============== ================================ ================================
vgd_mem_port   11,468, 1,779, 3,705             12,490, 1,854, 3,705
vgd_up_port    9,051, 1,425, 2,522              10,084, 1,500, 2,522
============== ================================ ================================

Flop bits are unchanged. The added cells are about one per output bit of the
idle ``wrp_rd`` port (1,035 bits, mostly ``r_data``), which the run keeps because
it keeps each unit's hierarchy and ports. A trial at commit 281f507 that wired
the idle payload to existing nets instead of constants added 1,036 two-input
buffers to vgd_up_port in the same way, so the constants were kept.

Unit testbench
--------------

``dv/unit/port/run.sh`` builds two benches with the checker and prints one line
per test and a summary of both. tb_port_top holds both arbiters in the
read-only build and runs six tests of the write clients on fixed seeds. Random
clients issue bursts of one to eight beats with random IDs, addresses, strobes
and data. The memory models apply random ready, pair each master AW with its W
beats in order, check every field and beat against the client's own record, and
answer with random latency and response. The harness checks the routing of
every B and R, that ``m_*_bready`` and ``m_*_rready`` follow reset and that
``m_up_arvalid`` stays low. The bench follows the registered reset. It checks
that every valid and ready is low from the second edge with ``rst_n`` low until
the second edge with ``rst_n`` high and counts transfers only from the cycle
after that edge, and the read bench does the same.

=================== ===========================================================
Test                Content
=================== ===========================================================
up_random           three upstream clients, changing offer and ready rates
mem_random          two memory writers and the ring reader
both_random         both ports at once
w_throughput        one client, full ready, at least 95 W beats in 100 cycles
saturated_fairness  every client always offering, at most two grants to others
                    while one waits, no client starved
reset_mid_traffic   five resets under traffic, every client offering in the
                    first cycle after each
=================== ===========================================================

tb_port_read_top holds both arbiters with the five readers (ring, walker and
write path on ``m_mem``, walker and write path on ``m_up``) and is built once for
each build. The readers issue reads with unique IDs, the ring bursts of one to
four beats and the walker and the write path single beats with random ``ar_user``
on ``m_up``. The memory models accept
AR at a random rate, check that each AR is the client's oldest accepted read
with its fields, prefix, size and burst type, and return whole bursts in random
order across IDs with random data and response. The harness checks that every
beat reaches its reader exactly one cycle after it leaves memory with its ID,
data, response and last flag, that R is never refused, that no port grants two
readers in one cycle, and in the read-only build that the write-path readers are
never ready or valid. The tests of the read-write build carry the prefix ``rw_``.

=================== ===========================================================
Test                Content
=================== ===========================================================
read_random_seed*   three seeds, offer, ready and response rates changed in
                    four phases, at least 200 reads per active reader
read_saturated      every reader always offering and every ready high: at least
                    950 AR in 1,000 cycles on each port, no reader waits through
                    more grants than its port has other live readers, and each
                    completes at least 100 reads
read_reset          four resets under traffic, then drained
read_walker_alone   the walker's two readers with the others silent, at least
                    500 reads on each port
=================== ===========================================================

All 16 tests passed under ``make test`` in the CI run of commit ``8000bb8``: 6
of the write bench and 5 of the read bench in each build.
