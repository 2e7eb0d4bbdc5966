module vgd_split_events
  import vgd_pkg::*;
  import vgd_split_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,

    input logic               response_valid,
    input page_rsp_t          response,
    input logic               answer_valid,
    input answer_t            answer,
    input logic               wake_any,
    input logic [ENTRY_W-1:0] wake_entry,
    input logic               wake_page,
    input logic               wake_walk,
    input logic               walk_any,
    input logic [  RID_W-1:0] walk_rid,
    input logic               elem_valid,
    input logic               jump,
    input engine_e            jump_state,
    input logic               replay_valid,
    input replay_t            replay_data,
    input logic [  RID_W-1:0] lookup_rid,
    input logic               context_write,

    input logic       finish,
    input logic [7:0] finish_status_next,
    input logic       finish_halt_next,
    input logic       finish_unpin_next,
    input logic       finish_walk_next,
    input logic [SGL_SLOT_W-1:0] finish_slot_next,
    input logic [7:0] finish_detail_next,
    input logic       finish_room,
    input logic       commit,
    input logic       cut_last,
    input logic       unpin_push,

    output engine_e state,
    output logic    take_response,
    output logic    take_answer,
    output logic    take_wake,
    output logic    take_replay,
    output logic    take_walk,

    output answer_t            event_answer,
    output logic [ENTRY_W-1:0] event_entry,
    output logic [  RID_W-1:0] event_rid,
    output logic               event_success,
    output logic [        7:0] finish_status,
    output logic               finish_halt,
    output logic               finish_unpin,
    output logic               finish_walk,
    output logic [SGL_SLOT_W-1:0] finish_slot,
    output logic [        7:0] finish_detail
);
  typedef enum logic [1:0] {
    TURN_ANSWER,
    TURN_WAKE,
    TURN_REPLAY,
    TURN_WALK
  } turn_e;

  turn_e turn;
  turn_e order;
  logic answer_first;
  logic wake_first;
  logic replay_first;
  logic walk_first;
  logic wake_any_last;
  logic event_replay;
  logic context_settling;
  logic answer_ready;

  assign event_replay = event_entry[ENTRY_W-1];

  // a replay, and the answer of one, reads the context row of a rid whose request may have
  // written it in the last cycle, so neither is taken in the cycle after a context write
  always_ff @(posedge clk) begin
    if (!rst_n) context_settling <= 1'b0;
    else context_settling <= context_write;
  end

  assign answer_ready = answer_valid && !(context_settling && answer.entry[ENTRY_W-1]);

  // page responses first, then answers, wakes, replays and parked walks in turn; a parked walk also
  // takes an idle replay turn, and without one the walk turn is the answer turn
  // the walk is decided from flops and the replay port alone, with the wake choice of the cycle
  // before, because the wake choice already ends late in the cycle
  always_ff @(posedge clk) begin
    if (!rst_n) wake_any_last <= 1'b0;
    else wake_any_last <= wake_any;
  end

  always_comb begin
    order = turn == TURN_WALK ? TURN_ANSWER : turn;
    walk_first = walk_any && (turn == TURN_WALK || (turn == TURN_REPLAY && !replay_valid)
        || (!answer_ready && !replay_valid && !wake_any_last));
    answer_first = answer_ready && !walk_first && (order == TURN_ANSWER
        || (order == TURN_WAKE && !wake_any && !replay_valid) || (order == TURN_REPLAY && !replay_valid));
    wake_first = wake_any && !walk_first && !answer_first && (order != TURN_REPLAY || !replay_valid || !answer_ready);
    replay_first = running && replay_valid && !walk_first && !answer_first && !wake_first && !context_settling;
  end

  assign take_response = state == ENGINE_IDLE && response_valid;
  assign take_answer = state == ENGINE_IDLE && !response_valid && answer_first;
  assign take_wake = state == ENGINE_IDLE && !response_valid && wake_first;
  // a replay is the one event taken straight from a port, so it waits for the first cycle after reset
  assign take_replay = state == ENGINE_IDLE && !response_valid && replay_first;
  assign take_walk = state == ENGINE_IDLE && !response_valid && walk_first;

  // engine sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ENGINE_IDLE;
      turn <= TURN_ANSWER;
    end else begin
      unique case (state)
        ENGINE_IDLE: begin
          if (take_response) begin
            state <= ENGINE_ASK;
          end else if (take_answer) begin
            state <= ENGINE_READ;
            turn  <= TURN_WAKE;
          end else if (take_wake) begin
            state <= ENGINE_WAKE;
            turn  <= TURN_REPLAY;
          end else if (take_replay) begin
            state <= ENGINE_ENTER;
            turn  <= TURN_WALK;
          end else if (take_walk) begin
            state <= ENGINE_PICK;
            turn  <= TURN_ANSWER;
          end
        end
        ENGINE_READ: begin
          if (finish) state <= ENGINE_FINISH;
          else if (jump) state <= jump_state;
          else if (!event_answer.precheck && event_answer.result == XLATE_HIT) state <= ENGINE_SIZE;
          else state <= ENGINE_IDLE;
        end
        ENGINE_ASK: state <= ENGINE_RESPONSE;
        ENGINE_WAKE: state <= wake_page ? ENGINE_PAGE : wake_walk ? ENGINE_SLOT : ENGINE_IDLE;
        ENGINE_WAIT: state <= ENGINE_ELEMENT;
        ENGINE_ELEMENT: begin
          if (finish) state <= ENGINE_FINISH;
          else if (jump) state <= jump_state;
          else if (elem_valid) state <= ENGINE_IDLE;
        end
        ENGINE_BUCKET: state <= ENGINE_CARRY;
        ENGINE_PICK: state <= ENGINE_LOAD;
        ENGINE_LOAD: state <= ENGINE_TAKE;
        ENGINE_SIZE: state <= ENGINE_COMMIT;
        ENGINE_COMMIT: begin
          if (finish) state <= ENGINE_FINISH;
          else if (commit) state <= (cut_last || event_replay) ? ENGINE_IDLE : ENGINE_ADVANCE;
          else if (unpin_push) state <= ENGINE_IDLE;
        end
        ENGINE_FINISH: begin
          if (finish_room) state <= ENGINE_IDLE;
        end
        default: state <= finish ? ENGINE_FINISH : jump ? jump_state : ENGINE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_success <= 1'b0;
      finish_status <= '0;
      finish_halt   <= 1'b0;
      finish_unpin  <= 1'b0;
      finish_walk   <= 1'b0;
      finish_slot   <= '0;
      finish_detail <= '0;
    end else begin
      if (take_response) event_success <= response.success;
      if (finish) begin
        finish_status <= finish_status_next;
        finish_halt   <= finish_halt_next;
        finish_unpin  <= finish_unpin_next;
        finish_walk   <= finish_walk_next;
        finish_slot   <= finish_slot_next;
        finish_detail <= finish_detail_next;
      end
    end
  end

  // the rid of a page response or a page-list wake comes from its lookup row
  always_ff @(posedge clk) begin
    if (take_answer) begin
      event_answer <= answer;
      event_entry  <= answer.entry;
      event_rid    <= answer.rid;
    end
    if (take_response) event_entry <= response.waiter;
    if (take_wake) event_entry <= wake_entry;
    if (take_walk) begin
      event_entry <= {1'b0, walk_rid};
      event_rid   <= walk_rid;
    end
    if (take_replay) begin
      event_entry <= {1'b1, replay_data.tag};
      event_rid   <= replay_data.rid;
    end
    if (state == ENGINE_RESPONSE || state == ENGINE_PAGE) event_rid <= lookup_rid;
    if (state == ENGINE_WAKE) event_rid <= event_entry[RID_W-1:0];
  end
endmodule
