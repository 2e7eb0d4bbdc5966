interface vgd_sgl_if;
  import vgd_pkg::*;
  // splitter to walker, pulses taken in the cycle they are offered
  logic                    start_valid;
  sgl_start_t              start;
  logic                    segment_valid;
  sgl_segment_t            segment;
  logic                    take_valid;
  logic [SGL_SLOT_W-1:0]   take_slot;
  logic                    resume_valid;
  logic [SGL_SLOT_W-1:0]   resume_slot;
  logic                    finish_valid;
  logic [SGL_SLOT_W-1:0]   finish_slot;
  // walker to splitter: the element taken, in the cycle after its take
  logic                    elem_valid;
  sgl_elem_t               elem;
  // walker state from flops, showing every pulse of the cycle before
  logic [SGL_SLOTS-1:0]    slot_free;
  logic [NUM_DRIVES-1:0]   drive_full;
  logic [SGL_SLOTS-1:0]    elem_ready;
  modport splitter(
      output start_valid, start, segment_valid, segment, take_valid, take_slot,
      output resume_valid, resume_slot, finish_valid, finish_slot,
      input elem_valid, elem, slot_free, drive_full, elem_ready
  );
  modport walker(
      input start_valid, start, segment_valid, segment, take_valid, take_slot,
      input resume_valid, resume_slot, finish_valid, finish_slot,
      output elem_valid, elem, slot_free, drive_full, elem_ready
  );
  modport monitor(
      input start_valid, start, segment_valid, segment, take_valid, take_slot,
      input resume_valid, resume_slot, finish_valid, finish_slot,
      input elem_valid, elem, slot_free, drive_full, elem_ready
  );
endinterface
