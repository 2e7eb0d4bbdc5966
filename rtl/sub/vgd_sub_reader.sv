module vgd_sub_reader
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [63:APERTURE_SHIFT] aperture_base,

    input  logic           read_valid,
    output logic           read_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the router has already matched the drive to the chunk, so only the offset is used
    input  aperture_read_t read_request,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic           beat_valid,
    input  logic           beat_ready,
    output aperture_beat_t beat,

    output logic                                        sq_read,
    output logic [   $clog2(NUM_DRIVES*SQ_DEPTH/2)-1:0] sq_read_row,
    input  logic [                           SQE_W-1:0] sq_even_data,
    input  logic [                           SQE_W-1:0] sq_odd_data,
    output logic                                        admin_read,
    output logic [$clog2(NUM_DRIVES*ADMIN_DEPTH/2)-1:0] admin_read_row,
    input  logic [                           SQE_W-1:0] admin_even_data,
    input  logic [                           SQE_W-1:0] admin_odd_data,
    output logic                                        list_read,
    output logic [                           TAG_W-1:0] list_read_tag,
    input  logic [     2*(WINDOW_SHIFT-PAGE_SHIFT)-1:0] list_data,

    output logic busy
);
  localparam int unsigned BEAT_ADDR_W = APERTURE_SHIFT - BEAT_SHIFT;
  localparam int unsigned PAGE_INDEX_W = WINDOW_SHIFT - PAGE_SHIFT;
  localparam int unsigned ENTRIES_PER_BEAT = BEAT_BYTES / 8;
  localparam int unsigned OUT_DEPTH = 3;
  localparam logic [6:0] ADMIN_BEAT_FIELD = 7'(CHUNK_ASQ_OFFSET >> 9);

  typedef enum logic [1:0] {
    REGION_SQ    = 2'd0,
    REGION_ADMIN = 2'd1,
    REGION_LIST  = 2'd2,
    REGION_NONE  = 2'd3
  } region_e;

  logic running;
  logic active;
  logic [S_ID_W-1:0] burst_id;
  logic [BEAT_ADDR_W-1:0] beat_address;
  logic [LEN_W-1:0] remaining;
  logic issue;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  /* verilator lint_off UNUSEDSIGNAL */
  // the issue credit keeps room for every beat in flight
  logic out_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic stage_valid;
  region_e stage_region;
  logic stage_half;
  logic stage_last;
  logic [S_ID_W-1:0] stage_id;
  logic [TAG_W-1:0] stage_tag;

  // beat decode
  logic [TAG_W-1:0] window_tag;
  logic [DRIVE_W-1:0] chunk;
  logic control;
  region_e region;

  assign window_tag = beat_address[BEAT_ADDR_W-1:WINDOW_SHIFT-BEAT_SHIFT];
  assign chunk = window_tag[DRIVE_W-1:0];
  assign control = (window_tag >= CONTROL_TAG_FIRST) && beat_address[WINDOW_SHIFT-1-BEAT_SHIFT];

  always_comb begin
    if (!control) region = REGION_NONE;
    else if (beat_address[8:6] == 3'b000) region = REGION_SQ;
    else if (beat_address[8:2] == ADMIN_BEAT_FIELD) region = REGION_ADMIN;
    else if (beat_address[8]) region = REGION_LIST;
    else region = REGION_NONE;
  end

  // one beat per cycle while the output has room for it and the beat in flight
  assign issue = active && (32'(out_count) + 32'(stage_valid) < OUT_DEPTH);
  assign read_ready = running && (!active || (issue && remaining == '0));

  assign sq_read = issue && region == REGION_SQ;
  assign sq_read_row = {chunk, beat_address[5:0]};
  assign admin_read = issue && region == REGION_ADMIN;
  assign admin_read_row = {chunk, beat_address[1:0]};
  assign list_read = issue && region == REGION_LIST;
  assign list_read_tag = {chunk, beat_address[7:1]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      active <= 1'b0;
      stage_valid <= 1'b0;
    end else begin
      running <= 1'b1;
      if (read_valid && read_ready) active <= 1'b1;
      else if (issue && remaining == '0) active <= 1'b0;
      stage_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid && read_ready) begin
      burst_id <= read_request.id;
      beat_address <= read_request.offset[APERTURE_SHIFT-1:BEAT_SHIFT];
      remaining <= read_request.len;
    end else if (issue) begin
      beat_address <= beat_address + 1'b1;
      remaining <= remaining - 1'b1;
    end
    if (issue) begin
      stage_region <= region;
      stage_half <= beat_address[0];
      stage_last <= remaining == '0;
      stage_id <= burst_id;
      stage_tag <= list_read_tag;
    end
  end

  // beat assembly
  logic [PAGE_INDEX_W-1:0] first_page;
  logic [PAGE_INDEX_W-1:0] last_page;
  aperture_beat_t assembled;

  assign {first_page, last_page} = list_data;

  always_comb begin
    assembled.id   = stage_id;
    assembled.last = stage_last;
    assembled.resp = RESP_OKAY;
    assembled.data = '0;
    unique case (stage_region)
      REGION_SQ: assembled.data = {sq_odd_data, sq_even_data};
      REGION_ADMIN: assembled.data = {admin_odd_data, admin_even_data};
      REGION_LIST: begin
        for (int j = 0; j < ENTRIES_PER_BEAT; j++) begin
          logic [PAGE_INDEX_W+1:0] page;
          page = (PAGE_INDEX_W + 2)'(first_page) + 1'b1 + (PAGE_INDEX_W + 2)'({stage_half, 4'(j)});
          if (page <= (PAGE_INDEX_W + 2)'(last_page)) begin
            assembled.data[j*64+:64] = {aperture_base, stage_tag, page[PAGE_INDEX_W-1:0], 12'h000};
          end
        end
      end
      default: assembled.resp = RESP_SLVERR;
    endcase
  end

  vgd_fifo #(
      .WIDTH($bits(aperture_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(stage_valid),
      .push_ready(out_ready),
      .push_data(assembled),
      .pop_valid(beat_valid),
      .pop_ready(beat_ready),
      .pop_data(beat),
      .count(out_count)
  );

  assign busy = active || stage_valid || out_count != '0;
endmodule
