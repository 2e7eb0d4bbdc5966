module vgd_atc_agent
  import vgd_pkg::*;
  import vgd_atc_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // second-stage clears
    input logic                                             b_inv,
    input logic                                             b_global,
    input logic       [            SET_W-1:0]               b_set,
    input logic       [         ATC_WAYS-1:0]               inv_hit,
    input logic       [         ATC_SETS-1:0][ATC_WAYS-1:0] valid,
    input logic       [ATC_SETS*ATC_WAYS-1:0]               pinned,
    input atc_entry_t                                       row              [ATC_WAYS],
    input logic                                             snoop_sweep,
    input logic                                             snoop_first,
    input logic       [            SET_W-1:0]               snoop_set,
    input logic                                             snoop_pasid_valid,
    input logic       [          PASID_W-1:0]               snoop_pasid,
    input logic       [            VPN_W-1:0]               snoop_vpn,
    input logic       [            VPN_W-1:0]               snoop_mask,

    // re-request reads
    input  logic             inv_busy,
    output logic             drain_request,
    output logic [SET_W-1:0] drain_set,
    input  logic             drain_grant,
    input  logic             b_drain,

    // second-stage misses
    input  logic                        b_inbound_miss,
    input  logic                        b_probe_miss,
    input  logic                        b_read_miss,
    /* verilator lint_off UNUSEDSIGNAL */
    // the hint is not the merge key
    input  inbound_miss_t               b_inbound,
    /* verilator lint_on UNUSEDSIGNAL */
    input  probe_client_e               b_probe_client,
    input  xlate_req_t                  b_probe_req,
    input  read_miss_t                  b_read,
    input  logic          [        2:0] reservations,
    input  logic                        grant_lookup,
    output logic          [MISS_ID_W:0] free_count,
    output logic                        alloc_valid,
    output logic                        alloc_lost,

    // translation agent
    output logic      ats_treq_valid,
    input  logic      ats_treq_ready,
    output ats_treq_t ats_treq,
    input  logic      ats_tcpl_valid,
    input  ats_tcpl_t ats_tcpl,

    // install into the SRAM
    output logic                      fill_read_request,
    input  logic                      fill_read_grant,
    input  logic                      fill_match_valid,
    input  logic                      fill_match_hit,
    input  logic       [   WAY_W-1:0] fill_match_way,
    output logic                      fill_write_request,
    input  logic                      fill_write_grant,
    input  logic                      fill_installed,
    input  logic       [   WAY_W-1:0] fill_installed_way,
    output logic       [   SET_W-1:0] fill_set,
    output atc_entry_t                fill_entry,
    output logic                      fill_drop,
    output logic                      fill_prefer_valid,
    output logic       [   WAY_W-1:0] fill_prefer_way,
    output logic       [ATC_WAYS-1:0] fill_row_orphan,

    // answers to waiters
    output logic                         walk_valid,
    output logic          [WAITER_W-1:0] walk_waiter,
    output xlate_result_e                walk_result,
    output logic          [   VPN_W-1:0] walk_ppn,
    output page_size_e                   walk_size,
    output logic          [  SLOT_W-1:0] walk_slot,
    output logic                         walk_pin,
    output logic          [ PASID_W-1:0] walk_pasid,
    output logic          [   VPN_W-1:0] walk_vpn,
    output logic          [ DRIVE_W-1:0] walk_stream,
    input  logic                         walk_accept,
    output logic          [   VPN_W-1:0] walk_node_vpn
);
  logic [PASID_W-1:0] alloc_pasid;
  logic [VPN_W-1:0] alloc_vpn;
  page_size_e alloc_size;
  logic alloc_waiter_valid;
  logic [WAITER_W-1:0] alloc_waiter;
  logic alloc_need_write;
  logic alloc_pin;
  logic alloc_fresh;
  logic [DRIVE_W-1:0] alloc_stream;
  logic alloc_free;
  logic rerequest_valid;
  logic [PASID_W-1:0] rerequest_pasid;
  logic [VPN_W-1:0] rerequest_vpn;
  page_size_e rerequest_key;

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
      .rerequest_key(rerequest_key)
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
      // An inbound miss merges only within its 4 KiB page. A waiter merged on a larger hint that the
      // returned page does not hold would wait for a second request, past the staging limit.
      alloc_size = PAGE_4K;
      alloc_waiter = WAITER_W'(b_inbound.ticket);
    end else if (b_probe_miss) begin
      alloc_pasid = b_probe_req.pasid;
      alloc_vpn = b_probe_req.vpn;
      alloc_size = PAGE_4K;
      unique case (b_probe_client)
        PROBE_RECORD: alloc_waiter = WAITER_W'(RECORD_BASE) + WAITER_W'(b_probe_req.id);
        PROBE_WALK: alloc_waiter = WAITER_W'(WALK_BASE) + WAITER_W'(b_probe_req.id);
        default: alloc_waiter = WAITER_W'(PRE_BASE) + WAITER_W'(b_probe_req.id);
      endcase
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
      alloc_size = rerequest_key;
      alloc_waiter = '0;
    end
  end

  vgd_atc_miss #(
      .WAITER_W(WAITER_W),
      .WAITERS(READ_BASE + (WRITE_PATH ? READ_WAITERS : 0))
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
      .snoop_sweep(snoop_sweep),
      .snoop_first(snoop_first),
      .snoop_set(snoop_set),
      .snoop_pasid_valid(snoop_pasid_valid),
      .snoop_pasid(snoop_pasid),
      .snoop_vpn(snoop_vpn),
      .snoop_mask(snoop_mask),
      .ats_treq_valid(ats_treq_valid),
      .ats_treq_ready(ats_treq_ready),
      .ats_treq(ats_treq),
      .ats_tcpl_valid(ats_tcpl_valid),
      .ats_tcpl(ats_tcpl),
      .fill_read_request(fill_read_request),
      .fill_read_grant(fill_read_grant),
      .fill_match_valid(fill_match_valid),
      .fill_match_hit(fill_match_hit),
      .fill_match_way(fill_match_way),
      .fill_write_request(fill_write_request),
      .fill_write_grant(fill_write_grant),
      .fill_installed(fill_installed),
      .fill_installed_way(fill_installed_way),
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
      .walk_node_vpn(walk_node_vpn)
  );
endmodule
