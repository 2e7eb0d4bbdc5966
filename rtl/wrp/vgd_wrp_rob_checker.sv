module vgd_wrp_rob_checker
  import vgd_pkg::*;
#(
    parameter int unsigned BEATS = 128,
    localparam int unsigned INDEX_W = $clog2(BEATS)
) (
    input logic clk,
    input logic rst_n,

    input logic               alloc_valid,
    input logic               alloc_ready,
    input logic [ S_ID_W-1:0] alloc_id,
    input logic [        1:0] alloc_len,
    input logic               alloc_refused,
    input logic [INDEX_W-1:0] alloc_index,

    input logic               fill_valid[3],
    input logic [INDEX_W-1:0] fill_index[3],
    input logic [ DATA_W-1:0] fill_data [2],
    input logic [        1:0] fill_resp [3],

    input logic      beat_valid,
    input logic      beat_ready,
    input wrp_beat_t beat,
    input logic      empty,

    input logic out_push,
    input logic out_push_ready
);
  localparam int unsigned COUNT_W = $clog2(BEATS + 1);
  localparam int unsigned FILL_PORTS = 3;
  localparam int unsigned STALL_LIMIT = 4;

  function automatic logic [INDEX_W-1:0] index_add(logic [INDEX_W-1:0] index, int unsigned step);
    return INDEX_W'((int'(index) + step) % BEATS);
  endfunction

  // reference model of every beat
  logic allocated[BEATS];
  logic filled[BEATS];
  logic [S_ID_W-1:0] model_id[BEATS];
  logic model_last[BEATS];
  logic model_refused[BEATS];
  logic [1:0] model_resp[BEATS];
  logic [DATA_W-1:0] model_data[BEATS];
  logic [INDEX_W-1:0] model_tail;
  logic [INDEX_W-1:0] model_head;
  logic [COUNT_W-1:0] model_used;
  int unsigned stall_cycles;

  logic alloc_fire;
  logic beat_fire;
  logic alloc_fits;
  logic head_filled;
  logic [FILL_PORTS-1:0] fill_allocated;
  logic [FILL_PORTS-1:0] fill_again;

  assign alloc_fire = alloc_valid && alloc_ready;
  assign beat_fire = beat_valid && beat_ready;
  assign alloc_fits = (int'(model_used) + int'(alloc_len) + 1) <= BEATS;
  assign head_filled = filled[model_head];

  // a beat may be filled in the cycle it is allocated
  for (genvar p = 0; p < FILL_PORTS; p++) begin : g_fill_state
    int unsigned offset;
    assign offset = (int'(fill_index[p]) + BEATS - int'(model_tail)) % BEATS;
    assign fill_allocated[p] = allocated[fill_index[p]]
        || (alloc_fire && (offset <= int'(alloc_len)));
    assign fill_again[p] = filled[fill_index[p]];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < BEATS; e++) begin
        allocated[e] <= 1'b0;
        filled[e] <= 1'b0;
      end
      model_tail <= '0;
      model_head <= '0;
      model_used <= '0;
      stall_cycles <= 0;
    end else begin
      if (beat_fire) begin
        allocated[model_head] <= 1'b0;
        filled[model_head] <= 1'b0;
        model_head <= index_add(model_head, 1);
      end
      if (alloc_fire) begin
        for (int unsigned k = 0; k <= int'(alloc_len); k++) begin
          allocated[index_add(model_tail, k)] <= 1'b1;
          model_id[index_add(model_tail, k)] <= alloc_id;
          model_last[index_add(model_tail, k)] <= (k == int'(alloc_len));
          model_refused[index_add(model_tail, k)] <= alloc_refused;
        end
        model_tail <= index_add(model_tail, int'(alloc_len) + 1);
      end
      for (int unsigned p = 0; p < FILL_PORTS; p++) begin
        if (fill_valid[p]) begin
          filled[fill_index[p]] <= 1'b1;
          model_resp[fill_index[p]] <= fill_resp[p];
          model_data[fill_index[p]] <= (p < 2) ? fill_data[p[0]] : '0;
        end
      end
      model_used <= model_used + (alloc_fire ? COUNT_W'(alloc_len) + 1'b1 : '0)
          - COUNT_W'(beat_fire);
      stall_cycles <= (head_filled && model_used != '0 && !beat_valid) ? stall_cycles + 1 : 0;
    end
  end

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

  // no beat in reset; alloc_ready follows the free space even then, because the decoder
  // offers nothing until its unit leaves reset
  logic in_reset;
  initial in_reset = 1'b0;
  always @(posedge clk) in_reset <= !rst_n;

  assert property (@(posedge clk) in_reset |-> !beat_valid);

  // beat handshake
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$isunknown({beat_valid, empty}));

  // allocation within capacity, at the model tail, never refused with room
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) alloc_fire |-> alloc_fits);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) alloc_fire |-> alloc_index == model_tail);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) alloc_valid && alloc_fits |-> alloc_ready);

  // fills only of allocated beats, once each, at different indexes
  for (genvar p = 0; p < FILL_PORTS; p++) begin : g_fill
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill_valid[p] |-> fill_allocated[p]);
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill_valid[p] |-> !fill_again[p]);
    for (genvar q = p + 1; q < FILL_PORTS; q++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill_valid[p] && fill_valid[q] |-> fill_index[p] != fill_index[q]);
    end
  end

  // beats leave in allocation order with their fill
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_valid |-> model_used != '0 && head_filled);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_valid |-> beat.id == model_id[model_head]
      && beat.last == model_last[model_head] && beat.refused == model_refused[model_head]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_valid |-> beat.resp == model_resp[model_head]
      && beat.data == model_data[model_head]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) empty == (model_used == '0));

  // a filled head beat is offered within a few cycles
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stall_cycles < STALL_LIMIT);

  // output fifo
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_push |-> out_push_ready);

  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill_valid[0] && fill_valid[1] && fill_valid[2]);
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) alloc_valid && !alloc_ready);
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_valid && !beat_ready);
endmodule
