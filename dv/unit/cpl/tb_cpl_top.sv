module tb_cpl_top
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_DRIVES-1:0] drive_enable,
    input logic [8*SQ_IDX_W-1:0] drive_depth_m1,
    input logic [         63:12] hbm_base,
    input logic [         63:12] hbm_limit,
    input logic [ NUM_RINGS-1:0] ring_irq_enable,
    input logic [          63:0] doorbell_base,
    input logic [  REPLAY_W-1:0] replay_limit,

    input  logic               open_valid,
    output logic               open_ready,
    input  logic [  RID_W-1:0] open_rid,
    input  logic [ RING_W-1:0] open_ring,
    input  logic [       15:0] open_cpl_tag,
    input  logic [       63:0] open_cpl_va,
    input  logic [PASID_W-1:0] open_pasid,
    input  logic               open_irq,
    input  logic               open_immediate,
    input  logic [        7:0] open_status,
    input  logic [        7:0] open_detail,

    input  logic             cut_valid,
    output logic             cut_ready,
    input  logic [RID_W-1:0] cut_rid,
    input  logic             cut_command,
    input  logic             cut_last,
    input  logic             cut_halt,
    input  logic [      7:0] cut_status,
    input  logic [      7:0] cut_detail,

    input logic               tw_valid,
    input logic [  TAG_W-1:0] tw_tag,
    input logic [  RID_W-1:0] tw_rid,
    input logic [DRIVE_W-1:0] tw_drive,
    input logic [  GEN_W-1:0] tw_generation,
    input logic [ SLOT_W-1:0] tw_slot,
    input logic               tw_pinned,

    input  logic                cqe_valid,
    output logic                cqe_ready,
    input  logic [ DRIVE_W-1:0] cqe_drive,
    input  logic                cqe_admin,
    input  logic [SQ_IDX_W-1:0] cqe_slot,
    input  logic [   CQE_W-1:0] cqe_entry,

    output logic              fence_arm_valid,
    input  logic              fence_arm_ready,
    output logic [ TAG_W-1:0] fence_arm_tag,
    input  logic              fence_done_valid,
    output logic              fence_done_ready,
    input  logic [ TAG_W-1:0] fence_done_tag,
    input  logic              fence_done_replay,
    output logic              tag_free_valid,
    input  logic              tag_free_ready,
    output logic [ TAG_W-1:0] tag_free_tag,
    output logic              unpin_valid,
    input  logic              unpin_ready,
    output logic [SLOT_W-1:0] unpin_slot,

    output logic                 xreq_valid,
    input  logic                 xreq_ready,
    output logic [MISS_ID_W-1:0] xreq_id,
    output logic [  PASID_W-1:0] xreq_pasid,
    output logic [    VPN_W-1:0] xreq_vpn,
    output logic                 xreq_need_write,
    output logic                 xreq_pin,
    output logic                 xreq_fresh,
    input  logic                 xrsp_valid,
    input  logic [MISS_ID_W-1:0] xrsp_id,
    input  logic [          1:0] xrsp_result,
    input  logic [    VPN_W-1:0] xrsp_ppn,
    input  logic [          1:0] xrsp_page_size,
    input  logic [  EPOCH_W-1:0] xrsp_epoch,

    output logic                    page_req_valid,
    input  logic                    page_req_ready,
    output logic [PRQ_WAITER_W-1:0] page_req_waiter,
    output logic [     PASID_W-1:0] page_req_pasid,
    output logic [       VPN_W-1:0] page_req_vpn,
    output logic                    page_req_write,
    input  logic                    page_rsp_valid,
    output logic                    page_rsp_ready,
    input  logic [PRQ_WAITER_W-1:0] page_rsp_waiter,
    input  logic                    page_rsp_success,

    output logic                release_record_valid,
    input  logic                release_record_ready,
    output logic [ EPOCH_W-1:0] release_record_epoch,
    output logic                sq_head_valid,
    input  logic                sq_head_ready,
    output logic [ DRIVE_W-1:0] sq_head_drive,
    output logic                sq_head_admin,
    output logic [SQ_IDX_W-1:0] sq_head_head,
    output logic                admin_cqe_valid,
    input  logic                admin_cqe_ready,
    output logic [ DRIVE_W-1:0] admin_cqe_drive,
    output logic [   CQE_W-1:0] admin_cqe_entry,
    output logic                irq_valid,
    input  logic                irq_ready,
    output logic [  RING_W-1:0] irq_ring,
    output logic                release_rid_valid,
    input  logic                release_rid_ready,
    output logic [   RID_W-1:0] release_rid_rid,
    output logic [  RING_W-1:0] release_rid_ring,
    output logic                halt_valid,
    input  logic                halt_ready,
    output logic [  RING_W-1:0] halt_ring,
    output logic [         7:0] halt_cause,

    output logic                   mem_aw_valid,
    input  logic                   mem_aw_ready,
    output logic [CLIENT_ID_W-1:0] mem_aw_id,
    output logic [     ADDR_W-1:0] mem_aw_addr,
    output logic [      LEN_W-1:0] mem_aw_len,
    output logic [     SIZE_W-1:0] mem_aw_size,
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
    output logic [  UP_USER_W-1:0] up_aw_user,
    output logic                   up_w_valid,
    input  logic                   up_w_ready,
    output logic [     DATA_W-1:0] up_w_data,
    output logic [     STRB_W-1:0] up_w_strb,
    output logic                   up_w_last,
    input  logic                   up_b_valid,
    input  logic [CLIENT_ID_W-1:0] up_b_id,
    input  logic [            1:0] up_b_resp,

    output logic               replay_valid,
    input  logic               replay_ready,
    output logic [  TAG_W-1:0] replay_tag,
    output logic [  RID_W-1:0] replay_rid,
    input  logic               end_valid,
    output logic               end_ready,
    input  logic [  TAG_W-1:0] end_tag,
    input  logic [  RID_W-1:0] end_rid,
    input  logic [        7:0] end_status,
    input  logic               recovery_valid,
    output logic               recovery_ready,
    input  logic [  TAG_W-1:0] recovery_tag,
    input  logic [  GEN_W-1:0] recovery_generation,
    input  logic               recovery_cancel,
    output logic               seen_valid,
    input  logic               seen_ready,
    output logic [  TAG_W-1:0] seen_tag,
    output logic               abort_cqe_valid,
    input  logic               abort_cqe_ready,
    output logic [DRIVE_W-1:0] abort_cqe_drive,
    output logic [  CQE_W-1:0] abort_cqe_entry,

    output logic stale_cqe,
    output logic duplicate_cqe,

    output logic probe_abort_meets,
    output logic idle
);
  vgd_cfg_if cfg ();
  vgd_stream_if #(.T(request_open_t)) open ();
  vgd_stream_if #(.T(cut_t)) cut ();
  vgd_tag_if tag_write ();
  vgd_stream_if #(.T(cqe_write_t)) cqe ();
  vgd_stream_if #(.T(logic [TAG_W-1:0])) fence_arm ();
  vgd_stream_if #(.T(fence_done_t)) fence_done ();
  vgd_stream_if #(.T(logic [TAG_W-1:0])) tag_free ();
  vgd_stream_if #(.T(logic [SLOT_W-1:0])) unpin ();
  vgd_xlate_if record ();
  vgd_stream_if #(.T(page_req_t)) record_page_req ();
  vgd_stream_if #(.T(page_rsp_t)) record_page_rsp ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_record ();
  vgd_stream_if #(.T(sq_head_t)) sq_head ();
  vgd_stream_if #(.T(admin_cqe_t)) admin_cqe ();
  vgd_stream_if #(.T(logic [RING_W-1:0])) irq ();
  vgd_stream_if #(.T(rid_release_t)) release_rid ();
  vgd_stream_if #(.T(ring_halt_t)) halt ();
  vgd_axi_wr_if mem_wr ();
  vgd_axi_wr_if #(.USER_W(UP_USER_W)) up_wr ();
  vgd_stats_if stats ();
  vgd_stream_if #(.T(replay_t)) replay ();
  vgd_stream_if #(.T(replay_end_t)) replay_end ();
  vgd_stream_if #(.T(recovery_event_t)) recovery ();
  vgd_stream_if #(.T(logic [TAG_W-1:0])) cqe_seen ();
  vgd_stream_if #(.T(admin_cqe_t)) abort_cqe ();

  // configuration
  assign cfg.enable = 1'b1;
  assign cfg.aperture_base = '0;
  assign cfg.hbm_base = hbm_base;
  assign cfg.hbm_limit = hbm_limit;
  assign cfg.replay_limit = replay_limit;
  assign cfg.prg_credits = '0;
  assign cfg.flush_on_quiesce = 1'b0;
  assign cfg.hysteresis = '0;
  assign cfg.ring_irq_enable = ring_irq_enable;
  for (genvar d = 0; d < NUM_DRIVES; d++) begin : g_drive
    logic [63:0] cq_address;
    logic [63:0] acq_address;
    assign cq_address  = doorbell_base + 64'(d * 16);
    assign acq_address = doorbell_base + 64'(d * 16 + 8);
    assign cfg.drive_enable[d] = drive_enable[d];
    assign cfg.drive_depth_m1[d] = drive_depth_m1[d*SQ_IDX_W+:SQ_IDX_W];
    assign cfg.drive_cq_doorbell[d] = cq_address[63:2];
    assign cfg.drive_acq_doorbell[d] = acq_address[63:2];
  end

  // streams in
  assign open.valid = open_valid;
  assign open_ready = open.ready;
  assign open.data = '{
          rid: open_rid,
          ring: open_ring,
          cpl_tag: open_cpl_tag,
          cpl_va: open_cpl_va,
          pasid: open_pasid,
          irq: open_irq,
          immediate: open_immediate,
          status: open_status,
          detail: open_detail
      };
  assign cut.valid = cut_valid;
  assign cut_ready = cut.ready;
  assign cut.data = '{
          rid: cut_rid,
          command: cut_command,
          last: cut_last,
          halt: cut_halt,
          status: cut_status,
          detail: cut_detail
      };
  assign tag_write.valid = tw_valid;
  always_comb begin
    tag_write.data = '0;
    tag_write.data.tag = tw_tag;
    tag_write.data.entry.rid = tw_rid;
    tag_write.data.entry.drive = tw_drive;
    tag_write.data.entry.generation = tw_generation;
    tag_write.data.entry.slot = tw_slot;
    tag_write.data.entry.pinned = tw_pinned;
  end
  assign cqe.valid = cqe_valid;
  assign cqe_ready = cqe.ready;
  assign cqe.data = '{drive: cqe_drive, admin: cqe_admin, slot: cqe_slot, entry: cqe_entry};
  assign fence_done.valid = fence_done_valid;
  assign fence_done_ready = fence_done.ready;
  assign fence_done.data = '{tag: fence_done_tag, replay: fence_done_replay};

  // streams out
  assign fence_arm_valid = fence_arm.valid;
  assign fence_arm.ready = fence_arm_ready;
  assign fence_arm_tag = fence_arm.data;
  assign tag_free_valid = tag_free.valid;
  assign tag_free.ready = tag_free_ready;
  assign tag_free_tag = tag_free.data;
  assign unpin_valid = unpin.valid;
  assign unpin.ready = unpin_ready;
  assign unpin_slot = unpin.data;
  assign release_record_valid = release_record.valid;
  assign release_record.ready = release_record_ready;
  assign release_record_epoch = release_record.data;
  assign sq_head_valid = sq_head.valid;
  assign sq_head.ready = sq_head_ready;
  assign sq_head_drive = sq_head.data.drive;
  assign sq_head_admin = sq_head.data.admin;
  assign sq_head_head = sq_head.data.head;
  assign admin_cqe_valid = admin_cqe.valid;
  assign admin_cqe.ready = admin_cqe_ready;
  assign admin_cqe_drive = admin_cqe.data.drive;
  assign admin_cqe_entry = admin_cqe.data.entry;
  assign irq_valid = irq.valid;
  assign irq.ready = irq_ready;
  assign irq_ring = irq.data;
  assign release_rid_valid = release_rid.valid;
  assign release_rid.ready = release_rid_ready;
  assign release_rid_rid = release_rid.data.rid;
  assign release_rid_ring = release_rid.data.ring;
  assign halt_valid = halt.valid;
  assign halt.ready = halt_ready;
  assign halt_ring = halt.data.ring;
  assign halt_cause = halt.data.cause;

  // translation
  assign xreq_valid = record.req_valid;
  assign record.req_ready = xreq_ready;
  assign xreq_id = record.req.id;
  assign xreq_pasid = record.req.pasid;
  assign xreq_vpn = record.req.vpn;
  assign xreq_need_write = record.req.need_write;
  assign xreq_pin = record.req.pin;
  assign xreq_fresh = record.req.fresh;
  assign record.rsp_valid = xrsp_valid;
  assign record.rsp = '{
          id: xrsp_id,
          result: xlate_result_e'(xrsp_result),
          ppn: xrsp_ppn,
          page_size: page_size_e'(xrsp_page_size),
          slot: '0,
          epoch: xrsp_epoch
      };

  // record page requests
  assign page_req_valid = record_page_req.valid;
  assign record_page_req.ready = page_req_ready;
  assign page_req_waiter = record_page_req.data.waiter;
  assign page_req_pasid = record_page_req.data.pasid;
  assign page_req_vpn = record_page_req.data.vpn;
  assign page_req_write = record_page_req.data.write;
  assign record_page_rsp.valid = page_rsp_valid;
  assign page_rsp_ready = record_page_rsp.ready;
  assign record_page_rsp.data = '{waiter: page_rsp_waiter, success: page_rsp_success};

  // write masters
  assign mem_aw_valid = mem_wr.aw_valid;
  assign mem_wr.aw_ready = mem_aw_ready;
  assign mem_aw_id = mem_wr.aw_id;
  assign mem_aw_addr = mem_wr.aw_addr;
  assign mem_aw_len = mem_wr.aw_len;
  assign mem_aw_size = mem_wr.aw_size;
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

  // replay and recovery
  assign replay_valid = replay.valid;
  assign replay.ready = replay_ready;
  assign replay_tag = replay.data.tag;
  assign replay_rid = replay.data.rid;
  assign replay_end.valid = end_valid;
  assign end_ready = replay_end.ready;
  assign replay_end.data = '{tag: end_tag, rid: end_rid, status: end_status};
  assign recovery.valid = recovery_valid;
  assign recovery_ready = recovery.ready;
  assign recovery.data = '{tag: recovery_tag, generation: recovery_generation, cancel: recovery_cancel};
  assign seen_valid = cqe_seen.valid;
  assign cqe_seen.ready = seen_ready;
  assign seen_tag = cqe_seen.data;
  assign abort_cqe_valid = abort_cqe.valid;
  assign abort_cqe.ready = abort_cqe_ready;
  assign abort_cqe_drive = abort_cqe.data.drive;
  assign abort_cqe_entry = abort_cqe.data.entry;

  assign stale_cqe = stats.stale_cqe;
  assign duplicate_cqe = stats.duplicate_cqe;

  // probe: an abort in the check stage in the cycle its command's fence completion retires
  assign probe_abort_meets = u_cpl.u_tag.check_valid && u_cpl.u_tag.check_event && !u_cpl.u_tag.check_cancel &&
      u_cpl.u_tag.retire_valid && u_cpl.u_tag.check_cid.tag == u_cpl.u_tag.retire_tag;

  vgd_cpl u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .open(open),
      .cut(cut),
      .tag_write(tag_write),
      .cqe(cqe),
      .fence_arm(fence_arm),
      .fence_done(fence_done),
      .tag_free(tag_free),
      .unpin(unpin),
      .record(record),
      .record_page_req(record_page_req),
      .record_page_rsp(record_page_rsp),
      .release_record(release_record),
      .sq_head(sq_head),
      .admin_cqe(admin_cqe),
      .irq(irq),
      .release_rid(release_rid),
      .halt(halt),
      .mem_wr(mem_wr),
      .up_wr(up_wr),
      .stats(stats),
      .replay(replay),
      .replay_end(replay_end),
      .recovery(recovery),
      .cqe_seen(cqe_seen),
      .abort_cqe(abort_cqe),
      .idle(idle)
  );
endmodule
