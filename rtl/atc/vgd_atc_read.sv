module vgd_atc_read
  import vgd_pkg::*;
  import vgd_atc_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               active,
    input logic [EPOCH_W-1:0] epoch,

    vgd_read_xlate_if.atc read_xlate,
    vgd_stream_if.sink    release_read_mem,
    vgd_stream_if.sink    release_read_up,

    // second-stage hit
    input logic                   b_read_answer,
    input read_miss_t             b_read,
    input logic       [VPN_W-1:0] hit_ppn,

    // waiter walk
    input logic                         walk_read_answer,
    input logic          [WAITER_W-1:0] walk_waiter,
    input xlate_result_e                walk_result,
    input logic          [   VPN_W-1:0] walk_ppn,
    input page_size_e                   walk_size,
    input logic          [ PASID_W-1:0] walk_pasid,
    input logic          [ DRIVE_W-1:0] walk_stream,
    input logic          [   VPN_W-1:0] walk_node_vpn,

    // invalidation applied in the second stage
    input logic               clear,
    input logic               clear_all,
    input logic               clear_pasid_valid,
    input logic [PASID_W-1:0] clear_pasid,
    input logic [  VPN_W-1:0] clear_vpn,
    input logic [  VPN_W-1:0] clear_mask,

    output logic                  count_lookup,
    output logic                  count_answer,
    output logic                  release_mem,
    output logic [   EPOCH_W-1:0] release_mem_epoch,
    output logic                  release_up,
    output logic [   EPOCH_W-1:0] release_up_epoch,
    output logic [NUM_DRIVES-1:0] conflict,
    output logic                  busy
);
  logic       [NUM_DRIVES-1:0] hit;
  logic       [     VPN_W-1:0] hit_page          [NUM_DRIVES];
  logic                        lookup_hit;
  logic       [     VPN_W-1:0] sram_page;
  logic       [     VPN_W-1:0] walk_page;
  logic                        answer_hit;
  logic                        install_valid;
  logic       [   DRIVE_W-1:0] install_stream;
  logic       [   PASID_W-1:0] install_pasid;
  logic       [     VPN_W-1:0] install_vpn;
  page_size_e                  install_size;
  logic       [     VPN_W-1:0] install_ppn;

  // answers carry the 4 KiB page that holds the address
  assign sram_page  = hit_ppn | (b_read.vpn & ~page_mask(b_read.page_size));
  assign walk_page  = walk_ppn | (walk_node_vpn & ~page_mask(walk_size));
  assign answer_hit = b_read_answer || (walk_read_answer && (walk_result == XLATE_HIT));

  always_ff @(posedge clk) begin
    if (!rst_n) read_xlate.answer_valid <= 1'b0;
    else read_xlate.answer_valid <= b_read_answer || walk_read_answer;
  end

  always_ff @(posedge clk) begin
    if (b_read_answer) begin
      read_xlate.answer.id <= b_read.id;
      read_xlate.answer.result <= XLATE_HIT;
      read_xlate.answer.ppn <= sram_page;
    end else begin
      read_xlate.answer.id <= RXLATE_ID_W'(walk_waiter - WAITER_W'(READ_BASE));
      read_xlate.answer.result <= walk_result;
      read_xlate.answer.ppn <= walk_page;
    end
    read_xlate.answer.epoch <= epoch;
  end

  // installs are registered as for the inbound micro-TLBs
  always_ff @(posedge clk) begin
    if (!rst_n) install_valid <= 1'b0;
    else install_valid <= answer_hit;
  end

  always_ff @(posedge clk) begin
    install_stream <= b_read_answer ? b_read.stream : walk_stream;
    install_pasid <= b_read_answer ? b_read.pasid : walk_pasid;
    install_vpn <= b_read_answer ? b_read.vpn : walk_node_vpn;
    install_size <= b_read_answer ? b_read.page_size : walk_size;
    install_ppn <= b_read_answer ? sram_page : walk_page;
  end

  for (genvar stream = 0; stream < NUM_DRIVES; stream++) begin : g_utlb
    vgd_atc_utlb u_utlb (
        .clk(clk),
        .rst_n(rst_n),
        .lookup_pasid(read_xlate.lookup.pasid),
        .lookup_vpn(read_xlate.lookup.vpn),
        .lookup_hit(hit[stream]),
        .lookup_ppn(hit_page[stream]),
        .lookup_conflict(conflict[stream]),
        .install(install_valid && (install_stream == DRIVE_W'(stream))),
        .install_pasid(install_pasid),
        .install_vpn(install_vpn),
        .install_size(install_size),
        .install_ppn(install_ppn),
        .clear(clear),
        .clear_all(clear_all),
        .clear_pasid_valid(clear_pasid_valid),
        .clear_pasid(clear_pasid),
        .clear_vpn(clear_vpn),
        .clear_mask(clear_mask)
    );
  end

  // same-cycle lookup
  assign lookup_hit = active && read_xlate.lookup_valid && hit[read_xlate.lookup.stream];
  assign read_xlate.lookup_hit = lookup_hit;
  assign read_xlate.lookup_ppn = hit_page[read_xlate.lookup.stream];
  assign read_xlate.lookup_epoch = epoch;

  // epochs
  assign count_lookup = lookup_hit;
  assign count_answer = answer_hit;
  assign release_read_mem.ready = active;
  assign release_read_up.ready = active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_mem <= 1'b0;
      release_up  <= 1'b0;
    end else begin
      release_mem <= release_read_mem.valid && active;
      release_up  <= release_read_up.valid && active;
    end
  end

  always_ff @(posedge clk) begin
    release_mem_epoch <= release_read_mem.data;
    release_up_epoch  <= release_read_up.data;
  end

  assign busy = read_xlate.lookup_valid || read_xlate.miss_valid || read_xlate.answer_valid || install_valid
      || release_read_mem.valid || release_read_up.valid || release_mem || release_up;
endmodule
