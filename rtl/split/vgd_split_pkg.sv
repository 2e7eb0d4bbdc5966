package vgd_split_pkg;
  import vgd_pkg::*;

  localparam int unsigned REMAIN_W = NLB_W + 13;
  localparam int unsigned SLOT_ID_W = MISS_ID_W;

  // wait lists: one per drive for SQ space, then tags, NOPIN answers and page requests
  localparam int unsigned LISTS = NUM_DRIVES + 3;
  localparam int unsigned LIST_W = $clog2(LISTS);
  localparam int unsigned LIST_TAG = NUM_DRIVES;
  localparam int unsigned LIST_NOPIN = NUM_DRIVES + 1;
  localparam int unsigned LIST_PAGE = NUM_DRIVES + 2;

  typedef struct packed {
    logic [7:0] opcode;
    logic [DRIVE_W-1:0] drive;
    logic [31:0] nsid;
    logic [PASID_W-1:0] pasid;
    logic [63:0] va;
    logic [63:0] slba;
    logic [REMAIN_W-1:0] remaining;
  } context_t;

  typedef struct packed {
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    logic checked;
    logic fresh;
  } lookup_t;

  typedef struct packed {
    logic [MISS_ID_W-1:0] id;
    logic [RID_W-1:0] rid;
    logic precheck;
    xlate_result_e result;
    page_size_e page_size;
    logic [SLOT_W-1:0] slot;
  } answer_t;
endpackage
