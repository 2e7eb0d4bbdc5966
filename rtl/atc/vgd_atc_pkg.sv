package vgd_atc_pkg;
  import vgd_pkg::*;

  localparam int unsigned PLRU_W = ATC_WAYS - 1;
  localparam int unsigned WAITER_W = 10;
  localparam int unsigned PRE_BASE = STAGE_TICKETS;
  localparam int unsigned RECORD_BASE = STAGE_TICKETS + PRE_SLOTS;
  localparam int unsigned WALK_BASE = STAGE_TICKETS + 2 * PRE_SLOTS;
  localparam int unsigned WALK_WAITERS = 2 ** MISS_ID_W;
  localparam int unsigned READ_BASE = WALK_BASE + WALK_WAITERS;
  localparam int unsigned READ_WAITERS = 2 ** RXLATE_ID_W;

  // lookup clients that share the probe register
  typedef enum logic [1:0] {
    PROBE_PRE,
    PROBE_RECORD,
    PROBE_WALK
  } probe_client_e;

  typedef struct packed {
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    logic [VPN_W-1:0] ppn;
    page_size_e size;
    logic read;
    logic write;
  } atc_entry_t;

  localparam int unsigned ENTRY_W = $bits(atc_entry_t);

  // miss-table waiter
  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    page_size_e hint;
    logic need_write;
    logic pin;
    logic [DRIVE_W-1:0] stream;
  } waiter_t;

  typedef enum logic [2:0] {
    OP_INV,
    OP_FILL_READ,
    OP_FILL_WRITE,
    OP_INBOUND,
    OP_PROBE,
    OP_DRAIN,
    OP_READ
  } sram_op_e;

  function automatic logic [PLRU_W-1:0] plru_touch(logic [PLRU_W-1:0] bits, logic [WAY_W-1:0] way);
    plru_touch = bits;
    plru_touch[0] = !way[2];
    plru_touch[1+way[2]] = !way[1];
    plru_touch[3+way[2:1]] = !way[0];
  endfunction

  // tree pseudo-LRU that steps around subtrees with no eligible way
  function automatic logic [WAY_W-1:0] plru_victim(logic [PLRU_W-1:0] bits, logic [ATC_WAYS-1:0] eligible);
    logic       half;
    logic       quarter;
    logic       leaf;
    logic [3:0] quad;
    logic [1:0] pair;

    half = bits[0] ? (|eligible[7:4]) : !(|eligible[3:0]);
    quad = half ? eligible[7:4] : eligible[3:0];
    quarter = bits[1+half] ? (|quad[3:2]) : !(|quad[1:0]);
    pair = quarter ? quad[3:2] : quad[1:0];
    leaf = bits[3+{half, quarter}] ? pair[1] : !pair[0];
    plru_victim = {half, quarter, leaf};
  endfunction

  function automatic page_size_e probe_size(logic [1:0] step);
    unique case (step)
      2'd0: probe_size = PAGE_2M;
      2'd1: probe_size = PAGE_64K;
      default: probe_size = PAGE_4K;
    endcase
  endfunction

  // an inbound lookup that misses at its hint reads the two other sizes, larger first
  function automatic page_size_e inbound_size(page_size_e hint, logic [1:0] step);
    unique case (step)
      2'd0: inbound_size = hint;
      2'd1: inbound_size = (hint == PAGE_2M) ? PAGE_64K : PAGE_2M;
      default: inbound_size = (hint == PAGE_4K) ? PAGE_64K : PAGE_4K;
    endcase
  endfunction

  // size_log2 is six bits wide, so the whole address space (64) arrives as 0
  function automatic logic [VPN_W-1:0] range_mask(logic [5:0] size_log2);
    for (int i = 0; i < VPN_W; i++) begin
      range_mask[i] = (size_log2 == 6'd0) || (size_log2 > 6'(PAGE_SHIFT + i));
    end
  endfunction

endpackage
