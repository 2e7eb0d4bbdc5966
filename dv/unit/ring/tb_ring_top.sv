module tb_ring_top
  import vgd_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    output logic write_path,

    input logic                cfg_enable,
    input logic [       63:12] ring_base      [ NUM_RINGS],
    input logic [         4:0] ring_size      [ NUM_RINGS],
    input logic [ PASID_W-1:0] ring_pasid     [ NUM_RINGS],
    input logic [         7:0] ring_weight    [ NUM_RINGS],
    input logic [CREDIT_W-1:0] ring_credit    [ NUM_RINGS],
    input logic                ring_enable    [ NUM_RINGS],
    input logic                ring_irq_enable[ NUM_RINGS],
    input logic                drive_enable   [NUM_DRIVES],
    input logic                drive_contained[NUM_DRIVES],
    input logic                drive_phase    [NUM_DRIVES],
    input logic [        31:0] drive_ns_count [NUM_DRIVES],
    input logic [         3:0] drive_lba_shift[NUM_DRIVES],

    input  logic                  doorbell_valid,
    input  logic [    RING_W-1:0] doorbell_ring,
    input  logic [RING_IDX_W-1:0] doorbell_tail,
    input  logic                  head_write_valid,
    input  logic [    RING_W-1:0] head_write_ring,
    input  logic [RING_IDX_W-1:0] head_write_value,
    input  logic                  halt_clear_valid,
    input  logic [    RING_W-1:0] halt_clear_ring,
    output logic [RING_IDX_W-1:0] state_head       [NUM_RINGS],
    output logic [RING_IDX_W-1:0] state_tail       [NUM_RINGS],
    output logic                  state_halted     [NUM_RINGS],
    output logic [           7:0] state_halt_cause [NUM_RINGS],
    output logic [  CREDIT_W-1:0] state_outstanding[NUM_RINGS],
    output logic                  halt_event_valid,
    output logic [    RING_W-1:0] halt_event_ring,

    output logic                   ar_valid,
    input  logic                   ar_ready,
    output logic [CLIENT_ID_W-1:0] ar_id,
    output logic [     ADDR_W-1:0] ar_addr,
    output logic [      LEN_W-1:0] ar_len,
    output logic [     SIZE_W-1:0] ar_size,
    input  logic                   r_valid,
    input  logic [CLIENT_ID_W-1:0] r_id,
    input  logic [     DATA_W-1:0] r_data,
    input  logic [            1:0] r_resp,
    input  logic                   r_last,

    output logic               open_valid,
    input  logic               open_ready,
    output logic [  RID_W-1:0] open_rid,
    output logic [ RING_W-1:0] open_ring,
    output logic [       15:0] open_cpl_tag,
    output logic [       63:0] open_cpl_va,
    output logic [PASID_W-1:0] open_pasid,
    output logic               open_irq,
    output logic               open_immediate,
    output logic [        7:0] open_status,
    output logic [        7:0] open_detail,

    output logic               request_valid,
    input  logic               request_ready,
    output logic [  RID_W-1:0] request_rid,
    output logic [ RING_W-1:0] request_ring,
    output logic [        7:0] request_opcode,
    output logic [DRIVE_W-1:0] request_drive,
    output logic [       31:0] request_nsid,
    output logic [       63:0] request_slba,
    output logic [  NLB_W-1:0] request_nlb,
    output logic [       63:0] request_dst_va,
    output logic [PASID_W-1:0] request_pasid,
    output logic [       63:0] request_cpl_va,
    output logic               request_sgl,
    output logic [       12:0] request_sgl_bytes,
    output logic               request_contain_phase,

    input  logic              release_valid,
    output logic              release_ready,
    input  logic [ RID_W-1:0] release_rid_value,
    input  logic [RING_W-1:0] release_ring,

    input  logic              halt_valid,
    output logic              halt_ready,
    input  logic [RING_W-1:0] halt_ring,
    input  logic [       7:0] halt_cause
);
  vgd_cfg_if cfg ();
  vgd_contain_if contain ();

  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) begin
      contain.contained[d] = drive_contained[d];
      contain.phase[d] = drive_phase[d];
    end
  end
  vgd_ring_ctrl_if ring_ctrl ();
  vgd_axi_rd_if mem_rd ();
  vgd_stream_if #(.T(request_t)) request ();
  vgd_stream_if #(.T(request_open_t)) open ();
  vgd_stream_if #(.T(rid_release_t)) release_rid ();
  vgd_stream_if #(.T(ring_halt_t)) halt ();

  // configuration
  assign cfg.enable = cfg_enable;
  assign cfg.aperture_base = '0;
  assign cfg.hbm_base = '0;
  assign cfg.hbm_limit = '0;
  assign cfg.replay_limit = '0;
  assign cfg.prg_credits = '0;
  assign cfg.flush_on_quiesce = 1'b0;
  assign cfg.hysteresis = '0;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    assign cfg.ring[r].base = ring_base[r];
    assign cfg.ring[r].size_log2 = ring_size[r];
    assign cfg.ring[r].pasid = ring_pasid[r];
    assign cfg.ring[r].weight = ring_weight[r];
    assign cfg.ring[r].credit = ring_credit[r];
    assign cfg.ring[r].enable = ring_enable[r];
    assign cfg.ring_irq_enable[r] = ring_irq_enable[r];
    assign state_head[r] = ring_ctrl.head[r];
    assign state_tail[r] = ring_ctrl.tail[r];
    assign state_halted[r] = ring_ctrl.halted[r];
    assign state_halt_cause[r] = ring_ctrl.halt_cause[r];
    assign state_outstanding[r] = ring_ctrl.outstanding[r];
  end

  for (genvar d = 0; d < NUM_DRIVES; d++) begin : g_drive
    assign cfg.drive_enable[d] = drive_enable[d];
    assign cfg.drive_ns_count[d] = drive_ns_count[d];
    assign cfg.drive_lba_shift[d] = drive_lba_shift[d];
  end

  // ring control
  assign ring_ctrl.doorbell_valid = doorbell_valid;
  assign ring_ctrl.doorbell_ring = doorbell_ring;
  assign ring_ctrl.doorbell_tail = doorbell_tail;
  assign ring_ctrl.head_write_valid = head_write_valid;
  assign ring_ctrl.head_write_ring = head_write_ring;
  assign ring_ctrl.head_write_value = head_write_value;
  assign ring_ctrl.halt_clear_valid = halt_clear_valid;
  assign ring_ctrl.halt_clear_ring = halt_clear_ring;
  assign halt_event_valid = ring_ctrl.halt_event_valid;
  assign halt_event_ring = ring_ctrl.halt_event_ring;

  // descriptor reads
  assign ar_valid = mem_rd.ar_valid;
  assign mem_rd.ar_ready = ar_ready;
  assign ar_id = mem_rd.ar_id;
  assign ar_addr = mem_rd.ar_addr;
  assign ar_len = mem_rd.ar_len;
  assign ar_size = mem_rd.ar_size;
  assign mem_rd.r_valid = r_valid;
  assign mem_rd.r_id = r_id;
  assign mem_rd.r_data = r_data;
  assign mem_rd.r_resp = r_resp;
  assign mem_rd.r_last = r_last;

  // outputs toward the completion engine and splitter
  assign open_valid = open.valid;
  assign open.ready = open_ready;
  assign open_rid = open.data.rid;
  assign open_ring = open.data.ring;
  assign open_cpl_tag = open.data.cpl_tag;
  assign open_cpl_va = open.data.cpl_va;
  assign open_pasid = open.data.pasid;
  assign open_irq = open.data.irq;
  assign open_immediate = open.data.immediate;
  assign open_status = open.data.status;
  assign open_detail = open.data.detail;

  assign request_valid = request.valid;
  assign request.ready = request_ready;
  assign request_rid = request.data.rid;
  assign request_ring = request.data.ring;
  assign request_opcode = request.data.opcode;
  assign request_drive = request.data.drive;
  assign request_nsid = request.data.nsid;
  assign request_slba = request.data.slba;
  assign request_nlb = request.data.nlb;
  assign request_dst_va = request.data.dst_va;
  assign request_pasid = request.data.pasid;
  assign request_cpl_va = request.data.cpl_va;
  assign request_sgl = request.data.sgl;
  assign request_sgl_bytes = request.data.sgl_bytes;
  assign request_contain_phase = request.data.contain_phase;

  assign release_rid.valid = release_valid;
  assign release_ready = release_rid.ready;
  assign release_rid.data.rid = release_rid_value;
  assign release_rid.data.ring = release_ring;

  assign halt.valid = halt_valid;
  assign halt_ready = halt.ready;
  assign halt.data.ring = halt_ring;
  assign halt.data.cause = halt_cause;

  assign write_path = WRITE_PATH;

  vgd_ring #(
      .WRITE_PATH(WRITE_PATH)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .ring_ctrl(ring_ctrl),
      .mem_rd(mem_rd),
      .request(request),
      .open(open),
      .release_rid(release_rid),
      .halt(halt),
      .contain(contain)
  );

  logic unused_cfg;
  assign unused_cfg = ^{mem_rd.ar_user};
endmodule
