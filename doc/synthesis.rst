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

Measured by ``make synth-units`` on the commit that registered the submission
engine's inputs. Area is in square micrometres and slack in picoseconds. Cells
and area include the macros. Worst slack is that of the static timing report,
over the endpoints inside each unit.

============== ========= ========== ========== =========== ==========================================
Unit           Cells     Area       Flop bits  Worst slack Macros
============== ========= ========== ========== =========== ==========================================
vgd_regs       59,975    8,731      15,329     +530        none
vgd_ring       46,818    12,292     8,244      +212        16 fakeregfile_64x64, 8 fakeregfile_128x64
vgd_split      26,582    25,651     5,952      -32         80 fakeregfile_128x64
vgd_atc        177,408   42,226     30,597     -193        8 fakeram_256x128, 26 fakeregfile_128x64
vgd_sub        19,855    26,279     4,100      +326        72 fakeregfile_128x64, 16 fakeregfile_64x64
vgd_inb        224,305   100,342    47,458     -45         54 fakeregfile_128x64, 20 fakeram7_256x256
vgd_cpl        51,875    22,951     11,396     -121        2 fakeregfile_64x64, 56 fakeregfile_128x64
vgd_mem_port   11,454    1,777      3,703      +1,301      none
vgd_up_port    9,052     1,424      2,520      +1,475      none
vgd_top        627,451   241,682    129,299    -193        20 fakeram7_256x256, 8 fakeram_256x128,
                                                           34 fakeregfile_64x64, 296 fakeregfile_128x64
============== ========= ========== ========== =========== ==========================================

The top level outside the units holds 127 cells. The synthesis estimate of this run
meets the clock with 29 ps to spare.

Measured by ``make synth`` on the flattened design, on the earlier commit that added
the ``mutants`` target (before the last three timing changes):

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

Worst endpoint of each unit with negative slack in the static timing report of
``make synth-units``. Depth counts the cells between the launching register and
the endpoint.

============ ==================================== ============================================ ======== =====
Unit         Start point                          End point                                    Slack    Depth
============ ==================================== ============================================ ======== =====
vgd_atc      ``u_atc.b_set[3]``                   ``u_atc.g_utlb[7].u_utlb.entry_ppn`` bits    -193     37
vgd_cpl      ``u_cpl.u_record.state[18]``         ``u_cpl.u_record.pending_irq``               -121     50
vgd_inb      ``u_split.tag_write.data[147]``      ``u_inb.u_count.done`` bits                  -45      14
vgd_split    ``u_split.event_answer[24]``         ``u_split.u_context`` staged write data      -32      49
============ ==================================== ============================================ ======== =====

The ATC path runs from the second-stage hit into the micro-TLB install, the
completion engine's from the record slots' state into the interrupt flag. The
inbound path is short but drives the 1,024 per-tag done bits from the tag-write
decode with high fan-out, which layout buffering will change. The splitter's path
is a 64-bit address add in the commit stage. The earlier misses of the ring's
outstanding counters, the completion-queue head update, the miss table's links,
the inbound counters' decode, the splitter's table writes and the command path
into the submission engine were removed by pipelining.

What was not run
----------------

Only the slow corner and setup were timed. Hold, the fast corner, placement,
routing and the equivalence check were not run, and neither was the read-write
build. The units were not synthesized alone through wrappers. The static timing
figures are not sign-off figures, because no buffering, placement or propagated
clock was applied.
