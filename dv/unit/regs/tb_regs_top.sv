module tb_regs_top
  import vgd_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,
    output logic write_path,

    input  logic                   awvalid,
    output logic                   awready,
    input  logic [LITE_ADDR_W-1:0] awaddr,
    input  logic                   wvalid,
    output logic                   wready,
    input  logic [LITE_DATA_W-1:0] wdata,
    input  logic [            3:0] wstrb,
    output logic                   bvalid,
    input  logic                   bready,
    output logic [            1:0] bresp,
    input  logic                   arvalid,
    output logic                   arready,
    input  logic [LITE_ADDR_W-1:0] araddr,
    output logic                   rvalid,
    input  logic                   rready,
    output logic [LITE_DATA_W-1:0] rdata,
    output logic [            1:0] rresp,

    output logic                      cfg_enable,
    output logic       [        63:0] cfg_aperture,
    output logic       [        63:0] cfg_hbm_base,
    output logic       [        63:0] cfg_hbm_limit,
    output logic       [REPLAY_W-1:0] cfg_replay_limit,
    output logic       [     PRG_W:0] cfg_prg_credits,
    output logic                      cfg_flush,
    output logic       [        15:0] cfg_hysteresis,
    output ring_cfg_t                 cfg_ring        [ NUM_RINGS],
    output drive_cfg_t                cfg_drive       [NUM_DRIVES],
    output logic       [ NUM_RINGS-1:0] cfg_ring_irq_enable,
    output logic       [NUM_DRIVES-1:0] cfg_drive_sgl,

    output logic                  doorbell_valid,
    output logic [    RING_W-1:0] doorbell_ring,
    output logic [RING_IDX_W-1:0] doorbell_tail,
    output logic                  head_write_valid,
    output logic [    RING_W-1:0] head_write_ring,
    output logic [RING_IDX_W-1:0] head_write_value,
    output logic                  halt_clear_valid,
    output logic [    RING_W-1:0] halt_clear_ring,
    input  logic [RING_IDX_W-1:0] state_head       [NUM_RINGS],
    input  logic [RING_IDX_W-1:0] state_tail       [NUM_RINGS],
    input  logic                  state_halted     [NUM_RINGS],
    input  logic [           7:0] state_halt_cause [NUM_RINGS],
    input  logic [  CREDIT_W-1:0] state_outstanding[NUM_RINGS],
    input  logic                  halt_event_valid,
    input  logic [    RING_W-1:0] halt_event_ring,

    input  logic                  irq_valid,
    output logic                  irq_ready,
    input  logic [    RING_W-1:0] irq_ring,
    output logic                  admin_sqe_valid,
    input  logic                  admin_sqe_ready,
    output logic [   DRIVE_W-1:0] admin_sqe_drive,
    output logic [     SQE_W-1:0] admin_sqe_entry,
    input  logic                  admin_cqe_valid,
    output logic                  admin_cqe_ready,
    input  logic [   DRIVE_W-1:0] admin_cqe_drive,
    input  logic [     CQE_W-1:0] admin_cqe_entry,
    input  logic                  stale_cqe,
    input  logic                  duplicate_cqe,
    input  logic                  reject,
    input  logic                  replay_mark,
    input  logic [NUM_DRIVES-1:0] contained,
    input  logic                  timeout,
    input  logic                  contained_event,
    input  logic                  stale_admin,

    output logic [NUM_GROUPS-1:0] irq_group
);
  vgd_cfg_if cfg ();
  vgd_ring_ctrl_if ring_ctrl ();
  vgd_stats_if stats ();
  vgd_contain_if contain ();
  vgd_stream_if #(.T(logic [RING_W-1:0])) irq ();
  vgd_stream_if #(.T(admin_sqe_t)) admin_sqe ();
  vgd_stream_if #(.T(admin_cqe_t)) admin_cqe ();

  assign cfg_enable = cfg.enable;
  assign cfg_aperture = {cfg.aperture_base, 27'd0};
  assign cfg_hbm_base = {cfg.hbm_base, 12'd0};
  assign cfg_hbm_limit = {cfg.hbm_limit, 12'd0};
  assign cfg_replay_limit = cfg.replay_limit;
  assign cfg_prg_credits = cfg.prg_credits;
  assign cfg_flush = cfg.flush_on_quiesce;
  assign cfg_hysteresis = cfg.hysteresis;
  assign cfg_ring = cfg.ring;
  assign cfg_ring_irq_enable = cfg.ring_irq_enable;
  assign cfg_drive_sgl = cfg.drive_sgl;
  assign write_path = WRITE_PATH;

  // drive fields, packed into the record the bench decodes
  for (genvar d = 0; d < NUM_DRIVES; d++) begin : g_drive
    assign cfg_drive[d] = '{
        enable: cfg.drive_enable[d],
        requester: cfg.drive_requester[d],
        sq_doorbell: cfg.drive_sq_doorbell[d],
        cq_doorbell: cfg.drive_cq_doorbell[d],
        asq_doorbell: cfg.drive_asq_doorbell[d],
        acq_doorbell: cfg.drive_acq_doorbell[d],
        queue_id: cfg.drive_queue_id[d],
        depth_m1: cfg.drive_depth_m1[d],
        ns_count: cfg.drive_ns_count[d],
        lba_shift: cfg.drive_lba_shift[d],
        mdts: cfg.drive_mdts[d],
        acl: cfg.drive_acl[d],
        timeout: cfg.drive_timeout[d]
    };
  end

  assign doorbell_valid = ring_ctrl.doorbell_valid;
  assign doorbell_ring = ring_ctrl.doorbell_ring;
  assign doorbell_tail = ring_ctrl.doorbell_tail;
  assign head_write_valid = ring_ctrl.head_write_valid;
  assign head_write_ring = ring_ctrl.head_write_ring;
  assign head_write_value = ring_ctrl.head_write_value;
  assign halt_clear_valid = ring_ctrl.halt_clear_valid;
  assign halt_clear_ring = ring_ctrl.halt_clear_ring;
  assign ring_ctrl.head = state_head;
  assign ring_ctrl.tail = state_tail;
  assign ring_ctrl.halted = state_halted;
  assign ring_ctrl.halt_cause = state_halt_cause;
  assign ring_ctrl.outstanding = state_outstanding;
  assign ring_ctrl.halt_event_valid = halt_event_valid;
  assign ring_ctrl.halt_event_ring = halt_event_ring;

  assign irq.valid = irq_valid;
  assign irq_ready = irq.ready;
  assign irq.data = irq_ring;
  assign admin_sqe_valid = admin_sqe.valid;
  assign admin_sqe.ready = admin_sqe_ready;
  assign admin_sqe_drive = admin_sqe.data.drive;
  assign admin_sqe_entry = admin_sqe.data.entry;
  assign admin_cqe.valid = admin_cqe_valid;
  assign admin_cqe_ready = admin_cqe.ready;
  assign admin_cqe.data.drive = admin_cqe_drive;
  assign admin_cqe.data.entry = admin_cqe_entry;
  assign stats.stale_cqe = stale_cqe;
  assign stats.duplicate_cqe = duplicate_cqe;
  assign stats.reject = reject;
  assign stats.replay_mark = replay_mark;
  assign contain.contained = contained;
  assign stats.timeout = timeout;
  assign stats.contained = contained_event;
  assign stats.stale_admin = stale_admin;
  assign stats.prg_timeout = 1'b0;
  assign stats.prg_drop = 1'b0;

  vgd_regs #(
      .WRITE_PATH(WRITE_PATH)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr(awaddr),
      .s_axil_awprot(3'b000),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_bresp(bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr(araddr),
      .s_axil_arprot(3'b000),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .cfg(cfg),
      .ring_ctrl(ring_ctrl),
      .irq(irq),
      .admin_sqe(admin_sqe),
      .admin_cqe(admin_cqe),
      .stats(stats),
      .contain(contain),
      .irq_group(irq_group)
  );
endmodule
