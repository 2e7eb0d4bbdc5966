module vgd_inb_read
  import vgd_pkg::*;
  import vgd_inb_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    input  logic                ar_valid,
    output logic                ar_ready,
    input  logic [  S_ID_W-1:0] ar_id,
    input  logic [  ADDR_W-1:0] ar_addr,
    input  logic [   LEN_W-1:0] ar_len,
    input  logic [  SIZE_W-1:0] ar_size,
    input  logic [         1:0] ar_burst,
    input  logic [S_USER_W-1:0] ar_user,

    output logic              r_valid,
    input  logic              r_ready,
    output logic [S_ID_W-1:0] r_id,
    output logic [DATA_W-1:0] r_data,
    output logic [       1:0] r_resp,
    output logic              r_last,

    input logic [63:APERTURE_SHIFT] aperture_base,
    input logic [   NUM_DRIVES-1:0] drive_enable,
    input logic [             15:0] drive_requester[NUM_DRIVES],
    input logic [     SQ_IDX_W-1:0] drive_depth_m1 [NUM_DRIVES],
    input logic [   NUM_DRIVES-1:0] contained,

    input logic             tag_write_valid,
    input logic [TAG_W-1:0] tag_write_tag,
    input logic             tag_write_sgl,

    output logic [  TAG_W-1:0] lookup_tag    [3],
    input  logic               lookup_live   [3],
    input  logic [DRIVE_W-1:0] lookup_drive  [3],
    // the read-only build refuses data-window reads before the lookup
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               lookup_discard,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic           request_valid,
    input  logic           request_ready,
    output aperture_read_t request,

    input  logic           beat_valid,
    output logic           beat_ready,
    // the id is taken from the order queue, so the beat's own copy is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  aperture_beat_t beat,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      source_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      source_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output wrp_read_t source,

    input  logic      source_beat_valid,
    output logic      source_beat_ready,
    // as for the submission engine, the id is taken from the order queue
    /* verilator lint_off UNUSEDSIGNAL */
    input  wrp_beat_t source_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic reject,
    output logic refuse,

    output logic busy
);
  localparam int unsigned ORDER_DEPTH = WRITE_PATH ? 64 : 4;
  localparam int unsigned REQUEST_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned REQUEST_COUNT_W = $clog2(REQUEST_DEPTH + 1);
  localparam logic [6:0] ASQ_BLOCK = 7'(CHUNK_ASQ_OFFSET >> 9);

  typedef struct packed {
    logic [S_ID_W-1:0] id;
    logic [LEN_W-1:0] len;
    logic forward;
    logic [1:0] resp;
  } order_t;

  logic r1_valid;
  logic [S_ID_W-1:0] r1_id;
  logic [ADDR_W-1:0] r1_addr;
  logic [LEN_W-1:0] r1_len;
  logic [SIZE_W-1:0] r1_size;
  logic [1:0] r1_burst;
  logic [S_USER_W-1:0] r1_user;
  logic [NUM_DRIVES-1:0] r1_contained;
  logic [COUNT_W-1:0] order_count;
  logic [REQUEST_COUNT_W-1:0] request_count;
  logic [REQUEST_COUNT_W-1:0] source_count;

  // the last beat of a read still counts while it waits in the R slice
  logic slice_last;

  assign slice_last = r_valid && r_last;
  assign ar_ready = running && (32'(order_count) + 32'(r1_valid) + 32'(slice_last) < ORDER_DEPTH)
      && (32'(request_count) + 32'(r1_valid) < REQUEST_DEPTH)
      && (32'(source_count) + 32'(r1_valid) < REQUEST_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) r1_valid <= 1'b0;
    else r1_valid <= ar_valid && ar_ready;
  end

  always_ff @(posedge clk) begin
    if (ar_valid && ar_ready) begin
      r1_id <= ar_id;
      r1_addr <= ar_addr;
      r1_len <= ar_len;
      r1_size <= ar_size;
      r1_burst <= ar_burst;
      r1_user <= ar_user;
      r1_contained <= contained;
    end
  end

  // decode
  logic [TAG_W-1:0] tag;
  logic [WINDOW_SHIFT-1:0] offset;
  logic in_aperture;
  logic requester_found;
  logic [DRIVE_W-1:0] requester;
  logic burst_legal;
  logic page_cross;
  logic control;
  logic [DRIVE_W-1:0] chunk_drive;
  logic [BEAT_ADDR_W-1:0] first_beat;
  logic [BEAT_ADDR_W-1:0] last_beat;
  logic own_chunk;
  logic sq_ok;
  logic asq_ok;
  logic list_ok;
  logic [SQ_IDX_W-1:0] depth_m1;

  assign tag = r1_addr[APERTURE_SHIFT-1:WINDOW_SHIFT];
  assign offset = r1_addr[WINDOW_SHIFT-1:0];
  assign in_aperture = r1_addr[63:APERTURE_SHIFT] == aperture_base;

  always_comb begin
    requester_found = 1'b0;
    requester = '0;
    for (int d = NUM_DRIVES - 1; d >= 0; d--) begin
      if (drive_enable[d] && drive_requester[d] == r1_user) begin
        requester_found = 1'b1;
        requester = DRIVE_W'(d);
      end
    end
  end

  assign page_cross = (6'(r1_addr[PAGE_SHIFT-1:BEAT_SHIFT]) + 6'(r1_len[1:0])) > 6'd31;
  assign burst_legal = (r1_burst == 2'b01) && (r1_size == SIZE_W'(BEAT_SHIFT)) && (r1_len < 8'd4)
      && !page_cross;

  assign control = (tag >= CONTROL_TAG_FIRST) && offset[WINDOW_SHIFT-1];
  assign chunk_drive = tag[DRIVE_W-1:0];
  assign own_chunk = chunk_drive == requester;
  assign depth_m1 = drive_depth_m1[chunk_drive];
  assign first_beat = offset[15:BEAT_SHIFT];
  assign last_beat = first_beat + BEAT_ADDR_W'(r1_len[1:0]);

  // a beat is inside a queue when the first entry it addresses is inside
  assign sq_ok = own_chunk && offset[15:13] == 3'b000 && offset[12:6] <= depth_m1
      && {last_beat[5:0], 1'b0} <= depth_m1;
  assign asq_ok = own_chunk && offset[15:9] == ASQ_BLOCK && last_beat[8:2] == ASQ_BLOCK;

  // lists touched by the burst: at most three, consecutive; a data window looks up its own tag
  if (WRITE_PATH) begin : g_data_lookup
    assign lookup_tag[0] = control ? {chunk_drive, first_beat[7:1]} : tag;
  end else begin : g_list_lookup
    assign lookup_tag[0] = {chunk_drive, first_beat[7:1]};
  end
  assign lookup_tag[1] = {chunk_drive, first_beat[7:1] + 7'd1};
  assign lookup_tag[2] = {chunk_drive, last_beat[7:1]};

  // a command with an SGL data pointer has no list. the bit is read only with live, like the drive.
  logic [NUM_TAGS-1:0] tag_sgl;
  logic lookup_sgl[3];

  always_ff @(posedge clk) begin
    if (tag_write_valid) tag_sgl[tag_write_tag] <= tag_write_sgl;
  end

  always_comb begin
    for (int i = 0; i < 3; i++) lookup_sgl[i] = tag_sgl[lookup_tag[i]];
  end

  always_comb begin
    list_ok = offset[15] && lookup_live[0] && lookup_drive[0] == requester && !lookup_sgl[0]
        && lookup_live[2] && lookup_drive[2] == requester && !lookup_sgl[2];
    if (first_beat[7:1] != last_beat[7:1] && !(lookup_live[1] && lookup_drive[1] == requester && !lookup_sgl[1])) begin
      list_ok = 1'b0;
    end
  end

  // data-window reads that pass the router's checks go to the write path
  logic to_source;

  if (WRITE_PATH) begin : g_source_check
    assign to_source = in_aperture && requester_found && !r1_contained[requester] && burst_legal
        && !control && lookup_live[0] && lookup_drive[0] == requester;
  end else begin : g_no_source
    assign to_source = 1'b0;
  end

  order_t order_in;
  logic   forward;

  always_comb begin
    order_in.id = r1_id;
    order_in.len = r1_len;
    order_in.forward = 1'b0;
    order_in.resp = RESP_SLVERR;
    if (!in_aperture) order_in.resp = RESP_DECERR;
    else if (requester_found && !r1_contained[requester] && burst_legal && control
        && (sq_ok || asq_ok || list_ok)) begin
      order_in.forward = 1'b1;
      order_in.resp = RESP_OKAY;
    end
  end

  assign forward = order_in.forward || to_source;
  assign reject  = r1_valid && !forward;

  // requests to the submission engine
  aperture_read_t request_in;

  assign request_in.id = r1_id;
  assign request_in.drive = requester;
  assign request_in.offset = r1_addr[APERTURE_SHIFT-1:0];
  assign request_in.len = r1_len;

  logic request_pop_valid;
  logic request_push_valid;

  assign request_push_valid = r1_valid && order_in.forward;
  /* verilator lint_off UNUSEDSIGNAL */
  // admission keeps room for the decode stage; the checker watches it
  logic request_push_ready;
  logic order_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  vgd_fifo #(
      .WIDTH($bits(aperture_read_t)),
      .DEPTH(REQUEST_DEPTH)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(request_push_valid),
      .push_ready(request_push_ready),
      .push_data(request_in),
      .pop_valid(request_pop_valid),
      .pop_ready(request_ready),
      .pop_data(request),
      .count(request_count)
  );

  assign request_valid = request_pop_valid;

  // requests to the write path, and the source of every queued read
  logic head_source;
  logic head_done;

  if (WRITE_PATH) begin : g_source
    logic source_push_valid;
    wrp_read_t source_in;
    logic source_pop_valid;
    /* verilator lint_off UNUSEDSIGNAL */
    // admission keeps room for the decode stage
    logic source_push_ready;
    logic source_order_ready;
    logic source_order_valid;
    logic [COUNT_W-1:0] source_order_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign source_push_valid = r1_valid && to_source;
    assign source_in.id = r1_id;
    assign source_in.stream = requester;
    assign source_in.tag = tag;
    assign source_in.offset = offset;
    assign source_in.len = r1_len[1:0];
    assign source_in.discard = lookup_discard;

    vgd_fifo #(
        .WIDTH($bits(wrp_read_t)),
        .DEPTH(REQUEST_DEPTH)
    ) u_source (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(source_push_valid),
        .push_ready(source_push_ready),
        .push_data(source_in),
        .pop_valid(source_pop_valid),
        .pop_ready(source_ready),
        .pop_data(source),
        .count(source_count)
    );

    assign source_valid = source_pop_valid;

    vgd_fifo #(
        .WIDTH(1),
        .DEPTH(ORDER_DEPTH)
    ) u_order_source (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(r1_valid),
        .push_ready(source_order_ready),
        .push_data(to_source),
        .pop_valid(source_order_valid),
        .pop_ready(head_done),
        .pop_data(head_source),
        .count(source_order_count)
    );
  end else begin : g_no_source_queue
    assign source_valid = 1'b0;
    assign source = '0;
    assign source_count = '0;
    assign head_source = 1'b0;
  end

  // read data in AR order
  logic head_valid;
  order_t head;
  logic [LEN_W-1:0] beat_count;

  vgd_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(r1_valid),
      .push_ready(order_push_ready),
      .push_data(order_in),
      .pop_valid(head_valid),
      .pop_ready(head_done),
      .pop_data(head),
      .count(order_count)
  );

  logic              beat_out_valid;
  logic [S_ID_W-1:0] beat_out_id;
  logic [DATA_W-1:0] beat_out_data;
  logic [       1:0] beat_out_resp;
  logic              beat_out_last;
  logic              slice_ready;

  always_comb begin
    beat_out_valid = 1'b0;
    beat_out_id = head.id;
    beat_out_data = '0;
    beat_out_resp = head.resp;
    beat_out_last = beat_count == head.len;
    beat_ready = 1'b0;
    source_beat_ready = 1'b0;
    if (head_valid) begin
      if (head.forward) begin
        beat_out_valid = beat_valid;
        beat_out_data = beat.data;
        beat_out_resp = beat.resp;
        beat_out_last = beat.last;
        beat_ready = slice_ready;
      end else if (head_source) begin
        beat_out_valid = source_beat_valid;
        beat_out_data = source_beat.data;
        beat_out_resp = source_beat.resp;
        beat_out_last = source_beat.last;
        source_beat_ready = slice_ready;
      end else begin
        beat_out_valid = 1'b1;
      end
    end
  end

  assign head_done = beat_out_valid && slice_ready && beat_out_last;

  // a read the write path refused counts once, on its last beat
  assign refuse = head_done && head_source && source_beat.refused;

  always_ff @(posedge clk) begin
    if (!rst_n) beat_count <= '0;
    else if (head_done) beat_count <= '0;
    else if (beat_out_valid && slice_ready) beat_count <= beat_count + 1'b1;
  end

  // The R channel leaves from a register slice. The data inputs of the submission engine and
  // the write path otherwise run through the unit to the block's read data in the same cycle,
  // a path that the port budgets leave no room for.
  assign slice_ready = !r_valid || r_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) r_valid <= 1'b0;
    else if (slice_ready) r_valid <= beat_out_valid;
  end

  always_ff @(posedge clk) begin
    if (beat_out_valid && slice_ready) begin
      r_id <= beat_out_id;
      r_data <= beat_out_data;
      r_resp <= beat_out_resp;
      r_last <= beat_out_last;
    end
  end

  assign busy = r1_valid || order_count != '0 || request_count != '0 || source_count != '0
      || r_valid;
endmodule
