module vgd_split_cutter
  import vgd_pkg::*;
  import vgd_split_pkg::*;
(
    input logic clk,

    input logic limit_stage,
    input logic size_stage,
    input logic sum_stage,

    input page_size_e           page_size,
    input logic [         21:0] replay_offset,
    input logic [CMD_LEN_W-1:0] replay_length,
    input logic [        63:0] va,
    input logic [        63:0] slba,
    input logic [REMAIN_W-1:0] remaining,
    input logic                sgl,
    input logic [REMAIN_W-1:0] block,
    input logic [         3:0] mdts,
    input logic [         3:0] lba_shift,

    output logic [CMD_LEN_W-1:0] cut_bytes,
    output logic [CMD_LEN_W-1:0] blocks,
    output logic                 cut_last,
    output logic                 cut_low,
    output logic                 cut_block_end,
    output logic [         63:0] next_va,
    output logic [         63:0] next_slba,
    output logic [ REMAIN_W-1:0] next_remaining,
    output logic [ REMAIN_W-1:0] next_block,
    output logic [CMD_LEN_W-1:0] replay_blocks,
    output page_size_e           replay_page
);
  localparam logic [CMD_LEN_W-1:0] MAX_COMMAND = CMD_LEN_W'(WINDOW_BYTES);

  // command length: the first of request end, page end, 128 KiB boundary, transfer limit and
  // Data Block end; the limits are registered first and the length is chosen a cycle later
  logic [21:0] page_bytes;
  logic [21:0] to_page_end;
  logic [CMD_LEN_W-1:0] to_window_end;
  logic [CMD_LEN_W-1:0] transfer_limit;
  logic [REMAIN_W-1:0] page_limit;
  logic [REMAIN_W-1:0] window_limit;
  logic [REMAIN_W-1:0] drive_limit;
  logic [REMAIN_W-1:0] request_or_page;
  logic [REMAIN_W-1:0] window_or_drive;
  logic [CMD_LEN_W-1:0] length;
  logic [CMD_LEN_W-1:0] va_low;
  logic [REMAIN_W-1:0] low_room;
  logic fits_low;
  logic [63:0] base_va;
  logic [63:0] base_slba;
  logic [REMAIN_W-1:0] base_remaining;
  logic [REMAIN_W-1:0] end_limit;
  logic [32:0] low_va;
  logic [32:0] low_slba;
  logic [3:0] held_lba_shift;
  logic [21:0] held_replay_offset;
  logic [CMD_LEN_W-1:0] held_replay_length;

  always_comb begin
    unique case (page_size)
      PAGE_64K: page_bytes = 22'h01_0000;
      PAGE_2M:  page_bytes = 22'h20_0000;
      default:  page_bytes = 22'h00_1000;
    endcase
    to_page_end   = page_bytes - (va[21:0] & (page_bytes - 1'b1));
    to_window_end = MAX_COMMAND - CMD_LEN_W'(va[WINDOW_SHIFT-1:0]);
    if (mdts == '0 || mdts > 4'd5) transfer_limit = MAX_COMMAND;
    else transfer_limit = CMD_LEN_W'(1) << (PAGE_SHIFT + 32'(mdts));
  end

  // a Data Block never passes the request end, so its end stands in for the request end
  assign request_or_page = (page_limit < end_limit) ? page_limit : end_limit;
  assign window_or_drive = (drive_limit < window_limit) ? drive_limit : window_limit;
  assign length = CMD_LEN_W'((window_or_drive < request_or_page) ? window_or_drive : request_or_page);

  // the command stays in the lower half window when any of the four limits does
  assign va_low = CMD_LEN_W'(base_va[WINDOW_SHIFT-1:0]);
  assign low_room = REMAIN_W'(CMD_LEN_W'(HALF_WINDOW_BYTES) - va_low);
  assign fits_low = va_low <= CMD_LEN_W'(HALF_WINDOW_BYTES)
      && (end_limit <= low_room || page_limit <= low_room
      || window_limit <= low_room || drive_limit <= low_room);

  // a replay is one command of its old range, in 4 KiB pages when it leaves the new page
  logic replay_crosses;

  assign replay_crosses = 23'(held_replay_offset & (page_bytes - 1'b1)) + 23'(held_replay_length)
      > 23'(page_bytes);

  always_ff @(posedge clk) begin
    if (size_stage) begin
      replay_blocks <= held_replay_length >> held_lba_shift;
      replay_page <= replay_crosses ? PAGE_4K : page_size;
    end
  end

  // the rows on the memory outputs arrive late, so they are registered with the limits and the
  // length and block count are formed from flops only
  always_ff @(posedge clk) begin
    if (limit_stage) begin
      page_limit   <= REMAIN_W'(to_page_end);
      window_limit <= REMAIN_W'(to_window_end);
      drive_limit  <= REMAIN_W'(transfer_limit);
      base_va <= va;
      base_slba <= slba;
      base_remaining <= remaining;
      end_limit <= sgl ? block : remaining;
      held_lba_shift <= lba_shift;
      held_replay_offset <= replay_offset;
      held_replay_length <= replay_length;
    end
    if (size_stage) begin
      cut_bytes <= length;
      cut_last <= base_remaining <= page_limit && base_remaining <= window_limit
          && base_remaining <= drive_limit && base_remaining <= end_limit;
      cut_block_end <= end_limit <= page_limit && end_limit <= window_limit && end_limit <= drive_limit;
      cut_low <= fits_low;
      blocks <= length >> held_lba_shift;
    end
    if (sum_stage) begin
      low_va <= 33'(base_va[31:0]) + 33'(cut_bytes);
      low_slba <= 33'(base_slba[31:0]) + 33'(blocks);
      next_remaining <= base_remaining - REMAIN_W'(cut_bytes);
      next_block <= end_limit - REMAIN_W'(cut_bytes);
    end
  end

  // the upper halves take the carry a cycle later, as one 64-bit add does not fit the clock
  assign next_va = {base_va[63:32] + 32'(low_va[32]), low_va[31:0]};
  assign next_slba = {base_slba[63:32] + 32'(low_slba[32]), low_slba[31:0]};
endmodule
