Power manager (vgd_pwr)
=======================

The power manager (``vgd_pwr``) is the always-on slice of the bridge. It runs on
the ungated ``clk`` and drives the enable of every unit's clock gate from a flop.
A unit's gate closes once the unit and its senders have been idle for the
POWER_POLICY hysteresis, and it opens again in the cycle after any sign of work.
The ready of each input port is held low while the unit behind it is gated. The
power manager also answers the AMBA Q-channel. It stops the whole bridge when
every unit is idle and no transfer is offered at a port, after an optional flush
of the ATC.

Structure
---------

================ ================================================ ======================
Submodule        Contents                                         Flops
================ ================================================ ======================
vgd_pwr          reset register, wake OR, port idle, quiet        one per unit, 1
                 terms, gate enables, qactive, ready gating       qactive, 1 running,
                                                                  1 reset
vgd_pwr_hold     quiet-cycle counter of one unit (one per unit)   16 each
vgd_pwr_qchan    Q-channel state, handshake outputs, ATC flush    3 state, 4 outputs
================ ================================================ ======================

The slice holds 197 flops in the read-only build and 214 in the read-write build,
17 more than release 1.0 for the gate of the SGL walker. ``make synth`` of commit
d39aad5, the release 1.0 RTL without the walker, reports 179 and 196 flop bits for
it, one fewer than that RTL holds, with a worst slack of +1,545 ps and +1,474 ps
(Synthesis, section Final RTL). The flop tables of the idle gating test come
from ``make synth`` of commit b09c4b4, whose RTL holds the walker and its gate,
and give the slice 196 and 213 flop bits with a worst slack of +1,496 ps and
+1,412 ps (Synthesis, sections Results and Flop bits per unit).

Ports
-----

==================== ========= =====================================================
Port                 Direction Use
==================== ========= =====================================================
clk                  in        ungated clock
rst_n                in        synchronous active-low reset, registered in
                               ``u_reset`` before use
flush_on_quiesce     in        POWER_POLICY[0]
hysteresis           in        POWER_POLICY[31:16], quiet cycles before a gate closes
unit_idle            in        registered idle of each unit (UNITS bits), in the
                               unit order (bit 8 from ``vgd_mem_port``, bit 10
                               from ``vgd_sgl``)
up_port_idle         in        registered idle of ``vgd_up_port``
s_axil_awvalid,      in        AXI4-Lite valids, taken from the top-level ports
s_axil_wvalid,
s_axil_arvalid
s_axi_awvalid,       in        inbound valids, taken from the top-level ports
s_axi_wvalid,
s_axi_arvalid
ats_inv_valid,       in        translation-agent valids, taken from the top-level
ats_tcpl_valid,                ports
ats_prgrsp_valid
qreqn                in        Q-channel request
qacceptn             out       Q-channel accept, from a flop
qdeny                out       Q-channel deny, from a flop
qactive              out       from a flop, high after a wake valid or a busy unit
unit_enable          out       enable of each clock gate (UNITS bits), in the unit
                               order, from flops
stopped              out       high in the stopped state, from a flop
atc_flush            out       one-cycle request to clear the ATC
atc_flush_done       in        one-cycle answer to ``atc_flush``
unit_<ready>         in        ready of the unit behind each port in the table below
<ready>              out       ``unit_<ready>`` while the gate of that unit is open
                               and the slice is out of reset, else low
==================== ========= =====================================================

Each output of the ready pairs below is the top-level port of that name, and each
input comes from the unit that drove the port before the power manager was placed.

================================================== =========
Ready pair                                         Gate
================================================== =========
``s_axil_awready``, ``s_axil_wready``,             regs
``s_axil_arready``
``s_axi_awready``, ``s_axi_wready``,               inb
``s_axi_arready``
``ats_tcpl_ready``                                 atc
``ats_inv_ready``, ``ats_prgrsp_ready``            ats
``m_mem_bready``, ``m_mem_rready``,                port
``m_up_bready``, ``m_up_rready``
================================================== =========

The wake inputs are the nine port valids themselves rather than their OR, and the
two port idles are separate inputs, so the top level connects each one by name and
computes nothing. For the same reason the
table of senders is the parameter ``FEEDS`` with the bridge's table as its
default, and the top level passes only ``WRITE_PATH``. ``UNITS`` follows from it:
11 in the read-only build and 12 in the read-write build. The SGL walker
(``vgd_sgl``) has its own gate in both builds, and the write path (``vgd_wrp``)
has one in the read-write build. The walker has no wake input, because no
top-level input port leads to it.

Unit order
----------

Bit u of ``unit_idle`` and ``unit_enable`` belongs to the unit in row u. The
senders are the units that drive a valid, a pulse or a request into the unit on
any channel of the top level, including the statistics pulses and the
containment signals. ``vgd_mem_port`` and ``vgd_up_port`` share the ``port``
gate. Configuration from the registers counts as a send, so a register access
wakes every unit that reads ``cfg``.

=== ====== ========================================================
Bit Unit   Senders
=== ====== ========================================================
0   regs   ring, ats, inb, cpl, rcv
1   ring   regs, cpl, port, rcv
2   split  regs, ring, atc, ats, sub, cpl, rcv, sgl
3   atc    regs, split, ats, inb, cpl, sgl
4   ats    regs, split, atc, cpl
5   sub    regs, split, inb, cpl, port, rcv
6   inb    regs, split, atc, sub, cpl, port, rcv
7   cpl    regs, ring, split, atc, ats, inb, port, rcv
8   port   ring, sub, inb, cpl, sgl
9   rcv    regs, split, cpl
10  sgl    regs, split, atc, port
11  wrp    regs, split, atc, inb, port (read-write build)
=== ====== ========================================================

In the read-write build the write path is also a sender of atc, inb and port. The
walker takes the splitter's walk pulses, the ATC's translation answers and the
master ports' segment beats, and it sends elements to the splitter, lookups and
epoch releases to the ATC and segment reads to the master ports. The registers
count as its sender because it reads the local HBM window from ``cfg``.

The walker's idle enters the quiescence decision like every other unit's, so a
stop is denied while a walk or a segment read is under way.

Clock gating
------------

Unit u is quiet in a cycle when ``unit_idle`` is set for u and for each of its
senders, no sender is relaying and no wake valid is high. A sender is relaying
when its gate is open and one of its own senders is busy. Each unit has a
16-bit counter of quiet cycles that clears in any cycle that is not quiet and
stops at the hysteresis. The enable flop of the gate is cleared at the end of a
cycle that is quiet and in which the counter has reached the hysteresis, so the
gate is closed from the cycle after ``hysteresis + 1`` quiet cycles. It is set
again at the end of the first cycle that is not quiet, so the gate opens in the
next cycle.

The relaying term is needed because the enables are registered. A sender that is
idle but clocked can take a transfer at the end of cycle t and drive its own
output in cycle t + 1. Its idle is still high in cycle t, so only the busy sender
before it can open the receiver's gate in time. A sender whose gate is closed
takes nothing, so its own senders do not count. Counting every sender's senders
instead would cover nearly every unit for every unit and keep the gates open
throughout any traffic.

Any of the nine wake valids opens every gate from the next cycle on. The ready of
each port is the unit's ready while that unit's gate is open and low otherwise, so
a valid that finds the gate closed waits exactly one cycle and is then taken with
every gate open. A unit that takes a transfer at an open port in the first cycle
of the valid passes it on no earlier than the next cycle, when every gate is open.
Every gate then stays open for at least ``hysteresis`` cycles after the wake.

A change of the hysteresis applies to the running counts. A lower value closes a
gate whose count already reaches it. A higher value keeps a gate open until its
count, which stopped at the old value, reaches the new one, so a unit may stay
open for up to the new hysteresis after the change.

The enables and ``qactive`` come straight from flops, so the path to a clock-gate
enable is one clock-to-output delay and a wire, and ``qactive`` never glitches.
The wake valids end at the enable, counter and Q-channel flops of the slice.

Idle of a unit
~~~~~~~~~~~~~~

The gating is safe only if every unit drives its ``idle`` to these rules, because
the power manager sees nothing inside a unit:

* ``idle`` is a flop, reset to 0 or 1;
* it is low in any cycle in which the unit holds work, has a request outstanding,
  or drives a valid or a pulse on any output;
* it is low in the cycle after the unit takes any transfer;
* while it is high, the unit starts no work of its own until it takes a transfer;
* a transfer taken at a top-level input port reaches another unit no earlier than
  the next cycle.

With these rules the receiver's gate is open in every cycle in which a sender
drives a valid or a pulse into it. A gated unit cannot change state, so its idle stays
high until its gate opens. A unit that counts time while idle (a timer or a scan)
must hold ``idle`` low while it counts.

Every unit of the bridge except the ATC sets its ``idle`` only after two quiet
cycles in a row, which covers occupancy flops that follow a transfer by one cycle.
The ATC sets it after one, so that its idle is back in the settle cycle after a
flush. Each unit
document lists, in its section Idle, the work that holds the unit awake.

Q-channel
---------

The power manager starts in the run state with ``qacceptn`` high and ``qdeny``
low. Every handshake output and ``qactive`` come from flops, so each changes one
cycle after the input that caused it.

============ ================================= ===================================
State        Leaves when                       Outputs next cycle
============ ================================= ===================================
run          ``qreqn`` low: to stopped if      stopped: ``qacceptn`` low,
             every unit is idle and no wake    ``stopped`` high; denied:
             valid is high, to flush if        ``qdeny`` high; flush:
             also ``flush_on_quiesce``, else   ``atc_flush`` high
             to denied
flush        at once, to flush wait, or to     ``atc_flush`` low
             settle on ``atc_flush_done``
flush wait   ``atc_flush_done``, to settle
settle       at once: to run if ``qreqn`` is   as for run
             high, else to stopped if every
             unit is idle and no wake valid
             is high, else to denied
stopped      ``qreqn`` high, to run            ``qacceptn`` high, ``stopped`` low
denied       ``qreqn`` high, to run            ``qdeny`` low
============ ================================= ===================================

The decision after a flush waits one settle cycle because the ATC's registered
idle is still low in the cycle of ``atc_flush_done``. The ATC's gate is held open
from ``atc_flush`` to ``atc_flush_done``. A wake valid or a busy unit during the
flush turns the request into a denial, which is signalled after the settle cycle.

In the stopped state every gate is closed and ``stopped`` is high, so every ready
output is low and no transfer is taken with the clocks off. ``qactive`` is set at
the end of any cycle in which a wake valid is high or a unit is busy, in every
state, and cleared otherwise. The quiet counters are held at zero while stopped,
so after the exit every gate is open for at least ``hysteresis`` cycles, and at
once for a wake valid that waited while stopped.

A rise of ``qreqn`` before the answer is a controller error, and the checker flags
it. The flush and flush wait states ignore ``qreqn``, so the flush under way
finishes, and the settle state then returns to run with neither answer when
``qreqn`` is high. An answer already registered when ``qreqn`` rises is shown for
that one cycle and withdrawn in the next, as after a normal exit or deny.

Reset
-----

``rst_n`` is registered once more in ``u_reset``, and every flop of the slice is
reset from that register, so the slice takes its reset values at the second edge
with ``rst_n`` low at its port. At the top level, whose port register adds one
more edge, that is R2 in the terms of the interface specification (section Clock,
reset and builds). The enable flops are set then, so every gate is open from R2
on. The reset register of a gated unit then samples the reset at R3, and the
unit's flops are reset at R4 and see at least 14 edges of reset. From R2
``qacceptn`` and ``qactive`` are high, ``qdeny``, ``stopped`` and ``atc_flush``
are low, the state is run and the counters are zero.

The flop ``running`` is cleared in reset and set at the first edge after it, and
every ready output is gated by it. The gates are open throughout reset, so without
it the ready of a unit that has not yet taken its reset would pass to the port.
The ready outputs are therefore low from R2 until the first cycle after reset,
whatever the units behind them drive, and in that cycle they follow the units'
readies and gates again. ``qreqn`` must be high when reset ends.

Verification
------------

The checker (``vgd_pwr_checker``, bound by ``vgd_pwr_bind``) takes the registered
reset ``unit_rst_n`` as its reset. The checks outside reset are armed only once
that reset has been sampled low at two edges in a row, because it and the register
ahead of it start from random values at power-up. It asserts that after every edge
of that reset, up to and including the first edge after it rises, every gate is
open, ``qacceptn`` and ``qactive`` are high, ``qdeny``, ``stopped``, ``atc_flush``
and every ready output are low, that ``qreqn`` rises only after an answer (the
controller error), that ``qacceptn`` and ``qdeny`` are never asserted together and
change only in the phases the handshake allows, that the bridge stops only on idle
units and after the flush answer, that ``stopped`` matches ``qacceptn`` and closes
every gate, that ``atc_flush`` lasts one cycle, that a gate is closed only after a
quiet cycle, that a wake valid opens every gate in the next cycle, that
``qactive`` follows the cycle before, and that no ready output is high while
stopped, without the unit's own ready or while the gate behind it is closed.

The unit testbench (``dv/unit/pwr/run.sh``) builds the slice twice with its
defaults, once with the eleven units of the read-only build and once with the
twelve of the read-write build, whose tests carry the prefix ``rw_``. Its table of
senders is the one above, written out separately from ``FEEDS``. It models each
unit as a source of work with a registered idle that follows the rules above. Finished work is passed to a
random unit the sender feeds, and a transfer is taken only with both gates open.
The nine wake valids are held until taken, and a wake is taken only through an
open gate. A Q-channel controller requests, waits, exits and continues, and a model
of the ATC answers each flush after 1 to 41 cycles. Every cycle the testbench
compares each gate, ``qactive``, ``qacceptn``, ``qdeny``, ``stopped`` and
``atc_flush`` with its own registered model, and it fails on a valid offered to a
closed gate, a gate still closed in the cycle after a wake valid, a ready output
that differs from the unit's ready and gate, a gate closed on a unit holding work,
a handshake change outside its phase, and a checker assertion at any edge other
than that of a rise of ``qreqn`` it provokes, where it requires one. Each test has
a fixed seed and a cycle watchdog.

A reset of the testbench holds ``rst_n`` low and then high for two more cycles that
it still counts as reset, because the slice's reset register ends the reset one
edge later and the flops leave their reset values at the edge after that. From the
second edge of a reset the testbench checks that every gate is open, the
Q-channel outputs are at their reset values and every ready output is low. While
``rst_n`` is low every unit shows idle, so that only the reset holds the gates
open, and in the two cycles after it every unit shows busy, as the idle flops of
the real units do until their reset ends. The controller raises ``qreqn`` from
the second cycle of a reset, once the slice is in reset.

================== ==============================================================
Test               Stimulus
================== ==============================================================
hysteresis         random work through the table, hysteresis 16
hysteresis_zero    the same with hysteresis 0
hysteresis_change  hysteresis changed at random between 0 and 64 under traffic
hysteresis_max     hysteresis 65,535, gates checked 10 cycles before and after
wake_next_cycle    each wake valid alone after a quiet spell: every gate closed,
                   the port's ready low and ``qactive`` low in the valid's first
                   cycle, every gate open and the wake taken in its second
accept_exit        20 requests on an idle bridge, held stopped, then exit
deny               20 requests with a unit busy
request_race       a wake one cycle before, in the cycle of and one cycle after
                   the fall of ``qreqn``, for each wake valid
flush              requests with the flush policy, a third with a wake during the
                   flush, then one without the policy
reset_states       reset in run, flush, flush wait, settle, stopped and denied,
                   then a wake in the first cycle after reset with hysteresis 0
early_rise         ``qreqn`` raised in the flush, the flush wait, the settle
                   cycle and the first cycle of an accept and of a deny; the
                   checker must flag each rise (its message is printed once
                   per rise), the flush must finish, and the bridge must return
                   to run without a later answer
random             requests, wakes, flushes and hysteresis at random
================== ==============================================================

Every cycle the testbench also drives random unit readies and checks each ready
output against them and the stopped state, and it splits a busy ``port`` at random
between the two master-port idles.

Integration
-----------

``vgd_top`` places the power manager as ``u_pwr`` on the ungated ``clk``. Bit u of
``u_pwr.unit_enable`` drives the enable of the clock gate ``u_gate_<unit>`` (for
example bit 3 drives ``u_gate_atc`` and bit 10 ``u_gate_sgl``, and in the
read-write build bit 11 drives ``g_write_path.u_gate_wrp``), and the unit's idle
reaches ``u_pwr`` on the wire ``idle_<unit>`` of ``vgd_top`` (``idle_mem_port``
and ``idle_up_port`` for the port). A checker bound into ``vgd_top`` can read these names:

=============================== ======================================================
Name in vgd_top                 Meaning
=============================== ======================================================
``u_pwr.unit_enable``           gate enables in the unit order
``u_pwr.idle``                  idles as used, with the two port idles combined
``u_pwr.stopped``               Q-channel stopped state
``u_pwr.atc_flush``             flush request to the ATC
``u_pwr.atc_flush_done``        flush answer from the ATC
``u_gate_<unit>.enable``        the same enable at each clock gate
``clk_<unit>``                  gated clock of each unit
=============================== ======================================================

The power monitor bound into ``vgd_top`` (``vgd_top_power_monitor``) asserts, for
the handshake of each of the 13 input channels, that the gate of the unit behind
it is open, and that the gates of units 0 to 10 are open in the cycle after an
input valid unless the bridge is stopped, open in reset and closed while stopped.
It shows the gates of units 0 to 9 to the top-level tests as ``gates_open``, the
walker's gate as ``walker_gate_open`` and the write path's as
``write_gate_open``.

The idle gating and wake-to-accept targets of the interface specification are
measured by the top-level tests ``power_idle_gating``, ``power_wake`` and the
random power tests (test plan, section Power).
