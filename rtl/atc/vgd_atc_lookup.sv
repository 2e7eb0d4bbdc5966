module vgd_atc_lookup
  import vgd_pkg::*;
  import vgd_atc_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic active,

    // requesters
    input  logic          inv_valid,
    input  logic          inv_accept,
    output logic          inv_idle,
    input  inv_work_t     inv_work,
    output logic          inv_busy,
    input  logic          miss_valid,
    output logic          miss_ready,
    input  inbound_miss_t miss,
    input  logic          pre_valid,
    output logic          pre_ready,
    input  xlate_req_t    pre_req,
    input  logic          record_valid,
    output logic          record_ready,
    input  xlate_req_t    record_req,
    /* verilator lint_off UNUSEDSIGNAL */
    // a walk lookup never needs write permission or a pin
    input  logic          walk_valid,
    output logic          walk_ready,
    input  xlate_req_t    walk_req,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    // write-path misses, not read in the read-only build
    input  logic          read_valid,
    output logic          read_ready,
    input  read_miss_t    read_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          pin_ready,
    input  logic [MISS_ID_W:0] free_count,
    output logic [2:0]    reservations,
    output logic          grant_lookup,

    // fills and re-requests
    input  logic               fill_read_request,
    output logic               fill_read_grant,
    input  logic               fill_write_request,
    output logic               fill_write_grant,
    input  logic               fill_install,
    input  logic [  WAY_W-1:0] fill_way,
    input  logic [  SET_W-1:0] fill_set,
    input  atc_entry_t         fill_entry,
    input  logic               drain_request,
    input  logic [  SET_W-1:0] drain_set,
    output logic               drain_grant,

    // second stage
    output logic [         SET_W-1:0] b_set,
    output inv_work_t                 b_work,
    output logic [         VPN_W-1:0] b_mask,
    output inbound_miss_t             b_inbound,
    output probe_client_e             b_probe_client,
    output xlate_req_t                b_probe_req,
    output read_miss_t                b_read,
    input  logic [      ATC_WAYS-1:0] b_row_valid,
    output atc_entry_t                row             [ATC_WAYS],
    output logic [      ATC_WAYS-1:0] inv_hit,
    output logic [         WAY_W-1:0] hit_way,
    output atc_entry_t                hit_entry,
    output logic                      b_inv,
    output logic                      b_global,
    output logic                      b_drain,
    output logic                      b_fill_answer,
    output logic                      b_pre_answer,
    output logic                      b_record_answer,
    output logic                      b_walk_answer,
    output logic                      b_inbound_miss,
    output logic                      b_probe_miss,
    output logic                      b_read_answer,
    output logic                      b_read_miss,
    output logic                      fill_match_valid,
    output logic                      fill_match_hit,
    output logic [         WAY_W-1:0] fill_match_way,

    output logic busy
);
  // invalidation input
  logic inv_pending;
  inv_work_t inv_work_q;
  logic [VPN_W-1:0] inv_mask_q;
  logic inv_last;

  // inbound misses
  logic inbound_valid;
  inbound_miss_t inbound_head;
  logic inbound_push_ready;

  // inbound lookups that missed at their hint size
  logic again_valid;
  inbound_miss_t again_head;
  logic [1:0] again_step;
  logic [1:0] again_count;
  logic b_inbound_again;
  logic [1:0] b_inbound_step;
  page_size_e b_inbound_size;

  // write-path misses
  logic read_waiting;
  read_miss_t read_head;
  logic read_turn;

  // pre and record requests
  logic pre_full;
  xlate_req_t pre_q;
  logic record_full;
  xlate_req_t record_q;
  logic walk_full;
  xlate_req_t walk_q;
  logic probe_valid;
  probe_client_e probe_client;
  xlate_req_t probe_req;
  logic [1:0] probe_step;
  logic probe_load;
  logic probe_take_other;
  logic probe_take_walk;
  logic probe_turn;
  logic walk_turn;
  logic [1:0] probe_reserved;

  // arbitration
  logic reserve_ok;
  logic want_inv;
  logic want_inbound;
  logic want_probe;
  logic want_read;
  logic want_slot;
  logic grant_inv;
  logic grant_slot;
  logic grant_again;
  logic grant_inbound;
  logic grant_read;
  logic grant_probe;
  logic fill_hold;

  // SRAM access
  logic array_read;
  logic [SET_W-1:0] array_set;
  logic [ATC_WAYS-1:0][ENTRY_W-1:0] array_row;

  // second stage
  logic b_valid;
  sram_op_e b_op;
  logic b_reserve;
  logic b_set_clear;
  logic b_global_clear;
  logic [1:0] b_probe_step;
  logic probe_answered;
  logic probe_earlier;
  logic [ATC_WAYS-1:0] inbound_way_hit;
  logic [ATC_WAYS-1:0] probe_way_hit;
  logic [ATC_WAYS-1:0] fill_way_hit;
  logic [ATC_WAYS-1:0] read_way_hit;
  logic [ATC_WAYS-1:0] answer_way_hit;
  logic inbound_hit;
  logic probe_hit;

  // invalidation work
  assign inv_idle = !inv_pending;
  assign inv_busy  = inv_valid || inv_pending || b_inv;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inv_pending <= 1'b0;
    end else if (inv_accept) begin
      inv_pending <= 1'b1;
    end else if (grant_inv) begin
      inv_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (inv_accept) begin
      inv_work_q <= inv_work;
      inv_mask_q <= range_mask(inv_work.size_log2);
    end
  end

  // inbound misses wait here for an SRAM slot
  vgd_fifo #(
      .WIDTH($bits(inbound_miss_t)),
      .DEPTH(4)
  ) u_inbound_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(miss_valid && miss_ready),
      .push_ready(inbound_push_ready),
      .push_data(miss),
      .pop_valid(inbound_valid),
      .pop_ready(grant_inbound),
      .pop_data(inbound_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy not needed
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign miss_ready = active && inbound_push_ready;

  // A lookup that misses at its hint is queued to read the other two sizes ahead of new lookups.
  // Two places are enough: a second one fills only in a cycle whose grant went to a fill or an
  // invalidation, and then the second stage holds no inbound lookup in the next cycle.
  vgd_fifo #(
      .WIDTH($bits(inbound_miss_t) + 2),
      .DEPTH(2)
  ) u_again_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(b_inbound_again),
      /* verilator lint_off PINCONNECTEMPTY */
      // never full, see above
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data({b_inbound, b_inbound_step + 2'd1}),
      .pop_valid(again_valid),
      .pop_ready(grant_again),
      .pop_data({again_head, again_step}),
      .count(again_count)
  );

  // write-path misses share the inbound slot, taking turns with inbound misses
  if (WRITE_PATH) begin : g_read_queue
    logic read_push_ready;

    vgd_fifo #(
        .WIDTH($bits(read_miss_t)),
        .DEPTH(4)
    ) u_read_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(read_valid && read_ready),
        .push_ready(read_push_ready),
        .push_data(read_req),
        .pop_valid(read_waiting),
        .pop_ready(grant_read),
        .pop_data(read_head),
        /* verilator lint_off PINCONNECTEMPTY */
        // occupancy not needed
        .count()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign read_ready = active && read_push_ready;

    always_ff @(posedge clk) begin
      if (!rst_n) read_turn <= 1'b0;
      else if (grant_read) read_turn <= 1'b0;
      else if (grant_inbound) read_turn <= 1'b1;
    end
  end else begin : g_no_read_queue
    assign read_ready = 1'b0;
    assign read_waiting = 1'b0;
    assign read_head = '0;
    assign read_turn = 1'b0;
  end

  // pre, record and walk requests
  // pre lookups alternate with the other two, and record and walk lookups share that turn
  // between them
  assign pre_ready = active && !pre_full && pin_ready;
  assign record_ready = active && !record_full;
  assign walk_ready = active && !walk_full;
  assign probe_load = !probe_valid || (grant_probe && (probe_step == 2'd2));
  assign probe_take_other = (record_full || walk_full) && (!pre_full || probe_turn);
  assign probe_take_walk = probe_take_other && walk_full && (!record_full || walk_turn);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_full <= 1'b0;
      record_full <= 1'b0;
      walk_full <= 1'b0;
      probe_valid <= 1'b0;
      probe_client <= PROBE_PRE;
      probe_turn <= 1'b0;
      walk_turn <= 1'b0;
      probe_step <= '0;
    end else begin
      if (probe_load && (pre_full || record_full || walk_full)) begin
        probe_valid  <= 1'b1;
        probe_step   <= '0;
        probe_turn   <= !probe_take_other;
        if (probe_take_walk) begin
          probe_client <= PROBE_WALK;
          walk_full <= 1'b0;
          walk_turn <= 1'b0;
        end else if (probe_take_other) begin
          probe_client <= PROBE_RECORD;
          record_full <= 1'b0;
          walk_turn <= 1'b1;
        end else begin
          probe_client <= PROBE_PRE;
          pre_full <= 1'b0;
        end
      end else if (probe_load) begin
        probe_valid <= 1'b0;
      end else if (grant_probe) begin
        probe_step <= probe_step + 1'b1;
      end
      if (pre_valid && pre_ready) pre_full <= 1'b1;
      if (record_valid && record_ready) record_full <= 1'b1;
      if (walk_valid && walk_ready) walk_full <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pre_valid && pre_ready) pre_q <= pre_req;
    if (record_valid && record_ready) record_q <= record_req;
    if (walk_valid && walk_ready) begin
      walk_q <= walk_req;
      walk_q.need_write <= 1'b0;
      walk_q.pin <= 1'b0;
    end
    if (probe_load) begin
      if (probe_take_walk) probe_req <= walk_q;
      else if (probe_take_other) probe_req <= record_q;
      else probe_req <= pre_q;
    end
  end

  // a lookup starts only while the miss table can take its miss
  assign reservations = 3'(probe_reserved) + 3'(again_count) + 3'(b_reserve);
  assign reserve_ok   = free_count > (MISS_ID_W + 1)'(reservations);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_reserved <= '0;
    end else begin
      probe_reserved <= probe_reserved + 2'(grant_probe && (probe_step == 2'd0))
          - 2'(b_valid && (b_op == OP_PROBE) && (b_probe_step == 2'd2));
    end
  end

  // SRAM port: invalidation, fills, inbound, pre and record, then re-request reads
  assign want_inv = inv_pending;
  assign want_inbound = inbound_valid && reserve_ok;
  assign want_read = read_waiting && reserve_ok;
  assign want_slot = !again_valid && (want_inbound || want_read);
  assign want_probe = probe_valid && ((probe_step != 2'd0) || reserve_ok);

  // A probe of the fill's set in the second stage may pin a way in this cycle, and invalidation
  // work of that set, or a global one, may clear the way that the fill found for its page and mark
  // it for a re-request. The install waits a cycle until the pin, the clear and the mark are in
  // flops, which keeps the tag compare off the victim choice and the SRAM enables.
  assign fill_hold = (b_set_clear && (b_set == fill_set)) || b_global_clear;

  // invalidation is held back every other cycle so lookups keep half of the port
  assign grant_inv = want_inv && !(inv_last && (fill_read_request || fill_write_request || again_valid
      || want_slot || want_probe || drain_request));
  assign fill_read_grant = !grant_inv && fill_read_request;
  assign fill_write_grant = !grant_inv && fill_write_request && !fill_hold;
  assign grant_again = !grant_inv && !fill_read_request && !fill_write_request && again_valid;
  assign grant_slot = !grant_inv && !fill_read_request && !fill_write_request && want_slot;
  assign grant_inbound = grant_slot && want_inbound && !(want_read && read_turn);
  assign grant_read = grant_slot && want_read && !(want_inbound && !read_turn);
  assign grant_probe = !grant_inv && !fill_read_request && !fill_write_request && !again_valid && !want_slot
      && want_probe;
  assign drain_grant = !grant_inv && !fill_read_request && !fill_write_request && !again_valid && !want_slot
      && !want_probe && drain_request;
  assign grant_lookup = grant_slot || (grant_probe && (probe_step == 2'd0));

  always_ff @(posedge clk) begin
    if (!rst_n) inv_last <= 1'b0;
    else inv_last <= grant_inv;
  end

  always_comb begin
    array_set = fill_set;
    if (grant_inv) array_set = inv_work_q.set;
    else if (grant_again)
      array_set = atc_set_index(again_head.pasid, again_head.vpn, inbound_size(again_head.page_size, again_step));
    else if (grant_inbound)
      array_set = atc_set_index(inbound_head.pasid, inbound_head.vpn, inbound_head.page_size);
    else if (grant_read) array_set = atc_set_index(read_head.pasid, read_head.vpn, read_head.page_size);
    else if (grant_probe) array_set = atc_set_index(probe_req.pasid, probe_req.vpn, probe_size(probe_step));
    else if (drain_grant) array_set = drain_set;
  end

  assign array_read = (grant_inv && (inv_work_q.kind != INV_GLOBAL)) || fill_read_grant || grant_again
      || grant_slot || grant_probe || drain_grant;

  vgd_atc_array #(
      .ENTRY_W(ENTRY_W)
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
  // The kinds that the reservations and the fill hold read are decoded ahead of their flops,
  // because both lie on the path to the SRAM enables.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_reserve <= 1'b0;
      b_set_clear <= 1'b0;
      b_global_clear <= 1'b0;
    end else begin
      b_valid <= grant_inv || fill_read_grant || grant_again || grant_slot || grant_probe || drain_grant;
      b_reserve <= grant_again || grant_inbound || (WRITE_PATH && grant_read);
      b_set_clear <= grant_inv || grant_probe;
      b_global_clear <= grant_inv && (inv_work_q.kind == INV_GLOBAL);
    end
  end

  always_ff @(posedge clk) begin
    b_set <= array_set;
    if (grant_inv) b_op <= OP_INV;
    else if (fill_read_grant) b_op <= OP_FILL_READ;
    else if (grant_again || grant_inbound) b_op <= OP_INBOUND;
    else if (grant_read) b_op <= OP_READ;
    else if (grant_probe) b_op <= OP_PROBE;
    else b_op <= OP_DRAIN;
    b_work <= inv_work_q;
    b_mask <= inv_mask_q;
    b_inbound <= grant_again ? again_head : inbound_head;
    b_inbound_step <= grant_again ? again_step : 2'd0;
    b_probe_client <= probe_client;
    b_probe_req <= probe_req;
    b_read <= read_head;
    b_probe_step <= probe_step;
  end

  // way compare
  assign b_inbound_size = inbound_size(b_inbound.page_size, b_inbound_step);

  always_comb begin
    for (int way = 0; way < ATC_WAYS; way++) begin
      inv_hit[way] = b_row_valid[way] && (!b_work.pasid_valid || (row[way].pasid == b_work.pasid))
          && (((row[way].vpn ^ b_work.vpn) & page_mask(row[way].size) & ~b_mask) == '0);
      inbound_way_hit[way] = b_row_valid[way] && row[way].write && (row[way].pasid == b_inbound.pasid)
          && (row[way].size == b_inbound_size) && (row[way].vpn == (b_inbound.vpn & page_mask(b_inbound_size)));
      probe_way_hit[way] = b_row_valid[way] && !b_probe_req.fresh && (row[way].pasid == b_probe_req.pasid)
          && (b_probe_req.need_write ? row[way].write : row[way].read)
          && (row[way].size == probe_size(b_probe_step)) &&
          (row[way].vpn == (b_probe_req.vpn & page_mask(probe_size(b_probe_step))));
      fill_way_hit[way] = b_row_valid[way] && (row[way].pasid == fill_entry.pasid)
          && (row[way].size == fill_entry.size) && (row[way].vpn == fill_entry.vpn);
    end
  end

  // a write-path miss needs read permission at the size the write path gave
  if (WRITE_PATH) begin : g_read_compare
    always_comb begin
      for (int way = 0; way < ATC_WAYS; way++) begin
        read_way_hit[way] = b_row_valid[way] && row[way].read && (row[way].pasid == b_read.pasid)
            && (row[way].size == b_read.page_size)
            && (row[way].vpn == (b_read.vpn & page_mask(b_read.page_size)));
      end
    end

    assign answer_way_hit = (b_op == OP_INBOUND) ? inbound_way_hit
        : ((b_op == OP_READ) ? read_way_hit : probe_way_hit);
  end else begin : g_no_read_compare
    assign read_way_hit = '0;
    assign answer_way_hit = (b_op == OP_INBOUND) ? inbound_way_hit : probe_way_hit;
  end

  always_comb begin
    hit_way = '0;
    fill_match_way = '0;
    for (int way = ATC_WAYS - 1; way >= 0; way--) begin
      if (answer_way_hit[way]) hit_way = WAY_W'(way);
      if (fill_way_hit[way]) fill_match_way = WAY_W'(way);
    end
  end

  assign hit_entry = row[hit_way];
  assign inbound_hit = |inbound_way_hit;
  assign probe_hit = |probe_way_hit;
  assign fill_match_hit = |fill_way_hit;
  assign fill_match_valid = b_valid && (b_op == OP_FILL_READ);

  assign b_inv = b_valid && (b_op == OP_INV);
  assign b_global = b_inv && (b_work.kind == INV_GLOBAL);
  assign b_drain = b_valid && (b_op == OP_DRAIN);
  assign b_fill_answer = b_valid && (b_op == OP_INBOUND) && inbound_hit;
  assign b_inbound_again = b_valid && (b_op == OP_INBOUND) && !inbound_hit && (b_inbound_step != 2'd2);
  assign b_inbound_miss = b_valid && (b_op == OP_INBOUND) && !inbound_hit && (b_inbound_step == 2'd2);
  assign b_read_answer = b_valid && (b_op == OP_READ) && (|read_way_hit);
  assign b_read_miss = WRITE_PATH && b_valid && (b_op == OP_READ) && !(|read_way_hit);
  assign probe_earlier = (b_probe_step != 2'd0) && probe_answered;
  assign b_pre_answer = b_valid && (b_op == OP_PROBE) && (b_probe_client == PROBE_PRE) && probe_hit
      && !probe_earlier;
  assign b_record_answer = b_valid && (b_op == OP_PROBE) && (b_probe_client == PROBE_RECORD) && probe_hit
      && !probe_earlier;
  assign b_walk_answer = b_valid && (b_op == OP_PROBE) && (b_probe_client == PROBE_WALK) && probe_hit
      && !probe_earlier;
  assign b_probe_miss = b_valid && (b_op == OP_PROBE) && (b_probe_step == 2'd2) && !probe_hit && !probe_earlier;

  // the three probes of one lookup reach this stage in order, so one flag serves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe_answered <= 1'b0;
    end else if (b_valid && (b_op == OP_PROBE)) begin
      probe_answered <= probe_earlier || probe_hit;
    end
  end

  assign busy = inv_pending || inbound_valid || again_valid || read_waiting || pre_full || record_full || walk_full
      || probe_valid || b_valid;
endmodule
