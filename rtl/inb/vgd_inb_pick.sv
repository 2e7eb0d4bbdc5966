module vgd_inb_pick #(
    parameter int unsigned GROUPS = 8
) (
    input  logic [     GROUPS*32-1:0] request,
    output logic                      found,
    output logic [$clog2(GROUPS)+4:0] index
);
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  // lowest set bit, found through a summary of 32-bit groups
  logic [GROUPS-1:0] group_any;
  logic [GROUP_W-1:0] group_pick;
  logic [31:0] group_bits;
  logic [4:0] bit_pick;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) group_any[g] = |request[g*32+:32];
    group_pick = '0;
    for (int g = GROUPS - 1; g >= 0; g--) if (group_any[g]) group_pick = GROUP_W'(g);
    group_bits = request[32*group_pick+:32];
    bit_pick   = '0;
    for (int b = 31; b >= 0; b--) if (group_bits[b]) bit_pick = 5'(b);
  end

  assign found = |group_any;
  assign index = {group_pick, bit_pick};
endmodule
