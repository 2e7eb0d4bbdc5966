# Viborg-GDS

Viborg-GDS is a GPU direct-storage bridge. GPU kernels post read descriptors into
64 rings in accelerator memory, and the bridge turns them into NVMe commands for
up to eight drives with 1,024 commands in flight. Every destination is
translated through a 2,048-entry PCIe ATS translation cache, and the drives'
data lands in HBM or host memory through a 1,024-bit datapath, with no bounce
buffer and no host CPU in the I/O path. It is written in SystemVerilog for one
333 MHz clock on ASAP7.

This is release 1.1, which adds scatter-gather lists to release 1.0. Every unit
layout of both builds meets setup and hold at both corners (Measured results).
The VERSION register at offset 0x000c reads 0x00010001 (major 1, minor 1), and
`sw/vgd_regs.h` gives the same value as `VGD_VERSION_VALUE`. The block is specified in the Viborg-GDS interface
specification in `doc/`.

## Block diagram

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
  vgd_split ◄──► vgd_sgl: walk slots and list elements; segment lookups through vgd_atc,
                 segment reads on m_mem (HBM) or m_up (host)
```

## Features

- 64 request rings with weighted round-robin arbitration, per-ring credit limits
  and batched descriptor fetch. Every descriptor is validated.
- Requests are cut at the translation page, the 128 KiB virtual boundary and
  MDTS. A tag is freed when its own command is done, so requests of any size
  complete.
- Scatter-gather lists: a descriptor can give its buffer as an NVMe SGL (Data
  Block, Bit Bucket, Segment and Last Segment descriptors) in the request's own
  address space. A walker with 32 slots, at most four per drive, reads the list
  as far as the request's length, checks every list rule, and hands the
  splitter one element at a time, so commands are cut at Data Block ends and
  Bit Buckets skip blocks. Segment pages are translated with read permission,
  with page requests, and their reads count in the invalidation epochs. Drives
  can be given SGL data pointers in place of PRPs (FORMAT[24]).
- NVMe I/O and admin queues for eight drives in on-chip SRAM, exposed through a
  128 MiB aperture. PRP lists are synthesized when a drive reads them.
- PASID-tagged ATC of 2,048 entries (8-way; 4 KiB, 64 KiB and 2 MiB pages) with
  eight 16-entry micro-TLBs, a 32-entry miss table with merging, pins and epoch
  counting.
- ATS engine with 32 invalidations in flight (targeted probes, a shared set
  sweep and global clears). An invalidation completes after the writes under the
  old translations drain. Page-request groups have credits and a response
  timeout.
- Inbound write router with a three-stage hit pipeline, a 128 KiB staging buffer
  for writes awaiting translation, per-tag outstanding-write fences, and replay
  marking for a write that waits more than 256 cycles.
- Completion engine with phase tags, stale and duplicate CQE filtering,
  coalesced doorbells, status mapping, and a completion record written only
  after all of the request's data is acknowledged. A record whose page has
  been paged out is brought in by a page request. One interrupt per group of
  eight rings.
- Replay of commands whose data was discarded, that end with a retryable NVMe
  status or that timed out, up to the replay limit.
- Recovery: command timeouts, Aborts through the admin queue under the Abort
  Command Limit, and containment of a drive that stops responding.
- Power manager: per-unit clock gates closed after an idle hysteresis, an AMBA
  Q-channel with the ATC retained or flushed by policy, and an always-on slice
  that wakes the bridge for a doorbell, an inbound access or an invalidation.
- Write path (read-write build): drive reads of a WRITE command's data window are
  split into 128-byte pieces, translated with read permission, read from HBM or
  upstream, and returned in order through a reorder buffer. Source reads count in
  the invalidation epochs like writes.

## Builds

| Build | File list | Top parameter | Descriptors accepted |
|---|---|---|---|
| read-only | `rtl/vgd_ro.f` | `WRITE_PATH` 0 | READ, with or without a scatter-gather list |
| read-write | `rtl/vgd_rw.f` | `WRITE_PATH` 1 | READ and WRITE, with or without a scatter-gather list |

Both builds have the same ports and register map. The read-only build completes a
WRITE descriptor with status INVALID at validation.

## Repository

| Path | Contents |
|---|---|
| `rtl/` | the RTL, one folder per unit, and the file lists of both builds |
| `dv/` | unit testbenches, the top-level environment and tests, models, checkers, mutants, formal proofs and the protocol models |
| `doc/` | specification, design review, unit documents, test plan, formal proofs, protocol models, synthesis and layout |
| `sw/vgd_regs.h` | register header for the driver |
| `syn/` | synthesis constraints and file lists |
| `pnr/` | unit layout configuration, hooks and the results table script |
| `tools/` | the flow tools' make include and scripts; their versions and the step each tool runs are in the tool flow notes there |

## Building and testing

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`,
`make elab`, `make formal`, `make test`, `make coverage` and `make mutants`, and
prints the wall and CPU time of each. The tools are Verilator 5.052 with its
coverage tool, slang, SymbiYosys and Yosys with the Yices, Bitwuzla and ABC
solvers, EQY, Python 3, rsync, a C++17 compiler, ccache and the synthesis tool
of the elaboration check. `.ci/run` installs make, g++, python3, rsync and
ccache from Debian's packages when they are missing, and stops with the name of
any other tool that is not on the path. The flow tools, their versions and the
step each one runs are given in the tool flow notes in `tools/`.

`make test` builds every testbench with coverage counters and with assertions
on, so one run gives both the verdict and the coverage data, and `make coverage`
reports from that data. `JOBS` limits the parallel work (default: the number of
CPUs).

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | the synthesis front end's check for latches, loops, undriven and multiply driven nets, on both builds; a warning of a kind not accepted under Known issues fails it |
| `make test` | unit testbenches, the reference-model self-test and the top-level tests of both builds, with assertions on; it also measures the targets |
| `make coverage` | line, branch and cover-point coverage from the data of the last `make test`, against 90% |
| `make formal` | the SymbiYosys proofs of `dv/formal` |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv`, each against its test |
| `make soak` | the random top-level tests of `dv/tests/top/soak.list` over 50 new seeds each (outside CI) |
| `make model` | the Murphi protocol models (outside CI; needs the Debian package rumur) |
| `make formal-sim`, `make sim-top` | the formal properties as concurrent SVA, and one top-level test, on the project's simulator (outside CI) |
| `make synth`, `make synth-ro`, `make synth-rw`, `make synth-units` | synthesis of both builds, of one of them, or of the read-only build unit by unit, at the slow corner (outside CI) |
| `make gate-sim`, `make gate-reset` | one top-level test, and a reset from unknown values, on the read-only netlist, or on the read-write one with `GATE_BUILD=rw` (outside CI) |
| `make pnr`, `make pnr-unit`, `make pnr-report` | placement and routing of every unit of both builds at WC and BC, of one unit, and the results table (outside CI) |
| `make pnr-equivalence`, `make pnr-equivalence-unit` | the equivalence check of each routed unit netlist, or of one, against its RTL (outside CI) |

The block is laid out unit by unit from one configuration and one set of
constraints, because the whole design is far over 40,000 cells. Each unit's
ports are timed against virtual clocks that arrive with the clock tree's
insertion delay (Synthesis, section Layout).

## Measured results

The figures of `make test`, `make coverage`, `make formal`, `make mutants` and
`.ci/run` come from the CI run of commit ee22c21, whose RTL and tests are the
present ones, on a clean clone with an empty home folder, on eight CPUs of an
otherwise idle machine (`make test` 1,023 passed, 0 failed,
`power_wake_translation` a listed known failure; coverage line 99.8% (1,225 of
1,227) and branch 99.7% (1,819 of 1,824); `make formal` 24 of 24; `make
mutants` 62 rows passed; the six targets took 26.7 minutes). Later commits
change documents only. Rows below that give other CI figures
come from the run of 3d547aa. Figures of other targets name the commit they were measured on.
Where a figure was not measured again on the present RTL, the row gives an
earlier figure and its commit, or the release 1.0 figure (RTL of commit
d39aad5) as the record.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| inbound throughput, warm ATC, eight drives, 256-byte writes | 28 GB/s, inbound ready low on under 1% of cycles | 28.14 GB/s, WREADY low while WVALID high on 0.00% of cycles | `make test` (throughput_warm) |
| inbound throughput, one page in 16 cold, 800 ns translations | 24 GB/s | 28.14 GB/s, WREADY low on 0.26% | `make test` (throughput_cold) |
| inbound throughput, one page in 16 moved while in flight | none set | 28.14 GB/s, 39 commands replayed at REPLAY_LIMIT 15 | `make test` (throughput_invalidate) |
| write-path throughput, eight drives, 256-byte drive reads (read-write build) | none set | 39.63 GB/s | `make test` (write_throughput) |
| SGL READs, 4 KiB Data Blocks on separate pages, segments of 32 descriptors, eight drives, warm ATC | 28 GB/s, inbound ready low on under 1% of cycles, with PRP and with SGL data pointers to the drives | 28.14 GB/s with PRP and with SGL data pointers, WREADY low on 0.26% and 0.00% of cycles | `make test` (sgl_throughput_prp, sgl_throughput_sgl_pointers) |
| SGL traffic with drive 3 stalled | none set | the other seven drives at 23.02 GB/s, 20.38 GB/s without the stall | `make test` (sgl_stalled_drive) |
| invalidation latency | 1,000 cycles plus the drain of writes accepted under the old translation | every invalidation of every test within the bound; worst 568 cycles beyond the drain (inv_reset_outstanding); worst 768 cycles in all with 32 outstanding (inv_32_in_flight) | `make test` |
| idle gating after 2,000 idle cycles | 95% of flop bits of the build's `make synth` | RTL of 9020ac0 with the flop tables of its `make synth`: read-only 99.9% (187,083 of 187,280 bits), read-write 99.9% (217,869 of 218,083), every gate closed, the walker's included | `make test` (power_idle_gating, run alone by `dv/run_top.sh`) |
| wake to inbound accept | 16 cycles | 1 cycle at worst, at every wake port, gated and after a stop | `make test` (power_wake, power_wake_ports, power_wake_random) |
| clock in synthesis, slow corner, flattened | 3,000 ps with no negative slack | RTL of 9020ac0: read-only +67 ps (inbound router, write counters), read-write +5 ps (ATS engine, page-request groups), no latch | `make synth` |
| unit layouts of both builds at WC and BC, against port budgets that add up between units | every net routed, no router DRC violation, no negative setup or hold slack | present RTL of each unit (Synthesis, section Layout), budgets of 6ef74c6: 22 of 22 met, every net routed and no DRC violation, worst setup 4 ps at WC and worst hold 1 ps at BC; release RTL under the earlier constraints: 21 of 21 met | `make pnr-unit`, `make pnr-report` |
| routed unit netlists against their RTL | every unit equal | the same 22 layouts, each against the present RTL of its unit: 22 of 22 routed units equal whatever the RTL's unknown values hold | `make pnr-equivalence-unit` |
| synthesized read-only netlist | one top-level test passes | netlist of 9020ac0: `example_descriptor` seed 1 passed, 6,447 cycles, 394,713 checks | `make gate-sim` |
| reset of the read-only netlist from unknown values | every control output known and at its reset value from R4 | netlist of 9020ac0: passed, 30 of 30 outputs unknown before R0 and none unknown or off its reset value in the 39 cycles from R4 | `make gate-reset` |
| synthesized read-write netlist | one top-level test passes | netlist of 9020ac0: `write_example` seed 501 (a WRITE descriptor) passed, 8,871 cycles, 536 checks | `make gate-sim GATE_BUILD=rw` |
| reset of the read-write netlist from unknown values | every control output known and at its reset value from R4 | netlist of 9020ac0: passed, 30 of 30 outputs unknown before R0 and none unknown or off its reset value in the 39 cycles from R4 | `make gate-reset GATE_BUILD=rw` |
| RTL coverage, both builds | 90% of lines and branches, every cover point of the test plan | line 99.8% (1,225 of 1,227), branch 99.7% (1,819 of 1,824); every cover point of the test plan hit but four listed ones; the walker's six cover properties hit, but they are not among the test plan's points that `make coverage` judges (Known issues) | `make coverage` |
| formal proofs | every property | 24 of 24 passed: 22 proofs (the walker's slot ownership among them) and the walker's element order and length sums bounded, bmc to depth 29 and 31 | `make formal` |
| mutants | every row killed, or proved equivalent, at most two waived | 62 rows: 59 killed, 2 proved equivalent (m53, m62), 1 waived (m37); m45 left the table when its line left the write path's route stage | `make mutants` |
| protocol models | no invariant or deadlock failure | message model 1,368,144 states, with two miss-table entries and no replay 2,120,763 states, pipeline model 85,996 states, all pass; each earlier rule fails as expected | `make model` |
| soak, both builds | 50 new seeds of every random test, none failing | `sgl_random` on d25532c, seeds 1000 to 1049: 100 runs, none failed; the other tests on the release RTL: 1,600 runs, 2 failed on a testbench fault in the interrupt check at reset, since fixed; `atc_split_sweep_random` and fifteen tests of split pages, record pages and the containment release on 8935530 (RTL of 3d547aa), seeds 5000 to 5049: 1,350 runs, none failed; the six tests of parts waiting over a containment and six earlier containment tests on 6dab728, whose RTL differs from the present one only in the inbound router's staging flags, seeds 6000 to 6019: 480 runs, none failed; the sixteen tests of the soak list that run in the read-write build, in that build on 7dcd1de (registered read mark), seeds 7000 to 7007: 128 runs, none failed | `make soak` (`SOAK_LIST` naming the tests run) |
| CI, wall clock | 30 minutes on eight cores, under 120 on two | 26.7 minutes for the six targets on eight cores of an otherwise idle machine (`make test` 553 s, `make mutants` 742 s, `make formal` 269 s); not measured on two cores for this RTL (release RTL: 50.7 minutes) | `.ci/run` |

The flattened synthesis and the gate-level checks ran on 9020ac0, whose RTL is
the present RTL. Every unit layout ran on RTL equal to the present RTL of its
unit, the eight layouts of units changed since b09c4b4 on the commits that the
Synthesis document names and the others on b09c4b4, all with the port
budgets of 6ef74c6 (Synthesis, section Layout). The release soak ran on
the release 1.0 RTL (d39aad5 and cb03746), the protocol models on 8ce0f28, and
the soak of `sgl_random` on d25532c, and none of them was run again on the
present RTL. The throughput figures come from a 30,000-cycle window with 100 µs
drive latency, in which the link offers 28.14 GB/s. The test plan and the
Synthesis document give each run in full.

## Conditions of use

The bridge relies on the drives and the driver for the following, which the
interface specification states.

- A drive writes a command's data before its completion entry, as PCIe ordering
  of posted writes gives. Data written after the entry is refused once the entry
  has been checked, but the aperture address carries no generation, so a write
  that arrives after the tag has been placed for its next command is taken as a
  write of that command (Inbound access rules).
- A drive that writes the same bytes of a command twice writes the same data,
  because forwarded writes reach memory in any order (Ordering).
- The driver resets a contained drive before it enables the drive again, so that
  none of its old DMA reaches a reused tag (Containment).
- The Q-channel controller drives `qreqn` from a register clocked by `clk`,
  because the bridge samples it without a synchronizer (Q-channel and
  interrupts).

## Known issues

Each item gives the issue and its reason. The only test listed as a known
failure in the test lists is `power_wake_translation`.

Timing and layout:

- The inbound router's R channel leaves from a register slice, so every R beat
  on `s_axi` comes one cycle later than in release 1.0.
- The port budgets are derived from each unit's synthesized through paths, and
  each derivation synthesizes the units under the budgets before it. Derived
  on 750e4e9 under the previous budgets, they moved 101 port lines by up to
  158 ps, and they were not derived again under themselves, so they are not
  shown to be a fixed point of `make pnr-port-budgets`. The later changes add
  no through path, and the through paths of the changed units were checked
  against these budgets rather than derived again (Synthesis, section
  Results). The connections of `abort_mark` and `read_mark.ready` keep the
  boundaries of the inbound router's through path between them, which the
  registered read mark removed.
- The whole block was not laid out. The budgets require the reference
  registers of two units to be clocked within 60 ps and the wires between units
  to take at most 50 ps, which no run has measured. Hold at the block's inputs
  and the paths from `vgd_pwr` to the top's clock gates are checked by no
  layout (Synthesis, section Port constraints).
- The flattened builds meet the clock in synthesis by only 67 ps (read-only)
  and 5 ps (read-write) (`make synth` of 9020ac0), less than the spread
  between runs given below. The read-write path lies in the ATS engine, whose
  RTL is unchanged since the run of 8c6847f, in which it met by 53 ps.
  `make synth-units` was not run on the present RTL.
- Synthesis figures move by up to about 300 ps between runs of unchanged RTL,
  so a path with little slack can miss in another run.
- Hold at BC has 1 ps of margin on the read-write `vgd_up_port`, 2 ps on the
  read-only one, 3 ps on `vgd_rcv` and 4 ps on the read-only `vgd_pwr` and
  `vgd_sgl`, and setup at WC 4 ps on `vgd_wrp`, each unit laid out alone.
- `vgd_up_port`, `vgd_mem_port`, `vgd_regs` and `vgd_ring` are laid out at 10%,
  12%, 20% and 30% utilization, because their pins do not fit on the edge of a
  die at the default 40%. `vgd_inb` is laid out at 32%, because at 40% global
  routing overflowed beside its generation RAMs.
- The elaboration check accepts one kind of warning. The clock-gate enables
  come from registers of the same edge, which the check flags because it reads
  the clock-gate wrapper as a black box, whose latch holds the enable while the
  clock is high. No array read can pass its end: the splitter's twelve wait
  lists sit in 16 rows, and every other such read is guarded by its index's
  range.
- The equivalence check of every routed unit is strict: the netlist must agree
  with the RTL whatever its unknown values hold (Synthesis, section Checks).
  All 22 routed units of the present layouts passed it.
- Unit layout times `rst_n` from the clock tree on like a data input, because
  the constraints keep a false path from it for every stage before placement.
- The unrouted-net count of the layout checks counts nets without wires, so an
  open net with wires is caught only by the router's own routed check.
- That the read-only build is unchanged by the write path was checked by flop
  counts and timing only. An equivalence check of the read-only ATC did not
  decide within 1,318 s.
- The gate-level checks run without cell timing, and `make gate-sim` runs one
  test on each netlist without the power monitor (`example_descriptor` on the
  read-only one, the WRITE test `write_example` on the read-write one). Both
  checks passed on both netlists of commit b09c4b4.

Performance:

- Invalidations are counted per epoch, not per page, so an invalidation waits
  for every write translated before its clear, on any page. With 3,000-cycle B
  latencies the worst of `inv_long_b_latency` took 17,925 cycles, within the
  specified bound of 1,000 cycles plus that drain.
- `throughput_invalidate` runs with REPLAY_LIMIT 15, because its 267-cycle
  translations discard the first burst to each moved page, and seed 51 moves 13
  pages of one request.
- An inbound lookup that misses at its size hint reads the sets of the other two
  page sizes, three SRAM reads in all. A write-path lookup reads only its own
  size, so a source page cached at another size is requested again.
- Inbound misses merge only within their 4 KiB page, and a write whose lookup
  races the install of its page's completion requests the page again, as the
  specification allows (Translation).
- A completion without write permission replaces a cached entry of the same
  page and size that has it, so after a read-only lookup (a segment page, or a
  WRITE command's source page) whose request is answered after a write's request
  for the same page, the page's writes request it again. Found by reading the
  RTL and shown by a probe in a copy of the ATC unit testbench, and tested
  nowhere in the suite.
- An invalidation marks a completion that has been accepted but not yet
  installed by its 2 MiB region, so such a completion for a page outside the
  range is dropped, and its page is requested again by the next access that
  misses. For the re-request of a cleared held entry this can make the command's
  next write wait for the agent and be replayed. Found by reading the RTL, not
  tested.
- Staging holds 256 bursts. With `m_mem` stalled the inbound port stops once
  they are held, and one-beat bursts at full rate with translations near 256
  cycles would stall the link briefly.
- The clock-gate enables and `qactive` come from flops, so a valid that meets a
  closed gate waits a cycle for ready, and under traffic the gates rarely close.
  The wake bound is measured on closed gates by `power_wake` only.
- Write path: pieces are routed in translation order, so up to seven pieces
  waiting for a stalled `m_up` hold the pieces behind them, also those for HBM.
  The count of seven was found by runs of the design. The reorder buffer reads
  both banks in every cycle in which it holds beats.
- In the read-only build the splitter still elaborates its opcode compare for
  WRITE commands.
- A request with a scatter-gather list takes the next segment's page as soon as
  the walker presents it. If that page must come from the agent or from a page
  request, the request cuts none of its buffered Data Blocks until the
  translation returns, because one lookup per request is in flight. With a
  warm ATC, as in the SGL throughput target, this costs nothing.

- An ATC fill write waits a cycle while invalidation work of its own set is in
  its second stage, so a run of probes to one set can hold a fill back more
  than once. This was not measured.
- A pre-translation answered by the ATC's waiter walk takes its pin a few
  cycles after the install. A probe or sweep that clears the way in between
  does not see the pin, so the page is not requested again at once and the
  command's later writes request it themselves. This was found by reading the
  RTL and is not tested.
- The completion engine restarts a drive's CQ phase when the drive is enabled.
  A CQ write whose address was accepted before the drive's containment and
  whose data beats arrive only after the drive has been enabled again, more than
  1,000 cycles later, would be taken as a new entry. Found by reading the RTL,
  not tested.
- A disable shorter than the few cycles that the recovery unit's admin queue or
  the splitter's output take to drain can leave an Abort, a mailbox entry sent
  before the disable, or a command waiting for its cut credit to be placed in
  the restarted queues. Found by reading the RTL, not tested.
- SQ tail, admin SQ tail and CQ head doorbells for work placed or taken just
  before a containment are still written to the contained drive. Its fetches
  are refused, so nothing waits on them.

Verification:

- Of the tests of parts that wait over a containment, `contained_replay_wait`
  passes on the design before the repair too, because a pending replay keeps
  its tag and the release already waited for it. A request still queued
  between validation and the splitter when its drive is contained is tested in
  the splitter and ring testbenches only, not at the top level, and over two
  containments nowhere, which the design rules out. The checker property
  `a_cancelled_no_commit` shares that assumption. The ring testbench leaves
  unchecked the phase of a request whose validation cycle it cannot place
  before or after a change.
- The test's traffic of `power_idle_gating` holds no scatter-gather lists, so
  the walker's gate is seen closed only after a run in which the walker had no
  work.
- The walker's six cover properties are hit in the top-level and unit tests,
  and the test plan lists the walker's cases, but `make coverage` judges only
  the test plan's earlier cover points, so a walker case that stopped being
  reached would not fail it.
- Review case S1 (a late segment beat after a walk ends) is reached at the
  ports only through containment, because the walker reads a beat only after
  it has decoded the beat before. Its walker unit test `late_beats` ends walks
  at random points with reads outstanding.
- The memory model of the top-level tests attributes each segment read to one
  walk, so the tests never let two open walks share a 128-byte beat of list
  memory.
- `power_wake_translation` (seed 312) is a known failure. It waits for a
  translation completion offered alone while the ATC's clock gate is closed,
  which the specification rules out by keeping that clock running while a
  translation is outstanding (test plan, section Power).
- The tests of three recovery fixes (a slow event consumer, an abort meeting its
  command's fence, an entry after containment) pass on the design before the
  fixes too, because the ports cannot bring those cases about. The recovery and
  completion unit tests show them (test plan, section Known gaps).
- The re-send check of `inv_latency_random` sees the ports only. It can count
  fewer covering invalidations than the specification does, and it reports
  staging timeouts rather than failing them. Why a write of seed 1003 waited
  83 cycles for its translation request was not looked into.
- The invalidation bound is measured from the last B of any translated write,
  because the clear is not visible at the ports, so the check is weak under
  steady traffic.
- The write-path tests change source memory only by page moves. The write path
  has no unit testbench apart from its reorder buffer, whose random power-up
  test most likely runs its four states from one start state.
- Proofs: the reorder buffer's proof treats its data RAMs as black boxes. The
  staging ownership proofs run at 64 slots with the RAM contents free, leave the
  miss timeout and the beat free lists out, and stand only together. The order
  of cuts is proven on the splitter's output block. Proofs of blocks sized by
  the package use a copy with small sizes (Formal proofs document). The SGL
  walker's slot ownership is proven at two slots, but its element order and
  length sums are checked by bmc only, to 29 and 31 cycles from reset, with
  descriptors whose subtype, reserved and upper address bits are fixed.
- The Murphi message model runs with two miss-table entries in `make model` only
  without the replay. With the replay it passes with 6,027,877 states but takes
  333 s (`make model` with `MODEL_SIZES=MISSES=2` and no time limit), past the
  five-minute limit, so it is not part of the default target (Protocol models,
  section Results).
- The pipeline model gives each translation request one set, so the mark at the
  first of the three sets that a sweep reaches is argued in the ATC document, not
  model-checked (Protocol models, section Pipeline model).
- Mutant draws take no package lines, so a fault in a package function is
  caught only where a test was written for it, as `inv_clear_exact` and the
  ATC unit test `inv_range_sizes` were for the ATC's clear mask.
- The top-level tests of the clear range (`inv_clear_exact`,
  `inv_clear_shared_sweep`, `inv_clear_probe_neighbours`) cache at most eight
  translations at a time, because the set of a translation is not given at the
  ports, so each range has only a few pages checked beside it. A page inside a
  range is checked for at least one request, not for a number of requests, and
  no 64 KiB or 2 MiB translation is cached under a sweep's range. The chain case
  of `inv_clear_shared_sweep` cannot tell whether a sweep's range holds every
  invalidation since the sweep last had none or only the open ones, and it
  needs the first completion to come alone, which the specification does not
  require. Its two-range cases shared one sweep in every run, so its check that
  the pages between two ranges are all requested or none has seen only the
  first outcome.
- Mutant m37 is waived as equivalent by reading the RTL, and no equivalence
  proof was run for it.
- Mutant m69 is counted as killed because the ATC unit testbench crashed
  (segmentation fault) under it, not because a check failed.
- The unit testbenches of the completion engine, inbound router, recovery unit,
  register file, ring and splitter leave the unit's `idle` output unconnected,
  so a fault that changes only `idle` in those units is left to the top-level
  power tests.
- The proofs run against a limit of 280 s each (900 s for staging). On two
  CPUs shared with other builds, two reorder buffer proofs reached it in one
  run and passed alone in 75 s and 68 s.
- `make coverage` reuses the data of `make test` while no file under `rtl/` or
  `dv/` has changed, so a change of the simulator or the Makefile alone does not
  rerun the tests.
- A contained drive's bit clears at most 1,031 cycles after the later of its
  disable and its last command, 69 cycles inside the specified 1,100. The
  top-level release tests each take one disable time relative to the tag scan,
  and the idle case reads each bit once.
- A read mark of the write path compared in the cycle of a `tag_write` to its
  tag sets no replay bit, because the new command wins, but still pulses the
  inbound router's replay-mark count, so REPLAY_COUNT counts one mark that no
  command keeps. A probe of the router's unit testbench, not in the suite, shows
  it on the present RTL and on the RTL before the read mark was registered. No
  test of the suite covers it.
- The commands of a contained drive end only as fast as the completion engine
  takes their ends and writes their records, and the specification gives no
  bound on their end that holds for every memory latency (Containment). In a
  probe that is not in the suite (read-only build on the RTL of b5930be, the
  test memory's latencies, one request of 4 KiB per command, no data written),
  the records of one drive's 8 hung commands were written 591 to 613 cycles
  after the rise of its contained bit, of 32 commands up to 1,650 cycles after
  it, and of 127 up to 2,765, in three laps of the tag scan. No top-level test
  checks when these commands end.
- The split-page tests of the write path match each source read to any piece
  in flight with its virtual address, not to its own burst, so two pieces that
  swapped pages would be caught only by the data check. The defect they cover
  was seen only in rounds whose translations returned within 150 to 180
  cycles.
- The record page tests do not drive PRG_CREDITS 0 for a record page (the
  reference-model self-test does), an error completion after a granted
  response, or a page that is gone again after a successful response.
- `atc_split_sweep_random` reaches the fill into a cleared way by random
  invalidations (five of the 293 seeds searched fired the assertion on the
  earlier design, and two of them are listed), not by a directed sequence. The
  ATC unit test `sweep_pinned_fill` drives it directly.
