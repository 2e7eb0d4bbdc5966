package vgd_split_pkg;
  import vgd_pkg::*;

  localparam int unsigned REMAIN_W = NLB_W + 13;
  localparam int unsigned SLOT_ID_W = MISS_ID_W;

  // work items are requests {1'b0, rid} or replays {1'b1, tag}, as in a page-request waiter
  localparam int unsigned ENTRY_W = PRQ_WAITER_W;
  localparam int unsigned NUM_ENTRIES = 1 << ENTRY_W;

  // wait lists: one per drive for SQ space, then tags, NOPIN answers, page requests and walk slots
  localparam int unsigned LISTS = NUM_DRIVES + 4;
  localparam int unsigned LIST_W = $clog2(LISTS);
  // list state is kept for every list number, so any index is in range
  localparam int unsigned LIST_ROWS = 1 << LIST_W;
  localparam int unsigned LIST_TAG = NUM_DRIVES;
  localparam int unsigned LIST_NOPIN = NUM_DRIVES + 1;
  localparam int unsigned LIST_PAGE = NUM_DRIVES + 2;
  localparam int unsigned LIST_SGL = NUM_DRIVES + 3;

  // what the next lookup or page request of an entry is for
  typedef enum logic [1:0] {
    PAGE_DATA,
    PAGE_SEGMENT,
    // a page the walker found not present; success resumes the walk
    PAGE_WALKER
  } page_kind_e;

  typedef struct packed {
    logic [7:0] opcode;
    logic [DRIVE_W-1:0] drive;
    logic [31:0] nsid;
    logic [PASID_W-1:0] pasid;
    logic [63:0] va;
    logic [63:0] slba;
    logic [REMAIN_W-1:0] remaining;
    logic sgl;
    logic [SGL_SLOT_W-1:0] walk_slot;
    // bytes left in the Data Block at va, or {last, bytes} of the segment at va before its pulse
    logic [REMAIN_W-1:0] block;
  } context_t;

  typedef struct packed {
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    logic checked;
    logic fresh;
    logic [DRIVE_W-1:0] drive;
    logic [RID_W-1:0] rid;
    logic sgl;
    page_kind_e kind;
    logic [SGL_SLOT_W-1:0] walk_slot;
  } lookup_t;

  // what a replay needs beyond the request context
  typedef struct packed {
    logic [63:0] va;
    logic [CMD_LEN_W-1:0] length;
    logic [63:0] slba;
    logic [GEN_W-1:0] generation;
  } range_t;

  typedef struct packed {
    logic [MISS_ID_W-1:0] id;
    logic [ENTRY_W-1:0] entry;
    logic [RID_W-1:0] rid;
    logic precheck;
    logic segment;
    xlate_result_e result;
    page_size_e page_size;
    logic [SLOT_W-1:0] slot;
  } answer_t;

  typedef enum logic [4:0] {
    ENGINE_IDLE,
    ENGINE_WAKE,
    ENGINE_PAGE,
    ENGINE_ENTER,
    ENGINE_READ,
    ENGINE_SIZE,
    ENGINE_COMMIT,
    ENGINE_ADVANCE,
    ENGINE_ASK,
    ENGINE_RESPONSE,
    ENGINE_FINISH,
    ENGINE_SLOT,
    ENGINE_TAKE,
    ENGINE_WAIT,
    ENGINE_ELEMENT,
    ENGINE_BUCKET,
    ENGINE_CARRY,
    ENGINE_PICK,
    ENGINE_LOAD
  } engine_e;
endpackage
