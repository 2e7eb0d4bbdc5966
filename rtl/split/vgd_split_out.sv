module vgd_split_out
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic cut_push,
    input  cut_t cut_data,
    output logic cut_room,

    input  logic     command_push,
    input  logic     command_after_cut,
    input  command_t command_data,
    output logic     command_room,

    input logic [  RID_W-1:0] entry_rid,
    input logic [       63:0] entry_va,
    input logic [PASID_W-1:0] entry_pasid,
    input page_size_e         entry_page_size,
    input logic [ SLOT_W-1:0] entry_slot,

    input  logic              unpin_push,
    input  logic [SLOT_W-1:0] unpin_slot,
    output logic              unpin_room,

    input  logic        replay_end_push,
    input  replay_end_t replay_end_data,
    output logic        replay_end_room,

    vgd_stream_if.source cut,
    vgd_stream_if.source command,
    vgd_stream_if.source unpin,
    vgd_stream_if.source replay_end,
    vgd_tag_if.writer    tag_write,

    output logic busy
);
  logic command_valid;
  logic command_waits;
  logic [1:0] cut_credit;
  logic cut_taken;
  logic command_taken;

  vgd_fifo #(
      .WIDTH($bits(cut_t)),
      .DEPTH(2)
  ) u_cut (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(cut_push),
      .push_ready(cut_room),
      .push_data(cut_data),
      .pop_valid(cut.valid),
      .pop_ready(cut.ready),
      .pop_data(cut.data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // a command that has a cut is offered only once the cut is taken, so the completion engine
  // counts it before any done event can arrive; replays have no cut
  vgd_fifo #(
      .WIDTH($bits(command_t) + 1),
      .DEPTH(2)
  ) u_command (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(command_push),
      .push_ready(command_room),
      .push_data({command_after_cut, command_data}),
      .pop_valid(command_valid),
      .pop_ready(command.ready && command.valid),
      .pop_data({command_waits, command.data}),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign command.valid = command_valid && (!command_waits || cut_credit != '0);
  assign cut_taken = cut.valid && cut.ready && cut.data.command;
  assign command_taken = command.valid && command.ready && command_waits;

  // cuts taken ahead of their commands, at most the two commands queued
  always_ff @(posedge clk) begin
    if (!rst_n) cut_credit <= '0;
    else cut_credit <= cut_credit + 2'(cut_taken) - 2'(command_taken);
  end

  // tag write, registered
  // it leaves in the cycle the command can first leave the command fifo, and sub holds a
  // command for two cycles before its queue write, so the tag is known before a drive sees it
  always_ff @(posedge clk) begin
    if (!rst_n) tag_write.valid <= 1'b0;
    else tag_write.valid <= command_push;
  end

  always_ff @(posedge clk) begin
    if (command_push) begin
      tag_write.data.tag <= command_data.tag;
      tag_write.data.entry.sgl <= command_data.sgl;
      tag_write.data.entry.rid <= entry_rid;
      tag_write.data.entry.drive <= command_data.drive;
      tag_write.data.entry.opcode <= command_data.opcode;
      tag_write.data.entry.va <= entry_va;
      tag_write.data.entry.length <= command_data.length;
      tag_write.data.entry.pasid <= entry_pasid;
      tag_write.data.entry.page_size <= entry_page_size;
      tag_write.data.entry.generation <= command_data.generation;
      tag_write.data.entry.slot <= entry_slot;
      tag_write.data.entry.pinned <= 1'b1;
    end
  end

  vgd_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(2)
  ) u_unpin (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(unpin_push),
      .push_ready(unpin_room),
      .push_data(unpin_slot),
      .pop_valid(unpin.valid),
      .pop_ready(unpin.ready),
      .pop_data(unpin.data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  vgd_fifo #(
      .WIDTH($bits(replay_end_t)),
      .DEPTH(2)
  ) u_replay_end (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(replay_end_push),
      .push_ready(replay_end_room),
      .push_data(replay_end_data),
      .pop_valid(replay_end.valid),
      .pop_ready(replay_end.ready),
      .pop_data(replay_end.data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign busy = command_valid || cut_credit != '0 || cut.valid || unpin.valid || replay_end.valid ||
      tag_write.valid;
endmodule
