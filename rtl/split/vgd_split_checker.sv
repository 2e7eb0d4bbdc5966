module vgd_split_checker
  import vgd_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                       request_ready,
    input logic                       tags_ready,
    input logic                       xlate_req_valid,
    input logic                       xlate_req_ready,
    input xlate_req_t                 xlate_req,
    input logic                       xlate_rsp_valid,
    input logic       [PRE_SLOTS-1:0] slot_busy,
    input logic                       answer_room,
    input logic                       run_push,
    input logic                       run_full,
    input logic                       context_write,
    input logic       [    RID_W-1:0] context_write_rid,
    input logic                       context_read,
    input logic       [    RID_W-1:0] context_read_rid,
    input logic                       lookup_write,
    input logic       [ PRQ_WAITER_W-1:0] lookup_write_entry,
    input logic                       lookup_read,
    input logic       [ PRQ_WAITER_W-1:0] lookup_read_entry,

    input logic                   tag_write_valid,
    input tag_write_t             tag_write_data,
    input logic                   tag_free_valid,
    input logic                   tag_free_ready,
    input logic       [TAG_W-1:0] tag_free_data,
    input logic       [      3:0] write_lba_shift,
    input logic       [      3:0] command_lba_shift,

    input logic                  command_valid,
    input logic                  command_ready,
    input command_t              command_data,
    input logic                  cut_valid,
    input logic                  cut_ready,
    input cut_t                  cut_data,
    input logic                  unpin_valid,
    input logic                  unpin_ready,
    input logic     [SLOT_W-1:0] unpin_data,
    input logic                  sq_reserve_valid,

    input logic      page_req_valid,
    input logic      page_req_ready,
    input page_req_t page_req_data,
    input logic      page_rsp_valid,
    input logic      page_rsp_ready,
    input logic      response_room,

    input logic                      replay_valid,
    input logic                      replay_ready,
    input replay_t                   replay_data,
    input logic                      replay_end_valid,
    input logic                      replay_end_ready,
    input replay_end_t               replay_end_data,
    input logic     [NUM_DRIVES-1:0] contained,
    input logic     [NUM_DRIVES-1:0] phase,
    input logic                      request_valid,
    input request_t                  request_data,

    input logic                     page_req_walk,
    input logic                     walk_start_valid,
    input sgl_start_t               walk_start,
    input logic                     walk_segment_valid,
    input sgl_segment_t             walk_segment,
    input logic                     walk_take_valid,
    input logic    [SGL_SLOT_W-1:0] walk_take_slot,
    input logic                     walk_resume_valid,
    input logic    [SGL_SLOT_W-1:0] walk_resume_slot,
    input logic                     walk_finish_valid,
    input logic    [SGL_SLOT_W-1:0] walk_finish_slot,
    input logic                     walk_elem_valid,
    input sgl_elem_t                walk_elem,
    input logic    [ SGL_SLOTS-1:0] walk_slot_free,
    input logic    [NUM_DRIVES-1:0] walk_drive_full,
    input logic    [ SGL_SLOTS-1:0] walk_elem_ready
);
  // the registered reset and the reset register ahead of it start from random values, so a single
  // low sample at power-up can be followed by a high one; nothing is checked before two low
  // samples in a row
  logic reset_low;
  logic reset_seen;
  initial begin
    reset_low  = 1'b0;
    reset_seen = 1'b0;
  end
  always @(posedge clk) begin
    reset_low <= !rst_n;
    if (!rst_n && reset_low) reset_seen <= 1'b1;
  end

  // rst_n is the unit's registered reset; a cycle is in reset from the first edge that samples it
  // low up to and including the cycle after it rises
  logic in_reset;
  initial in_reset = 1'b0;
  always @(posedge clk) in_reset <= !rst_n;

  a_quiet_in_reset :
  assert property (@(posedge clk) in_reset |-> !request_ready && !xlate_req_valid && !tag_write_valid &&
      !tag_free_ready && !command_valid && !cut_valid && !unpin_valid && !sq_reserve_valid &&
      !page_req_valid && !page_rsp_ready && !replay_ready && !replay_end_valid && !walk_start_valid &&
      !walk_segment_valid && !walk_take_valid && !walk_resume_valid && !walk_finish_valid);

  // handshakes
  a_request_held_in_init :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !tags_ready |-> !request_ready);
  a_xlate_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      xlate_req_valid && !xlate_req_ready |=> xlate_req_valid && $stable(
      xlate_req
  ));
  a_command_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      command_valid && !command_ready |=> command_valid && $stable(
      command_data
  ));
  a_cut_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cut_valid && !cut_ready |=> cut_valid && $stable(
      cut_data
  ));
  a_unpin_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) unpin_valid && !unpin_ready |=> unpin_valid && $stable(
      unpin_data
  ));

  a_page_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      page_req_valid && !page_req_ready |=> page_req_valid && $stable(
      page_req_data
  ));
  // read permission alone is asked for the data pages of a WRITE in the read-write build, and for
  // the pages of a list in both builds
  a_page_req_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      page_req_valid |-> page_req_data.write || WRITE_PATH || page_req_walk);
  a_read_only_lookup :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      xlate_req_valid && !xlate_req.need_write && xlate_req.pin |-> WRITE_PATH);

  // page responses are taken in every cycle after the first and always find room
  a_page_rsp_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $past(rst_n) |-> page_rsp_ready);
  a_response_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) page_rsp_valid && page_rsp_ready |-> response_room);

  // answers never lost and the run queue never overflows
  a_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) xlate_rsp_valid |-> answer_room);
  a_answer_for_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) xlate_rsp_valid |-> slot_busy != '0);
  a_run_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) run_push |-> !run_full);
  a_xlate_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) xlate_req_valid |-> slot_busy[xlate_req.id]);

  // table writes land a cycle late, so no row is read in the cycle after its write
  a_context_write_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) context_read && $past(
      context_write
  ) |-> $past(
      context_write_rid
  ) != context_read_rid);
  a_lookup_write_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lookup_read && $past(
      lookup_write
  ) |-> $past(
      lookup_write_entry
  ) != lookup_read_entry);

  // tag ownership; a replay writes its own tag again with the next generation
  logic [NUM_TAGS-1:0] in_use;
  logic [NUM_TAGS-1:0] replay_pending;
  logic [NUM_TAGS-1:0] replay_written;
  logic [GEN_W-1:0] written_generation[NUM_TAGS];
  logic tag_write_replay;

  assign tag_write_replay = in_use[tag_write_data.tag];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use <= '0;
      replay_pending <= '0;
      replay_written <= '0;
    end else begin
      if (tag_write_valid) begin
        in_use[tag_write_data.tag] <= 1'b1;
        replay_written[tag_write_data.tag] <= tag_write_replay;
        replay_pending[tag_write_data.tag] <= 1'b0;
      end
      if (replay_valid && replay_ready) replay_pending[replay_data.tag] <= 1'b1;
      if (replay_end_valid && replay_end_ready) replay_pending[replay_end_data.tag] <= 1'b0;
      if (tag_free_valid && tag_free_ready) in_use[tag_free_data] <= 1'b0;
    end
  end

  a_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tag_write_valid |-> !in_use[tag_write_data.tag] || (replay_pending[tag_write_data.tag]
      && tag_write_data.entry.generation == written_generation[tag_write_data.tag] + 1'b1));
  a_replay_in_use :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) replay_valid && replay_ready |-> in_use[replay_data.tag]);
  a_replay_end_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      replay_end_valid && replay_end_ready |-> replay_pending[replay_end_data.tag]);
  a_replay_end_status :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      replay_end_valid |-> replay_end_data.status == STATUS_TRANSLATION_FAULT
      || replay_end_data.status == STATUS_DRIVE_CONTAINED);
  a_replay_end_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      replay_end_valid && !replay_end_ready |=> replay_end_valid && $stable(
      replay_end_data
  ));
  // a tag write follows its commit by one cycle
  logic [NUM_DRIVES-1:0] contained_before;
  always_ff @(posedge clk) contained_before <= contained;

  a_contained_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tag_write_valid |-> !contained_before[tag_write_data.entry.drive]);

  // nor is anything of a request whose drive was contained after its validation, also after the
  // release; containments are counted per drive and the count at validation is kept per rid
  int unsigned rises[NUM_DRIVES];
  int unsigned rises_at_validation[NUM_RIDS];
  logic [NUM_DRIVES-1:0] phase_before;
  logic [DRIVE_W-1:0] intake_drive;

  initial begin
    phase_before = '0;
    for (int d = 0; d < NUM_DRIVES; d++) rises[d] = 0;
    for (int r = 0; r < NUM_RIDS; r++) rises_at_validation[r] = 0;
  end

  assign intake_drive = request_data.drive;

  always_ff @(posedge clk) begin
    phase_before <= phase;
    for (int d = 0; d < NUM_DRIVES; d++) rises[d] <= rises[d] + 32'(phase[d] != phase_before[d]);
    if (request_valid && request_ready) begin
      rises_at_validation[request_data.rid] <= rises[intake_drive] + 32'(phase[intake_drive] != phase_before[intake_drive])
          - 32'(request_data.contain_phase != phase[intake_drive]);
    end
  end

  a_cancelled_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tag_write_valid |-> rises[tag_write_data.entry.drive] == rises_at_validation[tag_write_data.entry.rid]);
  tags_all_in_use_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) in_use == '1);

  a_tag_free_in_use :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tag_free_valid && tag_free_ready |-> in_use[tag_free_data]);
  a_control_tag_low_half :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tag_write_valid && tag_write_data.tag >= CONTROL_TAG_FIRST
      |-> 32'(tag_write_data.entry.va[WINDOW_SHIFT-1:0]) + 32'(tag_write_data.entry.length) <= HALF_WINDOW_BYTES);

  // a command is first offered no earlier than the tag write that gives it its tag
  logic command_waiting;

  always_ff @(posedge clk) begin
    if (tag_write_valid) written_generation[tag_write_data.tag] <= tag_write_data.entry.generation;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) command_waiting <= 1'b0;
    else command_waiting <= command_valid && !command_ready;
  end

  a_tag_write_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      command_valid && !command_waiting
      |-> (in_use[command_data.tag] && written_generation[command_data.tag] == command_data.generation)
      || (tag_write_valid && tag_write_data.tag == command_data.tag
      && tag_write_data.entry.generation == command_data.generation));

  // a command with a cut is first offered only after the cut was taken
  logic command_replay;
  logic command_first;
  int unsigned cuts_taken;
  int unsigned plain_offered;

  assign command_first = command_valid && !command_waiting;
  assign command_replay = (tag_write_valid && tag_write_data.tag == command_data.tag) ? tag_write_replay
      : replay_written[command_data.tag];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cuts_taken <= 0;
      plain_offered <= 0;
    end else begin
      if (cut_valid && cut_ready && cut_data.command) cuts_taken <= cuts_taken + 1;
      if (command_first && !command_replay) plain_offered <= plain_offered + 1;
    end
  end

  a_cut_before_command :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      command_first && !command_replay |-> cuts_taken > plain_offered);

  // cut shape
  a_length_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tag_write_valid |-> tag_write_data.entry.length != '0 && 32'(tag_write_data.entry.length) <= WINDOW_BYTES);
  a_inside_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tag_write_valid |-> 32'(tag_write_data.entry.va[WINDOW_SHIFT-1:0]) + 32'(tag_write_data.entry.length)
      <= WINDOW_BYTES);
  a_lba_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tag_write_valid |-> ((32'(tag_write_data.entry.length) | 32'(tag_write_data.entry.va[WINDOW_SHIFT-1:0]))
      & ((32'd1 << write_lba_shift) - 1)) == 0);
  a_command_nlb :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      command_valid |-> (32'(command_data.nlb) + 1) << command_lba_shift == 32'(command_data.length));
  a_cut_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cut_valid && cut_data.halt |-> !cut_data.command && cut_data.last);
  a_cut_detail :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cut_valid && cut_data.detail != DETAIL_NONE |-> cut_data.status == STATUS_INVALID && !cut_data.command);

  // walker channel
  // walking: a start not yet finished; element_due: a take whose element has not arrived
  logic [SGL_SLOTS-1:0] walking;
  logic [SGL_SLOTS-1:0] segment_due;
  logic element_due;
  logic [SGL_SLOT_W-1:0] element_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking <= '0;
      segment_due <= '0;
      element_due <= 1'b0;
    end else begin
      element_due <= walk_take_valid;
      for (int i = 0; i < SGL_SLOTS; i++) begin
        if (walk_start_valid && walk_start.slot == SGL_SLOT_W'(i)) walking[i] <= 1'b1;
        else if (walk_finish_valid && walk_finish_slot == SGL_SLOT_W'(i)) walking[i] <= 1'b0;
        if (walk_start_valid && walk_start.slot == SGL_SLOT_W'(i)) segment_due[i] <= 1'b1;
        else if (walk_elem_valid && walk_elem.slot == SGL_SLOT_W'(i) && walk_elem.kind == SGL_ELEM_SEGMENT)
          segment_due[i] <= 1'b1;
        else if (walk_segment_valid && walk_segment.slot == SGL_SLOT_W'(i)) segment_due[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_take_valid) element_slot <= walk_take_slot;
  end

  a_walk_start_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      walk_start_valid |-> walk_slot_free[walk_start.slot] && !walk_drive_full[walk_start.drive]
      && !walking[walk_start.slot]);
  a_walk_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      walk_take_valid |-> walk_elem_ready[walk_take_slot] && walking[walk_take_slot] && !element_due);
  a_walk_element_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      walk_elem_valid |-> element_due && walk_elem.slot == element_slot);
  a_walk_element_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) element_due |-> walk_elem_valid);
  a_walk_finish_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      walk_finish_valid |-> walking[walk_finish_slot] && !(walk_take_valid && walk_take_slot == walk_finish_slot)
      && !(element_due && element_slot == walk_finish_slot));
  a_walk_segment_due :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      walk_segment_valid |-> walking[walk_segment.slot] && segment_due[walk_segment.slot]);
  a_walk_resume_walking :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      walk_resume_valid |-> walking[walk_resume_slot]);
  a_walk_one_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      $onehot0({walk_start_valid, walk_segment_valid, walk_take_valid, walk_resume_valid, walk_finish_valid}));
  walk_slots_all_busy_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) walking == '1);
endmodule
