module vgd_atc_utlb
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       [PASID_W-1:0] lookup_pasid,
    input  logic       [  VPN_W-1:0] lookup_vpn,
    output logic                     lookup_hit,
    output logic       [  VPN_W-1:0] lookup_ppn,
    output logic                     lookup_conflict,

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
  logic       [     PASID_W-1:0] entry_pasid        [UTLB_ENTRIES];
  logic       [       VPN_W-1:0] entry_vpn          [UTLB_ENTRIES];
  page_size_e                    entry_size         [UTLB_ENTRIES];
  logic       [       VPN_W-1:0] entry_ppn          [UTLB_ENTRIES];
  logic       [     INDEX_W-1:0] replace_pointer;

  logic       [UTLB_ENTRIES-1:0] lookup_match;
  logic       [       VPN_W-1:0] entry_page         [UTLB_ENTRIES];
  logic       [       VPN_W-1:0] install_mask;
  logic       [UTLB_ENTRIES-1:0] install_match;
  logic       [UTLB_ENTRIES-1:0] install_overlap;
  logic       [UTLB_ENTRIES-1:0] install_agrees;
  logic       [UTLB_ENTRIES-1:0] install_conflict;
  logic       [       VPN_W-1:0] install_common     [UTLB_ENTRIES];
  logic       [UTLB_ENTRIES-1:0] clear_match;
  logic       [     INDEX_W-1:0] install_index;
  logic                          install_replaces;
  logic                          install_cleared;
  logic                          install_kept;
  logic       [UTLB_ENTRIES-1:0] install_removed;
  logic       [UTLB_ENTRIES-1:0] install_written;
  logic       [UTLB_ENTRIES-1:0] clear_applied;

  assign install_mask = page_mask(install_size);

  // tag compare, any entry that holds the page
  always_comb begin
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      lookup_match[i] = valid[i] && (entry_pasid[i] == lookup_pasid)
          && (entry_vpn[i] == (lookup_vpn & page_mask(entry_size[i])));
      install_match[i] = valid[i] && (entry_size[i] == install_size) && (entry_pasid[i] == install_pasid)
          && (entry_vpn[i] == (install_vpn & install_mask));
      clear_match[i] = valid[i] && (!clear_pasid_valid || (entry_pasid[i] == clear_pasid))
          && (((entry_vpn[i] ^ clear_vpn) & page_mask(entry_size[i]) & ~clear_mask) == '0);
      entry_page[i] = entry_ppn[i] | (lookup_vpn & ~page_mask(entry_size[i]));
    end
  end

  // the answer is the 4 KiB page; matching entries never disagree (see the install), so ORed
  always_comb begin
    lookup_hit = |lookup_match;
    lookup_ppn = '0;
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      if (lookup_match[i]) lookup_ppn = lookup_ppn | entry_page[i];
    end
  end

  // for the checker only
  always_comb begin
    lookup_conflict = 1'b0;
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      if (lookup_match[i] && (entry_page[i] != lookup_ppn)) lookup_conflict = 1'b1;
    end
  end

  // an install removes every overlapping entry of its PASID that maps the overlap elsewhere
  always_comb begin
    for (int i = 0; i < UTLB_ENTRIES; i++) begin
      install_overlap[i] = valid[i] && (entry_pasid[i] == install_pasid)
          && (((entry_vpn[i] ^ install_vpn) & page_mask(entry_size[i]) & install_mask) == '0);
      install_common[i] = entry_vpn[i] | (install_vpn & install_mask);
      install_agrees[i] = (entry_ppn[i] | (install_common[i] & ~page_mask(entry_size[i]))) ==
          ((install_ppn & install_mask) | (install_common[i] & ~install_mask));
      install_conflict[i] = install_overlap[i] && !install_agrees[i];
    end
  end

  // the install arrives a cycle after its answer, so a clear in this cycle that covers it drops it
  assign install_cleared = clear && (clear_all || ((!clear_pasid_valid || (install_pasid == clear_pasid))
      && (((install_vpn ^ clear_vpn) & install_mask & ~clear_mask) == '0)));
  assign install_kept = install && !install_cleared;
  assign install_removed = install_kept ? install_conflict : '0;
  assign install_written = UTLB_ENTRIES'(install_kept) << install_index;
  assign clear_applied = clear ? clear_match : '0;

  // victim: the same page, then a free or conflicting entry, then round robin
  always_comb begin
    install_index = replace_pointer;
    install_replaces = 1'b1;
    for (int i = UTLB_ENTRIES - 1; i >= 0; i--) begin
      if (!valid[i] || install_conflict[i]) begin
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
      // a kept install lies outside the clear, which therefore applies only to the entry it replaces
      valid <= ((valid & ~install_removed) & ~clear_applied) | install_written;
      if (install_kept && install_replaces) replace_pointer <= replace_pointer + 1'b1;
    end
  end

  // entry contents
  always_ff @(posedge clk) begin
    if (install_kept) begin
      entry_pasid[install_index] <= install_pasid;
      entry_vpn[install_index] <= install_vpn & install_mask;
      entry_size[install_index] <= install_size;
      entry_ppn[install_index] <= install_ppn & install_mask;
    end
  end
endmodule
