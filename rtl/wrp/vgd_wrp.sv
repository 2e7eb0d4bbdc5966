module vgd_wrp
  import vgd_pkg::*;
  import vgd_wrp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    vgd_cfg_if.wrp           cfg,
    vgd_tag_if.reader        tag_write,
    vgd_stream_if.sink       wrp_read,
    vgd_stream_if.source     wrp_rdata,
    vgd_stream_if.source     read_mark,
    vgd_read_xlate_if.reader read_xlate,
    vgd_stream_if.source     release_read_mem,
    vgd_stream_if.source     release_read_up,
    vgd_axi_rd_if.master     mem_rd,
    vgd_axi_rd_if.master     up_rd,

    output logic idle
);
  localparam int unsigned MARK_SOURCES = 3;
  localparam int unsigned MARK_FAIL = 0;
  localparam int unsigned MARK_MEM = 1;
  localparam int unsigned MARK_UP = 2;
  localparam int unsigned FILL_MEM = 0;
  localparam int unsigned FILL_UP = 1;
  localparam int unsigned FILL_EMPTY = 2;

  // reset, registered at the unit boundary
  logic unit_rst_n;
  logic running;

  vgd_reset_reg u_reset (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n),
      .running(running)
  );

  // reorder buffer
  logic alloc_valid;
  logic alloc_ready;
  logic [S_ID_W-1:0] alloc_id;
  logic [1:0] alloc_len;
  logic alloc_refused;
  logic [ROB_INDEX_W-1:0] alloc_index;
  logic fill_valid[3];
  logic [ROB_INDEX_W-1:0] fill_index[3];
  logic [DATA_W-1:0] fill_data[2];
  logic [1:0] fill_resp[3];
  logic rob_empty;

  vgd_wrp_rob #(
      .BEATS(ROB_BEATS)
  ) u_rob (
      .clk(clk),
      .rst_n(unit_rst_n),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_id(alloc_id),
      .alloc_len(alloc_len),
      .alloc_refused(alloc_refused),
      .alloc_index(alloc_index),
      .fill_valid(fill_valid),
      .fill_index(fill_index),
      .fill_data(fill_data),
      .fill_resp(fill_resp),
      .beat_valid(wrp_rdata.valid),
      .beat_ready(wrp_rdata.ready),
      .beat(wrp_rdata.data),
      .empty(rob_empty)
  );

  // decode and pieces
  logic piece_valid;
  logic piece_ready;
  piece_t piece;
  logic empty_valid;
  logic [ROB_INDEX_W-1:0] empty_index;
  logic [1:0] empty_resp;
  logic fail_valid;
  logic fail_take;
  beat_ref_t fail_beat;
  logic decode_idle;

  vgd_wrp_decode u_decode (
      .clk(clk),
      .rst_n(unit_rst_n),
      .running(running),
      .tag_write_valid(tag_write.valid),
      .tag_write(tag_write.data),
      .read_valid(wrp_read.valid),
      .read_ready(wrp_read.ready),
      .read(wrp_read.data),
      .alloc_valid(alloc_valid),
      .alloc_ready(alloc_ready),
      .alloc_id(alloc_id),
      .alloc_len(alloc_len),
      .alloc_refused(alloc_refused),
      .alloc_index(alloc_index),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .empty_allow(!fail_valid),
      .empty_valid(empty_valid),
      .empty_index(empty_index),
      .empty_resp(empty_resp),
      .idle(decode_idle)
  );

  // translation
  logic [ISSUE_COUNT_W-1:0] mem_count;
  logic [ISSUE_COUNT_W-1:0] up_count;
  logic mem_throttle;
  logic up_throttle;
  logic mem_push_valid;
  logic up_push_valid;
  issue_t push;
  logic mem_skip_valid;
  logic up_skip_valid;
  logic [EPOCH_W-1:0] skip_epoch;
  logic xlate_idle;

  vgd_wrp_xlate u_xlate (
      .clk(clk),
      .rst_n(unit_rst_n),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece(piece),
      .read_xlate(read_xlate),
      .hbm_base(cfg.hbm_base),
      .hbm_limit(cfg.hbm_limit),
      .mem_count(mem_count),
      .up_count(up_count),
      .throttle(mem_throttle || up_throttle),
      .mem_push_valid(mem_push_valid),
      .up_push_valid(up_push_valid),
      .push(push),
      .mem_skip_valid(mem_skip_valid),
      .up_skip_valid(up_skip_valid),
      .skip_epoch(skip_epoch),
      .fail_valid(fail_valid),
      .fail_take(fail_take),
      .fail_beat(fail_beat),
      .idle(xlate_idle)
  );

  // read ports
  logic mem_mark_valid;
  logic mem_mark_take;
  cid_t mem_mark_cid;
  logic mem_idle;
  logic up_mark_valid;
  logic up_mark_take;
  cid_t up_mark_cid;
  logic up_idle;

  vgd_wrp_issue u_mem (
      .clk(clk),
      .rst_n(unit_rst_n),
      .push_valid(mem_push_valid),
      .push(push),
      .count(mem_count),
      .skip_valid(mem_skip_valid),
      .skip_epoch(skip_epoch),
      .ar_valid(mem_rd.ar_valid),
      .ar_ready(mem_rd.ar_ready),
      .ar_id(mem_rd.ar_id),
      .ar_addr(mem_rd.ar_addr),
      .r_valid(mem_rd.r_valid),
      .r_id(mem_rd.r_id),
      .r_data(mem_rd.r_data),
      .r_resp(mem_rd.r_resp),
      .fill_valid(fill_valid[FILL_MEM]),
      .fill_index(fill_index[FILL_MEM]),
      .fill_data(fill_data[FILL_MEM]),
      .fill_resp(fill_resp[FILL_MEM]),
      .release_valid(release_read_mem.valid),
      .release_ready(release_read_mem.ready),
      .release_epoch(release_read_mem.data),
      .throttle(mem_throttle),
      .mark_valid(mem_mark_valid),
      .mark_take(mem_mark_take),
      .mark_cid(mem_mark_cid),
      .idle(mem_idle)
  );

  vgd_wrp_issue u_up (
      .clk(clk),
      .rst_n(unit_rst_n),
      .push_valid(up_push_valid),
      .push(push),
      .count(up_count),
      .skip_valid(up_skip_valid),
      .skip_epoch(skip_epoch),
      .ar_valid(up_rd.ar_valid),
      .ar_ready(up_rd.ar_ready),
      .ar_id(up_rd.ar_id),
      .ar_addr(up_rd.ar_addr),
      .r_valid(up_rd.r_valid),
      .r_id(up_rd.r_id),
      .r_data(up_rd.r_data),
      .r_resp(up_rd.r_resp),
      .fill_valid(fill_valid[FILL_UP]),
      .fill_index(fill_index[FILL_UP]),
      .fill_data(fill_data[FILL_UP]),
      .fill_resp(fill_resp[FILL_UP]),
      .release_valid(release_read_up.valid),
      .release_ready(release_read_up.ready),
      .release_epoch(release_read_up.data),
      .throttle(up_throttle),
      .mark_valid(up_mark_valid),
      .mark_take(up_mark_take),
      .mark_cid(up_mark_cid),
      .idle(up_idle)
  );

  assign mem_rd.ar_len = '0;
  assign mem_rd.ar_size = SIZE_W'(BEAT_SHIFT);
  assign mem_rd.ar_user = '0;
  assign up_rd.ar_len = '0;
  assign up_rd.ar_size = SIZE_W'(BEAT_SHIFT);
  assign up_rd.ar_user = AT_TRANSLATED;

  // beats without data; a failed piece goes first and holds the empty beats of the decoder
  assign fill_valid[FILL_EMPTY] = (fail_valid && fail_take) || empty_valid;
  assign fill_index[FILL_EMPTY] = fail_valid ? fail_beat.index : empty_index;
  assign fill_resp[FILL_EMPTY] = fail_valid ? RESP_SLVERR : empty_resp;

  // replay marks
  logic [MARK_SOURCES-1:0] mark_request;
  logic [MARK_SOURCES-1:0] mark_grant;
  logic [$clog2(MARK_SOURCES)-1:0] mark_index;
  logic mark_any;
  logic mark_load;

  assign mark_request[MARK_FAIL] = fail_valid;
  assign mark_request[MARK_MEM] = mem_mark_valid;
  assign mark_request[MARK_UP] = up_mark_valid;
  assign mark_load = mark_any && (!read_mark.valid || read_mark.ready);

  vgd_rr_arbiter #(
      .WIDTH(MARK_SOURCES)
  ) u_mark_arbiter (
      .clk(clk),
      .rst_n(unit_rst_n),
      .request(mark_request),
      .advance(mark_load),
      .grant(mark_grant),
      .grant_index(mark_index),
      .grant_valid(mark_any)
  );

  assign fail_take = mark_load && mark_grant[MARK_FAIL];
  assign mem_mark_take = mark_load && mark_grant[MARK_MEM];
  assign up_mark_take = mark_load && mark_grant[MARK_UP];

  always_ff @(posedge clk) begin
    if (!unit_rst_n) read_mark.valid <= 1'b0;
    else if (mark_load) read_mark.valid <= 1'b1;
    else if (read_mark.ready) read_mark.valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (mark_load) begin
      unique case (mark_index)
        2'(MARK_MEM): read_mark.data <= mem_mark_cid;
        2'(MARK_UP): read_mark.data <= up_mark_cid;
        default: read_mark.data <= fail_beat.cid;
      endcase
    end
  end

  assign idle = decode_idle && xlate_idle && mem_idle && up_idle && rob_empty && !read_mark.valid;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{mem_rd.r_last, up_rd.r_last};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
