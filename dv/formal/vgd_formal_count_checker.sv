module vgd_formal_count_checker
  import vgd_pkg::*;
#(
    parameter int unsigned DEC_SOURCES = 3,
    parameter int unsigned COUNT_W = OUTSTANDING_W
) (
    input logic clk,
    input logic rst_n,

    input logic             tag_write_valid,
    input logic [TAG_W-1:0] tag_write_tag,
    input logic             inc_valid,
    input logic [TAG_W-1:0] inc_tag,
    input logic             fence_arm_valid,
    input logic [TAG_W-1:0] fence_arm_tag,
    input logic             fence_done_valid,
    input logic [TAG_W-1:0] fence_done_tag,

    input logic [TAG_W-1:0] watched,
    input logic             live_model,
    input logic             fenced_model,
    input logic [COUNT_W:0] outstanding,
    input logic [      1:0] dec_waiting
);
  // a tag is written again only after its fence completed, writes are counted only for a live
  // command before its fence, and every B response belongs to a counted write
  env_count_write :
  assume property (@(posedge clk) disable iff (!rst_n) tag_write_valid && tag_write_tag == watched |-> !live_model);

  env_count_inc :
  assume property (@(posedge clk) disable iff (!rst_n) inc_valid && inc_tag == watched
      |-> live_model && !fenced_model && outstanding < (COUNT_W + 1)'((1 << COUNT_W) - 1));

  env_count_fence :
  assume property (@(posedge clk) disable iff (!rst_n) fence_arm_valid && fence_arm_tag == watched
      |-> live_model && !fenced_model);

  env_count_dec :
  assume property (@(posedge clk) disable iff (!rst_n) (COUNT_W + 1)'(dec_waiting) <= outstanding);

  // count_fence
  count_fence_done :
  assert property (@(posedge clk) disable iff (!rst_n) fence_done_valid && fence_done_tag == watched
      |-> live_model && fenced_model && outstanding == '0);
endmodule
