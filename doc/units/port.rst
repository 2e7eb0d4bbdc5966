Master port arbiters (vgd_mem_port, vgd_up_port)
================================================

The two arbiters merge the units' AXI write clients, and for ``m_mem`` the ring
front end's descriptor reads, onto the block's master ports. Both are built on
one write arbiter, vgd_port_write, and a round-robin arbiter, vgd_rr_arbiter.

======== ============== =======================
Number   m_mem client   m_up client
======== ============== =======================
0        ring_rd (AR)   none
1        inb_wr         inb_wr
2        cpl_wr         cpl_wr
3        none           sub_wr
======== ============== =======================

The master ID is {client number, client ID[5:0]}. B and R are routed back by
the top two bits.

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

AWBURST and ARBURST are INCR. ``m_up_aw_user`` is the client's aw_user, which
carries the PCIe address type.

Responses
---------

``m_*_bready`` and ``m_*_rready`` equal ``rst_n``. B, and R on ``m_mem``, are
registered for one cycle and delivered to the client named by the ID prefix,
which must take them in that cycle. ``m_up_arvalid`` is held low, because the
read-only build has no upstream reads.

Reads on m_mem
--------------

``ring_rd`` AR passes through a skid buffer with prefix 0. R beats whose ID
prefix is 0 are registered and passed to ``ring_rd``.

Reset
-----

The skid buffers, the order FIFO and the arbiter pointers are reset. Every
valid and ready output is combined with ``rst_n``, so all are low in every
cycle of reset.

Idle
----

Each arbiter drives its own ``idle`` for the power manager (see the Power manager document, section
Idle of a unit), and the manager combines the two for the shared ``port`` gate. Each is a flop that
is set only after two quiet cycles, in which no client offers an address or data beat, the skid
buffers and the write-order queue are empty and no response is held or arriving (``m_mem_rvalid``,
``m_*_bvalid``). An access outstanding at memory does not hold the port awake by itself, because its
client counts it and stays busy until the response.

Assertions
----------

vgd_port_checker is bound to vgd_port_write by vgd_port_bind. It checks that
the master holds AW and W until ready, that ``aw_ready``, ``w_ready`` and the
client B valids are one-hot, that no client is granted without a valid, that
the order FIFO never overflows or underflows, and that nothing is offered or
accepted in reset.

Unit testbench
--------------

dv/unit/port/run.sh builds tb_port_top, which holds both arbiters, with the
checker and runs six tests on fixed seeds. Random clients issue bursts of one
to eight beats with random IDs, addresses, strobes and data. The memory models
apply random ready, pair each master AW with its W beats in order, check every
field and beat against the client's own record, and answer with random latency
and response. The harness checks the routing of every B and R, that
``m_*_bready`` and ``m_*_rready`` follow reset and that ``m_up_arvalid`` stays
low.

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

All six pass (``dv/unit/port/run.sh``).
