module vgd_sgl_scan
  import vgd_pkg::*;
  import vgd_sgl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // a returned beat and the geometry of its half, both registered on arrival
    input logic                   beat_valid,
    input logic  [SGL_SLOT_W-1:0] beat_slot,
    input logic                   beat_half,
    input logic  [    DATA_W-1:0] beat_data,
    input logic  [           1:0] beat_resp,
    input half_t                  beat_geometry,
    input logic                   beat_write,
    input logic  [           3:0] beat_lba_shift,

    // the slot's bytes left before the beat, read two stages before the last
    output logic [ SGL_SLOT_W-1:0] remaining_slot,
    input  logic [REQ_BYTES_W-1:0] remaining_before,

    output logic                       done_valid,
    output logic [     SGL_SLOT_W-1:0] done_slot,
    output logic                       done_half,
    output logic                       done_error,
    output logic                       done_ok,
    output logic                       done_segment_end,
    output logic [    REQ_BYTES_W-1:0] done_remaining,
    output logic                       done_left,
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

  // arrival: the beat, its half's geometry and the slot's list fields
  localparam int unsigned STAGES = 4;
  localparam int unsigned LAST = STAGES - 1;
  logic stage_valid[STAGES];
  scan_t stage[STAGES];
  scan_t arrive;
  desc_t desc_held[DESC_PER_BEAT];
  half_t geometry_held;
  logic write_held;
  logic [3:0] lba_shift_held;

  always_comb begin
    arrive = '0;
    arrive.slot = beat_slot;
    arrive.half = beat_half;
    arrive.error = beat_resp != RESP_OKAY;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STAGES; s++) stage_valid[s] <= 1'b0;
    end else begin
      stage_valid[0] <= beat_valid;
      for (int s = 1; s < STAGES; s++) stage_valid[s] <= stage_valid[s-1];
    end
  end

  // The R ID selects the geometry and list fields through a 32-way mux, so they are registered
  // before any check. The checks and the pair sums then share the first stage after arrival.
  always_ff @(posedge clk) begin
    for (int k = 0; k < DESC_PER_BEAT; k++) desc_held[k] <= beat_data[k*ENTRY_W+:ENTRY_W];
    geometry_held <= beat_geometry;
    write_held <= beat_write;
    lba_shift_held <= beat_lba_shift;
  end

  // descriptor checks inside the segment
  logic [DESC_PER_BEAT-1:0] in_range;
  logic [DESC_PER_BEAT-1:0] counted;
  logic [DESC_PER_BEAT-1:0] ok;
  scan_t checked;

  // bits from the first descriptor up, and bits up to the last, where 7 - last is ~last
  assign in_range = ({DESC_PER_BEAT{1'b1}} << geometry_held.first) & ({DESC_PER_BEAT{1'b1}} >> ~geometry_held.last);

  for (genvar k = 0; k < DESC_PER_BEAT; k++) begin : g_desc
    assign counted[k] = in_range[k] && desc_block(desc_held[k]);
    assign ok[k] = !in_range[k] || desc_ok(
        desc_held[k],
        write_held,
        lba_shift_held,
        geometry_held.segment_end && DESC_INDEX_W'(k) == geometry_held.last,
        geometry_held.segment_last
    );
  end

  always_comb begin
    desc_t closing;
    closing = desc_held[geometry_held.last];
    checked = stage[0];
    checked.ok = ok;
    checked.segment_end = geometry_held.segment_end;
    checked.closing_segment = desc_segment(closing);
    checked.segment_addr = closing.addr;
    checked.segment_bytes = closing.length[SGL_SEG_BYTES_W-1:0];
    checked.segment_last = closing.kind == SGL_TYPE_LAST_SEGMENT;
  end

  // four stages: arrival, checks and pair sums, quad sums, beat sum
  logic [32:0] pair_sum[DESC_PER_BEAT/2];
  logic [33:0] quad_sum[DESC_PER_BEAT/4];
  logic [SUM_W-1:0] beat_sum;

  always_ff @(posedge clk) begin
    stage[0] <= arrive;
    stage[1] <= checked;
    for (int s = 2; s < STAGES; s++) stage[s] <= stage[s-1];
  end

  // Each pair is summed whole while the mask is formed, and the mask then picks the sum, one length
  // or zero. This keeps the mask out of the adder's inputs, which left too little of the cycle.
  logic [32:0] pair_both[DESC_PER_BEAT/2];

  always_comb begin
    for (int p = 0; p < DESC_PER_BEAT / 2; p++) begin
      pair_both[p] = {1'b0, desc_held[2*p].length} + {1'b0, desc_held[2*p+1].length};
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < DESC_PER_BEAT / 2; p++) begin
      unique case (counted[2*p+:2])
        2'b11:   pair_sum[p] <= pair_both[p];
        2'b01:   pair_sum[p] <= {1'b0, desc_held[2*p].length};
        2'b10:   pair_sum[p] <= {1'b0, desc_held[2*p+1].length};
        default: pair_sum[p] <= '0;
      endcase
    end
    for (int q = 0; q < DESC_PER_BEAT / 4; q++)
    quad_sum[q] <= {1'b0, pair_sum[2*q]} + {1'b0, pair_sum[2*q+1]};
    beat_sum <= {1'b0, quad_sum[0]} + {1'b0, quad_sum[1]};
  end

  // The slot's length left is read two stages early, and its compare with the beat's sum is made
  // from the quad sums in the stage before the last, so the read state of the slot sees only a flop.
  // The length holds meanwhile, because the slot has no other beat in either scan.
  logic [REQ_BYTES_W-1:0] remaining_held;
  logic [REQ_BYTES_W-1:0] remaining_last;
  logic left;

  assign remaining_slot = stage[LAST-2].slot;

  always_ff @(posedge clk) begin
    remaining_held <= remaining_before;
    remaining_last <= remaining_held;
    left <= exceeds(SUM_W'(remaining_held), SUM_W'(quad_sum[0]), SUM_W'(quad_sum[1]));
  end

  // bytes left after the beat
  assign done_slot = stage[LAST].slot;
  assign done_left = left;
  assign done_remaining = left ? remaining_last - REQ_BYTES_W'(beat_sum) : '0;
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
  assign unused_geometry = ^{geometry_held.content, geometry_held.ahead, geometry_held.from_up};

  // the beat's sum is below the length left wherever its difference is used
  logic unused_sum;
  assign unused_sum = ^beat_sum[SUM_W-1:REQ_BYTES_W];
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
