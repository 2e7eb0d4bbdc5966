module vgd_ring_check
  import vgd_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input descriptor_t               desc,
    input logic        [PASID_W-1:0] ring_pasid,
    input logic                      drive_enable,
    input logic                      drive_contained,
    input logic        [       31:0] drive_ns_count,
    input logic        [        3:0] drive_lba_shift,

    output detail_e detail,
    output logic    contained,
    output logic    cpl_misaligned
);
  logic reserved_bad;
  logic opcode_bad;
  logic drive_bad;
  logic nsid_bad;
  logic pasid_bad;
  logic align_bad;
  logic sgl;
  logic segment_bad;
  logic length_bad;
  logic [15:0] lba_mask;
  logic [31:0] span;
  logic [16:0] slba_low_sum;
  logic [32:0] dst_low_sum;
  logic [16:0] segment_end;

  assign sgl = desc.flags[FLAG_SGL];
  assign reserved_bad = (|desc.reserved_tail) || (|desc.reserved_tag) || (|desc.reserved_pasid) ||
      (!sgl && (|desc.sgl_count_m1)) || (|desc.reserved_drive) || (|desc.flags[7:2]);
  assign opcode_bad = !((desc.opcode == OPCODE_READ) || (WRITE_PATH && desc.opcode == OPCODE_WRITE));
  assign drive_bad = (desc.drive >= 8'(NUM_DRIVES)) || !drive_enable;
  assign nsid_bad = (desc.nsid == '0) || (desc.nsid > drive_ns_count);
  assign pasid_bad = desc.pasid != ring_pasid;

  // lba size mask and the byte span minus one of the transfer
  assign lba_mask = 16'((17'd1 << drive_lba_shift) - 17'd1);
  assign align_bad = (desc.dst_va[15:0] & lba_mask) != '0;
  assign span = (32'(desc.nlb) << drive_lba_shift) | 32'(lba_mask);

  // first segment in 16-byte units, the last of which must stay in the page
  assign segment_end = 17'(desc.dst_va[11:4]) + 17'(desc.sgl_count_m1);
  assign segment_bad = (desc.dst_va[3:0] != 4'h0) || (segment_end[16:8] != '0);

  // overflow past 2^64 shows as a carry out of the low part with all upper bits set
  assign slba_low_sum = {1'b0, desc.slba[15:0]} + {1'b0, desc.nlb};
  assign dst_low_sum = {1'b0, desc.dst_va[31:0]} + {1'b0, span};
  assign length_bad = (slba_low_sum[16] && (&desc.slba[63:16])) ||
      (!sgl && dst_low_sum[32] && (&desc.dst_va[63:32]));

  // a contained drive answers every descriptor that names it correctly, before its own checks
  always_comb begin
    contained = 1'b0;
    if (reserved_bad) detail = DETAIL_RESERVED;
    else if (opcode_bad) detail = DETAIL_OPCODE;
    else if (drive_bad) detail = DETAIL_DRIVE;
    else if (drive_contained) begin
      detail = DETAIL_NONE;
      contained = 1'b1;
    end else if (nsid_bad) detail = DETAIL_NSID;
    else if (pasid_bad) detail = DETAIL_PASID;
    else if (sgl && segment_bad) detail = DETAIL_SGL_SEGMENT;
    else if (!sgl && align_bad) detail = DETAIL_DST_ALIGN;
    else if (length_bad) detail = DETAIL_LENGTH;
    else detail = DETAIL_NONE;
  end

  assign cpl_misaligned = desc.cpl_va[3:0] != 4'h0;

  logic unused_check;
  assign unused_check = ^{desc.cpl_tag, slba_low_sum[15:0], dst_low_sum[31:0], segment_end[7:0]};
endmodule
