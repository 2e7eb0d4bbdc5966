module vgd_atc
  import vgd_pkg::*;
  import vgd_atc_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    vgd_cfg_if.unit     cfg,
    vgd_xlate_if.server pre,
    vgd_xlate_if.server record,
    vgd_utlb_if.atc     utlb,
    vgd_stream_if.sink  unpin_split,
    vgd_stream_if.sink  unpin_cpl,
    vgd_stream_if.sink  release_mem,
    vgd_stream_if.sink  release_up,
    vgd_stream_if.sink  release_record,
    vgd_inv_if.atc      inv,

    vgd_read_xlate_if.atc read_xlate,
    vgd_stream_if.sink    release_read_mem,
    vgd_stream_if.sink    release_read_up,

    output logic      ats_treq_valid,
    input  logic      ats_treq_ready,
    output ats_treq_t ats_treq,
    input  logic      ats_tcpl_valid,
    output logic      ats_tcpl_ready,
    input  ats_tcpl_t ats_tcpl,

    input  logic flush,
    output logic flush_done,
    output logic idle
);
  localparam int unsigned COUNT_W = 16;

  logic active;

  // lookup pipeline
  logic inv_idle;
  logic inv_busy;
  logic [MISS_ID_W:0] free_count;
  logic [2:0] reservations;
  logic grant_lookup;
  logic grant_fill_read;
  logic grant_fill_write;
  logic drain_request;
  logic [SET_W-1:0] drain_set;
  logic drain_grant;
  logic [SET_W-1:0] b_set;
  /* verilator lint_off UNUSEDSIGNAL */
  // kind and set of the work are used before this stage
  inv_work_t b_work;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [VPN_W-1:0] b_mask;
  inbound_miss_t b_inbound;
  logic b_probe_record;
  xlate_req_t b_probe_req;
  logic [ATC_WAYS-1:0] b_row_valid;
  atc_entry_t row[ATC_WAYS];
  logic [ATC_WAYS-1:0] inv_hit;
  logic [WAY_W-1:0] hit_way;
  /* verilator lint_off UNUSEDSIGNAL */
  // an answer needs only the physical page and size
  atc_entry_t hit_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic b_inv;
  logic b_global;
  logic b_drain;
  logic b_fill_answer;
  logic b_pre_answer;
  logic b_record_answer;
  logic b_inbound_miss;
  logic b_probe_miss;
  read_miss_t b_read;
  logic b_read_answer;
  logic b_read_miss;
  logic fill_match_valid;
  logic fill_match_hit;
  logic [WAY_W-1:0] fill_match_way;

  // fill
  logic fill_read_request;
  logic fill_write_request;
  logic [SET_W-1:0] fill_set;
  atc_entry_t fill_entry;
  logic fill_drop;
  logic fill_prefer_valid;
  logic [WAY_W-1:0] fill_prefer_way;
  logic [ATC_WAYS-1:0] fill_row_orphan;
  logic fill_install;
  logic [WAY_W-1:0] fill_way;
  logic [ATC_SETS-1:0][ATC_WAYS-1:0] valid;
  logic [ATC_SETS*ATC_WAYS-1:0] pinned;
  logic pin_ready;

  // answers from the waiter walk
  logic walk_valid;
  logic [WAITER_W-1:0] walk_waiter;
  xlate_result_e walk_result;
  logic [VPN_W-1:0] walk_ppn;
  page_size_e walk_size;
  logic [SLOT_W-1:0] walk_slot;
  logic walk_pin;
  logic [PASID_W-1:0] walk_pasid;
  logic [VPN_W-1:0] walk_vpn;
  logic [DRIVE_W-1:0] walk_stream;
  logic walk_inbound;
  logic walk_pre;
  logic walk_accept;
  logic walk_fill;
  logic walk_pre_answer;
  logic walk_record_answer;
  logic walk_read;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the write path only
  logic walk_read_answer;
  logic [VPN_W-1:0] walk_node_vpn;
  page_size_e walk_hint;
  /* verilator lint_on UNUSEDSIGNAL */

  // misses and re-requests
  logic alloc_valid;
  logic [PASID_W-1:0] alloc_pasid;
  logic [VPN_W-1:0] alloc_vpn;
  page_size_e alloc_size;
  logic alloc_waiter_valid;
  logic [WAITER_W-1:0] alloc_waiter;
  logic alloc_need_write;
  logic alloc_pin;
  logic alloc_fresh;
  logic [DRIVE_W-1:0] alloc_stream;
  /* verilator lint_off UNUSEDSIGNAL */
  // watched by the bound checker only
  logic alloc_lost;
  /* verilator lint_on UNUSEDSIGNAL */
  logic alloc_free;
  logic rerequest_valid;
  logic [PASID_W-1:0] rerequest_pasid;
  logic [VPN_W-1:0] rerequest_vpn;
  page_size_e rerequest_size;

  // micro-TLBs
  logic [NUM_DRIVES-1:0] utlb_hit;
  logic [VPN_W-1:0] utlb_ppn[NUM_DRIVES];
  /* verilator lint_off UNUSEDSIGNAL */
  // watched by the bound checker only
  logic [NUM_DRIVES-1:0] utlb_conflict;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lookup_hit;
  logic install_valid;
  logic [DRIVE_W-1:0] install_stream;
  logic [PASID_W-1:0] install_pasid;
  logic [VPN_W-1:0] install_vpn;
  page_size_e install_size;
  logic [VPN_W-1:0] install_ppn;

  // epochs and pins
  logic [EPOCH_W-1:0] epoch;
  /* verilator lint_off UNUSEDSIGNAL */
  // watched by the bound checker only
  logic [NUM_EPOCHS-1:0][COUNT_W-1:0] epoch_count;
  logic [NUM_EPOCHS-1:0][COUNT_W-1:0] epoch_read_count;
  logic pin_update_valid;
  logic pin_update_increment;
  logic [PIN_W-1:0] pin_update_old;
  logic pin_queue_overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic count_lookup;
  logic count_fill;
  logic count_record;
  logic release_mem_valid;
  logic [EPOCH_W-1:0] release_mem_epoch;
  logic release_up_valid;
  logic [EPOCH_W-1:0] release_up_epoch;
  logic release_record_valid;
  logic [EPOCH_W-1:0] release_record_epoch;
  logic pin_valid;
  logic [SLOT_W-1:0] pin_slot;

  // write path
  logic read_miss_ready;
  logic count_read_lookup;
  logic count_read_answer;
  logic read_release_mem_valid;
  logic [EPOCH_W-1:0] read_release_mem_epoch;
  logic read_release_up_valid;
  logic [EPOCH_W-1:0] read_release_up_epoch;
  logic read_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  // watched by the bound checker only
  logic [NUM_DRIVES-1:0] read_conflict;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  // a flush enters the lookup as one global invalidation, answered on flush_done instead of
  // work_done
  inv_work_t lookup_work;
  logic flush_pending;
  logic lookup_busy;
  logic pin_busy;

  assign inv.work_ready = active && inv_idle && !flush;
  assign lookup_work = flush ? '{kind: INV_GLOBAL, default: '0} : inv.work;

  always_ff @(posedge clk) begin
    if (!rst_n) flush_pending <= 1'b0;
    else if (flush) flush_pending <= 1'b1;
    else if (b_inv) flush_pending <= 1'b0;
  end

  vgd_atc_lookup #(
      .WRITE_PATH(WRITE_PATH)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .active(active),
      .inv_valid(inv.work_valid || flush),
      .inv_accept((inv.work_valid && inv.work_ready) || flush),
      .inv_idle(inv_idle),
      .inv_work(lookup_work),
      .inv_busy(inv_busy),
      .miss_valid(utlb.miss_valid),
      .miss_ready(utlb.miss_ready),
      .miss(utlb.miss),
      .pre_valid(pre.req_valid),
      .pre_ready(pre.req_ready),
      .pre_req(pre.req),
      .record_valid(record.req_valid),
      .record_ready(record.req_ready),
      .record_req(record.req),
      .read_valid(read_xlate.miss_valid),
      .read_ready(read_miss_ready),
      .read_req(read_xlate.miss),
      .pin_ready(pin_ready),
      .free_count(free_count),
      .reservations(reservations),
      .grant_lookup(grant_lookup),
      .fill_read_request(fill_read_request),
      .fill_read_grant(grant_fill_read),
      .fill_write_request(fill_write_request),
      .fill_write_grant(grant_fill_write),
      .fill_install(fill_install),
      .fill_way(fill_way),
      .fill_set(fill_set),
      .fill_entry(fill_entry),
      .drain_request(drain_request),
      .drain_set(drain_set),
      .drain_grant(drain_grant),
      .b_set(b_set),
      .b_work(b_work),
      .b_mask(b_mask),
      .b_inbound(b_inbound),
      .b_probe_record(b_probe_record),
      .b_probe_req(b_probe_req),
      .b_read(b_read),
      .b_row_valid(b_row_valid),
      .row(row),
      .inv_hit(inv_hit),
      .hit_way(hit_way),
      .hit_entry(hit_entry),
      .b_inv(b_inv),
      .b_global(b_global),
      .b_drain(b_drain),
      .b_fill_answer(b_fill_answer),
      .b_pre_answer(b_pre_answer),
      .b_record_answer(b_record_answer),
      .b_inbound_miss(b_inbound_miss),
      .b_probe_miss(b_probe_miss),
      .b_read_answer(b_read_answer),
      .b_read_miss(b_read_miss),
      .fill_match_valid(fill_match_valid),
      .fill_match_hit(fill_match_hit),
      .fill_match_way(fill_match_way),
      .busy(lookup_busy)
  );

  vgd_atc_victim u_victim (
      .clk(clk),
      .rst_n(rst_n),
      .b_set(b_set),
      .b_inv(b_inv),
      .b_global(b_global),
      .inv_hit(inv_hit),
      .touch(b_fill_answer || b_pre_answer || b_record_answer || b_read_answer),
      .touch_way(hit_way),
      .b_row_valid(b_row_valid),
      .fill_write_grant(grant_fill_write),
      .fill_drop(fill_drop),
      .fill_set(fill_set),
      .fill_prefer_valid(fill_prefer_valid),
      .fill_prefer_way(fill_prefer_way),
      .pinned(pinned),
      .pin_valid(pin_valid),
      .pin_slot(pin_slot),
      .fill_row_orphan(fill_row_orphan),
      .fill_install(fill_install),
      .fill_way(fill_way),
      .valid(valid)
  );

  // misses from the second stage, else re-requests
  assign alloc_free = !b_inbound_miss && !b_probe_miss && !b_read_miss
      && (free_count > (MISS_ID_W + 1)'(3'(reservations) + 3'(grant_lookup)));

  vgd_atc_rerequest u_rerequest (
      .clk(clk),
      .rst_n(rst_n),
      .b_inv(b_inv),
      .b_global(b_global),
      .b_set(b_set),
      .inv_hit(inv_hit),
      .valid(valid),
      .pinned(pinned),
      .row(row),
      .inv_busy(inv_busy),
      .drain_request(drain_request),
      .drain_set(drain_set),
      .drain_grant(drain_grant),
      .b_drain(b_drain),
      .fill_set(fill_set),
      .fill_row_orphan(fill_row_orphan),
      .alloc_free(alloc_free),
      .rerequest_valid(rerequest_valid),
      .rerequest_pasid(rerequest_pasid),
      .rerequest_vpn(rerequest_vpn),
      .rerequest_size(rerequest_size)
  );

  always_comb begin
    alloc_valid = b_inbound_miss || b_probe_miss || b_read_miss || rerequest_valid;
    alloc_waiter_valid = b_inbound_miss || b_probe_miss || b_read_miss;
    alloc_need_write = 1'b1;
    alloc_pin = 1'b0;
    alloc_fresh = 1'b0;
    alloc_stream = b_inbound.stream;
    if (b_inbound_miss) begin
      alloc_pasid = b_inbound.pasid;
      alloc_vpn = b_inbound.vpn;
      alloc_size = b_inbound.page_size;
      alloc_waiter = WAITER_W'(b_inbound.ticket);
    end else if (b_probe_miss) begin
      alloc_pasid = b_probe_req.pasid;
      alloc_vpn = b_probe_req.vpn;
      alloc_size = PAGE_4K;
      alloc_waiter = WAITER_W'(b_probe_record ? RECORD_BASE : PRE_BASE) + WAITER_W'(b_probe_req.id);
      alloc_need_write = b_probe_req.need_write;
      alloc_pin = b_probe_req.pin;
      alloc_fresh = b_probe_req.fresh;
    end else if (b_read_miss) begin
      alloc_pasid = b_read.pasid;
      alloc_vpn = b_read.vpn;
      alloc_size = b_read.page_size;
      alloc_waiter = WAITER_W'(READ_BASE) + WAITER_W'(b_read.id);
      alloc_need_write = 1'b0;
      alloc_stream = b_read.stream;
    end else begin
      alloc_pasid = rerequest_pasid;
      alloc_vpn = rerequest_vpn;
      alloc_size = rerequest_size;
      alloc_waiter = '0;
    end
  end

  vgd_atc_miss #(
      .WAITER_W(WAITER_W),
      .EXTRA_WAITERS(WRITE_PATH ? READ_WAITERS : 0),
      .READ_REQUESTS(WRITE_PATH)
  ) u_miss (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_pasid(alloc_pasid),
      .alloc_vpn(alloc_vpn),
      .alloc_size(alloc_size),
      .alloc_waiter_valid(alloc_waiter_valid),
      .alloc_waiter(alloc_waiter),
      .alloc_need_write(alloc_need_write),
      .alloc_pin(alloc_pin),
      .alloc_stream(alloc_stream),
      .alloc_fresh(alloc_fresh),
      .free_count(free_count),
      .alloc_lost(alloc_lost),
      .snoop_valid(b_inv),
      .snoop_global(b_global),
      .snoop_sweep(b_work.kind == INV_SWEEP),
      .snoop_set(b_work.set),
      .snoop_pasid_valid(b_work.pasid_valid),
      .snoop_pasid(b_work.pasid),
      .snoop_vpn(b_work.vpn),
      .snoop_mask(b_mask),
      .ats_treq_valid(ats_treq_valid),
      .ats_treq_ready(ats_treq_ready),
      .ats_treq(ats_treq),
      .ats_tcpl_valid(ats_tcpl_valid && active),
      .ats_tcpl(ats_tcpl),
      .fill_read_request(fill_read_request),
      .fill_read_grant(grant_fill_read),
      .fill_match_valid(fill_match_valid),
      .fill_match_hit(fill_match_hit),
      .fill_match_way(fill_match_way),
      .fill_write_request(fill_write_request),
      .fill_write_grant(grant_fill_write),
      .fill_installed(fill_install),
      .fill_installed_way(fill_way),
      .fill_set(fill_set),
      .fill_pasid(fill_entry.pasid),
      .fill_vpn(fill_entry.vpn),
      .fill_ppn(fill_entry.ppn),
      .fill_size(fill_entry.size),
      .fill_read_permission(fill_entry.read),
      .fill_write_permission(fill_entry.write),
      .fill_drop(fill_drop),
      .fill_prefer_valid(fill_prefer_valid),
      .fill_prefer_way(fill_prefer_way),
      .walk_valid(walk_valid),
      .walk_waiter(walk_waiter),
      .walk_result(walk_result),
      .walk_ppn(walk_ppn),
      .walk_size(walk_size),
      .walk_slot(walk_slot),
      .walk_pin(walk_pin),
      .walk_pasid(walk_pasid),
      .walk_vpn(walk_vpn),
      .walk_stream(walk_stream),
      .walk_accept(walk_accept),
      .walk_node_vpn(walk_node_vpn),
      .walk_hint(walk_hint)
  );

  assign ats_tcpl_ready = active;

  // answers; the walk yields to a second-stage answer on the same port
  assign walk_inbound = (walk_waiter < WAITER_W'(PRE_BASE));
  assign walk_pre = !walk_inbound && (walk_waiter < WAITER_W'(RECORD_BASE));
  assign walk_read = WRITE_PATH && (walk_waiter >= WAITER_W'(READ_BASE));
  assign walk_accept = walk_inbound ? !b_fill_answer
      : (walk_pre ? !b_pre_answer : (walk_read ? !b_read_answer : !b_record_answer));
  assign walk_fill = walk_valid && walk_accept && walk_inbound;
  assign walk_pre_answer = walk_valid && walk_accept && walk_pre;
  assign walk_record_answer = walk_valid && walk_accept && !walk_inbound && !walk_pre && !walk_read;
  assign walk_read_answer = walk_valid && walk_accept && walk_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      utlb.fill_valid <= 1'b0;
      pre.rsp_valid <= 1'b0;
      record.rsp_valid <= 1'b0;
    end else begin
      utlb.fill_valid <= b_fill_answer || walk_fill;
      pre.rsp_valid <= b_pre_answer || walk_pre_answer;
      record.rsp_valid <= b_record_answer || walk_record_answer;
    end
  end

  always_ff @(posedge clk) begin
    if (b_fill_answer) begin
      utlb.fill.ticket <= b_inbound.ticket;
      utlb.fill.result <= XLATE_HIT;
      utlb.fill.ppn <= hit_entry.ppn;
    end else begin
      utlb.fill.ticket <= TICKET_W'(walk_waiter);
      utlb.fill.result <= walk_result;
      utlb.fill.ppn <= walk_ppn;
    end
    utlb.fill.epoch <= epoch;

    if (b_pre_answer) begin
      pre.rsp.id <= b_probe_req.id;
      pre.rsp.result <= XLATE_HIT;
      pre.rsp.ppn <= hit_entry.ppn;
      pre.rsp.page_size <= hit_entry.size;
      pre.rsp.slot <= {b_set, hit_way};
    end else begin
      pre.rsp.id <= MISS_ID_W'(walk_waiter);
      pre.rsp.result <= walk_result;
      pre.rsp.ppn <= walk_ppn;
      pre.rsp.page_size <= walk_size;
      pre.rsp.slot <= walk_slot;
    end
    pre.rsp.epoch <= epoch;

    if (b_record_answer) begin
      record.rsp.id <= b_probe_req.id;
      record.rsp.result <= XLATE_HIT;
      record.rsp.ppn <= hit_entry.ppn;
      record.rsp.page_size <= hit_entry.size;
      record.rsp.slot <= {b_set, hit_way};
    end else begin
      record.rsp.id <= MISS_ID_W'(walk_waiter);
      record.rsp.result <= walk_result;
      record.rsp.ppn <= walk_ppn;
      record.rsp.page_size <= walk_size;
      record.rsp.slot <= walk_slot;
    end
    record.rsp.epoch <= epoch;
  end

  // pins
  assign pin_valid = (b_pre_answer && b_probe_req.pin) || (walk_pre_answer && walk_pin);
  assign pin_slot  = b_pre_answer ? {b_set, hit_way} : walk_slot;

  vgd_atc_pin u_pin (
      .clk(clk),
      .rst_n(rst_n),
      .pin(pin_valid),
      .pin_slot(pin_slot),
      .unpin_split_valid(unpin_split.valid),
      .unpin_split_ready(unpin_split.ready),
      .unpin_split_slot(unpin_split.data),
      .unpin_cpl_valid(unpin_cpl.valid),
      .unpin_cpl_ready(unpin_cpl.ready),
      .unpin_cpl_slot(unpin_cpl.data),
      .init_done(pin_ready),
      .pinned(pinned),
      .update_valid(pin_update_valid),
      .update_increment(pin_update_increment),
      .update_old(pin_update_old),
      .pin_queue_overflow(pin_queue_overflow),
      .busy(pin_busy)
  );

  // micro-TLB installs are registered to keep the second-stage compare off the install path
  always_ff @(posedge clk) begin
    if (!rst_n) install_valid <= 1'b0;
    else install_valid <= b_fill_answer || (walk_fill && (walk_result == XLATE_HIT));
  end

  always_ff @(posedge clk) begin
    install_stream <= b_fill_answer ? b_inbound.stream : walk_stream;
    install_pasid <= b_fill_answer ? b_inbound.pasid : walk_pasid;
    install_vpn <= b_fill_answer ? b_inbound.vpn : walk_vpn;
    install_size <= b_fill_answer ? b_inbound.page_size : walk_size;
    install_ppn <= b_fill_answer ? hit_entry.ppn : walk_ppn;
  end

  for (genvar stream = 0; stream < NUM_DRIVES; stream++) begin : g_utlb
    vgd_atc_utlb u_utlb (
        .clk(clk),
        .rst_n(rst_n),
        .lookup_pasid(utlb.lookup.pasid),
        .lookup_vpn(utlb.lookup.vpn),
        .lookup_size(utlb.lookup.page_size),
        .lookup_hit(utlb_hit[stream]),
        .lookup_ppn(utlb_ppn[stream]),
        .lookup_conflict(utlb_conflict[stream]),
        .install(install_valid && (install_stream == DRIVE_W'(stream))),
        .install_pasid(install_pasid),
        .install_vpn(install_vpn),
        .install_size(install_size),
        .install_ppn(install_ppn),
        .clear(b_inv),
        .clear_all(b_global),
        .clear_pasid_valid(b_work.pasid_valid),
        .clear_pasid(b_work.pasid),
        .clear_vpn(b_work.vpn),
        .clear_mask(b_mask)
    );
  end

  assign lookup_hit = active && utlb.lookup_valid && utlb_hit[utlb.lookup.stream];
  assign utlb.lookup_hit = lookup_hit;
  assign utlb.lookup_ppn = utlb_ppn[utlb.lookup.stream];
  assign utlb.lookup_epoch = epoch;

  // epochs
  assign count_lookup = lookup_hit;
  assign count_fill = b_fill_answer || (walk_fill && (walk_result == XLATE_HIT));
  assign count_record = b_record_answer || (walk_record_answer && (walk_result == XLATE_HIT));

  assign release_mem.ready = active;
  assign release_up.ready = active;
  assign release_record.ready = active;

  // releases arrive late from the inbound router, so they reach the counters a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_mem_valid <= 1'b0;
      release_up_valid <= 1'b0;
      release_record_valid <= 1'b0;
    end else begin
      release_mem_valid <= release_mem.valid && active;
      release_up_valid <= release_up.valid && active;
      release_record_valid <= release_record.valid && active;
    end
  end

  always_ff @(posedge clk) begin
    release_mem_epoch <= release_mem.data;
    release_up_epoch <= release_up.data;
    release_record_epoch <= release_record.data;
  end

  vgd_atc_epoch #(
      .COUNT_W(COUNT_W),
      .WRITE_PATH(WRITE_PATH)
  ) u_epoch (
      .clk(clk),
      .rst_n(rst_n),
      .count_lookup(count_lookup),
      .count_fill(count_fill),
      .count_record(count_record),
      .count_read_lookup(count_read_lookup),
      .count_read_answer(count_read_answer),
      .release_mem(release_mem_valid),
      .release_mem_epoch(release_mem_epoch),
      .release_up(release_up_valid),
      .release_up_epoch(release_up_epoch),
      .release_record(release_record_valid),
      .release_record_epoch(release_record_epoch),
      .release_read_mem(read_release_mem_valid),
      .release_read_mem_epoch(read_release_mem_epoch),
      .release_read_up(read_release_up_valid),
      .release_read_up_epoch(read_release_up_epoch),
      .advance(inv.advance),
      .epoch(epoch),
      .epoch_idle(inv.epoch_idle),
      .count(epoch_count),
      .read_count(epoch_read_count)
  );

  assign inv.epoch = epoch;

  // write-path translations
  assign read_xlate.miss_ready = read_miss_ready;

  if (WRITE_PATH) begin : g_read
    vgd_atc_read u_read (
        .clk(clk),
        .rst_n(rst_n),
        .active(active),
        .epoch(epoch),
        .read_xlate(read_xlate),
        .release_read_mem(release_read_mem),
        .release_read_up(release_read_up),
        .b_read_answer(b_read_answer),
        .b_read(b_read),
        .hit_ppn(hit_entry.ppn),
        .walk_read_answer(walk_read_answer),
        .walk_waiter(walk_waiter),
        .walk_result(walk_result),
        .walk_ppn(walk_ppn),
        .walk_size(walk_size),
        .walk_pasid(walk_pasid),
        .walk_stream(walk_stream),
        .walk_node_vpn(walk_node_vpn),
        .walk_hint(walk_hint),
        .clear(b_inv),
        .clear_all(b_global),
        .clear_pasid_valid(b_work.pasid_valid),
        .clear_pasid(b_work.pasid),
        .clear_vpn(b_work.vpn),
        .clear_mask(b_mask),
        .count_lookup(count_read_lookup),
        .count_answer(count_read_answer),
        .release_mem(read_release_mem_valid),
        .release_mem_epoch(read_release_mem_epoch),
        .release_up(read_release_up_valid),
        .release_up_epoch(read_release_up_epoch),
        .conflict(read_conflict),
        .busy(read_busy)
    );
  end else begin : g_no_read
    /* verilator lint_off UNUSEDSIGNAL */
    // the read-only build ignores the write-path lookup
    logic lookup_ignored;
    /* verilator lint_on UNUSEDSIGNAL */

    assign lookup_ignored = read_xlate.lookup_valid ^ (^read_xlate.lookup);
    assign read_xlate.lookup_hit = 1'b0;
    assign read_xlate.lookup_ppn = '0;
    assign read_xlate.lookup_epoch = '0;
    assign read_xlate.answer_valid = 1'b0;
    assign read_xlate.answer = '0;
    assign release_read_mem.ready = 1'b1;
    assign release_read_up.ready = 1'b1;
    assign count_read_lookup = 1'b0;
    assign count_read_answer = 1'b0;
    assign read_release_mem_valid = 1'b0;
    assign read_release_mem_epoch = '0;
    assign read_release_up_valid = 1'b0;
    assign read_release_up_epoch = '0;
    assign read_busy = 1'b0;
    assign read_conflict = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inv.work_done <= 1'b0;
      flush_done <= 1'b0;
    end else begin
      inv.work_done <= b_inv && !flush_pending;
      flush_done <= b_inv && flush_pending;
    end
  end

  // power manager idle
  // flush_done goes only to the always-on power manager and is left out, and the idle follows
  // work_now without a second quiet cycle, so the idle is back in the cycle after flush_done,
  // where the power manager decides
  logic work_now;

  assign work_now = !active || !pin_ready || lookup_busy || pin_busy || flush_pending ||
      free_count != (MISS_ID_W + 1)'(MISS_ENTRIES) || alloc_valid || walk_valid || install_valid ||
      release_mem_valid || release_up_valid || release_record_valid || pre.req_valid ||
      pre.rsp_valid || record.req_valid || record.rsp_valid || utlb.lookup_valid || utlb.miss_valid ||
      utlb.fill_valid || unpin_split.valid || unpin_cpl.valid || release_mem.valid ||
      release_up.valid || release_record.valid || inv.work_valid || inv.advance || inv.work_done ||
      ats_treq_valid || ats_tcpl_valid || flush || read_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) idle <= 1'b0;
    else idle <= !work_now;
  end
endmodule

