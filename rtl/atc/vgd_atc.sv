module vgd_atc
  import vgd_pkg::*;
(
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

    output logic      ats_treq_valid,
    input  logic      ats_treq_ready,
    output ats_treq_t ats_treq,
    input  logic      ats_tcpl_valid,
    output logic      ats_tcpl_ready,
    input  ats_tcpl_t ats_tcpl
);
  localparam int unsigned PLRU_W = ATC_WAYS - 1;
  localparam int unsigned WAITER_W = 10;
  localparam int unsigned PRE_BASE = STAGE_TICKETS;
  localparam int unsigned RECORD_BASE = STAGE_TICKETS + PRE_SLOTS;
  localparam int unsigned COUNT_W = 16;

  typedef struct packed {
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    logic [VPN_W-1:0] ppn;
    page_size_e size;
    logic read;
    logic write;
  } atc_entry_t;

  typedef enum logic [2:0] {
    OP_INV,
    OP_FILL_READ,
    OP_FILL_WRITE,
    OP_INBOUND,
    OP_PROBE
  } sram_op_e;

  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] bits, logic [WAY_W-1:0] way);
    plru_touch = bits;
    plru_touch[0] = !way[2];
    plru_touch[1+way[2]] = !way[1];
    plru_touch[3+way[2:1]] = !way[0];
  endfunction

  // tree pseudo-LRU that steps around subtrees with no eligible way
  function automatic logic [WAY_W-1:0] plru_victim(logic [PLRU_W-1:0] bits, logic [ATC_WAYS-1:0] eligible);
    logic       half;
    logic       quarter;
    logic       leaf;
    logic [3:0] quad;
    logic [1:0] pair;

    half = bits[0] ? (|eligible[7:4]) : !(|eligible[3:0]);
    quad = half ? eligible[7:4] : eligible[3:0];
    quarter = bits[1+half] ? (|quad[3:2]) : !(|quad[1:0]);
    pair = quarter ? quad[3:2] : quad[1:0];
    leaf = bits[3+{half, quarter}] ? pair[1] : !pair[0];
    plru_victim = {half, quarter, leaf};
  endfunction

  function automatic page_size_e probe_size(logic [1:0] step);
    unique case (step)
      2'd0: probe_size = PAGE_2M;
      2'd1: probe_size = PAGE_64K;
      default: probe_size = PAGE_4K;
    endcase
  endfunction

  logic active;

  // invalidation input
  logic inv_pending;
  inv_work_t inv_work_q;
  logic [VPN_W-1:0] inv_mask_q;
  logic inv_last;

  // inbound misses
  logic inbound_valid;
  inbound_miss_t inbound_head;
  logic inbound_push_ready;

  // pre and record requests
  logic pre_full;
  xlate_req_t pre_q;
  logic record_full;
  xlate_req_t record_q;
  logic probe_valid;
  logic probe_record;
  xlate_req_t probe_req;
  logic [1:0] probe_step;
  logic probe_load;
  logic probe_take_record;
  logic probe_turn;
  logic [1:0] probe_reserved;

  // arbitration
  logic [MISS_ID_W:0] free_count;
  logic [2:0] reservations;
  logic reserve_ok;
  logic want_inv;
  logic want_fill_read;
  logic want_fill_write;
  logic want_inbound;
  logic want_probe;
  logic grant_inv;
  logic grant_fill_read;
  logic grant_fill_write;
  logic grant_inbound;
  logic grant_probe;
  logic grant_lookup;

  // SRAM access
  logic array_read;
  logic [SET_W-1:0] array_set;
  logic [ATC_WAYS-1:0][$bits(atc_entry_t)-1:0] array_row;
  atc_entry_t row[ATC_WAYS];
  logic [ATC_SETS-1:0][ATC_WAYS-1:0] valid;
  logic [ATC_SETS-1:0][PLRU_W-1:0] plru;
  logic [ATC_SETS*ATC_WAYS-1:0] pinned;
  logic pin_ready;

  // second stage
  logic b_valid;
  sram_op_e b_op;
  logic [SET_W-1:0] b_set;
  /* verilator lint_off UNUSEDSIGNAL */
  // kind and set of the work are used before this stage
  inv_work_t b_work;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [VPN_W-1:0] b_mask;
  inbound_miss_t b_inbound;
  logic b_probe_record;
  xlate_req_t b_probe_req;
  logic [1:0] b_probe_step;
  logic probe_answered;
  logic probe_earlier;
  logic [ATC_WAYS-1:0] b_row_valid;
  logic [ATC_WAYS-1:0] b_row_pinned;

  logic [ATC_WAYS-1:0] inv_hit;
  logic [ATC_WAYS-1:0] inbound_way_hit;
  logic [ATC_WAYS-1:0] probe_way_hit;
  logic [ATC_WAYS-1:0] fill_way_hit;
  logic inbound_hit;
  logic probe_hit;
  logic [WAY_W-1:0] hit_way;
  /* verilator lint_off UNUSEDSIGNAL */
  // an answer needs only the physical page and size
  atc_entry_t hit_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic b_inv;
  logic b_global;
  logic b_fill_answer;
  logic b_pre_answer;
  logic b_record_answer;
  logic b_inbound_miss;
  logic b_probe_miss;

  // fill
  logic fill_read_request;
  logic fill_write_request;
  logic [SET_W-1:0] fill_set;
  logic [PASID_W-1:0] fill_pasid;
  logic [VPN_W-1:0] fill_vpn;
  logic [VPN_W-1:0] fill_ppn;
  page_size_e fill_size;
  logic fill_read_permission;
  logic fill_write_permission;
  logic fill_drop;
  logic fill_prefer_valid;
  logic [WAY_W-1:0] fill_prefer_way;
  logic [ATC_WAYS-1:0] fill_row_valid;
  logic [ATC_WAYS-1:0] fill_row_pinned;
  logic fill_way_found;
  logic [WAY_W-1:0] fill_way;
  logic fill_install;
  atc_entry_t fill_entry;
  logic fill_match_hit;
  logic [WAY_W-1:0] fill_match_way;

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

  // misses
  logic alloc_valid;
  logic [PASID_W-1:0] alloc_pasid;
  logic [VPN_W-1:0] alloc_vpn;
  page_size_e alloc_size;
  logic alloc_waiter_valid;
  logic [WAITER_W-1:0] alloc_waiter;
  logic alloc_need_write;
  logic alloc_pin;
  logic [DRIVE_W-1:0] alloc_stream;
  /* verilator lint_off UNUSEDSIGNAL */
  // watched by the bound checker only
  logic alloc_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  // re-requests after a pinned entry is cleared
  logic [ATC_WAYS-1:0] rerequest;
  atc_entry_t rerequest_entry[ATC_WAYS];
  logic [WAY_W-1:0] rerequest_way;
  logic drain;

  // micro-TLBs
  logic [NUM_DRIVES-1:0] utlb_hit;
  logic [VPN_W-1:0] utlb_ppn[NUM_DRIVES];
  logic lookup_hit;
  logic utlb_install;
  logic [DRIVE_W-1:0] utlb_install_stream;
  logic [PASID_W-1:0] utlb_install_pasid;
  logic [VPN_W-1:0] utlb_install_vpn;
  page_size_e utlb_install_size;
  logic [VPN_W-1:0] utlb_install_ppn;

  // epochs and pins
  logic [EPOCH_W-1:0] epoch;
  /* verilator lint_off UNUSEDSIGNAL */
  // watched by the bound checker only
  logic [NUM_EPOCHS-1:0][COUNT_W-1:0] epoch_count;
  logic pin_update_valid;
  logic pin_update_increment;
  logic [PIN_W-1:0] pin_update_old;
  logic pin_queue_overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic count_lookup;
  logic count_fill;
  logic count_record;
  logic pin_valid;
  logic [SLOT_W-1:0] pin_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  // invalidation work
  assign inv.work_ready = active && !inv_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inv_pending <= 1'b0;
    end else if (inv.work_valid && inv.work_ready) begin
      inv_pending <= 1'b1;
    end else if (grant_inv) begin
      inv_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (inv.work_valid && inv.work_ready) begin
      inv_work_q <= inv.work;
      for (int i = 0; i < VPN_W; i++) begin
        inv_mask_q[i] <= (inv.work.size_log2 > 6'(PAGE_SHIFT + i));
      end
    end
  end

  // inbound misses wait here for an SRAM slot
  vgd_fifo #(
      .WIDTH($bits(inbound_miss_t)),
      .DEPTH(4)
  ) u_inbound_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(utlb.miss_valid && utlb.miss_ready),
      .push_ready(inbound_push_ready),
      .push_data(utlb.miss),
      .pop_valid(inbound_valid),
      .pop_ready(grant_inbound),
      .pop_data(inbound_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy not needed
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign utlb.miss_ready = active && inbound_push_ready;

  // pre and record requests
  assign pre.req_ready = active && !pre_full && pin_ready;
  assign record.req_ready = active && !record_full;
  assign probe_load = !probe_valid || (grant_probe && (probe_step == 2'd2));
  assign probe_take_record = record_full && (!pre_full || probe_turn);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_full <= 1'b0;
      record_full <= 1'b0;
      probe_valid <= 1'b0;
      probe_turn <= 1'b0;
      probe_step <= '0;
    end else begin
      if (probe_load && (pre_full || record_full)) begin
        probe_valid  <= 1'b1;
        probe_record <= probe_take_record;
        probe_step   <= '0;
        probe_turn   <= !probe_take_record;
        if (probe_take_record) record_full <= 1'b0;
        else pre_full <= 1'b0;
      end else if (probe_load) begin
        probe_valid <= 1'b0;
      end else if (grant_probe) begin
        probe_step <= probe_step + 1'b1;
      end
      if (pre.req_valid && pre.req_ready) pre_full <= 1'b1;
      if (record.req_valid && record.req_ready) record_full <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pre.req_valid && pre.req_ready) pre_q <= pre.req;
    if (record.req_valid && record.req_ready) record_q <= record.req;
    if (probe_load) probe_req <= probe_take_record ? record_q : pre_q;
  end

  // a lookup starts only while the miss table can take its miss
  assign reservations = 3'(probe_reserved) + 3'(b_valid && (b_op == OP_INBOUND));
  assign reserve_ok   = free_count > (MISS_ID_W + 1)'(reservations);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_reserved <= '0;
    end else begin
      probe_reserved <= probe_reserved + 2'(grant_probe && (probe_step == 2'd0))
          - 2'(b_valid && (b_op == OP_PROBE) && (b_probe_step == 2'd2));
    end
  end

  // SRAM port: invalidation, fills, inbound, then pre and record
  assign want_inv = inv_pending;
  assign want_fill_read = fill_read_request;
  assign want_fill_write = fill_write_request;
  assign want_inbound = inbound_valid && reserve_ok;
  assign want_probe = probe_valid && ((probe_step != 2'd0) || reserve_ok);

  // invalidation is held back every other cycle so lookups keep half of the port
  assign grant_inv = want_inv && !(inv_last && (want_fill_read || want_fill_write || want_inbound || want_probe));
  assign grant_fill_read = !grant_inv && want_fill_read;
  assign grant_fill_write = !grant_inv && want_fill_write;
  assign grant_inbound = !grant_inv && !want_fill_read && !want_fill_write && want_inbound;
  assign grant_probe = !grant_inv && !want_fill_read && !want_fill_write && !want_inbound && want_probe;
  assign grant_lookup = grant_inbound || (grant_probe && (probe_step == 2'd0));

  always_ff @(posedge clk) begin
    if (!rst_n) inv_last <= 1'b0;
    else inv_last <= grant_inv;
  end

  always_comb begin
    array_set = fill_set;
    if (grant_inv) array_set = inv_work_q.set;
    else if (grant_inbound)
      array_set = atc_set_index(inbound_head.pasid, inbound_head.vpn, inbound_head.page_size);
    else if (grant_probe) array_set = atc_set_index(probe_req.pasid, probe_req.vpn, probe_size(probe_step));
  end

  assign array_read = (grant_inv && (inv_work_q.kind != INV_GLOBAL)) || grant_fill_read || grant_inbound
      || grant_probe;

  assign fill_entry.pasid = fill_pasid;
  assign fill_entry.vpn = fill_vpn;
  assign fill_entry.ppn = fill_ppn;
  assign fill_entry.size = fill_size;
  assign fill_entry.read = fill_read_permission;
  assign fill_entry.write = fill_write_permission;

  vgd_atc_array #(
      .ENTRY_W($bits(atc_entry_t))
  ) u_array (
      .clk(clk),
      .read(array_read),
      .write(fill_install),
      .write_way(fill_way),
      .set(array_set),
      .write_entry(fill_entry),
      .read_row(array_row)
  );

  for (genvar way = 0; way < ATC_WAYS; way++) begin : g_row
    assign row[way] = atc_entry_t'(array_row[way]);
  end

  // second stage registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= grant_inv || grant_fill_read || grant_inbound || grant_probe;
    end
  end

  always_ff @(posedge clk) begin
    b_set <= array_set;
    if (grant_inv) b_op <= OP_INV;
    else if (grant_fill_read) b_op <= OP_FILL_READ;
    else if (grant_inbound) b_op <= OP_INBOUND;
    else b_op <= OP_PROBE;
    b_work <= inv_work_q;
    b_mask <= inv_mask_q;
    b_inbound <= inbound_head;
    b_probe_record <= probe_record;
    b_probe_req <= probe_req;
    b_probe_step <= probe_step;
  end

  assign b_row_valid  = valid[b_set];
  assign b_row_pinned = pinned[b_set*ATC_WAYS+:ATC_WAYS];

  // way compare
  always_comb begin
    for (int way = 0; way < ATC_WAYS; way++) begin
      inv_hit[way] = b_row_valid[way] && (!b_work.pasid_valid || (row[way].pasid == b_work.pasid))
          && (((row[way].vpn ^ b_work.vpn) & page_mask(row[way].size) & ~b_mask) == '0);
      inbound_way_hit[way] = b_row_valid[way] && row[way].write && (row[way].pasid == b_inbound.pasid)
          && (row[way].size == b_inbound.page_size)
          && (row[way].vpn == (b_inbound.vpn & page_mask(b_inbound.page_size)));
      probe_way_hit[way] = b_row_valid[way] && (row[way].pasid == b_probe_req.pasid)
          && (b_probe_req.need_write ? row[way].write : row[way].read)
          && (row[way].size == probe_size(b_probe_step)) &&
          (row[way].vpn == (b_probe_req.vpn & page_mask(probe_size(b_probe_step))));
      fill_way_hit[way] = b_row_valid[way] && (row[way].pasid == fill_pasid) && (row[way].size == fill_size)
          && (row[way].vpn == fill_vpn);
    end
  end

  always_comb begin
    hit_way = '0;
    fill_match_way = '0;
    for (int way = ATC_WAYS - 1; way >= 0; way--) begin
      if ((b_op == OP_INBOUND) ? inbound_way_hit[way] : probe_way_hit[way]) hit_way = WAY_W'(way);
      if (fill_way_hit[way]) fill_match_way = WAY_W'(way);
    end
  end

  assign hit_entry = row[hit_way];
  assign inbound_hit = |inbound_way_hit;
  assign probe_hit = |probe_way_hit;
  assign fill_match_hit = |fill_way_hit;

  assign b_inv = b_valid && (b_op == OP_INV);
  assign b_global = b_inv && (b_work.kind == INV_GLOBAL);
  assign b_fill_answer = b_valid && (b_op == OP_INBOUND) && inbound_hit;
  assign b_inbound_miss = b_valid && (b_op == OP_INBOUND) && !inbound_hit;
  assign probe_earlier = (b_probe_step != 2'd0) && probe_answered;
  assign b_pre_answer = b_valid && (b_op == OP_PROBE) && !b_probe_record && probe_hit && !probe_earlier;
  assign b_record_answer = b_valid && (b_op == OP_PROBE) && b_probe_record && probe_hit && !probe_earlier;
  assign b_probe_miss = b_valid && (b_op == OP_PROBE) && (b_probe_step == 2'd2) && !probe_hit && !probe_earlier;

  // the three probes of one lookup reach this stage in order, so one flag serves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_answered <= 1'b0;
    end else if (b_valid && (b_op == OP_PROBE)) begin
      probe_answered <= probe_earlier || probe_hit;
    end
  end

  // fill victim, chosen from the flops in the write cycle
  assign fill_row_valid = valid[fill_set];

  // a pin taken in this cycle is not yet in the summary
  always_comb begin
    fill_row_pinned = pinned[fill_set*ATC_WAYS+:ATC_WAYS];
    if (pin_valid && (pin_slot[SLOT_W-1:WAY_W] == fill_set)) fill_row_pinned[pin_slot[WAY_W-1:0]] = 1'b1;
  end

  always_comb begin
    fill_way_found = 1'b1;
    fill_way = plru_victim(plru[fill_set], ~fill_row_pinned);
    if (fill_prefer_valid && fill_row_valid[fill_prefer_way]) begin
      fill_way = fill_prefer_way;
    end else if (!(&fill_row_valid)) begin
      for (int way = ATC_WAYS - 1; way >= 0; way--) begin
        if (!fill_row_valid[way]) fill_way = WAY_W'(way);
      end
    end else if (&fill_row_pinned) begin
      fill_way_found = 1'b0;
    end
  end

  assign fill_install = grant_fill_write && !fill_drop && fill_way_found;

  // valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else if (b_global) begin
      valid <= '0;
    end else begin
      if (b_inv) valid[b_set] <= b_row_valid & ~inv_hit;
      if (fill_install) valid[fill_set][fill_way] <= 1'b1;
    end
  end

  // replacement state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plru <= '0;
    end else begin
      for (int set = 0; set < ATC_SETS; set++) begin
        logic [PLRU_W-1:0] bits;
        bits = plru[set];
        if ((b_fill_answer || b_pre_answer || b_record_answer) && (b_set == SET_W'(set))) begin
          bits = plru_touch(bits, hit_way);
        end
        if (fill_install && (fill_set == SET_W'(set))) bits = plru_touch(bits, fill_way);
        plru[set] <= bits;
      end
    end
  end

  // misses from the second stage, else re-requests
  always_comb begin
    rerequest_way = '0;
    for (int way = ATC_WAYS - 1; way >= 0; way--) begin
      if (rerequest[way]) rerequest_way = WAY_W'(way);
    end
  end

  // a re-request waits for the rest of the invalidation, which would otherwise make it stale at once
  assign drain = (|rerequest) && !b_inbound_miss && !b_probe_miss && !inv.work_valid && !inv_pending && !b_inv
      && (free_count > (MISS_ID_W + 1)'(3'(reservations) + 3'(grant_lookup)));

  always_comb begin
    alloc_valid = b_inbound_miss || b_probe_miss || drain;
    alloc_waiter_valid = b_inbound_miss || b_probe_miss;
    alloc_need_write = 1'b1;
    alloc_pin = 1'b0;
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
    end else begin
      alloc_pasid = rerequest_entry[rerequest_way].pasid;
      alloc_vpn = rerequest_entry[rerequest_way].vpn;
      alloc_size = rerequest_entry[rerequest_way].size;
      alloc_waiter = '0;
    end
  end

  // a burst of pinned clears replaces the re-requests not yet made, because they only warm the cache
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rerequest <= '0;
    end else if (b_global) begin
      rerequest <= '0;
    end else if (b_inv && (|(inv_hit & b_row_pinned))) begin
      rerequest <= inv_hit & b_row_pinned;
    end else if (drain) begin
      rerequest[rerequest_way] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_inv && (|(inv_hit & b_row_pinned))) begin
      for (int way = 0; way < ATC_WAYS; way++) rerequest_entry[way] <= row[way];
    end
  end

  vgd_atc_miss #(
      .WAITER_W(WAITER_W)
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
      .free_count(free_count),
      .alloc_lost(alloc_lost),
      .snoop_valid(b_inv),
      .snoop_global(b_global),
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
      .fill_match_valid(b_valid && (b_op == OP_FILL_READ)),
      .fill_match_hit(fill_match_hit),
      .fill_match_way(fill_match_way),
      .fill_write_request(fill_write_request),
      .fill_write_grant(grant_fill_write),
      .fill_installed(fill_install),
      .fill_installed_way(fill_way),
      .fill_set(fill_set),
      .fill_pasid(fill_pasid),
      .fill_vpn(fill_vpn),
      .fill_ppn(fill_ppn),
      .fill_size(fill_size),
      .fill_read_permission(fill_read_permission),
      .fill_write_permission(fill_write_permission),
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
      .walk_accept(walk_accept)
  );

  assign ats_tcpl_ready = active;

  // answers; the walk yields to a second-stage answer on the same port
  assign walk_inbound = (walk_waiter < WAITER_W'(PRE_BASE));
  assign walk_pre = !walk_inbound && (walk_waiter < WAITER_W'(RECORD_BASE));
  assign walk_accept = walk_inbound ? !b_fill_answer : (walk_pre ? !b_pre_answer : !b_record_answer);
  assign walk_fill = walk_valid && walk_accept && walk_inbound;
  assign walk_pre_answer = walk_valid && walk_accept && walk_pre;
  assign walk_record_answer = walk_valid && walk_accept && !walk_inbound && !walk_pre;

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
      .pin_queue_overflow(pin_queue_overflow)
  );

  // micro-TLBs
  assign utlb_install = b_fill_answer || (walk_fill && (walk_result == XLATE_HIT));
  assign utlb_install_stream = b_fill_answer ? b_inbound.stream : walk_stream;
  assign utlb_install_pasid = b_fill_answer ? b_inbound.pasid : walk_pasid;
  assign utlb_install_vpn = b_fill_answer ? b_inbound.vpn : walk_vpn;
  assign utlb_install_size = b_fill_answer ? b_inbound.page_size : walk_size;
  assign utlb_install_ppn = b_fill_answer ? hit_entry.ppn : walk_ppn;

  for (genvar stream = 0; stream < NUM_DRIVES; stream++) begin : g_utlb
    vgd_atc_utlb u_utlb (
        .clk(clk),
        .rst_n(rst_n),
        .lookup_pasid(utlb.lookup.pasid),
        .lookup_vpn(utlb.lookup.vpn),
        .lookup_size(utlb.lookup.page_size),
        .lookup_hit(utlb_hit[stream]),
        .lookup_ppn(utlb_ppn[stream]),
        .install(utlb_install && (utlb_install_stream == DRIVE_W'(stream))),
        .install_pasid(utlb_install_pasid),
        .install_vpn(utlb_install_vpn),
        .install_size(utlb_install_size),
        .install_ppn(utlb_install_ppn),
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

  vgd_atc_epoch #(
      .COUNT_W(COUNT_W)
  ) u_epoch (
      .clk(clk),
      .rst_n(rst_n),
      .count_lookup(count_lookup),
      .count_fill(count_fill),
      .count_record(count_record),
      .release_mem(release_mem.valid && active),
      .release_mem_epoch(release_mem.data),
      .release_up(release_up.valid && active),
      .release_up_epoch(release_up.data),
      .release_record(release_record.valid && active),
      .release_record_epoch(release_record.data),
      .advance(inv.advance),
      .epoch(epoch),
      .epoch_idle(inv.epoch_idle),
      .count(epoch_count)
  );

  assign inv.epoch = epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) inv.work_done <= 1'b0;
    else inv.work_done <= b_inv;
  end
endmodule
