interface vgd_ring_ctrl_if;
  import vgd_pkg::*;

  // register side
  logic                  doorbell_valid;
  logic [RING_W-1:0]     doorbell_ring;
  logic [RING_IDX_W-1:0] doorbell_tail;
  logic                  head_write_valid;
  logic [RING_W-1:0]     head_write_ring;
  logic [RING_IDX_W-1:0] head_write_value;
  logic                  halt_clear_valid;
  logic [RING_W-1:0]     halt_clear_ring;

  // ring state read back
  logic [RING_IDX_W-1:0] head        [NUM_RINGS];
  logic [RING_IDX_W-1:0] tail        [NUM_RINGS];
  logic                  halted      [NUM_RINGS];
  logic [7:0]            halt_cause  [NUM_RINGS];
  logic [CREDIT_W-1:0]   outstanding [NUM_RINGS];
  logic                  halt_event_valid;
  logic [RING_W-1:0]     halt_event_ring;

  modport regs(
      output doorbell_valid, doorbell_ring, doorbell_tail,
      output head_write_valid, head_write_ring, head_write_value,
      output halt_clear_valid, halt_clear_ring,
      input head, tail, halted, halt_cause, outstanding, halt_event_valid, halt_event_ring
  );
  modport ring(
      input doorbell_valid, doorbell_ring, doorbell_tail,
      input head_write_valid, head_write_ring, head_write_value,
      input halt_clear_valid, halt_clear_ring,
      output head, tail, halted, halt_cause, outstanding, halt_event_valid, halt_event_ring
  );
endinterface
