module vgd_handshake_checker #(
    parameter int unsigned WIDTH = 1,
    parameter string NAME = "channel"
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  // valid held until the transfer
  valid_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("%s: valid dropped before ready", NAME);

  // payload held while waiting
  payload_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(payload))
  else $error("%s: payload changed while valid and not ready", NAME);

  // no unknown control while out of reset
  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({valid, ready}))
  else $error("%s: valid or ready unknown", NAME);

  transfer_c :
  cover property (@(posedge clk) disable iff (!rst_n) valid && ready);

  stall_c :
  cover property (@(posedge clk) disable iff (!rst_n) valid && !ready ##1 valid && ready);

endmodule
