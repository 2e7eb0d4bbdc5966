module vgd_formal_rid_checker
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             init_done,
    input logic             take_valid,
    input logic             take,
    input logic [RID_W-1:0] take_rid,
    input logic             give,
    input logic [RID_W-1:0] give_rid,
    input logic [  RID_W:0] free_count,

    input logic [NUM_RIDS-1:0] owned,
    input logic [   RID_W-1:0] watched,
    input logic [     RID_W:0] ahead,
    input logic [     RID_W:0] model_free
);
  // the ring takes only an offered rid and gives back only rids it holds
  env_rid_take :
  assume property (@(posedge clk) disable iff (!rst_n) take |-> take_valid);

  env_rid_give :
  assume property (@(posedge clk) disable iff (!rst_n) give |-> owned[give_rid]
      && model_free != (RID_W + 1)'(NUM_RIDS));

  // rid_ownership
  rid_ownership_take :
  assert property (@(posedge clk) disable iff (!rst_n) take && take_valid && take_rid == watched
      |-> !owned[watched] && ahead == '0);

  rid_ownership_turn :
  assert property (@(posedge clk) disable iff (!rst_n) take && take_valid && !owned[watched] && ahead == '0
      |-> take_rid == watched);

  rid_ownership_count :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> free_count == model_free);
endmodule
