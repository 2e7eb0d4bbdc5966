module vgd_split
  import vgd_pkg::*;
  import vgd_split_pkg::*;
(
    input logic clk,
    input logic rst_n,

    vgd_cfg_if.unit      cfg,
    vgd_stream_if.sink   request,
    vgd_xlate_if.client  xlate,
    vgd_stream_if.source unpin,
    vgd_stream_if.source sq_reserve,
    vgd_stream_if.source command,
    vgd_tag_if.writer    tag_write,
    vgd_stream_if.source cut,
    vgd_stream_if.sink   tag_free,
    vgd_stream_if.source page_req,
    vgd_stream_if.sink   page_rsp
);
  typedef enum logic [2:0] {
    ENGINE_IDLE,
    ENGINE_WAKE,
    ENGINE_READ,
    ENGINE_SIZE,
    ENGINE_COMMIT,
    ENGINE_ADVANCE,
    ENGINE_RESPONSE,
    ENGINE_REFUSE
  } engine_e;

  logic running;
  logic tags_ready;
  engine_e state;

  always_ff @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // request context and lookup tables, indexed by rid
  // writes land a cycle late without forwarding. a rid written here next reaches a read
  // through the run fifo or a new answer, both several cycles later
  logic context_write;
  logic [RID_W-1:0] context_write_rid;
  context_t context_write_data;
  logic context_read;
  logic [RID_W-1:0] context_read_rid;
  context_t context_data;

  logic lookup_write;
  logic [RID_W-1:0] lookup_write_rid;
  lookup_t lookup_write_data;
  logic lookup_read;
  logic [RID_W-1:0] lookup_read_rid;
  lookup_t lookup_data;

  vgd_split_table #(
      .DEPTH(NUM_RIDS),
      .WIDTH($bits(context_t))
  ) u_context (
      .clk(clk),
      .rst_n(rst_n),
      .write(context_write),
      .write_addr(context_write_rid),
      .write_data(context_write_data),
      .read(context_read),
      .read_addr(context_read_rid),
      .read_data(context_data)
  );

  vgd_split_table #(
      .DEPTH(NUM_RIDS),
      .WIDTH($bits(lookup_t))
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .write(lookup_write),
      .write_addr(lookup_write_rid),
      .write_data(lookup_write_data),
      .read(lookup_read),
      .read_addr(lookup_read_rid),
      .read_data(lookup_data)
  );

  // run queue of rids waiting for a translation slot
  logic run_push;
  logic [RID_W-1:0] run_push_rid;
  logic run_valid;
  logic [RID_W-1:0] run_rid;
  logic run_pop;
  // at most one entry per rid, so the run queue cannot overflow
  /* verilator lint_off UNUSEDSIGNAL */
  logic run_full;
  /* verilator lint_on UNUSEDSIGNAL */

  vgd_split_fifo #(
      .WIDTH(RID_W),
      .DEPTH(NUM_RIDS)
  ) u_run (
      .clk(clk),
      .rst_n(rst_n),
      .push(run_push),
      .push_data(run_push_rid),
      .out_valid(run_valid),
      .out_data(run_rid),
      .pop(run_pop),
      /* verilator lint_off PINCONNECTEMPTY */
      .pending(),
      /* verilator lint_on PINCONNECTEMPTY */
      .full(run_full)
  );

  // intake
  /* verilator lint_off UNUSEDSIGNAL */
  // the ring index travels to the completion engine on open, not through here
  request_t incoming;
  /* verilator lint_on UNUSEDSIGNAL */
  logic intake;
  logic [REMAIN_W-1:0] incoming_bytes;

  assign incoming = request.data;
  assign request.ready = running && tags_ready && state == ENGINE_IDLE;
  assign intake = request.valid && request.ready;
  assign incoming_bytes = (REMAIN_W'(incoming.nlb) + 1'b1) << cfg.drive[incoming.drive].lba_shift;

  // translation slots
  answer_t answer;
  logic answer_valid;
  logic answer_pop;
  // answer_room and slot_busy are read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic answer_room;
  logic [PRE_SLOTS-1:0] slot_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic engine_lookup;

  vgd_split_xlate u_xlate (
      .clk(clk),
      .rst_n(rst_n),
      .run_valid(run_valid),
      .run_rid(run_rid),
      .hold(engine_lookup),
      .run_pop(run_pop),
      .lookup_data(lookup_data),
      .xlate(xlate),
      .answer_valid(answer_valid),
      .answer(answer),
      .answer_pop(answer_pop),
      .slot_busy(slot_busy),
      .answer_room(answer_room)
  );

  // tags
  logic main_valid;
  logic main_pending;
  logic [TAG_W-1:0] main_tag;
  logic [GEN_W-1:0] main_generation;
  logic control_valid;
  logic [TAG_W-1:0] control_tag;
  logic [GEN_W-1:0] control_generation;
  logic take_main;
  logic take_control;
  logic control_freed;

  vgd_split_tags u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .ready(tags_ready),
      .free_valid(tag_free.valid),
      .free_ready(tag_free.ready),
      .free_tag(tag_free.data),
      .main_valid(main_valid),
      .main_pending(main_pending),
      .main_tag(main_tag),
      .main_generation(main_generation),
      .control_valid(control_valid),
      .control_tag(control_tag),
      .control_generation(control_generation),
      .take_main(take_main),
      .take_control(take_control),
      .control_freed(control_freed)
  );

  // page responses, at most one per page request the ATS engine holds
  logic response_valid;
  // read only by the checker, the ATS engine holds at most PRG_SLOTS requests
  /* verilator lint_off UNUSEDSIGNAL */
  logic response_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic response_pop;
  page_rsp_t response;

  assign page_rsp.ready = running;

  vgd_fifo #(
      .WIDTH($bits(page_rsp_t)),
      .DEPTH(PRG_SLOTS)
  ) u_responses (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(page_rsp.valid && page_rsp.ready),
      .push_ready(response_room),
      .push_data(page_rsp.data),
      .pop_valid(response_valid),
      .pop_ready(response_pop),
      .pop_data(response),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // wait lists
  logic [RID_W-1:0] event_rid;
  logic push_list;
  logic [LIST_W-1:0] push_list_index;
  logic wake_any;
  logic [LIST_W-1:0] wake_list;
  logic [RID_W-1:0] wake_rid;
  logic take_wake;
  logic [LIST_W-1:0] active_list;
  logic [RID_W-1:0] active_rid;
  logic commit;
  logic [TAG_W-1:0] chosen_tag;
  logic page_req_valid;

  vgd_split_lists u_lists (
      .clk(clk),
      .rst_n(rst_n),
      .push(push_list),
      .push_list(push_list_index),
      .push_entry(event_rid),
      .wake_any(wake_any),
      .wake_list(wake_list),
      .wake_entry(wake_rid),
      .take(take_wake),
      .active_list(active_list),
      .active_entry(active_rid),
      .freed(tag_free.valid && tag_free.ready),
      .freed_tag(tag_free.data),
      .assign_tag(commit),
      .assigned_tag(chosen_tag),
      .assigned_drive(context_data.drive),
      .control_freed(control_freed),
      .tags_coming(main_valid || main_pending),
      .page_room(!page_req_valid)
  );

  // engine, one event at a time
  // the context row read for an answer stays on the memory output until the next read,
  // which only happens back in idle, so commit uses it directly
  /* verilator lint_off UNUSEDSIGNAL */
  // the slot id is done with once the answer leaves the queue
  answer_t event_answer;
  /* verilator lint_on UNUSEDSIGNAL */
  logic event_success;
  logic refuse_checked;
  logic prefer_wake;
  logic take_answer;
  logic take_response;
  logic [CMD_LEN_W-1:0] cut_bytes;
  logic [CMD_LEN_W-1:0] blocks;
  logic cut_last;
  logic cut_low;

  logic cut_room;
  logic command_room;
  logic unpin_room;
  logic cut_push;
  cut_t cut_data;
  logic command_push;
  command_t command_data;
  logic unpin_push;

  // page responses first, then answers and wakes in turn
  assign take_response = state == ENGINE_IDLE && response_valid;
  assign take_answer = state == ENGINE_IDLE && !response_valid && answer_valid
      && (!prefer_wake || !wake_any);
  assign take_wake = state == ENGINE_IDLE && !response_valid && wake_any && !take_answer;
  assign response_pop = take_response;
  assign answer_pop = take_answer;
  assign context_read = take_answer;
  assign context_read_rid = answer.rid;

  // the engine borrows the lookup read port for page responses and page-request wakes
  assign engine_lookup = take_response || (take_wake && wake_list == LIST_W'(LIST_PAGE));
  assign lookup_read = run_pop || engine_lookup;
  assign lookup_read_rid = !engine_lookup ? run_rid
      : take_response ? response.waiter[RID_W-1:0] : wake_rid;

  logic [63:0] advance_va;
  logic [63:0] advance_slba;
  logic [REMAIN_W-1:0] advance_remaining;

  // the sums for the next row are taken while the commit waits and written in the cycle after
  // it, which keeps the adders off the grant path
  vgd_split_cutter u_cutter (
      .clk(clk),
      .limit_stage(state == ENGINE_READ),
      .size_stage(state == ENGINE_SIZE),
      .sum_stage(state == ENGINE_COMMIT),
      .page_size(event_answer.page_size),
      .va(context_data.va),
      .slba(context_data.slba),
      .remaining(context_data.remaining),
      .mdts(cfg.drive[context_data.drive].mdts),
      .lba_shift(cfg.drive[context_data.drive].lba_shift),
      .cut_bytes(cut_bytes),
      .blocks(blocks),
      .cut_last(cut_last),
      .cut_low(cut_low),
      .next_va(advance_va),
      .next_slba(advance_slba),
      .next_remaining(advance_remaining)
  );

  // commit decision
  logic tag_available;
  logic use_control;
  logic outputs_room;
  logic commit_try;
  logic [GEN_W-1:0] chosen_generation;

  assign use_control = cut_low && control_valid;
  assign tag_available = use_control || main_valid;
  assign outputs_room = cut_room && command_room && unpin_room;
  assign commit_try = state == ENGINE_COMMIT && outputs_room && tag_available;
  assign sq_reserve.valid = commit_try;
  assign sq_reserve.data = context_data.drive;
  assign commit = commit_try && sq_reserve.ready;
  assign take_control = commit && use_control;
  assign take_main = commit && !use_control;
  assign chosen_tag = use_control ? control_tag : main_tag;
  assign chosen_generation = use_control ? control_generation : main_generation;

  // the engine owns the table writes except on intake, which only runs while it is idle
  logic answer_clean;

  assign answer_clean = event_answer.result == XLATE_HIT || event_answer.result == XLATE_NOPIN;

  always_comb begin
    context_write = intake;
    context_write_rid = incoming.rid;
    context_write_data.opcode = incoming.opcode;
    context_write_data.drive = incoming.drive;
    context_write_data.nsid = incoming.nsid;
    context_write_data.pasid = incoming.pasid;
    context_write_data.va = incoming.dst_va;
    context_write_data.slba = incoming.slba;
    context_write_data.remaining = incoming_bytes;

    lookup_write = intake;
    lookup_write_rid = incoming.rid;
    lookup_write_data.pasid = incoming.pasid;
    lookup_write_data.vpn = incoming.cpl_va[63:PAGE_SHIFT];
    lookup_write_data.checked = 1'b0;
    lookup_write_data.fresh = 1'b0;

    run_push = intake;
    run_push_rid = incoming.rid;

    push_list = 1'b0;
    push_list_index = '0;

    cut_push = 1'b0;
    cut_data = '{rid: event_rid, command: 1'b0, last: 1'b1, halt: 1'b0, status: STATUS_SUCCESS};
    command_push = 1'b0;
    unpin_push = 1'b0;

    unique case (state)
      ENGINE_WAKE: begin
        run_push = active_list != LIST_W'(LIST_PAGE);
        run_push_rid = active_rid;
      end
      ENGINE_READ: begin
        // a usable answer rewrites the row as it stands, which ends a fresh lookup
        if (answer_clean) begin
          lookup_write = 1'b1;
          lookup_write_rid = event_rid;
          lookup_write_data.pasid = context_data.pasid;
          lookup_write_data.vpn = context_data.va[63:PAGE_SHIFT];
          lookup_write_data.checked = 1'b1;
        end
        if (event_answer.result == XLATE_NOT_PRESENT) begin
          push_list = 1'b1;
          push_list_index = LIST_W'(LIST_PAGE);
        end else if (event_answer.result == XLATE_FAULT) begin
          cut_push = cut_room;
          cut_data.halt = event_answer.precheck;
          cut_data.status = event_answer.precheck ? STATUS_SUCCESS : STATUS_TRANSLATION_FAULT;
        end else if (event_answer.precheck) begin
          run_push = 1'b1;
          run_push_rid = event_rid;
        end else if (event_answer.result == XLATE_NOPIN) begin
          push_list = 1'b1;
          push_list_index = LIST_W'(LIST_NOPIN);
        end
      end
      ENGINE_COMMIT: begin
        if (commit) begin
          cut_push = 1'b1;
          cut_data.command = 1'b1;
          cut_data.last = cut_last;
          command_push = 1'b1;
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
        context_write = 1'b1;
        context_write_rid = event_rid;
        context_write_data = context_data;
        context_write_data.va = advance_va;
        context_write_data.slba = advance_slba;
        context_write_data.remaining = advance_remaining;
        lookup_write = 1'b1;
        lookup_write_rid = event_rid;
        lookup_write_data.pasid = context_data.pasid;
        lookup_write_data.vpn = advance_va[63:PAGE_SHIFT];
        lookup_write_data.checked = 1'b1;
        run_push = 1'b1;
        run_push_rid = event_rid;
      end
      ENGINE_RESPONSE: begin
        if (event_success) begin
          lookup_write = 1'b1;
          lookup_write_rid = event_rid;
          lookup_write_data = lookup_data;
          lookup_write_data.fresh = 1'b1;
          run_push = 1'b1;
          run_push_rid = event_rid;
        end
      end
      ENGINE_REFUSE: begin
        cut_push = cut_room;
        cut_data.halt = !refuse_checked;
        cut_data.status = refuse_checked ? STATUS_TRANSLATION_FAULT : STATUS_SUCCESS;
      end
      default: ;
    endcase
  end

  always_comb begin
    command_data.tag = chosen_tag;
    command_data.generation = chosen_generation;
    command_data.drive = context_data.drive;
    command_data.opcode = context_data.opcode;
    command_data.nsid = context_data.nsid;
    command_data.slba = context_data.slba;
    command_data.nlb = NLB_W'(blocks - 1'b1);
    command_data.offset = context_data.va[WINDOW_SHIFT-1:0];
    command_data.length = cut_bytes;
  end

  // tag write, registered
  // it leaves in the cycle the command can first leave the command fifo, and sub holds a
  // command for two cycles before its queue write, so the tag is known before a drive sees it
  always_ff @(posedge clk) begin
    if (!rst_n) tag_write.valid <= 1'b0;
    else tag_write.valid <= commit;
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      tag_write.data.tag <= chosen_tag;
      tag_write.data.entry.rid <= event_rid;
      tag_write.data.entry.drive <= context_data.drive;
      tag_write.data.entry.opcode <= context_data.opcode;
      tag_write.data.entry.va <= context_data.va;
      tag_write.data.entry.length <= cut_bytes;
      tag_write.data.entry.pasid <= context_data.pasid;
      tag_write.data.entry.page_size <= event_answer.page_size;
      tag_write.data.entry.generation <= chosen_generation;
      tag_write.data.entry.slot <= event_answer.slot;
      tag_write.data.entry.pinned <= 1'b1;
    end
  end

  // page request of the rid just woken from the page list
  always_ff @(posedge clk) begin
    if (!rst_n) page_req_valid <= 1'b0;
    else if (state == ENGINE_WAKE && active_list == LIST_W'(LIST_PAGE)) page_req_valid <= 1'b1;
    else if (page_req.ready) page_req_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (state == ENGINE_WAKE && active_list == LIST_W'(LIST_PAGE)) begin
      page_req.data.waiter <= {1'b0, active_rid};
      page_req.data.pasid <= lookup_data.pasid;
      page_req.data.vpn <= lookup_data.vpn;
      page_req.data.write <= 1'b1;
    end
  end

  assign page_req.valid = page_req_valid;

  // engine sequencing
  logic read_done;

  assign read_done = event_answer.result != XLATE_FAULT || cut_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ENGINE_IDLE;
      prefer_wake <= 1'b0;
    end else begin
      unique case (state)
        ENGINE_IDLE: begin
          if (take_response) begin
            state <= ENGINE_RESPONSE;
          end else if (take_answer) begin
            state <= ENGINE_READ;
            prefer_wake <= 1'b1;
          end else if (take_wake) begin
            state <= ENGINE_WAKE;
            prefer_wake <= 1'b0;
          end
        end
        ENGINE_WAKE: state <= ENGINE_IDLE;
        ENGINE_READ: begin
          if (!event_answer.precheck && event_answer.result == XLATE_HIT) state <= ENGINE_SIZE;
          else if (read_done) state <= ENGINE_IDLE;
        end
        ENGINE_SIZE: state <= ENGINE_COMMIT;
        ENGINE_COMMIT: begin
          if (commit) state <= cut_last ? ENGINE_IDLE : ENGINE_ADVANCE;
          else if (unpin_push) state <= ENGINE_IDLE;
        end
        ENGINE_ADVANCE: state <= ENGINE_IDLE;
        ENGINE_RESPONSE: state <= event_success ? ENGINE_IDLE : ENGINE_REFUSE;
        ENGINE_REFUSE: begin
          if (cut_room) state <= ENGINE_IDLE;
        end
        default: state <= ENGINE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take_answer) begin
      event_answer <= answer;
      event_rid <= answer.rid;
    end
    if (take_response) event_rid <= response.waiter[RID_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_success  <= 1'b0;
      refuse_checked <= 1'b0;
    end else begin
      if (take_response) event_success <= response.success;
      if (state == ENGINE_RESPONSE) refuse_checked <= lookup_data.checked;
    end
  end

  // outputs
  vgd_fifo #(
      .WIDTH($bits(cut_t)),
      .DEPTH(2)
  ) u_cut (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(cut_push),
      .push_ready(cut_room),
      .push_data(cut_data),
      .pop_valid(cut.valid),
      .pop_ready(cut.ready),
      .pop_data(cut.data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  vgd_fifo #(
      .WIDTH($bits(command_t)),
      .DEPTH(2)
  ) u_command (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(command_push),
      .push_ready(command_room),
      .push_data(command_data),
      .pop_valid(command.valid),
      .pop_ready(command.ready),
      .pop_data(command.data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  vgd_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(2)
  ) u_unpin (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(unpin_push),
      .push_ready(unpin_room),
      .push_data(event_answer.slot),
      .pop_valid(unpin.valid),
      .pop_ready(unpin.ready),
      .pop_data(unpin.data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );
endmodule
