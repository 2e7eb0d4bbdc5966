/* verilator lint_off UNUSEDPARAM */
package vgd_sgl_pkg;
  import vgd_pkg::*;

  localparam int unsigned HALVES = SGL_BUFFER_BEATS;
  localparam int unsigned BUFFER_DEPTH = SGL_SLOTS * HALVES;
  localparam int unsigned BUFFER_ADDR_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned DESC_PER_BEAT = BEAT_BYTES / SGL_DESC_BYTES;
  localparam int unsigned DESC_INDEX_W = $clog2(DESC_PER_BEAT);
  localparam int unsigned ENTRY_W = SGL_DESC_BYTES * 8;
  localparam int unsigned LINE_W = PAGE_SHIFT - BEAT_SHIFT;
  localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_SHIFT;
  localparam int unsigned DRIVE_COUNT_W = $clog2(SGL_DRIVE_SLOTS + 1);
  localparam int unsigned RELEASE_W = $clog2(SGL_SLOTS + 1) + 1;
  // beat sums of eight 32-bit lengths
  localparam int unsigned SUM_W = 32 + DESC_INDEX_W;

  // what a buffer half holds
  typedef enum logic [1:0] {
    HALF_FREE = 2'd0,
    HALF_BUSY = 2'd1,
    HALF_FULL = 2'd2
  } half_state_e;

  typedef enum logic [1:0] {
    CONTENT_BEAT        = 2'd0,
    CONTENT_READ_ERROR  = 2'd1,
    CONTENT_NOT_PRESENT = 2'd2,
    CONTENT_FAULT       = 2'd3
  } half_content_e;

  // reading side of a slot
  typedef enum logic [2:0] {
    READ_WAIT_SEGMENT = 3'd0,
    READ_READY        = 3'd1,
    READ_BUSY         = 3'd2,
    READ_WAIT_RESUME  = 3'd3,
    READ_STOP         = 3'd4
  } read_state_e;

  // beat geometry, fixed when its half is reserved
  typedef struct packed {
    half_content_e content;
    logic [DESC_INDEX_W-1:0] first;
    logic [DESC_INDEX_W-1:0] last;
    // the beat holds the last descriptor of its segment
    logic segment_end;
    // the segment was reached through a Last Segment descriptor
    logic segment_last;
    // its Segment descriptor was already presented
    logic ahead;
    logic from_up;
  } half_t;

  // what the decode reads of a slot
  typedef struct packed {
    logic half_index;
    half_t half;
    logic [DESC_INDEX_W-1:0] index;
    logic past_end;
    logic [REQ_BYTES_W-1:0] remaining;
    logic write;
    logic [3:0] lba_shift;
    logic [63:0] va;
  } decode_fields_t;

  // fields of one 16-byte list descriptor
  typedef struct packed {
    logic [3:0]  kind;
    logic [3:0]  subtype;
    logic [23:0] reserved;
    logic [31:0] length;
    logic [63:0] addr;
  } desc_t;

  // Carry out of x + y, written as a prefix tree. Synthesis built the sum of the wrap check below as a
  // ripple of 32 full adders, which missed the clock in the scan's first stage.
  function automatic logic carry_out(logic [32:0] x, logic [32:0] y);
    logic [32:0] generate_bits;
    logic [32:0] propagate_bits;
    generate_bits  = x & y;
    propagate_bits = x | y;
    for (int span = 1; span < 33; span = span * 2) begin
      for (int i = 32; i >= span; i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
      end
    end
    return generate_bits[32];
  endfunction

  // x > y + z, as the sign of x - y - z - 1 taken from a carry-save sum and a prefix carry. A compare
  // with the sum written out was built as two ripple chains, one after the other.
  localparam int unsigned EXCEEDS_W = SUM_W + 2;

  function automatic logic exceeds(logic [SUM_W-1:0] x, logic [SUM_W-1:0] y, logic [SUM_W-1:0] z);
    logic [EXCEEDS_W-1:0] a;
    logic [EXCEEDS_W-1:0] b;
    logic [EXCEEDS_W-1:0] c;
    logic [EXCEEDS_W-2:0] majority;
    logic [EXCEEDS_W-1:0] sum_bits;
    logic [EXCEEDS_W-1:0] carry_bits;
    logic [EXCEEDS_W-2:0] generate_bits;
    logic [EXCEEDS_W-2:0] propagate_bits;
    a = EXCEEDS_W'(x);
    b = ~EXCEEDS_W'(y);
    c = ~EXCEEDS_W'(z);
    sum_bits = a ^ b ^ c;
    majority = (a[EXCEEDS_W-2:0] & b[EXCEEDS_W-2:0]) | (a[EXCEEDS_W-2:0] & c[EXCEEDS_W-2:0])
        | (b[EXCEEDS_W-2:0] & c[EXCEEDS_W-2:0]);

    // ~y and ~z each stand one below their negation, and x - y - z - 1 takes one of those two back as
    // the carry in at bit 0
    carry_bits = {majority, 1'b1};
    generate_bits = sum_bits[EXCEEDS_W-2:0] & carry_bits[EXCEEDS_W-2:0];
    propagate_bits = sum_bits[EXCEEDS_W-2:0] | carry_bits[EXCEEDS_W-2:0];
    for (int span = 1; span < EXCEEDS_W - 1; span = span * 2) begin
      for (int i = EXCEEDS_W - 2; i >= span; i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
      end
    end
    return !(sum_bits[EXCEEDS_W-1] ^ carry_bits[EXCEEDS_W-1] ^ generate_bits[EXCEEDS_W-2]);
  endfunction

  // x >= y, as the carry out of x + ~y + 1 written as a prefix tree. The window compares of the read
  // unit were built as ripple chains after the page select.
  function automatic logic at_least(logic [VPN_W-1:0] x, logic [VPN_W-1:0] y);
    logic [VPN_W-1:0] generate_bits;
    logic [VPN_W-1:0] propagate_bits;
    generate_bits  = x & ~y;
    propagate_bits = x | ~y;
    for (int span = 1; span < VPN_W; span = span * 2) begin
      for (int i = VPN_W - 1; i >= span; i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
      end
    end
    return generate_bits[VPN_W-1] | propagate_bits[VPN_W-1];
  endfunction

  // rule checks shared by the beat scan and the in-order decode
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic desc_ok(desc_t desc, logic write, logic [3:0] lba_shift, logic closes_segment,
                                   logic segment_last);
    logic [14:0] lba_mask;
    logic passes_end;
    logic [12:0] page_end;
    logic ok;
    lba_mask = 15'((16'd1 << lba_shift) - 16'd1);
    // the low word of address + length passes 2^32 when address + length + 2^32 - 1 reaches 2^33
    passes_end = (desc.addr[63:32] == '1)
        && carry_out({1'b0, ~(desc.addr[31:0] ^ desc.length)}, {desc.addr[31:0] | desc.length, 1'b0});
    page_end = {1'b0, desc.addr[11:0]} + desc.length[12:0];
    ok = 1'b0;
    if (desc.subtype == SGL_SUBTYPE_ADDRESS) begin
      unique case (desc.kind)
        SGL_TYPE_DATA:
        ok = (desc.addr[14:0] & lba_mask) == '0 && (desc.length[14:0] & lba_mask) == '0 && !passes_end;
        SGL_TYPE_BUCKET: ok = !write && (desc.length[14:0] & lba_mask) == '0;
        SGL_TYPE_SEGMENT, SGL_TYPE_LAST_SEGMENT:
        ok = closes_segment && !segment_last && desc.addr[3:0] == '0 && desc.length[3:0] == '0
            && desc.length >= 32'd16 && desc.length <= 32'd4096 && page_end <= 13'd4096;
        default: ok = 1'b0;
      endcase
    end
    return ok;
  endfunction

  function automatic logic desc_block(desc_t desc);
    return desc.subtype == SGL_SUBTYPE_ADDRESS && (desc.kind == SGL_TYPE_DATA || desc.kind == SGL_TYPE_BUCKET);
  endfunction

  function automatic logic desc_segment(desc_t desc);
    return desc.kind == SGL_TYPE_SEGMENT || desc.kind == SGL_TYPE_LAST_SEGMENT;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on UNUSEDPARAM */
