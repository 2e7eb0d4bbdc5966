module vgd_ring_checker
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   ar_valid,
    input logic                   ar_ready,
    input logic [CLIENT_ID_W-1:0] ar_id,
    input logic [     ADDR_W-1:0] ar_addr,
    input logic [      LEN_W-1:0] ar_len,
    input logic [     SIZE_W-1:0] ar_size,
    input logic                   r_valid,
    input logic [CLIENT_ID_W-1:0] r_id,
    input logic                   r_last,
    input logic [            2:0] reads_open,
    input logic [            7:0] buffer_busy,
    input logic [            7:0] buffer_done,
    input logic [            3:0] buffers_used,
    input logic                   retire_copy_stale,

    input logic          open_valid,
    input logic          open_ready,
    input request_open_t open_data,
    input logic          request_valid,
    input logic          request_ready,
    input request_t      request_data,
    input logic          release_valid,
    input logic          release_ready,
    input rid_release_t  release_data,
    input logic          halt_ready,

    input logic           consume,
    input logic           accepted_push_ready,
    input logic [RID_W:0] rid_free_count,
    input logic           release_underflow,

    input logic                     [   RING_IDX_W-1:0] head       [NUM_RINGS],
    input logic                     [   RING_IDX_W-1:0] tail       [NUM_RINGS],
    input logic                     [   RING_IDX_W-1:0] fetch_ptr  [NUM_RINGS],
    input logic                     [OUTSTANDING_W-1:0] outstanding[NUM_RINGS],
    input logic                                         halted     [NUM_RINGS],
    input logic                                         halt_event_valid,
    input ring_cfg_t                                    ring_cfg   [NUM_RINGS]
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

  // rst_n is the unit's registered reset; a cycle is in reset from the first edge that samples it
  // low up to and including the cycle after it rises
  logic in_reset;
  initial in_reset = 1'b0;
  always @(posedge clk) in_reset <= !rst_n;

  logic [NUM_RIDS-1:0] opened;

  // descriptor reads
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ar_valid && !ar_ready |=> ar_valid && $stable(
      ar_id
  ) && $stable(
      ar_addr
  ) && $stable(
      ar_len
  ));

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    ar_valid |-> ar_size == SIZE_W'(BEAT_SHIFT) && ar_len <= 8'd3 && ar_addr[6:0] == 7'h00 &&
        ({1'b0, ar_addr[8:7]} + ar_len[2:0]) <= 3'd3);

  a_r_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    r_valid |-> buffer_busy[r_id[2:0]] && !buffer_done[r_id[2:0]]);

  // reads outstanding, counted here from the port signals
  logic [3:0] reads_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) reads_seen <= '0;
    else reads_seen <= reads_seen + 4'(ar_valid && ar_ready) - 4'(r_valid && r_last);
  end

  a_reads_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) reads_seen <= 4'(DESC_READS));

  a_reads_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 4'(reads_open) == reads_seen);

  // buffer slots
  a_buffer_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(buffers_used) == $countones(buffer_busy));

  a_retire_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !retire_copy_stale);

  // output handshakes
  a_open_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) open_valid && !open_ready |=> open_valid && $stable(
      open_data
  ));

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    request_valid && !request_ready |=> request_valid && $stable(
      request_data
  ));

  a_accepted_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) consume |-> accepted_push_ready);

  a_release_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !release_underflow);

  a_rid_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rid_free_count <= (RID_W + 1)'(NUM_RIDS));

  a_quiet_in_reset :
  assert property (@(posedge clk) in_reset |-> !ar_valid && !open_valid && !request_valid && !release_ready && !halt_ready &&
      !halt_event_valid);

  // a request follows the accepted open of its rid
  a_request_opened :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    request_valid && request_ready |-> opened[request_data.rid]);

  // a list request names a first segment that fits its page
  a_sgl_segment :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    request_valid && request_data.sgl |-> request_data.dst_va[3:0] == 4'h0 && request_data.sgl_bytes[3:0] == 4'h0 &&
      request_data.sgl_bytes != '0 && 32'(request_data.dst_va[11:0]) + 32'(request_data.sgl_bytes) <= 32'd4096);

  a_sgl_bytes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    request_valid && !request_data.sgl |-> request_data.sgl_bytes == '0);

  sgl_request_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    request_valid && request_ready && request_data.sgl && request_data.sgl_bytes == 13'd4096);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opened <= '0;
    end else begin
      if (request_valid && request_ready) opened[request_data.rid] <= 1'b0;
      if (open_valid && open_ready && !open_data.immediate) opened[open_data.rid] <= 1'b1;
    end
  end

  // a ring with descriptors waiting and every credit held
  logic credit_limit_reached;

  always_comb begin
    credit_limit_reached = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (ring_cfg[r].enable && !halted[r] && tail[r] != fetch_ptr[r] && (RING_IDX_W + 1)'(outstanding[r])
          + (RING_IDX_W + 1)'(RING_IDX_W'(fetch_ptr[r] - head[r])) >= (RING_IDX_W + 1)'(ring_cfg[r].credit))
        credit_limit_reached = 1'b1;
    end
  end

  credit_limit_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) credit_limit_reached);

  logic unused_release;
  assign unused_release = ^{release_valid, release_data, r_id[CLIENT_ID_W-1:3]};
endmodule
