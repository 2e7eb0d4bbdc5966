Synthesis
=========

Both builds of the bridge, read-only (``vgd_top`` with ``WRITE_PATH`` at 0) and
read-write (``WRITE_PATH`` at 1), are synthesized for ASAP7 at the slow corner (SS, RVT, 0.63 V, 100 C) against one
3,000 ps clock. The synthesis tool, its options and the library list are kept in
``tools/synth.mk`` and ``tools/synth.tcl``, and the Tool flow document names the
tool and the version with which the figures below were measured.

Inputs
------

The file list ``syn/vgd_ro_syn.f`` of the read-only build holds the entries of ``rtl/common.f`` in the same
order, with two differences. The simulation models of the PDK macros are left out,
and the fakeram and fakeregfile macros are read as black boxes through the PDK's
Liberty and LEF views. The clock gate wrapper is taken from
``syn/vgd_clock_gate_asap7.sv``, which places the PDK's integrated clock gate cell
``ICGx1_ASAP7_75t_R`` in place of the latch and AND gate of ``rtl/lib``. The platform
bars ICG cells from free use, so the cell is instantiated by name, as the platform's
own clock gate map does. Both synthesis targets compare the list with
``rtl/common.f`` first and stop if the two are out of step. The read-write list
``syn/vgd_rw_syn.f`` names the read-only list, the write path's file list and the
line ``-GWRITE_PATH=1``, which the synthesis script turns into the top parameter.

The constraints are those of ``syn/vgd.sdc``: a 3,000 ps clock on ``clk`` and
separate minimum and maximum delays on every other port, ``rst_n`` included.
For the block, input and output delays are 900 ps (maximum) and 50 ps
(minimum). The layout flow applies the same file to any unit taken as its own
top (a top whose name ends in ``_unit``), which then gets port budgets of its
own, described under Layout, section Port constraints. The
platform's dont-use list applies. Cells of every library are RVT.

The one timing exception is a false path from ``rst_n``. The port feeds only the
D input of the block's reset register (in a unit layout, of the unit's own
register), and that net is left unbuffered until placement, so its path is timed
only from the clock tree on. The layout flow lifts the exception at that stage
(``pnr/reset_timing.tcl``), and ``rst_n`` keeps the port delays and clock of
every other input. The hook stops the run if no timed path from ``rst_n`` is
left. Every other reset net starts at a reset register and is timed as data. No
valid or ready depends on a reset net through logic.

Targets
-------

==================== ====================== ================================================
Target               Build folder           Run
==================== ====================== ================================================
``make synth``       ``build/synth/vgd_ro`` whole read-only build, flattened, then
                     ``build/synth/vgd_rw`` the whole read-write build, flattened
``make synth-units`` ``build/synth/units``  whole read-only build, each unit kept in place
                                            as its own module and reported by instance
==================== ====================== ================================================

The units are not synthesized alone. ``make synth-units`` keeps the thirteen unit
modules as hierarchy inside the whole design, so each unit is built with the
timing of its real neighbours and with its ports as written. With three
threads, ``make synth`` of commit 9020ac0 took 6.1 minutes for both builds on a
loaded machine. Netlists and reports stay in the build folder and are not
committed.

Timing is reported in two ways. The synthesis estimate includes the buffers,
wires and clock tree that layout will add, and is the figure the netlist was built
for. The static timing report of the same run uses an ideal clock and wire loads by
fan-out, and leaves high fan-out nets unbuffered. Its slacks are therefore
pessimistic on nets that layout will repair, but a path that fails there with a
deep chain of logic is a real risk at 333 MHz.

Results
-------

The figures below were measured by ``make synth`` (``SYNTH_THREADS=3``, on a
machine shared with other jobs) on commit 9020ac0, and replace those of every
earlier run. A flattened netlist names only registers and macros by their
unit, so cells and area are given for the whole build only. Slack is that of
the static timing report, in picoseconds, over the data paths that end inside
each unit. In both netlists ``rst_n`` drives only the D input of the block's
reset register ``u_reset``, and its false path leaves no timed path from it.
The whole build holds one flop bit outside the units.

========== ==================================== ======================================================== ======= =====
Build      Start                                End                                                      Slack   Cells
========== ==================================== ======================================================== ======= =====
read-only  ``u_inb.u_count.inc_own_last``       ``u_inb.u_count.dec_update``                             +67 ps  13
read-write ``u_ats.u_prq.state[25][0]``         ``u_ats.u_prq.u_send_queue.storage[1][74]``              +5 ps   39
========== ==================================== ======================================================== ======= =====

The read-only netlist has 918,019 cells and the read-write one 1,101,295, with
187,280 and 218,083 flop bits. The read-only path runs within the inbound
router's write counters, and the next unit of that build is the completion
engine with +157 ps. The read-write path runs from a page-request group's state
through 39 cells into the ATS engine's queue of page requests to send, and the
next unit of that build is the ring front end with +268 ps. The
read-only netlist has the same cells, flop bits and worst path as that of
8c6847f, whose read-only RTL is the same. The ATS engine is unchanged since
8c6847f as well, and its worst path in the read-write build met by +53 ps in
that run, which shows how far the figures move between runs (below).

Four earlier runs of this RTL's ancestors led to three repairs (section Layout,
the repairs of timing). On 83812d1 the read-write build missed by
-32 ps in the splitter (the run queue's count) and by -33 ps in the inbound
router's staging ready (``u_inb.u_up.free_ids`` into the ready storage), a path
that met in every later run. On af80a78, with the splitter repaired, it missed by -39 ps
in the ATS engine's page-request answers. On 24f2a03, with those repaired, it
missed by -5 ps in the staging slot's flags, and the first repair of that path
(e0f4cea) was built by synthesis as a ripple across the 256 slots and missed by
-259 ps. The read-only build met in every run, by +49 ps to +182 ps.

The figures move between runs, because each run synthesizes the whole design.
Between runs that changed the RTL of one unit only, the worst slack of unchanged
units has moved by up to about 300 ps. A unit with a few tens of picoseconds to
spare can therefore miss in another run.

Flop bits per unit
------------------

The idle gating test counts the flop bits behind each unit's clock gate against
the flop counts of the build under test, taken from ``make synth``.
``tools/flop_table.sh ro`` and ``tools/flop_table.sh rw`` turn the reports of the
two flattened builds into ``dv/tests/cases/flops_ro.tsv`` and
``dv/tests/cases/flops_rw.tsv``, and the first line of each names the commit it
was made from. The script stops on any line of the report it does not parse,
and adds a row ``top`` for flop bits outside the units, which the test counts as
ungated. The read-write table holds the write path (``u_wrp``, behind
``u_gate_wrp``), and its micro-TLBs are counted in ``u_atc``.
``vgd_mem_port`` and ``vgd_up_port`` share one clock gate (``u_gate_port``), the
walker (``u_sgl``) has its own (``u_gate_sgl``), and ``vgd_pwr`` runs on the
ungated clock.

The present tables were made from ``make synth`` of commit 9020ac0 (section
Results). ``power_idle_gating`` (seed 301) was run with them on the RTL of the
same commit by ``dv/run_top.sh``, the top-level part of ``make test``, with a list
of that test alone (``TEST_LIST`` for the read-only build and ``TEST_LIST_RW`` for
the read-write build, ``JOBS=2``):

=========== ============== ============== ===================== ======
Build       Flop bits      Gated          Ungated               Result
=========== ============== ============== ===================== ======
read-only   187,280        187,083        196 power manager,    passed
                           (99.9%)        1 ``top``
read-write  218,083        217,869        213 power manager,    passed
                           (99.9%)        1 ``top``
=========== ============== ============== ===================== ======

Every gate was closed after the 2,000 idle cycles, the walker's included, so
only the always-on power manager and the bit outside the units count as
ungated. The target is 95%. The test's traffic holds no scatter-gather lists,
so it does not show that the walker's gate closes again after the walker has
worked.

Earlier synthesis runs
----------------------

The runs below are a record of older commits, in the order in which they were
made.

Splitter context row
~~~~~~~~~~~~~~~~~~~~

Measured by ``make synth`` (``SYNTH_THREADS=3``) on the commit that registers the
splitter's context row before its cutter and times the reset input. A flattened
netlist names only registers and macros by their unit, so cells and area are
given for the whole build only. Slack is that of the static timing report, in
picoseconds, over the endpoints inside each unit. The data column covers paths
that start at registers, macros and inputs other than ``rst_n``, and the reset
column paths that start at ``rst_n``.

============== ========= ======= ======= ========= ======= =======
Unit           Read-only                 Read-write
-------------- ------------------------- -------------------------
\              Flop bits Data    Reset   Flop bits Data    Reset
============== ========= ======= ======= ========= ======= =======
vgd_regs       15,447    +243    +1,156  15,431    +883    +1,211
vgd_ring       7,890     +70     +96     7,890     +189    +278
vgd_split      7,809     +225    -387    7,820     +418    -189
vgd_atc        34,691    +97     +1,118  51,898    -169    +1,107
vgd_ats        12,780    +485    +1,442  12,813    +334    +1,156
vgd_rcv        8,559     +332    +557    8,559     +368    +711
vgd_sub        4,062     +289    +1,174  4,062     +255    +1,213
vgd_inb        48,459    +208    -121    49,802    +208    -202
vgd_cpl        13,812    +304    -49     13,809    +146    -80
vgd_mem_port   3,650     +1,229  +1,007  3,664     +1,337  +1,172
vgd_up_port    2,502     +1,213  +977    3,663     +1,238  +930
vgd_pwr        167       +1,394  +1,527  183       +1,410  +1,536
vgd_wrp        none      none    none    12,537    +252    +400
whole build    159,828   +70     -387    192,131   -169    -202
============== ========= ======= ======= ========= ======= =======

==================================== ================ ================
Figure                               Read-only        Read-write
==================================== ================ ================
cells, macros included               758,562          935,773
area (um2), macros included          287,304          324,783
latches                              0                0
synthesis estimate with layout       +4 ps            +21 ps
buffering, worst path
==================================== ================ ================

The synthesis estimate's latest path runs from ``rst_n`` to ``s_axi_wready`` in
both builds. The write path's micro-TLBs inside the ATC add 17,207 flop bits, and
its reorder buffer and tag-table copy take 48 more register-file macros (440
``fakeregfile_128x64`` in all, against 392).

The splitter's path from its context row into the cutter's block count missed
by 36 ps (read-write) and 1 ps (read-only) in the previous flattened run. The
row's address, SLBA, byte count, LBA shift and replay range are now registered
with the cut limits, so the length and block count are formed from flops alone.
The splitter's worst data path is now +225 ps (read-only, from the context
memory's read-row register into the wait-list memory's write address, 29 cells)
and +418 ps (read-write). Its flop count grew by 42 bits.

Paths that still miss in this run:

* ATC, read-write, -169 ps: from the lookup set register through the victim
  choice into the way valid flags (54 cells). The same path has +97 ps in the
  read-only build. The ATC's path from a staged miss through the miss-table
  match into the waiter link memory's write address (-113 ps read-write in the
  previous run) is not among the five worst ATC endpoints of this run.
* Reset, every build, in a run without the reset's false path (the figures
  below): ``rst_n`` gates valids and readys in logic (the
  inbound router's staging readys, for example), and with the 900 ps input delay
  of every port these paths are long. The worst are in the splitter (-387 ps
  read-only, -189 ps read-write, into the engine's event registers, 13 cells
  with one net of 34 loads left unbuffered), the inbound router (-121 ps and
  -202 ps, 36 and 39 cells) and the completion engine (-49 ps and -80 ps,
  20 and 21 cells).

Kept units
~~~~~~~~~~

Measured earlier by ``make synth-units`` on the commit that wired the power
manager into the top level, before the write path and the reset's input delay.
Cells and area include the macros, and slack is that of the static timing
report over each unit's endpoints.

============== ========= ========== ========== ===========
Unit           Cells     Area       Flop bits  Worst slack
============== ========= ========== ========== ===========
vgd_regs       61,140    8,856      15,431     +707
vgd_ring       47,147    12,335     8,263      +363
vgd_split      34,870    42,237     7,684      +128
vgd_atc        208,935   45,897     33,009     +69
vgd_ats        48,898    7,055      12,813     +358
vgd_rcv        39,338    9,705      8,574      +276
vgd_sub        19,929    26,288     4,102      +236
vgd_inb        236,058   104,141    48,538     +1
vgd_cpl        64,763    29,071     14,326     +188
vgd_mem_port   11,461    1,781      3,705      +1,519
vgd_up_port    9,057     1,428      2,522      +1,626
vgd_pwr        1,027     130        167        +1,372
vgd_top        782,637   288,925    159,134    +1
============== ========= ========== ========== ===========

After the ATC's link register
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` was run again (``SYNTH_THREADS=1``) after the ATC's merge was
changed to write its waiter link a cycle after the miss-table match, and the
inbound router to take the 4 KiB page from the ATC. Both builds met the clock.

================ ============== ==============
Figure           Read-only      Read-write
================ ============== ==============
cells            745,863        920,915
area (um2)       285,733.8      322,923.7
flop bits        156,964        188,926
worst slack      +42 (ATC)      +30 (write path)
ATC flop bits    34,683         51,634
ATC worst slack  +42            +197
estimate         +4             +17
================ ============== ==============

The ATC's path from a staged miss into the link RAM's write address no longer
appears among its five worst paths. Its worst paths in this run run from the
second stage's set into the valid bits (read-only) and from the miss-table match
into an entry's list head (read-write). The inbound router lost 2,816 flop bits,
the page-number bits and page size that each staging slot kept to place the
ATC's answer. The splitter met the clock in this run (+177 ps read-only, +225 ps
read-write) without a change, within the spread between runs.

Merged design
~~~~~~~~~~~~~

``make synth`` (``SYNTH_THREADS=4``) on the merged design before the ATC's late
install (commit ``7fd1b0c``, the commit the flop tables name) met the clock in
the read-only build and missed it in the read-write build:

================ ============== ==============
Figure           Read-only      Read-write
================ ============== ==============
cells            757,514        922,089
area (um2)       286,427.6      323,163.7
flop bits        156,973        189,039
worst slack      +90 (ring)     -128 (ATC)
write path       none           -38
estimate         +10            +15
================ ============== ==============

The ATC's failing path runs from the lookup's set register through the victim
choice into the way valid flags (53 cells), and the write path's from the
memory port's returned ID into the reorder buffer's response flags (17 cells).
The ATC's install now sets its valid flag a cycle after the victim choice and
after each row select. A read-write run with that change, and with a reorder
buffer that registers its fill results before decoding them, met the clock with
+79 ps (ATC, second-stage set into the epoch counters) and +290 ps on the write
path. The reorder buffer now registers its fill results in that way, but neither
flattened build was synthesized with it. The write path synthesized alone in the
read-write build (``make pnr-unit PNR_BUILD=vgd_rw PNR_UNIT=vgd_wrp
PNR_STOP=synth``) has a worst slack of +401 ps, from the read pointer of the
translation answer queue into a ``last`` flag of the reorder buffer (29 cells).
Before the change the same run gave +104 ps, from the upstream port's returned
ID into a response flag of the reorder buffer (19 cells). A unit run times the
returned ID from an input port with the 900 ps input delay that the unit
constraints then gave, not from the memory port's registers, so the cross-unit path needs the flattened
run. A read-only run after the valid-flag change but before the row
select change missed by 13 ps (ATC, second-stage set into the SRAM enables, 47
cells). Neither build was synthesized on the RTL with both changes.

Registered reset
~~~~~~~~~~~~~~~~

``make synth`` (``SYNTH_THREADS=2``, on a machine shared with other jobs) on
commit e46e6e3, which registers the reset at the block's port and at every
unit's boundary, gives every unit only its own configuration view, and holds the
changes below, met the clock in both builds. The reset has no path through
logic any more, so the reset column of the earlier tables is empty (``none``).

============== ========= ======= ========= =======
Unit           Read-only         Read-write
-------------- ----------------- -----------------
\              Flop bits Data    Flop bits Data
============== ========= ======= ========= =======
vgd_regs       15,433    +603    15,433    +412
vgd_ring       7,892     +263    7,892     +243
vgd_split      7,809     +299    7,820     +203
vgd_atc        34,687    +348    51,640    +186
vgd_ats        12,783    +378    12,816    +260
vgd_rcv        8,574     +366    8,574     +504
vgd_sub        4,071     +641    4,071     +610
vgd_inb        45,647    +153    46,989    +6
vgd_cpl        13,814    +334    13,814    +237
vgd_mem_port   3,652     +1,249  3,666     +1,506
vgd_up_port    2,504     +1,397  3,665     +1,261
vgd_pwr        179       +1,511  196       +1,516
vgd_wrp        none      none    12,566    +650
whole build    157,046   +153    189,143   +6
============== ========= ======= ========= =======

==================================== ================ ================
Figure                               Read-only        Read-write
==================================== ================ ================
cells, macros included               790,005          968,975
area (um2), macros included          289,251          326,881
latches                              0                0
synthesis estimate with layout       +4 ps            +12 ps
buffering, worst path
==================================== ================ ================

The RTL changes that these runs measure, each made for a path that missed or
came within a few picoseconds in a run before it:

* ATC: an install into the SRAM waits a cycle while a probe of its own set is in
  the second stage, so the victim choice and the SRAM enables no longer wait on
  the tag compare and the pin it produces (-31 ps before, from the second-stage
  set into the SRAM enables, read-only).
* ATC: the epoch counts are registered before the counter adders, and the idle
  test adds them back (+15 ps before, second-stage set into the epoch counters,
  read-write).
* Inbound router: a staged fill's route is decided as the fill is registered
  (+12 ps before, from the fill register through the window compares into the
  ready queues, read-only).
* Submission engine: the fullness of each admin queue is a flop (-32 ps before,
  from the recovery unit's admin queue through the queue indices into the admin
  SQ's write enable, read-only).

The worst path of the read-write build, +6 ps, runs from the read pointer of
the inbound decode's queue into the counter of refused accesses (48 cells), and
of the read-only build, +153 ps, from the upstream write ID list into the
staging ready queues (37 cells). A change that registered the write refusal
before the counter delayed REJECT_COUNT by a cycle and failed
``inbound_refused_accesses``, whose check reads the count right after the
responses, so it was taken back, although the specification gives no bound on
when the count is seen. The read-write build's margin is therefore far below the spread
between runs.

Commit f44da44
~~~~~~~~~~~~~~

These figures are a record of the release RTL before the registered group
pick, measured by ``make synth`` (``SYNTH_THREADS=2``, on a machine shared with
other jobs) on commit f44da44. Against commit e46e6e3 (section Registered reset)
that RTL holds the VERSION register, the ring interrupt enable carried once,
the ring's count of outstanding descriptor reads, the ATC's mark of a done
miss-table entry, and two changes of the inbound router made for the path of
+6 ps in that run:

* the write refusal is registered before the refusal queue, and sent straight
  from that register when nothing waits, so REJECT_COUNT moves in the same cycle
  as before;
* the pick of the next completion entry is made from the next pending set and
  registered, so the 128-bit entry select toward the completion queue starts at a
  flop. Without it, a run with the first change alone missed by 240 ps on that
  select, whose net of 37 loads was left unbuffered.

============== ========= ======= ========= =======
Unit           Read-only         Read-write
-------------- ----------------- -----------------
\              Flop bits Data    Flop bits Data
============== ========= ======= ========= =======
vgd_regs       15,433    +444    15,433    +337
vgd_ring       7,895     +342    7,895     +261
vgd_split      7,809     +162    7,820     +90
vgd_atc        34,687    +359    51,640    +106
vgd_ats        12,783    +379    12,816    +211
vgd_rcv        8,574     +652    8,574     +415
vgd_sub        4,071     +631    4,071     +620
vgd_inb        45,653    -143    46,995    +61
vgd_cpl        13,813    +304    13,814    +447
vgd_mem_port   3,652     +1,544  3,666     +1,232
vgd_up_port    2,504     +1,331  3,665     +1,339
vgd_pwr        179       +1,527  196       +1,521
vgd_wrp        none      none    12,566    +641
whole build    157,054   -143    189,152   +61
============== ========= ======= ========= =======

The read-only build had 789,917 cells and 289,143 um2, the read-write build
969,400 cells and 326,856 um2, with no latch, and the synthesis estimates were
+7 ps and +19 ps. The read-write build met the clock by 61 ps, from the inbound
router's list of free write IDs into the staging ready queues (34 cells). The
read-only build missed by 143 ps, from the inbound router's finished-command
flags through the pick of one among 1,024 and back into the flags (42 cells,
with nets of 29 to 39 loads left unbuffered). That miss was listed as a known
timing miss until the registered group pick of the release RTL removed it.

Final RTL
~~~~~~~~~

The figures below were measured by ``make synth`` (``SYNTH_THREADS=3``, on three
CPUs of a machine shared with a soak and a unit layout) on commit d39aad5, whose
RTL is that of release 1.0. A flattened netlist names only registers and macros
by their unit, so cells and area are given for the whole build only. Slack is
that of the static timing report, in picoseconds, over the endpoints inside each
unit. The reset has no path through logic (section Registered reset), so only
data paths are given. The whole build holds one flop bit outside the units.

Against commit f44da44 the release RTL changes the inbound router's counter
only. The group of the next finished command is chosen a cycle ahead, from the
done flags of the previous cycle, and held in a register (``group_pick``), and
the pick within the group reads that register. The summary of the 32 groups is
therefore off the path from the flags back into themselves, which missed by
143 ps in the read-only run of f44da44 (above). A group that has emptied since it
was chosen gives one cycle without a pick. The register adds five flop bits to
the unit in each build.

============== ========= ======= ========= =======
Unit           Read-only         Read-write
-------------- ----------------- -----------------
\              Flop bits Data    Flop bits Data
============== ========= ======= ========= =======
vgd_regs       15,433    +395    15,433    +346
vgd_ring       7,895     +264    7,895     +190
vgd_split      7,809     +225    7,833     +195
vgd_atc        34,687    +299    51,640    +156
vgd_ats        12,783    +141    12,816    +112
vgd_rcv        8,574     +436    8,574     +400
vgd_sub        4,071     +646    4,071     +515
vgd_inb        45,658    +186    47,000    +247
vgd_cpl        13,814    +486    13,814    +338
vgd_mem_port   3,652     +1,089  3,666     +1,163
vgd_up_port    2,504     +1,343  3,665     +1,254
vgd_pwr        179       +1,545  196       +1,474
vgd_wrp        none      none    12,566    +595
whole build    157,060   +141    189,170   +112
============== ========= ======= ========= =======

==================================== ================ ================
Figure                               Read-only        Read-write
==================================== ================ ================
cells, macros included               791,363          968,170
area (um2), macros included          289,185          326,824
latches                              0                0
synthesis estimate with layout       +1 ps            +20 ps
buffering, worst path
==================================== ================ ================

Both builds meet the clock. The worst path of each build runs in the ATS
interface, from the page request group slots into the send queue: +141 ps in
the read-only build (39 cells) and +112 ps in the read-write build (38 cells).
In the read-write build the inbound router's worst path is now the done pick,
from the registered group through the bit pick into the flags (31 cells, +247
ps). In the read-only build the pick is not among the unit's five worst paths,
and the worst (+186 ps, 38 cells) runs from the read decode's address register
into the count of pending refusals. The synthesis estimate's latest path runs
into ``s_axi_wready`` in the read-only build and into the enable of an ATC
lookup memory in the read-write build.

Besides the five bits of the inbound router, the read-only completion engine
holds one bit more and the read-write splitter 13 bits more than in the run of
f44da44, although their RTL is the same. The cause was not looked into.

Scatter-gather list RTL
~~~~~~~~~~~~~~~~~~~~~~~

Commit ce0411c adds the SGL walker (``vgd_sgl``, behind its own clock gate
``u_gate_sgl``) and changes most other units. ``make synth``
(``SYNTH_THREADS=3``) was run on commit d327380, whose RTL and synthesis inputs
are those of ce0411c and whose synthesis script reports the walker as a unit of
its own. The machine was shared with other builds and tests, and the two builds
took 4.4 and 5.2 minutes. Slack is that of the static timing report, in
picoseconds, as in Final RTL above.

============== ========= ======= ========= =======
Unit           Read-only         Read-write
-------------- ----------------- -----------------
\              Flop bits Data    Flop bits Data
============== ========= ======= ========= =======
vgd_regs       15,441    +586    15,441    +572
vgd_ring       7,968     +155    7,968     +203
vgd_split      9,025     +35     9,034     +211
vgd_sgl        17,391    -2,202  17,325    -1,728
vgd_atc        34,930    +4      51,782    +0
vgd_ats        12,816    +376    12,816    +185
vgd_rcv        8,574     +682    8,574     +534
vgd_sub        4,080     +378    4,080     +557
vgd_inb        46,682    +134    48,024    +238
vgd_cpl        13,825    +326    13,825    +341
vgd_mem_port   3,667     +916    3,670     +1,611
vgd_up_port    3,669     +1,386  3,672     +1,510
vgd_pwr        196       +1,436  213       +1,354
vgd_wrp        none      none    12,564    +80
whole build    178,265   -2,202  208,989   -1,728
============== ========= ======= ========= =======

==================================== ================ ================
Figure                               Read-only        Read-write
==================================== ================ ================
cells, macros included               881,435          1,060,233
area (um2), macros included          309,689          347,102
latches                              0                0
synthesis estimate with layout       +11 ps           +10 ps
buffering, worst path
==================================== ================ ================

Both builds miss the clock in the walker's decode:

========== ======================================= =================================== ========= =====
Build      Start                                   End                                 Slack     Cells
========== ======================================= =================================== ========= =====
read-only  ``u_sgl.u_decode.read_pass[118]``       ``u_sgl.u_decode.read_pass[101]``   -2,202 ps 31
read-write ``u_sgl.u_decode.result_valid``         ``u_sgl.u_decode.read_pass[100]``   -1,728 ps 44
========== ======================================= =================================== ========= =====

Both paths close a loop of the decode pipeline in one cycle. The slot held by a
stage of the pipeline (the slot of the read stage, bit 4 of ``read_pass``, in the
read-only build, and the valid of the result stage in the read-write build) sets
the pipeline's busy mask, which takes that slot out of the decode requests in
``vgd_sgl``. The round-robin pick over the 32 slots (``u_pick``) then chooses a
slot, and its number selects the slot's buffer half, descriptor index and other
fields, which load ``read_pass`` of the read stage. The endpoints of the five
worst paths of each build are bits of the descriptor index and of the half's
fields.

In the read-only build the path reaches the pick's select net, of 123 loads,
after 1,876 ps. Two nets of 50 and 44 loads after it are left unbuffered by the
static report, with slews of 1.8 and 2.6 ns, and their two inverters take
2,245 ps of the path. In the read-write build the logic takes 1,856 ps before
three nets of 43, 126 and 42 loads. The synthesis estimate with layout buffering
meets the clock in both builds, and its latest path in the read-write build also
runs in the walker, from its read unit's response register into its count of
owed beats (``u_sgl.u_read.owed``). The walker of this RTL was not laid out, so whether
layout repairs these paths is not known. The depth of logic before the
unbuffered nets is the kind of path that Targets names as a real risk. The flow
was stopped at synthesis for both builds of this RTL. The walker's later RTL
registers the pick (commit d428d45), and its unit layout on 0dbff44 met
(section Layout).

The walker's RTL of commit a138a6c (which also registers the slot chosen for
each read port before its address is read) was synthesized by ``make synth-ro``
and ``make synth-rw``. The read-only build met the clock with +122 ps, the walker
with +171 ps (from ``decode_half`` into ``u_decode.fetch_slot``, 46 cells). A
``make synth`` of the merged RTL before that commit had missed by -72 ps in the
read-only build, from the pending mask of a read port into its address register
through the round-robin pick.

The walker's beat scan now registers the beat's geometry before its checks,
and the memory port gives the walker and the write path their own R ID
register (commit 3da66f0). ``make synth-ro`` and ``make synth-rw`` of that RTL
met the clock with +16 ps and +49 ps, both from the ATC's staged miss
(``u_atc.u_agent.u_miss.staged_node``) into its waiter heads (``entry_head``),
29 and 26 cells. The walker has +118 ps and +159 ps, from the scan's length
left into a slot's read state, 43 and 44 cells. The flop tables were not made
again from these runs.

Commit 5089167 adds, over 3da66f0, the page requests of completion records, the
release of contained drives, the ATC's fill hold and the write path's use of the
micro-TLB page, and its RTL is that of the unit layouts. There ``make synth-ro``
missed with -142 ps, from the remaining length of the walker's second beat scan
(``u_sgl.g_scan[1].u_scan.remaining_held``) into a slot's read state, 60 cells,
and has the ATC's staged miss at -38 ps. ``make synth-rw`` missed with -22 ps,
from the ATC lookup's set register (``u_atc.u_lookup.b_set``) into the epoch
read counts, 47 cells, and has the walker at +114 ps. The same paths met in the
unit layouts of section Layout. The flop tables were not made again.

The repairs of both misses and of the thin ATC paths (section Layout, Port
budgets, lists the changes) were first synthesized as flattened builds on the
commits of the separate repairs, each of which holds one or two of them:

========  ========== ============ ==============================================================
Commit    Holds      Target       Worst path (static timing report)
========  ========== ============ ==============================================================
3c24cf9   walker     synth-ro     +119 ps, ``u_rcv.now[1]`` into ``u_rcv.now[32]``, 24 cells;
                                  walker +317 ps (``u_sgl.read_va`` increment, 55 cells)
3c24cf9   walker     synth-rw     +5 ps, ``u_ats.u_prq.state`` into itself, 53 cells; walker
                                  +336 ps
cb1971a   ATC        synth-rw     +101 ps, ``u_inb.u_decode.u_decided.read_ptr`` into
                                  ``u_inb.u_write.cqe_pick``, 42 cells; ATC +264 ps
cb1971a   ATC        synth-ro     -4 ps, ``u_inb.u_stage.landing`` into the staging ready
                                  storage, 36 cells; ATC +381 ps; the walker, not yet
                                  repaired there, +114 ps
4a9a3eb   SQ room    synth-ro     -124 ps in the walker, not yet repaired there
4a9a3eb   SQ room    synth-rw     +39 ps in the walker; ``vgd_sub`` +528 ps and +613 ps
========  ========== ============ ==============================================================

Other units have little margin in the run of ce0411c. The ATC has +4 ps in the read-only
build (``u_atc.u_lookup.b_op`` into the enable of a lookup memory, 42 cells) and
+0 ps in the read-write build (``u_atc.u_victim.install_late_way`` into
``u_atc.u_epoch.read_count``, 38 cells). The read-only splitter has +35 ps, from
the context memory's read-row register into the write address of a wait-list
memory (29 cells). Flop counts changed against the release in most units, the
splitter by 1,216 bits and the upstream port by 1,165 bits in the read-only
build.

``make synth-units`` and the gate-level checks were not run on this RTL.

Layout
------

Each unit of both builds is placed and routed on its own, at full size, by the
OpenROAD flow scripts for ASAP7 with the project's router (Tool flow, section
Unit layout). ``make pnr`` runs every unit and then prints the table of
``make pnr-report``, and ``make pnr-unit PNR_BUILD=vgd_ro PNR_UNIT=vgd_pwr`` runs one.
Every file of a run stays in ``build/pnr/BUILD/UNIT`` and is not committed.

A unit is synthesized as the top of a wrapper that ``syn/unit_wrapper.py`` writes
into the build folder. An interface port of a top module takes the interface's
default parameters, so a stream's data would shrink to one bit. The wrapper
builds each interface of the unit with the parameters that ``vgd_top`` gives it
and brings the modport's members out as plain ports named
``interface_member``. The unit inside is whole and keeps its parameters, and
``WRITE_PATH`` is 1 in the read-write build. ``vgd_ats``, ``vgd_sub``,
``vgd_cpl``, ``vgd_rcv`` and ``vgd_sgl`` have no ``WRITE_PATH`` parameter and are
the same in both builds, so they are laid out once, with the read-only units.

All units share ``pnr/config.mk`` and the constraints of ``syn/vgd.sdc``, which
then apply to the wrapper's ports. The settings that differ from the platform's
defaults are these:

=========================== =================================================== ==============================================
Setting                     Value                                               Reason
=========================== =================================================== ==============================================
corners                     WC (SS, 0.63 V, 100 C) for the flow, WC and BC      both corners are reported
                            (FF, 0.77 V, 25 C) timed
port delays                 a boundary per connection, counted from the clock   budgets that add up between units at
                            at the unit's reset register                        every corner (Port constraints below)
port drive and load         ``BUFx2_ASAP7_75t_R`` on inputs, 4 fF on outputs    a neighbour's buffer and pin
clock uncertainty           50 ps setup, 10 ps hold                             jitter and variation outside the corners
pin layers                  M4 and M6 across, M5 and M7 up                      the stream ports of the port units, the
                                                                                registers and the ring (7,113 to 13,647 pins)
core utilization            40%; ``vgd_up_port`` 10%,                           the die edge must hold the unit's pins, at
                            ``vgd_mem_port`` 12%, ``vgd_regs`` 20%,             about 18 per micrometre of perimeter
                            ``vgd_ring`` 30%
macro halo                  2 um
register-file views         copies with M4 obstructed up to the edges           router faults at the macro pins (Register-file
                                                                                macros below)
reset input                 false path until placement, then timed with the     ``pnr/reset_timing.tcl`` before the clock tree
                            data inputs' port delays and clock
hold repair                 ``repair_timing -hold`` with no cap on buffers,     ``pnr/hold_repair.tcl``; the flow's cap stopped
                            after the clock tree                                at 4,146 buffers on ``vgd_mem_port`` under the
                                                                                earlier port constraints
=========================== =================================================== ==============================================

Port constraints
~~~~~~~~~~~~~~~~

In the block, every port of a unit meets a port of another unit or a port of
the block. A unit laid out alone counts its port delays from the clock at its
own reset register (``u_unit.u_reset``, through ``-reference_pin``), so that
they follow the unit's clock tree at each corner. The constraints do this only
where the top's name ends in ``_unit``, and ``make synth`` reads the block's
constraints of section Inputs. Until the clock tree is built every clock pin,
the reference included, arrives at 0 ps. ``make synth-ro`` on commit 95f9068
(``SYNTH_THREADS=3``) printed no message about the constraints and gave the
read-only block a worst slack of +122 ps, as before them.

Every connection between two units has one boundary time, counted from the
reference clock. The unit that reads the connection takes the boundary as its
maximum input delay, and the unit that drives it takes the period plus the skew
budget less the boundary as its maximum output delay, so the two budgets of a
connection always add up to 3,060 ps. The figures are these:

======================= ===================== ===============================================
Figure                  Value                 Reason
======================= ===================== ===============================================
period                  3,000 ps              the clock
skew budget             60 ps                 the spread of register clocks over the trees of
                                              two units (table below); the reference registers
                                              of two units must arrive within it in the block
default boundary        1,530 ps              half of the period and the skew budget
setup uncertainty       50 ps                 jitter and variation outside the corners
hold uncertainty        10 ps                 variation only, because a hold check compares
                                              one edge with itself
earliest input change   0 ps                  an input may change from its reference clock on
output hold             50 ps                 the skew budget less the hold uncertainty
port driver             ``BUFx2_ASAP7_75t_R`` a neighbour's output buffer
port load               4 fF                  a neighbour's pin and about 20 um of wire
                                              between the units (0.17 fF/um on the platform's
                                              layers)
block input boundary    700 ps                the block's 900 ps, less the earliest reference
                                              clock (203 ps)
block output boundary   1,750 ps              the block's 900 ps before the edge, with the
                                              latest reference clock (452 ps)
block output hold       -50 ps                the block's 50 ps minimum output delay
======================= ===================== ===============================================

The skew budget and the block figures rest on the clock arrival at the
registers after the clock trees of two units of the read-only build, taken from
their CTS reports and from the clock pins of every register (the trees of runs
under the earlier port constraints, on the RTL of commit d0f8bf9):

============ ============================ ============================
Unit         WC (SS), ps                  BC (FF), ps
============ ============================ ============================
``vgd_rcv``  391 to 420, median 402       203 to 237, median 212
``vgd_ring`` 431 to 452, median 440       229 to 260, median 238
============ ============================ ============================

Setup adds up at every corner. Take a path from a register of unit A through
A's output and B's input to a register of B, with reference clocks RA and RB, a
boundary of b and a wire of w between the units. A's layout has the path
settled at its port by RA + b - 60 - 50. B's layout checks the rest of the path
from RB + b against its register's clock one period later, less 50 ps. The
real path therefore meets setup with the 50 ps uncertainty as long as
RA - RB + w is no more than 110 ps: the two reference clocks within the 60 ps
skew budget and the wire between the units within 50 ps.

Hold adds up at every corner in the same way. A's layout checks that its
output changes no earlier than RA + 60 (the 50 ps output hold and the 10 ps
uncertainty), and B's layout checks its own path against an input change at
RB. With RA no more than 60 ps before RB, every change that B's register sees
comes after the one that B's layout assumed, so the hold of each connection
between two units is checked by the reading unit, at WC and at BC.

A path that passes through a unit without a register, such as a ready that
follows a valid or a lookup that answers in the same cycle, needs the
boundary after it to lie later than the one before it. ``syn/port_budgets.py``
lists the connections of every unit from ``vgd_top``, reads the through paths
of each unit's synthesized netlist at WC (``syn/through_paths.tcl``), and asks
for 1.3 times the path's delay, 90 ps for the port buffers, driver and load,
and the skew budget and setup uncertainty between the two boundaries. It
spreads the excess evenly over the two connections, keeps every boundary
between 600 and 2,460 ps, and writes the figures into the per-port section of
the constraints. The input of a through path is taken to change 50 ps after
its reference clock, and its driver holds it until 110 ps, so that the
through output still holds through the skew budget. ``make pnr-port-budgets``
runs the synthesis of every unit of both builds in ``build/through``, the path
list and the script. The committed budgets (commit 6ef74c6) come from the target
run on the RTL of commit 750e4e9, whose units are those of the layouts below
(the registers' mailbox change of b09c4b4 adds no through path). The longest through
path of each unit, at the largest delay of the two builds, in the first
derivation on the RTL of commit 26f7173:

================ ========================================= ========== ========== ==========
Unit             Path                                      Delay, ps  Before, ps After, ps
================ ========================================= ========== ========== ==========
``vgd_atc``      ``utlb_lookup`` to ``utlb_lookup_ppn``    718        690        1,825
``vgd_split``    ``contain_contained`` to ``replay_ready`` 505        913        2,043
``vgd_sub``      ``sq_reserve_data`` to                    497        1,106      1,954
                 ``sq_reserve_ready``
``vgd_mem_port`` ``cpl_wr_aw_valid`` to                    484        1,115      2,153
                 ``cpl_wr_aw_ready``
``vgd_up_port``  ``sgl_rd_ar_valid`` to                    438        1,114      2,108
                 ``sgl_rd_ar_ready``
``vgd_rcv``      ``cfg_drive_enable`` to                   202        1,192      1,656
                 ``mailbox_sqe_ready``
``vgd_inb``      ``abort_mark_valid`` to                   167        1,321      1,739
                 ``read_mark_ready``
``vgd_pwr``      ``unit_ats_tcpl_ready`` to                27         1,514      1,750
                 ``ats_tcpl_ready``
================ ========================================= ========== ========== ==========

``vgd_regs``, ``vgd_ring``, ``vgd_sgl``, ``vgd_ats``, ``vgd_cpl`` and
``vgd_wrp`` have no through path. A change to the RTL of any unit can change
these paths, and with them the budgets of its neighbours, so the target must be
run again after it and every unit whose budgets changed laid out again.

These cases are not covered:

* Hold at the block's inputs. The block's constraints let an input change
  50 ps after the clock at the block's port, and a unit takes it to change no
  earlier than its reference clock, 203 ps or more later. No layout checks it,
  because the block's constraints give no clock insertion delay.
* The skew budget and the 50 ps between units are requirements on the block's
  clock tree and wiring. The block was not laid out, so neither was measured.
* Paths that end outside the units: the clock-gate enables from ``vgd_pwr`` to
  the top's clock gates and the idle and reset signals keep the default boundary
  at the unit, and no layout times the top's own cells.
* The through paths are those of the synthesized netlists. A layout that grows
  one past its allowance fails its own setup check at that port, so the miss
  shows in the results, but the budgets do not follow it.

Register-file macros
~~~~~~~~~~~~~~~~~~~~

The register-file views (``fakeregfile_64x64`` and ``fakeregfile_128x64``) have
their signal pins on M4 along one side edge, 0.024 um deep, and obstruct M4 only
from 0.1 um inside their side edges, while the fakeram7 views obstruct M4 over
the whole macro. The M4 power straps of ``fakeregfile_128x64`` end 0.048 um from
the edge. On ``vgd_rcv``, 1,191 of the 1,213 router violations of the first
trial lay within 0.5 um of a macro's pin column, most of them at four of its 16
macros, between 0.1 and 0.034 um inside the pin edge: the router ran pin wires
inward into the free strip, where they met the strap ends and the obstruction
(a count of the DRC report against the macro placements of the global-route
database, made for these trials and not kept as a script).

The attempts, in order, on the RTL of commit d0f8bf9 (read-only build unless
marked), with the violations left by the router:

===== ================================================= ======================== ========== =========
Step  Attempt                                           Unit                     Violations Kept
===== ================================================= ======================== ========== =========
\-    none, earlier port constraints                    ``vgd_rcv``              1,213      \-
\-    none, port clocks at 440 ps                       ``vgd_rcv``              1,693      \-
a     copies of the register-file views with M4         ``vgd_rcv``              0          yes
      obstructed up to the edges                        ``vgd_ring``             0
                                                        ``vgd_sub``              0
                                                        ``vgd_cpl``              0
                                                        ``vgd_atc``              0
                                                        ``vgd_ring`` read-write  0
                                                        ``vgd_wrp`` read-write   0
b     macros with the pin edge toward the core and a    not run                  \-         no
      routing channel in front of it
c     M5 straps of the macro grid over the pin column   look only                \-         no change
===== ================================================= ======================== ========== =========

The copies are written by ``pnr/macro_views.py`` into ``flow/macro_views`` of
the unit's build folder, where the flow's make rules build them before the
first stage that reads LEF, and ``ADDITIONAL_LEFS`` names them in place of the
platform's views. They are not committed. With them the router ended at 0
violations on ``vgd_rcv`` and ``vgd_ring``, so step b was not needed and was
not run. The same held on the other five units with these macros (``vgd_sub``,
``vgd_cpl`` and ``vgd_atc`` of the read-only build, ``vgd_ring`` and ``vgd_wrp``
of the read-write build), which had ended with 396 to 7,735 violations in the
earlier runs (Earlier runs below).

For step c, the platform's PDN script gives macros no straps of their own. Its
macro grids only connect the macros' M4 straps to the core grid's M5 straps
(5.4 um pitch), which cross each macro wherever they fall. In the two trials
before step a, the four macros with an M5 strap over their pin column had no
violations, and the others had from 0 to 383. With the copies, an M5 strap lay
over the pin column of 3 of the 16 macros of ``vgd_rcv`` and of 4 of the 24 of
``vgd_ring``, and the routes were clean either way, so the grid is unchanged.

Detailed routing had been stopped after 12 iterations, because the router
stalled on these faults. The cap is removed, and the flow's default (64
iterations) applies: with the copies, every unit reached 0 violations and
stopped after 7 to 10.

Checks
~~~~~~

The flow's final report hook (``pnr/final_checks.tcl``) writes ``6_checks.rpt``
with the design area, the cell usage, the worst setup and hold path at each
corner (``report_checks -format end``) and the count of unrouted nets, which are
signal and clock nets of two or more pins with no wire. The router's own DRC
report (``5_route_drc.rpt``) gives the violations. Where the router leaves shorts,
extraction refuses the layout and the final report stops, so the same figures are
also written after detailed routing with parasitics from the global route
(``pnr/route_checks.tcl``, ``5_checks.rpt``). ``pnr/report.py`` reads these files
and fails on a missing file or section or a line that it cannot parse. A unit
counts as met only with extracted parasitics, no negative slack at either corner,
no unrouted net and an empty DRC report.

The unrouted-net count finds only nets without wires. An open net that has
wires is caught by the router's own routed check alone, which the checks file
also reports.

``make pnr-equivalence`` proves each routed netlist (``6_final.v``) equal to the
reference of its own synthesis run, with the macros compared at their pins. A
check that does not end with a proof is a failure. Under the strict rule the
netlist must agree with the reference whatever an unknown value of the
reference holds. The reference still holds unknown values in the arm of a
guarded array read that the guard never selects, and in the default arm of a
multiplexer that loads a register only when another arm is selected. Neither
reaches a register or an output, so neither fails the check. ``vgd_up_port``
holds both kinds and passed the strict check (section Array reads in range).

Every unit is checked with the strict rule. The splitter's wait lists in
``vgd_split_lists.sv``, the last reads that could pass the end of their arrays,
now sit in 16 rows for their twelve lists, and the rows above the last list are
never woken.

In the release RTL (commit d39aad5) every unit but ``vgd_regs`` and
``vgd_pwr`` was checked with the looser rule. Reads past the end of an array
then also came from the FIFO storage, the row select of the RAM wrappers, the
client arrays of the write port and the per-source arrays of the inbound
counter and staging buffer. Each of these reads is now guarded by the range of
its index, and the guarded arm gives zero, which the design never uses because
the index never leaves its range. A RAM wrapper with a single row of macros
reads that row without a row select.

Results
~~~~~~~

Port budgets
^^^^^^^^^^^^

Every unit of both builds was laid out against the port budgets of commit
6ef74c6 (section Port constraints) by ``make pnr-unit`` (``PNR_CORES=2``), up to
four at a time on a machine shared with other work, checked by ``make
pnr-equivalence-unit`` (``EQ_BUDGET_S=1200``) under the strict rule, and
reported by ``pnr/report.py``. Each unit ran with the hold margin that
``pnr/config.mk`` gives it. The units whose RTL changed after commit b09c4b4
were laid out on their present RTL: the read-only ``vgd_ring`` and ``vgd_rcv``
on 83812d1, the read-write ``vgd_ring`` and both ``vgd_split`` on af80a78, the
read-only ``vgd_ats`` on 24f2a03 and both ``vgd_inb`` on 8c6847f, where the RTL
of each is that of the present commit. Both ``vgd_inb`` were laid out again on
the present RTL of the unit, the read-only build on b5930be with
``PNR_CORES=3`` and the read-write build on 9020ac0 with ``PNR_CORES=4``, on a
machine shared with other work. The read-only ``vgd_inb`` of b5930be
elaborates to the same logic as that of 8c6847f and gave the same figures. The
RTL of every other unit is unchanged since b09c4b4, and its row is that of its
layout on b09c4b4. Slacks are in picoseconds with extracted parasitics, and
minutes are those of synthesis and layout together.

The budgets were not derived again for these changes. The new ports
(``contain_phase`` into the ring front end and the splitter, out of the
recovery unit) start or end at registers and take the default boundary. The
through paths of the changed ring front end, splitter and recovery unit were
extracted by the synthesis step of ``make pnr-port-budgets`` on 83812d1. The
ring front end has none, the recovery unit keeps its two from ``cfg_drive_enable``
(up to 270 ps), and the splitter keeps its three, from ``contain_contained`` to
``replay_ready`` and ``sq_reserve_valid`` and from ``replay_valid`` to
``replay_ready``, up to 544, 320 and 183 ps. Each fits the window that the
budgets of 6ef74c6 leave between its two ports, with the growth and port delay
that the derivation adds. The repairs in the ATS engine and the inbound router
run between registers and add no through path, and the last repair of the
inbound router removes its path from ``abort_mark_valid`` to
``read_mark_ready``. ``syn/through_paths.tcl`` on the synthesized netlists of
the two new ``vgd_inb`` layouts finds no path from ``abort_mark_valid``
in either build. The only through paths left in the unit run from the block
input ``s_axi_rready`` to ``aperture_rdata_ready`` (read-only 62 ps, read-write
94 ps) and to ``wrp_rdata_ready`` (read-write 91 ps), whose ports keep the
block input boundary and the default boundary. The connections of
``abort_mark`` and ``read_mark.ready`` keep their boundaries of 6ef74c6, which
still add up between the units, so no budget of a neighbour moved and no other
unit was laid out again.

======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  =============  =======
Build   Unit          Cells    Area     Macros  Setup WC  Hold WC  Setup BC  Hold BC  Unrouted  DRC  Equivalence    Minutes
======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  =============  =======
vgd_ro  vgd_pwr       1,263    153      0       23        25       75        4        0         0    equal (1 s)    0.5
vgd_ro  vgd_up_port   27,186   2,901    0       129       20       217       2        0         0    equal (4 s)    1.0
vgd_ro  vgd_mem_port  29,108   3,076    0       22        52       72        19       0         0    equal (3 s)    1.3
vgd_ro  vgd_sub       49,389   28,524   88      44        41       184       21       0         0    equal (23 s)   2.6
vgd_ro  vgd_split     104,521  49,224   136     98        52       270       24       0         0    equal (52 s)   5.4
vgd_ro  vgd_sgl       100,023  20,476   32      484       13       804       4        0         0    equal (53 s)   7.0
vgd_ro  vgd_rcv       51,157   10,772   16      53        29       211       3        0         0    equal (55 s)   2.0
vgd_ro  vgd_ring      73,195   14,289   24      240       48       809       15       0         0    equal (118 s)  3.1
vgd_ro  vgd_ats       55,347   7,635    0       20        31       72        7        0         0    equal (12 s)   3.1
vgd_ro  vgd_regs      108,048  12,612   0       311       77       811       23       0         0    equal (39 s)   4.6
vgd_ro  vgd_cpl       104,609  32,827   74      245       35       748       14       0         0    equal (44 s)   4.7
vgd_ro  vgd_atc       264,822  51,368   34      101       40       295       6        0         0    equal (317 s)  9.9
vgd_ro  vgd_inb       313,693  109,900  82      135       16       370       8        0         0    equal (121 s)  9.6
vgd_rw  vgd_pwr       1,369    166      0       23        26       75        5        0         0    equal (2 s)    1.0
vgd_rw  vgd_up_port   26,898   2,934    0       56        22       113       1        0         0    equal (12 s)   2.0
vgd_rw  vgd_mem_port  28,242   3,016    0       22        43       72        13       0         0    equal (3 s)    1.3
vgd_rw  vgd_wrp       81,307   22,975   48      4         26       392       5        0         0    equal (15 s)   2.9
vgd_rw  vgd_split     107,177  49,369   136     146       35       279       18       0         0    equal (37 s)   5.7
vgd_rw  vgd_ring      75,427   14,491   24      257       20       804       12       0         0    equal (93 s)   4.3
vgd_rw  vgd_regs      102,479  11,902   0       447       79       823       24       0         0    equal (33 s)   2.4
vgd_rw  vgd_atc       400,952  68,600   34      79        50       300       15       0         0    equal (236 s)  18.0
vgd_rw  vgd_inb       332,698  111,941  82      138       35       372       12       0         0    equal (108 s)  7.1
======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  =============  =======

All 22 layouts met, and every routed netlist was proved equal to its RTL
whatever the RTL's unknown values hold. In the read-write ``vgd_inb`` the worst
setup path at both corners ends at the output ``utlb_lookup``, and the worst
hold path at BC at the output ``up_wr_w_data``. A layout of the same RTL on
b5930be, with ``abort_mark_valid`` and ``read_mark_ready`` still kept side by
side on the die edge, also met (139 ps setup at WC, 20 ps hold at BC).

The first layouts of the read-only ``vgd_ring`` and the read-write
``vgd_mem_port`` under these budgets, without a hold margin, missed hold at BC
by -2 ps (``rst_n`` into the unit's reset register, and ``m_mem_rdata[56]``
into its read holding register), after 1 ps of slack at global routing. Both
units of both builds were laid out again with the 20 ps margin of the table.

The repairs of timing in the present RTL:

* ``vgd_inb``. A read mark taken beside an abort mark waits in a register for
  the first cycle without one, so ``read_mark.ready`` comes from that register
  and no longer follows ``abort_mark_valid`` within the cycle. The mark reads
  the generation RAM in the cycle in which it was read before. The boundaries
  of that through path left it about 212 ps at WC and asked a minimum delay of
  it at BC, so no layout met both corners on it. The HBM window compares
  of the decode and the staged fill (``u_stage.fill_route``) are built as trees
  of bit pairs instead of carry chains. The R channel leaves the unit from a register slice, so every R beat
  reaches ``s_axi`` one cycle later and the through paths from the aperture
  and the write path to ``s_axi_rdata`` are gone. The slice takes a beat in
  every cycle, and the read limit counts a read whose last beat waits in it.
  The held and filled flags of a burst's first beat are set from the lowest
  free staging slot in one-hot form, not through the pick's index.
* ``vgd_atc``. The epoch read counts are registered ahead of their adder, the
  miss table picks its merging and free entries as one-hot vectors and writes a
  free entry's contents on every staged allocation, the fill hold and the
  reservation come from flops decoded a cycle early, and ``inv_work_ready`` no
  longer depends on ``flush`` within the cycle. A flush that meets invalidation
  work waits until the lookup is free of it.
* ``vgd_sgl``. The beat scan reads the slot's length two stages before its
  result and registers the compare, the window compares are prefix trees, and
  the four slot picks use ``vgd_sgl_pick``, a round robin built from prefix ORs.
* ``vgd_sub``. The room of each SQ is kept in a flop set from the next held
  count, so ``sq_reserve_ready`` only selects it by the drive field.
* ``vgd_split``. The run queue's count is chosen by push from two sums formed
  before push settles.
* ``vgd_ats``. Page-request answers, their group index and the group's state
  update come from the one-hot grant of the answer arbiters through and-or
  trees, not from the arbiter's index, whose encoder is a priority chain.

The budgets of 6ef74c6 were derived by ``make pnr-port-budgets`` on 750e4e9
from units synthesized under the budgets of 421ec69 (8 minutes, three units at
a time). 101 port lines of all 14 units moved, by up to 158 ps at a boundary
(``sq_reserve_data``, later) and 50 ps in hold (``atc_flush``), and twelve
lines returned to the default because the repairs removed their through paths.
The budgets are not a fixed point of the target, because each derivation
synthesizes the units under the budgets before it, and the target was not run
again under these.

Earlier constraints
^^^^^^^^^^^^^^^^^^^

The layouts from here to the end of Results ran under the earlier unit
constraints, which gave every port 900 ps maximum and 50 ps minimum against
virtual clocks at 440 ps (inputs) and 210 ps (outputs). They are a record of
earlier RTL and are not the figures of the present units.

Every unit of both builds but the inbound router has a layout of the release RTL
that met, as Final RTL below sums up. The table of this section is a record of commit 5cc1f66, which
registers the reset at the block's port and at every unit and gives each unit a
configuration view of its own. Its units that did not change later stand for the
release. It was measured by ``make pnr-unit`` (``PNR_CORES=3``),
``make pnr-report`` and ``make pnr-equivalence-unit``. The units ran one at a time on CPUs
2 to 4 of a shared machine, and from ``vgd_atc`` and ``vgd_inb`` on, two at a
time on CPUs 2 to 4 and 5 to 7. Pins are those placed on the die edge. Cells and
area are those of the layout, with buffers, clock tree and taps but without
fillers, and area is in square micrometres. Slacks are in picoseconds, from the
worst path of each check at each corner, with extracted parasitics. Hold buffers
are those inserted after the clock tree and after global routing. Equivalence
``equal (x free)`` was proved under the looser rule, with the netlist free to
take any value where the reference is unknown (section Checks). Layout minutes
are wall-clock without synthesis.

======  ============  ======  =======  =======  ======  ========  =======  ========  =======  ========  ===  ==========  ============  ==============  ==========
Build   Unit          Pins    Cells    Area     Macros  Setup WC  Hold WC  Setup BC  Hold BC  Unrouted  DRC  Parasitics  Hold buffers  Equivalence     Layout min
======  ============  ======  =======  =======  ======  ========  =======  ========  =======  ========  ===  ==========  ============  ==============  ==========
vgd_ro  vgd_pwr       82      1,215    140      0       889       83       930       38       0         0    extracted   3             equal           1.0
vgd_ro  vgd_up_port   7,251   17,515   1,937    0       737       80       855       36       0         0    extracted   38            equal (x free)  1.3
vgd_ro  vgd_mem_port  7,113   20,812   2,366    0       789       84       881       37       0         0    extracted   122           equal (x free)  1.4
vgd_ro  vgd_ats       489     53,492   7,421    0       356       72       1032      32       0         0    extracted   0             equal (x free)  1.9
vgd_ro  vgd_regs      13,647  84,659   10,471   0       914       82       1308      36       0         0    extracted   203           equal           3.3
vgd_ro  vgd_rcv       1,842   46,868   10,349   16      710       52       846       19       0         0    extracted   7             equal (x free)  1.7
vgd_ro  vgd_ring      11,609  66,708   13,780   24      767       50       1273      17       0         0    extracted   971           equal (x free)  2.4
vgd_ro  vgd_sub       4,141   46,082   28,143   88      449       68       712       10       0         0    extracted   1,417         equal (x free)  1.8
vgd_ro  vgd_split     1,056   68,195   44,609   136     581       52       774       7        0         0    extracted   337           equal (x free)  3.4
vgd_ro  vgd_cpl       4,799   88,621   30,836   74      398       52       1069      13       0         0    extracted   42            equal (x free)  2.6
vgd_ro  vgd_atc       1,177   263,189  51,199   34      99        58       522       12       0         0    extracted   124           equal (x free)  12.3
vgd_ro  vgd_inb       8,070   288,821  107,909  82      261       74       874       25       0         0    extracted   9,224         equal (x free)  10.8
vgd_rw  vgd_pwr       84      1,305    152      0       869       85       931       40       0         0    extracted   4             equal           0.6
vgd_rw  vgd_up_port   7,251   21,691   2,504    0       717       83       846       36       0         0    extracted   0             equal (x free)  1.3
vgd_rw  vgd_mem_port  7,113   20,916   2,409    0       747       76       862       31       0         0    extracted   0             equal (x free)  1.1
vgd_rw  vgd_regs      13,647  85,058   10,487   0       1087      79       1399      36       0         0    extracted   0             equal           2.1
vgd_rw  vgd_ring      11,609  67,036   13,830   24      788       53       1278      19       0         0    extracted   929           equal (x free)  2.4
vgd_rw  vgd_wrp       3,884   75,416   22,486   48      666       70       1183      30       0         0    extracted   0             equal (x free)  2.9
vgd_rw  vgd_split     1,056   68,139   44,674   136     553       62       742       7        0         0    extracted   638           equal (x free)  3.6
vgd_rw  vgd_atc       1,177   403,005  68,792   34      61        50       480       9        0         0    extracted   5,137         equal (x free)  19.0
vgd_rw  vgd_inb       8,070   316,250  110,367  82      208       66       851       23       0         0    extracted   10,505        equal (x free)  12.2
======  ============  ======  =======  =======  ======  ========  =======  ========  =======  ========  ===  ==========  ============  ==============  ==========

Every unit of both builds finished and met: every net routed, no router violation, and no
negative setup or hold slack at WC or BC. ``vgd_split`` and ``vgd_inb``, which
had never finished under the earlier port constraints, took 3 to 4 and 11 to 12
minutes. The check of ``vgd_atc`` of the read-only build was stopped
once without a verdict after about 2.5 minutes, so that the read-write layouts
could start, and proved equal in a second run with a budget of 480 s.

The smallest margins are those of hold at BC on units with register-file
macros, from 7 ps (``vgd_split``, into a macro's write data) to 25 ps. The worst setup slack at WC is 61 ps, on
``vgd_atc`` of the read-write build. Its equivalence check was started after
the layouts and proved it equal (x free) in 350 s.

The runs are on commit 5cc1f66. Three timing changes of the RTL came after it
(section Registered reset): the ATC's epoch counts, the inbound router's staged
fill route and the submission engine's admin queue flags. The layouts of
``vgd_atc``, ``vgd_inb`` and ``vgd_sub`` are therefore of the RTL before them.
They were laid out again on commit 9a1bc7e, whose RTL is that of e46e6e3, one
run each on three CPUs of the shared machine:

======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  ==============  ==========
Build   Unit          Cells    Area     Macros  Setup WC  Hold WC  Setup BC  Hold BC  Unrouted  DRC  Equivalence     Layout min
======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  ==============  ==========
vgd_ro  vgd_sub       45,398   28,149   88      464       75       724       15       0         0    equal (x free)  4.2
vgd_ro  vgd_inb       294,583  108,303  82      299       47       838       20       0         0    equal (x free)  9.0
vgd_ro  vgd_atc       262,996  51,107   34      96        57       522       12       0         0    equal (x free)  7.8
vgd_rw  vgd_inb       316,750  110,735  82      262       58       816       20       0         0    equal (x free)  9.5
vgd_rw  vgd_atc       398,068  68,185   34      88        57       504       25       0         0    equal (x free)  12.4
======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  ==============  ==========

All five met with extracted parasitics.

Final RTL
^^^^^^^^^

The release RTL changed four units after these layouts: the registers unit
(VERSION, and the ring interrupt enable carried once), the ring front end (the
count of outstanding descriptor reads, and the same interface change), the
inbound router (the two changes of section Commit f44da44, and the registered
group pick of section Final RTL) and the ATC (the mark of a done miss-table
entry). All eight of their layouts were run again on commit f44da44, before the
registered group pick, by ``make pnr-unit`` and
``make pnr-equivalence-unit`` (``EQ_BUDGET_S=600``): the inbound router and the ATC
on three CPUs one at a time, the registers and ring units on two CPUs, all on a
machine shared with a soak and synthesis runs. Synthesis minutes are not included.

======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  ==============  ==========
Build   Unit          Cells    Area     Macros  Setup WC  Hold WC  Setup BC  Hold BC  Unrouted  DRC  Equivalence     Layout min
======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  ==============  ==========
vgd_ro  vgd_regs      85,597   10,505   0       859       76       1292      33       0         0    equal           3.2
vgd_rw  vgd_regs      85,682   10,493   0       835       72       1280      29       0         0    equal           3.2
vgd_ro  vgd_ring      67,876   13,831   24      801       56       1268      10       0         0    equal (x free)  2.7
vgd_rw  vgd_ring      68,578   13,856   24      791       57       1262      26       0         0    equal (x free)  3.2
vgd_ro  vgd_inb       299,151  109,056  82      229       13       775       17       0         0    equal (x free)  9.4
vgd_rw  vgd_inb       313,494  110,743  82      188       68       568       14       0         0    equal (x free)  11.5
vgd_ro  vgd_atc       267,372  51,266   34      96        43       506       23       0         0    equal (x free)  13.0
vgd_rw  vgd_atc       397,431  68,385   34      99        53       505       21       0         0    equal (x free)  15.0
======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  ==============  ==========

All eight met with extracted parasitics, and each routed netlist was proved equal
to its RTL (36 to 328 s). The six layouts of the registers unit, the ring and
the ATC stand for the release, and so do ``vgd_sub`` of the read-only build from
commit 9a1bc7e and the twelve other layouts of commit 5cc1f66, whose units have
not changed since. Among them the worst setup slack is 96 ps (``vgd_atc``,
read-only, WC), and the worst hold slack at BC 7 ps (``vgd_split``, both builds,
5cc1f66). The two inbound router layouts of f44da44 are a record of the RTL
before the registered group pick.

The inbound router of the release RTL was first laid out again on commit d39aad5
by ``make pnr-unit PNR_BUILD=vgd_ro PNR_UNIT=vgd_inb`` (``PNR_CPUS=0-2``,
``PNR_CORES=3``) at the default 40% utilization, on three CPUs shared with the
flattened synthesis, the gate-level runs and the idle gating test. It failed in
global routing after 3.1 minutes of synthesis and 18.9 minutes of layout. After
the clock tree it had 107,248 um2 at 42% utilization and a worst setup slack of
249 ps, with no negative slack. Global routing ended with overflow on 24,632
gcell edges, most of them on M6 (19,032), and 1.6% of the die above the routing
capacity, up to 149% near (35.3, 359.1) um. The crowded area was the die's left
edge from 375 to 512 um, where 2,279 nets cross an edge of 2,664 tracks beside
20 macros, among them those of the counter's generation memory
(``u_count.u_generation``).

The layout configuration now places the inbound router at 32% utilization. Both
builds were laid out on commit c912ac1, whose RTL is that of d39aad5, with
``PNR_CORES=4`` on four CPUs each (``PNR_CPUS=0-3`` and ``4-7``) at the same
time, and checked by ``make pnr-equivalence-unit`` (``EQ_BUDGET_S=600``):

======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  ==============  ==========
Build   Unit          Cells    Area     Macros  Setup WC  Hold WC  Setup BC  Hold BC  Unrouted  DRC  Equivalence     Layout min
======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  ==============  ==========
vgd_ro  vgd_inb       300,523  108,501  82      273       60       841       7        0         0    equal (x free)  11.7
vgd_rw  vgd_inb       320,788  110,573  82      110       42       758       20       0         0    equal (x free)  12.0
======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  ==============  ==========

Both met with extracted parasitics, and the equivalence check proved each routed
netlist equal to its RTL (209 s and 229 s). Layout minutes leave out the unit's
synthesis, 85 s and 87 s. With them, every unit of both builds has a
layout of the release RTL that met: the two above, the six layouts of f44da44
of the registers unit, the ring and the ATC, ``vgd_sub`` of the read-only build
from 9a1bc7e and the twelve layouts of 5cc1f66. The worst setup slack among the
21 is 96 ps (``vgd_atc``, read-only, WC), the worst hold slack at WC 42 ps
(``vgd_inb``, read-write) and at BC 7 ps (``vgd_inb`` read-only, and
``vgd_split`` of both builds).

The utilizations of the earlier runs were set for pin counts that included the
configuration of every unit. At the default 40%, the pin placer refused
``vgd_up_port`` (7,251 pins against 4,620 positions on a 260 um perimeter) and
``vgd_mem_port`` (7,113 against 5,116 on 288 um), so these two keep their
smaller utilization. Those two refused runs are not in the table. ``vgd_ats``
and ``vgd_rcv`` now take the default, and ``vgd_ring`` 30% (14,956 positions
for its 11,609 pins). ``vgd_regs`` stays at 20% (15,428 positions for 13,647
pins).

The machine's disk filled while ``vgd_atc``, ``vgd_inb`` and ``vgd_split`` were
first started, and their database writes failed at the floorplan. They were
started again once space was free, and the table gives those runs.

Array reads in range
^^^^^^^^^^^^^^^^^^^^

After the release, every array read but the four of the splitter's wait lists
was brought in range (section Checks). Two units whose RTL changed were laid out
on commit 127fce4 by ``make pnr-unit PNR_BUILD=vgd_ro PNR_UNIT=vgd_up_port`` and
``PNR_UNIT=vgd_ring`` (``PNR_CORES=2``), one after the other on a machine shared
with other work, and checked by ``make pnr-equivalence-unit`` under the strict
rule:

======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  ===========  ==========
Build   Unit          Cells    Area     Macros  Setup WC  Hold WC  Setup BC  Hold BC  Unrouted  DRC  Equivalence  Layout min
======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  ===========  ==========
vgd_ro  vgd_up_port   17,468   1,937    0       715       81       844       36       0         0    equal        1.6
vgd_ro  vgd_ring      66,960   13,803   24      847       52       1298      19       0         0    equal        6.0
======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  ===========  ==========

Both met with extracted parasitics (``pnr/report.py`` on the two units), and
each routed netlist was proved equal to its RTL whatever the RTL's unknown
values hold, in 8 s and 171 s. Synthesis took 2 s and 36 s. The other 19 layouts
were not run on this RTL, so their figures, and the looser rule of their
equivalence checks, are those of the release RTL above.

Scatter-gather list RTL
^^^^^^^^^^^^^^^^^^^^^^^

The units below were laid out by ``make pnr-unit`` (``PNR_CORES=2``), two at a
time on a machine shared with other work, checked by ``make
pnr-equivalence-unit`` (``EQ_BUDGET_S=1200``) under the strict rule, and
reported by ``make pnr-report`` with the unit lists set to the units that ran.
Outside the walker, the RTL is the same in every commit from beff0d2 to 0dbff44,
and the other units were started on commits of that range. Against ce0411c that RTL moves each unit's running
flop into its reset register wrapper. The walker was laid out on 0dbff44, whose
walker registers its decode pick (commit d428d45) and its next read slot
(e7042e0). Layout minutes leave out synthesis, which took 2 to 94 s.

======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  =============  ==========
Build   Unit          Cells    Area     Macros  Setup WC  Hold WC  Setup BC  Hold BC  Unrouted  DRC  Equivalence    Layout min
======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  =============  ==========
vgd_ro  vgd_split     74,760   45,566   136     616       76       789       9        0         0    equal (21 s)   4.3
vgd_ro  vgd_atc       266,830  51,547   34      95        60       511       17       0         0    equal (588 s)  24.4
vgd_ro  vgd_mem_port  22,346   2,465    0       707       76       840       34       0         0    equal (7 s)    2.4
vgd_ro  vgd_up_port   22,726   2,544    0       756       76       867       32       0         0    equal (13 s)   3.1
vgd_ro  vgd_pwr       1,327    153      0       887       83       931       38       0         0    equal (3 s)    2.0
vgd_ro  vgd_ring      67,933   13,875   24      591       55       1254      16       0         0    equal (104 s)  6.0
vgd_ro  vgd_sub       45,643   28,195   88      483       73       731       16       0         0    equal (18 s)   4.0
vgd_ro  vgd_cpl       88,147   30,852   74      616       66       1196      19       0         0    equal (91 s)   5.5
vgd_ro  vgd_inb       307,397  109,234  82      271       55       876       13       0         0    equal (226 s)  15.1
vgd_ro  vgd_regs      85,315   10,489   0       1046      79       1371      36       0         0    equal (75 s)   4.5
vgd_ro  vgd_sgl       95,691   20,015   32      504       38       1089      19       0         0    equal (38 s)   4.7
vgd_rw  vgd_split     78,450   45,626   136     535       63       754       6        0         0    equal (27 s)   3.8
======  ============  =======  =======  ======  ========  =======  ========  =======  ========  ===  =============  ==========

All twelve met with extracted parasitics, and each routed netlist was proved
equal to its RTL whatever the RTL's unknown values hold. The worst setup slack
is 95 ps (``vgd_atc``, WC), the worst hold slack at WC 38 ps (``vgd_sgl``) and
at BC 6 ps (``vgd_split`` of the read-write build). The walker, laid out here for the
first time, has 504 ps of setup slack at WC, and its worst endpoint is a bit of
a buffer half (``half[19][12]``), not the decode that missed by 2,202 ps in
``make synth`` of ce0411c.

The walker was first laid out on 30a8416, before its next read slot was
registered, with the same outcome: 95,704 cells, setup 516 ps and hold 48 ps at
WC, setup 1,100 ps and hold 19 ps at BC, no unrouted net or violation, and
proved equal in 53 s. The table gives the run on 0dbff44.

The read-write ATC, which comes last in the order of these runs, was not
started, because the read-only ATC took 24 minutes of layout and ten of
equivalence on two CPUs and the read-write one is larger. Ten layouts of this
RTL were not run (section What was not run).

Earlier runs
~~~~~~~~~~~~

These runs were made on earlier RTL, in which every unit carried the
configuration of every ring and drive as ports, and before the port clocks and
the register-file view copies described above. They are superseded by the
results above and kept as the record of the register-file faults that led to
the view copies. They were measured by ``make pnr-unit`` (one unit at a time,
two at once, on three cores of a shared machine), ``make pnr-report`` and
``make pnr-equivalence-unit``. The columns are those of the results above.

======  ============  =======  ======  ======  ========  =======  ========  =======  ========  ====  ==========  ==============  ==========
Build   Unit          Cells    Area    Macros  Setup WC  Hold WC  Setup BC  Hold BC  Unrouted  DRC   Parasitics  Equivalence     Layout min
======  ============  =======  ======  ======  ========  =======  ========  =======  ========  ====  ==========  ==============  ==========
vgd_ro  vgd_pwr       1,149    133     0       607       50       904       36       0         0     extracted   equal           2
vgd_ro  vgd_up_port   25,106   2,548   0       759       49       980       36       0         0     extracted   equal (x free)  4
vgd_ro  vgd_mem_port  35,633   3,646   0       745       39       984       32       0         0     extracted   equal (x free)  6
vgd_ro  vgd_ats       56,723   7,654   0       394       74       1289      31       0         0     extracted   equal (x free)  6
vgd_ro  vgd_regs      90,894   11,005  0       558       79       925       36       0         0     extracted   equal           8
vgd_ro  vgd_rcv       52,493   10,827  16      1062      41       1623      11       0         1070  route       equal (x free)  6
vgd_ro  vgd_ring      93,752   16,118  24      776       21       990       -2       0         453   route       equal (x free)  5
vgd_ro  vgd_sub       63,923   29,613  88      135       -8       761       -4       0         5393  route       equal (x free)  25
vgd_ro  vgd_cpl       128,849  34,264  74      62        -0       647       -1       0 open    5049  route       no netlist      26
vgd_ro  vgd_atc       265,298  51,302  34      195       36       675       0        0 open    2110  route       no netlist      21
vgd_rw  vgd_pwr       1,352    153     0       569       44       883       38       0         0     extracted   equal           1
vgd_rw  vgd_up_port   38,638   3,954   0       382       65       809       29       0         0     extracted   equal (x free)  4
vgd_rw  vgd_mem_port  37,358   3,693   0       587       43       900       29       0         0     extracted   equal (x free)  3
vgd_rw  vgd_regs      87,376   10,707  0       710       90       999       42       0         0     extracted   equal           6
vgd_rw  vgd_ring      90,439   15,904  24      467       28       821       8        0         396   route       equal (x free)  7
vgd_rw  vgd_wrp       120,548  26,543  48      -50       -11      768       -48      0 open    7735  route       no netlist      21
======  ============  =======  ======  ======  ========  =======  ========  =======  ========  ====  ==========  ==============  ==========

In this run no unit that uses register-file macros met: every one ended with
router DRC violations, and in ``vgd_rcv`` 1,056 of 1,059 lay on M4 within 0.5 um
of a macro's pin edge (a count of the DRC report against the macro placements of
the routed database, made once and not kept as a script). Register-file macros,
above, gives the cause and the copies of the views that removed these
violations in the later trials. ``vgd_cpl`` and ``vgd_wrp`` were also left with
open nets, so the flow stopped after detailed routing and they have no routed
netlist to check. The setup and hold figures of these units are from global-route
parasitics and are estimates.

The router stopped on the ATC after four rounds with 2,110 violations, no longer
falling, and open nets. Its checks file was written before the routed check was
added to it, so ``make pnr-report`` cannot read it, and its row is copied from
that file and the router's log.

Five units were not finished when the time given to the layouts ran out.
``vgd_split`` of the read-only build was stopped in detailed routing, at 7,451
violations after nine iterations and 23 minutes of layout, and ``vgd_inb`` of the
read-only build in the timing repair of global routing, after about 80 minutes. Its clock tree stage had inserted about 138,000 hold
buffers, against some 43,000 endpoints that missed hold at its first repair, and
the last repair reported by its log left setup at -6.8 ps on a port path. ``vgd_split``, ``vgd_atc`` and ``vgd_inb`` of the read-write build
were not started. The units have no size parameters, so none was taken at a
reduced size.

The synthesis step of ``make pnr-unit`` missed setup on five read-only units in
its static timing report, where each unit's ports carry the block's port delays.
These figures differ from those of ``make synth-units``, whose units see their
real neighbours. Every one of them that reached routing had positive setup slack
there.

============== ==============
Unit           Worst slack
============== ==============
vgd_split      -70 ps
vgd_ats        -52 ps
vgd_cpl        -97 ps
vgd_atc        -76 ps
vgd_inb        -239 ps
============== ==============

Trials of the port clocks and views
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These trials chose the port clocks and the register-file views. They ran on the
RTL of commit d0f8bf9, before each unit had its own configuration view, and are
superseded by the results above. Each trial is one ``make pnr-unit`` run on three
cores (``PNR_CORES=3``), reported by ``python3 pnr/report.py`` on its build folder.
The port clocks are those of the constraints before the present budgets, in
which every unit port had 900 ps maximum and 50 ps minimum: none (ports timed
from an ideal clock), one virtual clock at 440 ps for all ports, one output
clock with early and late latencies of 210 and 440 ps, or the pair then kept,
inputs at 440 ps and outputs at 210 ps. Views are the platform's register-file views or the copies of
Register-file macros. The first four trials ran with the router capped at 12
iterations, the later ones to the default. Hold buffers are those inserted
after the clock tree and after global routing, and minutes are those of layout
without synthesis.

======  ========  ===========  ========  =======  =====  ====  =====  ====  ========  =====  ==========  ======  =======  ======
Build   Unit      Port clocks  Views     Cells    Setup  Hold  Setup  Hold  Unrouted  DRC    Parasitics  Result  Hold     Layout
                                                  WC     WC    BC     BC                                         buffers  min
======  ========  ===========  ========  =======  =====  ====  =====  ====  ========  =====  ==========  ======  =======  ======
vgd_ro  vgd_rcv   none         platform  66,732   432    24    874    1     0 open    1,213  route       missed  18,146   3.6
vgd_ro  vgd_rcv   one, 440     platform  54,138   640    47    932    18    0         1,693  route       missed  5,036    5.4
vgd_ro  vgd_rcv   one, 440     copies    54,313   676    42    943    -2    0         0      extracted   missed  5,290    3.4
vgd_ro  vgd_ring  one, 440     copies    98,433   604    49    968    -22   0         0      extracted   missed  30,497   6.5
vgd_ro  vgd_rcv   early, late  copies    53,416   468    49    725    -8    0         0      extracted   missed  4,548    3.7
vgd_ro  vgd_rcv   440 and 210  copies    48,894   707    49    845    20    0         0      extracted   met     25       3.8
vgd_ro  vgd_ring  440 and 210  copies    68,245   460    52    691    11    0         0      extracted   met     969      4.9
vgd_ro  vgd_sub   440 and 210  copies    48,086   481    65    721    8     0         0      extracted   met     1,730    4.0
vgd_ro  vgd_cpl   440 and 210  copies    89,016   265    68    697    14    0         0      extracted   met     180      5.7
vgd_ro  vgd_atc   440 and 210  copies    264,385  103    52    529    12    0         0      extracted   met     42       11.5
vgd_rw  vgd_ring  440 and 210  copies    69,605   700    55    851    14    0         0      extracted   met     975      3.2
vgd_rw  vgd_wrp   440 and 210  copies    76,208   593    72    879    31    0         0      extracted   met     3        3.0
======  ========  ===========  ========  =======  =====  ====  =====  ====  ========  =====  ==========  ======  =======  ======

Parasitics ``route`` are global-route estimates after detailed routing, where
the router stopped with open nets (the first trial) or extraction refused 139
faults of the layout (the second). With the kept settings the router reached 0
violations on every unit, after 7 iterations (10 on ``vgd_atc``, 15 to 88
seconds), and no hold buffer was needed after the clock tree. The worst setup
path at WC is at an output on ``vgd_rcv`` (``mailbox_sqe_ready``), ``vgd_ring``
of the read-only build (``release_rid_ready``), ``vgd_sub``
(``admin_sqe_ready``) and ``vgd_atc`` (``utlb_lookup_ppn[1]``, 103 ps), where
the output clock's BC figure takes 230 ps, and between registers on the other
three. ``make pnr-equivalence-unit`` proved the routed netlists of the kept runs
equal to their references, with unknown reference values left free, for every unit but
``vgd_atc``, and was not run on the other trials. The units without macros were not laid out again.

Gate-level checks
-----------------

Two targets run a flattened netlist that ``make synth`` writes, the read-only one
(``build/synth/vgd_ro/vgd_top.v``) by default and the read-write one
(``build/synth/vgd_rw/vgd_top.v``) with ``GATE_BUILD=rw``. ``make synth-ro`` and
``make synth-rw`` synthesize one build alone. Both targets read the platform's RVT
cell models of ASAP7 and the macro models of ``dv/macros``. The bound checkers of
``rtl/checkers.f`` and ``rtl/checkers_rw.f`` name signals inside the units, so
neither target reads them.

===================== ====================================== ===============================================
Target                Testbench                              Run
===================== ====================================== ===============================================
``make gate-sim``     the top-level C++ environment of       one test, ``example_descriptor`` with seed 1 on
                      ``dv/tb``                              the read-only netlist and ``write_example`` with
                                                             seed 501 on the read-write one, unless
                                                             ``SIM_TEST`` and ``SIM_SEED`` are given, in two
                                                             states from random register values
``make gate-reset``   ``dv/gate/vgd_gate_reset_tb.sv``       a reset from unknown values in four states,
                                                             with the cell models' timing paths and checks off
===================== ====================================== ===============================================

In ``make gate-sim`` the scoreboard, the reference model and the environment's
protocol checks run as they do on the RTL. The port checker ``vgd_top_checker``
is bound to the netlist through ``dv/gate/checkers.f``, with ``WRITE_PATH`` given
as 0, or through ``dv/gate/checkers_rw.f`` with 1, because a netlist has no
parameters. The environment is compiled for the build of the netlist. The power
monitor of ``dv/checkers`` reads the clock-gate enables inside the design and is
left out, and so are the test files that read signals inside the design
(``power.cpp``, ``power_ports.cpp``, ``recovery_fixes.cpp``, ``reset.cpp`` and
``wakes.cpp``). Their tests cannot run on a netlist.

``make gate-reset`` holds every input at an idle value (valids, addresses and
data at zero, every ready input and ``qreqn`` high) and ``rst_n`` low for 16
cycles, and samples the outputs at each falling clock edge. The reset edges R0
to R4 and D0 to D2 are those of the interface specification, section Clock,
reset and builds. The 30 control outputs checked are the 13 valid outputs, the 13
ready outputs, ``irq_group``, ``qacceptn``, ``qdeny`` and ``qactive``:

* from R4 to the 24th cycle after reset, every one of them must be known (not x
  or z);
* from R4 until D2, the valids, readys, ``irq_group`` and ``qdeny`` must be low and
  ``qacceptn`` and ``qactive`` high.

The testbench prints each cycle with an unknown output or an output off its
reset value, names the outputs, and ends with a fatal error. It also fails when
no control output is unknown before the first clock edge, because the run would
then not have started from unknown values. The ready inputs are high so that an
unknown valid output meets a ready during the first reset cycles.

Both targets passed on both netlists that ``make synth`` made of commit 9020ac0
(section Results), with the testbench of the same commit. The read-only runs are
``make gate-sim`` and ``make gate-reset``, the read-write runs the same targets
with ``GATE_BUILD=rw``. These results replace those of earlier netlists.

===================== ============================================ ============================================
Target                Read-only netlist (918,019 cells)            Read-write netlist (1,101,295 cells)
===================== ============================================ ============================================
``make gate-sim``     passed: ``example_descriptor`` seed 1,       passed: ``write_example`` seed 501,
                      6,447 cycles, 394,713 checks                 8,871 cycles, 536 checks
``make gate-reset``   passed: 30 of 30 control outputs unknown     passed: 30 of 30 control outputs unknown
                      before R0, and none unknown or off its       before R0, and none unknown or off its
                      reset value in the 39 cycles from R4         reset value in the 39 cycles from R4
===================== ============================================ ============================================

The RTL testbench that ``dv/run_top.sh`` builds gives the same cycle and check
counts for both tests on the same RTL (``write_example`` on b5930be and
``example_descriptor`` on 9020ac0). ``write_example`` is the example descriptor
of the interface specification as a WRITE of 256 blocks, whose 131,072 bytes the
drive model reads through ``s_axi`` and writes to its media. The scoreboard
counts the comparison of a WRITE request's media with its source reads as one
check, and three checks for every byte that a READ lands in memory, so the WRITE
test counts far fewer checks.

Two probes on copies of the read-only netlist of b09c4b4 (``GATE_NETLIST``
naming the copy), each with a deliberate test fault that was not committed, show
that the checks can fail. They were not repeated on later netlists. With the inverter driving ``m_mem_wdata[5]`` replaced
by a buffer, ``make gate-sim`` failed ``example_descriptor`` on the scoreboard's
data check in cycle 2,469 (byte 0xc9 written where 0xe9 was due). With the D
input of the block's reset register ``u_reset`` tied high, ``make gate-reset``
found 28 of the 30 control outputs unknown in each of the 39 cycles from R4 and
failed.

What was not run
----------------

The port budgets were not derived again after the read mark was registered,
so the connections of ``abort_mark`` and ``read_mark.ready`` keep the
boundaries that the removed through path gave them (section Port budgets). The
block was not laid out, so the skew budget between the units' reference
registers and the 50 ps allowed for the wires between units are requirements
that no run has measured.

The synthesis targets time setup at the slow corner only, and their static
timing figures are not sign-off figures, because no buffering, placement or
propagated clock is applied. ``make synth-units`` was not run on the present
RTL. Hold and the fast corner were timed only in the unit layouts. That the
read-only build is unchanged by the write path was checked by flop counts and
timing only. An equivalence check of the ATC's read-only build did not decide
within 1,318 s (recorded with commit bfba24a, before the registered reset). The
gate-level checks ran one test on each netlist, with the cell models' timing
off and no SDF.

The port budgets were derived once on the present RTL and not again under
themselves, so they are not shown to be a fixed point of
``make pnr-port-budgets``.

