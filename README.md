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

The specification is [doc/interface.rst](doc/interface.rst). The flow tools and
their versions are described in [tools/README.rst](tools/README.rst).

## Layout

| Path | Contents |
|---|---|
| rtl/ | the RTL, one folder per unit; `rtl/vgd_ro.f` is the read-only build |
| dv/ | unit testbenches, the top-level environment, models and checkers |
| doc/ | specification, design review, unit documents, test plan |
| sw/vgd_regs.h | register header for the driver |
| syn/ | synthesis constraints |
| tools/ | flow tool commands |

## Building and testing

The test command is `make test`. CI runs `.ci/run`, which calls `make lint`,
`make elab` and `make test`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make elab` | the synthesis front end's check for latches, loops, undriven and multiply driven nets |
| `make test` | unit testbenches, the reference-model self-test and the top-level tests |
| `make model` | the Murphi protocol models (outside CI) |

## Measured results

No figure has been measured yet.

## Known issues

See the list below; each line gives the reason.
