module vgd_split_actions
  import vgd_pkg::*;
  import vgd_split_pkg::*;
(
    input engine_e state,

    input logic                    intake,
    // the ring index travels to the completion engine on open, not through here
    /* verilator lint_off UNUSEDSIGNAL */
    input request_t                incoming,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [REMAIN_W-1:0] incoming_bytes,

    // rows read for the event
    input context_t context_data,
    input lookup_t  lookup_data,
    input logic     lookup_read_only,
    // the engine renews the generation itself
    /* verilator lint_off UNUSEDSIGNAL */
    input range_t   range_data,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic    [   ENTRY_W-1:0] event_entry,
    input logic    [     RID_W-1:0] event_rid,
    // the slot id is done with once the answer leaves the queue
    /* verilator lint_off UNUSEDSIGNAL */
    input answer_t                  event_answer,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    [          63:0] event_va,
    input logic                     event_contained,
    input logic                     lookup_contained,
    input logic                     event_success,
    input logic    [    LIST_W-1:0] active_list,
    input logic    [   ENTRY_W-1:0] active_entry,

    input logic                 commit,
    input logic                 commit_try,
    input logic                 outputs_room,
    input logic                 tag_available,
    input logic                 main_pending,
    input logic [    TAG_W-1:0] chosen_tag,
    input logic [    GEN_W-1:0] chosen_generation,
    input logic [CMD_LEN_W-1:0] cut_bytes,
    input logic [CMD_LEN_W-1:0] blocks,
    input logic [CMD_LEN_W-1:0] replay_blocks,
    input logic                 cut_last,
    input logic [         63:0] advance_va,
    input logic [         63:0] advance_slba,
    input logic [ REMAIN_W-1:0] advance_remaining,
    input logic                 cut_block_end,
    input logic [ REMAIN_W-1:0] advance_block,
    input logic                 drive_sgl,
    input logic [          3:0] lba_shift,

    // walks
    input logic                    slot_available,
    input logic [  SGL_SLOT_W-1:0] chosen_slot,
    input logic                    event_ready,
    input logic                    elem_valid,
    // the element names its slot, which is the event's own
    /* verilator lint_off UNUSEDSIGNAL */
    input sgl_elem_t               elem,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [            63:0] row_slba,
    input logic [    REMAIN_W-1:0] row_remaining,

    input logic [7:0] finish_status,
    input logic       finish_halt,
    input logic       finish_unpin,
    input logic       finish_walk,
    input logic [SGL_SLOT_W-1:0] finish_slot,
    input logic [7:0] finish_detail,
    input logic       finish_room,

    output logic                 context_write,
    output logic     [RID_W-1:0] context_write_rid,
    output context_t             context_write_data,

    output logic                  lookup_write,
    output logic    [ENTRY_W-1:0] lookup_write_entry,
    output lookup_t               lookup_write_data,
    output logic                  lookup_write_read_only,

    output logic               range_write,
    output logic   [TAG_W-1:0] range_write_tag,
    output range_t             range_write_data,

    output logic               run_push,
    output logic [ENTRY_W-1:0] run_push_entry,

    output logic              push_list,
    output logic [LIST_W-1:0] push_list_index,

    output logic       finish,
    output logic [7:0] finish_status_next,
    output logic       finish_halt_next,
    output logic       finish_unpin_next,
    output logic       finish_walk_next,
    output logic [SGL_SLOT_W-1:0] finish_slot_next,
    output logic [7:0] finish_detail_next,

    output logic    jump,
    output engine_e jump_state,

    output logic                  walk_start,
    output sgl_start_t            walk_start_data,
    output logic                  walk_segment,
    output sgl_segment_t          walk_segment_data,
    output logic                  walk_take,
    output logic                  walk_resume,
    output logic                  walk_finish,
    output logic [SGL_SLOT_W-1:0] walk_finish_slot,
    output logic                  walk_park,
    output logic                  row_load,
    output logic [          63:0] row_load_slba,
    output logic [  REMAIN_W-1:0] row_load_remaining,

    output logic        cut_push,
    output cut_t        cut_data,
    output logic        command_push,
    output command_t    command_data,
    output logic        unpin_push,
    output logic        replay_end_push,
    output replay_end_t replay_end_data
);
  logic event_replay;
  logic [TAG_W-1:0] event_tag;
  logic event_write;
  logic answer_clean;
  logic answer_pinned;
  logic event_sgl;
  logic answer_walk;
  logic lookup_walk;
  lookup_t checked_row;
  lookup_t walk_lookup_row;
  context_t walk_context_row;

  assign event_replay = event_entry[ENTRY_W-1];
  assign event_tag = event_entry[TAG_W-1:0];

  // a WRITE command only reads its data pages, the completion address is still written
  assign event_write = context_data.opcode == OPCODE_WRITE;

  // replays keep the range of their command and never see the list
  assign event_sgl = context_data.sgl && !event_replay;
  assign answer_walk = event_sgl && !event_answer.precheck;
  assign lookup_walk = lookup_data.sgl && lookup_data.checked && !event_replay;

  assign checked_row = '{pasid: context_data.pasid, vpn: event_va[63:PAGE_SHIFT], checked: 1'b1, fresh: 1'b0,
                         drive: context_data.drive, rid: event_rid, sgl: event_sgl, kind: PAGE_DATA,
                         walk_slot: context_data.walk_slot};
  assign answer_clean = event_answer.result == XLATE_HIT || event_answer.result == XLATE_NOPIN;
  assign answer_pinned = !event_answer.precheck && !event_answer.segment && event_answer.result == XLATE_HIT;

  // rows of a walk held by the engine: the element's page and the position in the transfer
  always_comb begin
    walk_lookup_row = checked_row;
    walk_lookup_row.vpn = elem.addr[63:PAGE_SHIFT];
    walk_lookup_row.sgl = 1'b1;
    walk_context_row = context_data;
    walk_context_row.slba = row_slba;
    walk_context_row.remaining = row_remaining;
    walk_context_row.block = '0;
  end

  always_comb begin
    context_write = intake;
    context_write_rid = incoming.rid;
    context_write_data = '{opcode: incoming.opcode, drive: incoming.drive, nsid: incoming.nsid, pasid: incoming.pasid,
                           va: incoming.dst_va, slba: incoming.slba, remaining: incoming_bytes, sgl: incoming.sgl,
                           walk_slot: '0, block: REMAIN_W'(incoming.sgl_bytes)};

    lookup_write = intake;
    lookup_write_entry = {1'b0, incoming.rid};
    lookup_write_data = '{pasid: incoming.pasid, vpn: incoming.cpl_va[63:PAGE_SHIFT], checked: 1'b0, fresh: 1'b0,
                          drive: incoming.drive, rid: incoming.rid, sgl: incoming.sgl, kind: PAGE_DATA,
                          walk_slot: '0};
    lookup_write_read_only = incoming.opcode == OPCODE_WRITE;

    range_write = 1'b0;
    range_write_tag = chosen_tag;
    range_write_data = '{va: context_data.va, length: cut_bytes, slba: context_data.slba,
                         generation: chosen_generation};

    run_push = intake;
    run_push_entry = {1'b0, incoming.rid};

    push_list = 1'b0;
    push_list_index = '0;

    finish = 1'b0;
    finish_status_next = STATUS_DRIVE_CONTAINED;
    finish_halt_next = 1'b0;
    finish_unpin_next = 1'b0;
    finish_walk_next = 1'b0;
    finish_slot_next = context_data.walk_slot;
    finish_detail_next = DETAIL_NONE;

    jump = 1'b0;
    jump_state = ENGINE_IDLE;

    walk_start = 1'b0;
    walk_start_data = '{slot: chosen_slot, drive: context_data.drive, pasid: context_data.pasid,
                        length: REQ_BYTES_W'(context_data.remaining), lba_shift: lba_shift, write: event_write};
    walk_segment = 1'b0;
    walk_segment_data = '{slot: context_data.walk_slot, va: context_data.va,
                          bytes: context_data.block[SGL_SEG_BYTES_W-1:0], last: context_data.block[SGL_SEG_BYTES_W]};
    walk_take = 1'b0;
    walk_resume = 1'b0;
    walk_finish = 1'b0;
    walk_finish_slot = context_data.walk_slot;
    walk_park = 1'b0;
    row_load = 1'b0;
    row_load_slba = context_data.slba;
    row_load_remaining = context_data.remaining;

    cut_push = 1'b0;
    cut_data = '{rid: event_rid, command: 1'b0, last: 1'b1, halt: finish_halt, status: finish_status,
                 detail: finish_detail};
    command_push = 1'b0;
    unpin_push = 1'b0;
    replay_end_push = 1'b0;
    replay_end_data = '{tag: event_tag, rid: event_rid, status: finish_status};

    unique case (state)
      ENGINE_WAKE: begin
        run_push = active_list != LIST_W'(LIST_PAGE) && active_list != LIST_W'(LIST_SGL);
        run_push_entry = active_entry;
      end
      ENGINE_PAGE: begin
        finish = lookup_contained;
        finish_walk_next = lookup_walk;
        finish_slot_next = lookup_data.walk_slot;
      end
      ENGINE_ENTER: begin
        if (event_contained) begin
          finish = 1'b1;
        end else begin
          lookup_write = 1'b1;
          lookup_write_entry = event_entry;
          lookup_write_data = checked_row;
          lookup_write_read_only = event_write;
          run_push = 1'b1;
          run_push_entry = event_entry;
        end
      end
      ENGINE_READ: begin
        // a usable answer rewrites the row as it stands, which ends a fresh lookup
        if (answer_clean) begin
          lookup_write = 1'b1;
          lookup_write_entry = event_entry;
          lookup_write_data = checked_row;
          lookup_write_read_only = event_write;
        end
        finish_walk_next = answer_walk;
        if (event_contained) begin
          finish = 1'b1;
          finish_unpin_next = answer_pinned;
        end else if (event_answer.result == XLATE_FAULT) begin
          finish = 1'b1;
          finish_status_next = event_answer.precheck ? STATUS_SUCCESS : STATUS_TRANSLATION_FAULT;
          finish_halt_next = event_answer.precheck;
        end else if (event_answer.result == XLATE_NOT_PRESENT) begin
          push_list = 1'b1;
          push_list_index = LIST_W'(LIST_PAGE);
        end else if (event_answer.precheck && event_sgl) begin
          jump = 1'b1;
          jump_state = ENGINE_SLOT;
        end else if (event_answer.precheck) begin
          run_push = 1'b1;
          run_push_entry = event_entry;
        end else if (event_answer.segment) begin
          walk_segment = 1'b1;
          row_load = 1'b1;
          jump = 1'b1;
          jump_state = ENGINE_TAKE;
        end else if (event_answer.result == XLATE_NOPIN) begin
          push_list = 1'b1;
          push_list_index = LIST_W'(LIST_NOPIN);
        end
      end
      ENGINE_SLOT: begin
        if (event_contained) begin
          finish = 1'b1;
        end else if (slot_available) begin
          walk_start = 1'b1;
          context_write = 1'b1;
          context_write_rid = event_rid;
          context_write_data = context_data;
          context_write_data.walk_slot = chosen_slot;
          lookup_write = 1'b1;
          lookup_write_entry = event_entry;
          lookup_write_data = checked_row;
          lookup_write_data.kind = PAGE_SEGMENT;
          lookup_write_data.walk_slot = chosen_slot;
          lookup_write_read_only = event_write;
          run_push = 1'b1;
          run_push_entry = event_entry;
        end else begin
          push_list = 1'b1;
          push_list_index = LIST_W'(LIST_SGL);
        end
      end
      ENGINE_COMMIT: begin
        if (event_contained) begin
          finish = 1'b1;
          finish_unpin_next = 1'b1;
          finish_walk_next = event_sgl;
        end else if (commit) begin
          cut_push = !event_replay;
          cut_data = '{rid: event_rid, command: 1'b1, last: cut_last, halt: 1'b0, status: STATUS_SUCCESS,
                       detail: DETAIL_NONE};
          command_push = 1'b1;
          range_write = 1'b1;
          walk_finish = event_sgl && cut_last;
          if (event_replay) range_write_data = '{va: range_data.va, length: range_data.length,
                                                 slba: range_data.slba, generation: chosen_generation};
        end else if (outputs_room && !tag_available && !main_pending) begin
          unpin_push = 1'b1;
          push_list = 1'b1;
          push_list_index = LIST_W'(LIST_TAG);
        end else if (commit_try) begin
          unpin_push = 1'b1;
          push_list = 1'b1;
          push_list_index = LIST_W'(context_data.drive);
        end
      end
      ENGINE_ADVANCE: begin
        if (event_sgl && cut_block_end) begin
          // the Data Block is used up, so the next element is taken before any lookup
          row_load = 1'b1;
          row_load_slba = advance_slba;
          row_load_remaining = advance_remaining;
          jump = 1'b1;
          jump_state = ENGINE_TAKE;
        end else begin
          context_write = 1'b1;
          context_write_rid = event_rid;
          context_write_data = context_data;
          context_write_data.va = advance_va;
          context_write_data.slba = advance_slba;
          context_write_data.remaining = advance_remaining;
          context_write_data.block = advance_block;
          lookup_write = 1'b1;
          lookup_write_entry = event_entry;
          lookup_write_data = checked_row;
          lookup_write_data.vpn = advance_va[63:PAGE_SHIFT];
          lookup_write_read_only = event_write;
          run_push = 1'b1;
          run_push_entry = event_entry;
        end
      end
      ENGINE_TAKE: begin
        finish_walk_next = 1'b1;
        if (event_contained) begin
          finish = 1'b1;
        end else if (event_ready) begin
          walk_take = 1'b1;
          jump = 1'b1;
          jump_state = ENGINE_WAIT;
        end else begin
          walk_park = 1'b1;
          context_write = 1'b1;
          context_write_rid = event_rid;
          context_write_data = walk_context_row;
        end
      end
      ENGINE_ELEMENT: begin
        finish_walk_next = 1'b1;
        if (elem_valid) begin
          unique case (elem.kind)
            SGL_ELEM_DATA, SGL_ELEM_SEGMENT: begin
              context_write = 1'b1;
              context_write_rid = event_rid;
              context_write_data = walk_context_row;
              context_write_data.va = elem.addr;
              context_write_data.block = elem.kind == SGL_ELEM_DATA ? REMAIN_W'(elem.length)
                  : REMAIN_W'({elem.last, elem.length[SGL_SEG_BYTES_W-1:0]});
              lookup_write = 1'b1;
              lookup_write_entry = event_entry;
              lookup_write_data = walk_lookup_row;
              lookup_write_data.kind = elem.kind == SGL_ELEM_DATA ? PAGE_DATA : PAGE_SEGMENT;
              lookup_write_read_only = event_write;
              run_push = 1'b1;
              run_push_entry = event_entry;
            end
            SGL_ELEM_BUCKET: begin
              jump = 1'b1;
              jump_state = ENGINE_BUCKET;
            end
            SGL_ELEM_NOT_PRESENT: begin
              context_write = 1'b1;
              context_write_rid = event_rid;
              context_write_data = walk_context_row;
              lookup_write = 1'b1;
              lookup_write_entry = event_entry;
              lookup_write_data = walk_lookup_row;
              lookup_write_data.kind = PAGE_WALKER;
              lookup_write_read_only = event_write;
              push_list = 1'b1;
              push_list_index = LIST_W'(LIST_PAGE);
            end
            default: begin
              finish = 1'b1;
              finish_status_next = elem.status;
              finish_detail_next = elem.detail;
            end
          endcase
        end
      end
      ENGINE_CARRY: begin
        // the walk ends on a Bit Bucket with nothing left to cut
        finish_walk_next = 1'b1;
        if (row_remaining == '0) begin
          finish = 1'b1;
          finish_status_next = STATUS_SUCCESS;
        end else begin
          jump = 1'b1;
          jump_state = ENGINE_TAKE;
        end
      end
      ENGINE_LOAD: row_load = 1'b1;
      ENGINE_RESPONSE: begin
        finish_walk_next = lookup_walk;
        finish_slot_next = lookup_data.walk_slot;
        if (lookup_contained) begin
          finish = 1'b1;
        end else if (event_success && lookup_data.checked && lookup_data.kind == PAGE_WALKER) begin
          walk_resume = 1'b1;
          jump = 1'b1;
          jump_state = ENGINE_PICK;
        end else if (event_success) begin
          lookup_write = 1'b1;
          lookup_write_entry = event_entry;
          lookup_write_data = lookup_data;
          lookup_write_data.fresh = 1'b1;
          lookup_write_read_only = lookup_read_only;
          run_push = 1'b1;
          run_push_entry = event_entry;
        end else begin
          finish = 1'b1;
          finish_status_next = !event_replay && !lookup_data.checked ? STATUS_SUCCESS
              : STATUS_TRANSLATION_FAULT;
          finish_halt_next = !event_replay && !lookup_data.checked;
        end
      end
      ENGINE_FINISH: begin
        if (finish_room) begin
          cut_push = !event_replay;
          replay_end_push = event_replay;
          unpin_push = finish_unpin;
          walk_finish = finish_walk;
          walk_finish_slot = finish_slot;
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    command_data.sgl = drive_sgl;
    command_data.tag = chosen_tag;
    command_data.generation = chosen_generation;
    command_data.drive = context_data.drive;
    command_data.opcode = context_data.opcode;
    command_data.nsid = context_data.nsid;
    command_data.slba = event_replay ? range_data.slba : context_data.slba;
    command_data.nlb = NLB_W'((event_replay ? replay_blocks : blocks) - 1'b1);
    command_data.offset = event_va[WINDOW_SHIFT-1:0];
    command_data.length = event_replay ? range_data.length : cut_bytes;
  end
endmodule
