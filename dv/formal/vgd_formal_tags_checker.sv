module vgd_formal_tags_checker
  import vgd_pkg::*;
#(
    localparam int unsigned MAIN_TAGS = 32'(CONTROL_TAG_FIRST)
) (
    input logic clk,
    input logic rst_n,

    input logic             ready,
    input logic             free_valid,
    input logic             free_ready,
    input logic [TAG_W-1:0] free_tag,
    input logic             main_valid,
    input logic [TAG_W-1:0] main_tag,
    input logic [GEN_W-1:0] main_generation,
    input logic             control_valid,
    input logic [TAG_W-1:0] control_tag,
    input logic [GEN_W-1:0] control_generation,
    input logic             take_main,
    input logic             take_control,
    input logic             renew,
    input logic [TAG_W-1:0] renew_tag,

    input logic [NUM_TAGS-1:0] owned,
    input logic [   TAG_W-1:0] watched,
    input logic                watched_main,
    input logic [     TAG_W:0] ahead,
    input logic [     TAG_W:0] main_free,
    input logic [   GEN_W-1:0] next_generation
);
  // one commit per cycle, of an offered tag; only held tags are renewed and freed
  env_tags_take_main :
  assume property (@(posedge clk) disable iff (!rst_n) take_main |-> main_valid && !take_control && !renew);

  env_tags_take_control :
  assume property (@(posedge clk) disable iff (!rst_n) take_control |-> control_valid && !renew);

  env_tags_renew :
  assume property (@(posedge clk) disable iff (!rst_n) renew |-> owned[renew_tag]
      && !(free_valid && free_tag == renew_tag));

  env_tags_free :
  assume property (@(posedge clk) disable iff (!rst_n) free_valid |-> owned[free_tag]
      && (free_tag >= TAG_W'(MAIN_TAGS) || main_free != (TAG_W + 1)'(MAIN_TAGS)));

  // tag_ownership
  tag_ownership_main :
  assert property (@(posedge clk) disable iff (!rst_n) take_main && main_tag == watched
      |-> watched_main && !owned[watched] && ahead == '0 && main_generation == next_generation);

  tag_ownership_turn :
  assert property (@(posedge clk) disable iff (!rst_n) take_main && watched_main && !owned[watched]
      && ahead == '0 |-> main_tag == watched);

  tag_ownership_control :
  assert property (@(posedge clk) disable iff (!rst_n) take_control && control_tag == watched
      |-> !watched_main && !owned[watched] && control_generation == next_generation);

  tag_ownership_offer :
  assert property (@(posedge clk) disable iff (!rst_n) ready && !watched_main && !owned[watched]
      |-> control_valid && control_tag <= watched);

  logic unused_ready;
  assign unused_ready = free_ready;
endmodule
