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

The constraints are those of ``syn/vgd.sdc``: a 3,000 ps clock on ``clk``, separate
minimum and maximum delays on every data port, and a false path from ``rst_n``
because the reset net is unbuffered until placement. The platform's dont-use list
applies. Cells of every library are RVT.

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
timing of its real neighbours and with its ports as written. Each run took under
five minutes with both targets running at once on eight
cores. Netlists and reports stay in the build folder and
are not committed.

Timing is reported in two ways. The synthesis estimate includes the buffers,
wires and clock tree that layout will add, and is the figure the netlist was built
for. The static timing report of the same run uses an ideal clock and wire loads by
fan-out, and leaves high fan-out nets unbuffered. Its slacks are therefore
pessimistic on nets that layout will repair, but a path that fails there with a
deep chain of logic is a real risk at 333 MHz.

Results
-------

Measured by ``make synth-units`` on the commit that wired the power manager into
the top level, with the ATS engine, the recovery unit and replay in place. Area is
in square micrometres and slack in picoseconds. Cells and area include the
macros. Worst slack is that of the static timing report, over the endpoints inside
each unit.

============== ========= ========== ========== =========== ==========================================
Unit           Cells     Area       Flop bits  Worst slack Macros
============== ========= ========== ========== =========== ==========================================
vgd_regs       61,140    8,856      15,431     +707        none
vgd_ring       47,147    12,335     8,263      +363        16 fakeregfile_64x64, 8 fakeregfile_128x64
vgd_split      34,870    42,237     7,684      +128        136 fakeregfile_128x64
vgd_atc        208,935   45,897     33,009     +69         8 fakeram_256x128, 26 fakeregfile_128x64
vgd_ats        48,898    7,055      12,813     +358        none
vgd_rcv        39,338    9,705      8,574      +276        16 fakeregfile_128x64
vgd_sub        19,929    26,288     4,102      +236        72 fakeregfile_128x64, 16 fakeregfile_64x64
vgd_inb        236,058   104,141    48,538     +1          62 fakeregfile_128x64, 20 fakeram7_256x256
vgd_cpl        64,763    29,071     14,326     +188        2 fakeregfile_64x64, 72 fakeregfile_128x64
vgd_mem_port   11,461    1,781      3,705      +1,519      none
vgd_up_port    9,057     1,428      2,522      +1,626      none
vgd_pwr        1,027     130        167        +1,372      none
vgd_top        782,637   288,925    159,134    +1          20 fakeram7_256x256, 8 fakeram_256x128,
                                                           34 fakeregfile_64x64, 392 fakeregfile_128x64
============== ========= ========== ========== =========== ==========================================

The top level outside the units holds 14 cells. The synthesis estimate of this run
meets the clock with 1 ps to spare. No unit has a negative slack in this run.
The inbound router's worst path (+1 ps) runs from its decode stage into the ATC's
epoch counters, and the ATC's (+69 ps) from the lookup set register into the
victim choice.

The figures move between runs, because each run synthesizes the whole design.
Between runs that changed the RTL of one unit only, the worst slack of other,
unchanged units moved by up to about 300 ps (the splitter and the ATC) and about
100 to 130 ps (the ring, the completion engine and the inbound router). A unit
with a few tens of picoseconds to spare here can therefore miss in another run.

Flattened builds
----------------

``make synth`` was run on the integration commit that joined the write path,
the miss-table hand-over and the ATC split (``SYNTH_THREADS=3``). A flattened
netlist names only registers and macros by their unit, so cells and area are
given for the whole build only. Worst slack is that of the static timing
report over each unit's endpoints, in picoseconds.

============== ============ ============ ============ ============
Unit           Flop bits,   Worst slack, Flop bits,   Worst slack,
               read-only    read-only    read-write   read-write
============== ============ ============ ============ ============
vgd_regs       15,447       +736         15,431       +861
vgd_ring       7,890        +131         7,890        +156
vgd_split      7,767        -1           7,778        -36
vgd_atc        34,691       -60          51,898       -113
vgd_ats        12,780       +260         12,813       +370
vgd_rcv        8,559        +315         8,559        +247
vgd_sub        4,062        +287         4,062        +174
vgd_inb        48,459       +270         49,802       +239
vgd_cpl        13,812       +214         13,809       +125
vgd_mem_port   3,650        +1,296       3,664        +1,408
vgd_up_port    2,502        +1,277       3,663        +1,284
vgd_pwr        167          +1,512       183          +1,401
vgd_wrp        none         none         12,452       +30
whole build    159,786      -60          192,004      -113
============== ============ ============ ============ ============

The read-only build has 758,355 cells and 287,302 um2, the read-write build
933,498 cells and 324,774 um2, both with no latch. The synthesis estimate with
layout buffering meets the clock in both, by 19 ps (read-only) and 4 ps
(read-write). The write path's 8 x 16 micro-TLB entries inside the ATC add
17,207 flop bits, and its reorder buffer and tag-table copy take 48 more
register-file macros.

Three paths missed in the first flattened runs of this work (the read-only build
before the write path joined, then the read-write build) and were changed in the
RTL: the ring's next-grant search (-297 ps, now a balanced tree),
the splitter's translation answers (-82 ps, now registered before the engine)
and the ATC's pseudo-LRU update (-190 ps in the read-only build, now one cycle
after the hit). The second run still misses on two paths:

* ATC, -113 ps read-write and -60 ps read-only: from the staged miss through the
  miss-table match, the choice of the matching entry and its list tail into the
  write address of the waiter link RAM (33 cells).
* Splitter, -36 ps read-write and -1 ps read-only: from the context RAM's read
  row into the cutter's block count (46 cells).

Both are listed in the README's known issues. The read-only build's flop count
grew by 1,086 bits over the last flattened run before this work (158,700): 984
in the ATC, whose miss table gained the fill queues of its completion hand-over,
86 in the splitter's answer register, and 16 in the registers. Neither change
belongs to the write path, whose logic is not elaborated in the read-only build.

Flop bits per unit
------------------

The idle gating target counts the flop bits behind each unit's clock gate against
the flop counts of ``make synth-units``. ``tools/flop_table.sh`` turns the report
of that target into ``dv/tests/cases/flops.tsv``, which the idle gating test reads.
``vgd_mem_port`` and ``vgd_up_port`` share one clock gate (``u_gate_port``), and
``vgd_pwr`` runs on the ungated clock. The power manager's 167 flop bits are 0.1%
of the 159,134 in the design.

Layout
------

Each unit of both builds is placed and routed on its own, at full size, by the
OpenROAD flow scripts for ASAP7 with the project's router (tool flow notes,
section Unit layout). ``make pnr`` runs every unit and then prints the table of
``make pnr-report``; ``make pnr-unit PNR_BUILD=vgd_ro PNR_UNIT=vgd_pwr`` runs one.
Every file of a run stays in ``build/pnr/BUILD/UNIT`` and is not committed.

A unit is synthesized as the top of a wrapper that ``syn/unit_wrapper.py`` writes
into the build folder. An interface port of a top module takes the interface's
default parameters, so a stream's data would shrink to one bit. The wrapper
builds each interface of the unit with the parameters that ``vgd_top`` gives it
and brings the modport's members out as plain ports named
``interface_member``. The unit inside is whole and keeps its parameters, and
``WRITE_PATH`` is 1 in the read-write build. ``vgd_ats``, ``vgd_sub``,
``vgd_cpl`` and ``vgd_rcv`` have no ``WRITE_PATH`` parameter and are the same in
both builds, so they are laid out once.

All units share ``pnr/config.mk`` and the constraints of ``syn/vgd.sdc``, which
then apply to the wrapper's ports. The settings that differ from the platform's
defaults are these:

=========================== =================================================== ==============================================
Setting                     Value                                               Reason
=========================== =================================================== ==============================================
corners                     WC (SS, 0.63 V, 100 C) for the flow, WC and BC      both corners are reported
                            (FF, 0.77 V, 25 C) timed
pin layers                  M4 and M6 across, M5 and M7 up                      every unit carries the 9,184 configuration
                                                                                bits of the rings and drives as ports
core utilization            40%; ``vgd_up_port`` 10%,                           the die edge must hold the unit's pins
                            ``vgd_mem_port`` 12%, ``vgd_regs`` 20%,
                            ``vgd_ring`` 25%, ``vgd_ats`` and ``vgd_rcv`` 30%
macro halo                  2 um
reset input                 false path until placement, then timed with the     ``pnr/reset_timing.tcl`` before the clock tree
                            data inputs' port delays
hold repair                 ``repair_timing -hold`` with no cap on buffers,     ``pnr/hold_repair.tcl``; the flow's cap stopped
                            after the clock tree                                at 4,146 buffers on ``vgd_mem_port``
detailed routing            12 iterations                                       the router stalls on the macro pin faults
                                                                                below, at one to two minutes an iteration
=========================== =================================================== ==============================================

The minimum input delay of 50 ps meets a propagated clock of about 200 ps at each
unit's registers, so the wide data ports take several thousand hold buffers per
unit. Inside the whole block the senders are clocked by the same tree, and most of
these buffers would not be needed.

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

``make pnr-eqcheck`` proves each routed netlist (``6_final.v``) equal to the
reference of its own synthesis run, with the macros compared at their pins. A
check that does not end with a proof is a failure.

Results
~~~~~~~

Measured by ``make pnr-unit`` (one unit at a time, two at once, on three
cores of a shared machine), ``make pnr-report`` and ``make pnr-eqcheck-unit``.
Cells and area are those of the layout, with buffers, clock tree and taps but
without fillers, and area is in square micrometres. Slacks are in picoseconds,
from the worst path of each check at each corner. Parasitics are ``extracted``
where the final report ran, and ``route`` (global-route estimates after detailed
routing) where extraction refused the layout's shorts or the router stopped with
open nets (``open``). Equivalence ``equal (x free)`` was proved with
``golden_x: dont_care``. Layout minutes are wall-clock, summed over resumed runs.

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

No unit that uses register-file macros met: every one ends with router DRC
violations, and in ``vgd_rcv`` 1,056 of 1,059 lay on M4 within 0.5 um of a
macro's pin edge (a count of the DRC report against the macro placements of
the routed database, made once and not kept as a script). The macro views put the
signal pins 0.024 um from the ends of their M4 power straps, and the router finds
no legal access to many of them. ``vgd_cpl`` and ``vgd_wrp`` were also left with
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

What was not run
----------------

The synthesis targets time setup at the slow corner only, and their static
timing figures are not sign-off figures, because no buffering, placement or
propagated clock is applied. ``make synth-units`` was not run on the read-write
build. Hold and the fast corner were timed only in the unit layouts, and the whole
block was not laid out. No gate-level simulation of the synthesized netlist, and
no check of the outputs after a reset from unknown state, was run.
