module tb_rcv_top
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_DRIVES-1:0] drive_enable,
    input logic [          31:0] drive_timeout [NUM_DRIVES],
    input logic [           3:0] drive_acl     [NUM_DRIVES],
    input logic [          15:0] drive_queue_id[NUM_DRIVES],

    input logic     command_valid,
    input logic     command_ready,
    input command_t command_data,

    input logic             tag_free_valid,
    input logic             tag_free_ready,
    input logic [TAG_W-1:0] tag_free_data,

    input  logic             cqe_seen_valid,
    output logic             cqe_seen_ready,
    input  logic [TAG_W-1:0] cqe_seen_data,

    input  logic       abort_cqe_valid,
    output logic       abort_cqe_ready,
    input  admin_cqe_t abort_cqe_data,

    input  logic       mailbox_valid,
    output logic       mailbox_ready,
    input  admin_sqe_t mailbox_data,

    output logic       admin_valid,
    input  logic       admin_ready,
    output admin_sqe_t admin_data,

    output logic            recovery_valid,
    input  logic            recovery_ready,
    output recovery_event_t recovery_data,

    output logic mark_valid,
    input  logic mark_ready,
    output cid_t mark_data,

    output logic [NUM_DRIVES-1:0] contained,
    output logic [NUM_DRIVES-1:0] phase,
    output logic                  stat_timeout,
    output logic                  stat_contained,
    output logic                  stat_stale_admin,

    output logic [     TAG_W-1:0] probe_found_tag,
    output logic [NUM_DRIVES-1:0] probe_contain_set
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

  // configuration
  always_comb begin
    cfg.enable = 1'b1;
    cfg.aperture_base = '0;
    cfg.hbm_base = '0;
    cfg.hbm_limit = '0;
    cfg.replay_limit = REPLAY_LIMIT_RESET;
    cfg.prg_credits = PRG_CREDITS_RESET;
    cfg.prg_timeout = PRG_TIMEOUT_RESET;
    cfg.flush_on_quiesce = 1'b0;
    cfg.hysteresis = HYSTERESIS_RESET;
    for (int r = 0; r < NUM_RINGS; r++) cfg.ring[r] = '0;
    for (int d = 0; d < NUM_DRIVES; d++) begin
      cfg.drive_enable[d] = drive_enable[d];
      cfg.drive_timeout[d] = drive_timeout[d];
      cfg.drive_acl[d] = drive_acl[d];
      cfg.drive_queue_id[d] = drive_queue_id[d];
    end
  end

  // streams
  assign command.valid = command_valid;
  assign command.ready = command_ready;
  assign command.data = command_data;
  assign tag_free.valid = tag_free_valid;
  assign tag_free.ready = tag_free_ready;
  assign tag_free.data = tag_free_data;
  assign cqe_seen.valid = cqe_seen_valid;
  assign cqe_seen.data = cqe_seen_data;
  assign cqe_seen_ready = cqe_seen.ready;
  assign abort_cqe.valid = abort_cqe_valid;
  assign abort_cqe.data = abort_cqe_data;
  assign abort_cqe_ready = abort_cqe.ready;
  assign mailbox_sqe.valid = mailbox_valid;
  assign mailbox_sqe.data = mailbox_data;
  assign mailbox_ready = mailbox_sqe.ready;
  assign admin_valid = admin_sqe.valid;
  assign admin_data = admin_sqe.data;
  assign admin_sqe.ready = admin_ready;
  assign recovery_valid = recovery.valid;
  assign recovery_data = recovery.data;
  assign recovery.ready = recovery_ready;
  assign mark_valid = abort_mark.valid;
  assign mark_data = abort_mark.data;
  assign abort_mark.ready = mark_ready;
  assign contained = contain.contained;
  assign phase = contain.phase;
  assign stat_timeout = stats.timeout;
  assign stat_contained = stats.contained;
  assign stat_stale_admin = stats.stale_admin;

  // probes: the tag behind each stats.timeout pulse, and the containments raised in a cycle
  always_ff @(posedge clk) probe_found_tag <= u_dut.act_tag;
  assign probe_contain_set = u_dut.contain_set;

  vgd_rcv u_dut (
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
      .stats(stats)
  );
endmodule
