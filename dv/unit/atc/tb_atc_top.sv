module tb_atc_top
  import vgd_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic                 pre_req_valid,
    output logic                 pre_req_ready,
    input  logic [MISS_ID_W-1:0] pre_req_id,
    input  logic [  PASID_W-1:0] pre_req_pasid,
    input  logic [    VPN_W-1:0] pre_req_vpn,
    input  logic                 pre_req_need_write,
    input  logic                 pre_req_pin,
    input  logic                 pre_req_fresh,
    output logic                 pre_rsp_valid,
    output logic [MISS_ID_W-1:0] pre_rsp_id,
    output logic [          1:0] pre_rsp_result,
    output logic [    VPN_W-1:0] pre_rsp_ppn,
    output logic [          1:0] pre_rsp_page_size,
    output logic [   SLOT_W-1:0] pre_rsp_slot,
    output logic [  EPOCH_W-1:0] pre_rsp_epoch,

    input  logic                 record_req_valid,
    output logic                 record_req_ready,
    input  logic [MISS_ID_W-1:0] record_req_id,
    input  logic [  PASID_W-1:0] record_req_pasid,
    input  logic [    VPN_W-1:0] record_req_vpn,
    input  logic                 record_req_need_write,
    input  logic                 record_req_fresh,
    output logic                 record_rsp_valid,
    output logic [MISS_ID_W-1:0] record_rsp_id,
    output logic [          1:0] record_rsp_result,
    output logic [    VPN_W-1:0] record_rsp_ppn,
    output logic [          1:0] record_rsp_page_size,
    output logic [  EPOCH_W-1:0] record_rsp_epoch,

    input  logic                 walk_req_valid,
    output logic                 walk_req_ready,
    input  logic [MISS_ID_W-1:0] walk_req_id,
    input  logic [  PASID_W-1:0] walk_req_pasid,
    input  logic [    VPN_W-1:0] walk_req_vpn,
    input  logic                 walk_req_fresh,
    output logic                 walk_rsp_valid,
    output logic [MISS_ID_W-1:0] walk_rsp_id,
    output logic [          1:0] walk_rsp_result,
    output logic [    VPN_W-1:0] walk_rsp_ppn,
    output logic [          1:0] walk_rsp_page_size,
    output logic [  EPOCH_W-1:0] walk_rsp_epoch,

    input  logic               lookup_valid,
    input  logic [DRIVE_W-1:0] lookup_stream,
    input  logic [PASID_W-1:0] lookup_pasid,
    input  logic [  VPN_W-1:0] lookup_vpn,
    input  logic [        1:0] lookup_page_size,
    output logic               lookup_hit,
    output logic [  VPN_W-1:0] lookup_ppn,
    output logic [EPOCH_W-1:0] lookup_epoch,

    input  logic                miss_valid,
    output logic                miss_ready,
    input  logic [TICKET_W-1:0] miss_ticket,
    input  logic [ DRIVE_W-1:0] miss_stream,
    input  logic [ PASID_W-1:0] miss_pasid,
    input  logic [   VPN_W-1:0] miss_vpn,
    input  logic [         1:0] miss_page_size,
    output logic                fill_valid,
    output logic [TICKET_W-1:0] fill_ticket,
    output logic [         1:0] fill_result,
    output logic [   VPN_W-1:0] fill_ppn,
    output logic [ EPOCH_W-1:0] fill_epoch,

    input  logic              unpin_split_valid,
    output logic              unpin_split_ready,
    input  logic [SLOT_W-1:0] unpin_split_slot,
    input  logic              unpin_cpl_valid,
    output logic              unpin_cpl_ready,
    input  logic [SLOT_W-1:0] unpin_cpl_slot,

    input  logic               release_mem_valid,
    input  logic [EPOCH_W-1:0] release_mem_epoch,
    input  logic               release_up_valid,
    input  logic [EPOCH_W-1:0] release_up_epoch,
    input  logic               release_record_valid,
    input  logic [EPOCH_W-1:0] release_record_epoch,
    output logic               release_ready,
    input  logic               release_walk_mem_valid,
    input  logic [EPOCH_W-1:0] release_walk_mem_epoch,
    input  logic               release_walk_up_valid,
    input  logic [EPOCH_W-1:0] release_walk_up_epoch,
    output logic               release_walk_ready,

    input  logic                  work_valid,
    output logic                  work_ready,
    input  logic [           1:0] work_kind,
    input  logic [     SET_W-1:0] work_set,
    input  logic                  work_pasid_valid,
    input  logic [   PASID_W-1:0] work_pasid,
    input  logic [     VPN_W-1:0] work_vpn,
    input  logic [           5:0] work_size_log2,
    input  logic                  work_first,
    output logic                  work_done,
    input  logic                  advance,
    output logic [   EPOCH_W-1:0] epoch,
    output logic [NUM_EPOCHS-1:0] epoch_idle,

    output logic                   write_path,
    input  logic                   read_lookup_valid,
    input  logic [    DRIVE_W-1:0] read_lookup_stream,
    input  logic [    PASID_W-1:0] read_lookup_pasid,
    input  logic [      VPN_W-1:0] read_lookup_vpn,
    input  logic [            1:0] read_lookup_page_size,
    output logic                   read_lookup_hit,
    output logic [      VPN_W-1:0] read_lookup_ppn,
    output logic [    EPOCH_W-1:0] read_lookup_epoch,
    input  logic                   read_miss_valid,
    output logic                   read_miss_ready,
    input  logic [RXLATE_ID_W-1:0] read_miss_id,
    input  logic [    DRIVE_W-1:0] read_miss_stream,
    input  logic [    PASID_W-1:0] read_miss_pasid,
    input  logic [      VPN_W-1:0] read_miss_vpn,
    input  logic [            1:0] read_miss_page_size,
    output logic                   read_answer_valid,
    output logic [RXLATE_ID_W-1:0] read_answer_id,
    output logic [            1:0] read_answer_result,
    output logic [      VPN_W-1:0] read_answer_ppn,
    output logic [    EPOCH_W-1:0] read_answer_epoch,
    input  logic                   release_read_mem_valid,
    input  logic [    EPOCH_W-1:0] release_read_mem_epoch,
    input  logic                   release_read_up_valid,
    input  logic [    EPOCH_W-1:0] release_read_up_epoch,
    output logic                   release_read_ready,

    input  logic flush,
    output logic flush_done,
    output logic idle,

    output logic                 treq_valid,
    input  logic                 treq_ready,
    output logic [MISS_ID_W-1:0] treq_id,
    output logic                 treq_pasid_valid,
    output logic [  PASID_W-1:0] treq_pasid,
    output logic [    VPN_W-1:0] treq_vpn,
    output logic                 treq_no_write,
    input  logic                 tcpl_valid,
    output logic                 tcpl_ready,
    input  logic [MISS_ID_W-1:0] tcpl_id,
    input  logic [          1:0] tcpl_status,
    input  logic [    VPN_W-1:0] tcpl_ppn,
    input  logic [          1:0] tcpl_page_size,
    input  logic                 tcpl_read,
    input  logic                 tcpl_write
);
  vgd_xlate_if pre ();
  vgd_xlate_if record ();
  vgd_xlate_if walk ();
  vgd_utlb_if utlb ();
  vgd_inv_if inv ();
  vgd_stream_if #(.T(logic [SLOT_W-1:0])) unpin_split ();
  vgd_stream_if #(.T(logic [SLOT_W-1:0])) unpin_cpl ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_mem ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_up ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_record ();
  vgd_read_xlate_if read_xlate ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_read_mem ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_read_up ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_walk_mem ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_walk_up ();
  ats_treq_t treq;
  ats_tcpl_t tcpl;
  logic ats_treq_valid_w;

  // pre-translation port
  assign pre.req_valid = pre_req_valid;
  assign pre.req.id = pre_req_id;
  assign pre.req.pasid = pre_req_pasid;
  assign pre.req.vpn = pre_req_vpn;
  assign pre.req.need_write = pre_req_need_write;
  assign pre.req.pin = pre_req_pin;
  assign pre.req.fresh = pre_req_fresh;
  assign pre_req_ready = pre.req_ready;
  assign pre_rsp_valid = pre.rsp_valid;
  assign pre_rsp_id = pre.rsp.id;
  assign pre_rsp_result = pre.rsp.result;
  assign pre_rsp_ppn = pre.rsp.ppn;
  assign pre_rsp_page_size = pre.rsp.page_size;
  assign pre_rsp_slot = pre.rsp.slot;
  assign pre_rsp_epoch = pre.rsp.epoch;

  // record port
  assign record.req_valid = record_req_valid;
  assign record.req.id = record_req_id;
  assign record.req.pasid = record_req_pasid;
  assign record.req.vpn = record_req_vpn;
  assign record.req.need_write = record_req_need_write;
  assign record.req.pin = 1'b0;
  assign record.req.fresh = record_req_fresh;
  assign record_req_ready = record.req_ready;
  assign record_rsp_valid = record.rsp_valid;
  assign record_rsp_id = record.rsp.id;
  assign record_rsp_result = record.rsp.result;
  assign record_rsp_ppn = record.rsp.ppn;
  assign record_rsp_page_size = record.rsp.page_size;
  assign record_rsp_epoch = record.rsp.epoch;

  // walker port, driven as the walker does: no write permission, no pin
  assign walk.req_valid = walk_req_valid;
  assign walk.req.id = walk_req_id;
  assign walk.req.pasid = walk_req_pasid;
  assign walk.req.vpn = walk_req_vpn;
  assign walk.req.need_write = 1'b0;
  assign walk.req.pin = 1'b0;
  assign walk.req.fresh = walk_req_fresh;
  assign walk_req_ready = walk.req_ready;
  assign walk_rsp_valid = walk.rsp_valid;
  assign walk_rsp_id = walk.rsp.id;
  assign walk_rsp_result = walk.rsp.result;
  assign walk_rsp_ppn = walk.rsp.ppn;
  assign walk_rsp_page_size = walk.rsp.page_size;
  assign walk_rsp_epoch = walk.rsp.epoch;

  // inbound
  assign utlb.lookup_valid = lookup_valid;
  assign utlb.lookup.stream = lookup_stream;
  assign utlb.lookup.pasid = lookup_pasid;
  assign utlb.lookup.vpn = lookup_vpn;
  assign utlb.lookup.page_size = page_size_e'(lookup_page_size);
  assign lookup_hit = utlb.lookup_hit;
  assign lookup_ppn = utlb.lookup_ppn;
  assign lookup_epoch = utlb.lookup_epoch;
  assign utlb.miss_valid = miss_valid;
  assign utlb.miss.ticket = miss_ticket;
  assign utlb.miss.stream = miss_stream;
  assign utlb.miss.pasid = miss_pasid;
  assign utlb.miss.vpn = miss_vpn;
  assign utlb.miss.page_size = page_size_e'(miss_page_size);
  assign miss_ready = utlb.miss_ready;
  assign fill_valid = utlb.fill_valid;
  assign fill_ticket = utlb.fill.ticket;
  assign fill_result = utlb.fill.result;
  assign fill_ppn = utlb.fill.ppn;
  assign fill_epoch = utlb.fill.epoch;

  // pins and releases
  assign unpin_split.valid = unpin_split_valid;
  assign unpin_split.data = unpin_split_slot;
  assign unpin_split_ready = unpin_split.ready;
  assign unpin_cpl.valid = unpin_cpl_valid;
  assign unpin_cpl.data = unpin_cpl_slot;
  assign unpin_cpl_ready = unpin_cpl.ready;
  assign release_mem.valid = release_mem_valid;
  assign release_mem.data = release_mem_epoch;
  assign release_up.valid = release_up_valid;
  assign release_up.data = release_up_epoch;
  assign release_record.valid = release_record_valid;
  assign release_record.data = release_record_epoch;
  assign release_ready = release_mem.ready && release_up.ready && release_record.ready;
  assign release_walk_mem.valid = release_walk_mem_valid;
  assign release_walk_mem.data = release_walk_mem_epoch;
  assign release_walk_up.valid = release_walk_up_valid;
  assign release_walk_up.data = release_walk_up_epoch;
  assign release_walk_ready = release_walk_mem.ready && release_walk_up.ready;

  // write path
  assign write_path = WRITE_PATH;
  assign read_xlate.lookup_valid = read_lookup_valid;
  assign read_xlate.lookup.stream = read_lookup_stream;
  assign read_xlate.lookup.pasid = read_lookup_pasid;
  assign read_xlate.lookup.vpn = read_lookup_vpn;
  assign read_xlate.lookup.page_size = page_size_e'(read_lookup_page_size);
  assign read_lookup_hit = read_xlate.lookup_hit;
  assign read_lookup_ppn = read_xlate.lookup_ppn;
  assign read_lookup_epoch = read_xlate.lookup_epoch;
  assign read_xlate.miss_valid = read_miss_valid;
  assign read_xlate.miss.id = read_miss_id;
  assign read_xlate.miss.stream = read_miss_stream;
  assign read_xlate.miss.pasid = read_miss_pasid;
  assign read_xlate.miss.vpn = read_miss_vpn;
  assign read_xlate.miss.page_size = page_size_e'(read_miss_page_size);
  assign read_miss_ready = read_xlate.miss_ready;
  assign read_answer_valid = read_xlate.answer_valid;
  assign read_answer_id = read_xlate.answer.id;
  assign read_answer_result = read_xlate.answer.result;
  assign read_answer_ppn = read_xlate.answer.ppn;
  assign read_answer_epoch = read_xlate.answer.epoch;
  assign release_read_mem.valid = release_read_mem_valid;
  assign release_read_mem.data = release_read_mem_epoch;
  assign release_read_up.valid = release_read_up_valid;
  assign release_read_up.data = release_read_up_epoch;
  assign release_read_ready = release_read_mem.ready && release_read_up.ready;

  // invalidation work
  assign inv.work_valid = work_valid;
  assign inv.work.kind = inv_kind_e'(work_kind);
  assign inv.work.set = work_set;
  assign inv.work.pasid_valid = work_pasid_valid;
  assign inv.work.pasid = work_pasid;
  assign inv.work.vpn = work_vpn;
  assign inv.work.size_log2 = work_size_log2;
  assign inv.work.first = work_first;
  assign inv.advance = advance;
  assign work_ready = inv.work_ready;
  assign work_done = inv.work_done;
  assign epoch = inv.epoch;
  assign epoch_idle = inv.epoch_idle;

  // agent
  assign treq_valid = ats_treq_valid_w;
  assign treq_id = treq.id;
  assign treq_pasid_valid = treq.pasid_valid;
  assign treq_pasid = treq.pasid;
  assign treq_vpn = treq.vpn;
  assign treq_no_write = treq.no_write;
  assign tcpl.id = tcpl_id;
  assign tcpl.status = tcpl_status_e'(tcpl_status);
  assign tcpl.ppn = tcpl_ppn;
  assign tcpl.page_size = page_size_e'(tcpl_page_size);
  assign tcpl.read = tcpl_read;
  assign tcpl.write = tcpl_write;

  vgd_atc #(
      .WRITE_PATH(WRITE_PATH)
  ) u_atc (
      .clk(clk),
      .rst_n(rst_n),
      .pre(pre),
      .record(record),
      .walk(walk),
      .utlb(utlb),
      .unpin_split(unpin_split),
      .unpin_cpl(unpin_cpl),
      .release_mem(release_mem),
      .release_up(release_up),
      .release_record(release_record),
      .inv(inv),
      .read_xlate(read_xlate),
      .release_read_mem(release_read_mem),
      .release_read_up(release_read_up),
      .release_walk_mem(release_walk_mem),
      .release_walk_up(release_walk_up),
      .ats_treq_valid(ats_treq_valid_w),
      .ats_treq_ready(treq_ready),
      .ats_treq(treq),
      .ats_tcpl_valid(tcpl_valid),
      .ats_tcpl_ready(tcpl_ready),
      .ats_tcpl(tcpl),
      .flush(flush),
      .flush_done(flush_done),
      .idle(idle)
  );
endmodule
