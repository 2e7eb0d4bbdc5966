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
| syn/ | synthesis constraints and the file lists of both builds |
| tools/ | flow tool commands |

## Building and testing

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`,
`make elab`, `make formal`, `make mutants`, `make coverage` and `make test`. The tools are Verilator 5.052,
slang, a C++17 compiler and the flow tools named in the tool flow notes.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | the synthesis front end's check for latches, loops, undriven and multiply driven nets, on both builds |
| `make test` | unit testbenches, the reference-model self-test and the top-level tests of both builds, with assertions on |
| `make coverage` | line, branch and cover-point coverage of the RTL over the tests of `make test`, against 90% (test plan, section Cover points) |
| `make formal` | SymbiYosys proofs of `dv/formal`, described in the Formal proofs document |
| `make formal-sim` | the concurrent forms of the formal properties on the project's simulator (outside CI) |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its test |
| `make model` | the Murphi protocol models (outside CI; needs the Debian package rumur) |
| `make synth` | synthesis of both builds, flattened, at the slow corner (outside CI) |
| `make synth-units` | synthesis of the read-only build with each unit kept as a module (outside CI) |
| `make sim-top` | one top-level test on the project's simulator (outside CI) |

## Measured results

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| inbound throughput, warm ATC, eight drives, 256-byte writes | 28 GB/s with ready low under 1% of cycles | 28.14 GB/s, ready low 0.00% | `make test` (throughput_warm) |
| inbound throughput, one page in 16 cold, 800 ns translations | 24 GB/s | 28.14 GB/s | `make test` (throughput_cold) |
| inbound throughput, one page in 16 invalidated while in flight | none set | 28.14 GB/s, 39 commands replayed, REPLAY_LIMIT 15 | `make test` (throughput_invalidate) |
| write-path throughput, warm ATC, eight drives, 256-byte drive reads (read-write build) | none set | 39.71 GB/s | `make test` (write_throughput) |
| invalidation latency | 1,000 cycles plus drain | worst 762 cycles with 32 outstanding; 845 cycles under random WRITE and READ traffic (read-write build) | `make test` (inv_32_in_flight, write_random) |
| idle gating after 2,000 idle cycles | 95% of flop bits | 99.9% of 158,521 flop bits | `make test` (power_idle_gating) |
| wake to inbound accept | 16 cycles | 1 cycle worst | `make test` (power_wake) |
| clock at the slow corner, static timing before layout, flattened | 3,000 ps | read-only: worst -60 ps (ATC), -1 ps (splitter), every other unit met; read-write: -113 ps (ATC), -36 ps (splitter); the synthesis estimate with layout buffering meets the clock in both (+19 ps, +4 ps) | `make synth` |
| formal proofs | every property | 8 of 8 proved, unbounded | `make formal` |
| RTL line and branch coverage, both builds | 90% | line 99.6% (972 of 976 points), branch 99.7% (1,509 of 1,514); every cover point hit except six channel stalls and the wake from `ats_tcpl`, which are listed with a reason | `make coverage` |
| mutants killed or waived | every row | 42 of 42: 40 killed, 2 waived | `make mutants` |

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
- Under random invalidation a sweep marks a miss-table request stale once for
  each of its three sets that the lap visits, so a request sent during a lap can
  be sent again three times and its staged writes can time out
  (`inv_latency_random 40` still has 181 staging timeouts, all replayed).
- Invalidations are counted per epoch, not per page, so an invalidation waits
  for every write translated before its clear, on any page. With 3,000-cycle B
  latencies the worst invalidation of `inv_long_b_latency` took 17,974 cycles;
  the specification states this bound.
- An inbound waiter whose returned page is smaller than its size hint is answered
  HIT only when the page lies in place below the hint, otherwise NOT_PRESENT and
  its command replays, because the fill carries no page size. An inbound lookup
  whose hint is smaller than the cached page never hits the SRAM, so commands
  that cross a page boundary ask the agent once per new 4 KiB page.
- With `m_mem` stalled, the inbound port stops accepting once all 256 staging
  slots are held. The drives' bursts average under two beats, so about 460 of
  1,024 beats are in use (seen in `backpressure_m_mem`).
- Timing misses in the flattened `make synth` after two rounds of fixes: the
  ATC's path from a staged miss through the miss-table match and the matching
  entry's list tail into the waiter link RAM's write address (-113 ps
  read-write, -60 ps read-only), and the splitter's path from its context RAM
  into the cutter's block count (-36 ps read-write, -1 ps read-only). The
  synthesis estimate with layout buffering meets the clock in both builds.
- The idle gating test counts gated flop bits against the flop table of the
  read-only unit synthesis (`dv/tests/cases/flops.tsv`, 158,521 bits) in both
  builds, so the read-write figure leaves out the write path and its ATC
  micro-TLBs (about 30,000 more bits).
- Timing: figures move by up to about 300 ps between synthesis runs of
  unchanged RTL, so a path with little slack may miss in another run. Hold, the
  fast corner, placement, routing and the equivalence check were not run, and
  there is no layout target yet. That the read-only build is unchanged by the
  write path was checked by flop counts and timing only; an equivalence check of
  the ATC's read-only build did not decide within 1,318 s.
- The clock-gate enables and `qactive` come from flops, so a valid that finds
  the clock behind its port gated waits one cycle for ready. Because the enables
  follow the unit idles by a cycle, a clocked sender with a busy sender of its
  own keeps its receivers' gates open. In `power_random_traffic 309` no gate
  closed while requests were in flight, where the combinational enables before
  closed three gates for about 1% of the run. No inbound write met a closed clock
  in that test with either design, so the 16-cycle wake bound is measured on
  gated clocks by `power_wake` only. The elaboration check warns (SV-258) that
  the gate enables come from registers of the same edge, because it reads the
  clock-gate wrapper as a black box; the wrapper's latch holds the enable while
  the clock is high.
- `power_wake_translation` is listed as a known failure. It was written to
  reach the cover point of a wake from `ats_tcpl`, and no translation
  completion met a closed clock gate in its 14,410 cycles with hysteresis 4.
  A completion is due only while the ATC is busy with its request, and the
  relaying rule above then keeps every gate open, so the point is listed in
  `dv/coverage/known_shortfalls` as unreachable in this design. The interface
  specification requires only the ATC clock to run while a translation is
  outstanding.
- Staging holds 256 bursts, so one-beat bursts at full rate with every
  translation near 256 cycles would stall the link briefly.
- The Murphi message model is cut to one miss-table entry to run within five
  minutes; after the miss-table hand-over change its default run explored
  5,441,111 states in 203 s on a shared eight-core machine, and may exceed the
  limit on two cores. The pipeline model passed with 21,293 states.
- The elaboration check warns that some reads of arrays whose size is not a
  power of two can pass their end (message SV-276); the indexes are in range by
  construction, and no latch, loop, undriven or multiply driven net is reported.
- Mutants m24 (an idle read channel's AxUSER) and m37 (a two-bit count compared
  only for equality) are waived as equivalent, by reading the RTL; no equivalence
  proof was run.
- The scoreboard has no prediction for FETCH_ERROR and RECORD_ERROR halts; those
  tests check the halt and interrupt directly.
- `.ci/run` took 34 minutes on eight cores (lint, elaboration, eight proofs,
  42 mutants, the coverage run of every test and then `make test` of both
  builds, 607 tests), over the half hour it aims at. The coverage run repeats
  every test of `make test` on coverage builds.
- Write path: a piece waits for room on both read ports before its lookup, so a
  stalled upstream port also holds pieces bound for HBM; the reorder buffer
  reads both of its banks in every cycle in which it holds beats. The write
  path has no unit testbench of its own apart from its reorder buffer, so its
  mutants are run against top-level write tests. The throughput run peaked at
  47 reads outstanding of the 64 allowed.
- Write-path tests: blocks written to a drive are kept apart from what READ
  requests return, so a READ of just-written LBAs is not modelled, and source
  memory does not change during a test except by page moves.
- The formal proof of the reorder buffer treats its data RAMs as black boxes,
  so beat data is checked only in simulation, and two of its proofs rely on
  invariants that name internal signals.
- In the read-only build the splitter still elaborates its opcode compare for
  WRITE commands, which no READ uses.
