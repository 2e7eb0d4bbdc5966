module vgd_split
  import vgd_pkg::*;
  import vgd_split_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    vgd_cfg_if.split      cfg,
    vgd_stream_if.sink    request,
    vgd_xlate_if.client   xlate,
    vgd_stream_if.source  unpin,
    vgd_stream_if.source  sq_reserve,
    vgd_stream_if.source  command,
    vgd_tag_if.writer     tag_write,
    vgd_stream_if.source  cut,
    vgd_stream_if.sink    tag_free,
    vgd_stream_if.source  page_req,
    vgd_stream_if.sink    page_rsp,
    vgd_stream_if.sink    replay,
    vgd_stream_if.source  replay_end,
    vgd_contain_if.intake contain,
    vgd_sgl_if.splitter   walk,

    output logic idle
);
  logic unit_rst_n;
  logic running;

  vgd_reset_reg u_reset (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n),
      .running(running)
  );

  logic tags_ready;
  engine_e state;

  // request context by rid, lookup rows by entry, and the range of every tag
  // writes land a cycle late without forwarding. an entry written here next reaches a read
  // through the run fifo, a wait list or a new answer, all several cycles later
  logic context_write;
  logic [RID_W-1:0] context_write_rid;
  context_t context_write_data;
  logic context_read;
  logic [RID_W-1:0] context_read_rid;
  context_t context_data;

  logic lookup_write;
  logic [ENTRY_W-1:0] lookup_write_entry;
  lookup_t lookup_write_data;
  logic lookup_write_read_only;
  logic lookup_read;
  logic [ENTRY_W-1:0] lookup_read_entry;
  lookup_t lookup_data;
  logic lookup_read_only;

  logic range_write;
  logic [TAG_W-1:0] range_write_tag;
  range_t range_write_data;
  logic range_read;
  logic [TAG_W-1:0] range_read_tag;
  range_t range_data;

  vgd_split_store #(
      .WRITE_PATH(WRITE_PATH)
  ) u_store (
      .clk(clk),
      .rst_n(unit_rst_n),
      .context_write(context_write),
      .context_write_rid(context_write_rid),
      .context_write_data(context_write_data),
      .context_read(context_read),
      .context_read_rid(context_read_rid),
      .context_data(context_data),
      .lookup_write(lookup_write),
      .lookup_write_entry(lookup_write_entry),
      .lookup_write_data(lookup_write_data),
      .lookup_write_read_only(lookup_write_read_only),
      .lookup_read(lookup_read),
      .lookup_read_entry(lookup_read_entry),
      .lookup_data(lookup_data),
      .lookup_read_only(lookup_read_only),
      .range_write(range_write),
      .range_write_tag(range_write_tag),
      .range_write_data(range_write_data),
      .range_read(range_read),
      .range_read_tag(range_read_tag),
      .range_data(range_data)
  );

  // run queue of entries waiting for a translation slot
  logic run_push;
  logic [ENTRY_W-1:0] run_push_entry;
  logic run_valid;
  logic [ENTRY_W-1:0] run_entry;
  logic run_pop;
  logic run_pending;
  // at most one place per entry, so the run queue cannot overflow
  /* verilator lint_off UNUSEDSIGNAL */
  logic run_full;
  /* verilator lint_on UNUSEDSIGNAL */

  vgd_split_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(NUM_ENTRIES)
  ) u_run (
      .clk(clk),
      .rst_n(unit_rst_n),
      .push(run_push),
      .push_data(run_push_entry),
      .out_valid(run_valid),
      .out_data(run_entry),
      .pop(run_pop),
      .pending(run_pending),
      .full(run_full)
  );

  // intake
  request_t incoming;
  logic intake;
  logic [REMAIN_W-1:0] incoming_bytes;

  assign incoming = request.data;
  assign request.ready = running && tags_ready && state == ENGINE_IDLE;
  assign intake = request.valid && request.ready;
  assign incoming_bytes = (REMAIN_W'(incoming.nlb) + 1'b1) << cfg.drive_lba_shift[incoming.drive];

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
      .rst_n(unit_rst_n),
      .run_valid(run_valid),
      .run_entry(run_entry),
      .hold(engine_lookup),
      .run_pop(run_pop),
      .lookup_data(lookup_data),
      .lookup_read_only(lookup_read_only),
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
  logic renew;
  logic [TAG_W-1:0] event_tag;
  logic [GEN_W-1:0] renewed_generation;

  vgd_split_tags u_tags (
      .clk(clk),
      .rst_n(unit_rst_n),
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
      .renew(renew),
      .renew_tag(event_tag),
      .renew_generation(renewed_generation),
      .control_freed(control_freed)
  );

  // wait lists and page requests
  logic walk_slot_freed;
  logic walk_slot_open;
  logic response_valid;
  logic response_pop;
  page_rsp_t response;
  logic page_wake;
  logic page_req_valid;
  // read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic response_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ENTRY_W-1:0] event_entry;
  logic push_list;
  logic [LIST_W-1:0] push_list_index;
  logic wake_any;
  logic [ENTRY_W-1:0] wake_entry;
  logic take_wake;
  logic [LIST_W-1:0] active_list;
  logic lists_waiting;
  logic [ENTRY_W-1:0] active_entry;
  logic commit;
  logic [TAG_W-1:0] chosen_tag;

  vgd_split_lists u_lists (
      .clk(clk),
      .rst_n(unit_rst_n),
      .push(push_list),
      .push_list(push_list_index),
      .push_entry(event_entry),
      .wake_any(wake_any),
      .wake_entry(wake_entry),
      .take(take_wake),
      .active_list(active_list),
      .active_entry(active_entry),
      .freed(tag_free.valid && tag_free.ready),
      .freed_tag(tag_free.data),
      .assign_tag(commit),
      .assigned_tag(chosen_tag),
      .assigned_drive(context_data.drive),
      .control_freed(control_freed),
      .tags_coming(main_valid || main_pending),
      .page_room(!page_req_valid),
      .contained(contain.contained),
      .walk_freed(walk_slot_freed),
      .walk_open(walk_slot_open),
      .waiting(lists_waiting)
  );

  // page requests and their responses

  vgd_split_pages u_pages (
      .clk(clk),
      .rst_n(unit_rst_n),
      .running(running),
      .load(page_wake),
      .load_waiter(event_entry),
      .load_pasid(lookup_data.pasid),
      .load_vpn(lookup_data.vpn),
      .load_write(!(lookup_data.checked && (lookup_read_only || lookup_data.kind != PAGE_DATA))),
      .load_walk(lookup_data.checked && lookup_data.kind != PAGE_DATA),
      .busy(page_req_valid),
      .response_valid(response_valid),
      .response(response),
      .response_pop(response_pop),
      .response_room(response_room),
      .page_req(page_req),
      .page_rsp(page_rsp)
  );

  // engine, one event at a time
  // the rows read for an event stay on the memory outputs until the next read, which only
  // happens back in idle, so later states use them directly
  answer_t event_answer;
  logic [RID_W-1:0] event_rid;
  logic event_replay;
  logic event_success;
  logic take_answer;
  logic take_response;
  logic take_replay;
  logic take_walk;
  logic [CMD_LEN_W-1:0] cut_bytes;
  logic [CMD_LEN_W-1:0] blocks;
  logic cut_last;
  logic cut_low;

  assign event_replay = event_entry[ENTRY_W-1];
  assign event_tag = event_entry[TAG_W-1:0];

  assign replay.ready = take_replay;
  assign response_pop = take_response;
  assign answer_pop = take_answer;

  // a parked walk and a woken slot-list entry read their context row from registered state
  logic walk_row_read;

  assign walk_row_read = state == ENGINE_PICK || (state == ENGINE_WAKE && active_list == LIST_W'(LIST_SGL));
  assign context_read = take_answer || take_replay || walk_row_read;
  assign context_read_rid = state == ENGINE_PICK ? event_rid : walk_row_read ? event_entry[RID_W-1:0]
      : take_replay ? replay.data.rid : answer.rid;
  assign range_read = take_answer || take_replay;
  assign range_read_tag = take_replay ? replay.data.tag : answer.entry[TAG_W-1:0];

  // the engine borrows the lookup read port for page responses and page-request wakes, a cycle
  // after it takes them, so the choice of the next event stays off the read address
  assign engine_lookup = state == ENGINE_ASK || (state == ENGINE_WAKE && active_list == LIST_W'(LIST_PAGE));
  assign lookup_read = run_pop || engine_lookup;
  assign lookup_read_entry = !engine_lookup ? run_entry : state == ENGINE_ASK ? event_entry : active_entry;

  // a replay keeps its range, so its length and blocks come from the range row
  logic [63:0] event_va;
  logic [GEN_W-1:0] chosen_generation;
  logic [CMD_LEN_W-1:0] replay_blocks;
  page_size_e replay_page;
  logic [3:0] event_lba_shift;

  assign event_va = event_replay ? range_data.va : context_data.va;
  assign event_lba_shift = cfg.drive_lba_shift[context_data.drive];
  assign renewed_generation = range_data.generation + 1'b1;

  logic [63:0] advance_va;
  logic [63:0] advance_slba;
  logic [REMAIN_W-1:0] advance_remaining;
  logic [REMAIN_W-1:0] advance_block;
  logic cut_block_end;

  // the sums for the next row are taken while the commit waits and written in the cycle after
  // it, which keeps the adders off the grant path
  vgd_split_cutter u_cutter (
      .clk(clk),
      .limit_stage(state == ENGINE_READ),
      .size_stage(state == ENGINE_SIZE),
      .sum_stage(state == ENGINE_COMMIT),
      .page_size(event_answer.page_size),
      .replay_offset(range_data.va[21:0]),
      .replay_length(range_data.length),
      .va(context_data.va),
      .slba(context_data.slba),
      .remaining(context_data.remaining),
      .sgl(context_data.sgl),
      .block(context_data.block),
      .mdts(cfg.drive_mdts[context_data.drive]),
      .lba_shift(event_lba_shift),
      .cut_bytes(cut_bytes),
      .blocks(blocks),
      .cut_last(cut_last),
      .cut_low(cut_low),
      .cut_block_end(cut_block_end),
      .next_va(advance_va),
      .next_slba(advance_slba),
      .next_remaining(advance_remaining),
      .next_block(advance_block),
      .replay_blocks(replay_blocks),
      .replay_page(replay_page)
  );

  // requests cancelled by a containment since their validation
  logic event_cancelled;

  vgd_split_cancel u_cancel (
      .clk(clk),
      .rst_n(unit_rst_n),
      .contained(contain.contained),
      .phase(contain.phase),
      .intake(intake),
      .intake_rid(incoming.rid),
      .intake_drive(incoming.drive),
      .intake_phase(incoming.contain_phase),
      .entry(take_answer ? answer.entry : take_replay ? {1'b1, replay.data.tag} : event_entry),
      .cancelled(event_cancelled)
  );

  // commit decision
  // a replay keeps its tag, and nothing of a contained drive or a cancelled request is committed
  logic cut_room;
  logic command_room;
  logic unpin_room;
  logic replay_end_room;
  logic tag_available;
  logic use_control;
  logic outputs_room;
  logic event_contained;
  logic lookup_contained;
  logic commit_try;

  assign event_contained = contain.contained[context_data.drive] || event_cancelled;
  assign lookup_contained = contain.contained[lookup_data.drive] || event_cancelled;
  assign use_control = cut_low && control_valid;
  assign tag_available = event_replay || use_control || main_valid;
  assign outputs_room = cut_room && command_room && unpin_room;
  assign commit_try = state == ENGINE_COMMIT && !event_contained && outputs_room && tag_available;
  assign sq_reserve.valid = commit_try;
  assign sq_reserve.data = context_data.drive;
  assign commit = commit_try && sq_reserve.ready;
  assign take_control = commit && !event_replay && use_control;
  assign take_main = commit && !event_replay && !use_control;
  assign renew = commit && event_replay;
  assign chosen_tag = event_replay ? event_tag : use_control ? control_tag : main_tag;
  assign chosen_generation = event_replay ? renewed_generation
      : use_control ? control_generation : main_generation;

  // outputs
  logic cut_push;
  cut_t cut_data;
  logic command_push;
  command_t command_data;
  logic unpin_push;
  logic replay_end_push;
  replay_end_t replay_end_data;

  // ending an entry: a last cut of a request or a replay_end, after its pin is dropped
  logic finish;
  logic [7:0] finish_status_next;
  logic finish_halt_next;
  logic finish_unpin_next;
  logic finish_walk_next;
  logic [SGL_SLOT_W-1:0] finish_slot_next;
  logic [7:0] finish_detail_next;
  logic [7:0] finish_status;
  logic finish_halt;
  logic finish_unpin;
  logic finish_walk;
  logic [SGL_SLOT_W-1:0] finish_slot;
  logic [7:0] finish_detail;
  logic finish_room;

  // walks
  logic jump;
  engine_e jump_state;
  logic walk_start;
  sgl_start_t walk_start_data;
  logic walk_segment;
  sgl_segment_t walk_segment_data;
  logic walk_take;
  logic walk_resume;
  logic walk_finish;
  logic [SGL_SLOT_W-1:0] walk_finish_slot;
  logic walk_park;
  logic row_load;
  logic [63:0] row_load_slba;
  logic [REMAIN_W-1:0] row_load_remaining;
  logic [63:0] row_slba;
  logic [REMAIN_W-1:0] row_remaining;
  logic slot_available;
  logic [SGL_SLOT_W-1:0] chosen_slot;
  logic event_ready;
  logic [SGL_SLOT_W-1:0] event_slot;
  logic elem_valid;
  sgl_elem_t elem;
  logic walk_any;
  logic [RID_W-1:0] walk_rid;
  logic walk_busy;
  logic out_busy;
  assign finish_room = (event_replay ? replay_end_room : cut_room) && (!finish_unpin || unpin_room);

  vgd_split_actions u_actions (
      .state(state),
      .intake(intake),
      .incoming(incoming),
      .incoming_bytes(incoming_bytes),
      .context_data(context_data),
      .lookup_data(lookup_data),
      .lookup_read_only(lookup_read_only),
      .range_data(range_data),
      .event_entry(event_entry),
      .event_rid(event_rid),
      .event_answer(event_answer),
      .event_va(event_va),
      .event_contained(event_contained),
      .lookup_contained(lookup_contained),
      .event_success(event_success),
      .active_list(active_list),
      .active_entry(active_entry),
      .commit(commit),
      .commit_try(commit_try),
      .outputs_room(outputs_room),
      .tag_available(tag_available),
      .main_pending(main_pending),
      .chosen_tag(chosen_tag),
      .chosen_generation(chosen_generation),
      .cut_bytes(cut_bytes),
      .blocks(blocks),
      .replay_blocks(replay_blocks),
      .cut_last(cut_last),
      .advance_va(advance_va),
      .advance_slba(advance_slba),
      .advance_remaining(advance_remaining),
      .cut_block_end(cut_block_end),
      .advance_block(advance_block),
      .drive_sgl(cfg.drive_sgl[context_data.drive]),
      .lba_shift(event_lba_shift),
      .slot_available(slot_available),
      .chosen_slot(chosen_slot),
      .event_ready(event_ready),
      .elem_valid(elem_valid),
      .elem(elem),
      .row_slba(row_slba),
      .row_remaining(row_remaining),
      .finish_status(finish_status),
      .finish_halt(finish_halt),
      .finish_unpin(finish_unpin),
      .finish_walk(finish_walk),
      .finish_slot(finish_slot),
      .finish_detail(finish_detail),
      .finish_room(finish_room),
      .context_write(context_write),
      .context_write_rid(context_write_rid),
      .context_write_data(context_write_data),
      .lookup_write(lookup_write),
      .lookup_write_entry(lookup_write_entry),
      .lookup_write_data(lookup_write_data),
      .lookup_write_read_only(lookup_write_read_only),
      .range_write(range_write),
      .range_write_tag(range_write_tag),
      .range_write_data(range_write_data),
      .run_push(run_push),
      .run_push_entry(run_push_entry),
      .push_list(push_list),
      .push_list_index(push_list_index),
      .finish(finish),
      .finish_status_next(finish_status_next),
      .finish_halt_next(finish_halt_next),
      .finish_unpin_next(finish_unpin_next),
      .finish_walk_next(finish_walk_next),
      .finish_slot_next(finish_slot_next),
      .finish_detail_next(finish_detail_next),
      .jump(jump),
      .jump_state(jump_state),
      .walk_start(walk_start),
      .walk_start_data(walk_start_data),
      .walk_segment(walk_segment),
      .walk_segment_data(walk_segment_data),
      .walk_take(walk_take),
      .walk_resume(walk_resume),
      .walk_finish(walk_finish),
      .walk_finish_slot(walk_finish_slot),
      .walk_park(walk_park),
      .row_load(row_load),
      .row_load_slba(row_load_slba),
      .row_load_remaining(row_load_remaining),
      .cut_push(cut_push),
      .cut_data(cut_data),
      .command_push(command_push),
      .command_data(command_data),
      .unpin_push(unpin_push),
      .replay_end_push(replay_end_push),
      .replay_end_data(replay_end_data)
  );

  vgd_split_out u_out (
      .clk(clk),
      .rst_n(unit_rst_n),
      .cut_push(cut_push),
      .cut_data(cut_data),
      .cut_room(cut_room),
      .command_push(command_push),
      .command_after_cut(!event_replay),
      .command_data(command_data),
      .command_room(command_room),
      .entry_rid(event_rid),
      .entry_va(event_va),
      .entry_pasid(context_data.pasid),
      .entry_page_size(event_replay ? replay_page : event_answer.page_size),
      .entry_slot(event_answer.slot),
      .unpin_push(unpin_push),
      .unpin_slot(event_answer.slot),
      .unpin_room(unpin_room),
      .replay_end_push(replay_end_push),
      .replay_end_data(replay_end_data),
      .replay_end_room(replay_end_room),
      .cut(cut),
      .command(command),
      .unpin(unpin),
      .replay_end(replay_end),
      .tag_write(tag_write),
      .busy(out_busy)
  );

  assign page_wake = state == ENGINE_PAGE && !lookup_contained;

  vgd_split_events u_events (
      .clk(clk),
      .rst_n(unit_rst_n),
      .running(running),
      .response_valid(response_valid),
      .response(response),
      .answer_valid(answer_valid),
      .answer(answer),
      .wake_any(wake_any),
      .wake_entry(wake_entry),
      .wake_page(active_list == LIST_W'(LIST_PAGE)),
      .wake_walk(active_list == LIST_W'(LIST_SGL)),
      .walk_any(walk_any),
      .walk_rid(walk_rid),
      .elem_valid(elem_valid),
      .jump(jump),
      .jump_state(jump_state),
      .replay_valid(replay.valid),
      .replay_data(replay.data),
      .lookup_rid(lookup_data.rid),
      .context_write(context_write),
      .finish(finish),
      .finish_status_next(finish_status_next),
      .finish_halt_next(finish_halt_next),
      .finish_unpin_next(finish_unpin_next),
      .finish_walk_next(finish_walk_next),
      .finish_slot_next(finish_slot_next),
      .finish_detail_next(finish_detail_next),
      .finish_room(finish_room),
      .commit(commit),
      .cut_last(cut_last),
      .unpin_push(unpin_push),
      .state(state),
      .take_response(take_response),
      .take_answer(take_answer),
      .take_wake(take_wake),
      .take_replay(take_replay),
      .take_walk(take_walk),
      .event_answer(event_answer),
      .event_entry(event_entry),
      .event_rid(event_rid),
      .event_success(event_success),
      .finish_status(finish_status),
      .finish_halt(finish_halt),
      .finish_unpin(finish_unpin),
      .finish_walk(finish_walk),
      .finish_slot(finish_slot),
      .finish_detail(finish_detail)
  );

  // walker channel, parked walks and the position of the walk in the engine
  // a page response names the walk slot in the lookup row, every other walk state in the context row
  assign event_slot = state == ENGINE_RESPONSE ? lookup_data.walk_slot : context_data.walk_slot;

  vgd_split_walk u_walk (
      .clk(clk),
      .rst_n(unit_rst_n),
      .walk(walk),
      .contained(contain.contained),
      .state(state),
      .choose_drive(context_data.drive),
      .slot_available(slot_available),
      .chosen_slot(chosen_slot),
      .slot_open(walk_slot_open),
      .slot_freed(walk_slot_freed),
      .start(walk_start),
      .start_data(walk_start_data),
      .start_rid(event_rid),
      .segment(walk_segment),
      .segment_data(walk_segment_data),
      .take(walk_take),
      .resume(walk_resume),
      .finish(walk_finish),
      .finish_slot(walk_finish_slot),
      .event_slot(event_slot),
      .event_ready(event_ready),
      .park(walk_park),
      .pick(take_walk),
      .pick_any(walk_any),
      .pick_rid(walk_rid),
      .elem_valid(elem_valid),
      .elem(elem),
      .row_load(row_load),
      .load_slba(row_load_slba),
      .load_remaining(row_load_remaining),
      .lba_shift(event_lba_shift),
      .row_slba(row_slba),
      .row_remaining(row_remaining),
      .busy(walk_busy)
  );

  // power manager idle
  // the wait lists keep the unit awake, because their wake timers run while anything waits
  logic work_now;
  logic work_last;

  assign work_now = !tags_ready || run_valid || run_pending || slot_busy != '0 || answer_valid ||
      state != ENGINE_IDLE || lists_waiting || page_req_valid || response_valid || out_busy || walk_busy ||
      request.valid || tag_free.valid || page_rsp.valid || replay.valid || xlate.req_valid ||
      xlate.rsp_valid || sq_reserve.valid || command.valid;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      work_last <= 1'b1;
      idle <= 1'b0;
    end else begin
      work_last <= work_now;
      idle <= !work_now && !work_last;
    end
  end
endmodule
