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

Measured by ``make synth-units`` on the commit that added the ``mutants`` target.
Area is in square micrometres and slack in picoseconds. Cells and area include the
macros. Worst slack is that of the static timing report, over the endpoints inside
each unit.

============== ========= ========== ========== =========== ==========================================
Unit           Cells     Area       Flop bits  Worst slack Macros
============== ========= ========== ========== =========== ==========================================
vgd_regs       59,942    8,740      15,329     +765        none
vgd_ring       46,600    12,283     8,244      +20         16 fakeregfile_64x64, 8 fakeregfile_128x64
vgd_split      25,379    25,454     5,432      -1,866      80 fakeregfile_128x64
vgd_atc        171,239   41,657     30,597     -200        8 fakeram_256x128, 26 fakeregfile_128x64
vgd_sub        18,445    26,059     3,608      -918        72 fakeregfile_128x64, 16 fakeregfile_64x64
vgd_inb        224,425   100,375    47,450     -1,035      54 fakeregfile_128x64, 20 fakeram7_256x256
vgd_cpl        52,899    22,962     11,396     -446        2 fakeregfile_64x64, 56 fakeregfile_128x64
vgd_mem_port   11,447    1,777      3,703      +1,339      none
vgd_up_port    9,050     1,424      2,520      +1,296      none
vgd_top        619,553   240,739    128,279    -1,866      20 fakeram7_256x256, 8 fakeram_256x128,
                                                           34 fakeregfile_64x64, 296 fakeregfile_128x64
============== ========= ========== ========== =========== ==========================================

The top level outside the units holds 127 cells. The synthesis estimate of this run
meets the clock with 6 ps to spare.

Measured by ``make synth`` on the flattened design, same commit:

===================== ==========================================================
Figure                Value
===================== ==========================================================
cells                 581,599
area                  236,454
flop bits             126,398
latches               0
macros                20 fakeram7_256x256, 8 fakeram_256x128, 34 fakeregfile_64x64,
                      296 fakeregfile_128x64
static timing slack   -1,547 ps
===================== ==========================================================

Flop bits per unit
------------------

The idle gating target counts the flop bits behind each unit's clock gate against
these figures. They are the flip-flops of ``make synth`` whose instance lies in the
unit. Macros are not counted.

============== ==========
Unit           Flop bits
============== ==========
vgd_regs       15,345
vgd_ring       7,871
vgd_split      5,430
vgd_atc        30,190
vgd_sub        3,568
vgd_inb        46,576
vgd_cpl        11,270
vgd_mem_port   3,648
vgd_up_port    2,500
total          126,398
============== ==========

``vgd_mem_port`` and ``vgd_up_port`` share one clock gate (``u_gate_port``). Every
clock gate enable is tied high in ``vgd_top`` at present, so synthesis removes all
eight gate cells as always open, and the netlist holds no clock gate. The counts will
move once the power manager drives the enables.

Failing paths
-------------

Worst endpoints of each unit with negative slack in the static timing report of
``make synth-units``. Depth counts the cells between the launching register and the
endpoint.

============ ================================== ============================================== ======== =====
Unit         Start point                        End points                                     Slack    Depth
============ ================================== ============================================== ======== =====
vgd_split    ``u_split.event_answer[23]``       ``u_split.u_lookup`` macro write address       -1,866   22
vgd_inb      ``u_inb.u_count.inc_stage_tag[3]`` ``u_inb.u_count.done`` and ``armed`` bits      -1,035   35
vgd_sub      ``u_split.u_command.read_ptr``     ``u_sub.u_sq_even`` macro write data           -918     14
vgd_cpl      ``u_split.event_answer[23]``       ``u_cpl.u_tag.submitted`` bits                 -446     25
vgd_atc      ``u_atc.b_set[2]``                 ``u_atc.plru`` bits                            -200     55
============ ================================== ============================================== ======== =====

The paths into the macros of ``vgd_split`` and ``vgd_sub`` are dominated by single
gates that drive many macro pins without buffers, which layout will repair, but the
splitter's path also carries 22 cells of logic. The paths into the per-tag state of
``vgd_inb`` and ``vgd_cpl`` and the pseudo-LRU state of ``vgd_atc`` decode an index
over a thousand or more flops in one cycle and need a registered decode stage. The
earlier misses of the ring's outstanding counters, the completion-queue head update
and the miss table's links were removed by pipelining.

What was not run
----------------

Only the slow corner and setup were timed. Hold, the fast corner, placement,
routing and the equivalence check were not run, and neither was the read-write
build. The units were not synthesized alone through wrappers. The static timing
figures are not sign-off figures, because no buffering, placement or propagated
clock was applied.
