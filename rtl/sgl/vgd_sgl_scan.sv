module vgd_sgl_scan
  import vgd_pkg::*;
  import vgd_sgl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // a returned beat and the geometry of its half
    input logic                   beat_valid,
    input logic  [SGL_SLOT_W-1:0] beat_slot,
    input logic                   beat_half,
    input logic  [    DATA_W-1:0] beat_data,
    input logic  [           1:0] beat_resp,
    input half_t                  beat_geometry,
    input logic                   beat_write,
    input logic  [           3:0] beat_lba_shift,

    // the slot's bytes left before the beat, read in the stage before the last
    output logic [ SGL_SLOT_W-1:0] remaining_slot,
    input  logic [REQ_BYTES_W-1:0] remaining_before,

    output logic                       done_valid,
    output logic [     SGL_SLOT_W-1:0] done_slot,
    output logic                       done_half,
    output logic                       done_error,
    output logic                       done_ok,
    output logic                       done_segment_end,
    output logic [    REQ_BYTES_W-1:0] done_remaining,
    output logic                       done_ahead,
    output logic [               63:0] done_segment_addr,
    output logic [SGL_SEG_BYTES_W-1:0] done_segment_bytes,
    output logic                       done_segment_last,

    output logic busy
);
  typedef struct packed {
    logic [SGL_SLOT_W-1:0] slot;
    logic half;
    logic error;
    logic [DESC_PER_BEAT-1:0] ok;
    logic segment_end;
    logic closing_segment;
    logic [63:0] segment_addr;
    logic [SGL_SEG_BYTES_W-1:0] segment_bytes;
    logic segment_last;
  } scan_t;

  // descriptor checks on the returned beat
  desc_t desc[DESC_PER_BEAT];
  logic [DESC_PER_BEAT-1:0] in_range;
  logic [DESC_PER_BEAT:0] past_last;

  assign past_last = {(DESC_PER_BEAT + 1) {1'b1}} << ({1'b0, beat_geometry.last} + 1'b1);
  assign in_range  = ({DESC_PER_BEAT{1'b1}} << beat_geometry.first) & ~past_last[DESC_PER_BEAT-1:0];
  logic [DESC_PER_BEAT-1:0] ok;
  logic [31:0] block_length[DESC_PER_BEAT];
  scan_t arrive;

  for (genvar k = 0; k < DESC_PER_BEAT; k++) begin : g_desc
    assign desc[k] = beat_data[k*ENTRY_W+:ENTRY_W];
    assign ok[k] = !in_range[k] || desc_ok(
        desc[k],
        beat_write,
        beat_lba_shift,
        beat_geometry.segment_end && DESC_INDEX_W'(k) == beat_geometry.last,
        beat_geometry.segment_last
    );
    assign block_length[k] = (in_range[k] && desc_block(desc[k])) ? desc[k].length : '0;
  end

  always_comb begin
    desc_t closing;
    closing = desc[beat_geometry.last];
    arrive.slot = beat_slot;
    arrive.half = beat_half;
    arrive.error = beat_resp != RESP_OKAY;
    arrive.ok = ok;
    arrive.segment_end = beat_geometry.segment_end;
    arrive.closing_segment = desc_segment(closing);
    arrive.segment_addr = closing.addr;
    arrive.segment_bytes = closing.length[SGL_SEG_BYTES_W-1:0];
    arrive.segment_last = closing.kind == SGL_TYPE_LAST_SEGMENT;
  end

  // four stages: checks, pair sums, quad sums, beat sum
  localparam int unsigned STAGES = 4;
  localparam int unsigned LAST = STAGES - 1;
  logic stage_valid[STAGES];
  scan_t stage[STAGES];
  logic [31:0] length_held[DESC_PER_BEAT];
  logic [32:0] pair_sum[DESC_PER_BEAT/2];
  logic [33:0] quad_sum[DESC_PER_BEAT/4];
  logic [SUM_W-1:0] beat_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STAGES; s++) stage_valid[s] <= 1'b0;
    end else begin
      stage_valid[0] <= beat_valid;
      for (int s = 1; s < STAGES; s++) stage_valid[s] <= stage_valid[s-1];
    end
  end

  always_ff @(posedge clk) begin
    stage[0] <= arrive;
    for (int s = 1; s < STAGES; s++) stage[s] <= stage[s-1];
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < DESC_PER_BEAT; k++) length_held[k] <= block_length[k];
    for (int p = 0; p < DESC_PER_BEAT / 2; p++)
    pair_sum[p] <= {1'b0, length_held[2*p]} + {1'b0, length_held[2*p+1]};
    for (int q = 0; q < DESC_PER_BEAT / 4; q++)
    quad_sum[q] <= {1'b0, pair_sum[2*q]} + {1'b0, pair_sum[2*q+1]};
    beat_sum <= {1'b0, quad_sum[0]} + {1'b0, quad_sum[1]};
  end

  // The slot's length left is read a stage early, to keep the 32-way select out of the last stage.
  // It holds until the last stage, because the slot has no other beat in either scan.
  logic [REQ_BYTES_W-1:0] remaining_held;

  assign remaining_slot = stage[LAST-1].slot;

  always_ff @(posedge clk) begin
    remaining_held <= remaining_before;
  end

  // bytes left after the beat
  logic left;

  assign done_slot = stage[LAST].slot;
  assign left = SUM_W'(remaining_held) > beat_sum;
  assign done_remaining = left ? remaining_held - REQ_BYTES_W'(beat_sum) : '0;
  assign done_valid = stage_valid[LAST];
  assign done_half = stage[LAST].half;
  assign done_error = stage[LAST].error;
  assign done_ok = stage[LAST].ok == '1;
  assign done_segment_end = stage[LAST].segment_end;
  assign done_ahead = !stage[LAST].error && stage[LAST].segment_end && stage[LAST].closing_segment && done_ok && left;
  assign done_segment_addr = stage[LAST].segment_addr;
  assign done_segment_bytes = stage[LAST].segment_bytes;
  assign done_segment_last = stage[LAST].segment_last;

  always_comb begin
    busy = 1'b0;
    for (int s = 0; s < STAGES; s++) busy = busy || stage_valid[s];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_geometry;
  assign unused_geometry = ^{beat_geometry.content, beat_geometry.ahead, beat_geometry.from_up, past_last[DESC_PER_BEAT]};
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
