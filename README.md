# Viborg-GDS

Viborg-GDS is a GPU direct-storage bridge. GPU kernels post read descriptors into
64 rings in accelerator memory; the bridge turns them into NVMe commands for up to
eight drives with 1,024 commands in flight, translates every destination through
a 2,048-entry PCIe ATS translation cache, and lands the drives' data in HBM or
host memory through a 1,024-bit datapath, with no bounce buffer and no host CPU
in the I/O path. A read-write build adds NVMe Write, so that a kernel can also
checkpoint memory to flash. It is written in SystemVerilog for one 333 MHz clock
on ASAP7.

```
            AXI4-Lite                      doorbells, ring state
  driver ─────────────► vgd_regs ──────────────────────────┐
                          │ config, mailbox                 ▼
                          │                 descriptors  vgd_ring ◄── m_mem (reads)
                          ▼                                 │ requests
  ATS agent ◄──► vgd_ats ──► vgd_atc ◄── pre-translation ── vgd_split ──► vgd_sub ──► SQ doorbells (m_up)
  invalidations,  epochs,    ATC, micro-TLBs,  page requests │ ▲ replays   ▲ SQ / PRP reads,
  page requests   groups     miss table, pins                ▼ │           │ Aborts
                               ▲ inbound lookups          vgd_cpl ◄── CQEs, fences
                               │                             │ ▲ records, CQ doorbells
  drives ──► s_axi ──────► vgd_inb ──► staging ──► m_mem (HBM) / m_up (host)
          (data reads)    │    ▲                             │ ▼
                          │    └──── aborts, containment ── vgd_rcv  timeouts, Aborts
                          └──► vgd_wrp ──► split reads ──► m_mem / m_up, reorder buffer
                               (read-write build: source reads of NVMe Write, via vgd_atc)
  Q-channel ◄──► vgd_pwr (always on): clock gates of every unit, quiescence, ATC flush
```

## Features

- 64 request rings with weighted round-robin arbitration, per-ring credit limits
  and batched descriptor fetch; every descriptor is validated.
- Requests cut at the translation page, the 128 KiB virtual boundary and MDTS;
  1,024 tags freed per command, so requests of any size complete.
- NVMe I/O and admin queues for eight drives in on-chip SRAM, exposed through a
  128 MiB aperture; PRP lists synthesized on read.
- PASID-tagged ATC of 2,048 entries (8-way, 4 KiB, 64 KiB and 2 MiB pages) with
  eight 16-entry micro-TLBs, a 32-entry miss table with merging, pins and epoch
  counting.
- ATS engine with 32 invalidations in flight (targeted probes, a shared set sweep
  and global clears), epoch-based completion after the writes under the old
  translations drain, and page-request groups with credits and a response timeout.
- Inbound write router with a three-stage hit pipeline, a 128 KiB staging buffer
  and per-tag outstanding-write fences.
- Completion engine with phase tags, stale and duplicate CQE filtering, coalesced
  doorbells and completion records written after all data is acknowledged.
- Replay of commands whose data was discarded, that end with a retryable NVMe
  status or that timed out, on their own tag, up to the replay limit.
- Recovery: command timeouts found by a one-tag-per-cycle scan, Aborts through
  the admin queue under the Abort Command Limit, and containment of a drive that
  stops responding.
- Power manager: per-unit clock gates closed after an idle hysteresis, an AMBA
  Q-channel with an optional ATC flush, and all input readys held low while
  stopped.
- Write path (read-write build): drive reads of a WRITE command's data window
  are split into 128-byte pieces, translated through per-drive micro-TLBs and the
  ATC with read permission, read from HBM or upstream with one ID per piece, and
  returned in order through a reorder buffer; source reads count in the
  invalidation epochs like writes.

Two builds ship from one source: the read-only build (`rtl/vgd_ro.f`) and the
read-write build (`rtl/vgd_rw.f`, top parameter `WRITE_PATH` 1).

The block is specified in the Viborg-GDS interface specification in `doc/`. The
flow tools, their versions and the steps each one runs are described in the
tool flow notes in `tools/`.

## Layout

| Path | Contents |
|---|---|
| rtl/ | the RTL, one folder per unit; `rtl/vgd_ro.f` and `rtl/vgd_rw.f` are the two builds |
| dv/ | unit testbenches, the top-level environment, models, checkers, mutants, formal proofs and the protocol models |
| doc/ | specification, design review, unit documents, test plan, protocol models, synthesis |
| sw/vgd_regs.h | register header for the driver |
| syn/ | synthesis constraints, the file lists of both builds and the unit wrapper generator |
| pnr/ | layout configuration of the units, its hooks and the results table script |
| tools/ | flow tool commands |

Unit layouts time each unit's ports against virtual clocks that arrive with the
clock tree's insertion delay, as if the registers of the neighbouring units on
the same tree drove and captured them (Synthesis document, section Layout).

## Building and testing

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`,
`make elab`, `make formal`, `make test`, `make coverage` and `make mutants`, and
prints the wall and CPU time of each. The tools are Verilator 5.052 with its
coverage tool, slang, SymbiYosys and Yosys with the Yices, Bitwuzla and ABC
solvers, EQY, Python 3, rsync, a C++17 compiler, ccache and the synthesis tool
of the elaboration check, named in the tool flow notes. `.ci/run` installs
make, g++, python3, rsync and ccache from Debian's packages when they are
missing, and stops with the name of any other tool that is not on the path.

`make test` builds every testbench with coverage counters and with assertions
on, so one run of the tests gives both the verdict and the coverage data.
`make coverage` then reports from that data, and runs the tests itself only
when there is no data from the current sources. `dv/run_tests.sh --no-coverage`
runs the same tests on builds without counters below `build/unit`. `JOBS`
limits the parallel work (default: the number of CPUs). The C++ compiles go
through ccache when it is installed, with the cache in `build/ccache`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | the synthesis front end's check for latches, loops, undriven and multiply driven nets, on both builds; a warning of a kind other than the two accepted in the known issues fails it |
| `make test` | unit testbenches, the reference-model self-test and the top-level tests of both builds, with assertions on, on coverage builds |
| `make soak` | the random top-level tests of `dv/tests/top/soak.list` in both builds over 50 seeds each (outside CI) |
| `make coverage` | line, branch and cover-point coverage of the RTL from the data of the last `make test`, against 90% (test plan, section Cover points) |
| `make formal` | SymbiYosys proofs of `dv/formal`, described in the Formal proofs document |
| `make formal-sim` | the concurrent forms of the formal properties on the project's simulator (outside CI) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its test, which may be one variant of a unit testbench |
| `make model` | the Murphi protocol models (outside CI; needs the Debian package rumur) |
| `make synth` | synthesis of both builds, flattened, at the slow corner (outside CI) |
| `make synth-ro` | synthesis of the read-only build alone, flattened, for the gate-level checks (outside CI) |
| `make synth-units` | synthesis of the read-only build with each unit kept as a module (outside CI) |
| `make sim-top` | one top-level test on the project's simulator (outside CI) |
| `make gate-sim` | one top-level test (`example_descriptor`, seed 1) on the synthesized read-only netlist with the cell and macro models (outside CI) |
| `make gate-reset` | a reset of the synthesized read-only netlist from unknown values, checking that every control output is known from R4 and at its reset value until D2 (outside CI) |
| `make pnr` | synthesis, placement and routing of every unit of both builds at two corners, then `make pnr-report` (outside CI) |
| `make pnr-unit` | one unit: `make pnr-unit PNR_BUILD=vgd_ro PNR_UNIT=vgd_pwr`; `PNR_STOP=resume` keeps its netlist and finished stages |
| `make pnr-report` | the per-unit layout table from the flow's reports; fails on a missing or unreadable report |
| `make pnr-equivalence` | the equivalence check of each routed unit netlist against its RTL (outside CI); `make pnr-equivalence-unit` for one |

## Measured results

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| inbound throughput, warm ATC, eight drives, 256-byte writes | 28 GB/s with ready low under 1% of cycles | 28.14 GB/s, ready low 0.00% | `make test` (throughput_warm) |
| inbound throughput, one page in 16 cold, 800 ns translations | 24 GB/s | 28.14 GB/s | `make test` (throughput_cold) |
| inbound throughput, one page in 16 invalidated while in flight | none set | 28.14 GB/s, 39 commands replayed, REPLAY_LIMIT 15 | `make test` (throughput_invalidate) |
| write-path throughput, warm ATC, eight drives, 256-byte drive reads (read-write build) | none set | 39.60 GB/s | `make test` (write_throughput) |
| invalidation latency | 1,000 cycles plus drain | worst 767 cycles with 32 outstanding; 832 cycles under random WRITE and READ traffic (read-write build) | `make test` (inv_32_in_flight, write_random) |
| idle gating after 2,000 idle cycles, each build against its own flop table | 95% of flop bits | read-only 99.9% of 156,973 flop bits, read-write 99.9% of 189,039 | `make test` (power_idle_gating) |
| wake to inbound accept | 16 cycles | 1 cycle worst | `make test` (power_wake) |
| clock at the slow corner, static timing before layout, flattened | 3,000 ps | met in both builds on commit e46e6e3: read-only +153 ps, read-write +6 ps (inbound router); synthesis estimate with layout buffering +4 ps and +12 ps | `make synth` |
| unit layout of both builds: every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | every unit | 21 of 21 met on commit 5cc1f66, and the five units with later RTL changes met again on commit 9a1bc7e; worst setup slack 61 ps (`vgd_atc` read-write, WC), worst hold slack 7 ps (`vgd_split`, BC) | `make pnr-unit`, `make pnr-report` |
| routed unit netlist equal to its RTL | every unit | 21 of 21 proved equal on commit 5cc1f66, 17 of them with x in the RTL taken as don't care (all but `vgd_pwr` and `vgd_regs` of both builds); the five layouts of commit 9a1bc7e also proved equal, with x taken as don't care | `make pnr-equivalence-unit` |
| top-level test on the synthesized read-only netlist | pass | `example_descriptor` seed 1 passed, 6,424 cycles, 394,742 checks, on the netlist of commit e46e6e3 | `make gate-sim` |
| control outputs after a reset from unknown values, read-only netlist | known from R4 to 20 cycles after reset, at their reset values until D2 | passed: 29 of 30 control outputs unknown before R0, none unknown and none off its reset value in the 39 cycles from R4 to 24 cycles after reset; netlist of commit e46e6e3 | `make gate-reset` |
| formal proofs | every property | 19 of 19 proved, unbounded | `make formal` |
| RTL line and branch coverage, both builds | 90% | line 99.8% (1,008 of 1,010 points), branch 99.8% (1,549 of 1,552); every cover point hit or listed with its reason in `dv/coverage/known_shortfalls` | `make coverage` |
| mutants killed, proved equivalent or waived | every row | 51 of 51: 48 killed, 1 proved equivalent by eqy (m53), 2 waived; m9 and m40 left the table because the registered reset removed their lines | `make mutants` |
| random top-level tests over new seeds, both builds | 50 seeds of every test in `dv/tests/top/soak.list`, none failing | on commit d0f8bf9: all 29 test and build pairs ran 50 seeds; 10 of 1,450 runs failed, all in the read-only build (3 in `inv_latency_random`, 1 in `inv_reset_outstanding`, 6 in `backpressure_s_axi_b`). 8 were testbench faults, fixed since; 2 are design faults listed in the known issues | `make soak` |
| CI run, wall clock | 30 min on eight cores, under 120 min on two | 19.6 min on eight cores shared with two unit layouts of three cores each (76 CPU-minutes user, 6 system), on commit 8e5b6c4; 34.4 min on two cores (`taskset -c 0,1`, 66 CPU-minutes) on an earlier commit, see the known issues | `.ci/run` |

The soak ran with seeds 1000 to 1049 (`write_random` 1000 to 1050 without
1022, which is in `tests_rw.list`) at low priority on a shared machine
(`JOBS=3`), on commit d0f8bf9, and finished in 88 minutes. The run queue was
held for about 8 of them while failing seeds were rerun.

| Test | Build | Seeds run | Seeds failed |
|---|---|---|---|
| prq_random | read-only | 50 | 0 |
| power_random_quiesce | read-only | 50 | 0 |
| power_wake_random | read-only | 50 | 0 |
| power_random_traffic | read-only | 50 | 0 |
| power_random_traffic | read-write | 50 | 0 |
| random_traffic_backpressure | read-only | 50 | 0 |
| random_traffic_backpressure | read-write | 50 | 0 |
| random_traffic | read-only | 50 | 0 |
| random_traffic | read-write | 50 | 0 |
| inv_latency_random | read-only | 50 | 3 |
| write_random | read-write | 50 | 0 |
| random_recovery | read-only | 50 | 0 |
| write_reset_mid_transfer | read-write | 50 | 0 |
| inv_remap_in_flight | read-only | 50 | 0 |
| inv_remap_in_flight | read-write | 50 | 0 |
| write_backpressure_s_axi_r | read-write | 50 | 0 |
| inv_reset_outstanding | read-only | 50 | 1 |
| backpressure_s_axil_and_agent | read-only | 50 | 0 |
| reset_mid_traffic | read-only | 50 | 0 |
| reset_mid_traffic | read-write | 50 | 0 |
| write_backpressure_m_mem_r | read-write | 50 | 0 |
| write_read_mixed | read-write | 50 | 0 |
| write_read_sizes_and_ids | read-write | 50 | 0 |
| write_backpressure_m_up_r | read-write | 50 | 0 |
| backpressure_s_axi_responses | read-only | 50 | 0 |
| inv_long_b_latency | read-only | 50 | 0 |
| backpressure_s_axi_b | read-only | 50 | 6 |
| backpressure_m_up | read-only | 50 | 0 |
| backpressure_m_mem | read-only | 50 | 0 |

The throughput figures come from a 30,000-cycle window with 100 us drive latency;
the link offered 84.5 bytes per cycle. Synthesis figures per unit are in the
Synthesis document, section Results.

## Known issues

Each line names the issue and its reason. Tests marked known-failing in
`dv/tests/top/tests.list` are listed here too.

- `throughput_invalidate` runs with REPLAY_LIMIT 15. Its 267-cycle translations
  discard the first burst to each moved page, as the specification states, and
  seed 51 moves 13 pages of one request, more than the default limit of 4
  (findings case 9).
- Invalidations are counted per epoch, not per page, so an invalidation waits
  for every write translated before its clear, on any page. With 3,000-cycle B
  latencies the worst invalidation of `inv_long_b_latency` took 17,974 cycles;
  the specification states this bound.
- An inbound lookup that misses at its size hint reads the SRAM sets of the two
  other sizes before it goes to the miss table, so it costs three SRAM reads. A
  write-path lookup still reads only the set of its own size, so a source page
  cached at another size is requested from the agent again.
- Inbound misses merge only within their 4 KiB page, so after a 2 MiB page is
  invalidated every 4 KiB page written before the new completion arrives makes a
  request of its own. `inv_latency_random` made 3,641 translation requests with
  seed 40 and 4,073 with seed 140 (`dv/run_top.sh`, read-only build), against
  3,203 and 3,695 before the change, while its commands marked for replay
  (REPLAY_COUNT) fell from 8 to 1 (seed 40) and from 5 to 1 (seed 140).
- A write whose SRAM lookup comes before the completion for its page is
  installed, and which reaches the miss table after that completion was
  accepted, makes a new request for the page, as the interface specification
  allows (Translation). In seed 40 of `inv_latency_random`, page 0x7f0001003000
  of PASID 17 was requested four times: two requests came from writes that
  raced an install and one was the re-send after the one covering probe (seen
  in a copy of the miss table with display statements; every install of the
  page took a way, so no set full of pinned ways was involved). The ports do
  not tell these requests from re-sends, so the test's check now allows two
  requests plus two per covering invalidation in a run. With the earlier rule
  that marks a request stale at each of a sweep's three sets, applied to a copy
  of the RTL, that check failed in seed 140 (five requests with one covering
  invalidation) but passed in seed 40, which had eight staging timeouts and
  chains up to 414 cycles. The ATC unit test `install_race` shows the race, and
  `sweep_resend` checks the marking rule itself. Letting such a miss find the
  completed translation is not done.
- With `m_mem` stalled, the inbound port stops accepting once all 256 staging
  slots are held. The drives' bursts average under two beats, so about 460 of
  1,024 beats are in use (seen in `backpressure_m_mem`).
- Timing in the flattened `make synth` (Synthesis document, Registered reset).
  Both builds meet the clock on commit e46e6e3, the read-only build by 153 ps
  and the read-write build by 6 ps, from the read pointer of the inbound
  decode's queue into the counter of refused accesses. That margin is far below
  the spread of up to about 300 ps between runs of unchanged RTL, so the
  read-write build may miss in another run. Registering the refusal before the
  counter took the path away but delayed REJECT_COUNT by a cycle and failed
  `inbound_refused_accesses`, which reads the count right after the responses;
  the interface specification gives no bound on when a count is seen, and the
  change was taken back. Earlier runs of the registered-reset RTL missed by 31 ps
  (ATC, read-only) and 32 ps (submission engine, read-only), and those paths
  were fixed in the RTL.
- `rst_n` is registered once at the block's port and again at each unit's
  boundary, and no output depends on it through logic (interface
  specification, Clock, reset and builds). The constraints keep a false path
  from `rst_n` until placement, which now covers only the D input of the
  block's reset register, or of a unit's own register in a unit layout; from
  the clock tree on, the layout times it like any input. Before this change a
  `make synth` run without the exception found paths from `rst_n` through
  valids and readys missing by up to 387 ps. The reset now takes effect up to
  four cycles after `rst_n` falls and ends two cycles after it rises, within
  the 16-cycle minimum reset.
- Timing: figures move by up to about 300 ps between synthesis runs of
  unchanged RTL, so a path with little slack may miss in another run. That the
  read-only build is unchanged by the write path was checked by flop counts and
  timing only; an equivalence check of the ATC's read-only build did not decide
  within 1,318 s.
- Unit layout (`make pnr-unit`, `make pnr-report`) on commit 5cc1f66: all 21 unit layouts of both builds
  finished and met, with every net routed, no router violation and no negative
  setup or hold slack at WC and BC with extracted parasitics. The worst setup
  slack is 61 ps (`vgd_atc`, read-write, WC) and the worst hold slack 7 ps
  (`vgd_split`, BC). The equivalence check (`make pnr-equivalence-unit`) proved all
  21 routed netlists equal to their RTL, `vgd_atc` of the read-write build in
  350 s in a run after the others. Commit 5cc1f66 comes before three timing
  changes of the RTL (the ATC's epoch counts, the inbound router's staged fill
  route and the submission engine's admin queue flags; Synthesis document,
  Registered reset). `vgd_sub`, `vgd_inb` and `vgd_atc` of the read-only build
  and `vgd_inb` and `vgd_atc` of the read-write build were laid out again on
  the final RTL (commit 9a1bc7e) and met, with the worst setup slack 88 ps
  (`vgd_atc`, read-write, WC); their equivalence results are in the Synthesis
  document, section Layout, with the other figures. `vgd_ats`, `vgd_sub`,
  `vgd_cpl` and `vgd_rcv` have no `WRITE_PATH` parameter, and their read-only
  layouts stand for both builds. `vgd_ring` gained a registered count of
  descriptor reads after these layouts (interface specification, Fetch and
  arbitration) and was not laid out again. Its read-only unit synthesis
  (`make pnr-unit PNR_BUILD=vgd_ro PNR_UNIT=vgd_ring PNR_STOP=synth`) met the
  clock by 291 ps with the count and by 266 ps without it, with 8,268 and 8,265
  flops, and none of the five worst paths passes through the count.
- Hold at BC has the least margin on the units with register-file macros, down
  to 7 ps on `vgd_split` (read-only and read-write) at a macro's write data.
  The whole block was not laid out, so these margins are those of each unit
  alone.
- `vgd_up_port`, `vgd_mem_port`, `vgd_regs` and `vgd_ring` keep a die larger
  than the default utilization gives (10%, 12%, 20% and 30%), because their
  7,113 to 13,647 pins do not fit on the edge of a 40% die. The pin placer
  refused `vgd_up_port` and `vgd_mem_port` at 40%.
- Unit layout applies the block's port delays (900 ps, 50 ps minimum) to every
  unit's own ports, so a path between two units is budgeted at each end rather
  than timed as in the whole block. The delays count from virtual clocks at
  fixed insertion delays measured on `vgd_rcv` and `vgd_ring`: 440 ps for the
  inputs (WC) and 210 ps for the outputs (BC). One latency cannot follow the
  tree at both corners, so output setup at WC is 230 ps pessimistic, and the
  hold of inputs at BC and of outputs at WC is checked against a latency that
  is too large or too small for that corner. A unit with a shallower tree of
  its own is still timed against these figures, which were not measured on the
  other units.
- Unit layout times the reset input from the clock tree on with the data inputs'
  port delays and clock (layout hook `pnr/reset_timing.tcl`), because the
  constraints keep their false path from `rst_n` for every stage.
- The equivalence check of a routed unit takes x in the RTL as don't care
  where the reference reads past the end of an array whose size is not a power
  of two (the elaboration check's warning below), so the netlist may give any
  value where the RTL gives x. Every check that ran used it except those of
  `vgd_regs` and `vgd_pwr`.
- The unrouted-net count of the layout checks counts nets without wires; an open
  net with wires is caught only by the router's own routed check, which the
  checks file also reports.
- `make gate-sim` leaves out the power monitor and the tests that read its
  signals inside the design (`power.cpp`, `power_ports.cpp`, `wakes.cpp`),
  and runs one test only. The gate-level checks run the cell models without
  timing.
- The clock-gate enables and `qactive` come from flops, so a valid that finds
  the clock behind its port gated waits one cycle for ready. Because the enables
  follow the unit idles by a cycle, a clocked sender with a busy sender of its
  own keeps its receivers' gates open. In `power_random_traffic 309` no gate
  closed while requests were in flight, where the combinational enables before
  closed three gates for about 1% of the run. No inbound write met a closed clock
  in that test with either design, so the 16-cycle wake bound is measured on
  gated clocks by `power_wake` only. The elaboration check warns that
  the gate enables come from registers of the same edge, because it reads the
  clock-gate wrapper as a black box; the wrapper's latch holds the enable while
  the clock is high.
- The top-level tests of the slow event consumer, the abort that meets its
  command's fence completion and the completion entry after containment pass on
  the designs before their fixes too, because their stimulus does not bring the
  bridge into those cases in a way the ports can tell apart (test plan, section
  Known gaps). Those three fixes are shown by the recovery and completion unit
  tests. `containment_same_cycle_sweep` reads CONTAINED in every cycle around
  the phases in which two drives meet their conditions, and fails on the design
  before its fix.
- `power_wake_translation` is listed as a known failure. It asks for a
  translation completion offered alone while the ATC clock gate is closed, and
  none was in its 14,410 cycles with hysteresis 4. The interface specification
  keeps the ATC clock running while a translation is outstanding, so a due
  completion cannot meet a closed ATC gate in a design that meets it. The wake
  from `ats_tcpl` cover point, which now requires the ATC gate closed, is hit by
  the completion for no request of `power_wake_ports`.
- `contained_page_response_waiter` (both builds) is listed as a known failure.
  A request of a drive that waits for a page response when the drive is
  contained ends DRIVE_CONTAINED only after the response arrives, 5,267 cycles
  after the containment in seed 354, where the specification (Containment)
  cancels it from the containment (findings case R7).
- Staging holds 256 bursts, so one-beat bursts at full rate with every
  translation near 256 cycles would stall the link briefly.
- The Murphi message model is cut to one miss-table entry, and its issue and write
  response, and the drive's last write and CQE, are single steps (see the Protocol
  models document, State-space reductions). Under `make model` on a loaded
  eight-core machine its default run explores 1,368,144 states in 62 s on one
  thread, and the pipeline model passes with 21,473 states. The model with two
  miss-table entries has not been run since these reductions.
- The elaboration check warns that some reads of arrays whose size is not a
  power of two can pass their end; the indexes are in range by
  construction, and no latch, loop, undriven or multiply driven net is reported.
- Mutants m24 (an idle read channel's AxUSER) and m37 (a two-bit count compared
  only for equality) are waived as equivalent, by reading the RTL; no equivalence
  proof was run.
- `.ci/run` passed on a clean clone of commit 8e5b6c4 in 19.6 minutes on the
  eight CPUs of a machine that ran two unit layouts of three CPUs each at the
  same time (76 CPU-minutes user and 6 system): 7.6 minutes for `make test`
  (687 tests and the unit suites), 8.6 for `make mutants` (51 rows), 2.9 for
  the 19 proofs and under a minute for lint, elaboration and the coverage
  report. Later commits change documents, the layout settings and a comment
  of the constraints only. On two CPUs (`taskset -c 0,1`, `nproc` 2) `.ci/run`
  last passed on commit 9ceb9dc, in 34.4 minutes (66 CPU-minutes); the current
  suite, with four more proofs and about 25 more tests, was not run on two
  CPUs. No run
  on all eight CPUs alone was made. The compiles of the two top-level coverage
  testbenches are the longest part of `make test`, and in `make mutants` the
  cold build of the write-path baseline holds back the write-path mutants,
  which start only after it.
- A mutant changes the generated header of its module, which most generated
  files of a unit testbench include, so a unit mutant gains little from the
  compiler cache (6 of 56 compiles of an ATC mutant came from it). A top-level
  mutant took 44 of its 49 compiles from the cache.
- `make coverage` reuses the data of `make test` while no file under `rtl/` or
  `dv/` has changed; a change of the simulator or of the Makefile alone does not
  make it run the tests again.
- The random power-up test of the reorder buffer (`random_state`) most likely
  runs its four states from one start state. Verilator takes a model's reset
  values from the thread's context, which is fixed at the first model built, so
  the seeds of the later contexts are not used. This was found by reading the
  simulator's runtime and by a trial in the ATS testbench that was not kept; the
  reorder buffer's test itself was not run to confirm it.
- Write path: pieces are routed in translation order. Up to seven pieces can
  wait for a stalled upstream port, and a further translated piece for it holds
  the pieces behind it, also those bound for HBM. The count of seven was found
  by runs of the design (`write_hbm_reads_m_up_stalled` and its `_limit` test)
  and then written into the interface specification, which had stated four.
  The design before the port-wait fix passed with five host pieces and held the
  HBM pieces from seven, so the test keeps seven waiting.
  The reorder buffer reads both of its
  banks in every cycle in which it holds beats. The write
  path has no unit testbench of its own apart from its reorder buffer, so its
  mutants are run against top-level write tests. The throughput run peaked at
  47 reads outstanding of the 64 allowed.
- Write-path tests: source memory does not change during a test except by page
  moves.
- The formal proof of the reorder buffer treats its data RAMs as black boxes,
  so beat data is checked only in simulation, and two of its proofs rely on
  invariants that name internal signals.
- The ownership of the inbound router's staging slots (the held, owed and late
  flags of `vgd_inb_stage`) is proven at 64 slots with the RAM contents left free,
  so the miss timeout and the beat free lists are not proven. Its four proofs rest
  on each other's invariants one cycle earlier and stand only together. The order of
  cuts and commands is proven on the splitter's output block, not on the whole
  splitter. The proofs of blocks sized by the package use a copy of the package
  with small sizes (the outstanding-write counters at 32 tags, the least their
  done pick allows).
- `make soak` on commit d0f8bf9 (table above) failed ten runs, all in the
  read-only build, and each failed seed failed again when rerun alone. Six seeds
  of `backpressure_s_axi_b` (1000, 1005, 1006, 1013, 1035 and 1049) failed
  because the drive model reported a completion entry at its B response. With
  BREADY held low by the link in 80% of cycles, the bridge took the entry, ended
  the command and wrote its record before that B, which the interface
  specification allows (Completion). The drive model now also reports an entry
  when the bridge takes its last beat, and the scoreboard checks the record, the
  replay and the reuse of the tag against that, while data writes are still
  checked at their own B. Seeds 1000 and 1006 joined `tests.list`.
- Seeds 1003 and 1006 of `inv_latency_random` failed a check that allowed no
  staging timeout while every run of translation requests stayed inside the
  256-cycle staging limit. The interface specification bounds the answer only
  for a lone miss. In seed 1003 a write to page 0x7f00008cc000 of PASID 17 missed
  while a request for another page was outstanding and four invalidations were
  open, waited 83 cycles before its page was requested, and timed out. In seed 1006 writes to page
  0x7f1001436000 of PASID 23 waited across two runs of requests. The test now
  reports such timeouts instead of failing, and both seeds joined `tests.list`.
  Why the write in seed 1003 waited 83 cycles for its request cannot be seen at
  the ports and was not looked into further.
- `inv_latency_random` runs of requests for one page exceeded the bound of the
  interface specification (Translation) of two requests plus two per covering
  invalidation. On d0f8bf9, seed 1010 requested page 0x7f0001a18000 of PASID 17
  five times in a row, from cycle 48093 to 48477, with one covering invalidation
  open, where four are allowed. Every write to the page in that time came from
  one drive, so the rule for a completion whose set is all held does not apply.
  That run was not traced, and seed 1010 passes since the registered resets and
  the ATC's install that waits behind a probe of its set. Seed 1003 then failed
  the same check, with page 0x7f0004e7b000 of PASID 17 requested four times from
  cycle 54372 to 54628. A copy of the ATC with display statements showed the
  cause. The first request came from an inbound miss, and the second from an
  inbound miss whose SRAM reads came before the install of the first completion.
  A 4 KiB invalidation of every PASID had joined the running sweep in cycle
  54148, before both were sent. The lap reached the page's 64 KiB set two cycles
  after the second completion was taken and its 4 KiB set three cycles after the
  third, each time while the entry waited for its install, and each time it
  marked the entry invalidated, so the request was sent a third and a fourth
  time. Invalidation rule 3 of the specification allows neither, because the
  request was sent after the invalidation started. A done entry is now marked
  under the rule of an outstanding request, at most once and only if its request
  was sent before the invalidation started. Seed 1003 passes with no run of
  requests over 256 cycles, and the ATC unit test `sweep_done_entry` fails on the
  earlier rule. The pipeline protocol model follows the same rule and passes
  (`make model`). Its agent answers with the translation current at the
  completion, so it shows that a fill waiting when a sweep begins must be marked
  (without that mark it fails) but cannot show the mark of a fill whose request
  was sent before the sweep and answered during it.
- The re-send check of `inv_latency_random` counts an invalidation as covering a
  page when its range overlaps the page's 2 MiB region, or when its fields make
  it a sweep (a whole PASID, a global invalidation or a range above 4 KiB). A
  4 KiB range with `pasid_valid` 0 is swept as well, and invalidations that share
  a sweep cover their merged range (Invalidation rules, rule 3), so the check can
  count fewer covering invalidations than the specification does. For the run of
  seed 1003 above it counted none, where the specification counts one. The check
  was left as it is.
- `inv_reset_outstanding` seed 1007 failed on d0f8bf9 at the ATC's own checker,
  which reported an epoch advance into a busy epoch in cycle 2827. The checker
  asserted that the ATS engine never asks for an advance while the next epoch
  drains, but the engine asks whenever it has an open batch, and the epoch
  itself waits until the next epoch is idle (Invalidation rules, rule 7), which
  the formal proof epoch_advance covers. The checker now asserts that the epoch
  does not move while the next epoch drains, and seed 1007 passes.
- The soak's run on commit 24f4695 failed 49 of the 50 seeds of
  `inv_latency_random` on the re-send bound, which the ATC's later page-size and
  re-send changes fixed, and seed 1022 of `write_random`, which passes since
  and is in `tests_rw.list`.
- In the read-only build the splitter still elaborates its opcode compare for
  WRITE commands, which no READ uses.
- A data write that a drive sends after its command's completion entry is
  counted and lands if its AW is accepted before the bridge has checked the
  entry, and is refused with SLVERR after that. With nothing else queued a write
  whose AW comes 9 or more cycles after the entry's last beat is refused, and a
  sweep of 0 to 60 cycles, run once and not kept in the suite, found every
  earlier one accepted. Under load the check comes later. A counted write holds
  the record until its B, so it never lands after the record. A write that
  arrives after the tag has been placed for its next command is taken as a write
  of that command; this was read from the RTL and no test drives it. A control
  tag (1016 to 1023) can be given to the next command that fits it at once,
  while a main tag waits behind every other free main tag. The interface
  specification (Inbound access rules, Ordering) states the rule, and
  `data_after_cqe_refused` checks it in both builds.
- Writes forwarded to `m_mem` and `m_up` each take an AXI ID of their own, so
  two writes to the same bytes can reach memory in either order. In
  `same_address_writes_ordered` (read-only build, seeds 1110, 1201 and 1203)
  memory held the third of three writes in one of the six cases of a seed and
  port. The interface specification (Ordering) leaves the order free, and the
  test checks that each write lands exactly once.
- Requests of one ring reach the drives' SQs in the order their translations
  return, not in ring order. The interface specification (Ordering) states
  this, and `ring_order_one_drive` reports how many commands overtook an
  earlier request of their ring.
