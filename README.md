# Viborg-GDS

Viborg-GDS is a GPU direct-storage bridge. GPU kernels post read descriptors into
64 rings in accelerator memory; the bridge turns them into NVMe commands for up to
eight drives with 1,024 commands in flight, translates every destination through
a 2,048-entry PCIe ATS translation cache, and lands the drives' data in HBM or
host memory through a 1,024-bit datapath, with no bounce buffer and no host CPU
in the I/O path. It is written in SystemVerilog for one 333 MHz clock on ASAP7.

```
            AXI4-Lite                      doorbells, ring state
  driver ─────────────► vgd_regs ──────────────────────────┐
                          │ config                          ▼
                          │                 descriptors  vgd_ring ◄── m_mem (reads)
                          ▼                                 │ requests
                 ┌──── vgd_atc ◄──── pre-translation ── vgd_split ──► vgd_sub ──► SQ doorbells (m_up)
  ATS agent ◄───►│  ATC, micro-TLBs,                        │ tags       ▲ SQ / PRP reads
                 │  miss table, epochs                      ▼            │
                 └──── ▲ ─────────────────────────────── vgd_cpl ◄── CQEs, fences
                       │ inbound lookups                    │ records, CQ doorbells
  drives ──► s_axi ──► vgd_inb ──► staging ──► m_mem (HBM) / m_up (host)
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
- Inbound write router with a three-stage hit pipeline, a 128 KiB staging buffer
  and per-tag outstanding-write fences.
- Completion engine with phase tags, stale and duplicate CQE filtering, coalesced
  doorbells and completion records written after all data is acknowledged.

The block is specified in the Viborg-GDS interface specification in `doc/`. The
flow tools, their versions and the steps each one runs are described in the
tool flow notes in `tools/`.

## Layout

| Path | Contents |
|---|---|
| rtl/ | the RTL, one folder per unit; `rtl/vgd_ro.f` is the read-only build |
| dv/ | unit testbenches, the top-level environment, models, checkers, mutants and the protocol models |
| doc/ | specification, design review, unit documents, test plan, protocol models, synthesis |
| sw/vgd_regs.h | register header for the driver |
| syn/ | synthesis constraints and file list |
| tools/ | flow tool commands |

## Building and testing

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`,
`make elab`, `make mutants` and `make test`. The tools are Verilator 5.052,
slang, a C++17 compiler and the flow tools named in the tool flow notes.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make elab` | the synthesis front end's check for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, the reference-model self-test and the top-level tests, with assertions on |
| `make mutants` | the 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its test |
| `make model` | the Murphi protocol models (outside CI; needs the Debian package rumur) |
| `make synth`, `make synth-units` | synthesis of the read-only build at the slow corner (outside CI) |
| `make sim-top` | one top-level test on the project's simulator (outside CI) |

## Measured results

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| inbound throughput, warm ATC, eight drives, 256-byte writes | 28 GB/s with ready low under 1% of cycles | 28.14 GB/s, ready low 0.00% | `make test` (throughput_warm) |
| inbound throughput, one page in 16 cold, 800 ns translations | 24 GB/s | 28.14 GB/s | `make test` (throughput_cold) |
| clock at the slow corner, static timing before layout | 3,000 ps | worst slack -193 ps (ATC) | `make synth-units` |
| mutants killed or waived | 30 of 30 | 28 killed, 2 waived | `make mutants` |
| invalidation latency | 1,000 cycles plus drain | not measured, invalidation not built | |
| idle gating | 95% of flop bits | not measured, power manager not built | |
| wake to inbound accept | 16 cycles | not measured, power manager not built | |

The throughput figures come from a 30,000-cycle window with 100 us drive latency;
the link offered 84.5 bytes per cycle, all of which was absorbed. Synthesis
figures per unit are in the Synthesis document, section Results.

## Known issues

Each line names the issue and its reason. Tests marked known-failing in
`dv/tests/top/tests.list` are listed here too; there are none at present.

- Not yet built: the ATS and page-request engine (invalidations, epoch advance,
  page requests), replay, recovery (timeouts, Abort, containment), the power
  manager and Q-channel, and the write path with the read-write build. Their
  ports are held idle and the specification lists the rules they must follow.
- Timing: at the slow corner before layout, static timing misses 3,000 ps in the
  ATC (-193 ps), the completion engine (-121 ps), the inbound router (-45 ps) and
  the splitter (-32 ps), measured by `make synth-units`. Two rounds of pipelining
  removed the earlier misses of up to -1,866 ps; the remaining paths are named in
  the Synthesis document, section Failing paths. Hold, the fast corner,
  placement and routing have not been run, and there is no layout target yet.
- The staging timeout and a completion entry arriving while its data waits in
  staging cannot be forced at the top level, because pre-translation keeps every
  inbound translation cached; both are covered by the inbound router's unit tests.
- With `m_mem` refusing writes, the inbound port stops accepting after about
  4.7 KB instead of filling staging (seen in the top-level back-pressure tests,
  which still pass).
- The splitter pushes a command and its cut in the same cycle, and the completion
  engine assumes the cut arrives first. This holds unless the cut channel stalls
  for longer than a drive round trip.
- The ATC's re-requests after pinned entries are cleared can be overwritten by a
  second burst of clears, and a global invalidation makes none. Only later misses
  result.
- An inbound waiter whose returned page is smaller than its size hint gets a
  not-present answer, so its command is marked for replay.
- Staging holds 256 bursts, so one-beat bursts at full rate with every
  translation near 256 cycles would stall the link briefly.
- Admin completions whose CID is not the mailbox's (Abort completions) are
  counted as stale until recovery is built.
- The Murphi message model is cut to one miss-table entry to run within five
  minutes; its default run took 98 s on eight cores and may exceed the limit on
  two.
- The elaboration check warns that some reads of arrays whose size is not a
  power of two can pass their end (message SV-276); the indexes are in range by
  construction, and no latch, loop, undriven or multiply driven net is reported.
- `vgd_split.sv` (about 700 lines) and `vgd_atc.sv` (813 lines) are over the
  600-line guideline for one module.
- Mutants m17 (an ATC default that is never read) and m24 (an idle read channel's
  AxUSER) are waived as equivalent, by reading the RTL; no equivalence proof was
  run.
- The scoreboard has no prediction for FETCH_ERROR and RECORD_ERROR halts; those
  tests check the halt and interrupt directly.
- Coverage and formal proofs are not run yet; they join CI once every unit runs
  at the top level.
