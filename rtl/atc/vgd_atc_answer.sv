module vgd_atc_answer
  import vgd_pkg::*;
  import vgd_atc_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic [EPOCH_W-1:0] epoch,

    // second stage
    input logic                          b_fill_answer,
    input logic                          b_pre_answer,
    input logic                          b_record_answer,
    input logic                          b_walk_answer,
    input logic                          b_read_answer,
    input logic          [    SET_W-1:0] b_set,
    /* verilator lint_off UNUSEDSIGNAL */
    // the hint is not needed, the answer is at the entry's own size
    input inbound_miss_t                 b_inbound,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [MISS_ID_W-1:0] b_probe_id,
    input logic                          b_probe_pin,
    input logic          [    WAY_W-1:0] hit_way,
    input logic          [    VPN_W-1:0] hit_ppn,
    input page_size_e                    hit_size,

    // waiter walk
    input  logic                         walk_valid,
    input  logic          [WAITER_W-1:0] walk_waiter,
    input  xlate_result_e                walk_result,
    input  logic          [   VPN_W-1:0] walk_ppn,
    input  page_size_e                   walk_size,
    input  logic          [  SLOT_W-1:0] walk_slot,
    input  logic                         walk_pin,
    input  logic          [ PASID_W-1:0] walk_pasid,
    input  logic          [   VPN_W-1:0] walk_vpn,
    input  logic          [   VPN_W-1:0] walk_node_vpn,
    input  logic          [ DRIVE_W-1:0] walk_stream,
    output logic                         walk_accept,
    output logic                         walk_read_answer,

    // answer ports
    output logic          fill_valid,
    output inbound_fill_t fill,
    output logic          pre_rsp_valid,
    output xlate_rsp_t    pre_rsp,
    output logic          record_rsp_valid,
    output xlate_rsp_t    record_rsp,
    output logic          walk_rsp_valid,
    output xlate_rsp_t    walk_rsp,

    // pins
    output logic              pin_valid,
    output logic [SLOT_W-1:0] pin_slot,

    // micro-TLB install
    output logic                     install_valid,
    output logic       [DRIVE_W-1:0] install_stream,
    output logic       [PASID_W-1:0] install_pasid,
    output logic       [  VPN_W-1:0] install_vpn,
    output page_size_e               install_size,
    output logic       [  VPN_W-1:0] install_ppn,

    // epoch counts
    output logic count_fill,
    output logic count_record,
    output logic count_walk
);
  logic walk_inbound;
  logic walk_pre;
  logic walk_read;
  logic walk_fill;
  logic walk_pre_answer;
  logic walk_record;
  logic walk_walk;
  logic walk_record_answer;
  logic walk_walk_answer;
  logic [VPN_W-1:0] hit_page;
  logic [VPN_W-1:0] walk_page;

  // the walk yields to a second-stage answer on the same port
  assign walk_inbound = (walk_waiter < WAITER_W'(PRE_BASE));
  assign walk_pre = !walk_inbound && (walk_waiter < WAITER_W'(RECORD_BASE));
  assign walk_record = !walk_inbound && !walk_pre && (walk_waiter < WAITER_W'(WALK_BASE));
  assign walk_walk = !walk_inbound && !walk_pre && !walk_record && (walk_waiter < WAITER_W'(READ_BASE));
  assign walk_read = WRITE_PATH && (walk_waiter >= WAITER_W'(READ_BASE));

  always_comb begin
    if (walk_inbound) walk_accept = !b_fill_answer;
    else if (walk_pre) walk_accept = !b_pre_answer;
    else if (walk_record) walk_accept = !b_record_answer;
    else if (walk_walk) walk_accept = !b_walk_answer;
    else walk_accept = !b_read_answer;
  end

  assign walk_fill = walk_valid && walk_accept && walk_inbound;
  assign walk_pre_answer = walk_valid && walk_accept && walk_pre;
  assign walk_record_answer = walk_valid && walk_accept && walk_record;
  assign walk_walk_answer = walk_valid && walk_accept && walk_walk;
  assign walk_read_answer = walk_valid && walk_accept && walk_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
      pre_rsp_valid <= 1'b0;
      record_rsp_valid <= 1'b0;
      walk_rsp_valid <= 1'b0;
    end else begin
      fill_valid <= b_fill_answer || walk_fill;
      pre_rsp_valid <= b_pre_answer || walk_pre_answer;
      record_rsp_valid <= b_record_answer || walk_record_answer;
      walk_rsp_valid <= b_walk_answer || walk_walk_answer;
    end
  end

  // inbound answers carry the 4 KiB page that holds the address
  assign hit_page  = hit_ppn | (b_inbound.vpn & ~page_mask(hit_size));
  assign walk_page = walk_ppn | (walk_node_vpn & ~page_mask(walk_size));

  always_ff @(posedge clk) begin
    if (b_fill_answer) begin
      fill.ticket <= b_inbound.ticket;
      fill.result <= XLATE_HIT;
      fill.ppn <= hit_page;
    end else begin
      fill.ticket <= TICKET_W'(walk_waiter);
      fill.result <= walk_result;
      fill.ppn <= walk_page;
    end
    fill.epoch <= epoch;

    if (b_pre_answer) begin
      pre_rsp.id <= b_probe_id;
      pre_rsp.result <= XLATE_HIT;
      pre_rsp.ppn <= hit_ppn;
      pre_rsp.page_size <= hit_size;
      pre_rsp.slot <= {b_set, hit_way};
    end else begin
      pre_rsp.id <= MISS_ID_W'(walk_waiter);
      pre_rsp.result <= walk_result;
      pre_rsp.ppn <= walk_ppn;
      pre_rsp.page_size <= walk_size;
      pre_rsp.slot <= walk_slot;
    end
    pre_rsp.epoch <= epoch;

    if (b_record_answer) begin
      record_rsp.id <= b_probe_id;
      record_rsp.result <= XLATE_HIT;
      record_rsp.ppn <= hit_ppn;
      record_rsp.page_size <= hit_size;
      record_rsp.slot <= {b_set, hit_way};
    end else begin
      record_rsp.id <= MISS_ID_W'(walk_waiter);
      record_rsp.result <= walk_result;
      record_rsp.ppn <= walk_ppn;
      record_rsp.page_size <= walk_size;
      record_rsp.slot <= walk_slot;
    end
    record_rsp.epoch <= epoch;

    if (b_walk_answer) begin
      walk_rsp.id <= b_probe_id;
      walk_rsp.result <= XLATE_HIT;
      walk_rsp.ppn <= hit_ppn;
      walk_rsp.page_size <= hit_size;
      walk_rsp.slot <= {b_set, hit_way};
    end else begin
      walk_rsp.id <= MISS_ID_W'(walk_waiter);
      walk_rsp.result <= walk_result;
      walk_rsp.ppn <= walk_ppn;
      walk_rsp.page_size <= walk_size;
      walk_rsp.slot <= walk_slot;
    end
    walk_rsp.epoch <= epoch;
  end

  // pins
  assign pin_valid = (b_pre_answer && b_probe_pin) || (walk_pre_answer && walk_pin);
  assign pin_slot  = b_pre_answer ? {b_set, hit_way} : walk_slot;

  // micro-TLB installs are registered to keep the second-stage compare off the install path
  always_ff @(posedge clk) begin
    if (!rst_n) install_valid <= 1'b0;
    else install_valid <= b_fill_answer || (walk_fill && (walk_result == XLATE_HIT));
  end

  always_ff @(posedge clk) begin
    install_stream <= b_fill_answer ? b_inbound.stream : walk_stream;
    install_pasid <= b_fill_answer ? b_inbound.pasid : walk_pasid;
    install_vpn <= b_fill_answer ? b_inbound.vpn : walk_vpn;
    install_size <= b_fill_answer ? hit_size : walk_size;
    install_ppn <= b_fill_answer ? hit_ppn : walk_ppn;
  end

  // epoch counts
  assign count_fill   = b_fill_answer || (walk_fill && (walk_result == XLATE_HIT));
  assign count_record = b_record_answer || (walk_record_answer && (walk_result == XLATE_HIT));
  assign count_walk   = b_walk_answer || (walk_walk_answer && (walk_result == XLATE_HIT));
endmodule
