Synthesis
=========

The read-only build of the bridge (``vgd_top`` with ``WRITE_PATH`` at 0) is
synthesized for ASAP7 at the slow corner (SS, RVT, 0.63 V, 100 C) against one
3,000 ps clock. The synthesis tool, its options and the library list are kept in
``tools/synth.mk`` and ``tools/synth.tcl``, and ``tools/README.rst`` names the tool
and its version. The figures below were measured with version 0.19.0 (source
058d8684d804), as the tool itself reports it.

Inputs
------

The file list ``syn/vgd_ro_syn.f`` holds the entries of ``rtl/common.f`` in the same
order, with two differences. The simulation models of the PDK macros are left out,
and the fakeram and fakeregfile macros are read as black boxes through the PDK's
Liberty and LEF views. The clock gate wrapper is taken from
``syn/vgd_clock_gate_asap7.sv``, which places the PDK's integrated clock gate cell
``ICGx1_ASAP7_75t_R`` in place of the latch and AND gate of ``rtl/lib``. The platform
bars ICG cells from free use, so the cell is instantiated by name, as the platform's
own clock gate map does. Both synthesis targets compare the list with
``rtl/common.f`` first and stop if the two are out of step.

The constraints are those of ``syn/vgd.sdc``: a 3,000 ps clock on ``clk``, separate
minimum and maximum delays on every data port, and a false path from ``rst_n``
because the reset net is unbuffered until placement. The platform's dont-use list
applies. Cells of every library are RVT.

Targets
-------

==================== ====================== ================================================
Target               Build folder           Run
==================== ====================== ================================================
``make synth``       ``build/synth/vgd_ro`` whole read-only build, flattened
``make synth-units`` ``build/synth/units``  whole read-only build, each unit kept in place
                                            as its own module and reported by instance
==================== ====================== ================================================

The units are not synthesized alone. ``make synth-units`` keeps the nine unit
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

Measured by ``make synth-units``. Area is in square micrometres and slack in
picoseconds. Cells and area include the macros. Worst slack is that of the static
timing report, over the endpoints inside each unit.

============== ========= ========== ========== =========== ==================================================
Unit           Cells     Area       Flop bits  Worst slack Macros
============== ========= ========== ========== =========== ==================================================
vgd_regs       60,468    8,770      15,329     +32         none
vgd_ring       44,896    10,808     8,246      -696        55 fakeregfile_32x46
vgd_split      31,374    33,107     5,440      -2,266      352 fakeregfile_32x46
vgd_atc        172,668   43,420     30,502     -853        8 fakeram_256x128, 9 fakeregfile_64x64, 82 fakeregfile_32x46
vgd_sub        20,856    36,855     3,611      -7,423      128 fakeregfile_64x64, 56 fakeregfile_32x46
vgd_inb        226,619   100,903    47,456     -310        36 fakeram_256x128, 44 fakeregfile_64x64, 128 fakeregfile_32x46
vgd_cpl        55,558    31,094     11,387     -1,323      34 fakeregfile_64x64, 192 fakeregfile_32x46
vgd_mem_port   11,447    1,777      3,703      +1,168      none
vgd_up_port    9,047     1,426      2,520      +1,296      none
vgd_top        633,060   268,170    128,194    -7,423      44 fakeram_256x128, 215 fakeregfile_64x64, 865 fakeregfile_32x46
============== ========= ========== ========== =========== ==================================================

The top level outside the units holds 127 cells. The synthesis estimate of this run
meets the clock with 8 ps to spare.

Measured by ``make synth`` on the flattened design:

===================== ==========================================================
Figure                Value
===================== ==========================================================
cells                 589,729
area                  263,447
flop bits             126,298
latches               0
macros                44 fakeram_256x128, 215 fakeregfile_64x64, 865 fakeregfile_32x46
estimated slack       +6 ps (met)
static timing slack   -7,510 ps
===================== ==========================================================

Flop bits per unit
------------------

The idle gating target counts the flop bits behind each unit's clock gate against
these figures. They are the flip-flops of ``make synth`` whose instance lies in the
unit. Macros are not counted.

============== ==========
Unit           Flop bits
============== ==========
vgd_regs       15,329
vgd_ring       7,873
vgd_split      5,438
vgd_atc        30,096
vgd_sub        3,571
vgd_inb        46,582
vgd_cpl        11,261
vgd_mem_port   3,648
vgd_up_port    2,500
total          126,298
============== ==========

``vgd_mem_port`` and ``vgd_up_port`` share one clock gate (``u_gate_port``). Every
clock gate enable is tied high in ``vgd_top`` at present, so synthesis removes all
eight gate cells as always open, and the netlist holds no clock gate. The counts will
move once the power manager drives the enables.

Failing paths
-------------

Five worst endpoints of each unit with negative slack in the static timing report of
``make synth-units``. Depth counts the cells between the launching register and the
endpoint. The five endpoints of a unit share one start point, so only the first
endpoint is named with the range of slacks.

============ ================================== =========================================================== ============== =====
Unit         Start point                        End points                                                  Slack          Depth
============ ================================== =========================================================== ============== =====
vgd_ring     ``u_ring.retire_ptr[0]``           ``u_ring.outstanding[26][10]`` and four other rows, bit 10  -696 to -692   41
vgd_split    ``u_split.event_answer[22]``       ``u_split.u_lookup`` macro row 30 write data                -2,266         25
vgd_atc      ``u_atc.b_set[6]``                 ``u_atc.u_miss.u_links`` macro write data                   -853           46
vgd_sub      ``u_split.u_command.read_ptr``     ``u_sub.u_sq_even`` macro column 4 write data               -7,423         12
vgd_inb      ``u_inb.u_stage.landing``          ``u_inb.u_stage`` bank 1 macro address                      -310           25
vgd_cpl      ``u_cpl.u_cq.head[51]``            ``u_cpl.u_cq.head[76]`` and other head bits                 -1,323         41
============ ================================== =========================================================== ============== =====

The paths into ``vgd_sub``, ``vgd_split`` and ``vgd_inb`` are dominated by single
gates that drive tens of macro pins without buffers, which layout will repair. The
paths of ``vgd_ring``, ``vgd_atc`` and ``vgd_cpl`` run through 40 or more cells and
miss by 700 to 1,300 ps before any wire delay. They will need pipelining in the RTL.
The synthesis estimate of the flat build is met by 6 ps only, on a path
from ``u_split.event_answer`` into the ``u_split.u_context`` macros.

What was not run
----------------

Only the slow corner and setup were timed. Hold, the fast corner, placement,
routing and the equivalence check were not run, and neither was the read-write
build. The units were not synthesized alone through wrappers. The static timing
figures are not sign-off figures, because no buffering, placement or propagated
clock was applied.
