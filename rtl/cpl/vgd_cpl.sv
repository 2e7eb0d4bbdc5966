module vgd_cpl
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    vgd_cfg_if.cpl          cfg,
    vgd_stream_if.sink      open,
    vgd_stream_if.sink      cut,
    vgd_tag_if.reader       tag_write,
    vgd_stream_if.sink      cqe,
    vgd_stream_if.source    fence_arm,
    vgd_stream_if.sink      fence_done,
    vgd_stream_if.source    tag_free,
    vgd_stream_if.source    unpin,
    vgd_xlate_if.client     record,
    vgd_stream_if.source    record_page_req,
    vgd_stream_if.sink      record_page_rsp,
    vgd_stream_if.source    release_record,
    vgd_stream_if.source    sq_head,
    vgd_stream_if.source    admin_cqe,
    vgd_stream_if.source    irq,
    vgd_stream_if.source    release_rid,
    vgd_stream_if.source    halt,
    vgd_axi_wr_if.master    mem_wr,
    vgd_axi_wr_if.master    up_wr,
    vgd_stats_if.completion stats,
    vgd_stream_if.source    replay,
    vgd_stream_if.sink      replay_end,
    vgd_stream_if.sink      recovery,
    vgd_stream_if.source    cqe_seen,
    vgd_stream_if.source    abort_cqe,

    output logic idle
);
  localparam int unsigned STATUS_FIELD_W = 15;
  localparam int unsigned QUEUES = 2 * NUM_DRIVES;
  localparam int unsigned QUEUE_W = $clog2(QUEUES);

  // reset, registered at the unit boundary
  logic unit_rst_n;
  logic running;

  vgd_reset_reg u_reset (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n),
      .running(running)
  );

  // configuration
  logic [NUM_DRIVES-1:0] drive_enable;
  logic [NUM_DRIVES-1:0][SQ_IDX_W-1:0] drive_depth_m1;
  logic [NUM_DRIVES-1:0][63:2] cq_doorbell;
  logic [NUM_DRIVES-1:0][63:2] acq_doorbell;
  logic [NUM_RINGS-1:0] ring_irq_enable;

  // inputs behind skid buffers
  logic open_in_ready;
  logic open_valid;
  logic open_ready;
  request_open_t open_data;
  logic cut_in_ready;
  logic cut_valid;
  logic cut_ready;
  cut_t cut_data;
  logic end_in_ready;
  logic end_valid;
  logic end_ready;
  replay_end_t end_data;
  logic event_in_ready;
  logic event_valid;
  logic event_ready;
  recovery_event_t event_data;

  // completion queues
  logic entry_valid;
  logic entry_ready;
  logic entry_admin;
  logic [DRIVE_W-1:0] entry_drive;
  logic [CQE_W-1:0] entry_data;
  logic [QUEUES-1:0] doorbell_request;
  logic [QUEUES-1:0][SQ_IDX_W-1:0] doorbell_head;
  logic doorbell_issue;
  logic [QUEUE_W-1:0] doorbell_issue_queue;
  logic doorbell_done;
  logic [QUEUE_W-1:0] doorbell_done_queue;

  // tag events
  logic status_valid;
  logic status_ready;
  logic [RID_W-1:0] status_rid;
  logic [TAG_W-1:0] status_tag;
  logic [STATUS_FIELD_W-1:0] status_field;
  logic done_valid;
  logic done_ready;
  logic [RID_W-1:0] done_rid;
  logic [TAG_W-1:0] done_tag;
  logic done_replay;
  logic [STATUS_FIELD_W-1:0] done_retry;
  logic done_aborted;
  logic done_contained;
  logic sq_head_valid;
  logic admin_cqe_valid;
  logic abort_cqe_valid;
  logic cqe_seen_valid;
  logic tag_free_valid;
  logic replay_push_valid;
  replay_t replay_push;
  logic replay_valid;
  logic replay_overflow;
  logic unpin_valid;
  logic fence_arm_valid;

  // finished requests
  logic finish_valid;
  logic finish_ready;
  logic [RID_W-1:0] finish_rid;
  logic [RING_W-1:0] finish_ring;
  logic [15:0] finish_cpl_tag;
  logic [63:4] finish_cpl_va;
  logic [PASID_W-1:0] finish_pasid;
  logic finish_irq;
  logic [7:0] finish_status;
  logic [7:0] finish_detail;
  logic [STATUS_FIELD_W-1:0] finish_nvme_status;
  logic finish_drop;
  logic table_underflow;
  logic table_overflow;

  // record and doorbell writes
  logic xlate_valid;
  logic mem_aw_valid;
  logic mem_w_valid;
  logic [RECORD_W-1:0] mem_w_word;
  logic up_aw_valid;
  logic up_w_valid;
  logic [RECORD_W-1:0] up_w_word;
  logic release_record_valid;
  logic irq_valid;
  logic halt_valid;
  logic release_rid_valid;
  logic unexpected_answer;
  logic unexpected_response;
  logic unexpected_page_response;

  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) begin
      drive_enable[d] = cfg.drive_enable[d];
      drive_depth_m1[d] = cfg.drive_depth_m1[d];
      cq_doorbell[d] = cfg.drive_cq_doorbell[d];
      acq_doorbell[d] = cfg.drive_acq_doorbell[d];
    end
  end

  assign ring_irq_enable = cfg.ring_irq_enable;

  vgd_skid #(
      .WIDTH($bits(request_open_t))
  ) u_open_skid (
      .clk(clk),
      .rst_n(unit_rst_n),
      .in_valid(open.valid && running),
      .in_ready(open_in_ready),
      .in_data(open.data),
      .out_valid(open_valid),
      .out_ready(open_ready),
      .out_data(open_data)
  );

  vgd_skid #(
      .WIDTH($bits(cut_t))
  ) u_cut_skid (
      .clk(clk),
      .rst_n(unit_rst_n),
      .in_valid(cut.valid && running),
      .in_ready(cut_in_ready),
      .in_data(cut.data),
      .out_valid(cut_valid),
      .out_ready(cut_ready),
      .out_data(cut_data)
  );

  vgd_skid #(
      .WIDTH($bits(replay_end_t))
  ) u_end_skid (
      .clk(clk),
      .rst_n(unit_rst_n),
      .in_valid(replay_end.valid && running),
      .in_ready(end_in_ready),
      .in_data(replay_end.data),
      .out_valid(end_valid),
      .out_ready(end_ready),
      .out_data(end_data)
  );

  vgd_skid #(
      .WIDTH($bits(recovery_event_t))
  ) u_event_skid (
      .clk(clk),
      .rst_n(unit_rst_n),
      .in_valid(recovery.valid && running),
      .in_ready(event_in_ready),
      .in_data(recovery.data),
      .out_valid(event_valid),
      .out_ready(event_ready),
      .out_data(event_data)
  );

  assign open.ready = open_in_ready && running;
  assign cut.ready = cut_in_ready && running;
  assign replay_end.ready = end_in_ready && running;
  assign recovery.ready = event_in_ready && running;
  assign cqe.ready = running;

  logic cq_pending;
  logic tag_busy;
  logic req_busy;
  logic record_busy;

  vgd_cpl_cq u_cq (
      .clk(clk),
      .rst_n(unit_rst_n),
      .drive_enable(drive_enable),
      .drive_depth_m1(drive_depth_m1),
      .write_valid(cqe.valid && running),
      .write_entry(cqe.data),
      .entry_valid(entry_valid),
      .entry_ready(entry_ready),
      .entry_admin(entry_admin),
      .entry_drive(entry_drive),
      .entry_data(entry_data),
      .doorbell_request(doorbell_request),
      .doorbell_head(doorbell_head),
      .doorbell_issue(doorbell_issue),
      .doorbell_issue_queue(doorbell_issue_queue),
      .doorbell_done(doorbell_done),
      .doorbell_done_queue(doorbell_done_queue),
      .pending(cq_pending)
  );

  vgd_cpl_tag u_tag (
      .clk(clk),
      .rst_n(unit_rst_n),
      .running(running),
      .tag_write_valid(tag_write.valid),
      .tag_write(tag_write.data),
      .entry_valid(entry_valid),
      .entry_ready(entry_ready),
      .entry_admin(entry_admin),
      .entry_drive(entry_drive),
      .entry_data(entry_data),
      .event_valid(event_valid),
      .event_ready(event_ready),
      .event_data(event_data),
      .sq_head_valid(sq_head_valid),
      .sq_head_ready(sq_head.ready),
      .sq_head(sq_head.data),
      .admin_cqe_valid(admin_cqe_valid),
      .admin_cqe_ready(admin_cqe.ready),
      .admin_cqe(admin_cqe.data),
      .abort_cqe_valid(abort_cqe_valid),
      .abort_cqe_ready(abort_cqe.ready),
      .abort_cqe(abort_cqe.data),
      .cqe_seen_valid(cqe_seen_valid),
      .cqe_seen_ready(cqe_seen.ready),
      .cqe_seen(cqe_seen.data),
      .status_valid(status_valid),
      .status_ready(status_ready),
      .status_rid(status_rid),
      .status_tag(status_tag),
      .status_field(status_field),
      .stale_cqe(stats.stale_cqe),
      .duplicate_cqe(stats.duplicate_cqe),
      .fence_valid(fence_done.valid),
      .fence_ready(fence_done.ready),
      .fence(fence_done.data),
      .unpin_valid(unpin_valid),
      .unpin_ready(unpin.ready),
      .unpin(unpin.data),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_rid(done_rid),
      .done_tag(done_tag),
      .done_replay(done_replay),
      .done_retry(done_retry),
      .done_aborted(done_aborted),
      .done_contained(done_contained),
      .busy(tag_busy)
  );

  vgd_cpl_req u_req (
      .clk(clk),
      .rst_n(unit_rst_n),
      .replay_limit(cfg.replay_limit),
      .open_valid(open_valid),
      .open_ready(open_ready),
      .open(open_data),
      .cut_valid(cut_valid),
      .cut_ready(cut_ready),
      .cut(cut_data),
      .status_valid(status_valid),
      .status_ready(status_ready),
      .status_rid(status_rid),
      .status_tag(status_tag),
      .status_field(status_field),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_rid(done_rid),
      .done_tag(done_tag),
      .done_replay(done_replay),
      .done_retry(done_retry),
      .done_aborted(done_aborted),
      .done_contained(done_contained),
      .end_valid(end_valid),
      .end_ready(end_ready),
      .replay_end(end_data),
      .fence_arm_valid(fence_arm_valid),
      .fence_arm_ready(fence_arm.ready),
      .fence_arm(fence_arm.data),
      .tag_free_valid(tag_free_valid),
      .tag_free_ready(tag_free.ready),
      .tag_free(tag_free.data),
      .replay_valid(replay_push_valid),
      .replay(replay_push),
      .finish_valid(finish_valid),
      .finish_ready(finish_ready),
      .finish_rid(finish_rid),
      .finish_ring(finish_ring),
      .finish_cpl_tag(finish_cpl_tag),
      .finish_cpl_va(finish_cpl_va),
      .finish_pasid(finish_pasid),
      .finish_irq(finish_irq),
      .finish_status(finish_status),
      .finish_detail(finish_detail),
      .finish_nvme_status(finish_nvme_status),
      .finish_drop(finish_drop),
      .underflow(table_underflow),
      .overflow(table_overflow),
      .busy(req_busy)
  );

  vgd_cpl_replay u_replay (
      .clk(clk),
      .rst_n(unit_rst_n),
      .push_valid(replay_push_valid),
      .push(replay_push),
      .replay_valid(replay_valid),
      .replay_ready(replay.ready),
      .replay(replay.data),
      .overflow(replay_overflow)
  );

  vgd_cpl_record u_record (
      .clk(clk),
      .rst_n(unit_rst_n),
      .running(running),
      .hbm_base(cfg.hbm_base),
      .hbm_limit(cfg.hbm_limit),
      .ring_irq_enable(ring_irq_enable),
      .cq_doorbell(cq_doorbell),
      .acq_doorbell(acq_doorbell),
      .finish_valid(finish_valid),
      .finish_ready(finish_ready),
      .finish_rid(finish_rid),
      .finish_ring(finish_ring),
      .finish_cpl_tag(finish_cpl_tag),
      .finish_cpl_va(finish_cpl_va),
      .finish_pasid(finish_pasid),
      .finish_irq(finish_irq),
      .finish_status(finish_status),
      .finish_detail(finish_detail),
      .finish_nvme_status(finish_nvme_status),
      .finish_drop(finish_drop),
      .doorbell_request(doorbell_request),
      .doorbell_head(doorbell_head),
      .doorbell_issue(doorbell_issue),
      .doorbell_issue_queue(doorbell_issue_queue),
      .doorbell_done(doorbell_done),
      .doorbell_done_queue(doorbell_done_queue),
      .xlate_valid(xlate_valid),
      .xlate_ready(record.req_ready),
      .xlate(record.req),
      .answer_valid(record.rsp_valid),
      .answer(record.rsp),
      .page_req(record_page_req),
      .page_rsp(record_page_rsp),
      .mem_aw_valid(mem_aw_valid),
      .mem_aw_ready(mem_wr.aw_ready),
      .mem_aw_id(mem_wr.aw_id),
      .mem_aw_addr(mem_wr.aw_addr),
      .mem_w_valid(mem_w_valid),
      .mem_w_ready(mem_wr.w_ready),
      .mem_w_word(mem_w_word),
      .mem_w_strb(mem_wr.w_strb),
      .mem_b_valid(mem_wr.b_valid),
      .mem_b_id(mem_wr.b_id),
      .mem_b_resp(mem_wr.b_resp),
      .up_aw_valid(up_aw_valid),
      .up_aw_ready(up_wr.aw_ready),
      .up_aw_id(up_wr.aw_id),
      .up_aw_addr(up_wr.aw_addr),
      .up_aw_size(up_wr.aw_size),
      .up_aw_user(up_wr.aw_user),
      .up_w_valid(up_w_valid),
      .up_w_ready(up_wr.w_ready),
      .up_w_word(up_w_word),
      .up_w_strb(up_wr.w_strb),
      .up_b_valid(up_wr.b_valid),
      .up_b_id(up_wr.b_id),
      .up_b_resp(up_wr.b_resp),
      .release_record_valid(release_record_valid),
      .release_record_ready(release_record.ready),
      .release_record(release_record.data),
      .irq_valid(irq_valid),
      .irq_ready(irq.ready),
      .irq(irq.data),
      .halt_valid(halt_valid),
      .halt_ready(halt.ready),
      .halt(halt.data),
      .release_rid_valid(release_rid_valid),
      .release_rid_ready(release_rid.ready),
      .release_rid(release_rid.data),
      .unexpected_answer(unexpected_answer),
      .unexpected_response(unexpected_response),
      .unexpected_page_response(unexpected_page_response),
      .busy(record_busy)
  );

  // watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_flags;
  assign unused_flags = ^{table_underflow, table_overflow, unexpected_answer, unexpected_response,
                          unexpected_page_response, replay_overflow};
  /* verilator lint_on UNUSEDSIGNAL */

  // single-beat writes, the word repeated in every lane and picked by the strobes
  assign mem_wr.aw_len = '0;
  assign mem_wr.aw_size = SIZE_W'(BEAT_SHIFT);
  assign mem_wr.aw_user = '0;
  assign mem_wr.w_data = {(DATA_W / RECORD_W) {mem_w_word}};
  assign mem_wr.w_last = 1'b1;
  assign up_wr.aw_len = '0;
  assign up_wr.w_data = {(DATA_W / RECORD_W) {up_w_word}};
  assign up_wr.w_last = 1'b1;

  // valid outputs, every one from a queue or a register that is cleared in reset
  assign fence_arm.valid = fence_arm_valid;
  assign tag_free.valid = tag_free_valid;
  assign unpin.valid = unpin_valid;
  assign sq_head.valid = sq_head_valid;
  assign admin_cqe.valid = admin_cqe_valid;
  assign abort_cqe.valid = abort_cqe_valid;
  assign cqe_seen.valid = cqe_seen_valid;
  assign replay.valid = replay_valid;
  assign record.req_valid = xlate_valid;
  assign release_record.valid = release_record_valid;
  assign irq.valid = irq_valid;
  assign halt.valid = halt_valid;
  assign release_rid.valid = release_rid_valid;
  assign mem_wr.aw_valid = mem_aw_valid;
  assign mem_wr.w_valid = mem_w_valid;
  assign up_wr.aw_valid = up_aw_valid;
  assign up_wr.w_valid = up_w_valid;

  // power manager idle
  logic work_now;
  logic work_last;

  assign work_now = cq_pending || tag_busy || req_busy || record_busy || open.valid || cut.valid ||
      tag_write.valid || cqe.valid || fence_arm.valid || fence_done.valid || tag_free.valid ||
      unpin.valid || record.req_valid || record.rsp_valid || release_record.valid || sq_head.valid ||
      admin_cqe.valid || irq.valid || release_rid.valid || halt.valid || mem_wr.aw_valid ||
      mem_wr.w_valid || mem_wr.b_valid || up_wr.aw_valid || up_wr.w_valid || up_wr.b_valid ||
      stats.stale_cqe || stats.duplicate_cqe || replay.valid || replay_end.valid || recovery.valid ||
      cqe_seen.valid || abort_cqe.valid || record_page_req.valid || record_page_rsp.valid;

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
