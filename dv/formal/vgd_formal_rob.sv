module vgd_formal_rob
  import vgd_pkg::*;
#(
    parameter int unsigned BEATS = 8,
    localparam int unsigned INDEX_W = $clog2(BEATS),
    localparam int unsigned COUNT_W = $clog2(BEATS + 1),
    localparam int unsigned FILL_PORTS = 3,
    localparam int unsigned READ_BEATS = 4,
    localparam int unsigned STALL_W = 3
) (
    input logic clk,
    input logic rst_n,

    input  logic               alloc_valid,
    output logic               alloc_ready,
    input  logic [ S_ID_W-1:0] alloc_id,
    input  logic [        1:0] alloc_len,
    input  logic               alloc_refused,
    output logic [INDEX_W-1:0] alloc_index,

    input logic [FILL_PORTS-1:0]              fill_valid,
    input logic [FILL_PORTS-1:0][INDEX_W-1:0] fill_index,
    input logic [           1:0][ DATA_W-1:0] fill_data,
    input logic [FILL_PORTS-1:0][        1:0] fill_resp,

    output logic      beat_valid,
    input  logic      beat_ready,
    output wrp_beat_t beat,
    output logic      empty,

    // model of every beat, kept from the handshakes
    output logic [BEATS-1:0] allocated,
    output logic [BEATS-1:0] filled,
    output logic [BEATS-1:0][S_ID_W-1:0] model_id,
    output logic [BEATS-1:0] model_last,
    output logic [BEATS-1:0] model_refused,
    output logic [BEATS-1:0][1:0] model_resp,
    output logic [INDEX_W-1:0] model_tail,
    output logic [INDEX_W-1:0] model_head,
    output logic [COUNT_W-1:0] model_used,
    output logic alloc_fits,
    output logic [FILL_PORTS-1:0] fill_allowed,
    output logic [STALL_W-1:0] stall_cycles
);
  logic fill_valid_array[FILL_PORTS];
  logic [INDEX_W-1:0] fill_index_array[FILL_PORTS];
  logic [DATA_W-1:0] fill_data_array[2];
  logic [1:0] fill_resp_array[FILL_PORTS];
  logic alloc_fire;
  logic beat_fire;
  logic head_filled;

  for (genvar p = 0; p < FILL_PORTS; p++) begin : g_port
    assign fill_valid_array[p] = fill_valid[p];
    assign fill_index_array[p] = fill_index[p];
    assign fill_resp_array[p]  = fill_resp[p];
  end
  assign fill_data_array[0] = fill_data[0];
  assign fill_data_array[1] = fill_data[1];

  vgd_wrp_rob #(
      .BEATS(BEATS)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_id(alloc_id),
      .alloc_len(alloc_len),
      .alloc_refused(alloc_refused),
      .alloc_index(alloc_index),
      .fill_valid(fill_valid_array),
      .fill_index(fill_index_array),
      .fill_data(fill_data_array),
      .fill_resp(fill_resp_array),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat(beat),
      .empty(empty)
  );

  function automatic logic [INDEX_W-1:0] index_add(logic [INDEX_W-1:0] index, logic [2:0] step);
    logic [INDEX_W:0] sum;
    sum = {1'b0, index} + (INDEX_W + 1)'(step);
    if (sum >= (INDEX_W + 1)'(BEATS)) sum = sum - (INDEX_W + 1)'(BEATS);
    return sum[INDEX_W-1:0];
  endfunction

  assign alloc_fire = alloc_valid && alloc_ready;
  assign beat_fire = beat_valid && beat_ready;
  assign alloc_fits = ((COUNT_W + 1)'(model_used) + (COUNT_W + 1)'(alloc_len) + 1'b1)
      <= (COUNT_W + 1)'(BEATS);
  assign head_filled = filled[model_head];

  // a beat can be filled in the cycle it is allocated, but only once
  for (genvar p = 0; p < FILL_PORTS; p++) begin : g_allowed
    logic [INDEX_W-1:0] offset;
    logic [  INDEX_W:0] distance;
    assign distance = {1'b0, fill_index[p]} + (INDEX_W + 1)'(BEATS) - {1'b0, model_tail};
    assign offset = (distance >= (INDEX_W + 1)'(BEATS)) ? INDEX_W'(distance - (INDEX_W + 1)'(BEATS))
        : INDEX_W'(distance);
    assign fill_allowed[p] = !filled[fill_index[p]] && (allocated[fill_index[p]]
        || (alloc_fire && offset <= INDEX_W'(alloc_len)));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated <= '0;
      filled <= '0;
      model_tail <= '0;
      model_head <= '0;
      model_used <= '0;
      stall_cycles <= '0;
    end else begin
      if (beat_fire) begin
        allocated[model_head] <= 1'b0;
        filled[model_head] <= 1'b0;
        model_head <= index_add(model_head, 3'd1);
      end
      if (alloc_fire) begin
        for (int k = 0; k < READ_BEATS; k++) begin
          if (2'(k) <= alloc_len) begin
            allocated[index_add(model_tail, 3'(k))] <= 1'b1;
            model_id[index_add(model_tail, 3'(k))] <= alloc_id;
            model_last[index_add(model_tail, 3'(k))] <= (2'(k) == alloc_len);
            model_refused[index_add(model_tail, 3'(k))] <= alloc_refused;
          end
        end
        model_tail <= index_add(model_tail, {1'b0, alloc_len} + 3'd1);
      end
      for (int p = 0; p < FILL_PORTS; p++) begin
        if (fill_valid[p]) begin
          filled[fill_index[p]] <= 1'b1;
          model_resp[fill_index[p]] <= fill_resp[p];
        end
      end
      model_used <= model_used + (alloc_fire ? COUNT_W'(alloc_len) + 1'b1 : '0) - COUNT_W'(beat_fire);
      if (head_filled && model_used != '0 && !beat_valid) begin
        if (stall_cycles != '1) stall_cycles <= stall_cycles + 1'b1;
      end else begin
        stall_cycles <= '0;
      end
    end
  end

`ifdef FORMAL
  localparam int unsigned STALL_LIMIT = 4;

  logic started = 1'b0;
  logic last_hold = 1'b0;
  wrp_beat_t last_beat;

  always_ff @(posedge clk) begin
    started   <= 1'b1;
    last_hold <= rst_n && beat_valid && !beat_ready;
    last_beat <= beat;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // fills of allocated beats only, once each, at different indexes
  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < FILL_PORTS; p++) begin
        if (fill_valid[p]) assume (fill_allowed[p]);
        for (int q = p + 1; q < FILL_PORTS; q++) begin
          if (fill_valid[p] && fill_valid[q]) assume (fill_index[p] != fill_index[q]);
        end
      end
    end
  end

  // the design's state against the model, so that the proofs close by induction
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned FLIGHT_W = $clog2(OUT_DEPTH + 2);

  function automatic logic [INDEX_W-1:0] index_sub(logic [INDEX_W-1:0] index, logic [INDEX_W-1:0] base);
    logic [INDEX_W:0] difference;
    difference = {1'b0, index} + (INDEX_W + 1)'(BEATS) - {1'b0, base};
    if (difference >= (INDEX_W + 1)'(BEATS)) difference = difference - (INDEX_W + 1)'(BEATS);
    return difference[INDEX_W-1:0];
  endfunction

  function automatic logic [OUT_PTR_W-1:0] slot_add(logic [OUT_PTR_W-1:0] slot, logic [OUT_PTR_W-1:0] step);
    logic [OUT_PTR_W:0] sum;
    sum = {1'b0, slot} + {1'b0, step};
    if (sum >= (OUT_PTR_W + 1)'(OUT_DEPTH)) sum = sum - (OUT_PTR_W + 1)'(OUT_DEPTH);
    return sum[OUT_PTR_W-1:0];
  endfunction

  logic [FLIGHT_W-1:0] in_flight;
  logic [BEATS-1:0] pending;
  logic [1:0] head_stage;

  assign in_flight = FLIGHT_W'(u_rob.u_out.used) + FLIGHT_W'(u_rob.read_valid);

  always_comb begin
    pending = '0;
    for (int p = 0; p < FILL_PORTS; p++) begin
      if (u_rob.pending_valid[p]) pending[u_rob.pending_index[p]] = 1'b1;
    end
  end

  // cycles left until a filled head beat is offered, while the output fifo is empty
  always_comb begin
    if (u_rob.read_valid) head_stage = 2'd1;
    else if (u_rob.filled[model_head]) head_stage = 2'd2;
    else head_stage = 2'd3;
  end

  always_comb begin
    if (started && rst_n) begin
`ifdef ROB_INVARIANTS
      assert (u_rob.tail == model_tail);
      assert (u_rob.used == model_used);
      assert (model_used <= COUNT_W'(BEATS));
      assert (index_sub(
          model_tail, model_head
      ) == INDEX_W'(model_used) || (model_used == COUNT_W'(BEATS) && model_tail == model_head));
      for (int k = 0; k < READ_BEATS; k++) begin
        assert (u_rob.room[k] == ((COUNT_W + 1)'(model_used) + (COUNT_W + 1)'(k + 1)
            <= (COUNT_W + 1)'(BEATS)));
      end
      assert (in_flight <= FLIGHT_W'(OUT_DEPTH));
      assert ((COUNT_W + 1)'(in_flight) <= (COUNT_W + 1)'(model_used));
      assert (index_sub(u_rob.read_ptr, model_head) == INDEX_W'(in_flight));
      assert (u_rob.read_select == BEATS'(1) << u_rob.read_ptr);
      assert (u_rob.u_out.read_ptr < OUT_PTR_W'(OUT_DEPTH));
      assert (u_rob.u_out.write_ptr == slot_add(
          u_rob.u_out.read_ptr, OUT_PTR_W'(u_rob.u_out.used)
      ) || u_rob.u_out.used == OUT_PTR_W'(OUT_DEPTH));
      assert (u_rob.u_out.used != OUT_PTR_W'(OUT_DEPTH) || u_rob.u_out.write_ptr == u_rob.u_out.read_ptr);
      for (int e = 0; e < BEATS; e++) begin
        logic [INDEX_W:0] offset;
        offset = (INDEX_W + 1)'(index_sub(INDEX_W'(e), model_head));
        assert (allocated[e] == (offset < (INDEX_W + 1)'(model_used)));
        if (offset >= (INDEX_W + 1)'(model_used)) begin
          assert (!filled[e]);
          assert (!u_rob.filled[e]);
          assert (!pending[e]);
        end else if (offset < (INDEX_W + 1)'(in_flight)) begin
          assert (filled[e]);
          assert (!u_rob.filled[e]);
          assert (!pending[e]);
        end else begin
          assert ((u_rob.filled[e] || pending[e]) == filled[e]);
          assert (!(u_rob.filled[e] && pending[e]));
          assert (u_rob.id[e] == model_id[e]);
          assert (u_rob.last[e] == model_last[e]);
          assert (u_rob.refused[e] == model_refused[e]);
          if (u_rob.filled[e]) assert (u_rob.resp[e] == model_resp[e]);
        end
      end
      for (int p = 0; p < FILL_PORTS; p++) begin
        if (u_rob.pending_valid[p]) begin
          assert (u_rob.pending_resp[p] == model_resp[u_rob.pending_index[p]]);
          for (int q = p + 1; q < FILL_PORTS; q++) begin
            if (u_rob.pending_valid[q]) assert (u_rob.pending_index[p] != u_rob.pending_index[q]);
          end
        end
      end
      if (model_used != '0 && head_filled && !beat_valid) begin
        assert (u_rob.u_out.used == '0);
        assert ((STALL_W + 1)'(stall_cycles) + (STALL_W + 1)'(head_stage) <= (STALL_W + 1)'(STALL_LIMIT - 1));
      end
      for (int j = 0; j < OUT_DEPTH; j++) begin
        if (OUT_PTR_W'(j) < OUT_PTR_W'(u_rob.u_out.used) || u_rob.u_out.used == OUT_PTR_W'(OUT_DEPTH)) begin
          logic [OUT_PTR_W-1:0] slot;
          logic [INDEX_W-1:0] e;
          wrp_beat_t entry;
          slot = slot_add(u_rob.u_out.read_ptr, OUT_PTR_W'(j));
          e = index_add(model_head, 3'(j));
          entry = wrp_beat_t'(u_rob.u_out.storage[slot]);
          assert (entry.id == model_id[e]);
          assert (entry.last == model_last[e]);
          assert (entry.refused == model_refused[e]);
          assert (entry.resp == model_resp[e]);
        end
      end
      if (u_rob.read_valid) begin
        logic [INDEX_W-1:0] e;
        e = index_add(model_head, 3'(u_rob.u_out.used));
        assert (u_rob.read_id == model_id[e]);
        assert (u_rob.read_last == model_last[e]);
        assert (u_rob.read_refused == model_refused[e]);
        assert (u_rob.read_resp == model_resp[e]);
      end
`endif
    end
  end

  // beats leave in allocation order, each once, with the fields of its read and fill
  always_comb begin
    if (started && rst_n) begin
`ifdef PROP_ROB_ORDER
      assert (empty == (model_used == '0));
      if (alloc_fire) assert (alloc_fits && alloc_index == model_tail);
      if (beat_valid) begin
        assert (model_used != '0);
        assert (beat.id == model_id[model_head]);
        assert (beat.last == model_last[model_head]);
        assert (beat.refused == model_refused[model_head]);
        assert (beat.resp == model_resp[model_head]);
      end
      if (last_hold) begin
        assert (beat_valid);
        assert (beat.id == last_beat.id && beat.last == last_beat.last);
        assert (beat.refused == last_beat.refused && beat.resp == last_beat.resp);
      end
`endif
    end
  end

  // no beat leaves before its fill
  always_comb begin
    if (started && rst_n) begin
`ifdef PROP_ROB_FILL
      if (beat_valid) assert (head_filled);
`endif
    end
  end

  // a read that fits is accepted, and a filled head beat is offered within four cycles
  always_comb begin
    if (started && rst_n) begin
`ifdef PROP_ROB_PROGRESS
      if (alloc_fits) assert (alloc_ready);
      assert (stall_cycles < STALL_W'(STALL_LIMIT));
`endif
    end
  end
`endif
endmodule
