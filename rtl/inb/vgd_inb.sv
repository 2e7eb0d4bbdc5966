module vgd_inb
  import vgd_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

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

    vgd_cfg_if.inb       cfg,
    vgd_tag_if.reader    tag_write,
    vgd_utlb_if.inbound  utlb,
    vgd_stream_if.source release_mem,
    vgd_stream_if.source release_up,
    vgd_stream_if.sink   fence_arm,
    vgd_stream_if.source fence_done,
    vgd_stream_if.source cqe,
    vgd_stream_if.source aperture_read,
    vgd_stream_if.sink   aperture_rdata,
    vgd_stream_if.source wrp_read,
    vgd_stream_if.sink   wrp_rdata,
    vgd_stream_if.sink   read_mark,
    vgd_axi_wr_if.master mem_wr,
    vgd_axi_wr_if.master up_wr,
    vgd_stats_if.inbound stats,
    vgd_stream_if.sink   abort_mark,
    vgd_contain_if.unit  contain,

    output logic idle
);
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
  logic [15:0] drive_requester[NUM_DRIVES];
  logic [SQ_IDX_W-1:0] drive_depth_m1[NUM_DRIVES];

  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) begin
      drive_enable[d] = cfg.drive_enable[d];
      drive_requester[d] = cfg.drive_requester[d];
      drive_depth_m1[d] = cfg.drive_depth_m1[d];
    end
  end

  // containment as seen in the previous cycle, taken with each handshake
  logic [NUM_DRIVES-1:0] contained;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) contained <= '0;
    else contained <= contain.contained;
  end

  // hit pipeline
  logic [TAG_W-1:0] write_lookup_tag;
  logic write_lookup_live;
  logic write_lookup_discard;
  logic inc_valid;
  logic [TAG_W-1:0] inc_tag;
  logic [TAG_W-1:0] fence_lookup_tag;
  logic fence_lookup_fenced;
  logic fence_waiting;
  logic count_pending;
  logic decided_valid;
  logic decided_ready;
  vgd_inb_pkg::decided_t decided;

  logic decode_busy;
  logic write_busy;
  logic stage_busy;
  logic mem_busy;
  logic up_busy;
  logic count_busy;
  logic read_busy;

  vgd_inb_decode #(
      .WRITE_PATH(WRITE_PATH)
  ) u_decode (
      .clk(clk),
      .rst_n(unit_rst_n),
      .running(running),
      .aw_valid(s_axi_awvalid),
      .aw_ready(s_axi_awready),
      .aw_id(s_axi_awid),
      .aw_addr(s_axi_awaddr),
      .aw_len(s_axi_awlen),
      .aw_size(s_axi_awsize),
      .aw_burst(s_axi_awburst),
      .aw_user(s_axi_awuser),
      .aperture_base(cfg.aperture_base),
      .hbm_base(cfg.hbm_base),
      .hbm_limit(cfg.hbm_limit),
      .drive_enable(drive_enable),
      .drive_requester(drive_requester),
      .drive_depth_m1(drive_depth_m1),
      .contained(contained),
      .tag_write_valid(tag_write.valid),
      .tag_write(tag_write.data),
      .lookup_tag(write_lookup_tag),
      .lookup_live(write_lookup_live),
      .lookup_discard(write_lookup_discard),
      .utlb_valid(utlb.lookup_valid),
      .utlb_request(utlb.lookup),
      .utlb_hit(utlb.lookup_hit),
      .utlb_ppn(utlb.lookup_ppn),
      .utlb_epoch(utlb.lookup_epoch),
      .inc_valid(inc_valid),
      .inc_tag(inc_tag),
      .fence_lookup_tag(fence_lookup_tag),
      .fence_lookup_fenced(fence_lookup_fenced),
      .fence_waiting(fence_waiting),
      .count_pending(count_pending),
      .decided_valid(decided_valid),
      .decided_ready(decided_ready),
      .decided(decided),
      .busy(decode_busy)
  );

  // write data and responses
  logic stage_valid;
  logic stage_ready;
  logic stage_first;
  logic write_reject;
  logic b_valid;

  vgd_inb_write u_write (
      .clk(clk),
      .rst_n(unit_rst_n),
      .decided_valid(decided_valid),
      .decided_ready(decided_ready),
      .decided(decided),
      .w_valid(s_axi_wvalid),
      .w_ready(s_axi_wready),
      .w_data(s_axi_wdata),
      .w_strb(s_axi_wstrb),
      .w_last(s_axi_wlast),
      .b_valid(b_valid),
      .b_ready(s_axi_bready),
      .b_id(s_axi_bid),
      .b_resp(s_axi_bresp),
      .stage_valid(stage_valid),
      .stage_ready(stage_ready),
      .stage_first(stage_first),
      .cqe_valid(cqe.valid),
      .cqe_ready(cqe.ready),
      .cqe(cqe.data),
      .reject(write_reject),
      .busy(write_busy)
  );

  // staging
  logic late_release_valid;
  logic late_release_ready;
  logic [EPOCH_W-1:0] late_release_epoch;
  logic start_valid[2];
  logic start_ready[2];
  logic [ADDR_W-1:0] start_addr;
  logic [LEN_W-1:0] start_len;
  logic [TAG_W-1:0] start_tag;
  logic [EPOCH_W-1:0] start_epoch;
  logic beat_valid[2];
  logic [$clog2(vgd_inb_pkg::OUT_BEATS+1)-1:0] beat_count[2];
  logic [DATA_W-1:0] beat_data;
  logic [STRB_W-1:0] beat_strb;
  logic beat_last;
  logic dec_valid[3];
  logic dec_ready[3];
  logic [TAG_W-1:0] dec_tag[3];
  logic dec_mark[3];

  vgd_inb_stage u_stage (
      .clk(clk),
      .rst_n(unit_rst_n),
      .hbm_base(cfg.hbm_base),
      .hbm_limit(cfg.hbm_limit),
      .beat_valid(stage_valid),
      .beat_ready(stage_ready),
      .beat_first(stage_first),
      .beat_last(s_axi_wlast),
      .beat_data(s_axi_wdata),
      .beat_strb(s_axi_wstrb),
      .burst(decided),
      .miss_valid(utlb.miss_valid),
      .miss_ready(utlb.miss_ready),
      .miss(utlb.miss),
      .fill_valid(utlb.fill_valid),
      .fill(utlb.fill),
      .late_release_valid(late_release_valid),
      .late_release_ready(late_release_ready),
      .late_release_epoch(late_release_epoch),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start_addr(start_addr),
      .start_len(start_len),
      .start_tag(start_tag),
      .start_epoch(start_epoch),
      .out_valid(beat_valid),
      .out_count(beat_count),
      .out_data(beat_data),
      .out_strb(beat_strb),
      .out_last(beat_last),
      .discard_valid(dec_valid[2]),
      .discard_ready(dec_ready[2]),
      .discard_tag(dec_tag[2]),
      .busy(stage_busy)
  );

  assign s_axi_bvalid = b_valid;
  assign dec_mark[2]  = 1'b1;

  // output masters
  logic mem_release_valid;
  logic [EPOCH_W-1:0] mem_release_epoch;
  logic up_release_valid;
  logic [EPOCH_W-1:0] up_release_epoch;
  logic mem_aw_valid;
  logic mem_w_valid;
  logic up_aw_valid;
  logic up_w_valid;

  vgd_inb_issue #(
      .USER_W(1),
      .USER  (1'b0)
  ) u_mem (
      .clk(clk),
      .rst_n(unit_rst_n),
      .start_valid(start_valid[0]),
      .start_ready(start_ready[0]),
      .start_addr(start_addr),
      .start_len(start_len),
      .start_tag(start_tag),
      .start_epoch(start_epoch),
      .beat_valid(beat_valid[0]),
      .beat_count(beat_count[0]),
      .beat_data(beat_data),
      .beat_strb(beat_strb),
      .beat_last(beat_last),
      .aw_valid(mem_aw_valid),
      .aw_ready(mem_wr.aw_ready),
      .aw_id(mem_wr.aw_id),
      .aw_addr(mem_wr.aw_addr),
      .aw_len(mem_wr.aw_len),
      .aw_size(mem_wr.aw_size),
      .aw_user(mem_wr.aw_user),
      .w_valid(mem_w_valid),
      .w_ready(mem_wr.w_ready),
      .w_data(mem_wr.w_data),
      .w_strb(mem_wr.w_strb),
      .w_last(mem_wr.w_last),
      .b_valid(mem_wr.b_valid),
      .b_id(mem_wr.b_id),
      .b_resp(mem_wr.b_resp),
      .release_valid(mem_release_valid),
      .release_epoch(mem_release_epoch),
      .dec_valid(dec_valid[0]),
      .dec_ready(dec_ready[0]),
      .dec_tag(dec_tag[0]),
      .dec_mark(dec_mark[0]),
      .busy(mem_busy)
  );

  vgd_inb_issue #(
      .USER_W(UP_USER_W),
      .USER  (AT_TRANSLATED)
  ) u_up (
      .clk(clk),
      .rst_n(unit_rst_n),
      .start_valid(start_valid[1]),
      .start_ready(start_ready[1]),
      .start_addr(start_addr),
      .start_len(start_len),
      .start_tag(start_tag),
      .start_epoch(start_epoch),
      .beat_valid(beat_valid[1]),
      .beat_count(beat_count[1]),
      .beat_data(beat_data),
      .beat_strb(beat_strb),
      .beat_last(beat_last),
      .aw_valid(up_aw_valid),
      .aw_ready(up_wr.aw_ready),
      .aw_id(up_wr.aw_id),
      .aw_addr(up_wr.aw_addr),
      .aw_len(up_wr.aw_len),
      .aw_size(up_wr.aw_size),
      .aw_user(up_wr.aw_user),
      .w_valid(up_w_valid),
      .w_ready(up_wr.w_ready),
      .w_data(up_wr.w_data),
      .w_strb(up_wr.w_strb),
      .w_last(up_wr.w_last),
      .b_valid(up_wr.b_valid),
      .b_id(up_wr.b_id),
      .b_resp(up_wr.b_resp),
      .release_valid(up_release_valid),
      .release_epoch(up_release_epoch),
      .dec_valid(dec_valid[1]),
      .dec_ready(dec_ready[1]),
      .dec_tag(dec_tag[1]),
      .dec_mark(dec_mark[1]),
      .busy(up_busy)
  );

  assign mem_wr.aw_valid = mem_aw_valid;
  assign mem_wr.w_valid  = mem_w_valid;
  assign up_wr.aw_valid  = up_aw_valid;
  assign up_wr.w_valid   = up_w_valid;

  // epoch releases; a late release takes whichever port is idle
  always_comb begin
    release_mem.valid = mem_release_valid || late_release_valid;
    release_mem.data = mem_release_valid ? mem_release_epoch : late_release_epoch;
    release_up.valid = up_release_valid || (late_release_valid && mem_release_valid);
    release_up.data = up_release_valid ? up_release_epoch : late_release_epoch;
    late_release_ready = !mem_release_valid || !up_release_valid;
  end

  // counters and fence
  logic read_lookup_live[3];
  logic [DRIVE_W-1:0] read_lookup_drive[3];
  logic [TAG_W-1:0] read_lookup_tag[3];
  logic read_lookup_discard;
  logic fence_done_valid;
  logic replay_mark;
  logic read_mark_valid;
  logic read_mark_ready;
  logic fence_arm_ready;

  vgd_inb_count #(
      .WRITE_PATH(WRITE_PATH)
  ) u_count (
      .clk(clk),
      .rst_n(unit_rst_n),
      .tag_write_valid(tag_write.valid),
      .tag_write_tag(tag_write.data.tag),
      .tag_write_drive(tag_write.data.entry.drive),
      .tag_write_generation(tag_write.data.entry.generation),
      .abort_valid(abort_mark.valid && abort_mark.ready),
      .abort(abort_mark.data),
      .read_mark_valid(read_mark_valid),
      .read_mark_ready(read_mark_ready),
      .read_mark(read_mark.data),
      .inc_valid(inc_valid),
      .inc_tag(inc_tag),
      .count_pending(count_pending),
      .fence_lookup_tag(fence_lookup_tag),
      .fence_lookup_fenced(fence_lookup_fenced),
      .fence_waiting(fence_waiting),
      .fence_arm_valid(fence_arm.valid && running),
      .fence_arm_ready(fence_arm_ready),
      .fence_arm_tag(fence_arm.data),
      .dec_valid(dec_valid),
      .dec_ready(dec_ready),
      .dec_tag(dec_tag),
      .dec_mark(dec_mark),
      .fence_done_valid(fence_done_valid),
      .fence_done_ready(fence_done.ready),
      .fence_done_tag(fence_done.data.tag),
      .fence_done_replay(fence_done.data.replay),
      .write_lookup_tag(write_lookup_tag),
      .write_lookup_live(write_lookup_live),
      .write_lookup_discard(write_lookup_discard),
      .read_lookup_tag(read_lookup_tag),
      .read_lookup_live(read_lookup_live),
      .read_lookup_drive(read_lookup_drive),
      .read_lookup_discard(read_lookup_discard),
      .replay_mark(replay_mark),
      .busy(count_busy)
  );

  // the counters are ready in reset, so the input handshakes wait for running
  assign fence_arm.ready = fence_arm_ready && running;
  assign fence_done.valid = fence_done_valid;
  assign abort_mark.ready = running;

  // aperture reads
  logic read_reject;
  logic read_refuse;
  logic source_valid;
  logic source_beat_valid;
  logic source_beat_ready;

  vgd_inb_read #(
      .WRITE_PATH(WRITE_PATH)
  ) u_read (
      .clk(clk),
      .rst_n(unit_rst_n),
      .running(running),
      .ar_valid(s_axi_arvalid),
      .ar_ready(s_axi_arready),
      .ar_id(s_axi_arid),
      .ar_addr(s_axi_araddr),
      .ar_len(s_axi_arlen),
      .ar_size(s_axi_arsize),
      .ar_burst(s_axi_arburst),
      .ar_user(s_axi_aruser),
      .r_valid(s_axi_rvalid),
      .r_ready(s_axi_rready),
      .r_id(s_axi_rid),
      .r_data(s_axi_rdata),
      .r_resp(s_axi_rresp),
      .r_last(s_axi_rlast),
      .aperture_base(cfg.aperture_base),
      .drive_enable(drive_enable),
      .drive_requester(drive_requester),
      .drive_depth_m1(drive_depth_m1),
      .contained(contained),
      .tag_write_valid(tag_write.valid),
      .tag_write_tag(tag_write.data.tag),
      .tag_write_sgl(tag_write.data.entry.sgl),
      .lookup_tag(read_lookup_tag),
      .lookup_live(read_lookup_live),
      .lookup_drive(read_lookup_drive),
      .lookup_discard(read_lookup_discard),
      .request_valid(aperture_read.valid),
      .request_ready(aperture_read.ready),
      .request(aperture_read.data),
      .beat_valid(aperture_rdata.valid),
      .beat_ready(aperture_rdata.ready),
      .beat(aperture_rdata.data),
      .source_valid(source_valid),
      .source_ready(wrp_read.ready),
      .source(wrp_read.data),
      .source_beat_valid(source_beat_valid),
      .source_beat_ready(source_beat_ready),
      .source_beat(wrp_rdata.data),
      .reject(read_reject),
      .refuse(read_refuse),
      .busy(read_busy)
  );

  // The data-window lookup lengthens the read decode, so the read-write build registers the read
  // refusals before they reach the counter below.
  logic read_reject_count;
  logic read_refuse_count;
  logic reject_work;

  if (WRITE_PATH) begin : g_reject_stage
    always_ff @(posedge clk) begin
      if (!unit_rst_n) begin
        read_reject_count <= 1'b0;
        read_refuse_count <= 1'b0;
      end else begin
        read_reject_count <= read_reject;
        read_refuse_count <= read_refuse;
      end
    end

    assign reject_work = read_reject_count || read_refuse_count;
  end else begin : g_reject_direct
    assign read_reject_count = read_reject;
    assign read_refuse_count = read_refuse;
    assign reject_work = 1'b0;
  end

  // refusals from both channels can meet in one cycle, so the pulses are queued
  logic        write_reject_held;
  logic [15:0] rejects_pending;
  logic        reject_sent;

  // The write refusal comes late from the decode queue, so it is registered first. It is sent
  // straight from that register when nothing waits, which keeps the pulse on its old cycle.
  assign reject_sent = rejects_pending != '0 || write_reject_held;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      write_reject_held <= 1'b0;
      rejects_pending <= '0;
      stats.reject <= 1'b0;
    end else begin
      write_reject_held <= write_reject;
      rejects_pending <= rejects_pending + 16'(write_reject_held) + 16'(read_reject_count)
          + 16'(read_refuse_count) - 16'(reject_sent);
      stats.reject <= reject_sent;
    end
  end

  assign stats.replay_mark = replay_mark;

  // write-path channels
  logic source_work;

  if (WRITE_PATH) begin : g_source
    assign wrp_read.valid = source_valid;
    assign source_beat_valid = wrp_rdata.valid;
    assign wrp_rdata.ready = source_beat_ready;
    assign read_mark_valid = read_mark.valid && running;
    assign read_mark.ready = read_mark_ready && running;
    assign source_work = wrp_read.valid || wrp_rdata.valid || read_mark.valid;
  end else begin : g_no_source
    assign wrp_read.valid = 1'b0;
    assign source_beat_valid = 1'b0;
    assign wrp_rdata.ready = 1'b0;
    assign read_mark_valid = 1'b0;
    assign read_mark.ready = 1'b0;
    assign source_work = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_source;
    assign unused_source = ^{source_valid, source_beat_ready, read_mark_ready, wrp_rdata.valid,
        read_mark.valid};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // power manager idle
  logic work_now;
  logic work_last;

  assign work_now = decode_busy || write_busy || stage_busy || mem_busy || up_busy || count_busy ||
      read_busy || reject_sent || stats.reject || replay_mark || s_axi_awvalid ||
      s_axi_wvalid || s_axi_arvalid || s_axi_bvalid || s_axi_rvalid || tag_write.valid ||
      utlb.lookup_valid || utlb.miss_valid || utlb.fill_valid || release_mem.valid ||
      release_up.valid || fence_arm.valid || fence_done.valid || cqe.valid || aperture_read.valid ||
      aperture_rdata.valid || mem_wr.aw_valid || mem_wr.w_valid || mem_wr.b_valid ||
      up_wr.aw_valid || up_wr.w_valid || up_wr.b_valid || abort_mark.valid || source_work ||
      reject_work;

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
