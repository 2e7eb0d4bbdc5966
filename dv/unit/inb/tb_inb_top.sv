module tb_inb_top
  import vgd_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic [63:APERTURE_SHIFT] aperture_base,
    input logic [            63:12] hbm_base,
    input logic [            63:12] hbm_limit,
    input logic [   NUM_DRIVES-1:0] drive_enable,
    input logic [16*NUM_DRIVES-1:0] drive_requester,
    input logic [ 8*NUM_DRIVES-1:0] drive_depth_m1,

    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic [  S_ID_W-1:0] s_axi_awid,
    input  logic [  ADDR_W-1:0] s_axi_awaddr,
    input  logic [   LEN_W-1:0] s_axi_awlen,
    input  logic [  SIZE_W-1:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic [S_USER_W-1:0] s_axi_awuser,
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    input  logic [  DATA_W-1:0] s_axi_wdata,
    input  logic [  STRB_W-1:0] s_axi_wstrb,
    input  logic                s_axi_wlast,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    output logic [  S_ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    input  logic [  S_ID_W-1:0] s_axi_arid,
    input  logic [  ADDR_W-1:0] s_axi_araddr,
    input  logic [   LEN_W-1:0] s_axi_arlen,
    input  logic [  SIZE_W-1:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    input  logic [S_USER_W-1:0] s_axi_aruser,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,
    output logic [  S_ID_W-1:0] s_axi_rid,
    output logic [  DATA_W-1:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,

    input logic                 tag_write_valid,
    input logic [    TAG_W-1:0] tag_write_tag,
    input logic [  DRIVE_W-1:0] tag_write_drive,
    input logic [         63:0] tag_write_va,
    input logic [CMD_LEN_W-1:0] tag_write_length,
    input logic [  PASID_W-1:0] tag_write_pasid,
    input logic [          1:0] tag_write_page_size,
    input logic [    GEN_W-1:0] tag_write_generation,

    input  logic                  abort_mark_valid,
    output logic                  abort_mark_ready,
    input  logic [     GEN_W-1:0] abort_mark_generation,
    input  logic [     TAG_W-1:0] abort_mark_tag,
    input  logic [NUM_DRIVES-1:0] contained,

    output logic                lookup_valid,
    output logic [ DRIVE_W-1:0] lookup_stream,
    output logic [ PASID_W-1:0] lookup_pasid,
    output logic [   VPN_W-1:0] lookup_vpn,
    output logic [         1:0] lookup_page_size,
    input  logic                lookup_hit,
    input  logic [   VPN_W-1:0] lookup_ppn,
    input  logic [ EPOCH_W-1:0] lookup_epoch,
    output logic                miss_valid,
    input  logic                miss_ready,
    output logic [TICKET_W-1:0] miss_ticket,
    output logic [ DRIVE_W-1:0] miss_stream,
    output logic [ PASID_W-1:0] miss_pasid,
    output logic [   VPN_W-1:0] miss_vpn,
    output logic [         1:0] miss_page_size,
    input  logic                fill_valid,
    input  logic [TICKET_W-1:0] fill_ticket,
    input  logic [         1:0] fill_result,
    input  logic [   VPN_W-1:0] fill_ppn,
    input  logic [ EPOCH_W-1:0] fill_epoch,

    output logic               release_mem_valid,
    input  logic               release_mem_ready,
    output logic [EPOCH_W-1:0] release_mem_epoch,
    output logic               release_up_valid,
    input  logic               release_up_ready,
    output logic [EPOCH_W-1:0] release_up_epoch,

    input  logic             fence_arm_valid,
    output logic             fence_arm_ready,
    input  logic [TAG_W-1:0] fence_arm_tag,
    output logic             fence_done_valid,
    input  logic             fence_done_ready,
    output logic [TAG_W-1:0] fence_done_tag,
    output logic             fence_done_replay,

    output logic                cqe_valid,
    input  logic                cqe_ready,
    output logic [ DRIVE_W-1:0] cqe_drive,
    output logic                cqe_admin,
    output logic [SQ_IDX_W-1:0] cqe_slot,
    output logic [   CQE_W-1:0] cqe_entry,

    output logic                      read_valid,
    input  logic                      read_ready,
    output logic [        S_ID_W-1:0] read_id,
    output logic [       DRIVE_W-1:0] read_drive,
    output logic [APERTURE_SHIFT-1:0] read_offset,
    output logic [         LEN_W-1:0] read_len,
    input  logic                      rdata_valid,
    output logic                      rdata_ready,
    input  logic [        S_ID_W-1:0] rdata_id,
    input  logic [        DATA_W-1:0] rdata_data,
    input  logic [               1:0] rdata_resp,
    input  logic                      rdata_last,

    output logic                    wrp_read_valid,
    input  logic                    wrp_read_ready,
    output logic [      S_ID_W-1:0] wrp_read_id,
    output logic [     DRIVE_W-1:0] wrp_read_stream,
    output logic [       TAG_W-1:0] wrp_read_tag,
    output logic [WINDOW_SHIFT-1:0] wrp_read_offset,
    output logic [             1:0] wrp_read_len,
    output logic                    wrp_read_discard,
    input  logic                    wrp_rdata_valid,
    output logic                    wrp_rdata_ready,
    input  logic [      S_ID_W-1:0] wrp_rdata_id,
    input  logic [      DATA_W-1:0] wrp_rdata_data,
    input  logic [             1:0] wrp_rdata_resp,
    input  logic                    wrp_rdata_last,
    input  logic                    wrp_rdata_refused,
    input  logic                    read_mark_valid,
    output logic                    read_mark_ready,
    input  logic [       GEN_W-1:0] read_mark_generation,
    input  logic [       TAG_W-1:0] read_mark_tag,
    input  logic [             7:0] tag_write_opcode,
    input  logic                    tag_write_sgl,

    output logic                   mem_aw_valid,
    input  logic                   mem_aw_ready,
    output logic [CLIENT_ID_W-1:0] mem_aw_id,
    output logic [     ADDR_W-1:0] mem_aw_addr,
    output logic [      LEN_W-1:0] mem_aw_len,
    output logic [     SIZE_W-1:0] mem_aw_size,
    output logic [            1:0] mem_aw_user,
    output logic                   mem_w_valid,
    input  logic                   mem_w_ready,
    output logic [     DATA_W-1:0] mem_w_data,
    output logic [     STRB_W-1:0] mem_w_strb,
    output logic                   mem_w_last,
    input  logic                   mem_b_valid,
    input  logic [CLIENT_ID_W-1:0] mem_b_id,
    input  logic [            1:0] mem_b_resp,

    output logic                   up_aw_valid,
    input  logic                   up_aw_ready,
    output logic [CLIENT_ID_W-1:0] up_aw_id,
    output logic [     ADDR_W-1:0] up_aw_addr,
    output logic [      LEN_W-1:0] up_aw_len,
    output logic [     SIZE_W-1:0] up_aw_size,
    output logic [            1:0] up_aw_user,
    output logic                   up_w_valid,
    input  logic                   up_w_ready,
    output logic [     DATA_W-1:0] up_w_data,
    output logic [     STRB_W-1:0] up_w_strb,
    output logic                   up_w_last,
    input  logic                   up_b_valid,
    input  logic [CLIENT_ID_W-1:0] up_b_id,
    input  logic [            1:0] up_b_resp,

    output logic stats_reject,
    output logic stats_replay_mark
);
  vgd_cfg_if cfg ();
  vgd_tag_if tag_write ();
  vgd_utlb_if utlb ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_mem ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_up ();
  vgd_stream_if #(.T(logic [TAG_W-1:0])) fence_arm ();
  vgd_stream_if #(.T(fence_done_t)) fence_done ();
  vgd_stream_if #(.T(cqe_write_t)) cqe ();
  vgd_stream_if #(.T(aperture_read_t)) aperture_read ();
  vgd_stream_if #(.T(aperture_beat_t)) aperture_rdata ();
  vgd_stream_if #(.T(wrp_read_t)) wrp_read ();
  vgd_stream_if #(.T(wrp_beat_t)) wrp_rdata ();
  vgd_stream_if #(.T(cid_t)) read_mark ();
  vgd_axi_wr_if mem_wr ();
  vgd_axi_wr_if #(.USER_W(UP_USER_W)) up_wr ();
  vgd_stats_if stats ();
  vgd_stream_if #(.T(cid_t)) abort_mark ();
  vgd_contain_if contain ();

  // configuration
  always_comb begin
    cfg.enable = 1'b1;
    cfg.aperture_base = aperture_base;
    cfg.hbm_base = hbm_base;
    cfg.hbm_limit = hbm_limit;
    cfg.replay_limit = REPLAY_LIMIT_RESET;
    cfg.prg_credits = PRG_CREDITS_RESET;
    cfg.flush_on_quiesce = 1'b0;
    cfg.hysteresis = HYSTERESIS_RESET;
    for (int d = 0; d < NUM_DRIVES; d++) begin
      cfg.drive_enable[d] = drive_enable[d];
      cfg.drive_requester[d] = drive_requester[16*d+:16];
      cfg.drive_depth_m1[d] = drive_depth_m1[8*d+:SQ_IDX_W];
    end
  end

  // tag table writes
  always_comb begin
    tag_write.valid = tag_write_valid;
    tag_write.data = '0;
    tag_write.data.tag = tag_write_tag;
    tag_write.data.entry.drive = tag_write_drive;
    tag_write.data.entry.opcode = tag_write_opcode;
    tag_write.data.entry.sgl = tag_write_sgl;
    tag_write.data.entry.va = tag_write_va;
    tag_write.data.entry.length = tag_write_length;
    tag_write.data.entry.pasid = tag_write_pasid;
    tag_write.data.entry.page_size = page_size_e'(tag_write_page_size);
    tag_write.data.entry.generation = tag_write_generation;
  end

  // recovery neighbour
  assign abort_mark.valid = abort_mark_valid;
  assign abort_mark.data.generation = abort_mark_generation;
  assign abort_mark.data.tag = abort_mark_tag;
  assign abort_mark_ready = abort_mark.ready;
  assign contain.contained = contained;

  // translation neighbour
  assign lookup_valid = utlb.lookup_valid;
  assign lookup_stream = utlb.lookup.stream;
  assign lookup_pasid = utlb.lookup.pasid;
  assign lookup_vpn = utlb.lookup.vpn;
  assign lookup_page_size = utlb.lookup.page_size;
  assign utlb.lookup_hit = lookup_hit;
  assign utlb.lookup_ppn = lookup_ppn;
  assign utlb.lookup_epoch = lookup_epoch;
  assign miss_valid = utlb.miss_valid;
  assign utlb.miss_ready = miss_ready;
  assign miss_ticket = utlb.miss.ticket;
  assign miss_stream = utlb.miss.stream;
  assign miss_pasid = utlb.miss.pasid;
  assign miss_vpn = utlb.miss.vpn;
  assign miss_page_size = utlb.miss.page_size;
  assign utlb.fill_valid = fill_valid;
  assign utlb.fill.ticket = fill_ticket;
  assign utlb.fill.result = xlate_result_e'(fill_result);
  assign utlb.fill.ppn = fill_ppn;
  assign utlb.fill.epoch = fill_epoch;

  assign release_mem_valid = release_mem.valid;
  assign release_mem.ready = release_mem_ready;
  assign release_mem_epoch = release_mem.data;
  assign release_up_valid = release_up.valid;
  assign release_up.ready = release_up_ready;
  assign release_up_epoch = release_up.data;

  // completion neighbour
  assign fence_arm.valid = fence_arm_valid;
  assign fence_arm.data = fence_arm_tag;
  assign fence_arm_ready = fence_arm.ready;
  assign fence_done_valid = fence_done.valid;
  assign fence_done.ready = fence_done_ready;
  assign fence_done_tag = fence_done.data.tag;
  assign fence_done_replay = fence_done.data.replay;
  assign cqe_valid = cqe.valid;
  assign cqe.ready = cqe_ready;
  assign cqe_drive = cqe.data.drive;
  assign cqe_admin = cqe.data.admin;
  assign cqe_slot = cqe.data.slot;
  assign cqe_entry = cqe.data.entry;

  // submission neighbour
  assign read_valid = aperture_read.valid;
  assign aperture_read.ready = read_ready;
  assign read_id = aperture_read.data.id;
  assign read_drive = aperture_read.data.drive;
  assign read_offset = aperture_read.data.offset;
  assign read_len = aperture_read.data.len;
  assign aperture_rdata.valid = rdata_valid;
  assign rdata_ready = aperture_rdata.ready;
  assign aperture_rdata.data.id = rdata_id;
  assign aperture_rdata.data.data = rdata_data;
  assign aperture_rdata.data.resp = rdata_resp;
  assign aperture_rdata.data.last = rdata_last;

  // write-path neighbour
  assign wrp_read_valid = wrp_read.valid;
  assign wrp_read.ready = wrp_read_ready;
  assign wrp_read_id = wrp_read.data.id;
  assign wrp_read_stream = wrp_read.data.stream;
  assign wrp_read_tag = wrp_read.data.tag;
  assign wrp_read_offset = wrp_read.data.offset;
  assign wrp_read_len = wrp_read.data.len;
  assign wrp_read_discard = wrp_read.data.discard;
  assign wrp_rdata.valid = wrp_rdata_valid;
  assign wrp_rdata_ready = wrp_rdata.ready;
  assign wrp_rdata.data.id = wrp_rdata_id;
  assign wrp_rdata.data.data = wrp_rdata_data;
  assign wrp_rdata.data.resp = wrp_rdata_resp;
  assign wrp_rdata.data.last = wrp_rdata_last;
  assign wrp_rdata.data.refused = wrp_rdata_refused;
  assign read_mark.valid = read_mark_valid;
  assign read_mark.data.generation = read_mark_generation;
  assign read_mark.data.tag = read_mark_tag;
  assign read_mark_ready = read_mark.ready;

  // output masters
  assign mem_aw_valid = mem_wr.aw_valid;
  assign mem_wr.aw_ready = mem_aw_ready;
  assign mem_aw_id = mem_wr.aw_id;
  assign mem_aw_addr = mem_wr.aw_addr;
  assign mem_aw_len = mem_wr.aw_len;
  assign mem_aw_size = mem_wr.aw_size;
  assign mem_aw_user = {1'b0, mem_wr.aw_user};
  assign mem_w_valid = mem_wr.w_valid;
  assign mem_wr.w_ready = mem_w_ready;
  assign mem_w_data = mem_wr.w_data;
  assign mem_w_strb = mem_wr.w_strb;
  assign mem_w_last = mem_wr.w_last;
  assign mem_wr.b_valid = mem_b_valid;
  assign mem_wr.b_id = mem_b_id;
  assign mem_wr.b_resp = mem_b_resp;

  assign up_aw_valid = up_wr.aw_valid;
  assign up_wr.aw_ready = up_aw_ready;
  assign up_aw_id = up_wr.aw_id;
  assign up_aw_addr = up_wr.aw_addr;
  assign up_aw_len = up_wr.aw_len;
  assign up_aw_size = up_wr.aw_size;
  assign up_aw_user = up_wr.aw_user;
  assign up_w_valid = up_wr.w_valid;
  assign up_wr.w_ready = up_w_ready;
  assign up_w_data = up_wr.w_data;
  assign up_w_strb = up_wr.w_strb;
  assign up_w_last = up_wr.w_last;
  assign up_wr.b_valid = up_b_valid;
  assign up_wr.b_id = up_b_id;
  assign up_wr.b_resp = up_b_resp;

  assign stats_reject = stats.reject;
  assign stats_replay_mark = stats.replay_mark;

  vgd_inb #(
      .WRITE_PATH(WRITE_PATH)
  ) u_inb (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awuser(s_axi_awuser),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_aruser(s_axi_aruser),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .cfg(cfg),
      .tag_write(tag_write),
      .utlb(utlb),
      .release_mem(release_mem),
      .release_up(release_up),
      .fence_arm(fence_arm),
      .fence_done(fence_done),
      .cqe(cqe),
      .aperture_read(aperture_read),
      .aperture_rdata(aperture_rdata),
      .wrp_read(wrp_read),
      .wrp_rdata(wrp_rdata),
      .read_mark(read_mark),
      .mem_wr(mem_wr),
      .up_wr(up_wr),
      .stats(stats),
      .abort_mark(abort_mark),
      .contain(contain)
  );
endmodule
