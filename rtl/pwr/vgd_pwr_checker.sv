module vgd_pwr_checker #(
    parameter int unsigned UNITS = 10,
    parameter logic [UNITS-1:0][UNITS-1:0] FEEDS = '0,
    parameter int unsigned READIES = 13
) (
    input logic             clk,
    input logic             rst_n,
    input logic [UNITS-1:0] unit_idle,
    input logic [UNITS-1:0] woken,
    input logic             qreqn,
    input logic             qacceptn,
    input logic             qdeny,
    input logic [UNITS-1:0] unit_enable,
    input logic             stopped,
    input logic             atc_flush,
    input logic             atc_flush_done,

    input logic [READIES-1:0] ready_in,
    input logic [READIES-1:0] ready_out
);
  // reset opens every gate
  always_comb begin
    if (!rst_n)
      assert (&unit_enable)
      else $error("a clock gate is closed during reset");
  end

  // handshake order
  assert property (@(posedge clk) disable iff (!rst_n) !(!qacceptn && qdeny))
  else $error("qacceptn and qdeny asserted together");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(qacceptn) |-> $past(!qreqn) && !qreqn)
  else $error("qacceptn fell outside a request");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(qacceptn) |-> $past(qreqn))
  else $error("qacceptn rose before qreqn");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(qdeny) |-> $past(!qreqn))
  else $error("qdeny rose outside a request");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(qdeny) |-> $past(qreqn))
  else $error("qdeny fell before qreqn rose");

  assert property (@(posedge clk) disable iff (!rst_n) $fell(qacceptn) |-> $past(&unit_idle))
  else $error("stopped with a unit busy");

  // stopped state
  assert property (@(posedge clk) disable iff (!rst_n) stopped == !qacceptn)
  else $error("stopped does not match qacceptn");

  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> unit_enable == '0)
  else $error("a clock gate is open while stopped");

  // flush
  logic flush_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) flush_pending <= 1'b0;
    else if (atc_flush_done) flush_pending <= 1'b0;
    else if (atc_flush) flush_pending <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      qacceptn
  ) |-> !$past(
      flush_pending
  ) || $past(
      atc_flush_done
  ))
  else $error("stopped before the ATC flush finished");

  assert property (@(posedge clk) disable iff (!rst_n) atc_flush |=> !atc_flush)
  else $error("atc_flush longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) atc_flush |-> qacceptn && !qdeny && !qreqn)
  else $error("atc_flush outside a request");

  // gates close only on quiet units
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    assert property (@(posedge clk) disable iff (!rst_n)
        !unit_enable[unit] && !stopped |-> unit_idle[unit] && (unit_idle & FEEDS[unit]) == FEEDS[unit] && !woken[unit])
    else $error("clock gate %0d closed on a busy or woken unit", unit);
  end

  // input readies
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> ready_out == '0)
  else $error("a ready output is high while stopped");

  assert property (@(posedge clk) (ready_out & ~ready_in) == '0)
  else $error("a ready output is high without the unit's ready");
endmodule
