package vgd_inb_pkg;
  import vgd_pkg::*;

  localparam int unsigned DECIDED_DEPTH = 8;
  localparam int unsigned OUT_IDS = 1 << CLIENT_ID_W;
  localparam int unsigned CQE_PER_BEAT = BEAT_BYTES / 16;
  localparam int unsigned BEAT_ADDR_W = 9;
  localparam int unsigned STAGE_SLOTS = 256;
  localparam int unsigned STAGE_SLOT_W = $clog2(STAGE_SLOTS);
  localparam int unsigned BANK_BEATS = STAGE_BEATS / 2;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_BEATS);
  localparam int unsigned BEAT_REF_W = BANK_ADDR_W + 1;
  localparam int unsigned WHEEL_W = 9;
  localparam int unsigned MISS_DEPTH = 4;
  localparam int unsigned OUT_BEATS = 3;

  // beat numbers of the completion queues within a control chunk
  localparam logic [BEAT_ADDR_W-1:0] CQ_FIRST_BEAT = BEAT_ADDR_W'(CHUNK_CQ_OFFSET >> BEAT_SHIFT);
  localparam logic [BEAT_ADDR_W-1:0] CQ_END_BEAT = BEAT_ADDR_W'((int'(CHUNK_CQ_OFFSET) + SQ_DEPTH * 16) >> BEAT_SHIFT);
  localparam logic [BEAT_ADDR_W-1:0] ACQ_BEAT = BEAT_ADDR_W'(CHUNK_ACQ_OFFSET >> BEAT_SHIFT);

  typedef enum logic [1:0] {
    BURST_DISCARD = 2'd0,
    BURST_CQ      = 2'd1,
    BURST_DATA    = 2'd2
  } burst_kind_e;

  // burst decided by the hit pipeline, waiting for its write data
  typedef struct packed {
    burst_kind_e kind;
    logic [1:0] resp;
    logic [S_ID_W-1:0] id;
    logic [LEN_W-1:0] len;
    logic [TAG_W-1:0] tag;
    logic translated;
    logic [ADDR_W-1:0] address;
    logic local_route;
    logic [EPOCH_W-1:0] epoch;
    logic [DRIVE_W-1:0] stream;
    logic [PASID_W-1:0] pasid;
    page_size_e page_size;
    logic [BEAT_ADDR_W-1:0] beat;
    logic [SQ_IDX_W-1:0] depth_m1;
  } decided_t;

  // staged burst, written when its last beat is stored
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [1:0] len;
    logic [3:0][BEAT_REF_W-1:0] beats;
    logic [PAGE_SHIFT-1:0] offset;
    logic [VPN_W-1:0] page;
    logic [EPOCH_W-1:0] epoch;
  } stage_desc_t;

  typedef struct packed {
    logic [VPN_W-1:0]   page;
    logic [EPOCH_W-1:0] epoch;
  } stage_fill_t;

  typedef struct packed {
    logic [STAGE_SLOT_W-1:0] slot;
    logic [DRIVE_W-1:0] stream;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    page_size_e page_size;
  } stage_miss_t;

  // Page compares of the HBM window are built as a tree, a pair of bits per level. Left as an
  // operator they were mapped to a carry chain of some 30 cells, too slow for a port path.
  localparam int unsigned PAGE_TREE_W = 1 << $clog2(VPN_W);

  function automatic logic page_below(logic [VPN_W-1:0] page, logic [VPN_W-1:0] bound);
    logic [PAGE_TREE_W-1:0] below;
    logic [PAGE_TREE_W-1:0] equal;
    below = '0;
    equal = '1;
    for (int i = 0; i < VPN_W; i++) begin
      below[i] = !page[i] && bound[i];
      equal[i] = page[i] == bound[i];
    end
    for (int span = 1; span < PAGE_TREE_W; span *= 2) begin
      for (int i = 0; i + span < PAGE_TREE_W; i += 2 * span) begin
        below[i] = below[i+span] || (equal[i+span] && below[i]);
        equal[i] = equal[i+span] && equal[i];
      end
    end
    return below[0];
  endfunction

  function automatic logic page_local(logic [VPN_W-1:0] page, logic [VPN_W-1:0] base,
                                      logic [VPN_W-1:0] limit);
    return !page_below(page, base) && page_below(page, limit);
  endfunction

endpackage
