module vgd_ring_out
  import vgd_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // validated descriptor from the check pipeline
    input  logic                      push,
    output logic                      push_ready,
    input  logic        [ RING_W-1:0] push_ring,
    // reserved fields and flags other than the interrupt and SGL are checked upstream
    /* verilator lint_off UNUSEDSIGNAL */
    input  descriptor_t               push_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [PASID_W-1:0] push_pasid,
    input  logic                      push_irq_enable,
    input  detail_e                   push_detail,
    input  logic                      push_contained,
    input  logic                      push_phase,
    output logic        [COUNT_W-1:0] count,
    output logic                      pending,

    input  logic             rid_valid,
    input  logic [RID_W-1:0] rid_next,
    output logic             rid_take,

    vgd_stream_if.source open,
    vgd_stream_if.source request
);
  localparam int unsigned REQUEST_DEPTH = 2;

  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic [15:0] cpl_tag;
    logic [63:0] cpl_va;
    logic [PASID_W-1:0] pasid;
    logic irq;
    logic immediate;
    logic [7:0] status;
    logic [7:0] detail;
    logic [7:0] opcode;
    logic [DRIVE_W-1:0] drive;
    logic [31:0] nsid;
    logic [63:0] slba;
    logic [NLB_W-1:0] nlb;
    logic [63:0] dst_va;
    logic sgl;
    logic [SGL_SEG_BYTES_W-1:0] sgl_bytes;
    logic phase;
  } accepted_t;

  // accepted descriptors wait here for a rid
  accepted_t accepted;
  accepted_t out_head;
  logic open_fire;
  request_t request_entry;
  logic request_push_ready;
  logic [1:0] request_count;

  always_comb begin
    accepted.ring = push_ring;
    accepted.cpl_tag = push_desc.cpl_tag;
    accepted.cpl_va = push_desc.cpl_va;
    accepted.pasid = push_pasid;
    accepted.irq = push_desc.flags[FLAG_IRQ] && push_irq_enable;
    accepted.immediate = (push_detail != DETAIL_NONE) || push_contained;
    if (push_contained) accepted.status = STATUS_DRIVE_CONTAINED;
    else if (push_detail != DETAIL_NONE) accepted.status = STATUS_INVALID;
    else accepted.status = STATUS_SUCCESS;
    accepted.detail = push_detail;
    accepted.opcode = push_desc.opcode;
    accepted.drive = push_desc.drive[DRIVE_W-1:0];
    accepted.nsid = push_desc.nsid;
    accepted.slba = push_desc.slba;
    accepted.nlb = push_desc.nlb;
    accepted.dst_va = push_desc.dst_va;
    accepted.sgl = push_desc.flags[FLAG_SGL];
    accepted.sgl_bytes = '0;
    accepted.phase = push_phase;
    if (push_desc.flags[FLAG_SGL]) accepted.sgl_bytes = {9'(push_desc.sgl_count_m1[7:0]) + 9'd1, 4'h0};
  end

  vgd_fifo #(
      .WIDTH($bits(accepted_t)),
      .DEPTH(DEPTH)
  ) u_accepted (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push),
      .push_ready(push_ready),
      .push_data(accepted),
      .pop_valid(pending),
      .pop_ready(open_fire),
      .pop_data(out_head),
      .count(count)
  );

  assign open.valid = pending && rid_valid && (out_head.immediate || request_push_ready);
  assign open.data.rid = rid_next;
  assign open.data.ring = out_head.ring;
  assign open.data.cpl_tag = out_head.cpl_tag;
  assign open.data.cpl_va = out_head.cpl_va;
  assign open.data.pasid = out_head.pasid;
  assign open.data.irq = out_head.irq;
  assign open.data.immediate = out_head.immediate;
  assign open.data.status = out_head.status;
  assign open.data.detail = out_head.detail;
  assign open_fire = open.valid && open.ready;
  assign rid_take = open_fire;

  always_comb begin
    request_entry.rid = rid_next;
    request_entry.ring = out_head.ring;
    request_entry.opcode = out_head.opcode;
    request_entry.drive = out_head.drive;
    request_entry.nsid = out_head.nsid;
    request_entry.slba = out_head.slba;
    request_entry.nlb = out_head.nlb;
    request_entry.dst_va = out_head.dst_va;
    request_entry.pasid = out_head.pasid;
    request_entry.cpl_va = out_head.cpl_va;
    request_entry.sgl = out_head.sgl;
    request_entry.sgl_bytes = out_head.sgl_bytes;
    request_entry.contain_phase = out_head.phase;
  end

  vgd_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(REQUEST_DEPTH)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(open_fire && !out_head.immediate),
      .push_ready(request_push_ready),
      .push_data(request_entry),
      .pop_valid(request.valid),
      .pop_ready(request.ready),
      .pop_data(request.data),
      .count(request_count)
  );

  logic unused_out;
  assign unused_out = ^request_count;
endmodule
