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
                          │ config, mailbox                 ▼
                          │                 descriptors  vgd_ring ◄── m_mem (reads)
                          ▼                                 │ requests
  ATS agent ◄──► vgd_ats ──► vgd_atc ◄── pre-translation ── vgd_split ──► vgd_sub ──► SQ doorbells (m_up)
  invalidations,  epochs,    ATC, micro-TLBs,  page requests │ ▲ replays   ▲ SQ / PRP reads,
  page requests   groups     miss table, pins                ▼ │           │ Aborts
                               ▲ inbound lookups          vgd_cpl ◄── CQEs, fences
                               │                             │ ▲ records, CQ doorbells
  drives ──► s_axi ──────► vgd_inb ──► staging ──► m_mem (HBM) / m_up (host)
                               ▲                             │ ▼
                               └──── aborts, containment ── vgd_rcv  timeouts, Aborts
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
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its test |
| `make model` | the Murphi protocol models (outside CI; needs the Debian package rumur) |
| `make synth`, `make synth-units` | synthesis of the read-only build at the slow corner (outside CI) |
| `make sim-top` | one top-level test on the project's simulator (outside CI) |

## Measured results

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| inbound throughput, warm ATC, eight drives, 256-byte writes | 28 GB/s with ready low under 1% of cycles | THROUGHPUT_WARM | `make test` (throughput_warm) |
| inbound throughput, one page in 16 cold, 800 ns translations | 24 GB/s | THROUGHPUT_COLD | `make test` (throughput_cold) |
| inbound throughput, one page in 16 invalidated while in flight | none set | THROUGHPUT_INV | `make test` (throughput_invalidate) |
| invalidation latency | 1,000 cycles plus drain | INV_LATENCY | `make test` (inv_32_in_flight) |
| idle gating after 2,000 idle cycles | 95% of flop bits | IDLE_GATING | `make test` (IDLE_TEST) |
| wake to inbound accept | 16 cycles | WAKE | `make test` (WAKE_TEST) |
| clock at the slow corner, static timing before layout | 3,000 ps | SYNTH_SLACK | `make synth-units` |
| mutants killed or waived | every row | MUTANTS | `make mutants` |

The throughput figures come from a 30,000-cycle window with 100 us drive latency;
the link offered 84.5 bytes per cycle. Synthesis figures per unit are in the
Synthesis document, section Results.

## Known issues

Each line names the issue and its reason. Tests marked known-failing in
`dv/tests/top/tests.list` are listed here too.

KNOWN_ISSUES
