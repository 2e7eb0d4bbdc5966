// the package also carries the register map and aperture layout for software and the testbench
/* verilator lint_off UNUSEDPARAM */
package vgd_pkg;

  // sizes
  localparam int unsigned NUM_RINGS = 64;
  localparam int unsigned NUM_DRIVES = 8;
  localparam int unsigned NUM_GROUPS = 8;
  localparam int unsigned NUM_TAGS = 1024;
  localparam int unsigned NUM_RIDS = 1024;
  localparam int unsigned SQ_DEPTH = 128;
  localparam int unsigned ADMIN_DEPTH = 8;
  localparam int unsigned ATC_SETS = 256;
  localparam int unsigned ATC_WAYS = 8;
  localparam int unsigned UTLB_ENTRIES = 16;
  localparam int unsigned MISS_ENTRIES = 32;
  localparam int unsigned INV_SLOTS = 32;
  localparam int unsigned NUM_EPOCHS = 4;
  localparam int unsigned STAGE_BEATS = 1024;
  localparam int unsigned STAGE_TICKETS = 512;
  localparam int unsigned STAGE_TIMEOUT = 256;
  localparam int unsigned PRE_SLOTS = 32;
  localparam int unsigned DESC_BATCH = 8;
  localparam int unsigned DESC_READS = 4;
  localparam int unsigned PRG_SLOTS = 32;
  localparam int unsigned ABORTS_MAX = 4;
  localparam int unsigned SGL_SLOTS = 32;
  localparam int unsigned SGL_DRIVE_SLOTS = 4;
  localparam int unsigned SGL_BUFFER_BEATS = 2;

  // widths
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned DATA_W = 1024;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned BEAT_SHIFT = 7;
  localparam int unsigned LEN_W = 8;
  localparam int unsigned SIZE_W = 3;
  localparam int unsigned S_ID_W = 8;
  localparam int unsigned M_ID_W = 8;
  localparam int unsigned S_USER_W = 16;
  localparam int unsigned UP_USER_W = 2;
  localparam int unsigned LITE_ADDR_W = 16;
  localparam int unsigned LITE_DATA_W = 32;
  localparam int unsigned RING_W = 6;
  localparam int unsigned DRIVE_W = 3;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned TAG_W = 10;
  localparam int unsigned RID_W = 10;
  localparam int unsigned GEN_W = 6;
  localparam int unsigned CID_W = 16;
  localparam int unsigned PASID_W = 20;
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned VPN_W = ADDR_W - PAGE_SHIFT;
  localparam int unsigned SET_W = 8;
  localparam int unsigned WAY_W = 3;
  localparam int unsigned SLOT_W = SET_W + WAY_W;
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned MISS_ID_W = 5;
  localparam int unsigned ITAG_W = 5;
  localparam int unsigned PRG_W = 9;
  localparam int unsigned PRQ_WAITER_W = RID_W + 1;
  localparam int unsigned TICKET_W = 9;
  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned NLB_W = 16;
  localparam int unsigned CMD_LEN_W = 18;
  localparam int unsigned SQ_IDX_W = 7;
  localparam int unsigned ADMIN_IDX_W = 3;
  localparam int unsigned CREDIT_W = 11;
  localparam int unsigned PIN_W = 11;
  localparam int unsigned OUTSTANDING_W = 11;
  localparam int unsigned REPLAY_W = 4;
  localparam int unsigned SQE_W = 512;
  localparam int unsigned CQE_W = 128;
  localparam int unsigned DESC_W = 512;
  localparam int unsigned RECORD_W = 128;
  localparam int unsigned RECORD_BYTES = 16;
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned SGL_SLOT_W = 5;
  localparam int unsigned SGL_DESC_BYTES = 16;
  // segment length in bytes, 16 to 4,096
  localparam int unsigned SGL_SEG_BYTES_W = 13;
  // request length in bytes, up to 65,536 blocks of 4 KiB
  localparam int unsigned REQ_BYTES_W = 29;

  // aperture map
  localparam int unsigned APERTURE_SHIFT = 27;
  localparam int unsigned WINDOW_SHIFT = 17;
  localparam int unsigned WINDOW_BYTES = 1 << WINDOW_SHIFT;
  localparam int unsigned HALF_WINDOW_BYTES = WINDOW_BYTES / 2;
  localparam logic [TAG_W-1:0] CONTROL_TAG_FIRST = 10'd1016;
  localparam logic [15:0] CHUNK_SQ_OFFSET = 16'h0000;
  localparam logic [15:0] CHUNK_CQ_OFFSET = 16'h2000;
  localparam logic [15:0] CHUNK_ASQ_OFFSET = 16'h3000;
  localparam logic [15:0] CHUNK_ACQ_OFFSET = 16'h4000;
  localparam logic [15:0] CHUNK_PRP_OFFSET = 16'h8000;
  localparam int unsigned PRP_LIST_BYTES = 256;
  localparam int unsigned PRP_TAGS_PER_CHUNK = 128;

  // page sizes as found by translation
  typedef enum logic [1:0] {
    PAGE_4K  = 2'd0,
    PAGE_64K = 2'd1,
    PAGE_2M  = 2'd2
  } page_size_e;

  // descriptor opcodes and flags
  localparam logic [7:0] OPCODE_WRITE = 8'h01;
  localparam logic [7:0] OPCODE_READ = 8'h02;
  localparam int unsigned FLAG_IRQ = 0;
  localparam int unsigned FLAG_SGL = 1;

  // bridge status codes in the completion record
  typedef enum logic [7:0] {
    STATUS_SUCCESS           = 8'h00,
    STATUS_INVALID           = 8'h01,
    STATUS_DRIVE_ERROR       = 8'h02,
    STATUS_TRANSLATION_FAULT = 8'h03,
    STATUS_TIMEOUT           = 8'h04,
    STATUS_DRIVE_CONTAINED   = 8'h05,
    STATUS_REPLAY_EXHAUSTED  = 8'h06,
    STATUS_SGL_ERROR         = 8'h07
  } status_e;

  // detail byte for invalid descriptors, in check order
  typedef enum logic [7:0] {
    DETAIL_NONE          = 8'h00,
    DETAIL_RESERVED      = 8'h01,
    DETAIL_OPCODE        = 8'h02,
    DETAIL_DRIVE         = 8'h03,
    DETAIL_NSID          = 8'h04,
    DETAIL_PASID         = 8'h05,
    DETAIL_DST_ALIGN     = 8'h06,
    DETAIL_LENGTH        = 8'h07,
    // checked in place of DST_ALIGN for a descriptor with the SGL flag
    DETAIL_SGL_SEGMENT   = 8'h08,
    // found while the list is walked
    DETAIL_SGL_FORMAT    = 8'h09,
    DETAIL_SGL_LENGTH    = 8'h0a
  } detail_e;

  // ring halt causes
  typedef enum logic [7:0] {
    HALT_NONE        = 8'h00,
    HALT_FETCH_ERROR = 8'h01,
    HALT_CPL_ALIGN   = 8'h02,
    HALT_CPL_FAULT   = 8'h03,
    HALT_RECORD_FAULT = 8'h04,
    HALT_RECORD_ERROR = 8'h05
  } halt_e;

  // translation results toward the splitter and completion engine
  typedef enum logic [1:0] {
    XLATE_HIT         = 2'd0,
    XLATE_NOPIN       = 2'd1,
    XLATE_NOT_PRESENT = 2'd2,
    XLATE_FAULT       = 2'd3
  } xlate_result_e;

  // agent completion status, decoded
  typedef enum logic [1:0] {
    TCPL_SUCCESS = 2'd0,
    TCPL_UR      = 2'd1,
    TCPL_CA      = 2'd2
  } tcpl_status_e;

  // page-request group response codes
  localparam logic [3:0] PRG_SUCCESS = 4'h0;
  localparam logic [3:0] PRG_INVALID = 4'h1;
  localparam logic [3:0] PRG_FAILURE = 4'hf;

  // upstream address type on AxUSER
  localparam logic [UP_USER_W-1:0] AT_UNTRANSLATED = 2'b00;
  localparam logic [UP_USER_W-1:0] AT_TRANSLATED = 2'b10;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // NVMe command identifier
  typedef struct packed {
    logic [GEN_W-1:0] generation;
    logic [TAG_W-1:0] tag;
  } cid_t;

  // 64-byte descriptor, little-endian byte order
  typedef struct packed {
    logic [159:0] reserved_tail;
    logic [15:0] reserved_tag;
    logic [15:0] cpl_tag;
    logic [63:0] cpl_va;
    logic [63:0] dst_va;
    logic [11:0] reserved_pasid;
    logic [PASID_W-1:0] pasid;
    // descriptors in the first segment minus one with the SGL flag, else reserved
    logic [15:0] sgl_count_m1;
    logic [NLB_W-1:0] nlb;
    logic [63:0] slba;
    logic [31:0] nsid;
    logic [7:0] reserved_drive;
    logic [7:0] drive;
    logic [7:0] flags;
    logic [7:0] opcode;
  } descriptor_t;

  // 16-byte completion record
  typedef struct packed {
    logic [63:0] reserved;
    logic [7:0] detail;
    logic [7:0] ring;
    logic [15:0] nvme_status;
    logic [7:0] done;
    logic [7:0] status;
    logic [15:0] cpl_tag;
  } record_t;

  // accepted request, ring front end to splitter; with sgl set dst_va is the first segment
  typedef struct packed {
    // the drive's containment phase when the descriptor was validated
    logic contain_phase;
    logic sgl;
    logic [SGL_SEG_BYTES_W-1:0] sgl_bytes;
    logic [RID_W-1:0] rid;
    logic [RING_W-1:0] ring;
    logic [7:0] opcode;
    logic [DRIVE_W-1:0] drive;
    logic [31:0] nsid;
    logic [63:0] slba;
    logic [NLB_W-1:0] nlb;
    logic [63:0] dst_va;
    logic [PASID_W-1:0] pasid;
    logic [63:0] cpl_va;
  } request_t;

  // request opened at the completion engine
  typedef struct packed {
    logic [RID_W-1:0] rid;
    logic [RING_W-1:0] ring;
    logic [15:0] cpl_tag;
    logic [63:0] cpl_va;
    logic [PASID_W-1:0] pasid;
    logic irq;
    logic immediate;
    logic [7:0] status;
    logic [7:0] detail;
  } request_open_t;

  // tag table row, written by the splitter; sgl marks a command with an SGL data pointer
  typedef struct packed {
    logic sgl;
    logic [RID_W-1:0] rid;
    logic [DRIVE_W-1:0] drive;
    logic [7:0] opcode;
    logic [63:0] va;
    logic [CMD_LEN_W-1:0] length;
    logic [PASID_W-1:0] pasid;
    page_size_e page_size;
    logic [GEN_W-1:0] generation;
    logic [SLOT_W-1:0] slot;
    logic pinned;
  } tag_entry_t;

  // command for the submission engine; sgl selects an SGL data pointer in place of PRPs
  typedef struct packed {
    logic sgl;
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] generation;
    logic [DRIVE_W-1:0] drive;
    logic [7:0] opcode;
    logic [31:0] nsid;
    logic [63:0] slba;
    logic [NLB_W-1:0] nlb;
    logic [16:0] offset;
    logic [CMD_LEN_W-1:0] length;
  } command_t;

  // splitter progress toward the completion engine; detail goes with STATUS_INVALID
  typedef struct packed {
    logic [7:0] detail;
    logic [RID_W-1:0] rid;
    logic command;
    logic last;
    logic halt;
    logic [7:0] status;
  } cut_t;

  // completion queue entry delivered by the inbound router
  typedef struct packed {
    logic [DRIVE_W-1:0] drive;
    logic admin;
    logic [SQ_IDX_W-1:0] slot;
    logic [CQE_W-1:0] entry;
  } cqe_write_t;

  // translation lookup by address
  typedef struct packed {
    logic [MISS_ID_W-1:0] id;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    logic need_write;
    logic pin;
    logic fresh;
  } xlate_req_t;

  typedef struct packed {
    logic [MISS_ID_W-1:0] id;
    xlate_result_e result;
    logic [VPN_W-1:0] ppn;
    page_size_e page_size;
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
  } xlate_rsp_t;

  // inbound micro-TLB lookup, miss and answer
  typedef struct packed {
    logic [DRIVE_W-1:0] stream;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    page_size_e page_size;
  } utlb_req_t;

  typedef struct packed {
    logic [TICKET_W-1:0] ticket;
    logic [DRIVE_W-1:0] stream;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    page_size_e page_size;
  } inbound_miss_t;

  typedef struct packed {
    logic [TICKET_W-1:0] ticket;
    xlate_result_e result;
    logic [VPN_W-1:0] ppn;
    logic [EPOCH_W-1:0] epoch;
  } inbound_fill_t;

  // invalidation work, ATS engine to ATC
  typedef enum logic [1:0] {
    INV_PROBE  = 2'd0,
    INV_SWEEP  = 2'd1,
    INV_GLOBAL = 2'd2
  } inv_kind_e;

  typedef struct packed {
    inv_kind_e kind;
    logic [SET_W-1:0] set;
    logic pasid_valid;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    logic [5:0] size_log2;
    // first item of an invalidation, or of a sweep lap after a join
    logic first;
  } inv_work_t;

  // ATS message fields at the top-level ports
  typedef struct packed {
    logic [MISS_ID_W-1:0] id;
    logic pasid_valid;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    logic no_write;
  } ats_treq_t;

  typedef struct packed {
    logic [MISS_ID_W-1:0] id;
    tcpl_status_e status;
    logic [VPN_W-1:0] ppn;
    page_size_e page_size;
    logic read;
    logic write;
  } ats_tcpl_t;

  typedef struct packed {
    logic [ITAG_W-1:0] itag;
    logic pasid_valid;
    logic [PASID_W-1:0] pasid;
    logic global_inv;
    logic [VPN_W-1:0] vpn;
    logic [5:0] size_log2;
  } ats_inv_t;

  typedef struct packed {
    logic [PRG_W-1:0] prg_index;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    logic read;
    logic write;
    logic last;
  } ats_prq_t;

  typedef struct packed {
    logic [PRG_W-1:0] prg_index;
    logic [PASID_W-1:0] pasid;
    logic [3:0] code;
  } ats_prgrsp_t;

  // page request of a held command, splitter to ATS engine; waiter is opaque to the engine
  typedef struct packed {
    logic [PRQ_WAITER_W-1:0] waiter;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    logic write;
  } page_req_t;

  typedef struct packed {
    logic [PRQ_WAITER_W-1:0] waiter;
    logic success;
  } page_rsp_t;


  // register map, byte offsets on the AXI4-Lite port
  localparam logic [LITE_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [LITE_ADDR_W-1:0] REG_CAPS = 16'h0004;
  localparam logic [LITE_ADDR_W-1:0] REG_CTRL = 16'h0008;
  localparam logic [LITE_ADDR_W-1:0] REG_VERSION = 16'h000c;
  localparam logic [LITE_ADDR_W-1:0] REG_APERTURE_LO = 16'h0010;
  localparam logic [LITE_ADDR_W-1:0] REG_APERTURE_HI = 16'h0014;
  localparam logic [LITE_ADDR_W-1:0] REG_HBM_BASE_LO = 16'h0018;
  localparam logic [LITE_ADDR_W-1:0] REG_HBM_BASE_HI = 16'h001c;
  localparam logic [LITE_ADDR_W-1:0] REG_HBM_LIMIT_LO = 16'h0020;
  localparam logic [LITE_ADDR_W-1:0] REG_HBM_LIMIT_HI = 16'h0024;
  localparam logic [LITE_ADDR_W-1:0] REG_REPLAY_LIMIT = 16'h0028;
  localparam logic [LITE_ADDR_W-1:0] REG_PRG_CREDITS = 16'h002c;
  localparam logic [LITE_ADDR_W-1:0] REG_POWER_POLICY = 16'h0030;
  localparam logic [LITE_ADDR_W-1:0] REG_IRQ_STATUS_LO = 16'h0040;
  localparam logic [LITE_ADDR_W-1:0] REG_IRQ_STATUS_HI = 16'h0044;
  localparam logic [LITE_ADDR_W-1:0] REG_EVENT_STATUS = 16'h0050;
  localparam logic [LITE_ADDR_W-1:0] REG_STALE_CQE_COUNT = 16'h0054;
  localparam logic [LITE_ADDR_W-1:0] REG_DUP_CQE_COUNT = 16'h0058;
  localparam logic [LITE_ADDR_W-1:0] REG_REJECT_COUNT = 16'h005c;
  localparam logic [LITE_ADDR_W-1:0] REG_REPLAY_COUNT = 16'h0060;
  localparam logic [LITE_ADDR_W-1:0] REG_CONTAINED = 16'h0064;
  localparam logic [LITE_ADDR_W-1:0] REG_PRG_TIMEOUT = 16'h0034;
  localparam logic [LITE_ADDR_W-1:0] REG_TIMEOUT_COUNT = 16'h0068;
  localparam logic [LITE_ADDR_W-1:0] REG_PRG_TIMEOUT_COUNT = 16'h006c;

  localparam logic [LITE_ADDR_W-1:0] RING_BLOCK_BASE = 16'h1000;
  localparam int unsigned RING_BLOCK_STRIDE = 'h40;
  localparam logic [7:0] RING_BASE_LO = 8'h00;
  localparam logic [7:0] RING_BASE_HI = 8'h04;
  localparam logic [7:0] RING_SIZE = 8'h08;
  localparam logic [7:0] RING_PASID = 8'h0c;
  localparam logic [7:0] RING_WEIGHT = 8'h10;
  localparam logic [7:0] RING_CREDIT = 8'h14;
  localparam logic [7:0] RING_CTRL = 8'h18;
  localparam logic [7:0] RING_HEAD = 8'h1c;
  localparam logic [7:0] RING_TAIL = 8'h20;
  localparam logic [7:0] RING_STATUS = 8'h24;

  localparam logic [LITE_ADDR_W-1:0] DOORBELL_BASE = 16'h2000;

  localparam logic [LITE_ADDR_W-1:0] DRIVE_BLOCK_BASE = 16'h3000;
  localparam int unsigned DRIVE_BLOCK_STRIDE = 'h80;
  localparam logic [7:0] DRIVE_CTRL = 8'h00;
  localparam logic [7:0] DRIVE_REQUESTER = 8'h04;
  localparam logic [7:0] DRIVE_SQ_DB_LO = 8'h08;
  localparam logic [7:0] DRIVE_SQ_DB_HI = 8'h0c;
  localparam logic [7:0] DRIVE_CQ_DB_LO = 8'h10;
  localparam logic [7:0] DRIVE_CQ_DB_HI = 8'h14;
  localparam logic [7:0] DRIVE_ASQ_DB_LO = 8'h18;
  localparam logic [7:0] DRIVE_ASQ_DB_HI = 8'h1c;
  localparam logic [7:0] DRIVE_ACQ_DB_LO = 8'h20;
  localparam logic [7:0] DRIVE_ACQ_DB_HI = 8'h24;
  localparam logic [7:0] DRIVE_QUEUE = 8'h28;
  localparam logic [7:0] DRIVE_NS_COUNT = 8'h2c;
  localparam logic [7:0] DRIVE_FORMAT = 8'h30;
  localparam logic [7:0] DRIVE_TIMEOUT = 8'h34;

  localparam logic [LITE_ADDR_W-1:0] MAILBOX_BASE = 16'h4000;
  localparam int unsigned MAILBOX_STRIDE = 'h80;
  localparam logic [7:0] MAILBOX_SQE = 8'h00;
  localparam logic [7:0] MAILBOX_SUBMIT = 8'h40;
  localparam logic [7:0] MAILBOX_STATUS = 8'h44;
  localparam logic [7:0] MAILBOX_CQE = 8'h50;

  localparam logic [31:0] ID_VALUE = 32'h5647_4401;
  // major version in [31:16], minor in [15:0]
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;
  localparam logic [REPLAY_W-1:0] REPLAY_LIMIT_RESET = 4'd4;
  localparam logic [PRG_W:0] PRG_CREDITS_RESET = 10'd16;
  localparam logic [15:0] HYSTERESIS_RESET = 16'd256;
  localparam logic [31:0] PRG_TIMEOUT_RESET = 32'h0010_0000;
  localparam logic [CID_W-1:0] MAILBOX_CID = 16'h8000;
  // admin CID of the Abort for tag t is ABORT_CID_BASE | t
  localparam logic [CID_W-1:0] ABORT_CID_BASE = 16'h4000;
  localparam logic [7:0] NVME_OPCODE_ABORT = 8'h08;

  // configuration seen by the units
  typedef struct packed {
    logic [63:12] base;
    logic [4:0] size_log2;
    logic [PASID_W-1:0] pasid;
    logic [7:0] weight;
    logic [CREDIT_W-1:0] credit;
    logic enable;
  } ring_cfg_t;

  typedef struct packed {
    logic enable;
    logic [15:0] requester;
    logic [63:2] sq_doorbell;
    logic [63:2] cq_doorbell;
    logic [63:2] asq_doorbell;
    logic [63:2] acq_doorbell;
    logic [15:0] queue_id;
    logic [SQ_IDX_W-1:0] depth_m1;
    logic [31:0] ns_count;
    logic [3:0] lba_shift;
    logic [3:0] mdts;
    logic [3:0] acl;
    logic [31:0] timeout;
  } drive_cfg_t;


  // unit-to-unit messages
  localparam int unsigned CLIENT_ID_W = 6;

  typedef struct packed {
    logic [RID_W-1:0] rid;
    logic [RING_W-1:0] ring;
  } rid_release_t;

  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic [7:0] cause;
  } ring_halt_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    tag_entry_t entry;
  } tag_write_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic replay;
  } fence_done_t;

  // replay of a done command on its own tag, completion engine to splitter
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [RID_W-1:0] rid;
  } replay_t;

  // a replay the splitter could not place; the command ends with status
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [RID_W-1:0] rid;
    logic [7:0] status;
  } replay_end_t;

  // recovery to completion engine: a command aborted on timeout, or cancelled on containment
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] generation;
    logic cancel;
  } recovery_event_t;

  typedef struct packed {
    logic [DRIVE_W-1:0] drive;
    logic admin;
    logic [SQ_IDX_W-1:0] head;
  } sq_head_t;

  typedef struct packed {
    logic [DRIVE_W-1:0] drive;
    logic [SQE_W-1:0] entry;
  } admin_sqe_t;

  typedef struct packed {
    logic [DRIVE_W-1:0] drive;
    logic [CQE_W-1:0] entry;
  } admin_cqe_t;

  // drive read of the aperture, forwarded by the inbound router
  typedef struct packed {
    logic [S_ID_W-1:0] id;
    logic [DRIVE_W-1:0] drive;
    logic [APERTURE_SHIFT-1:0] offset;
    logic [LEN_W-1:0] len;
  } aperture_read_t;

  typedef struct packed {
    logic [S_ID_W-1:0] id;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } aperture_beat_t;

  // write path: drive read of a data window, forwarded by the inbound router
  localparam int unsigned RXLATE_ID_W = 5;

  typedef struct packed {
    logic [S_ID_W-1:0] id;
    logic [DRIVE_W-1:0] stream;
    logic [TAG_W-1:0] tag;
    logic [WINDOW_SHIFT-1:0] offset;
    logic [1:0] len;
    logic discard;
  } wrp_read_t;

  typedef struct packed {
    logic [S_ID_W-1:0] id;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
    logic refused;
  } wrp_beat_t;

  // write-path translation that missed its micro-TLB, and its answer
  typedef struct packed {
    logic [RXLATE_ID_W-1:0] id;
    logic [DRIVE_W-1:0] stream;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    page_size_e page_size;
  } read_miss_t;

  typedef struct packed {
    logic [RXLATE_ID_W-1:0] id;
    xlate_result_e result;
    logic [VPN_W-1:0] ppn;
    logic [EPOCH_W-1:0] epoch;
  } read_answer_t;

  // SGL walker
  localparam logic [3:0] SGL_TYPE_DATA = 4'h0;
  localparam logic [3:0] SGL_TYPE_BUCKET = 4'h1;
  localparam logic [3:0] SGL_TYPE_SEGMENT = 4'h2;
  localparam logic [3:0] SGL_TYPE_LAST_SEGMENT = 4'h3;
  localparam logic [3:0] SGL_SUBTYPE_ADDRESS = 4'h0;

  typedef enum logic [2:0] {
    SGL_ELEM_DATA        = 3'd0,
    SGL_ELEM_BUCKET      = 3'd1,
    SGL_ELEM_SEGMENT     = 3'd2,
    SGL_ELEM_NOT_PRESENT = 3'd3,
    SGL_ELEM_ERROR       = 3'd4
  } sgl_elem_kind_e;

  // a walk given a slot, splitter to walker
  typedef struct packed {
    logic [SGL_SLOT_W-1:0] slot;
    logic [DRIVE_W-1:0] drive;
    logic [PASID_W-1:0] pasid;
    logic [REQ_BYTES_W-1:0] length;
    logic [3:0] lba_shift;
    // a Bit Bucket is a format error in a WRITE request
    logic write;
  } sgl_start_t;

  // a segment whose page was pre-translated, to be read by the walker
  typedef struct packed {
    logic [SGL_SLOT_W-1:0] slot;
    logic [63:0] va;
    logic [SGL_SEG_BYTES_W-1:0] bytes;
    // reached through a Last Segment descriptor
    logic last;
  } sgl_segment_t;

  // the next element of a walk, walker to splitter
  typedef struct packed {
    logic [SGL_SLOT_W-1:0] slot;
    sgl_elem_kind_e kind;
    // DATA buffer address, SEGMENT address, or an address on the page found not present
    logic [63:0] addr;
    // DATA and BUCKET bytes, cut at the request's length; SEGMENT bytes
    logic [31:0] length;
    logic last;
    // ERROR: STATUS_INVALID with a detail, STATUS_SGL_ERROR or STATUS_TRANSLATION_FAULT
    logic [7:0] status;
    logic [7:0] detail;
  } sgl_elem_t;

  // page size helpers
  function automatic logic [VPN_W-1:0] page_mask(page_size_e size);
    unique case (size)
      PAGE_64K: page_mask = {{(VPN_W - 4) {1'b1}}, 4'h0};
      PAGE_2M:  page_mask = {{(VPN_W - 9) {1'b1}}, 9'h000};
      default:  page_mask = {VPN_W{1'b1}};
    endcase
  endfunction

  // ATC set index: the page number at its own size, folded and mixed with the PASID
  function automatic logic [SET_W-1:0] atc_set_index(logic [PASID_W-1:0] pasid, logic [VPN_W-1:0] vpn,
                                                     page_size_e size);
    // only the low 24 bits of the page number feed the index
    /* verilator lint_off UNUSEDSIGNAL */
    logic [VPN_W-1:0] page;
    /* verilator lint_on UNUSEDSIGNAL */
    unique case (size)
      PAGE_64K: page = {4'h0, vpn[VPN_W-1:4]};
      PAGE_2M:  page = {9'h000, vpn[VPN_W-1:9]};
      default:  page = vpn;
    endcase
    atc_set_index = page[7:0] ^ page[15:8] ^ page[23:16] ^ pasid[7:0] ^ pasid[15:8] ^ {4'h0, pasid[19:16]}
        ^ {6'h00, size};
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
