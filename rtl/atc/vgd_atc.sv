module vgd_atc
  import vgd_pkg::*;
  import vgd_atc_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    vgd_xlate_if.server pre,
    vgd_xlate_if.server record,
    vgd_xlate_if.server walk,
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
    vgd_stream_if.sink    release_walk_mem,
    vgd_stream_if.sink    release_walk_up,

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
  logic unit_rst_n;

  vgd_reset_reg u_reset (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n),
      /* verilator lint_off PINCONNECTEMPTY */
      .running()
      /* verilator lint_on PINCONNECTEMPTY */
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
  probe_client_e b_probe_client;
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
  logic b_walk_answer;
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
  logic walk_pin_early;
  logic [PASID_W-1:0] walk_pasid;
  logic [VPN_W-1:0] walk_vpn;
  logic [DRIVE_W-1:0] walk_stream;
  logic walk_accept;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the write path only
  logic walk_read_answer;
  logic [VPN_W-1:0] walk_node_vpn;
  /* verilator lint_on UNUSEDSIGNAL */

  // misses
  logic alloc_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // watched by the bound checker only
  logic alloc_lost;
  /* verilator lint_on UNUSEDSIGNAL */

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
  logic count_walk;
  logic release_pending;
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
    if (!unit_rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  // a flush enters the lookup as one global invalidation, answered on flush_done instead of
  // work_done
  inv_work_t lookup_work;
  logic work_accept;
  logic flush_wait;
  logic flush_take;
  logic flush_pending;
  logic lookup_busy;
  logic pin_busy;

  // The work ready comes from flops alone, so the flush port does not reach it in the same
  // cycle. Work taken in the cycle of a flush goes first, and the flush waits until the lookup
  // is free of invalidation work.
  assign inv.work_ready = active && inv_idle && !flush_wait;
  assign work_accept = inv.work_valid && inv.work_ready;
  assign flush_take = (flush || flush_wait) && inv_idle && !work_accept;
  assign lookup_work = flush_take ? '{kind: INV_GLOBAL, default: '0} : inv.work;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) flush_wait <= 1'b0;
    else flush_wait <= (flush || flush_wait) && !flush_take;
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) flush_pending <= 1'b0;
    else if (flush_take) flush_pending <= 1'b1;
    else if (b_inv) flush_pending <= 1'b0;
  end

  vgd_atc_lookup #(
      .WRITE_PATH(WRITE_PATH)
  ) u_lookup (
      .clk(clk),
      .rst_n(unit_rst_n),
      .active(active),
      .inv_valid(inv.work_valid || flush || flush_wait),
      .inv_accept(work_accept || flush_take),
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
      .walk_valid(walk.req_valid),
      .walk_ready(walk.req_ready),
      .walk_req(walk.req),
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
      .b_probe_client(b_probe_client),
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
      .b_walk_answer(b_walk_answer),
      .b_inbound_miss(b_inbound_miss),
      .b_probe_miss(b_probe_miss),
      .b_read_answer(b_read_answer),
      .b_read_miss(b_read_miss),
      .fill_match_valid(fill_match_valid),
      .fill_match_hit(fill_match_hit),
      .fill_match_way(fill_match_way),
      .busy(lookup_busy)
  );

  // a walk's pin counts for the victim choice even in a cycle where the walk yields, so the
  // choice waits on no second-stage answer
  assign walk_pin_early = walk_valid && walk_pin;

  vgd_atc_victim u_victim (
      .clk(clk),
      .rst_n(unit_rst_n),
      .b_set(b_set),
      .b_inv(b_inv),
      .b_global(b_global),
      .inv_hit(inv_hit),
      .touch(b_fill_answer || b_pre_answer || b_record_answer || b_walk_answer || b_read_answer),
      .touch_way(hit_way),
      .b_row_valid(b_row_valid),
      .fill_write_grant(grant_fill_write),
      .fill_drop(fill_drop),
      .fill_set(fill_set),
      .fill_prefer_valid(fill_prefer_valid),
      .fill_prefer_way(fill_prefer_way),
      .pinned(pinned),
      .pin_valid(walk_pin_early),
      .pin_slot(walk_slot),
      .fill_row_orphan(fill_row_orphan),
      .fill_install(fill_install),
      .fill_way(fill_way),
      .valid(valid)
  );

  vgd_atc_agent #(
      .WRITE_PATH(WRITE_PATH)
  ) u_agent (
      .clk(clk),
      .rst_n(unit_rst_n),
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
      .b_inbound_miss(b_inbound_miss),
      .b_probe_miss(b_probe_miss),
      .b_read_miss(b_read_miss),
      .b_inbound(b_inbound),
      .b_probe_client(b_probe_client),
      .b_probe_req(b_probe_req),
      .b_read(b_read),
      .snoop_sweep(b_work.kind == INV_SWEEP),
      .snoop_first(b_work.first),
      .snoop_set(b_work.set),
      .snoop_pasid_valid(b_work.pasid_valid),
      .snoop_pasid(b_work.pasid),
      .snoop_vpn(b_work.vpn),
      .snoop_mask(b_mask),
      .reservations(reservations),
      .grant_lookup(grant_lookup),
      .free_count(free_count),
      .alloc_valid(alloc_valid),
      .alloc_lost(alloc_lost),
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
      .fill_entry(fill_entry),
      .fill_drop(fill_drop),
      .fill_prefer_valid(fill_prefer_valid),
      .fill_prefer_way(fill_prefer_way),
      .fill_row_orphan(fill_row_orphan),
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
      .walk_node_vpn(walk_node_vpn)
  );

  // the completion port opens a cycle after the rest of the unit, in the second cycle after reset
  logic tcpl_open;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) tcpl_open <= 1'b0;
    else tcpl_open <= active;
  end

  assign ats_tcpl_ready = tcpl_open;

  vgd_atc_answer #(
      .WRITE_PATH(WRITE_PATH)
  ) u_answer (
      .clk(clk),
      .rst_n(unit_rst_n),
      .epoch(epoch),
      .b_fill_answer(b_fill_answer),
      .b_pre_answer(b_pre_answer),
      .b_record_answer(b_record_answer),
      .b_walk_answer(b_walk_answer),
      .b_read_answer(b_read_answer),
      .b_set(b_set),
      .b_inbound(b_inbound),
      .b_probe_id(b_probe_req.id),
      .b_probe_pin(b_probe_req.pin),
      .hit_way(hit_way),
      .hit_ppn(hit_entry.ppn),
      .hit_size(hit_entry.size),
      .walk_valid(walk_valid),
      .walk_waiter(walk_waiter),
      .walk_result(walk_result),
      .walk_ppn(walk_ppn),
      .walk_size(walk_size),
      .walk_slot(walk_slot),
      .walk_pin(walk_pin),
      .walk_pasid(walk_pasid),
      .walk_vpn(walk_vpn),
      .walk_node_vpn(walk_node_vpn),
      .walk_stream(walk_stream),
      .walk_accept(walk_accept),
      .walk_read_answer(walk_read_answer),
      .fill_valid(utlb.fill_valid),
      .fill(utlb.fill),
      .pre_rsp_valid(pre.rsp_valid),
      .pre_rsp(pre.rsp),
      .record_rsp_valid(record.rsp_valid),
      .record_rsp(record.rsp),
      .walk_rsp_valid(walk.rsp_valid),
      .walk_rsp(walk.rsp),
      .pin_valid(pin_valid),
      .pin_slot(pin_slot),
      .install_valid(install_valid),
      .install_stream(install_stream),
      .install_pasid(install_pasid),
      .install_vpn(install_vpn),
      .install_size(install_size),
      .install_ppn(install_ppn),
      .count_fill(count_fill),
      .count_record(count_record),
      .count_walk(count_walk)
  );

  vgd_atc_pin u_pin (
      .clk(clk),
      .rst_n(unit_rst_n),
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

  for (genvar stream = 0; stream < NUM_DRIVES; stream++) begin : g_utlb
    vgd_atc_utlb u_utlb (
        .clk(clk),
        .rst_n(unit_rst_n),
        .lookup_pasid(utlb.lookup.pasid),
        .lookup_vpn(utlb.lookup.vpn),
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

  assign release_mem.ready = active;
  assign release_up.ready = active;
  assign release_record.ready = active;
  assign release_walk_mem.ready = active;
  assign release_walk_up.ready = active;

  vgd_atc_epoch #(
      .COUNT_W(COUNT_W),
      .WRITE_PATH(WRITE_PATH)
  ) u_epoch (
      .clk(clk),
      .rst_n(unit_rst_n),
      .count_lookup(count_lookup),
      .count_fill(count_fill),
      .count_record(count_record),
      .count_read_lookup(count_read_lookup),
      .count_read_answer(count_read_answer),
      .count_walk(count_walk),
      .release_mem(release_mem.valid && active),
      .release_mem_epoch(release_mem.data),
      .release_up(release_up.valid && active),
      .release_up_epoch(release_up.data),
      .release_record(release_record.valid && active),
      .release_record_epoch(release_record.data),
      .release_pending(release_pending),
      .release_read_mem(read_release_mem_valid),
      .release_read_mem_epoch(read_release_mem_epoch),
      .release_read_up(read_release_up_valid),
      .release_read_up_epoch(read_release_up_epoch),
      .release_walk_mem(release_walk_mem.valid && active),
      .release_walk_mem_epoch(release_walk_mem.data),
      .release_walk_up(release_walk_up.valid && active),
      .release_walk_up_epoch(release_walk_up.data),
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
        .rst_n(unit_rst_n),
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
    assign release_read_mem.ready = active;
    assign release_read_up.ready = active;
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
    if (!unit_rst_n) begin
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

  assign work_now = !active || !pin_ready || lookup_busy || pin_busy || flush_wait || flush_pending ||
      free_count != (MISS_ID_W + 1)'(MISS_ENTRIES) || alloc_valid || walk_valid || install_valid ||
      release_pending || pre.req_valid ||
      pre.rsp_valid || record.req_valid || record.rsp_valid || walk.req_valid || walk.rsp_valid ||
      utlb.lookup_valid || utlb.miss_valid || utlb.fill_valid || unpin_split.valid || unpin_cpl.valid ||
      release_mem.valid || release_up.valid || release_record.valid || release_walk_mem.valid ||
      release_walk_up.valid || inv.work_valid || inv.advance || inv.work_done ||
      ats_treq_valid || ats_tcpl_valid || flush || read_busy;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) idle <= 1'b0;
    else idle <= !work_now;
  end
endmodule

