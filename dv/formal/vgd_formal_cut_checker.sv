module vgd_formal_cut_checker
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic cut_push,
    input cut_t cut_data,
    input logic cut_room,
    input logic command_push,
    input logic command_after_cut,
    input logic command_room,
    input logic command_valid,

    input logic [1:0] flags,
    input logic [1:0] queued,
    input logic [2:0] cuts_ahead
);
  localparam int unsigned QUEUE = 2;

  // pushes only with room; a command with a cut is pushed in the cycle of its cut
  env_cut_room :
  assume property (@(posedge clk) disable iff (!rst_n) (cut_push |-> cut_room) and (command_push |-> command_room));

  env_cut_pair :
  assume property (@(posedge clk) disable iff (!rst_n)
      (cut_push && cut_data.command) == (command_push && command_after_cut));

  // cut_order
  cut_order_queued :
  assert property (@(posedge clk) disable iff (!rst_n) command_valid |-> queued != '0);

  cut_order_after :
  assert property (@(posedge clk) disable iff (!rst_n) command_valid && flags[0] |-> cuts_ahead != '0);

  cut_order_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cuts_ahead <= 3'(QUEUE));
endmodule
