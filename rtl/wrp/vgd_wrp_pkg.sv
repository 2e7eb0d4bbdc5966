package vgd_wrp_pkg;
  import vgd_pkg::*;

  // reorder buffer size and piece fields
  localparam int unsigned ROB_BEATS = 128;
  localparam int unsigned ROB_INDEX_W = $clog2(ROB_BEATS);
  localparam int unsigned LINE_W = PAGE_SHIFT - BEAT_SHIFT;
  localparam int unsigned PORT_IDS = 1 << CLIENT_ID_W;
  localparam int unsigned MISS_IDS = 1 << RXLATE_ID_W;
  localparam int unsigned ISSUE_DEPTH = 4;
  localparam int unsigned ISSUE_COUNT_W = $clog2(ISSUE_DEPTH + 1);
  localparam int unsigned RELEASE_W = 8;

  // tag table fields kept by the write path
  typedef struct packed {
    logic [7:0] opcode;
    logic [63:0] va;
    logic [CMD_LEN_W-1:0] length;
    logic [PASID_W-1:0] pasid;
    page_size_e page_size;
    logic [GEN_W-1:0] generation;
  } command_copy_t;

  // reorder buffer slot of a beat and the command to mark when it fails
  typedef struct packed {
    logic [ROB_INDEX_W-1:0] index;
    cid_t cid;
  } beat_ref_t;

  // one beat of an accepted read, before translation
  typedef struct packed {
    beat_ref_t beat;
    logic [DRIVE_W-1:0] stream;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    page_size_e page_size;
    logic [LINE_W-1:0] line;
  } piece_t;

  // translated piece for one read port
  typedef struct packed {
    beat_ref_t beat;
    logic [VPN_W-1:0] page;
    logic [LINE_W-1:0] line;
    logic [EPOCH_W-1:0] epoch;
  } issue_t;

  // lowest set bit of a vector
  function automatic logic [$clog2(MISS_IDS)-1:0] first_miss(logic [MISS_IDS-1:0] vector);
    first_miss = '0;
    for (int i = MISS_IDS - 1; i >= 0; i--) begin
      if (vector[i]) first_miss = ($clog2(MISS_IDS))'(i);
    end
  endfunction

  function automatic logic [CLIENT_ID_W-1:0] first_port(logic [PORT_IDS-1:0] vector);
    first_port = '0;
    for (int i = PORT_IDS - 1; i >= 0; i--) begin
      if (vector[i]) first_port = CLIENT_ID_W'(i);
    end
  endfunction

endpackage
