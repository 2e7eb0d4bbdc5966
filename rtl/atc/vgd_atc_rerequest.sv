module vgd_atc_rerequest
  import vgd_pkg::*;
  import vgd_atc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // clears of pinned ways
    input logic                              b_inv,
    input logic                              b_global,
    input logic [                 SET_W-1:0] b_set,
    input logic [              ATC_WAYS-1:0] inv_hit,
    input logic [ATC_SETS-1:0][ATC_WAYS-1:0] valid,
    input logic [     ATC_SETS*ATC_WAYS-1:0] pinned,
    input atc_entry_t                        row      [ATC_WAYS],

    // SRAM reads of sets with cleared pinned ways
    input  logic                inv_busy,
    output logic                drain_request,
    output logic [   SET_W-1:0] drain_set,
    input  logic                drain_grant,
    input  logic                b_drain,
    input  logic [   SET_W-1:0] fill_set,
    output logic [ATC_WAYS-1:0] fill_row_orphan,

    // one re-request per cycle into the miss table
    input  logic                     alloc_free,
    output logic                     rerequest_valid,
    output logic       [PASID_W-1:0] rerequest_pasid,
    output logic       [  VPN_W-1:0] rerequest_vpn,
    output page_size_e               rerequest_key
);
  // cleared pinned ways whose entry still sits in the SRAM
  logic [ATC_SETS-1:0][ATC_WAYS-1:0] orphan;
  logic [ATC_WAYS-1:0] b_row_pinned;
  logic [ATC_SETS-1:0] orphan_set;
  logic found_valid;
  logic [SET_W-1:0] found_set;
  logic in_flight;
  logic captured;

  // entries read back, requested one per cycle
  logic [ATC_WAYS-1:0] held;
  atc_entry_t held_entry[ATC_WAYS];
  logic [WAY_W-1:0] held_way;

  assign b_row_pinned = pinned[b_set*ATC_WAYS+:ATC_WAYS];
  assign fill_row_orphan = orphan[fill_set];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orphan <= '0;
    end else if (b_global) begin
      orphan <= orphan | (valid & pinned);
    end else if (b_inv) begin
      orphan[b_set] <= orphan[b_set] | (inv_hit & b_row_pinned);
    end else if (b_drain) begin
      orphan[b_set] <= '0;
    end
  end

  // next set to read, from flops
  always_comb begin
    for (int set = 0; set < ATC_SETS; set++) orphan_set[set] = |orphan[set];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found_valid <= 1'b0;
    end else begin
      found_valid <= |orphan_set;
    end
  end

  always_ff @(posedge clk) begin
    found_set <= '0;
    for (int set = ATC_SETS - 1; set >= 0; set--) begin
      if (orphan_set[set]) found_set <= SET_W'(set);
    end
  end

  // the finder lags a read by two cycles, so a set is not read twice
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 1'b0;
      captured  <= 1'b0;
    end else begin
      in_flight <= drain_grant;
      captured  <= in_flight;
    end
  end

  assign drain_set = found_set;
  assign drain_request = found_valid && !(|held) && !in_flight && !captured && !inv_busy;

  always_comb begin
    held_way = '0;
    for (int way = ATC_WAYS - 1; way >= 0; way--) begin
      if (held[way]) held_way = WAY_W'(way);
    end
  end

  // a re-request waits for the rest of the invalidation, which would otherwise make it stale at once
  assign rerequest_valid = (|held) && alloc_free && !inv_busy;
  assign rerequest_pasid = held_entry[held_way].pasid;
  assign rerequest_vpn = held_entry[held_way].vpn;
  // Key the merge at the first 4 KiB page, as for a miss. Keyed at a cleared 2 MiB entry's size, the
  // re-request would collect the misses of the whole region and leave them waiting behind a 4 KiB answer.
  assign rerequest_key = PAGE_4K;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else if (b_drain) begin
      held <= orphan[b_set];
    end else if (rerequest_valid) begin
      held[held_way] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_drain) begin
      for (int way = 0; way < ATC_WAYS; way++) held_entry[way] <= row[way];
    end
  end
endmodule
