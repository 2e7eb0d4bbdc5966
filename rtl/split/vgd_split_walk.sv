module vgd_split_walk
  import vgd_pkg::*;
  import vgd_split_pkg::*;
(
    input logic clk,
    input logic rst_n,

    vgd_sgl_if.splitter walk,

    input logic [NUM_DRIVES-1:0] contained,
    input engine_e               state,

    // slot choice for the drive of the event
    input  logic [   DRIVE_W-1:0] choose_drive,
    output logic                  slot_available,
    output logic [SGL_SLOT_W-1:0] chosen_slot,
    output logic                  slot_open,
    output logic                  slot_freed,

    input logic                  start,
    input sgl_start_t            start_data,
    input logic [     RID_W-1:0] start_rid,
    input logic                  segment,
    input sgl_segment_t          segment_data,
    input logic                  take,
    input logic                  resume,
    input logic                  finish,
    input logic [SGL_SLOT_W-1:0] finish_slot,
    input logic [SGL_SLOT_W-1:0] event_slot,
    output logic                 event_ready,

    // requests parked on their slot until the next element is ready
    input  logic             park,
    input  logic             pick,
    output logic             pick_any,
    output logic [RID_W-1:0] pick_rid,

    output logic       elem_valid,
    output sgl_elem_t  elem,

    // position of the walk in the transfer, while the engine holds it
    input  logic                row_load,
    input  logic [        63:0] load_slba,
    input  logic [REMAIN_W-1:0] load_remaining,
    input  logic [         3:0] lba_shift,
    output logic [        63:0] row_slba,
    output logic [REMAIN_W-1:0] row_remaining,

    output logic busy
);
  logic [RID_W-1:0] slot_rid[SGL_SLOTS];
  logic [DRIVE_W-1:0] slot_drive[SGL_SLOTS];
  logic [SGL_SLOTS-1:0] parked;
  logic [SGL_SLOTS-1:0] wakeable;
  logic [SGL_SLOT_W-1:0] pick_slot;

  // lowest free slot
  // slot_free and drive_full are used a cycle late, to keep the walker's flops off the wake choice.
  // That is safe because the engine sends starts at least three cycles apart, so a start is in
  // these copies before the next slot is chosen
  logic [SGL_SLOTS-1:0] slot_free;
  logic [NUM_DRIVES-1:0] drive_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_free <= '0;
      drive_full <= '1;
    end else begin
      slot_free <= walk.slot_free;
      drive_full <= walk.drive_full;
    end
  end

  always_comb begin
    chosen_slot = '0;
    for (int i = SGL_SLOTS - 1; i >= 0; i--) begin
      if (slot_free[i]) chosen_slot = SGL_SLOT_W'(i);
    end
  end

  assign slot_open = slot_free != '0;
  assign slot_available = slot_open && !drive_full[choose_drive];
  assign event_ready = walk.elem_ready[event_slot];

  // a slot freed, or a drive below its cap again, is a chance for the slot list
  always_ff @(posedge clk) begin
    if (!rst_n) slot_freed <= 1'b0;
    else slot_freed <= (walk.slot_free & ~slot_free) != '0 || (drive_full & ~walk.drive_full) != '0;
  end

  // parked walks wake when their element is ready or their drive is contained
  // the wake set is registered to keep it off the engine's event choice. it can only be a cycle
  // late in gaining a slot, because a parked slot's elem_ready falls only on its own take
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wakeable <= '0;
    end else begin
      for (int i = 0; i < SGL_SLOTS; i++)
        wakeable[i] <= parked[i] && !(pick && pick_slot == SGL_SLOT_W'(i))
            && (walk.elem_ready[i] || contained[slot_drive[i]]);
    end
  end

  always_comb begin
    pick_slot = '0;
    for (int i = SGL_SLOTS - 1; i >= 0; i--) begin
      if (wakeable[i]) pick_slot = SGL_SLOT_W'(i);
    end
  end

  assign pick_any = wakeable != '0;
  assign pick_rid = slot_rid[pick_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parked <= '0;
    end else begin
      for (int i = 0; i < SGL_SLOTS; i++) begin
        if (park && event_slot == SGL_SLOT_W'(i)) parked[i] <= 1'b1;
        else if (pick && pick_slot == SGL_SLOT_W'(i)) parked[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      slot_rid[start_data.slot] <= start_rid;
      slot_drive[start_data.slot] <= start_data.drive;
    end
  end

  // pulses to the walker, registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk.start_valid <= 1'b0;
      walk.segment_valid <= 1'b0;
      walk.take_valid <= 1'b0;
      walk.resume_valid <= 1'b0;
      walk.finish_valid <= 1'b0;
    end else begin
      walk.start_valid <= start;
      walk.segment_valid <= segment;
      walk.take_valid <= take;
      walk.resume_valid <= resume;
      walk.finish_valid <= finish;
    end
  end

  always_ff @(posedge clk) begin
    if (start) walk.start <= start_data;
    if (segment) walk.segment <= segment_data;
    if (take) walk.take_slot <= event_slot;
    if (resume) walk.resume_slot <= event_slot;
    if (finish) walk.finish_slot <= finish_slot;
  end

  assign elem_valid = walk.elem_valid;
  assign elem = walk.elem;

  // Bit Buckets: blocks skipped, then the SLBA carry a cycle later as in the cutter
  logic [REMAIN_W-1:0] skip_bytes;
  logic [REMAIN_W-1:0] skip_blocks;
  logic [32:0] skip_low;

  always_ff @(posedge clk) begin
    if (row_load) begin
      row_slba <= load_slba;
      row_remaining <= load_remaining;
    end
    if (state == ENGINE_ELEMENT) begin
      skip_bytes <= REMAIN_W'(walk.elem.length);
      skip_blocks <= REMAIN_W'(walk.elem.length >> lba_shift);
    end
    if (state == ENGINE_BUCKET) begin
      skip_low <= 33'(row_slba[31:0]) + 33'(skip_blocks);
      row_remaining <= row_remaining - skip_bytes;
    end
    if (state == ENGINE_CARRY) row_slba <= {row_slba[63:32] + 32'(skip_low[32]), skip_low[31:0]};
  end

  assign busy = parked != '0 || walk.start_valid || walk.segment_valid || walk.take_valid || walk.resume_valid ||
      walk.finish_valid || walk.elem_valid;
endmodule
