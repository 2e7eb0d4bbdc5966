module vgd_inb_wheel
  import vgd_pkg::*;
  import vgd_inb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        push_valid,
    output logic        push_ready,
    input  stage_miss_t push,

    output logic          miss_valid,
    input  logic          miss_ready,
    output inbound_miss_t               miss,
    output logic                        fire,
    output logic         [STAGE_SLOT_W-1:0] fire_slot,

    output logic [     WHEEL_W-1:0] now,
    output logic                    due,
    output logic [     WHEEL_W-1:0] due_index,
    output logic [STAGE_SLOT_W-1:0] due_slot
);
  localparam int unsigned WHEEL_DEPTH = 1 << WHEEL_W;

  // misses wait here for the ATC
  stage_miss_t head;
  /* verilator lint_off UNUSEDSIGNAL */
  // watched by the checker only
  logic [$clog2(MISS_DEPTH+1)-1:0] miss_count;
  /* verilator lint_on UNUSEDSIGNAL */

  vgd_fifo #(
      .WIDTH($bits(stage_miss_t)),
      .DEPTH(MISS_DEPTH)
  ) u_miss (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data(push),
      .pop_valid(miss_valid),
      .pop_ready(miss_ready),
      .pop_data(head),
      .count(miss_count)
  );

  assign miss.ticket = TICKET_W'(head.slot);
  assign miss.stream = head.stream;
  assign miss.pasid = head.pasid;
  assign miss.vpn = head.vpn;
  assign miss.page_size = head.page_size;
  assign fire = miss_valid && miss_ready;
  assign fire_slot = head.slot;

  // timer wheel: the slot of the miss handshaked in cycle now is read back 257 cycles later
  logic [WHEEL_W-1:0] read_index;
  logic [WHEEL_DEPTH-1:0] wheel_valid;

  assign read_index = now - WHEEL_W'(STAGE_TIMEOUT);

  vgd_ram_1r1w #(
      .DEPTH(WHEEL_DEPTH),
      .WIDTH(STAGE_SLOT_W)
  ) u_wheel (
      .clk(clk),
      .write(fire),
      .write_addr(now),
      .write_data(head.slot),
      .read(1'b1),
      .read_addr(read_index),
      .read_data(due_slot)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      wheel_valid <= '0;
      due <= 1'b0;
    end else begin
      now <= now + 1'b1;
      due <= wheel_valid[read_index];
      wheel_valid[read_index] <= 1'b0;
      if (fire) wheel_valid[now] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    due_index <= read_index;
  end
endmodule
