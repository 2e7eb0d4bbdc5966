module vgd_formal_cut
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     cut_push,
    input  cut_t     cut_data,
    output logic     cut_room,
    input  logic     command_push,
    input  logic     command_after_cut,
    input  command_t command_data,
    output logic     command_room,

    output logic     cut_valid,
    input  logic     cut_ready,
    output cut_t     cut_out,
    output logic     command_valid,
    input  logic     command_ready,
    output command_t command_out,

    // waiting flags of the queued commands, oldest first, and cuts taken ahead of their commands
    output logic [1:0] flags,
    output logic [1:0] queued,
    output logic [2:0] cuts_ahead
);
  localparam int unsigned QUEUE = 2;

  vgd_stream_if #(.T(cut_t)) cut ();
  vgd_stream_if #(.T(command_t)) command ();
  vgd_stream_if #(.T(logic [SLOT_W-1:0])) unpin ();
  vgd_stream_if #(.T(replay_end_t)) replay_end ();
  vgd_tag_if tag_write ();

  logic cut_taken;
  logic command_taken;
  logic unused_outputs;

  vgd_split_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .cut_push(cut_push),
      .cut_data(cut_data),
      .cut_room(cut_room),
      .command_push(command_push),
      .command_after_cut(command_after_cut),
      .command_data(command_data),
      .command_room(command_room),
      .entry_rid('0),
      .entry_va('0),
      .entry_pasid('0),
      .entry_page_size(PAGE_4K),
      .entry_slot('0),
      .unpin_push(1'b0),
      .unpin_slot('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .unpin_room(),
      .replay_end_push(1'b0),
      .replay_end_data('0),
      .replay_end_room(),
      .cut(cut),
      .command(command),
      .unpin(unpin),
      .replay_end(replay_end),
      .tag_write(tag_write),
      .busy()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cut_valid = cut.valid;
  assign cut.ready = cut_ready;
  assign cut_out = cut.data;
  assign command_valid = command.valid;
  assign command.ready = command_ready;
  assign command_out = command.data;
  assign unpin.ready = 1'b1;
  assign replay_end.ready = 1'b1;
  assign unused_outputs = ^{unpin.valid, unpin.data, replay_end.valid, replay_end.data, tag_write.valid,
      tag_write.data};

  assign cut_taken = cut_valid && cut_ready && cut_out.command;
  assign command_taken = command_valid && command_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flags <= '0;
      queued <= '0;
      cuts_ahead <= '0;
    end else begin
      logic [QUEUE:0] next_flags;
      logic [1:0] next_queued;
      next_flags = {1'b0, flags};
      next_queued = queued;
      if (command_taken) begin
        next_flags = next_flags >> 1;
        next_queued = next_queued - 1'b1;
      end
      if (command_push) begin
        next_flags[next_queued] = command_after_cut;
        next_queued = next_queued + 1'b1;
      end
      flags <= next_flags[QUEUE-1:0];
      queued <= next_queued;
      cuts_ahead <= cuts_ahead + 3'(cut_taken) - 3'(command_taken && flags[0]);
    end
  end

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // pushes only with room; a command with a cut is pushed in the cycle of its cut
  always_comb begin
    if (rst_n) begin
      if (cut_push) assume (cut_room);
      if (command_push) assume (command_room);
      assume ((cut_push && cut_data.command) == (command_push && command_after_cut));
    end
  end

  // a command whose cut exists is offered only after that cut was taken
  always_comb begin
    if (started && rst_n) begin
`ifdef PROP_CUT_ORDER
      if (command_valid) assert (queued != '0);
      if (command_valid && flags[0]) assert (cuts_ahead != '0);
      assert (cuts_ahead <= 3'(QUEUE));
`endif
    end
  end
`endif
endmodule
