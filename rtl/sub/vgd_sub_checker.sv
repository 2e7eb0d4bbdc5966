module vgd_sub_checker
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ NUM_DRIVES-1:0] drive_enable,
    input logic [   SQ_IDX_W-1:0] depth_m1     [NUM_DRIVES],
    input logic [   SQ_IDX_W-1:0] sq_tail      [NUM_DRIVES],
    input logic [   SQ_IDX_W-1:0] sq_head_index[NUM_DRIVES],
    input logic [     SQ_IDX_W:0] held         [NUM_DRIVES],
    input logic [ NUM_DRIVES-1:0] sq_room,
    input logic [ADMIN_IDX_W-1:0] admin_tail   [NUM_DRIVES],
    input logic [ADMIN_IDX_W-1:0] admin_head   [NUM_DRIVES],

    input logic               reserve_valid,
    input logic               reserve_ready,
    input logic [DRIVE_W-1:0] reserve_drive,
    input logic               command_valid,
    input logic               command_ready,
    input logic [DRIVE_W-1:0] command_drive,
    input logic               admin_valid,
    input logic               admin_ready,
    input logic [DRIVE_W-1:0] admin_drive,

    input logic           rdata_valid,
    input logic           rdata_ready,
    input aperture_beat_t rdata,

    input logic                   aw_valid,
    input logic                   aw_ready,
    input logic [     ADDR_W-1:0] aw_addr,
    input logic [CLIENT_ID_W-1:0] aw_id,
    input logic                   w_valid,
    input logic                   w_ready,
    input logic [     DATA_W-1:0] w_data,
    input logic                   b_valid,
    input logic [CLIENT_ID_W-1:0] b_id,

    input logic command_in_ready,
    input logic sq_head_ready,
    input logic read_ready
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

  a_quiet_in_reset :
  assert property (@(posedge clk) in_reset |-> !reserve_ready && !command_in_ready && !sq_head_ready &&
      !admin_ready && !read_ready && !rdata_valid && !aw_valid && !w_valid);

  localparam int unsigned QUEUES = 2 * NUM_DRIVES;

  function automatic logic [SQ_IDX_W:0] occupied(logic [DRIVE_W-1:0] d);
    if (sq_tail[d] >= sq_head_index[d])
      occupied = (SQ_IDX_W + 1)'(sq_tail[d]) - (SQ_IDX_W + 1)'(sq_head_index[d]);
    else
      occupied = (SQ_IDX_W + 1)'(sq_tail[d]) + (SQ_IDX_W + 1)'(depth_m1[d]) + 1'b1
        - (SQ_IDX_W + 1)'(sq_head_index[d]);
  endfunction

  // the room flags follow a depth change a cycle late
  logic [SQ_IDX_W-1:0] depth_last[NUM_DRIVES];
  always_ff @(posedge clk) begin
    for (int d = 0; d < NUM_DRIVES; d++) depth_last[d] <= depth_m1[d];
  end

  // queue limits
  for (genvar d = 0; d < NUM_DRIVES; d++) begin : g_drive
    a_held_limit :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) drive_enable[d] |-> held[d] <= (SQ_IDX_W + 1)'(depth_m1[d]));
    a_occupied_within_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) drive_enable[d] |-> occupied(
        DRIVE_W'(d)
    ) <= held[d]);
    a_room_exact :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) depth_m1[d] == depth_last[d] |->
        sq_room[d] == (held[d] < (SQ_IDX_W + 1)'(depth_m1[d])));
    a_tail_in_depth :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) drive_enable[d] |-> sq_tail[d] <= depth_m1[d]);
    a_command_reserved :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        command_valid && command_ready && command_drive == DRIVE_W'(d) |-> occupied(
        DRIVE_W'(d)
    ) < held[d]);
    a_admin_room :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        admin_valid && admin_ready && admin_drive == DRIVE_W'(d)
        |-> (admin_tail[d] - admin_head[d]) != ADMIN_IDX_W'(ADMIN_DEPTH - 1));
  end

  a_reserve_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) reserve_valid && reserve_ready |-> drive_enable[reserve_drive]);

  // read beats held until taken
  a_rdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rdata_valid && !rdata_ready |=> rdata_valid && $stable(
      rdata
  ));

  // doorbell handshakes and coalescing
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) aw_valid && !aw_ready |=> aw_valid && $stable(
      aw_addr
  ) && $stable(
      aw_id
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) w_valid && !w_ready |=> w_valid && $stable(w_data));

  logic [QUEUES-1:0] in_flight;
  always_ff @(posedge clk) begin
    if (!rst_n) in_flight <= '0;
    else begin
      for (int q = 0; q < QUEUES; q++) begin
        if (aw_valid && aw_ready && aw_id == CLIENT_ID_W'(q)) in_flight[q] <= 1'b1;
        else if (b_valid && b_id == CLIENT_ID_W'(q)) in_flight[q] <= 1'b0;
      end
    end
  end

  a_one_doorbell_per_queue :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) aw_valid && aw_ready |-> !in_flight[aw_id[3:0]]);
  a_doorbell_id :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) aw_valid |-> aw_id < CLIENT_ID_W'(QUEUES));
endmodule
