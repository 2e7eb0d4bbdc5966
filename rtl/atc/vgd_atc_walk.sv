module vgd_atc_walk
  import vgd_pkg::*;
  import vgd_atc_pkg::waiter_t;
#(
    parameter int unsigned WAITER_W = 10,
    parameter int unsigned WAITERS  = 608
) (
    input logic clk,
    input logic rst_n,

    // completed entries
    input  logic                         done_valid,
    input  logic         [MISS_ID_W-1:0] done_index,
    output logic                         done_pop,
    input  tcpl_status_e                 done_status,
    input  logic         [  PASID_W-1:0] done_pasid,
    input  logic         [    VPN_W-1:0] done_vpn,
    input  logic         [    VPN_W-1:0] done_ppn,
    input  page_size_e                   done_size,
    input  logic                         done_read,
    input  logic                         done_write,

    // entry under walk
    output logic [MISS_ID_W-1:0] engine_index,
    input  logic                 engine_usable,
    input  logic                 engine_has_waiters,
    input  logic                 engine_pin_waiter,
    input  logic                 engine_fill_owed,
    input  logic                 engine_entry_installed,
    input  logic [   SLOT_W-1:0] engine_entry_slot,
    input  logic [ WAITER_W-1:0] engine_head,
    input  logic [ WAITER_W-1:0] engine_tail,
    output logic                 engine_finish,
    output logic                 engine_defer,
    output logic [  PASID_W-1:0] engine_pasid,

    // waiters kept for a reopened entry
    output logic                      kept_any,
    output logic       [WAITER_W-1:0] kept_head,
    output logic       [WAITER_W-1:0] kept_tail,
    output logic       [   VPN_W-1:0] kept_vpn,
    output page_size_e                kept_key,

    // waiters from the alloc stage
    input logic                   waiter_write,
    input logic    [WAITER_W-1:0] waiter_write_index,
    input waiter_t                waiter_write_data,
    input logic                   append_link,
    input logic    [WAITER_W-1:0] append_after,
    input logic    [WAITER_W-1:0] append_waiter,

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
  localparam int unsigned PRE_BASE = STAGE_TICKETS;

  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_WALK_START,
    ENGINE_WALK,
    ENGINE_FINISH
  } engine_state_e;

  engine_state_e                engine_state;
  tcpl_status_e                 engine_status;
  logic          [   VPN_W-1:0] engine_vpn;
  logic          [   VPN_W-1:0] engine_ppn;
  page_size_e                   engine_size;
  logic                         engine_read;
  logic                         engine_write;
  logic                         engine_installed;
  logic          [  SLOT_W-1:0] engine_slot;
  logic                         engine_hold;
  logic                         engine_leave;
  logic                         engine_pin_wait;

  logic                         node_valid;
  logic          [WAITER_W-1:0] node_index;
  waiter_t                      node;
  logic          [WAITER_W-1:0] node_next;
  logic                         node_covered;
  logic                         node_keep;
  logic                         node_proceed;
  logic                         node_last;
  logic                         node_inbound;
  logic                         node_pre;
  logic                         walk_read;
  logic          [WAITER_W-1:0] walk_read_index;

  logic                         next_write;
  logic          [WAITER_W-1:0] next_write_index;
  logic          [WAITER_W-1:0] next_write_value;

  // waiter lists
  vgd_ram_1r1w #(
      .DEPTH(WAITERS),
      .WIDTH($bits(waiter_t))
  ) u_waiters (
      .clk(clk),
      .write(waiter_write),
      .write_addr(waiter_write_index),
      .write_data(waiter_write_data),
      .read(walk_read),
      .read_addr(walk_read_index),
      .read_data(node)
  );

  vgd_ram_1r1w #(
      .DEPTH(WAITERS),
      .WIDTH(WAITER_W)
  ) u_links (
      .clk(clk),
      .write(next_write),
      .write_addr(next_write_index),
      .write_data(next_write_value),
      .read(walk_read),
      .read_addr(walk_read_index),
      .read_data(node_next)
  );

  // waiter walk. An entry with a pin waiter is walked after its install, because the answer
  // carries the slot. Other entries are walked while the install runs, and the install path frees
  // the entry when the walk ends first without keeping a waiter.
  assign engine_pin_wait = engine_pin_waiter && engine_fill_owed;
  assign engine_hold = (engine_state == ENGINE_FINISH) && kept_any && engine_fill_owed;
  assign engine_defer = (engine_state == ENGINE_FINISH) && !kept_any && engine_fill_owed;
  assign engine_finish = (engine_state == ENGINE_FINISH) && !engine_fill_owed;
  assign engine_leave = (engine_state == ENGINE_FINISH) && !engine_hold;
  assign done_pop = ((engine_state == ENGINE_IDLE) || engine_leave) && done_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_state <= ENGINE_IDLE;
      node_valid   <= 1'b0;
    end else begin
      unique case (engine_state)
        ENGINE_IDLE: if (done_valid) engine_state <= ENGINE_WALK_START;
        ENGINE_WALK_START: begin
          if (engine_pin_wait) begin
            engine_state <= ENGINE_WALK_START;
          end else if (engine_has_waiters) begin
            engine_state <= ENGINE_WALK;
            node_valid   <= 1'b1;
          end else begin
            engine_state <= ENGINE_FINISH;
          end
        end
        ENGINE_WALK: begin
          if (node_proceed && node_last) begin
            engine_state <= ENGINE_FINISH;
            node_valid   <= 1'b0;
          end
        end
        ENGINE_FINISH: begin
          if (engine_hold) engine_state <= ENGINE_FINISH;
          else engine_state <= done_valid ? ENGINE_WALK_START : ENGINE_IDLE;
        end
        default: engine_state <= ENGINE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (done_pop) begin
      engine_index <= done_index;
      engine_status <= done_status;
      engine_pasid <= done_pasid;
      engine_vpn <= done_vpn;
      engine_ppn <= done_ppn & page_mask(done_size);
      engine_size <= done_size;
      engine_read <= done_read;
      engine_write <= done_write;
    end
    if (engine_state == ENGINE_WALK_START) begin
      engine_installed <= engine_entry_installed && !engine_fill_owed;
      engine_slot <= engine_entry_slot;
    end
  end

  // waiter decision
  assign node_inbound = (node_index < WAITER_W'(PRE_BASE));
  assign node_pre = !node_inbound && (node_index < WAITER_W'(PRE_BASE + PRE_SLOTS));
  assign node_last = (node_index == engine_tail);
  assign node_covered = (engine_status != TCPL_SUCCESS) ? (node.vpn == engine_vpn)
      : (((node.vpn ^ engine_vpn) & page_mask(
      engine_size
  )) == '0);
  assign node_keep = !engine_usable || !node_covered;

  always_comb begin
    if (engine_status != TCPL_SUCCESS) walk_result = XLATE_FAULT;
    else if (!(node.need_write ? engine_write : engine_read)) walk_result = XLATE_NOT_PRESENT;
    else if (node_pre && node.pin && !engine_installed) walk_result = XLATE_NOPIN;
    else walk_result = XLATE_HIT;
  end

  assign walk_valid = (engine_state == ENGINE_WALK) && node_valid && !node_keep;
  assign walk_waiter = node_index;
  assign walk_size = engine_size;
  assign walk_ppn = engine_ppn;
  assign walk_slot = engine_slot;
  assign walk_pin = node_pre && node.pin && engine_installed && (walk_result == XLATE_HIT);
  assign walk_pasid = engine_pasid;
  assign walk_vpn = node.vpn & page_mask(walk_size);
  assign walk_stream = node.stream;

  assign walk_node_vpn = node.vpn;

  // a kept waiter is relinked, which needs the link RAM write port that a merge may hold
  assign node_proceed = (engine_state == ENGINE_WALK) && node_valid
      && (node_keep ? !(kept_any && append_link) : walk_accept);

  always_comb begin
    walk_read = 1'b0;
    walk_read_index = node_next;
    if ((engine_state == ENGINE_WALK_START) && engine_has_waiters) begin
      walk_read = 1'b1;
      walk_read_index = engine_head;
    end else if (node_proceed && !node_last) begin
      walk_read = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_read) node_index <= walk_read_index;
    if (engine_state == ENGINE_WALK_START) kept_any <= 1'b0;
    if (node_proceed && node_keep) begin
      kept_any  <= 1'b1;
      kept_tail <= node_index;
      if (!kept_any) begin
        kept_head <= node_index;
        kept_vpn  <= node.vpn;
        kept_key  <= node_inbound ? node.hint : PAGE_4K;
      end
    end
  end

  always_comb begin
    next_write = 1'b0;
    next_write_index = append_after;
    next_write_value = append_waiter;
    if (append_link) begin
      next_write = 1'b1;
    end else if (node_proceed && node_keep && kept_any) begin
      next_write = 1'b1;
      next_write_index = kept_tail;
      next_write_value = node_index;
    end
  end
endmodule
