module vgd_atc_pin
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              pin,
    input logic [SLOT_W-1:0] pin_slot,

    input  logic              unpin_split_valid,
    output logic              unpin_split_ready,
    input  logic [SLOT_W-1:0] unpin_split_slot,
    input  logic              unpin_cpl_valid,
    output logic              unpin_cpl_ready,
    input  logic [SLOT_W-1:0] unpin_cpl_slot,

    output logic                         init_done,
    output logic [ATC_SETS*ATC_WAYS-1:0] pinned,

    output logic             update_valid,
    output logic             update_increment,
    output logic [PIN_W-1:0] update_old,
    output logic             pin_queue_overflow,

    output logic busy
);
  localparam int unsigned SLOTS = ATC_SETS * ATC_WAYS;
  localparam int unsigned PIN_QUEUE_DEPTH = 32;
  localparam int unsigned UNPIN_QUEUE_DEPTH = 16;

  logic              active;
  logic [SLOT_W-1:0] init_slot;

  logic              pin_queue_valid;
  logic [SLOT_W-1:0] pin_queue_slot;
  logic              pin_queue_ready;
  logic              pin_push_ready;
  logic              split_queue_valid;
  logic [SLOT_W-1:0] split_queue_slot;
  logic              split_push_ready;
  logic              cpl_queue_valid;
  logic [SLOT_W-1:0] cpl_queue_slot;
  logic              cpl_push_ready;
  logic              prefer_cpl;

  logic              read_valid;
  logic              read_increment;
  logic [SLOT_W-1:0] read_slot;
  logic              pop_pin;
  logic              pop_split;
  logic              pop_cpl;

  logic              stage_valid;
  logic              stage_increment;
  logic [SLOT_W-1:0] stage_slot;
  logic [ PIN_W-1:0] ram_count;
  logic              last_valid;
  logic [SLOT_W-1:0] last_slot;
  logic [ PIN_W-1:0] last_count;
  logic [ PIN_W-1:0] old_count;
  logic [ PIN_W-1:0] new_count;

  logic              ram_write;
  logic [SLOT_W-1:0] ram_write_slot;
  logic [ PIN_W-1:0] ram_write_count;

  always_ff @(posedge clk) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  // operation queues
  vgd_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(PIN_QUEUE_DEPTH)
  ) u_pin_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(pin),
      .push_ready(pin_push_ready),
      .push_data(pin_slot),
      .pop_valid(pin_queue_valid),
      .pop_ready(pin_queue_ready),
      .pop_data(pin_queue_slot),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy not needed
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  vgd_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(UNPIN_QUEUE_DEPTH)
  ) u_split_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(unpin_split_valid && unpin_split_ready),
      .push_ready(split_push_ready),
      .push_data(unpin_split_slot),
      .pop_valid(split_queue_valid),
      .pop_ready(pop_split),
      .pop_data(split_queue_slot),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy not needed
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  vgd_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(UNPIN_QUEUE_DEPTH)
  ) u_cpl_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(unpin_cpl_valid && unpin_cpl_ready),
      .push_ready(cpl_push_ready),
      .push_data(unpin_cpl_slot),
      .pop_valid(cpl_queue_valid),
      .pop_ready(pop_cpl),
      .pop_data(cpl_queue_slot),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy not needed
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // both unpin streams are specified as always accepted, so ready drops only on a full queue
  assign unpin_split_ready = active && split_push_ready;
  assign unpin_cpl_ready = active && cpl_push_ready;
  assign pin_queue_overflow = pin && !pin_push_ready;

  // one update per cycle, pins first
  always_comb begin
    pop_pin   = 1'b0;
    pop_split = 1'b0;
    pop_cpl   = 1'b0;
    if (init_done) begin
      if (pin_queue_valid) pop_pin = 1'b1;
      else if (cpl_queue_valid && (prefer_cpl || !split_queue_valid)) pop_cpl = 1'b1;
      else if (split_queue_valid) pop_split = 1'b1;
    end
  end

  assign pin_queue_ready = pop_pin;
  assign read_valid = pop_pin || pop_split || pop_cpl;
  assign read_increment = pop_pin;
  assign read_slot = pop_pin ? pin_queue_slot : (pop_cpl ? cpl_queue_slot : split_queue_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) prefer_cpl <= 1'b0;
    else if (pop_cpl || pop_split) prefer_cpl <= pop_split;
  end

  // read-modify-write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      last_valid  <= 1'b0;
    end else begin
      stage_valid <= read_valid;
      last_valid  <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_increment <= read_increment;
    stage_slot <= read_slot;
    last_slot <= stage_slot;
    last_count <= new_count;
  end

  // the RAM returns the old count when the previous update writes the same slot in the read cycle
  assign old_count = (last_valid && (last_slot == stage_slot)) ? last_count : ram_count;
  assign new_count = stage_increment ? old_count + 1'b1 : old_count - 1'b1;

  // counts are cleared after reset, before any pin is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      init_slot <= '0;
    end else if (!init_done) begin
      init_slot <= init_slot + 1'b1;
      if (init_slot == SLOT_W'(SLOTS - 1)) init_done <= 1'b1;
    end
  end

  assign ram_write = !init_done || stage_valid;
  assign ram_write_slot = init_done ? stage_slot : init_slot;
  assign ram_write_count = init_done ? new_count : '0;

  vgd_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(PIN_W)
  ) u_counts (
      .clk(clk),
      .write(ram_write),
      .write_addr(ram_write_slot),
      .write_data(ram_write_count),
      .read(read_valid),
      .read_addr(read_slot),
      .read_data(ram_count)
  );

  // pinned summary, set at once by a pin so replacement never waits on the queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pinned <= '0;
    end else begin
      if (stage_valid) pinned[stage_slot] <= (new_count != '0);
      if (pin) pinned[pin_slot] <= 1'b1;
    end
  end

  assign update_valid = stage_valid;
  assign update_increment = stage_increment;
  assign update_old = old_count;

  assign busy = pin_queue_valid || split_queue_valid || cpl_queue_valid || read_valid || stage_valid;
endmodule
