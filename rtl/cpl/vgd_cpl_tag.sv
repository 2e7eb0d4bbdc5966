module vgd_cpl_tag
  import vgd_pkg::*;
#(
    localparam int unsigned STATUS_FIELD_W = 15
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    input logic       tag_write_valid,
    input tag_write_t tag_write,

    input  logic               entry_valid,
    output logic               entry_ready,
    input  logic               entry_admin,
    input  logic [DRIVE_W-1:0] entry_drive,
    input  logic [  CQE_W-1:0] entry_data,

    input  logic                  event_valid,
    output logic                  event_ready,
    input  recovery_event_t       event_data,

    output logic                            sq_head_valid,
    input  logic                            sq_head_ready,
    output sq_head_t                        sq_head,
    output logic                            admin_cqe_valid,
    input  logic                            admin_cqe_ready,
    output admin_cqe_t                      admin_cqe,
    output logic                            abort_cqe_valid,
    input  logic                            abort_cqe_ready,
    output admin_cqe_t                      abort_cqe,
    output logic                            cqe_seen_valid,
    input  logic                            cqe_seen_ready,
    output logic       [         TAG_W-1:0] cqe_seen,
    output logic                            status_valid,
    input  logic                            status_ready,
    output logic       [         RID_W-1:0] status_rid,
    output logic       [         TAG_W-1:0] status_tag,
    output logic       [STATUS_FIELD_W-1:0] status_field,
    output logic                            stale_cqe,
    output logic                            duplicate_cqe,

    input  logic                     fence_valid,
    output logic                     fence_ready,
    input  fence_done_t              fence,
    output logic                             unpin_valid,
    input  logic                             unpin_ready,
    output logic        [        SLOT_W-1:0] unpin,
    output logic                             done_valid,
    input  logic                             done_ready,
    output logic        [         RID_W-1:0] done_rid,
    output logic        [         TAG_W-1:0] done_tag,
    output logic                             done_replay,
    output logic        [STATUS_FIELD_W-1:0] done_retry,
    output logic                             done_aborted,
    output logic                             done_contained,

    output logic busy
);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned CHECK_W = RID_W + GEN_W;
  localparam int unsigned FENCE_W = RID_W + SLOT_W + 1;
  localparam int unsigned CID_LSB = 3 * 32;
  localparam int unsigned SQHD_LSB = 2 * 32;
  localparam int unsigned STATUS_LSB = 3 * 32 + 17;
  localparam int unsigned DONE_W = RID_W + TAG_W + 1 + STATUS_FIELD_W + 2;

  // per-tag state
  logic [NUM_TAGS-1:0] submitted;
  logic [NUM_TAGS-1:0] received;
  logic [NUM_TAGS-1:0] aborted;
  logic [NUM_TAGS-1:0] contained;
  logic last_write_valid;
  tag_write_t last_write;

  // completion entry and recovery event check
  logic check_space;
  logic prefer_event;
  logic take_entry;
  logic take_event;
  logic check_valid;
  logic check_event;
  logic check_cancel;
  logic check_admin;
  logic [DRIVE_W-1:0] check_drive;
  logic [CQE_W-1:0] check_data;
  cid_t check_cid;
  logic [CHECK_W-1:0] check_read;
  logic [RID_W-1:0] check_rid;
  logic [GEN_W-1:0] check_generation;
  logic [STATUS_FIELD_W-1:0] check_field;
  logic check_live;
  logic check_stale;
  logic check_duplicate;
  logic check_good;
  logic check_mailbox;
  logic check_abort;
  logic check_abort_hit;
  logic check_cancel_hit;
  logic check_retryable;
  logic check_abort_meets;
  cid_t entry_cid;
  logic [COUNT_W-1:0] sq_head_count;
  logic [COUNT_W-1:0] admin_cqe_count;
  logic [COUNT_W-1:0] abort_cqe_count;
  logic [COUNT_W-1:0] cqe_seen_count;
  logic [COUNT_W-1:0] status_count;

  // fence completion
  logic retire_valid;
  logic [TAG_W-1:0] retire_tag;
  logic retire_replay;
  logic [FENCE_W-1:0] retire_read;
  logic [STATUS_FIELD_W-1:0] retire_retry;
  logic [RID_W-1:0] retire_rid;
  logic [SLOT_W-1:0] retire_slot;
  logic retire_pinned;
  logic [COUNT_W-1:0] unpin_count;
  logic [COUNT_W-1:0] done_count;

  logic [6:0] push_ready;

  // tag copies, one per reader
  vgd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(CHECK_W)
  ) u_check_ram (
      .clk(clk),
      .write(tag_write_valid),
      .write_addr(tag_write.tag),
      .write_data({tag_write.entry.rid, tag_write.entry.generation}),
      .read(take_entry || take_event),
      .read_addr(take_event ? event_data.tag : entry_cid.tag),
      .read_data(check_read)
  );

  vgd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(FENCE_W)
  ) u_fence_ram (
      .clk(clk),
      .write(tag_write_valid),
      .write_addr(tag_write.tag),
      .write_data({tag_write.entry.rid, tag_write.entry.slot, tag_write.entry.pinned}),
      .read(fence_valid && fence_ready),
      .read_addr(fence.tag),
      .read_data(retire_read)
  );

  // retryable status of each command, written when its entry is accepted
  vgd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(STATUS_FIELD_W)
  ) u_retry_ram (
      .clk(clk),
      .write(check_valid && check_good),
      .write_addr(check_cid.tag),
      .write_data(check_retryable ? check_field : '0),
      .read(fence_valid && fence_ready),
      .read_addr(fence.tag),
      .read_data(retire_retry)
  );

  // the ram returns old data for a tag written in the cycle of the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_write_valid <= 1'b0;
    end else begin
      last_write_valid <= tag_write_valid;
    end
  end

  always_ff @(posedge clk) begin
    last_write <= tag_write;
  end

  always_comb begin
    {check_rid, check_generation} = check_read;
    if (last_write_valid && last_write.tag == check_cid.tag) begin
      check_rid = last_write.entry.rid;
      check_generation = last_write.entry.generation;
    end
    {retire_rid, retire_slot, retire_pinned} = retire_read;
    if (last_write_valid && last_write.tag == retire_tag) begin
      retire_rid = last_write.entry.rid;
      retire_slot = last_write.entry.slot;
      retire_pinned = last_write.entry.pinned;
    end
  end

  // entries and recovery events take turns into the check stage
  assign entry_cid = entry_data[CID_LSB+:CID_W];
  assign check_space = ((sq_head_count + COUNT_W'(check_valid)) < COUNT_W'(FIFO_DEPTH))
      && ((admin_cqe_count + COUNT_W'(check_valid)) < COUNT_W'(FIFO_DEPTH))
      && ((abort_cqe_count + COUNT_W'(check_valid)) < COUNT_W'(FIFO_DEPTH))
      && ((cqe_seen_count + COUNT_W'(check_valid)) < COUNT_W'(FIFO_DEPTH))
      && ((status_count + COUNT_W'(check_valid)) < COUNT_W'(FIFO_DEPTH));
  assign take_event = check_space && event_valid && (prefer_event || !entry_valid);
  assign take_entry = check_space && entry_valid && !take_event;
  assign entry_ready = take_entry;
  assign event_ready = take_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid  <= 1'b0;
      prefer_event <= 1'b0;
    end else begin
      check_valid <= take_entry || take_event;
      if (take_entry) prefer_event <= 1'b1;
      if (take_event) prefer_event <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_entry || take_event) begin
      check_event <= take_event;
      check_cancel <= event_data.cancel;
      check_admin <= entry_admin && !take_event;
      check_drive <= entry_drive;
      check_data <= entry_data;
      check_cid <= take_event ? '{generation: event_data.generation, tag: event_data.tag} : entry_cid;
    end
  end

  assign check_field = check_data[STATUS_LSB+:STATUS_FIELD_W];
  // dnr is the top bit of the status field
  assign check_retryable = !check_field[STATUS_FIELD_W-1];
  assign check_mailbox = (check_cid == MAILBOX_CID);
  assign check_abort = (check_cid[CID_W-1:TAG_W] == ABORT_CID_BASE[CID_W-1:TAG_W]);
  assign check_live = submitted[check_cid.tag] && check_generation == check_cid.generation;
  // an entry for a command its containment has ended is stale, since the command has no entry of its own now
  assign check_stale = !check_event && (check_admin ? !(check_mailbox || check_abort) :
      !check_live || contained[check_cid.tag]);
  assign check_duplicate = !check_event && !check_admin && check_live && received[check_cid.tag] &&
      !contained[check_cid.tag];
  assign check_good = !check_event && !check_admin && check_live && !received[check_cid.tag];
  assign check_abort_hit = check_event && !check_cancel && check_live;
  assign check_cancel_hit = check_event && check_cancel && check_live && !received[check_cid.tag];

  // an abort checked in the cycle its command retires still counts, because the done event reads the flag now
  assign check_abort_meets = check_valid && check_abort_hit && check_cid.tag == retire_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_cqe <= 1'b0;
      duplicate_cqe <= 1'b0;
    end else begin
      stale_cqe <= check_valid && check_stale;
      duplicate_cqe <= check_valid && check_duplicate;
    end
  end

  vgd_fifo #(
      .WIDTH($bits(sq_head_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_sq_head (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(check_valid && !check_event),
      .push_ready(push_ready[0]),
      .push_data({check_drive, check_admin, check_data[SQHD_LSB+:SQ_IDX_W]}),
      .pop_valid(sq_head_valid),
      .pop_ready(sq_head_ready),
      .pop_data(sq_head),
      .count(sq_head_count)
  );

  vgd_fifo #(
      .WIDTH($bits(admin_cqe_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_admin_cqe (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(check_valid && check_admin && check_mailbox),
      .push_ready(push_ready[1]),
      .push_data({check_drive, check_data}),
      .pop_valid(admin_cqe_valid),
      .pop_ready(admin_cqe_ready),
      .pop_data(admin_cqe),
      .count(admin_cqe_count)
  );

  vgd_fifo #(
      .WIDTH($bits(admin_cqe_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_abort_cqe (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(check_valid && check_admin && check_abort),
      .push_ready(push_ready[2]),
      .push_data({check_drive, check_data}),
      .pop_valid(abort_cqe_valid),
      .pop_ready(abort_cqe_ready),
      .pop_data(abort_cqe),
      .count(abort_cqe_count)
  );

  vgd_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(FIFO_DEPTH)
  ) u_cqe_seen (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(check_valid && check_good),
      .push_ready(push_ready[3]),
      .push_data(check_cid.tag),
      .pop_valid(cqe_seen_valid),
      .pop_ready(cqe_seen_ready),
      .pop_data(cqe_seen),
      .count(cqe_seen_count)
  );

  // a cancelled command arms its fence like an entry, with no status of its own
  vgd_fifo #(
      .WIDTH(RID_W + TAG_W + STATUS_FIELD_W),
      .DEPTH(FIFO_DEPTH)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(check_valid && (check_good || check_cancel_hit)),
      .push_ready(push_ready[4]),
      .push_data({check_rid, check_cid.tag, (check_good && !check_retryable) ? check_field : '0}),
      .pop_valid(status_valid),
      .pop_ready(status_ready),
      .pop_data({status_rid, status_tag, status_field}),
      .count(status_count)
  );

  // fence stage
  assign fence_ready = running
      && ((unpin_count + COUNT_W'(retire_valid)) < COUNT_W'(FIFO_DEPTH))
      && ((done_count + COUNT_W'(retire_valid)) < COUNT_W'(FIFO_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_valid <= 1'b0;
    end else begin
      retire_valid <= fence_valid && fence_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (fence_valid && fence_ready) begin
      retire_tag <= fence.tag;
      retire_replay <= fence.replay;
    end
  end

  vgd_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_unpin (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(retire_valid && retire_pinned),
      .push_ready(push_ready[5]),
      .push_data(retire_slot),
      .pop_valid(unpin_valid),
      .pop_ready(unpin_ready),
      .pop_data(unpin),
      .count(unpin_count)
  );

  vgd_fifo #(
      .WIDTH(DONE_W),
      .DEPTH(FIFO_DEPTH)
  ) u_done (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(retire_valid),
      .push_ready(push_ready[6]),
      .push_data({
        retire_rid,
        retire_tag,
        retire_replay,
        retire_retry,
        aborted[retire_tag] || check_abort_meets,
        contained[retire_tag]
      }),
      .pop_valid(done_valid),
      .pop_ready(done_ready),
      .pop_data({done_rid, done_tag, done_replay, done_retry, done_aborted, done_contained}),
      .count(done_count)
  );

  // tag state, a new command overrides everything else for its tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      submitted <= '0;
      received <= '0;
      aborted <= '0;
      contained <= '0;
    end else begin
      if (retire_valid) submitted[retire_tag] <= 1'b0;
      if (check_valid && (check_good || check_cancel_hit)) received[check_cid.tag] <= 1'b1;
      if (check_valid && check_cancel_hit) contained[check_cid.tag] <= 1'b1;
      if (check_valid && check_abort_hit) aborted[check_cid.tag] <= 1'b1;
      if (tag_write_valid) begin
        submitted[tag_write.tag] <= 1'b1;
        received[tag_write.tag] <= 1'b0;
        aborted[tag_write.tag] <= 1'b0;
        contained[tag_write.tag] <= 1'b0;
      end
    end
  end

  // the ready conditions above keep every fifo from overflowing
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{push_ready, tag_write.entry.drive, tag_write.entry.opcode, tag_write.entry.va,
                         tag_write.entry.length, tag_write.entry.pasid, tag_write.entry.page_size,
                         last_write.entry};
  /* verilator lint_on UNUSEDSIGNAL */

  assign busy = submitted != '0 || last_write_valid || check_valid || retire_valid ||
      sq_head_count != '0 || admin_cqe_count != '0 || abort_cqe_count != '0 || cqe_seen_count != '0 ||
      status_count != '0 || unpin_count != '0 || done_count != '0;
endmodule
