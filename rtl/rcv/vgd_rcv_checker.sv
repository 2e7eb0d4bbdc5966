module vgd_rcv_checker
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             cqe_seen_ready,
    input logic                             abort_cqe_valid,
    input logic                             abort_cqe_ready,
    input logic                             mailbox_sqe_ready,
    input logic                             timeout_found,
    input logic                             admin_sqe_valid,
    input logic                             admin_sqe_ready,
    input admin_sqe_t                       admin_sqe_data,
    input logic                             recovery_valid,
    input logic                             recovery_ready,
    input recovery_event_t                  recovery_data,
    input logic                             abort_mark_valid,
    input logic                             abort_mark_ready,
    input cid_t                             abort_mark_data,
    input logic            [NUM_DRIVES-1:0] contained,
    input logic                             stats_contained,
    input logic            [ABORTS_MAX-1:0] slot_busy        [NUM_DRIVES],
    input logic            [           3:0] drive_acl        [NUM_DRIVES],
    input logic            [NUM_DRIVES-1:0] drive_enable,
    input logic            [NUM_DRIVES-1:0] contain_set,
    input logic                             command_fire,
    input logic            [   DRIVE_W-1:0] command_drive,
    input logic            [     TAG_W-1:0] command_tag,
    input logic                             free_fire,
    input logic            [     TAG_W-1:0] free_tag
);
  // rst_n is the unit's registered reset; a cycle is in reset from the first edge that samples it
  // low up to and including the cycle after it rises. It and the register ahead of it start from
  // random values, so a single low sample at power-up can be followed by a high one, and the other
  // checks wait for two low samples in a row
  logic in_reset;
  logic reset_seen;
  initial begin
    in_reset   = 1'b0;
    reset_seen = 1'b0;
  end
  always @(posedge clk) begin
    in_reset <= !rst_n;
    if (!rst_n && in_reset) reset_seen <= 1'b1;
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) in_reset |-> !cqe_seen_ready && !abort_cqe_ready && !mailbox_sqe_ready &&
      !admin_sqe_valid && !recovery_valid && !abort_mark_valid && !stats_contained);

  // completions are taken in every cycle out of reset
  a_cqe_seen_ready :
  assert property (@(posedge clk) reset_seen && !in_reset |-> cqe_seen_ready);

  a_abort_cqe_ready :
  assert property (@(posedge clk) reset_seen && !in_reset |-> abort_cqe_ready);

  // outputs hold until taken; an admin entry is withdrawn only when its drive is disabled or contained
  logic [DRIVE_W-1:0] offered_drive;

  always_ff @(posedge clk) offered_drive <= admin_sqe_data.drive;

  a_admin_sqe_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    admin_sqe_valid && !admin_sqe_ready |=> !drive_enable[offered_drive] || contained[offered_drive] ||
      (admin_sqe_valid && $stable(
      admin_sqe_data
  )));

  a_admin_sqe_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) admin_sqe_valid |->
    drive_enable[admin_sqe_data.drive] && !contained[admin_sqe_data.drive]);

  a_recovery_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    recovery_valid && !recovery_ready |=> recovery_valid && $stable(
      recovery_data
  ));

  a_abort_mark_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    abort_mark_valid && !abort_mark_ready |=> abort_mark_valid && $stable(
      abort_mark_data
  ));

  // an Abort carries its own tag in the CID and names the aborted command in CDW10
  a_abort_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    admin_sqe_valid && admin_sqe_data.entry[7:0] == NVME_OPCODE_ABORT && admin_sqe_data.entry[31:26] == 6'b010000
      |-> admin_sqe_data.entry[319:32] == '0 && admin_sqe_data.entry[SQE_W-1:352] == '0);

  // a new containment is announced once, in the cycle its bit rises
  a_contained_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) |-> stats_contained == ((contained & ~$past(
      contained
  )) != '0));

  // containments are taken one per cycle
  a_contain_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(
      rst_n
  ) |-> $onehot0(
      contained & ~$past(
          contained
      )
  ));

  // the Abort limit holds at every new placement
  logic [ABORTS_MAX-1:0] busy_now[NUM_DRIVES];
  logic [ABORTS_MAX-1:0] busy_before[NUM_DRIVES];
  logic [3:0] acl_before[NUM_DRIVES];

  always_ff @(posedge clk) begin
    for (int d = 0; d < NUM_DRIVES; d++) begin
      busy_before[d] <= slot_busy[d];
      acl_before[d]  <= drive_acl[d];
    end
  end

  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) busy_now[d] = slot_busy[d];
  end

  for (genvar d = 0; d < NUM_DRIVES; d++) begin : g_drive
    a_abort_limit :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $countones(
        busy_now[d]
    ) > $countones(
        busy_before[d]
    ) |-> $countones(
        busy_now[d]
    ) <= ((acl_before[d] >= 4'(ABORTS_MAX - 1)) ? ABORTS_MAX : int'(acl_before[d]) + 1));
  end

  // recovery steps
  logic [NUM_DRIVES-1:0] contained_before;
  logic [NUM_DRIVES-1:0] enable_before;
  logic [NUM_DRIVES-1:0] released;
  logic abort_limit_reached;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contained_before <= '0;
      released <= '0;
    end else begin
      contained_before <= contained;
      released <= (released | (contained_before & ~contained)) & ~(drive_enable & ~enable_before);
    end
    enable_before <= drive_enable;
  end

  always_comb begin
    abort_limit_reached = 1'b0;
    for (int d = 0; d < NUM_DRIVES; d++) begin
      if ($countones(busy_now[d]) == ((drive_acl[d] >= 4'(ABORTS_MAX - 1)) ? ABORTS_MAX : int'(drive_acl[d]) + 1))
        abort_limit_reached = 1'b1;
    end
  end

  // release of a contained drive
  localparam int unsigned RELEASE_LIMIT = 1100;
  localparam int unsigned LIVE_COUNT_W = $clog2(NUM_TAGS + 1);
  localparam int unsigned QUIET_W = $clog2(RELEASE_LIMIT + 1);

  logic [NUM_TAGS-1:0] tag_live;
  logic [NUM_TAGS-1:0] tag_live_after_free;
  logic [DRIVE_W-1:0] tag_drive[NUM_TAGS];
  logic [LIVE_COUNT_W-1:0] live_count[NUM_DRIVES];
  logic [LIVE_COUNT_W-1:0] live_next[NUM_DRIVES];
  logic [NUM_DRIVES-1:0] disable_seen;
  logic [NUM_DRIVES-1:0] quiet;
  logic [QUIET_W-1:0] quiet_cycles[NUM_DRIVES];

  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) live_next[d] = live_count[d];
    tag_live_after_free = tag_live;
    if (free_fire && tag_live[free_tag]) begin
      live_next[tag_drive[free_tag]] = live_next[tag_drive[free_tag]] - 1'b1;
      tag_live_after_free[free_tag]  = 1'b0;
    end
    if (command_fire) begin
      if (tag_live_after_free[command_tag])
        live_next[tag_drive[command_tag]] = live_next[tag_drive[command_tag]] - 1'b1;
      live_next[command_drive] = live_next[command_drive] + 1'b1;
    end

    // contained, disabled at some cycle since, and without a command
    for (int d = 0; d < NUM_DRIVES; d++) begin
      quiet[d] = contained[d] && (disable_seen[d] || !drive_enable[d]) && live_count[d] == '0 &&
          !(command_fire && command_drive == DRIVE_W'(d));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_live <= '0;
      disable_seen <= '0;
      for (int d = 0; d < NUM_DRIVES; d++) begin
        live_count[d]   <= '0;
        quiet_cycles[d] <= '0;
      end
    end else begin
      tag_live <= tag_live_after_free;
      if (command_fire) tag_live[command_tag] <= 1'b1;
      disable_seen <= contained & (disable_seen | ~drive_enable);
      for (int d = 0; d < NUM_DRIVES; d++) begin
        live_count[d] <= live_next[d];
        if (!quiet[d]) quiet_cycles[d] <= '0;
        else if (quiet_cycles[d] != QUIET_W'(RELEASE_LIMIT)) quiet_cycles[d] <= quiet_cycles[d] + 1'b1;
      end
    end
    if (command_fire) tag_drive[command_tag] <= command_drive;
  end

  for (genvar d = 0; d < NUM_DRIVES; d++) begin : g_release
    a_release_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) quiet[d] |-> quiet_cycles[d] < QUIET_W'(RELEASE_LIMIT));

    a_release_quiet :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) contained_before[d] && !contained[d] |-> $past(
        quiet[d]
    ));

    reenabled_while_contained_c :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) contained[d] && disable_seen[d] && drive_enable[d]);
  end

  timeout_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) timeout_found);

  abort_sent_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) admin_sqe_valid && admin_sqe_ready);

  abort_completed_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) abort_cqe_valid && abort_cqe_ready);

  abort_limit_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) abort_limit_reached);

  contained_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) stats_contained);

  contain_released_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) (contained_before & ~contained) != '0);

  reenabled_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) (released & drive_enable & ~enable_before) != '0);

  // cases of the recovery fixes
  found_while_events_wait_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      timeout_found && ((recovery_valid && !recovery_ready) || (abort_mark_valid && !abort_mark_ready)));

  // the drives that meet a containment condition in a cycle, also read by the top-level tests
  logic [NUM_DRIVES-1:0] contain_met  /*verilator public_flat_rd*/;

  assign contain_met = contain_set;

  contain_same_cycle_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$onehot0(contain_met));
endmodule
