module vgd_inb_issue
  import vgd_pkg::*;
  import vgd_inb_pkg::*;
#(
    parameter int unsigned USER_W = 1,
    parameter logic [USER_W-1:0] USER = '0
) (
    input logic clk,
    input logic rst_n,

    input  logic               start_valid,
    output logic               start_ready,
    input  logic [ ADDR_W-1:0] start_addr,
    input  logic [  LEN_W-1:0] start_len,
    input  logic [  TAG_W-1:0] start_tag,
    input  logic [EPOCH_W-1:0] start_epoch,

    input  logic                           beat_valid,
    output logic [$clog2(OUT_BEATS+1)-1:0] beat_count,
    input  logic [             DATA_W-1:0] beat_data,
    input  logic [             STRB_W-1:0] beat_strb,
    input  logic                           beat_last,

    output logic                   aw_valid,
    input  logic                   aw_ready,
    output logic [CLIENT_ID_W-1:0] aw_id,
    output logic [     ADDR_W-1:0] aw_addr,
    output logic [      LEN_W-1:0] aw_len,
    output logic [     SIZE_W-1:0] aw_size,
    output logic [     USER_W-1:0] aw_user,
    output logic                   w_valid,
    input  logic                   w_ready,
    output logic [     DATA_W-1:0] w_data,
    output logic [     STRB_W-1:0] w_strb,
    output logic                   w_last,
    input  logic                   b_valid,
    input  logic [CLIENT_ID_W-1:0] b_id,
    input  logic [            1:0] b_resp,

    output logic               release_valid,
    output logic [EPOCH_W-1:0] release_epoch,

    output logic             dec_valid,
    input  logic             dec_ready,
    output logic [TAG_W-1:0] dec_tag,
    output logic             dec_mark,

    output logic busy
);
  localparam int unsigned AW_DEPTH = 4;
  localparam int unsigned AW_W = CLIENT_ID_W + ADDR_W + LEN_W;
  localparam int unsigned DEC_W = CLIENT_ID_W + TAG_W + 1;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [EPOCH_W-1:0] epoch;
  } owner_t;

  // ID pool: an ID returns to the pool only when its decrement leaves the queue, so the queue never overflows
  logic [OUT_IDS-1:0] free_ids;
  logic [CLIENT_ID_W-1:0] alloc_id;
  logic any_free;
  logic aw_push_ready;
  logic start;
  owner_t owner[OUT_IDS];

  always_comb begin
    alloc_id = '0;
    for (int i = OUT_IDS - 1; i >= 0; i--) if (free_ids[i]) alloc_id = CLIENT_ID_W'(i);
  end

  assign any_free = |free_ids;
  assign start_ready = any_free && aw_push_ready;
  assign start = start_valid && start_ready;

  logic [CLIENT_ID_W-1:0] dec_id;
  logic dec_pop;

  assign dec_pop = dec_valid && dec_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_ids <= '1;
    end else begin
      if (start) free_ids[alloc_id] <= 1'b0;
      if (dec_pop) free_ids[dec_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) owner[alloc_id] <= '{tag: start_tag, epoch: start_epoch};
  end

  // address channel
  logic [AW_W-1:0] aw_packed;
  /* verilator lint_off UNUSEDSIGNAL */
  // fill levels and the response queue's room are watched by the checker only
  logic [$clog2(AW_DEPTH+1)-1:0] aw_count;
  logic [$clog2(OUT_IDS+1)-1:0] dec_count;
  logic dec_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  vgd_fifo #(
      .WIDTH(AW_W),
      .DEPTH(AW_DEPTH)
  ) u_aw (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(start),
      .push_ready(aw_push_ready),
      .push_data({alloc_id, start_addr, start_len}),
      .pop_valid(aw_valid),
      .pop_ready(aw_ready),
      .pop_data(aw_packed),
      .count(aw_count)
  );

  assign {aw_id, aw_addr, aw_len} = aw_packed;
  assign aw_size = SIZE_W'(BEAT_SHIFT);
  assign aw_user = USER;

  // write data; the reader counts these entries before it reads a beat, so no push is refused
  /* verilator lint_off UNUSEDSIGNAL */
  logic beat_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  vgd_fifo #(
      .WIDTH(DATA_W + STRB_W + 1),
      .DEPTH(OUT_BEATS)
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(beat_valid),
      .push_ready(beat_push_ready),
      .push_data({beat_data, beat_strb, beat_last}),
      .pop_valid(w_valid),
      .pop_ready(w_ready),
      .pop_data({w_data, w_strb, w_last}),
      .count(beat_count)
  );

  // responses: release the epoch now, queue the count decrement
  owner_t b_owner;

  assign b_owner = owner[b_id];

  always_ff @(posedge clk) begin
    if (!rst_n) release_valid <= 1'b0;
    else release_valid <= b_valid;
  end

  always_ff @(posedge clk) begin
    release_epoch <= b_owner.epoch;
  end

  vgd_fifo #(
      .WIDTH(DEC_W),
      .DEPTH(OUT_IDS)
  ) u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(b_valid),
      .push_ready(dec_push_ready),
      .push_data({b_id, b_owner.tag, b_resp != RESP_OKAY}),
      .pop_valid(dec_valid),
      .pop_ready(dec_ready),
      .pop_data({dec_id, dec_tag, dec_mark}),
      .count(dec_count)
  );

  assign busy = free_ids != '1 || aw_count != '0 || beat_count != '0 || dec_count != '0 || release_valid;
endmodule
