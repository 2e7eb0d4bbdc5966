module vgd_rcv
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    vgd_cfg_if.rcv          cfg,
    vgd_stream_if.monitor   command,
    vgd_stream_if.monitor   tag_free,
    vgd_stream_if.sink      cqe_seen,
    vgd_stream_if.sink      abort_cqe,
    vgd_stream_if.sink      mailbox_sqe,
    vgd_stream_if.source    admin_sqe,
    vgd_stream_if.source    recovery,
    vgd_stream_if.source    abort_mark,
    vgd_contain_if.recovery contain,
    vgd_stats_if.recovery   stats,

    output logic idle
);
  logic unit_rst_n;
  logic running;

  vgd_reset_reg u_reset (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n),
      .running(running)
  );

  // one bit above the 32-bit timeout, so an age is never read before it wraps
  localparam int unsigned TIME_W = 33;
  localparam int unsigned EVENT_DEPTH = 4;
  localparam int unsigned EVENT_COUNT_W = $clog2(EVENT_DEPTH + 1);

  typedef enum logic [1:0] {
    ABORT_NONE,
    ABORT_FOUND,
    ABORT_SENT,
    ABORT_PLACED
  } abort_state_t;

  typedef struct packed {
    logic [DRIVE_W-1:0] drive;
    logic [GEN_W-1:0]   generation;
    logic [TIME_W-1:0]  stamp;
  } issue_t;

  logic [TIME_W-1:0] now;
  logic [NUM_DRIVES-1:0] contained;
  logic [NUM_DRIVES-1:0] phase;

  // time base
  always_ff @(posedge clk) begin
    if (!unit_rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // monitored events
  command_t command_data;
  logic [TAG_W-1:0] free_tag;
  logic [TAG_W-1:0] seen_tag;
  logic command_fire;
  logic free_fire;
  logic seen_fire;

  assign command_data = command.data;
  assign free_tag = tag_free.data;
  assign seen_tag = cqe_seen.data;
  assign command_fire = command.valid && command.ready;
  assign free_fire = tag_free.valid && tag_free.ready;
  assign seen_fire = cqe_seen.valid;
  assign cqe_seen.ready = running;

  // per-tag flags
  logic [NUM_TAGS-1:0] armed;
  logic [NUM_TAGS-1:0] live;
  abort_state_t abort_state[NUM_TAGS];
  logic [NUM_TAGS-1:0] cancelled;

  // scan pipeline: memory read, row register, three compare stages, action
  localparam int unsigned SCAN_DEPTH = 5;
  localparam int unsigned ROW_DEPTH = SCAN_DEPTH - 1;
  localparam int unsigned ACT = SCAN_DEPTH - 1;

  logic [TAG_W-1:0] scan_tag;
  logic [SCAN_DEPTH-1:0] stage_valid;
  logic [SCAN_DEPTH-1:0] stage_fresh;
  logic [TAG_W-1:0] stage_tag[SCAN_DEPTH];
  logic [DRIVE_W-1:0] row_drive[ROW_DEPTH];
  logic [GEN_W-1:0] row_generation[ROW_DEPTH];
  logic [ROW_DEPTH-1:0] row_timeout_on;
  logic [TIME_W-1:0] row_stamp;
  logic [TIME_W-1:0] row_abort_stamp;
  logic [31:0] row_timeout;

  issue_t read_issue;
  logic [TIME_W-1:0] read_abort_stamp;
  logic [31:0] read_timeout;
  issue_t command_issue;

  assign command_issue = '{drive: command_data.drive, generation: command_data.generation, stamp: now};

  vgd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH($bits(issue_t))
  ) u_issue (
      .clk(clk),
      .write(command_fire),
      .write_addr(command_data.tag),
      .write_data(command_issue),
      .read(1'b1),
      .read_addr(scan_tag),
      .read_data(read_issue)
  );

  logic [TAG_W-1:0] act_tag;
  logic place_fire;

  vgd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(TIME_W)
  ) u_abort_stamp (
      .clk(clk),
      .write(place_fire),
      .write_addr(act_tag),
      .write_data(now),
      .read(1'b1),
      .read_addr(scan_tag),
      .read_data(read_abort_stamp)
  );

  assign read_timeout = cfg.drive_timeout[read_issue.drive];

  logic act_command_aged;
  logic act_abort_aged;

  vgd_rcv_age #(
      .TIME_W(TIME_W)
  ) u_command_age (
      .clk  (clk),
      .now  (now),
      .stamp(row_stamp),
      .limit(row_timeout),
      .aged (act_command_aged)
  );

  vgd_rcv_age #(
      .TIME_W(TIME_W)
  ) u_abort_age (
      .clk  (clk),
      .now  (now),
      .stamp(row_abort_stamp),
      .limit(row_timeout),
      .aged (act_abort_aged)
  );

  // actions
  logic act_valid;
  logic [DRIVE_W-1:0] act_drive;
  logic [GEN_W-1:0] act_generation;
  logic act_timeout_on;
  logic act_fresh;
  logic act_active;
  logic act_contained;
  abort_state_t act_state;
  logic want_cancel;
  logic want_send;
  logic want_place;
  logic want_contain;
  logic recovery_room;
  logic mark_room;
  logic do_find;
  logic do_cancel;
  logic do_send;
  logic place_ready;

  assign act_valid = stage_valid[ACT];
  assign act_tag = stage_tag[ACT];
  assign act_drive = row_drive[ROW_DEPTH-1];
  assign act_generation = row_generation[ROW_DEPTH-1];
  assign act_timeout_on = row_timeout_on[ROW_DEPTH-1];
  assign act_fresh = stage_fresh[ACT] || (command_fire && command_data.tag == act_tag);
  assign act_active = act_valid && !act_fresh && armed[act_tag] && !(seen_fire && seen_tag == act_tag) &&
      !(free_fire && free_tag == act_tag);
  assign act_contained = contained[act_drive];
  assign act_state = abort_state[act_tag];

  // finding a timeout never waits for the event queues; an event that does not fit is
  // sent on a later lap, so a slow consumer cannot hold the scan
  assign do_find = act_active && !act_contained && act_timeout_on && act_command_aged && act_state == ABORT_NONE;
  assign want_cancel = act_active && act_contained && !cancelled[act_tag];
  assign want_send = act_active && !act_contained && (do_find || act_state == ABORT_FOUND);
  assign do_cancel = want_cancel && recovery_room;
  assign do_send = want_send && recovery_room && mark_room;
  assign want_place = act_active && !act_contained && (do_send || act_state == ABORT_SENT);
  assign want_contain = act_active && !act_contained && act_timeout_on && act_state == ABORT_PLACED && act_abort_aged;
  assign place_fire = want_place && place_ready;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      scan_tag <= '0;
      stage_valid <= '0;
    end else begin
      scan_tag <= scan_tag + 1'b1;
      stage_valid <= {stage_valid[SCAN_DEPTH-2:0], 1'b1};
    end
  end

  // a command written while its row is in flight leaves stale data in the stage
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      stage_fresh <= '0;
    end else begin
      stage_fresh[0] <= command_fire && command_data.tag == scan_tag;
      for (int s = 1; s < SCAN_DEPTH; s++) begin
        stage_fresh[s] <= stage_fresh[s-1] || (command_fire && command_data.tag == stage_tag[s-1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[0] <= scan_tag;
    for (int s = 1; s < SCAN_DEPTH; s++) stage_tag[s] <= stage_tag[s-1];

    row_drive[0] <= read_issue.drive;
    row_generation[0] <= read_issue.generation;
    row_timeout_on[0] <= read_timeout != '0;
    for (int r = 1; r < ROW_DEPTH; r++) begin
      row_drive[r] <= row_drive[r-1];
      row_generation[r] <= row_generation[r-1];
      row_timeout_on[r] <= row_timeout_on[r-1];
    end
    row_stamp <= read_issue.stamp;
    row_abort_stamp <= read_abort_stamp;
    row_timeout <= read_timeout;
  end

  // tag flags
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      armed <= '0;
      live <= '0;
      for (int t = 0; t < NUM_TAGS; t++) abort_state[t] <= ABORT_NONE;
      cancelled <= '0;
    end else begin
      if (place_fire) abort_state[act_tag] <= ABORT_PLACED;
      else if (do_send) abort_state[act_tag] <= ABORT_SENT;
      else if (do_find) abort_state[act_tag] <= ABORT_FOUND;
      if (do_cancel) cancelled[act_tag] <= 1'b1;
      if (seen_fire) armed[seen_tag] <= 1'b0;
      if (free_fire) begin
        armed[free_tag] <= 1'b0;
        live[free_tag]  <= 1'b0;
      end
      if (command_fire) begin
        armed[command_data.tag] <= 1'b1;
        live[command_data.tag] <= 1'b1;
        abort_state[command_data.tag] <= ABORT_NONE;
        cancelled[command_data.tag] <= 1'b0;
      end
    end
  end

  // recovery and abort mark queues
  recovery_event_t recovery_entry;
  cid_t mark_entry;
  logic [EVENT_COUNT_W-1:0] recovery_count;
  logic [EVENT_COUNT_W-1:0] mark_count;

  assign recovery_entry = '{tag: act_tag, generation: act_generation, cancel: do_cancel};
  assign mark_entry = '{generation: act_generation, tag: act_tag};

  vgd_fifo #(
      .WIDTH($bits(recovery_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_recovery (
      .clk(clk),
      .rst_n(unit_rst_n),
      .push_valid(do_cancel || do_send),
      .push_ready(recovery_room),
      .push_data(recovery_entry),
      .pop_valid(recovery.valid),
      .pop_ready(recovery.ready),
      .pop_data(recovery.data),
      .count(recovery_count)
  );

  vgd_fifo #(
      .WIDTH($bits(cid_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_mark (
      .clk(clk),
      .rst_n(unit_rst_n),
      .push_valid(do_send),
      .push_ready(mark_room),
      .push_data(mark_entry),
      .pop_valid(abort_mark.valid),
      .pop_ready(abort_mark.ready),
      .pop_data(abort_mark.data),
      .count(mark_count)
  );

  // abort slots and the admin queue merge
  logic [NUM_DRIVES-1:0] slot_contain;
  logic [NUM_DRIVES-1:0] contain_set;
  logic [NUM_DRIVES-1:0] contain_clear;
  logic stale_admin;

  logic abort_pending;

  vgd_rcv_abort #(
      .TIME_W(TIME_W)
  ) u_abort (
      .clk(clk),
      .rst_n(unit_rst_n),
      .running(running),
      .cfg(cfg),
      .now(now),
      .contained(contained),
      .contain_clear(contain_clear),
      .place_valid(want_place),
      .place_ready(place_ready),
      .place_drive(act_drive),
      .place_tag(act_tag),
      .place_cid('{generation: act_generation, tag: act_tag}),
      .abort_cqe(abort_cqe),
      .mailbox_sqe(mailbox_sqe),
      .admin_sqe(admin_sqe),
      .slot_contain(slot_contain),
      .stale_admin(stale_admin),
      .pending(abort_pending)
  );

  // containment and release
  // A lap runs SCAN_DEPTH + 1 cycles past NUM_TAGS because a row written while in flight is not
  // counted busy, and its tag is next seen up to that much later than the write that reset the lap.
  localparam int unsigned RELEASE_LAP = NUM_TAGS + SCAN_DEPTH + 1;
  localparam int unsigned RELEASE_W = $clog2(RELEASE_LAP);

  logic [NUM_DRIVES-1:0] release_armed;
  logic [NUM_DRIVES-1:0] release_open;
  logic [RELEASE_W-1:0] release_count[NUM_DRIVES];
  logic [NUM_DRIVES-1:0] lap_done;
  logic [NUM_DRIVES-1:0] drive_busy;
  logic [NUM_DRIVES-1:0] contain_wait;
  logic [NUM_DRIVES-1:0] contain_request;
  logic [NUM_DRIVES-1:0] contain_pick;

  // one drive is contained per cycle, lowest first, so that each containment has its own event
  always_comb begin
    contain_set = slot_contain;
    if (want_contain) contain_set[act_drive] = 1'b1;
    contain_request = (contain_set | contain_wait) & ~contained;
    contain_pick = contain_request & (~contain_request + 1'b1);
  end

  // a disable seen while contained opens the release, and enabling the drive again does not close it
  always_comb begin
    drive_busy = '0;
    if (act_valid && !act_fresh && live[act_tag]) drive_busy[act_drive] = 1'b1;
    if (command_fire) drive_busy[command_data.drive] = 1'b1;

    for (int d = 0; d < NUM_DRIVES; d++) begin
      release_open[d] = contained[d] && (release_armed[d] || !cfg.drive_enable[d]);
      lap_done[d] = release_count[d] == RELEASE_W'(RELEASE_LAP - 1);
    end
    contain_clear = act_valid ? (release_open & ~drive_busy & lap_done) : '0;
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      contained <= '0;
      phase <= '0;
      contain_wait <= '0;
      release_armed <= '0;
      for (int d = 0; d < NUM_DRIVES; d++) release_count[d] <= '0;
    end else begin
      contained <= (contained | contain_pick) & ~contain_clear;
      phase <= phase ^ contain_pick;
      contain_wait <= contain_request & ~contain_pick;
      release_armed <= release_open & ~contain_clear;
      for (int d = 0; d < NUM_DRIVES; d++) begin
        if (!release_open[d] || drive_busy[d] || contain_clear[d]) release_count[d] <= '0;
        else if (act_valid) release_count[d] <= release_count[d] + 1'b1;
      end
    end
  end

  assign contain.contained = contained;
  assign contain.phase = phase;

  // statistics
  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      stats.timeout <= 1'b0;
      stats.contained <= 1'b0;
      stats.stale_admin <= 1'b0;
    end else begin
      stats.timeout <= do_find;
      stats.contained <= contain_pick != '0;
      stats.stale_admin <= stale_admin;
    end
  end

  // a command with an SGL data pointer times out and is aborted like any other, so sgl is not read
  logic unused_rcv;
  assign unused_rcv = ^{recovery_count, mark_count, command_data.opcode, command_data.nsid, command_data.slba,
      command_data.nlb, command_data.offset, command_data.length, command_data.sgl};

  // power manager idle
  // the scan and its clock run while any command is armed or a contained drive waits for its release
  logic work_now;
  logic work_last;

  assign work_now = armed != '0 || abort_pending || release_open != '0 || contain_wait != '0 ||
      command.valid || tag_free.valid || cqe_seen.valid || abort_cqe.valid || mailbox_sqe.valid ||
      admin_sqe.valid || recovery.valid || abort_mark.valid || stats.timeout || stats.contained ||
      stats.stale_admin;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      work_last <= 1'b1;
      idle <= 1'b0;
    end else begin
      work_last <= work_now;
      idle <= !work_now && !work_last;
    end
  end
endmodule
