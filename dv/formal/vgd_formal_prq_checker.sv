module vgd_formal_prq_checker #(
    parameter int unsigned ELAPSED_W = 34
) (
    input logic clk,
    input logic rst_n,

    input logic [31:0] prg_timeout,

    input logic                 watched_sent,
    input logic [ELAPSED_W-1:0] elapsed,
    input logic                 watched_waiting
);
  // PRG_TIMEOUT is held while groups are timed
  env_prq_timeout :
  assume property (@(posedge clk) disable iff (!rst_n) $stable(prg_timeout));

  // prq_bound
  prq_bound_sent :
  assert property (@(posedge clk) disable iff (!rst_n) watched_waiting |-> watched_sent);

  prq_bound_wait :
  assert property (@(posedge clk) disable iff (!rst_n) watched_waiting && prg_timeout != '0
      |-> elapsed <= ELAPSED_W'(prg_timeout) + ELAPSED_W'(64));
endmodule
