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
    input logic               replay_valid,
    input replay_t            replay_data,
    input logic [  RID_W-1:0] lookup_rid,
    input logic               context_write,

    input logic       finish,
    input logic [7:0] finish_status_next,
    input logic       finish_halt_next,
    input logic       finish_unpin_next,
    input logic       finish_room,
    input logic       commit,
    input logic       cut_last,
    input logic       unpin_push,

    output engine_e state,
    output logic    take_response,
    output logic    take_answer,
    output logic    take_wake,
    output logic    take_replay,

    output answer_t            event_answer,
    output logic [ENTRY_W-1:0] event_entry,
    output logic [  RID_W-1:0] event_rid,
    output logic               event_success,
    output logic [        7:0] finish_status,
    output logic               finish_halt,
    output logic               finish_unpin
);
  typedef enum logic [1:0] {
    TURN_ANSWER,
    TURN_WAKE,
    TURN_REPLAY
  } turn_e;

  turn_e turn;
  logic answer_first;
  logic wake_first;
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

  // page responses first, then answers, wakes and replays in turn
  always_comb begin
    answer_first = answer_ready && (turn == TURN_ANSWER || (turn == TURN_WAKE && !wake_any && !replay_valid)
        || (turn == TURN_REPLAY && !replay_valid));
    wake_first = wake_any && !answer_first && (turn != TURN_REPLAY || !replay_valid || !answer_ready);
  end

  assign take_response = state == ENGINE_IDLE && response_valid;
  assign take_answer = state == ENGINE_IDLE && !response_valid && answer_first;
  assign take_wake = state == ENGINE_IDLE && !response_valid && wake_first;
  // a replay is the one event taken straight from a port, so it waits for the first cycle after reset
  assign take_replay = running && state == ENGINE_IDLE && !response_valid && replay_valid && !answer_first &&
      !wake_first && !context_settling;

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
            turn  <= TURN_ANSWER;
          end
        end
        ENGINE_READ: begin
          if (finish) state <= ENGINE_FINISH;
          else if (!event_answer.precheck && event_answer.result == XLATE_HIT) state <= ENGINE_SIZE;
          else state <= ENGINE_IDLE;
        end
        ENGINE_ASK: state <= ENGINE_RESPONSE;
        ENGINE_WAKE: state <= wake_page ? ENGINE_PAGE : ENGINE_IDLE;
        ENGINE_SIZE: state <= ENGINE_COMMIT;
        ENGINE_COMMIT: begin
          if (finish) state <= ENGINE_FINISH;
          else if (commit) state <= (cut_last || event_replay) ? ENGINE_IDLE : ENGINE_ADVANCE;
          else if (unpin_push) state <= ENGINE_IDLE;
        end
        ENGINE_FINISH: begin
          if (finish_room) state <= ENGINE_IDLE;
        end
        default: state <= finish ? ENGINE_FINISH : ENGINE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_success <= 1'b0;
      finish_status <= '0;
      finish_halt   <= 1'b0;
      finish_unpin  <= 1'b0;
    end else begin
      if (take_response) event_success <= response.success;
      if (finish) begin
        finish_status <= finish_status_next;
        finish_halt   <= finish_halt_next;
        finish_unpin  <= finish_unpin_next;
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
    if (take_replay) begin
      event_entry <= {1'b1, replay_data.tag};
      event_rid   <= replay_data.rid;
    end
    if (state == ENGINE_RESPONSE || state == ENGINE_PAGE) event_rid <= lookup_rid;
  end
endmodule
