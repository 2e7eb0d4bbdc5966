Synthesis
=========

Both builds of the bridge, read-only (``vgd_top`` with ``WRITE_PATH`` at 0) and
read-write (``WRITE_PATH`` at 1), are synthesized for ASAP7 at the slow corner (SS, RVT, 0.63 V, 100 C) against one
3,000 ps clock. The synthesis tool, its options and the library list are kept in
``tools/synth.mk`` and ``tools/synth.tcl``, and ``tools/README.rst`` names the tool
and its version. The figures below were measured with version 0.19.0 (source
058d8684d804), as the tool itself reports it.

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
Input and output delays are 900 ps (maximum) and 50 ps (minimum). The file
names only ``clk``, ``rst_n``, ``all_inputs`` and ``all_outputs``, so the layout
flow applies it unchanged to any unit taken as its own top. The platform's
dont-use list applies. Cells of every library are RVT.

The one timing exception is a false path from ``rst_n``. The reset net is left
unbuffered until placement, so its paths are timed only from the clock tree on.
The layout flow lifts the exception at that stage and keeps the port delays of
``rst_n``. The reset is synchronous and also gates valids and readys outside the
registers (every ready output is low in reset, for example), so those paths are
real and are timed in layout like those of any input.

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

The units are not synthesized alone. ``make synth-units`` keeps the twelve unit
modules as hierarchy inside the whole design, so each unit is built with the
timing of its real neighbours and with its ports as written. Each flattened
build took about seven minutes with three threads. Netlists and reports stay in
the build folder and are not committed.

Timing is reported in two ways. The synthesis estimate includes the buffers,
wires and clock tree that layout will add, and is the figure the netlist was built
for. The static timing report of the same run uses an ideal clock and wire loads by
fan-out, and leaves high fan-out nets unbuffered. Its slacks are therefore
pessimistic on nets that layout will repair, but a path that fails there with a
deep chain of logic is a real risk at 333 MHz.

Results
-------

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

The figures move between runs, because each run synthesizes the whole design.
Between earlier runs that changed the RTL of one unit only, the worst slack of
unchanged units moved by up to about 300 ps (the splitter and the ATC) and about
100 to 130 ps (the ring, the completion engine and the inbound router). A unit
with a few tens of picoseconds to spare can therefore miss in another run.

Kept units
----------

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
-----------------------------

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
``vgd_mem_port`` and ``vgd_up_port`` share one clock gate (``u_gate_port``), and
``vgd_pwr`` runs on the ungated clock.

What was not run
----------------

Only the slow corner and setup were timed. Hold, the fast corner, placement,
routing and the equivalence check were not run. ``make synth-units`` was not
run on the read-write build. The units were not synthesized alone through
wrappers. The static timing
figures are not sign-off figures, because no buffering, placement or propagated
clock was applied.
