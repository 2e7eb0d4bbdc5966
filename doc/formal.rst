Formal proofs
=============

Four blocks are proven with SymbiYosys at small sizes: the library FIFO
(``vgd_fifo``), the round-robin arbiter (``vgd_rr_arbiter``), the ATC epoch
counters (``vgd_atc_epoch``) and the write-path reorder buffer (``vgd_wrp_rob``).
These are the properties that random simulation misses most easily: ordering,
nothing lost or duplicated, a bound on waiting, and counters that stay exact.

Each block is instantiated by a wrapper in ``dv/formal`` that fixes its size,
states the assumptions on its inputs, and keeps a model of the block built only
from the handshakes at its ports. The proofs compare the block with that model.
Yosys reads the wrappers through its SystemVerilog front end, which takes
immediate assertions and a clocked ``assert property`` of one expression, so the
proofs are written as immediate assertions under ``FORMAL``. The same properties
are written as concurrent assertions in a checker module per wrapper, which
``vgd_formal_bind.sv`` binds to the wrapper for simulation.

Running
-------

``make formal`` runs ``dv/formal/run.sh``. Each property is one task of a job
file (``fifo.sby``, ``arbiter.sby``, ``epoch.sby``, ``rob.sby``) and is proven on
its own, with only its own assertions compiled in (and, for rob_order and
rob_fill, the induction invariants described below). The script prints one PASS or
FAIL line per property and a final ``N passed, N failed`` line, and exits
non-zero on any failure. A proof passes only when the engine proves it, the job
was read with the property's define (``PROP_`` and the property name), and the
elaborated model holds at least one assertion. A counterexample, an undecided
proof, an error, or a proof that runs past its 280 s limit is a FAIL. ``JOBS``
sets the number of proofs run at once (the number of cores by default), and the
work folders are placed under ``build/formal``.

``dv/formal/run.sh --mutants`` applies each deliberate test bug of
``dv/formal/mutants.tsv`` to a copy of the RTL under ``build/formal/mutants`` and
expects the property named beside it to fail with a trace from reset. A failed
induction step is no such trace, so the copies of the jobs proven by k-induction
run pdr instead, without the induction invariants, and the bug must then fail the
property itself. A bug counts as found only when the engine reports a
counterexample. The line names the failed assertion when the trace could be
written. For some jobs (test bugs 1, 2, 7 and 8 in the last run) the conversion
of the trace stops on an internal error of the witness tool, so the job ends as
ERROR after the engine's FAIL, and the line names no assertion.

``make formal-sim`` builds the wrappers, their checkers and a random testbench
(``vgd_formal_tb``) on the simulator and runs 200,000 cycles. The script is kept
in ``tools/``.

Properties
----------

All proofs are unbounded. The engine is ``abc pdr`` or k-induction with
``smtbmc`` and yices, as listed.

============== ======================== ================================================ ===================
Property       Block and size           Proven                                           Engine
============== ======================== ================================================ ===================
fifo_order     ``vgd_fifo``, WIDTH 8,   every entry leaves after exactly the entries     pdr
               DEPTH 3                  pushed before it, with its data; ``count``,
                                        ``push_ready`` and ``pop_valid`` follow the
                                        pushes and pops
arb_grant      ``vgd_rr_arbiter``,      the grant is one-hot and goes to a requester,    pdr
               WIDTH 4                  ``grant_valid`` is any request, and
                                        ``grant_index`` points at the grant
arb_wait       ``vgd_rr_arbiter``,      a held request sees at most WIDTH - 1 grants to  pdr
               WIDTH 4                  others taken (``advance``) before its own
epoch_count    ``vgd_atc_epoch``,       each inbound and write-path counter equals the   pdr
               COUNT_W 3, WRITE_PATH 1  accesses counted in its epoch and not yet
                                        released, so no counter wraps; ``epoch_idle``
                                        agrees
epoch_advance  ``vgd_atc_epoch``,       the epoch changes only after ``advance``, by     pdr
               COUNT_W 3, WRITE_PATH 1  one, and into an epoch with no access
                                        outstanding on either counter set
rob_order      ``vgd_wrp_rob``,         beats leave in allocation order, each once,      k-induction,
               BEATS 8                  with the ID, ``last`` and ``refused`` of its     depth 1
                                        read and the response of its fill; allocations
                                        start at the model tail and never exceed BEATS;
                                        ``empty`` agrees; a beat not taken is held
rob_fill       ``vgd_wrp_rob``,         no beat leaves before it is filled               k-induction,
               BEATS 8                                                                   depth 1
rob_progress   ``vgd_wrp_rob``,         a read that fits is accepted, and a filled head  pdr
               BEATS 8                  beat is offered within four cycles
============== ======================== ================================================ ===================

The FIFO model follows one entry, chosen freely by the ``watch`` input at its
push, and counts the entries ahead of it. Because any entry may be chosen, the
proof covers every entry. The arbiter wrapper counts, per requester, the grants
taken by others while its request is held, and clears the count when the request
drops or is granted. The epoch wrapper counts the outstanding accesses of each
epoch in wider counters from the count and release inputs.

The reorder-buffer model holds, per beat, its allocation, fill, ID, ``last``,
``refused`` and response, and the head, tail and used count, as the unit's own
checker does. rob_order and rob_fill are closed by k-induction with invariants
that tie the buffer's registers to the model (``ROB_INVARIANTS``): tail, used
count and free-space flags, the read pointer and its one-hot copy, the filled
flag and fields of every beat not yet read, and the fields of the read in flight
and of each output FIFO entry. These invariants are asserted and proven in both
tasks, not assumed.

Assumptions
-----------

Every wrapper holds ``rst_n`` low in the first cycle and leaves it free after
that, so resets at any time are covered.

============== ==================================================================
Wrapper        Assumption on the inputs
============== ==================================================================
fifo, arbiter  none
epoch          a release never exceeds the accesses outstanding in its epoch, and
               no more than 2\ :sup:`COUNT_W` - 1 accesses are outstanding in an
               epoch
rob            a fill is of an allocated beat that is not yet filled (it may be
               allocated in the same cycle), and ports that fill in the same cycle
               use different indexes
============== ==================================================================

Limits
------

The proofs hold at the sizes in the table only. The epoch counters are proven
with WRITE_PATH at 1, not in the read-only configuration, and the proof covers
``vgd_atc_epoch`` alone, not the registered release ports of ``vgd_atc`` in front
of it.

The reorder buffer's data banks at BEATS 8 map to register-file macros, which
are read as black boxes with free outputs, so beat data is not proven. The
``beat`` port is taken off the proof model, and the held-beat check covers the
ID, ``last``, ``refused`` and response only. In simulation the concurrent hold
check compares the whole beat, data included, but no check here compares beat
data with the data of its fill.

The arbiter bound counts grants, not cycles, because ``advance`` is an input.
The four-cycle bound of rob_progress needs no assumption on ``beat_ready``,
because it counts only cycles in which no beat is offered.

Simulation
----------

``vgd_formal_tb`` drives the four wrappers at the proven sizes with random inputs
that keep to the assumptions. Fills go to allocated beats in random order, but
never in the cycle of their allocation. The reset is raised after four cycles and
pulsed at random about once in 4,096 cycles. The assumptions are checked as
assertions in simulation (labels ``env_*``). A property passes when none of its
assertions fired during the whole run and the run reached its cases, counted in
the testbench's events.

Deliberate test bugs
--------------------

These are deliberate test bugs, one line each, kept in ``dv/formal/mutants.tsv``
and applied only to copies of the RTL. Each must make its property fail.

== ============== ======================= ==================================================
#  Property       File                    Bug
== ============== ======================= ==================================================
1  fifo_order     ``vgd_fifo.sv``         the pointers run past DEPTH - 1 instead of wrapping
2  fifo_order     ``vgd_fifo.sv``         ``push_ready`` held high, so a full FIFO takes a
                                          push
3  arb_grant      ``vgd_rr_arbiter.sv``   every picked request is granted, not the first
4  arb_wait       ``vgd_rr_arbiter.sv``   the priority never rotates
5  epoch_count    ``vgd_atc_epoch.sv``    ``release_up`` decrements every epoch
6  epoch_advance  ``vgd_atc_epoch.sv``    ``advance`` looks only at the inbound counter of
                                          the next epoch
7  rob_order      ``vgd_wrp_rob.sv``      ``last`` is set on the first beat of a read
8  rob_order      ``vgd_wrp_rob.sv``      the read credit lets a fourth read into the
                                          three-entry output FIFO
9  rob_fill       ``vgd_wrp_rob.sv``      the head beat is read without waiting for its
                                          fill
10 rob_progress   ``vgd_wrp_rob.sv``      the free-space flags need one beat more than the
                                          read takes
== ============== ======================= ==================================================

Results
-------

The figures below are from the last runs on this machine, with two proofs at a
time on a shared machine. Times vary with the load.

========================================= ========================================= ======================
Run                                       Result                                    Target
========================================= ========================================= ======================
proofs                                    8 passed, 0 failed in 1 min 50 s; the     ``make formal``
                                          longest were rob_fill (96 s) and
                                          rob_order (87 s)
deliberate test bugs                      10 of 10 found, in 1 min 16 s             ``dv/formal/run.sh
                                                                                    --mutants``
simulation, 200,000 cycles, seed 1        8 passed, 0 failed                        ``make formal-sim``
========================================= ========================================= ======================

The simulation was also run by hand on the copies with test bugs 2, 4, 5, 7 and
9. Each run stopped at a concurrent assertion of the wrappers' checkers:
``fifo_order_count``, ``arb_wait_bound``, ``epoch_count_exact``, and
``rob_order_head`` for both 7 and 9. Bugs 1, 3, 6, 8 and 10 were not run in
simulation.
