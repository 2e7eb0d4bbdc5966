module vgd_rcv_abort
  import vgd_pkg::*;
#(
    parameter int unsigned TIME_W = 33
) (
    input logic clk,
    input logic rst_n,
    input logic running,

          vgd_cfg_if.rcv               cfg,
    input logic           [TIME_W-1:0] now,

    input logic [NUM_DRIVES-1:0] contained,
    input logic [NUM_DRIVES-1:0] contain_clear,

    input  logic               place_valid,
    output logic               place_ready,
    input  logic [DRIVE_W-1:0] place_drive,
    input  logic [  TAG_W-1:0] place_tag,
    input  cid_t               place_cid,

    vgd_stream_if.sink   abort_cqe,
    vgd_stream_if.sink   mailbox_sqe,
    vgd_stream_if.source admin_sqe,

    output logic [NUM_DRIVES-1:0] slot_contain,
    output logic                  stale_admin,

    output logic pending
);
  localparam int unsigned SLOT_INDEX_W = $clog2(ABORTS_MAX);
  localparam int unsigned SLOT_COUNT_W = $clog2(ABORTS_MAX + 1);
  localparam int unsigned SCAN_W = DRIVE_W + SLOT_INDEX_W;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned CQE_CID_LSB = 3 * 32;
  localparam int unsigned SQE_CID_LSB = 16;
  localparam int unsigned SQE_CDW10_LSB = 10 * 32;

  typedef struct packed {
    logic [DRIVE_W-1:0] drive;
    logic [TAG_W-1:0] tag;
    cid_t command_cid;
  } abort_request_t;

  // slots per drive
  logic [ABORTS_MAX-1:0] slot_busy[NUM_DRIVES];
  logic [TAG_W-1:0] slot_tag[NUM_DRIVES][ABORTS_MAX];
  logic [TIME_W-1:0] slot_stamp[NUM_DRIVES][ABORTS_MAX];
  logic [1:0] slot_round[NUM_DRIVES][ABORTS_MAX];

  function automatic logic [SLOT_COUNT_W-1:0] slot_limit(logic [3:0] acl);
    if (acl >= 4'(ABORTS_MAX - 1)) slot_limit = SLOT_COUNT_W'(ABORTS_MAX);
    else slot_limit = SLOT_COUNT_W'(acl) + 1'b1;
  endfunction

  function automatic logic [SLOT_COUNT_W-1:0] slot_count(logic [ABORTS_MAX-1:0] busy);
    slot_count = '0;
    for (int s = 0; s < ABORTS_MAX; s++) slot_count = slot_count + SLOT_COUNT_W'(busy[s]);
  endfunction

  // slot grant
  logic [ABORTS_MAX-1:0] place_busy;
  logic [SLOT_INDEX_W-1:0] place_slot;
  logic place_duplicate;
  logic [SLOT_COUNT_W-1:0] place_count;
  logic [SLOT_COUNT_W-1:0] place_limit;
  logic queue_room;
  logic place_fire;

  assign place_busy = slot_busy[place_drive];

  always_comb begin
    place_slot = '0;
    for (int s = ABORTS_MAX - 1; s >= 0; s--) begin
      if (!place_busy[s]) place_slot = SLOT_INDEX_W'(s);
    end
    place_duplicate = 1'b0;
    for (int s = 0; s < ABORTS_MAX; s++) begin
      if (place_busy[s] && slot_tag[place_drive][s] == place_tag) place_duplicate = 1'b1;
    end
  end

  // an Abort still outstanding for the same CID blocks a second one until it completes
  assign place_count = slot_count(place_busy);
  assign place_limit = slot_limit(cfg.drive_acl[place_drive]);
  assign place_ready = queue_room && !place_duplicate && (place_count < place_limit);
  assign place_fire  = place_valid && place_ready;

  // abort completions
  admin_cqe_t cqe;
  logic [CID_W-1:0] cqe_cid;
  logic cqe_in_range;
  logic [ABORTS_MAX-1:0] cqe_match;

  assign cqe = abort_cqe.data;
  assign cqe_cid = cqe.entry[CQE_CID_LSB+:CID_W];
  assign cqe_in_range = cqe_cid[CID_W-1:TAG_W] == ABORT_CID_BASE[CID_W-1:TAG_W];
  assign abort_cqe.ready = running;

  always_comb begin
    for (int s = 0; s < ABORTS_MAX; s++) begin
      cqe_match[s] = cqe_in_range && slot_busy[cqe.drive][s] && slot_tag[cqe.drive][s] == cqe_cid[TAG_W-1:0];
    end
  end

  assign stale_admin = abort_cqe.valid && (cqe_match == '0);


  logic [ABORTS_MAX-1:0] busy_next  [NUM_DRIVES];
  logic [ABORTS_MAX-1:0] place_mask;
  logic [ABORTS_MAX-1:0] free_mask;

  assign place_mask = place_fire ? ABORTS_MAX'(1) << place_slot : '0;
  assign free_mask  = abort_cqe.valid ? cqe_match : '0;

  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) begin
      if (contain_clear[d]) busy_next[d] = '0;
      else begin
        busy_next[d] = slot_busy[d];
        if (cqe.drive == DRIVE_W'(d)) busy_next[d] = busy_next[d] & ~free_mask;
        if (place_drive == DRIVE_W'(d)) busy_next[d] = busy_next[d] | place_mask;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int d = 0; d < NUM_DRIVES; d++) begin
      if (!rst_n) slot_busy[d] <= '0;
      else slot_busy[d] <= busy_next[d];
    end
  end

  always_ff @(posedge clk) begin
    if (place_fire) begin
      slot_tag[place_drive][place_slot]   <= place_tag;
      slot_stamp[place_drive][place_slot] <= now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < NUM_DRIVES; d++) begin
        for (int k = 0; k < ABORTS_MAX; k++) slot_round[d][k] <= '0;
      end
    end else if (place_fire) begin
      slot_round[place_drive][place_slot] <= slot_round[place_drive][place_slot] + 1'b1;
    end
  end

  // slot timeout scan, one slot per cycle
  localparam int unsigned CHECK_DEPTH = 3;

  logic [SCAN_W-1:0] scan_slot;
  logic [DRIVE_W-1:0] scan_drive;
  logic [SLOT_INDEX_W-1:0] scan_index;
  logic row_valid;
  logic [TIME_W-1:0] row_stamp;
  logic [31:0] row_timeout;
  logic [CHECK_DEPTH-1:0] check_valid;
  logic [SCAN_W-1:0] check_slot[CHECK_DEPTH+1];
  logic [1:0] check_round[CHECK_DEPTH+1];
  logic check_aged;
  logic [DRIVE_W-1:0] last_drive;
  logic [SLOT_INDEX_W-1:0] last_index;

  assign scan_drive = scan_slot[SCAN_W-1:SLOT_INDEX_W];
  assign scan_index = scan_slot[SLOT_INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_slot   <= '0;
      row_valid   <= 1'b0;
      check_valid <= '0;
    end else begin
      scan_slot   <= scan_slot + 1'b1;
      row_valid   <= slot_busy[scan_drive][scan_index] && (cfg.drive_timeout[scan_drive] != '0);
      check_valid <= {check_valid[CHECK_DEPTH-2:0], row_valid};
    end
  end

  always_ff @(posedge clk) begin
    row_stamp <= slot_stamp[scan_drive][scan_index];
    row_timeout <= cfg.drive_timeout[scan_drive];
    check_slot[0] <= {scan_drive, scan_index};
    check_round[0] <= slot_round[scan_drive][scan_index];
    for (int c = 1; c <= CHECK_DEPTH; c++) begin
      check_slot[c]  <= check_slot[c-1];
      check_round[c] <= check_round[c-1];
    end
  end

  vgd_rcv_age #(
      .TIME_W(TIME_W)
  ) u_slot_age (
      .clk  (clk),
      .now  (now),
      .stamp(row_stamp),
      .limit(row_timeout),
      .aged (check_aged)
  );

  // the round count tells a slot retaken during the check from the one that was read
  assign last_drive = check_slot[CHECK_DEPTH][SCAN_W-1:SLOT_INDEX_W];
  assign last_index = check_slot[CHECK_DEPTH][SLOT_INDEX_W-1:0];

  always_comb begin
    slot_contain = '0;
    if (check_valid[CHECK_DEPTH-1] && check_aged && slot_busy[last_drive][last_index] &&
        slot_round[last_drive][last_index] == check_round[CHECK_DEPTH] && !contained[last_drive] &&
        !contain_clear[last_drive]) begin
      slot_contain[last_drive] = 1'b1;
    end
  end

  // abort queue
  abort_request_t request;
  abort_request_t head;
  logic head_valid;
  logic head_drop;
  logic head_take;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  assign request = '{drive: place_drive, tag: place_tag, command_cid: place_cid};

  vgd_fifo #(
      .WIDTH($bits(abort_request_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(place_fire),
      .push_ready(queue_room),
      .push_data(request),
      .pop_valid(head_valid),
      .pop_ready(head_drop || head_take),
      .pop_data(head),
      .count(queue_count)
  );

  // an Abort for a drive contained or disabled meanwhile is dropped, so it cannot wait on that drive
  assign head_drop = head_valid && (contained[head.drive] || !cfg.drive_enable[head.drive]);

  // merge of mailbox entries and Aborts
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  logic out_room;
  logic out_load;
  logic abort_request;
  logic prefer_abort;
  logic grant_abort;
  logic grant_mailbox;
  admin_sqe_t abort_entry;
  admin_sqe_t out_entry;
  logic [OUT_COUNT_W-1:0] out_count;

  // the output queue is empty in reset, so its room is held off until the first cycle after it
  assign out_load = out_room && running;
  assign abort_request = head_valid && !head_drop;
  assign grant_abort = out_load && abort_request && (prefer_abort || !mailbox_sqe.valid);
  assign grant_mailbox = out_load && mailbox_sqe.valid && !grant_abort;
  assign mailbox_sqe.ready = out_load && !(abort_request && prefer_abort);
  assign head_take = grant_abort;

  always_comb begin
    abort_entry.drive = head.drive;
    abort_entry.entry = '0;
    abort_entry.entry[7:0] = NVME_OPCODE_ABORT;
    abort_entry.entry[SQE_CID_LSB+:CID_W] = ABORT_CID_BASE | CID_W'(head.tag);
    abort_entry.entry[SQE_CDW10_LSB+:32] = {head.command_cid, cfg.drive_queue_id[head.drive]};
    out_entry = grant_abort ? abort_entry : mailbox_sqe.data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) prefer_abort <= 1'b0;
    else if (grant_abort) prefer_abort <= 1'b0;
    else if (grant_mailbox) prefer_abort <= 1'b1;
  end

  // two entries, so the submission engine's ready, which depends on the entry's drive, is not on the load path
  logic out_valid;
  logic out_drop;
  admin_sqe_t out_head;

  vgd_fifo #(
      .WIDTH($bits(admin_sqe_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(grant_abort || grant_mailbox),
      .push_ready(out_room),
      .push_data(out_entry),
      .pop_valid(out_valid),
      .pop_ready(admin_sqe.ready || out_drop),
      .pop_data(out_head),
      .count(out_count)
  );

  // the submission engine never takes an entry of a disabled drive, and a contained drive stays
  // unreachable after it is enabled again until its release ends, so both entries are dropped here
  assign out_drop = out_valid && (!cfg.drive_enable[out_head.drive] || contained[out_head.drive]);
  assign admin_sqe.valid = out_valid && !out_drop;
  assign admin_sqe.data = out_head;

  logic unused_abort;
  assign unused_abort = ^{cqe.entry};

  always_comb begin
    pending = queue_count != '0 || out_count != '0;
    for (int d = 0; d < NUM_DRIVES; d++) pending = pending || slot_busy[d] != '0;
  end
endmodule
