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
    input logic             qactive,
    input logic [UNITS-1:0] unit_enable,
    input logic             stopped,
    input logic             atc_flush,
    input logic             atc_flush_done,

    input logic [READIES-1:0] ready_in,
    input logic [READIES-1:0] ready_out,
    input logic [READIES-1:0] ready_gate
);
  // the registered reset and the reset register ahead of it start from random values, so a single
  // low sample at power-up can be followed by a high one; nothing is checked before two low
  // samples in a row
  logic reset_low;
  logic reset_seen;
  initial begin
    reset_low  = 1'b0;
    reset_seen = 1'b0;
  end
  always @(posedge clk) begin
    reset_low <= !rst_n;
    if (!rst_n && reset_low) reset_seen <= 1'b1;
  end

  // rst_n is the unit's registered reset, so every cycle after one of its edges is in reset, up to
  // and including the cycle after it rises
  logic reset_edge_seen;

  initial reset_edge_seen = 1'b0;

  always @(posedge clk) reset_edge_seen <= !rst_n;

  assert property (@(posedge clk) reset_edge_seen |-> &unit_enable && qactive)
  else $error("a clock gate is closed or qactive low after a reset edge");

  assert property (@(posedge clk) reset_edge_seen |-> qacceptn && !qdeny && !stopped && !atc_flush)
  else $error("q-channel outputs not at their reset values after a reset edge");

  assert property (@(posedge clk) reset_edge_seen |-> ready_out == '0)
  else $error("a ready output is high after a reset edge");

  // controller
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(qreqn) |-> $past(!qacceptn || qdeny))
  else $error("controller error: qreqn rose before qacceptn fell or qdeny rose");

  // handshake order
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(!qacceptn && qdeny))
  else $error("qacceptn and qdeny asserted together");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $fell(qacceptn) |-> $past(!qreqn))
  else $error("qacceptn fell outside a request");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(qacceptn) |-> $past(qreqn))
  else $error("qacceptn rose before qreqn");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(qdeny) |-> $past(!qreqn))
  else $error("qdeny rose outside a request");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $fell(qdeny) |-> $past(qreqn))
  else $error("qdeny fell before qreqn rose");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $fell(qacceptn) |-> $past(&unit_idle))
  else $error("stopped with a unit busy");

  // stopped state
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stopped == !qacceptn)
  else $error("stopped does not match qacceptn");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stopped |-> unit_enable == '0)
  else $error("a clock gate is open while stopped");

  // flush
  logic flush_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) flush_pending <= 1'b0;
    else if (atc_flush_done) flush_pending <= 1'b0;
    else if (atc_flush) flush_pending <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $fell(
      qacceptn
  ) |-> !$past(
      flush_pending
  ) || $past(
      atc_flush_done
  ))
  else $error("stopped before the ATC flush finished");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) atc_flush |=> !atc_flush)
  else $error("atc_flush longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) atc_flush |-> qacceptn && !qdeny && !$past(qreqn))
  else $error("atc_flush outside a request");

  // gates close only on units quiet in the cycle before, and a wake opens all of them
  logic [UNITS-1:0] relaying;

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    assign relaying[unit] = unit_enable[unit] && (unit_idle & FEEDS[unit]) != FEEDS[unit];

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !unit_enable[unit] && !stopped |-> $past(
        unit_idle[unit] && (unit_idle & FEEDS[unit]) == FEEDS[unit] && (relaying & FEEDS[unit]) == '0 &&
        !woken[unit]
    ))
    else $error("clock gate %0d closed after a busy, relaying or woken cycle", unit);
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) woken != '0 |=> stopped || unit_enable == '1)
  else $error("a wake valid did not open every gate in the next cycle");

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(rst_n) |-> qactive == $past(woken != '0 || unit_idle != '1))
  else $error("qactive does not follow the wakes and busy units of the cycle before");

  // gates closed by the hysteresis, and stops with the ATC kept or flushed
  logic [UNITS-1:0] enable_before;
  logic flushed;

  always_ff @(posedge clk) begin
    enable_before <= unit_enable;
    if (!rst_n || qreqn) flushed <= 1'b0;
    else if (atc_flush) flushed <= 1'b1;
  end

  gate_closed_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $past(rst_n) && $past(qreqn) && qreqn && !stopped && (enable_before & ~unit_enable) != '0);

  atc_retained_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) $fell(qacceptn) && !flushed);

  atc_flushed_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) $fell(qacceptn) && flushed);

  // input readies
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stopped |-> ready_out == '0)
  else $error("a ready output is high while stopped");

  assert property (@(posedge clk) (ready_out & ~ready_in) == '0)
  else $error("a ready output is high without the unit's ready");

  assert property (@(posedge clk) (ready_out & ~ready_gate) == '0)
  else $error("a ready output is high while the unit behind it is gated");
endmodule
