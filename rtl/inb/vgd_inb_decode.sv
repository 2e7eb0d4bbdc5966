module vgd_inb_decode
  import vgd_pkg::*;
  import vgd_inb_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    input  logic                aw_valid,
    output logic                aw_ready,
    input  logic [  S_ID_W-1:0] aw_id,
    input  logic [  ADDR_W-1:0] aw_addr,
    input  logic [   LEN_W-1:0] aw_len,
    input  logic [  SIZE_W-1:0] aw_size,
    input  logic [         1:0] aw_burst,
    input  logic [S_USER_W-1:0] aw_user,

    input logic [63:APERTURE_SHIFT] aperture_base,
    input logic [            63:12] hbm_base,
    input logic [            63:12] hbm_limit,
    input logic [   NUM_DRIVES-1:0] drive_enable,
    input logic [             15:0] drive_requester[NUM_DRIVES],
    input logic [     SQ_IDX_W-1:0] drive_depth_m1 [NUM_DRIVES],
    input logic [   NUM_DRIVES-1:0] contained,

    input logic       tag_write_valid,
    input tag_write_t tag_write,

    output logic [TAG_W-1:0] lookup_tag,
    input  logic             lookup_live,
    input  logic             lookup_discard,

    output logic                    utlb_valid,
    output utlb_req_t               utlb_request,
    input  logic                    utlb_hit,
    input  logic      [  VPN_W-1:0] utlb_ppn,
    input  logic      [EPOCH_W-1:0] utlb_epoch,

    output logic             inc_valid,
    output logic [TAG_W-1:0] inc_tag,

    output logic [TAG_W-1:0] fence_lookup_tag,
    input  logic             fence_lookup_fenced,
    input  logic             fence_waiting,
    output logic             count_pending,

    output logic     decided_valid,
    input  logic     decided_ready,
    output decided_t decided,

    output logic busy
);
  localparam int unsigned IN_FLIGHT_W = $clog2(DECIDED_DEPTH + 1);

  typedef struct packed {
    logic source;
    logic [63:0] va;
    logic [CMD_LEN_W-1:0] length;
    logic [PASID_W-1:0] pasid;
    page_size_e page_size;
    logic [DRIVE_W-1:0] drive;
  } window_t;

  // the source bit, set for a WRITE command, is stored in the read-write build only
  localparam int unsigned ENTRY_W = $bits(window_t) - (WRITE_PATH ? 0 : 1);

  // stage registers
  logic s1_valid;
  logic [S_ID_W-1:0] s1_id;
  logic [ADDR_W-1:0] s1_addr;
  logic [LEN_W-1:0] s1_len;
  logic [SIZE_W-1:0] s1_size;
  logic [1:0] s1_burst;
  logic [S_USER_W-1:0] s1_user;
  logic [NUM_DRIVES-1:0] s1_contained;
  logic s2_valid;
  decided_t s2;
  logic s3_valid;
  decided_t s3;
  logic s3_hit;
  logic [VPN_W-1:0] s3_ppn;
  logic [EPOCH_W-1:0] s3_epoch;

  // admission: every burst in the pipeline has a decided slot waiting
  logic [IN_FLIGHT_W-1:0] decided_count;
  logic [IN_FLIGHT_W+1:0] in_flight;

  assign in_flight = (IN_FLIGHT_W + 2)'(decided_count) + (IN_FLIGHT_W + 2)'(s1_valid)
      + (IN_FLIGHT_W + 2)'(s2_valid) + (IN_FLIGHT_W + 2)'(s3_valid);
  assign aw_ready = running && !fence_waiting && (in_flight < (IN_FLIGHT_W + 2)'(DECIDED_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s1_valid <= aw_valid && aw_ready;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_valid && aw_ready) begin
      s1_id <= aw_id;
      s1_addr <= aw_addr;
      s1_len <= aw_len;
      s1_size <= aw_size;
      s1_burst <= aw_burst;
      s1_user <= aw_user;
      s1_contained <= contained;
    end
  end

  // inbound copy of the tag table
  logic [ENTRY_W-1:0] window_read;
  /* verilator lint_off UNUSEDSIGNAL */
  // the read-only build drops the source bit
  window_t window_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic bypass_valid;
  logic [TAG_W-1:0] bypass_tag;
  logic [ENTRY_W-1:0] bypass_entry;
  window_t window;

  assign window_write.source = WRITE_PATH && tag_write.entry.opcode == OPCODE_WRITE;
  assign window_write.va = tag_write.entry.va;
  assign window_write.length = tag_write.entry.length;
  assign window_write.pasid = tag_write.entry.pasid;
  assign window_write.page_size = tag_write.entry.page_size;
  assign window_write.drive = tag_write.entry.drive;

  vgd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(ENTRY_W)
  ) u_window (
      .clk(clk),
      .write(tag_write_valid),
      .write_addr(tag_write.tag),
      .write_data(window_write[ENTRY_W-1:0]),
      .read(aw_valid && aw_ready),
      .read_addr(aw_addr[APERTURE_SHIFT-1:WINDOW_SHIFT]),
      .read_data(window_read)
  );

  // a table write in the cycle of the read is not seen by the read
  always_ff @(posedge clk) begin
    if (!rst_n) bypass_valid <= 1'b0;
    else bypass_valid <= tag_write_valid;
  end

  always_ff @(posedge clk) begin
    bypass_tag   <= tag_write.tag;
    bypass_entry <= window_write[ENTRY_W-1:0];
  end

  // stage one: aperture decode
  logic [TAG_W-1:0] tag;
  logic [WINDOW_SHIFT-1:0] offset;
  logic in_aperture;
  logic requester_found;
  logic [DRIVE_W-1:0] requester;
  logic burst_legal;
  logic control;
  logic [DRIVE_W-1:0] chunk_drive;
  logic [BEAT_ADDR_W-1:0] chunk_beat;
  logic cq_start;
  logic [WINDOW_SHIFT:0] span_last;
  logic [WINDOW_SHIFT:0] range_end;
  logic in_range;
  logic page_cross;

  assign tag = s1_addr[APERTURE_SHIFT-1:WINDOW_SHIFT];
  assign offset = s1_addr[WINDOW_SHIFT-1:0];
  assign lookup_tag = tag;
  assign window = window_t'($bits(window_t)'((bypass_valid && bypass_tag == tag) ? bypass_entry : window_read));
  assign in_aperture = s1_addr[63:APERTURE_SHIFT] == aperture_base;

  always_comb begin
    requester_found = 1'b0;
    requester = '0;
    for (int d = NUM_DRIVES - 1; d >= 0; d--) begin
      if (drive_enable[d] && drive_requester[d] == s1_user) begin
        requester_found = 1'b1;
        requester = DRIVE_W'(d);
      end
    end
  end

  assign page_cross = (6'(s1_addr[PAGE_SHIFT-1:BEAT_SHIFT]) + 6'(s1_len[1:0])) > 6'd31;
  assign burst_legal = (s1_burst == 2'b01) && (s1_size == SIZE_W'(BEAT_SHIFT)) && (s1_len < 8'd4)
      && !page_cross;

  assign control = (tag >= CONTROL_TAG_FIRST) && offset[WINDOW_SHIFT-1];
  assign chunk_drive = tag[DRIVE_W-1:0];
  assign chunk_beat = offset[15:BEAT_SHIFT];
  assign cq_start = (chunk_beat >= CQ_FIRST_BEAT && chunk_beat < CQ_END_BEAT) || chunk_beat == ACQ_BEAT;

  // every addressed byte of the burst inside [va, va + length) of the window
  assign span_last = {1'b0, offset[WINDOW_SHIFT-1:BEAT_SHIFT] + 10'(s1_len[1:0]), 7'h7f};
  assign range_end = (WINDOW_SHIFT + 1)'(window.va[WINDOW_SHIFT-1:0]) + (WINDOW_SHIFT + 1)'(window.length);
  assign in_range = (offset >= window.va[WINDOW_SHIFT-1:0]) && (span_last < range_end);

  decided_t s1_decided;

  always_comb begin
    s1_decided = '0;
    s1_decided.kind = BURST_DISCARD;
    s1_decided.resp = RESP_OKAY;
    s1_decided.id = s1_id;
    s1_decided.len = s1_len;
    s1_decided.tag = tag;
    s1_decided.address = {window.va[63:WINDOW_SHIFT], offset};
    s1_decided.stream = requester;
    s1_decided.pasid = window.pasid;
    s1_decided.page_size = window.page_size;
    s1_decided.beat = chunk_beat;
    s1_decided.depth_m1 = drive_depth_m1[chunk_drive];
    if (!in_aperture) begin
      s1_decided.resp = RESP_DECERR;
    end else if (!requester_found || !burst_legal || s1_contained[requester]) begin
      s1_decided.resp = RESP_SLVERR;
    end else if (control) begin
      if (chunk_drive == requester && cq_start) s1_decided.kind = BURST_CQ;
      else s1_decided.resp = RESP_SLVERR;
    end else if (!lookup_live || window.drive != requester || !in_range || window.source) begin
      s1_decided.resp = RESP_SLVERR;
    end else if (!lookup_discard) begin
      s1_decided.kind = BURST_DATA;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) s2 <= s1_decided;
  end

  // stage two: a write to a tag whose fence has been issued is refused before its lookup
  decided_t s2_decided;

  assign fence_lookup_tag = tag;
  assign count_pending = s2_valid && s2.kind == BURST_DATA && !fence_lookup_fenced;

  always_comb begin
    s2_decided = s2;
    if (s2.kind == BURST_DATA && fence_lookup_fenced) begin
      s2_decided.kind = BURST_DISCARD;
      s2_decided.resp = RESP_SLVERR;
    end
  end

  // micro-TLB lookup, counted by the ATC in this cycle on a hit
  assign utlb_valid = count_pending;
  assign utlb_request.stream = s2.stream;
  assign utlb_request.pasid = s2.pasid;
  assign utlb_request.vpn = s2.address[ADDR_W-1:PAGE_SHIFT];
  assign utlb_request.page_size = s2.page_size;

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3 <= s2_decided;
      s3_hit <= utlb_valid && utlb_hit;
      s3_ppn <= utlb_ppn;
      s3_epoch <= utlb_epoch;
    end
  end

  // stage three: physical address and route
  logic [VPN_W-1:0] physical;

  assign physical = s3_ppn;

  decided_t s3_decided;

  always_comb begin
    s3_decided = s3;
    if (s3_hit) begin
      s3_decided.translated = 1'b1;
      s3_decided.address = {physical, s3.address[PAGE_SHIFT-1:0]};
      s3_decided.epoch = s3_epoch;
      s3_decided.local_route = page_local(physical, hbm_base, hbm_limit);
    end
  end

  assign inc_valid = s3_valid && s3.kind == BURST_DATA;
  assign inc_tag   = s3.tag;

  // decided bursts wait here for their write data
  /* verilator lint_off UNUSEDSIGNAL */
  // admission keeps a slot for every burst in flight; the checker watches it
  logic decided_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  vgd_fifo #(
      .WIDTH($bits(decided_t)),
      .DEPTH(DECIDED_DEPTH)
  ) u_decided (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(s3_valid),
      .push_ready(decided_push_ready),
      .push_data(s3_decided),
      .pop_valid(decided_valid),
      .pop_ready(decided_ready),
      .pop_data(decided),
      .count(decided_count)
  );

  assign busy = in_flight != '0;
endmodule
