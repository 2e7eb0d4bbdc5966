module vgd_wrp_checker
  import vgd_pkg::*;
  import vgd_wrp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      read_valid,
    input logic      read_ready,
    input wrp_read_t read,

    input logic      beat_valid,
    input logic      beat_ready,
    input wrp_beat_t beat,

    input logic mark_valid,
    input logic mark_ready,
    input cid_t mark,

    input logic                       lookup_valid,
    input logic                       lookup_hit,
    input logic         [EPOCH_W-1:0] lookup_epoch,
    input logic                       miss_valid,
    input logic                       miss_ready,
    input read_miss_t                 miss,
    input logic                       answer_valid,
    input read_answer_t               answer,

    input logic               release_mem_valid,
    input logic               release_mem_ready,
    input logic [EPOCH_W-1:0] release_mem_epoch,
    input logic               release_up_valid,
    input logic               release_up_ready,
    input logic [EPOCH_W-1:0] release_up_epoch,

    input logic                   mem_ar_valid,
    input logic                   mem_ar_ready,
    input logic [CLIENT_ID_W-1:0] mem_ar_id,
    input logic [     ADDR_W-1:0] mem_ar_addr,
    input logic [      LEN_W-1:0] mem_ar_len,
    input logic [     SIZE_W-1:0] mem_ar_size,
    input logic                   mem_r_valid,
    input logic [CLIENT_ID_W-1:0] mem_r_id,
    input logic                   up_ar_valid,
    input logic                   up_ar_ready,
    input logic [CLIENT_ID_W-1:0] up_ar_id,
    input logic [     ADDR_W-1:0] up_ar_addr,
    input logic [      LEN_W-1:0] up_ar_len,
    input logic [     SIZE_W-1:0] up_ar_size,
    input logic [  UP_USER_W-1:0] up_ar_user,
    input logic                   up_r_valid,
    input logic [CLIENT_ID_W-1:0] up_r_id,

    input logic                   alloc_valid,
    input logic                   alloc_ready,
    input logic [     S_ID_W-1:0] alloc_id,
    input logic [            1:0] alloc_len,
    input logic                   alloc_refused,
    input logic [ROB_INDEX_W-1:0] alloc_index,
    input logic                   fill_valid   [3],
    input logic [ROB_INDEX_W-1:0] fill_index   [3],

    input logic mem_push_valid,
    input logic mem_push_ready,
    input logic up_push_valid,
    input logic up_push_ready,
    input logic miss_push_valid,
    input logic miss_push_ready,

    input logic idle
);
  localparam int unsigned READS = ROB_BEATS;
  localparam int unsigned READ_W = $clog2(READS);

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

  // quiet in every cycle after an edge with the registered reset low, up to the edge at
  // which running rises
  logic in_reset;
  initial in_reset = 1'b0;
  always @(posedge clk) in_reset <= !rst_n;

  assert property (@(posedge clk) in_reset |-> !read_ready && !beat_valid && !mark_valid
      && !lookup_valid && !miss_valid && !release_mem_valid && !release_up_valid && !mem_ar_valid
      && !up_ar_valid);

  // both sides hold their offer
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_valid && !read_ready |=> read_valid && $stable(
      read
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mark_valid && !mark_ready |=> mark_valid && $stable(
      mark
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) miss_valid && !miss_ready |=> miss_valid && $stable(
      miss
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      release_mem_valid && !release_mem_ready |=> release_mem_valid && $stable(
      release_mem_epoch
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      release_up_valid && !release_up_ready |=> release_up_valid && $stable(
      release_up_epoch
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_ar_valid && !mem_ar_ready |=> mem_ar_valid && $stable(
      {mem_ar_id, mem_ar_addr, mem_ar_len, mem_ar_size}
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) up_ar_valid && !up_ar_ready |=> up_ar_valid && $stable(
      {up_ar_id, up_ar_addr, up_ar_len, up_ar_size, up_ar_user}
  ));

  // one-beat reads of 128 bytes, translated upstream
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_ar_valid |-> mem_ar_len == '0 && mem_ar_size == SIZE_W'(BEAT_SHIFT) && mem_ar_addr[BEAT_SHIFT-1:0] == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      up_ar_valid |-> up_ar_len == '0 && up_ar_size == SIZE_W'(BEAT_SHIFT) && up_ar_addr[BEAT_SHIFT-1:0] == '0
      && up_ar_user == AT_TRANSLATED);

  // internal queues never refuse a push
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mem_push_valid |-> mem_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) up_push_valid |-> up_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) miss_push_valid |-> miss_push_ready);

  // miss ids unique until answered
  logic [MISS_IDS-1:0] miss_open;
  always_ff @(posedge clk) begin
    if (!rst_n) miss_open <= '0;
    else begin
      if (answer_valid) miss_open[answer.id] <= 1'b0;
      if (miss_valid && miss_ready) miss_open[miss.id] <= 1'b1;
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) miss_valid && miss_ready |-> !miss_open[miss.id]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) answer_valid |-> miss_open[answer.id]);

  // read ids unique per port until R
  logic [PORT_IDS-1:0] mem_open;
  logic [PORT_IDS-1:0] up_open;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_open <= '0;
      up_open  <= '0;
    end else begin
      if (mem_r_valid) mem_open[mem_r_id] <= 1'b0;
      if (mem_ar_valid && mem_ar_ready) mem_open[mem_ar_id] <= 1'b1;
      if (up_r_valid) up_open[up_r_id] <= 1'b0;
      if (up_ar_valid && up_ar_ready) up_open[up_ar_id] <= 1'b1;
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mem_ar_valid && mem_ar_ready |-> !mem_open[mem_ar_id]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) up_ar_valid && up_ar_ready |-> !up_open[up_ar_id]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mem_r_valid |-> mem_open[mem_r_id]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) up_r_valid |-> up_open[up_r_id]);

  // each allocated beat is filled exactly once
  logic [ROB_BEATS-1:0] unfilled;
  logic [ROB_BEATS-1:0] alloc_mask;
  logic [ROB_BEATS-1:0] fill_mask;

  always_comb begin
    alloc_mask = '0;
    fill_mask  = '0;
    if (alloc_valid && alloc_ready) begin
      for (int k = 0; k < 4; k++) begin
        if (k <= int'(alloc_len)) alloc_mask[ROB_INDEX_W'(alloc_index+ROB_INDEX_W'(k))] = 1'b1;
      end
    end
    for (int p = 0; p < 3; p++) begin
      if (fill_valid[p]) fill_mask[fill_index[p]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) unfilled <= '0;
    else unfilled <= (unfilled & ~fill_mask) | alloc_mask;
  end

  for (genvar p = 0; p < 3; p++) begin : g_fill
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill_valid[p] |-> unfilled[fill_index[p]]);
    for (genvar q = p + 1; q < 3; q++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          fill_valid[p] && fill_valid[q] |-> fill_index[p] != fill_index[q]);
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (alloc_mask & unfilled) == '0);

  // beats leave in read order, with last and refused as allocated
  logic [S_ID_W-1:0] order_id[READS];
  logic [1:0] order_len[READS];
  logic order_refused[READS];
  logic [READ_W-1:0] order_head;
  logic [READ_W-1:0] order_tail;
  logic [READ_W:0] order_count;
  logic [1:0] beat_number;

  always_ff @(posedge clk) begin
    if (alloc_valid && alloc_ready) begin
      order_id[order_tail] <= alloc_id;
      order_len[order_tail] <= alloc_len;
      order_refused[order_tail] <= alloc_refused;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head  <= '0;
      order_tail  <= '0;
      order_count <= '0;
      beat_number <= '0;
    end else begin
      if (alloc_valid && alloc_ready) order_tail <= order_tail + 1'b1;
      if (beat_valid && beat_ready) begin
        if (beat.last) begin
          order_head  <= order_head + 1'b1;
          beat_number <= '0;
        end else begin
          beat_number <= beat_number + 1'b1;
        end
      end
      order_count <= order_count + (READ_W + 1)'(alloc_valid && alloc_ready)
          - (READ_W + 1)'(beat_valid && beat_ready && beat.last);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_valid |-> order_count != '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_valid |-> beat.id == order_id[order_head]
      && beat.last == (beat_number == order_len[order_head]) && beat.refused == order_refused[order_head]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_valid && beat.refused |-> beat.resp == RESP_SLVERR
      && beat.data == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_valid && beat.resp != RESP_OKAY |-> beat.data == '0);

  // every counted piece released exactly once, in its epoch
  int counted[NUM_EPOCHS];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_EPOCHS; e++) counted[e] <= 0;
    end else begin
      for (int e = 0; e < NUM_EPOCHS; e++) begin
        counted[e] <= counted[e] + int'(lookup_valid && lookup_hit && lookup_epoch == EPOCH_W'(e))
            + int'(answer_valid && answer.result == XLATE_HIT && answer.epoch == EPOCH_W'(e))
            - int'(release_mem_valid && release_mem_ready && release_mem_epoch == EPOCH_W'(e))
            - int'(release_up_valid && release_up_ready && release_up_epoch == EPOCH_W'(e));
      end
    end
  end

  for (genvar e = 0; e < NUM_EPOCHS; e++) begin : g_epoch
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) counted[e] >= 0);
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) idle |-> counted[e] == 0);
  end

  // idle means nothing in flight
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      idle |-> miss_open == '0 && mem_open == '0 && up_open == '0 && unfilled == '0 && order_count == '0
      && !beat_valid && !mark_valid && !miss_valid && !mem_ar_valid && !up_ar_valid);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_answer;
  assign unused_answer = ^answer.ppn;
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
