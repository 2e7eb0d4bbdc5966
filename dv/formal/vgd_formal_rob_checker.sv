module vgd_formal_rob_checker
  import vgd_pkg::*;
#(
    parameter int unsigned BEATS = 8,
    localparam int unsigned INDEX_W = $clog2(BEATS),
    localparam int unsigned COUNT_W = $clog2(BEATS + 1),
    localparam int unsigned FILL_PORTS = 3,
    localparam int unsigned STALL_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic               alloc_valid,
    input logic               alloc_ready,
    input logic [INDEX_W-1:0] alloc_index,

    input logic [FILL_PORTS-1:0]              fill_valid,
    input logic [FILL_PORTS-1:0][INDEX_W-1:0] fill_index,

    input logic      beat_valid,
    input logic      beat_ready,
    input wrp_beat_t beat,
    input logic      empty,

    input logic [     BEATS-1:0]             filled,
    input logic [     BEATS-1:0][S_ID_W-1:0] model_id,
    input logic [     BEATS-1:0]             model_last,
    input logic [     BEATS-1:0]             model_refused,
    input logic [     BEATS-1:0][       1:0] model_resp,
    input logic [   INDEX_W-1:0]             model_tail,
    input logic [   INDEX_W-1:0]             model_head,
    input logic [   COUNT_W-1:0]             model_used,
    input logic                              alloc_fits,
    input logic [FILL_PORTS-1:0]             fill_allowed,
    input logic [   STALL_W-1:0]             stall_cycles
);
  localparam int unsigned STALL_LIMIT = 4;

  // fills of allocated beats only, once each, at different indexes
  for (genvar p = 0; p < FILL_PORTS; p++) begin : g_fill
    env_rob_fill_allowed :
    assume property (@(posedge clk) disable iff (!rst_n) fill_valid[p] |-> fill_allowed[p]);

    for (genvar q = p + 1; q < FILL_PORTS; q++) begin : g_pair
      env_rob_fill_distinct :
      assume property (@(posedge clk) disable iff (!rst_n) fill_valid[p] && fill_valid[q]
          |-> fill_index[p] != fill_index[q]);
    end
  end

  // rob_order
  rob_order_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (model_used == '0));

  rob_order_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid && alloc_ready
      |-> alloc_fits && alloc_index == model_tail);

  rob_order_head :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> model_used != '0
      && beat.id == model_id[model_head] && beat.last == model_last[model_head]
      && beat.refused == model_refused[model_head] && beat.resp == model_resp[model_head]);

  rob_order_hold :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ));

  // rob_fill
  rob_fill_before :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> filled[model_head]);

  // rob_progress
  rob_progress_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fits |-> alloc_ready);

  rob_progress_offer :
  assert property (@(posedge clk) disable iff (!rst_n) stall_cycles < STALL_W'(STALL_LIMIT));
endmodule
