module vgd_formal_arbiter_checker #(
    parameter  int unsigned WIDTH   = 4,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1,
    localparam int unsigned WAIT_W  = $clog2(WIDTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [  WIDTH-1:0] request,
    input logic [  WIDTH-1:0] grant,
    input logic [INDEX_W-1:0] grant_index,
    input logic               grant_valid,

    input logic [WIDTH-1:0][WAIT_W-1:0] waited
);
  // arb_grant
  arb_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      grant
  ) && (grant & ~request) == '0 && grant_valid == (request != '0));

  arb_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index]);

  // arb_wait
  for (genvar r = 0; r < WIDTH; r++) begin : g_wait
    arb_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) waited[r] < WAIT_W'(WIDTH));
  end
endmodule
