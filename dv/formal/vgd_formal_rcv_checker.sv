module vgd_formal_rcv_checker
  import vgd_pkg::*;
#(
    parameter int unsigned ELAPSED_W = 33,
    parameter int unsigned SLACK = 76
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_DRIVES-1:0]       drive_enable,
    input logic [NUM_DRIVES-1:0][ 3:0] drive_acl,
    input logic [NUM_DRIVES-1:0][31:0] drive_timeout,
    input logic                        command_valid,
    input logic                        command_ready,
    input command_t                    command_data,
    input logic [NUM_DRIVES-1:0]       contained,

    input logic [  TAG_W-1:0]   watched,
    input logic                 live_model,
    input logic                 watching,
    input logic                 clean,
    input logic [DRIVE_W-1:0]   watched_drive,
    input logic [ELAPSED_W-1:0] elapsed,
    input logic [       31:0]   watched_timeout,
    input logic                 found
);
  // the drive settings are held, and a tag is placed again only after it was freed
  env_rcv_settings :
  assume property (@(posedge clk) disable iff (!rst_n) $stable(drive_enable) && $stable(drive_acl)
      && $stable(drive_timeout));

  env_rcv_place :
  assume property (@(posedge clk) disable iff (!rst_n) command_valid && command_ready
      && command_data.tag == watched |-> !live_model);

  // rcv_window
  rcv_window_found :
  assert property (@(posedge clk) disable iff (!rst_n) found |-> watching);

  rcv_window_early :
  assert property (@(posedge clk) disable iff (!rst_n) found && clean |-> elapsed >= ELAPSED_W'(watched_timeout));

  rcv_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n) watching && clean && !contained[watched_drive]
      && watched_timeout != '0 |-> elapsed <= ELAPSED_W'(watched_timeout) + ELAPSED_W'(NUM_TAGS + SLACK));
endmodule
