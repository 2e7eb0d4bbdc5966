# Findings from the reference model, agent and boundary checkers

Each case gives the stimulus, what the interface specification requires, and
what was seen. Questions about the specification that the models had to settle
come after the cases.

## Cases

### The read-only build does not elaborate

- Stimulus: `verilator --lint-only -Wall -F rtl/vgd_ro.f -f dv/checkers/checkers.f --top-module vgd_top`
  from the repository root.
- Expected: the read-only build elaborates with the checkers bound.
- Seen: `rtl/inb/vgd_inb.sv:76:3: Package/class for ':: reference' not found: 'vgd_inb_pkg'`.
  The file list has no such package. No test of this list has run against the
  design yet.

## Readings of the specification taken by the models

These are not failures. Each is a place where the specification leaves a choice
that a test depends on. The reference model takes the reading given, and a
different intent should be written into the specification.

| Topic | Reading taken |
| --- | --- |
| cpl_va misaligned and the descriptor also invalid | CPL_ALIGN halt wins, because no record can be written to a misaligned address |
| PASID used to translate the record of an INVALID descriptor | the ring's PASID, since the descriptor's own PASID may be the failing field |
| INVALID descriptor whose record page does not translate | RECORD_FAULT halt, no record, no interrupt; CPL_FAULT applies only to valid requests |
| MDTS cut | a length limit counted from the command's first byte, not an aligned boundary |
| interrupt after the record's B | the group bit within 16 cycles; the specification gives no bound |
| translation-completion acceptance | within 64 cycles; the specification says bounded without a figure |
| translation fault and drive error in one request | either status is accepted, because which failure the bridge observes first depends on timing |
| nvme_status of DRIVE_ERROR | the first failing completion in the drive's CQ order |
