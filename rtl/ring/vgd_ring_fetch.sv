module vgd_ring_fetch
  import vgd_pkg::*;
#(
    localparam int unsigned BATCH_W = $clog2(DESC_BATCH + 1)
) (
    input logic clk,
    input logic rst_n,

    vgd_cfg_if.ring_unit cfg,

    input logic [NUM_RINGS-1:0] eligible,

    // state of the granted ring
    input logic [   RING_IDX_W-1:0] grant_head,
    input logic [   RING_IDX_W-1:0] grant_tail,
    input logic [   RING_IDX_W-1:0] grant_fetch_ptr,
    input logic [OUTSTANDING_W-1:0] grant_outstanding,
    input logic                     grant_rewind,

    output logic              grant_valid,
    output logic [RING_W-1:0] grant_ring,
    output logic              busy,

    input  logic                  buffer_free,
    output logic                  issue_killed,
    output logic [   BATCH_W-1:0] issue_count,
    output logic                  issue_odd,
    output logic [RING_IDX_W-1:0] issue_first,

    output logic              ar_valid,
    input  logic              ar_ready,
    output logic [ADDR_W-1:0] ar_addr,
    output logic [ LEN_W-1:0] ar_len
);
  localparam int unsigned BALANCE_W = 10;
  localparam int unsigned MIN_SIZE_LOG2 = 3;
  localparam int unsigned MAX_SIZE_LOG2 = 15;

  typedef enum logic [2:0] {
    FETCH_PICK,
    FETCH_GRANT,
    FETCH_LOAD,
    FETCH_SIZE,
    FETCH_ISSUE
  } fetch_state_e;

  function automatic logic [RING_IDX_W-1:0] slot_mask(logic [4:0] size_log2);
    logic [4:0] size;
    if (size_log2 < 5'(MIN_SIZE_LOG2)) size = 5'(MIN_SIZE_LOG2);
    else if (size_log2 > 5'(MAX_SIZE_LOG2)) size = 5'(MAX_SIZE_LOG2);
    else size = size_log2;
    return RING_IDX_W'((17'd1 << size) - 17'd1);
  endfunction

  function automatic logic [BATCH_W-1:0] min_count(logic [BATCH_W-1:0] a, logic [BATCH_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // ring of the lowest set bit of a doubled ring vector, zero when none is set
  function automatic logic [RING_W-1:0] first_set(logic [2*NUM_RINGS-1:0] bits);
    logic [2*NUM_RINGS-1:0] found;
    logic [RING_W:0] index[2*NUM_RINGS];
    found = bits;
    for (int i = 0; i < 2 * NUM_RINGS; i++) index[i] = (RING_W + 1)'(i);
    for (int width = 2 * NUM_RINGS; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        index[i] = found[2*i] ? index[2*i] : index[2*i+1];
        found[i] = found[2*i] || found[2*i+1];
      end
    end
    return index[0][RING_W-1:0];
  endfunction

  fetch_state_e fetch_state;
  logic signed [BALANCE_W-1:0] balance[NUM_RINGS];
  logic [RING_W-1:0] pick_ring;
  logic pick_found;
  logic grant_keep;
  logic signed [BALANCE_W-1:0] granted_balance;
  logic [RING_IDX_W-1:0] load_fetch;
  logic [RING_IDX_W-1:0] load_unfetched;
  logic [RING_IDX_W-1:0] load_inflight;
  logic [OUTSTANDING_W-1:0] load_outstanding;
  logic [CREDIT_W-1:0] load_credit;
  logic [63:12] load_base;
  logic [RING_IDX_W-1:0] load_mask;
  logic [RING_IDX_W-1:0] size_slot;
  logic signed [RING_IDX_W+2:0] size_credit_left;
  logic [BATCH_W-1:0] size_boundary;
  logic [BATCH_W-1:0] size_unfetched;
  logic [BATCH_W-1:0] size_credit;
  logic [BATCH_W-1:0] size_count;

  assign busy = fetch_state != FETCH_PICK;

  // next eligible ring after the current grant, in index order. the rings above the grant are
  // searched ahead of all rings as one vector, by a balanced tree rather than a priority chain,
  // because the grant feeds back into this search every cycle.
  logic [NUM_RINGS-1:0] above_grant;
  logic [2*NUM_RINGS-1:0] search;

  assign above_grant[0] = 1'b0;

  for (genvar r = 1; r < NUM_RINGS; r++) begin : g_above
    assign above_grant[r] = RING_W'(r) > grant_ring;
  end

  assign search = {eligible, eligible & above_grant};
  assign pick_found = |eligible;
  assign pick_ring = first_set(search);

  assign grant_keep = grant_valid && eligible[grant_ring] && (balance[grant_ring] > 0);
  assign granted_balance = balance[grant_ring] + BALANCE_W'(cfg.ring[grant_ring].weight == 8'd0 ?
      8'd1 : cfg.ring[grant_ring].weight);

  // batch size: boundary of 512 bytes, entries not yet fetched and credit left
  assign size_slot = load_fetch & load_mask;
  assign size_boundary = BATCH_W'(DESC_BATCH) - BATCH_W'(size_slot[2:0]);
  assign size_unfetched = (load_unfetched > RING_IDX_W'(DESC_BATCH)) ? BATCH_W'(DESC_BATCH) :
      BATCH_W'(load_unfetched);
  assign size_credit_left = $signed(
      {3'b000, RING_IDX_W'(load_credit)}
  ) - $signed(
      {3'b000, RING_IDX_W'(load_outstanding)}
  ) - $signed(
      {3'b000, load_inflight}
  );
  assign size_credit = (size_credit_left <= 0) ? '0 :
      (size_credit_left > (RING_IDX_W + 3)'(DESC_BATCH)) ? BATCH_W'(DESC_BATCH) : BATCH_W'(size_credit_left);
  assign size_count = min_count(size_boundary, min_count(size_unfetched, size_credit));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_state <= FETCH_PICK;
      grant_valid <= 1'b0;
      grant_ring <= RING_W'(NUM_RINGS - 1);
      ar_valid <= 1'b0;
      issue_killed <= 1'b0;
      for (int r = 0; r < NUM_RINGS; r++) balance[r] <= '0;
    end else begin
      if (grant_rewind) issue_killed <= 1'b1;
      unique case (fetch_state)
        FETCH_PICK: begin
          issue_killed <= 1'b0;
          if (grant_keep) begin
            fetch_state <= FETCH_LOAD;
          end else begin
            if (grant_valid && balance[grant_ring] > 0) balance[grant_ring] <= '0;
            grant_valid <= pick_found;
            if (pick_found) begin
              grant_ring  <= pick_ring;
              fetch_state <= FETCH_GRANT;
            end
          end
        end
        FETCH_GRANT: begin
          balance[grant_ring] <= granted_balance;
          fetch_state <= (granted_balance > 0) ? FETCH_LOAD : FETCH_PICK;
        end
        FETCH_LOAD: fetch_state <= FETCH_SIZE;
        FETCH_SIZE: fetch_state <= (size_count == '0 || issue_killed) ? FETCH_PICK : FETCH_ISSUE;
        FETCH_ISSUE: begin
          if (!ar_valid) begin
            if (issue_killed) fetch_state <= FETCH_PICK;
            else if (buffer_free) ar_valid <= 1'b1;
          end else if (ar_ready) begin
            ar_valid <= 1'b0;
            balance[grant_ring] <= balance[grant_ring] - BALANCE_W'(issue_count);
            fetch_state <= FETCH_PICK;
          end
        end
        default: fetch_state <= FETCH_PICK;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_state == FETCH_LOAD) begin
      load_fetch <= grant_fetch_ptr;
      load_unfetched <= grant_tail - grant_fetch_ptr;
      load_inflight <= grant_fetch_ptr - grant_head;
      load_outstanding <= grant_outstanding;
      load_credit <= cfg.ring[grant_ring].credit;
      load_base <= cfg.ring[grant_ring].base;
      load_mask <= slot_mask(cfg.ring[grant_ring].size_log2);
    end
    if (fetch_state == FETCH_SIZE) begin
      issue_count <= size_count;
      issue_odd <= size_slot[0];
      issue_first <= load_fetch;
      ar_addr <= {load_base, 12'h000} + {42'd0, size_slot[RING_IDX_W-1:1], 7'h00};
      ar_len <= (LEN_W'(size_slot[0]) + LEN_W'(size_count) - 1'b1) >> 1;
    end
  end
endmodule
