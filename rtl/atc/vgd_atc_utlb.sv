module vgd_atc_utlb
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       [PASID_W-1:0] lookup_pasid,
    input  logic       [  VPN_W-1:0] lookup_vpn,
    input  page_size_e               lookup_size,
    output logic                     lookup_hit,
    output logic       [  VPN_W-1:0] lookup_ppn,

    input logic                     install,
    input logic       [PASID_W-1:0] install_pasid,
    input logic       [  VPN_W-1:0] install_vpn,
    input page_size_e               install_size,
    input logic       [  VPN_W-1:0] install_ppn,

    input logic               clear,
    input logic               clear_all,
    input logic               clear_pasid_valid,
    input logic [PASID_W-1:0] clear_pasid,
    input logic [  VPN_W-1:0] clear_vpn,
    input logic [  VPN_W-1:0] clear_mask
);
  localparam int unsigned INDEX_W = $clog2(UTLB_ENTRIES);

  logic       [UTLB_ENTRIES-1:0] valid;
  logic       [     PASID_W-1:0] entry_pasid      [UTLB_ENTRIES];
  logic       [       VPN_W-1:0] entry_vpn        [UTLB_ENTRIES];
  page_size_e                    entry_size       [UTLB_ENTRIES];
  logic       [       VPN_W-1:0] entry_ppn        [UTLB_ENTRIES];
  logic       [     INDEX_W-1:0] replace_pointer;

  logic       [UTLB_ENTRIES-1:0] lookup_match;
  logic       [UTLB_ENTRIES-1:0] install_match;
  logic       [UTLB_ENTRIES-1:0] clear_match;
  logic       [     INDEX_W-1:0] install_index;
  logic                          install_replaces;
  logic                          install_cleared;
  logic                          install_kept;

  // tag compare; an entry smaller than the lookup's size serves the addresses it covers
  always_comb begin
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      lookup_match[i] = valid[i] && (entry_size[i] <= lookup_size) && (entry_pasid[i] == lookup_pasid)
          && (entry_vpn[i] == (lookup_vpn & page_mask(entry_size[i])));
      install_match[i] = valid[i] && (entry_size[i] == install_size) && (entry_pasid[i] == install_pasid)
          && (entry_vpn[i] == (install_vpn & page_mask(install_size)));
      clear_match[i] = valid[i] && (!clear_pasid_valid || (entry_pasid[i] == clear_pasid))
          && (((entry_vpn[i] ^ clear_vpn) & page_mask(entry_size[i]) & ~clear_mask) == '0);
    end
  end

  always_comb begin
    lookup_hit = |lookup_match;
    lookup_ppn = '0;
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      if (lookup_match[i]) lookup_ppn = lookup_ppn | entry_ppn[i];
    end
  end

  // the install arrives a cycle after its answer, so a clear in this cycle that covers it drops it
  assign install_cleared = clear && (clear_all || ((!clear_pasid_valid || (install_pasid == clear_pasid))
      && (((install_vpn ^ clear_vpn) & page_mask(install_size) & ~clear_mask) == '0)));
  assign install_kept = install && !install_cleared;

  // victim: the same page, then a free entry, then round robin
  always_comb begin
    install_index = replace_pointer;
    install_replaces = 1'b1;
    for (int i = UTLB_ENTRIES - 1; i >= 0; i--) begin
      if (!valid[i]) begin
        install_index = INDEX_W'(i);
        install_replaces = 1'b0;
      end
    end
    for (int i = UTLB_ENTRIES - 1; i >= 0; i--) begin
      if (install_match[i]) begin
        install_index = INDEX_W'(i);
        install_replaces = 1'b0;
      end
    end
  end

  // valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      replace_pointer <= '0;
    end else if (clear && clear_all) begin
      valid <= '0;
    end else begin
      if (install_kept) begin
        valid[install_index] <= 1'b1;
        if (install_replaces) replace_pointer <= replace_pointer + 1'b1;
      end
      if (clear) valid <= (valid | (UTLB_ENTRIES'(install_kept) << install_index)) & ~clear_match;
    end
  end

  // entry contents
  always_ff @(posedge clk) begin
    if (install_kept) begin
      entry_pasid[install_index] <= install_pasid;
      entry_vpn[install_index]   <= install_vpn & page_mask(install_size);
      entry_size[install_index]  <= install_size;
      entry_ppn[install_index]   <= install_ppn & page_mask(install_size);
    end
  end
endmodule
