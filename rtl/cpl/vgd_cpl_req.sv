module vgd_cpl_req
  import vgd_pkg::*;
#(
    localparam int unsigned STATUS_FIELD_W = 15
) (
    input logic clk,
    input logic rst_n,

    input logic [REPLAY_W-1:0] replay_limit,

    input  logic                               open_valid,
    output logic                               open_ready,
    input  request_open_t                      open,
    input  logic                               cut_valid,
    output logic                               cut_ready,
    input  cut_t                               cut,
    input  logic                               status_valid,
    output logic                               status_ready,
    input  logic          [         RID_W-1:0] status_rid,
    input  logic          [         TAG_W-1:0] status_tag,
    input  logic          [STATUS_FIELD_W-1:0] status_field,
    input  logic                               done_valid,
    output logic                               done_ready,
    input  logic          [         RID_W-1:0] done_rid,
    input  logic          [         TAG_W-1:0] done_tag,
    input  logic                               done_replay,
    input  logic          [STATUS_FIELD_W-1:0] done_retry,
    input  logic                               done_aborted,
    input  logic                               done_contained,
    input  logic                               end_valid,
    output logic                               end_ready,
    input  replay_end_t                        replay_end,

    output logic             fence_arm_valid,
    input  logic             fence_arm_ready,
    output logic [TAG_W-1:0] fence_arm,

    output logic             tag_free_valid,
    input  logic             tag_free_ready,
    output logic [TAG_W-1:0] tag_free,
    output logic             replay_valid,
    output replay_t          replay,

    output logic                      finish_valid,
    input  logic                      finish_ready,
    output logic [         RID_W-1:0] finish_rid,
    output logic [        RING_W-1:0] finish_ring,
    output logic [              15:0] finish_cpl_tag,
    output logic [              63:4] finish_cpl_va,
    output logic [       PASID_W-1:0] finish_pasid,
    output logic                      finish_irq,
    output logic [               7:0] finish_status,
    output logic [               7:0] finish_detail,
    output logic [STATUS_FIELD_W-1:0] finish_nvme_status,
    output logic                      finish_drop,

    output logic underflow,
    output logic overflow,

    output logic busy
);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SOURCES = 5;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);

  typedef enum logic [SOURCE_W-1:0] {
    EVENT_OPEN   = 3'd0,
    EVENT_CUT    = 3'd1,
    EVENT_STATUS = 3'd2,
    EVENT_DONE   = 3'd3,
    EVENT_END    = 3'd4
  } event_e;

  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic [15:0] cpl_tag;
    logic [63:4] cpl_va;
    logic [PASID_W-1:0] pasid;
    logic irq;
    logic [7:0] status;
    logic [7:0] detail;
    logic [STATUS_FIELD_W-1:0] nvme_status;
    logic [OUTSTANDING_W-1:0] outstanding;
    logic [REPLAY_W-1:0] replays;
    logic last;
    logic drop;
  } row_t;

  logic space;
  logic [SOURCES-2:0] request;
  logic [SOURCES-2:0] others_grant;
  logic [SOURCE_W-2:0] others_index;
  logic others_valid;
  logic [SOURCES-1:0] grant;
  logic [SOURCE_W-1:0] grant_index;
  logic grant_valid;

  // read-modify-write stage
  logic update_valid;
  event_e update_kind;
  logic [RID_W-1:0] update_rid;
  request_open_t update_open;
  cut_t update_cut;
  logic [TAG_W-1:0] update_tag;
  logic [STATUS_FIELD_W-1:0] update_field;
  logic update_replay;
  logic [TAG_W-1:0] update_done_tag;
  logic [STATUS_FIELD_W-1:0] update_retry;
  logic update_aborted;
  logic update_contained;
  replay_end_t update_end;
  logic update_cause;
  logic update_again;
  logic update_free;
  row_t read_row;
  row_t old_row;
  row_t new_row;
  logic update_done;
  logic [RID_W-1:0] grant_rid;
  logic forward;
  logic [RID_W-1:0] last_rid;
  row_t last_row;
  logic [TAG_W-1:0] last_tag;
  logic last_done;
  logic last_arm;
  logic last_free;
  logic last_again;

  logic [COUNT_W-1:0] fence_arm_count;
  logic [COUNT_W-1:0] finish_count;
  logic [COUNT_W-1:0] tag_free_count;
  logic [2:0] push_ready;
  row_t finish_row;

  // one event per cycle, chosen round robin
  assign space = ((fence_arm_count + COUNT_W'(update_valid) + COUNT_W'(last_arm)) < COUNT_W'(FIFO_DEPTH))
      && ((finish_count + COUNT_W'(update_valid) + COUNT_W'(last_done)) < COUNT_W'(FIFO_DEPTH))
      && ((tag_free_count + COUNT_W'(update_valid) + COUNT_W'(last_free)) < COUNT_W'(FIFO_DEPTH));
  // an accepted open goes first, because the cuts of its request can follow it closely
  assign request = {end_valid, done_valid, status_valid, cut_valid} & {(SOURCES - 1) {space && !open_valid}};

  vgd_rr_arbiter #(
      .WIDTH(SOURCES - 1)
  ) u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(request),
      .advance(1'b1),
      .grant(others_grant),
      .grant_index(others_index),
      .grant_valid(others_valid)
  );

  assign grant = {others_grant, open_valid && space};
  assign grant_index = (open_valid && space) ? SOURCE_W'(EVENT_OPEN) : SOURCE_W'(others_index) + 1'b1;
  assign grant_valid = others_valid || (open_valid && space);

  assign open_ready = grant[EVENT_OPEN];
  assign cut_ready = grant[EVENT_CUT];
  assign status_ready = grant[EVENT_STATUS];
  assign done_ready = grant[EVENT_DONE];
  assign end_ready = grant[EVENT_END];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_valid <= 1'b0;
    end else begin
      update_valid <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      update_kind <= event_e'(grant_index);
      unique case (event_e'(grant_index))
        EVENT_OPEN: update_rid <= open.rid;
        EVENT_CUT: update_rid <= cut.rid;
        EVENT_STATUS: update_rid <= status_rid;
        EVENT_DONE: update_rid <= done_rid;
        default: update_rid <= replay_end.rid;
      endcase
      update_open <= open;
      update_cut <= cut;
      update_tag <= status_tag;
      update_field <= status_field;
      update_replay <= done_replay;
      update_done_tag <= done_tag;
      update_retry <= done_retry;
      update_aborted <= done_aborted;
      update_contained <= done_contained;
      update_end <= replay_end;
    end
  end

  vgd_ram_1r1w #(
      .DEPTH(NUM_RIDS),
      .WIDTH($bits(row_t))
  ) u_table (
      .clk(clk),
      .write(update_valid),
      .write_addr(update_rid),
      .write_data(new_row),
      .read(grant_valid),
      .read_addr(grant_rid),
      .read_data(read_row)
  );

  assign grant_rid = grant[EVENT_OPEN] ? open.rid : grant[EVENT_CUT] ? cut.rid
      : grant[EVENT_STATUS] ? status_rid : grant[EVENT_DONE] ? done_rid : replay_end.rid;

  // the update in flight has not reached the ram yet when its row is read again, so the match
  // is found in the grant cycle and the row taken from the last write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward <= 1'b0;
    end else begin
      forward <= grant_valid && update_valid && grant_rid == update_rid;
    end
  end

  assign old_row = forward ? last_row : read_row;

  always_comb begin
    new_row = old_row;
    update_done = 1'b0;
    update_cause = 1'b0;
    update_again = 1'b0;
    update_free = 1'b0;
    underflow = 1'b0;
    overflow = 1'b0;
    unique case (update_kind)
      EVENT_OPEN: begin
        new_row.ring = update_open.ring;
        new_row.cpl_tag = update_open.cpl_tag;
        new_row.cpl_va = update_open.cpl_va[63:4];
        new_row.pasid = update_open.pasid;
        new_row.irq = update_open.irq;
        new_row.status = update_open.immediate ? update_open.status : STATUS_SUCCESS;
        new_row.detail = update_open.immediate ? update_open.detail : DETAIL_NONE;
        new_row.nvme_status = '0;
        new_row.outstanding = '0;
        new_row.replays = '0;
        new_row.last = update_open.immediate;
        new_row.drop = 1'b0;
        update_done = update_open.immediate;
      end
      EVENT_CUT: begin
        new_row.outstanding = old_row.outstanding + OUTSTANDING_W'(update_cut.command);
        new_row.last = old_row.last || update_cut.last;
        if (update_cut.halt) new_row.drop = 1'b1;
        if (!update_cut.halt && update_cut.status != STATUS_SUCCESS && old_row.status == STATUS_SUCCESS) begin
          new_row.status = update_cut.status;
          if (update_cut.status == STATUS_INVALID) new_row.detail = update_cut.detail;
        end
        update_done = update_cut.last && !old_row.last && new_row.outstanding == '0;
        overflow = update_valid && (old_row.last || (update_cut.command && old_row.outstanding == '1));
      end
      EVENT_STATUS: begin
        if (update_field != '0 && old_row.status == STATUS_SUCCESS) begin
          new_row.status = STATUS_DRIVE_ERROR;
          new_row.nvme_status = update_field;
        end
      end
      EVENT_DONE: begin
        update_cause = update_replay || update_retry != '0 || update_aborted;
        update_again = update_cause && !update_contained && old_row.replays < replay_limit;
        if (update_again) begin
          new_row.replays = old_row.replays + 1'b1;
        end else begin
          new_row.outstanding = old_row.outstanding - 1'b1;
          update_free = 1'b1;
          if (old_row.status == STATUS_SUCCESS) begin
            // contained first, then abort, then the drive's status, then the inbound mark
            if (update_contained) begin
              new_row.status = STATUS_DRIVE_CONTAINED;
            end else if (update_aborted) begin
              new_row.status = STATUS_TIMEOUT;
            end else if (update_retry != '0) begin
              new_row.status = STATUS_DRIVE_ERROR;
              new_row.nvme_status = update_retry;
            end else if (update_replay) begin
              new_row.status = STATUS_REPLAY_EXHAUSTED;
            end
          end
          update_done = old_row.last && new_row.outstanding == '0;
          underflow   = update_valid && old_row.outstanding == '0;
        end
      end
      default: begin
        new_row.outstanding = old_row.outstanding - 1'b1;
        update_free = 1'b1;
        if (update_end.status != STATUS_SUCCESS && old_row.status == STATUS_SUCCESS) begin
          new_row.status = update_end.status;
        end
        update_done = old_row.last && new_row.outstanding == '0;
        underflow   = update_valid && old_row.outstanding == '0;
      end
    endcase
  end

  // results leave from registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_done <= 1'b0;
      last_arm <= 1'b0;
      last_free <= 1'b0;
      last_again <= 1'b0;
    end else begin
      last_done <= update_valid && update_done;
      last_arm <= update_valid && update_kind == EVENT_STATUS;
      last_free <= update_valid && update_free;
      last_again <= update_valid && update_kind == EVENT_DONE && update_again;
    end
  end

  always_ff @(posedge clk) begin
    last_rid <= update_rid;
    last_row <= new_row;
    unique case (update_kind)
      EVENT_DONE: last_tag <= update_done_tag;
      EVENT_END: last_tag <= update_end.tag;
      default: last_tag <= update_tag;
    endcase
  end

  assign replay_valid = last_again;
  assign replay = '{tag: last_tag, rid: last_rid};

  vgd_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(FIFO_DEPTH)
  ) u_tag_free (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(last_free),
      .push_ready(push_ready[2]),
      .push_data(last_tag),
      .pop_valid(tag_free_valid),
      .pop_ready(tag_free_ready),
      .pop_data(tag_free),
      .count(tag_free_count)
  );

  vgd_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fence_arm (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(last_arm),
      .push_ready(push_ready[0]),
      .push_data(last_tag),
      .pop_valid(fence_arm_valid),
      .pop_ready(fence_arm_ready),
      .pop_data(fence_arm),
      .count(fence_arm_count)
  );

  vgd_fifo #(
      .WIDTH(RID_W + $bits(row_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_finish (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(last_done),
      .push_ready(push_ready[1]),
      .push_data({last_rid, last_row}),
      .pop_valid(finish_valid),
      .pop_ready(finish_ready),
      .pop_data({finish_rid, finish_row}),
      .count(finish_count)
  );

  assign finish_ring = finish_row.ring;
  assign finish_cpl_tag = finish_row.cpl_tag;
  assign finish_cpl_va = finish_row.cpl_va;
  assign finish_pasid = finish_row.pasid;
  assign finish_irq = finish_row.irq;
  assign finish_status = finish_row.status;
  assign finish_detail = finish_row.detail;
  assign finish_nvme_status = finish_row.nvme_status;
  assign finish_drop = finish_row.drop;

  // space keeps both fifos from overflowing
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{push_ready, finish_row.outstanding, finish_row.replays, finish_row.last,
                         update_open.rid, update_open.cpl_va[3:0], update_cut.rid, update_end.rid};
  /* verilator lint_on UNUSEDSIGNAL */

  assign busy = update_valid || last_done || last_arm || last_free || last_again ||
      fence_arm_count != '0 || finish_count != '0 || tag_free_count != '0;
endmodule
