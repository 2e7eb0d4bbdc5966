module tb_split_top
  import vgd_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    output logic write_path,

    input logic [           3:0] drive_lba_shift[NUM_DRIVES],
    input logic [           3:0] drive_mdts     [NUM_DRIVES],
    input logic [NUM_DRIVES-1:0] drive_sgl,

    input  logic     request_valid,
    output logic     request_ready,
    input  request_t request_data,

    output logic       xlate_req_valid,
    input  logic       xlate_req_ready,
    output xlate_req_t xlate_req,
    input  logic       xlate_rsp_valid,
    input  xlate_rsp_t xlate_rsp,

    output logic              unpin_valid,
    input  logic              unpin_ready,
    output logic [SLOT_W-1:0] unpin_data,

    output logic               reserve_valid,
    input  logic               reserve_ready,
    output logic [DRIVE_W-1:0] reserve_drive,

    output logic     command_valid,
    input  logic     command_ready,
    output command_t command_data,

    output logic       tag_write_valid,
    output tag_write_t tag_write_data,

    output logic cut_valid,
    input  logic cut_ready,
    output cut_t cut_data,

    input  logic             tag_free_valid,
    output logic             tag_free_ready,
    input  logic [TAG_W-1:0] tag_free_data,

    output logic      page_req_valid,
    input  logic      page_req_ready,
    output page_req_t page_req_data,

    input  logic      page_rsp_valid,
    output logic      page_rsp_ready,
    input  page_rsp_t page_rsp_data,

    input  logic    replay_valid,
    output logic    replay_ready,
    input  replay_t replay_data,

    output logic        replay_end_valid,
    input  logic        replay_end_ready,
    output replay_end_t replay_end_data,

    input logic [NUM_DRIVES-1:0] contained,
    input logic [NUM_DRIVES-1:0] phase,

    output logic                  walk_start_valid,
    output sgl_start_t            walk_start,
    output logic                  walk_segment_valid,
    output sgl_segment_t          walk_segment,
    output logic                  walk_take_valid,
    output logic [SGL_SLOT_W-1:0] walk_take_slot,
    output logic                  walk_resume_valid,
    output logic [SGL_SLOT_W-1:0] walk_resume_slot,
    output logic                  walk_finish_valid,
    output logic [SGL_SLOT_W-1:0] walk_finish_slot,
    input  logic                  walk_elem_valid,
    input  sgl_elem_t             walk_elem,
    input  logic [ SGL_SLOTS-1:0] walk_slot_free,
    input  logic [NUM_DRIVES-1:0] walk_drive_full,
    input  logic [ SGL_SLOTS-1:0] walk_elem_ready
);
  vgd_cfg_if cfg ();
  vgd_stream_if #(.T(request_t)) request ();
  vgd_xlate_if xlate ();
  vgd_stream_if #(.T(logic [SLOT_W-1:0])) unpin ();
  vgd_stream_if #(.T(logic [DRIVE_W-1:0])) sq_reserve ();
  vgd_stream_if #(.T(command_t)) command ();
  vgd_tag_if tag_write ();
  vgd_stream_if #(.T(cut_t)) cut ();
  vgd_stream_if #(.T(logic [TAG_W-1:0])) tag_free ();
  vgd_stream_if #(.T(page_req_t)) page_req ();
  vgd_stream_if #(.T(page_rsp_t)) page_rsp ();
  vgd_stream_if #(.T(replay_t)) replay ();
  vgd_stream_if #(.T(replay_end_t)) replay_end ();
  vgd_contain_if contain ();
  vgd_sgl_if walk ();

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
      cfg.drive_lba_shift[d] = drive_lba_shift[d];
      cfg.drive_mdts[d] = drive_mdts[d];
    end
    cfg.drive_sgl = drive_sgl;
  end

  assign request.valid = request_valid;
  assign request.data = request_data;
  assign request_ready = request.ready;
  assign xlate_req_valid = xlate.req_valid;
  assign xlate_req = xlate.req;
  assign xlate.req_ready = xlate_req_ready;
  assign xlate.rsp_valid = xlate_rsp_valid;
  assign xlate.rsp = xlate_rsp;
  assign unpin_valid = unpin.valid;
  assign unpin_data = unpin.data;
  assign unpin.ready = unpin_ready;
  assign reserve_valid = sq_reserve.valid;
  assign reserve_drive = sq_reserve.data;
  assign sq_reserve.ready = reserve_ready;
  assign command_valid = command.valid;
  assign command_data = command.data;
  assign command.ready = command_ready;
  assign tag_write_valid = tag_write.valid;
  assign tag_write_data = tag_write.data;
  assign cut_valid = cut.valid;
  assign cut_data = cut.data;
  assign cut.ready = cut_ready;
  assign tag_free.valid = tag_free_valid;
  assign tag_free.data = tag_free_data;
  assign tag_free_ready = tag_free.ready;
  assign page_req_valid = page_req.valid;
  assign page_req_data = page_req.data;
  assign page_req.ready = page_req_ready;
  assign page_rsp.valid = page_rsp_valid;
  assign page_rsp.data = page_rsp_data;
  assign page_rsp_ready = page_rsp.ready;
  assign replay.valid = replay_valid;
  assign replay.data = replay_data;
  assign replay_ready = replay.ready;
  assign replay_end_valid = replay_end.valid;
  assign replay_end_data = replay_end.data;
  assign replay_end.ready = replay_end_ready;
  assign contain.contained = contained;
  assign contain.phase = phase;
  assign write_path = WRITE_PATH;
  assign walk_start_valid = walk.start_valid;
  assign walk_start = walk.start;
  assign walk_segment_valid = walk.segment_valid;
  assign walk_segment = walk.segment;
  assign walk_take_valid = walk.take_valid;
  assign walk_take_slot = walk.take_slot;
  assign walk_resume_valid = walk.resume_valid;
  assign walk_resume_slot = walk.resume_slot;
  assign walk_finish_valid = walk.finish_valid;
  assign walk_finish_slot = walk.finish_slot;
  assign walk.elem_valid = walk_elem_valid;
  assign walk.elem = walk_elem;
  assign walk.slot_free = walk_slot_free;
  assign walk.drive_full = walk_drive_full;
  assign walk.elem_ready = walk_elem_ready;

  vgd_split #(
      .WRITE_PATH(WRITE_PATH)
  ) u_split (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .request(request),
      .xlate(xlate),
      .unpin(unpin),
      .sq_reserve(sq_reserve),
      .command(command),
      .tag_write(tag_write),
      .cut(cut),
      .tag_free(tag_free),
      .page_req(page_req),
      .page_rsp(page_rsp),
      .replay(replay),
      .replay_end(replay_end),
      .contain(contain),
      .walk(walk)
  );
endmodule
