module vgd_formal_rcv
  import vgd_pkg::*;
#(
    localparam int unsigned ELAPSED_W = 33,
    localparam int unsigned SLACK = 76
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_DRIVES-1:0]       drive_enable,
    input logic [NUM_DRIVES-1:0][ 3:0] drive_acl,
    input logic [NUM_DRIVES-1:0][31:0] drive_timeout,

    input logic     command_valid,
    input logic     command_ready,
    input command_t command_data,

    input logic             tag_free_valid,
    input logic             tag_free_ready,
    input logic [TAG_W-1:0] tag_free_tag,

    input logic             cqe_seen_valid,
    input logic [TAG_W-1:0] cqe_seen_tag,

    input logic       abort_cqe_valid,
    input admin_cqe_t abort_cqe_data,
    input logic       mailbox_valid,
    input admin_sqe_t mailbox_data,
    input logic             admin_ready,
    input logic             recovery_ready,
    input logic             abort_mark_ready,

    output logic [NUM_DRIVES-1:0] contained,
    output logic                  timeout_event,
    output logic                  idle,

    // tag to follow, sampled in reset
    input logic [TAG_W-1:0] watch_tag,

    // the watched command from its placement until it completes, is freed or is found
    output logic [  TAG_W-1:0] watched,
    output logic               live_model,
    output logic               watching,
    output logic               clean,
    output logic [DRIVE_W-1:0] watched_drive,
    output logic [ELAPSED_W-1:0] elapsed,
    output logic [       31:0] watched_timeout,
    output logic               found
);
  vgd_cfg_if cfg ();
  vgd_stream_if #(.T(command_t)) command ();
  vgd_stream_if #(.T(logic [TAG_W-1:0])) tag_free ();
  vgd_stream_if #(.T(logic [TAG_W-1:0])) cqe_seen ();
  vgd_stream_if #(.T(admin_cqe_t)) abort_cqe ();
  vgd_stream_if #(.T(admin_sqe_t)) mailbox_sqe ();
  vgd_stream_if #(.T(admin_sqe_t)) admin_sqe ();
  vgd_stream_if #(.T(recovery_event_t)) recovery ();
  vgd_stream_if #(.T(cid_t)) abort_mark ();
  vgd_contain_if contain ();
  vgd_stats_if stats ();

  logic placed;
  logic ended;

  // the model follows the unit's registered reset, so that both leave reset at the same edge
  logic unit_rst_n;

  assign unit_rst_n = u_rcv.unit_rst_n;

  always_comb begin
    cfg.enable = 1'b1;
    cfg.aperture_base = '0;
    cfg.hbm_base = '0;
    cfg.hbm_limit = '0;
    cfg.replay_limit = '0;
    cfg.prg_credits = '0;
    cfg.prg_timeout = '0;
    cfg.flush_on_quiesce = 1'b0;
    cfg.hysteresis = '0;
    for (int r = 0; r < NUM_RINGS; r++) cfg.ring[r] = '0;
    for (int d = 0; d < NUM_DRIVES; d++) begin
      cfg.drive_enable[d] = drive_enable[d];
      cfg.drive_acl[d] = drive_acl[d];
      cfg.drive_timeout[d] = drive_timeout[d];
      cfg.drive_queue_id[d] = '0;
    end
  end

  assign command.valid = command_valid;
  assign command.ready = command_ready;
  assign command.data = command_data;
  assign tag_free.valid = tag_free_valid;
  assign tag_free.ready = tag_free_ready;
  assign tag_free.data = tag_free_tag;
  assign cqe_seen.valid = cqe_seen_valid;
  assign cqe_seen.data = cqe_seen_tag;
  assign abort_cqe.valid = abort_cqe_valid;
  assign abort_cqe.data = abort_cqe_data;
  assign mailbox_sqe.valid = mailbox_valid;
  assign mailbox_sqe.data = mailbox_data;
  assign admin_sqe.ready = admin_ready;
  assign recovery.ready = recovery_ready;
  assign abort_mark.ready = abort_mark_ready;
  assign contained = contain.contained;
  assign timeout_event = stats.timeout;

  vgd_rcv u_rcv (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .command(command),
      .tag_free(tag_free),
      .cqe_seen(cqe_seen),
      .abort_cqe(abort_cqe),
      .mailbox_sqe(mailbox_sqe),
      .admin_sqe(admin_sqe),
      .recovery(recovery),
      .abort_mark(abort_mark),
      .contain(contain),
      .stats(stats),
      .idle(idle)
  );

  // a find is the counted timeout of the command under the action stage
  assign found = u_rcv.do_find && u_rcv.act_tag == watched;
  assign placed = command_valid && command_ready && command_data.tag == watched;
  assign ended = (cqe_seen_valid && cqe_seen_tag == watched) || (tag_free_valid && tag_free_ready
      && tag_free_tag == watched) || found;
  assign watched_timeout = drive_timeout[watched_drive];

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      watched <= watch_tag;
      live_model <= 1'b0;
      watching <= 1'b0;
      clean <= 1'b0;
      elapsed <= '0;
    end else begin
      if (tag_free_valid && tag_free_ready && tag_free_tag == watched) live_model <= 1'b0;
      if (placed) begin
        live_model <= 1'b1;
        watching <= 1'b1;
        clean <= 1'b1;
        watched_drive <= command_data.drive;
        elapsed <= ELAPSED_W'(1);
      end else begin
        if (ended) watching <= 1'b0;
        if (contained[watched_drive]) clean <= 1'b0;
        elapsed <= elapsed + 1'b1;
      end
    end
  end

`ifdef FORMAL
  localparam int unsigned TIME_W = 33;
  localparam int unsigned LOW_W = TIME_W / 2 + 1;
  localparam int unsigned SCAN_DEPTH = 5;
  localparam int unsigned ACT = SCAN_DEPTH - 1;

  logic started = 1'b0;
  logic [NUM_DRIVES-1:0] first_enable;
  logic [NUM_DRIVES-1:0][3:0] first_acl;
  logic [NUM_DRIVES-1:0][31:0] first_timeout;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    first_enable <= drive_enable;
    first_acl <= drive_acl;
    first_timeout <= drive_timeout;
  end

  always_comb begin
    if (!started) assume (!rst_n && !unit_rst_n);
  end

  // the drive settings are held, and a tag is placed again only after it was freed
  always_comb begin
    if (started) assume (drive_enable == first_enable && drive_acl == first_acl && drive_timeout == first_timeout);
    if (unit_rst_n && placed) assume (!live_model);
  end

  // the scan against the model, so that the proof closes by induction
  logic [ELAPSED_W-1:0] limit;
  logic [TIME_W-1:0] stamp;
  logic [TAG_W-1:0] distance;

  assign limit = ELAPSED_W'(watched_timeout);
  assign stamp = u_rcv.now - TIME_W'(elapsed);
  assign distance = watched - (u_rcv.scan_tag - TAG_W'(SCAN_DEPTH));

  always_comb begin
    if (started && unit_rst_n) begin
`ifdef RCV_INVARIANTS
      for (int s = 1; s < SCAN_DEPTH; s++) begin
        if (u_rcv.stage_valid[s]) assert (u_rcv.stage_valid[s-1]);
      end
      for (int s = 0; s < SCAN_DEPTH; s++) begin
        if (u_rcv.stage_valid[s]) assert (u_rcv.stage_tag[s] == u_rcv.scan_tag - TAG_W'(s + 1));
      end
      if (!watching) assert (!(u_rcv.armed[watched] && u_rcv.abort_state[watched] == 2'd0));
      if (watching) begin
        assert (live_model);
        for (int s = 0; s < SCAN_DEPTH; s++) begin
          if (!u_rcv.stage_valid[s]) assert (elapsed <= ELAPSED_W'(s));
          if (u_rcv.stage_tag[s] == watched && u_rcv.stage_fresh[s]) assert (elapsed <= ELAPSED_W'(s + 1));
        end
        assert (u_rcv.armed[watched] && u_rcv.abort_state[watched] == 2'd0);
        assert (u_rcv.u_issue.g_flops.storage[watched][TIME_W-1:0] == stamp);
        assert (u_rcv.u_issue.g_flops.storage[watched][TIME_W+GEN_W+:DRIVE_W] == watched_drive);
        if (u_rcv.stage_valid[0] && u_rcv.stage_tag[0] == watched && !u_rcv.stage_fresh[0]) begin
          assert (u_rcv.read_issue.stamp == stamp && u_rcv.read_issue.drive == watched_drive);
        end
        for (int s = 1; s < SCAN_DEPTH; s++) begin
          if (u_rcv.stage_valid[s] && u_rcv.stage_tag[s] == watched && !u_rcv.stage_fresh[s]) begin
            assert (u_rcv.row_drive[s-1] == watched_drive);
            assert (u_rcv.row_timeout_on[s-1] == (watched_timeout != '0));
          end
        end
        if (u_rcv.stage_valid[1] && u_rcv.stage_tag[1] == watched && !u_rcv.stage_fresh[1]) begin
          assert (u_rcv.row_stamp == stamp && u_rcv.row_timeout == watched_timeout);
        end
        if (u_rcv.stage_valid[2] && u_rcv.stage_tag[2] == watched && !u_rcv.stage_fresh[2]) begin
          logic [TIME_W-1:0] difference;
          difference = u_rcv.now - TIME_W'(1) - stamp;
          assert (u_rcv.u_command_age.a_low == difference[LOW_W-1:0]);
          assert (u_rcv.u_command_age.a_now_high - u_rcv.u_command_age.a_stamp_high
              - (TIME_W - LOW_W)'(u_rcv.u_command_age.a_borrow) == difference[TIME_W-1:LOW_W]);
          assert (u_rcv.u_command_age.a_limit == TIME_W'(watched_timeout));
        end
        if (u_rcv.stage_valid[3] && u_rcv.stage_tag[3] == watched && !u_rcv.stage_fresh[3]) begin
          logic [TIME_W-1:0] difference;
          difference = u_rcv.now - TIME_W'(2) - stamp;
          assert ({u_rcv.u_command_age.b_high, u_rcv.u_command_age.b_low} == difference);
          assert (u_rcv.u_command_age.b_limit == TIME_W'(watched_timeout));
        end
        if (u_rcv.stage_valid[ACT] && u_rcv.stage_tag[ACT] == watched && !u_rcv.stage_fresh[ACT]) begin
          assert (u_rcv.act_command_aged == (u_rcv.now - TIME_W'(3) - stamp >= TIME_W'(watched_timeout)));
        end
        if (clean && !contained[watched_drive] && watched_timeout != '0) begin
          assert ((ELAPSED_W + 1)'(elapsed) + (ELAPSED_W + 1)'(distance) <= (ELAPSED_W + 1)'(limit)
              + (ELAPSED_W + 1)'(NUM_TAGS + 8));
          assert (elapsed != '0);
          for (int s = 0; s < SCAN_DEPTH; s++) begin
            if (u_rcv.stage_valid[s] && u_rcv.stage_tag[s] == watched && !u_rcv.stage_fresh[s]) begin
              assert (elapsed >= ELAPSED_W'(s + 2));
            end
          end
        end
      end
`endif
    end
  end

  // a command that times out is found no earlier than its expiry, and within one scan lap and the
  // slack after it
  always_comb begin
    if (started && unit_rst_n) begin
`ifdef PROP_RCV_WINDOW
      if (found) assert (watching);
      if (found && clean) assert (elapsed >= limit);
      if (watching && clean && !contained[watched_drive] && watched_timeout != '0) begin
        assert (elapsed <= limit + ELAPSED_W'(NUM_TAGS + SLACK));
      end
`endif
    end
  end
`endif
endmodule
