module vgd_port_reset_checker #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] handshake
);
  // high in every cycle that follows an edge with the unit's reset low, which takes in the
  // cycle after the reset register rises, while running is still low
  logic in_reset;
  initial in_reset = 1'b0;
  always @(posedge clk) in_reset <= !rst_n;

  // nothing offered or accepted in reset
  assert property (@(posedge clk) in_reset |-> handshake == '0);
endmodule
