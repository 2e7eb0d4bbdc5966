module tb_sgl_top
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [63:12] hbm_base,
    input logic [63:12] hbm_limit,

    input logic                          start_valid,
    input sgl_start_t                    start,
    input logic                          segment_valid,
    input sgl_segment_t                  segment,
    input logic                          take_valid,
    input logic         [SGL_SLOT_W-1:0] take_slot,
    input logic                          resume_valid,
    input logic         [SGL_SLOT_W-1:0] resume_slot,
    input logic                          finish_valid,
    input logic         [SGL_SLOT_W-1:0] finish_slot,

    output logic                       elem_valid,
    output sgl_elem_t                  elem,
    output logic      [ SGL_SLOTS-1:0] slot_free,
    output logic      [NUM_DRIVES-1:0] drive_full,
    output logic      [ SGL_SLOTS-1:0] elem_ready,

    output logic       xlate_req_valid,
    input  logic       xlate_req_ready,
    output xlate_req_t xlate_req,
    input  logic       xlate_rsp_valid,
    input  xlate_rsp_t xlate_rsp,

    output logic               release_mem_valid,
    input  logic               release_mem_ready,
    output logic [EPOCH_W-1:0] release_mem_epoch,
    output logic               release_up_valid,
    input  logic               release_up_ready,
    output logic [EPOCH_W-1:0] release_up_epoch,

    output logic                   mem_ar_valid,
    input  logic                   mem_ar_ready,
    output logic [CLIENT_ID_W-1:0] mem_ar_id,
    output logic [     ADDR_W-1:0] mem_ar_addr,
    output logic [      LEN_W-1:0] mem_ar_len,
    output logic [     SIZE_W-1:0] mem_ar_size,
    input  logic                   mem_r_valid,
    input  logic [CLIENT_ID_W-1:0] mem_r_id,
    input  logic [     DATA_W-1:0] mem_r_data,
    input  logic [            1:0] mem_r_resp,

    output logic                   up_ar_valid,
    input  logic                   up_ar_ready,
    output logic [CLIENT_ID_W-1:0] up_ar_id,
    output logic [     ADDR_W-1:0] up_ar_addr,
    output logic [      LEN_W-1:0] up_ar_len,
    output logic [     SIZE_W-1:0] up_ar_size,
    output logic [  UP_USER_W-1:0] up_ar_user,
    input  logic                   up_r_valid,
    input  logic [CLIENT_ID_W-1:0] up_r_id,
    input  logic [     DATA_W-1:0] up_r_data,
    input  logic [            1:0] up_r_resp,

    output logic idle
);
  vgd_cfg_if cfg ();
  vgd_sgl_if walk ();
  vgd_xlate_if xlate ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_mem ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_up ();
  vgd_axi_rd_if #(
      .ID_W  (CLIENT_ID_W),
      .USER_W(1)
  ) mem_rd ();
  vgd_axi_rd_if #(
      .ID_W  (CLIENT_ID_W),
      .USER_W(UP_USER_W)
  ) up_rd ();

  assign cfg.hbm_base = hbm_base;
  assign cfg.hbm_limit = hbm_limit;

  assign walk.start_valid = start_valid;
  assign walk.start = start;
  assign walk.segment_valid = segment_valid;
  assign walk.segment = segment;
  assign walk.take_valid = take_valid;
  assign walk.take_slot = take_slot;
  assign walk.resume_valid = resume_valid;
  assign walk.resume_slot = resume_slot;
  assign walk.finish_valid = finish_valid;
  assign walk.finish_slot = finish_slot;
  assign elem_valid = walk.elem_valid;
  assign elem = walk.elem;
  assign slot_free = walk.slot_free;
  assign drive_full = walk.drive_full;
  assign elem_ready = walk.elem_ready;

  assign xlate_req_valid = xlate.req_valid;
  assign xlate.req_ready = xlate_req_ready;
  assign xlate_req = xlate.req;
  assign xlate.rsp_valid = xlate_rsp_valid;
  assign xlate.rsp = xlate_rsp;

  assign release_mem_valid = release_mem.valid;
  assign release_mem.ready = release_mem_ready;
  assign release_mem_epoch = release_mem.data;
  assign release_up_valid = release_up.valid;
  assign release_up.ready = release_up_ready;
  assign release_up_epoch = release_up.data;

  assign mem_ar_valid = mem_rd.ar_valid;
  assign mem_rd.ar_ready = mem_ar_ready;
  assign mem_ar_id = mem_rd.ar_id;
  assign mem_ar_addr = mem_rd.ar_addr;
  assign mem_ar_len = mem_rd.ar_len;
  assign mem_ar_size = mem_rd.ar_size;
  assign mem_rd.r_valid = mem_r_valid;
  assign mem_rd.r_id = mem_r_id;
  assign mem_rd.r_data = mem_r_data;
  assign mem_rd.r_resp = mem_r_resp;
  assign mem_rd.r_last = 1'b1;

  assign up_ar_valid = up_rd.ar_valid;
  assign up_rd.ar_ready = up_ar_ready;
  assign up_ar_id = up_rd.ar_id;
  assign up_ar_addr = up_rd.ar_addr;
  assign up_ar_len = up_rd.ar_len;
  assign up_ar_size = up_rd.ar_size;
  assign up_ar_user = up_rd.ar_user;
  assign up_rd.r_valid = up_r_valid;
  assign up_rd.r_id = up_r_id;
  assign up_rd.r_data = up_r_data;
  assign up_rd.r_resp = up_r_resp;
  assign up_rd.r_last = 1'b1;

  vgd_sgl u_sgl (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.sgl),
      .walk(walk.walker),
      .xlate(xlate.client),
      .release_mem(release_mem.source),
      .release_up(release_up.source),
      .mem_rd(mem_rd.master),
      .up_rd(up_rd.master),
      .idle(idle)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_mem_user;
  assign unused_mem_user = mem_rd.ar_user;
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
