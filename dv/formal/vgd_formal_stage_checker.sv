module vgd_formal_stage_checker
  import vgd_pkg::*;
  import vgd_inb_pkg::*;
#(
    localparam int unsigned SLOT_COUNT_W = $clog2(STAGE_SLOTS + 1),
    localparam int unsigned MODEL_W = SLOT_COUNT_W + 2
) (
    input logic clk,
    input logic rst_n,

    input logic          beat_valid,
    input logic          beat_first,
    input logic          fill_valid,
    input inbound_fill_t fill,

    input logic [STAGE_SLOTS-1:0] held,
    input logic [STAGE_SLOTS-1:0] owed,
    input logic [STAGE_SLOTS-1:0] waiting,
    input logic [STAGE_SLOTS-1:0] late,

    input logic                    taken,
    input logic [STAGE_SLOT_W-1:0] taken_slot,
    input logic [  SLOT_COUNT_W:0] queue_next        [3],
    input logic                    miss_push_valid,
    input logic                    miss_push_ready,
    input logic                    lane_free,
    input logic [STAGE_SLOT_W-1:0] lane_free_slot,
    input logic                    discard_free,
    input logic [STAGE_SLOT_W-1:0] discard_free_slot,
    input logic                    fill_owing,
    input logic [STAGE_SLOT_W-1:0] fill_slot,

    input logic [STAGE_SLOT_W-1:0] watched,
    input logic [     MODEL_W-1:0] watched_places,
    input logic [     MODEL_W-1:0] watched_queued,
    input logic [             2:0] watched_pushes,
    input logic                    watched_discarding,

    input logic [SLOT_COUNT_W-1:0] held_count,
    input logic [SLOT_COUNT_W-1:0] free_count,
    input logic [SLOT_COUNT_W-1:0] owed_count,
    input logic [SLOT_COUNT_W-1:0] late_count,
    input logic [     MODEL_W-1:0] placed,

    input logic                   in_burst,
    input logic [STAGE_SLOTS-1:0] tickets,
    input logic [    MODEL_W-1:0] holding,
    input logic [            1:0] returning
);
  // the writer marks the first beat of each burst, and the ATC fills each ticket once
  env_stage_first :
  assume property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_first == !in_burst);

  env_stage_fill :
  assume property (@(posedge clk) disable iff (!rst_n) fill_valid
      |-> fill.ticket[TICKET_W-1:STAGE_SLOT_W] == '0 && tickets[fill.ticket[STAGE_SLOT_W-1:0]]);

  // stage_take
  stage_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) taken
      |-> !held[taken_slot] && !owed[taken_slot] && !late[taken_slot]);

  stage_take_alone :
  assert property (@(posedge clk) disable iff (!rst_n) taken && taken_slot == watched |-> watched_places == '0);

  stage_take_queued :
  assert property (@(posedge clk) disable iff (!rst_n) watched_pushes != '0
      |-> watched_pushes == 3'd1 && watched_queued == '0 && (held[watched] || (taken && taken_slot == watched)));

  stage_take_held :
  assert property (@(posedge clk) disable iff (!rst_n) (!lane_free || held[lane_free_slot])
      && (!discard_free || held[discard_free_slot]));

  stage_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) lane_free && discard_free |-> lane_free_slot != discard_free_slot);

  stage_take_place :
  assert property (@(posedge clk) disable iff (!rst_n) watched_places == MODEL_W'(held[watched]));

  stage_take_discard :
  assert property (@(posedge clk) disable iff (!rst_n) held[watched] && !waiting[watched]
      && (owed[watched] || late[watched]) |-> watched_discarding);

  // stage_free
  stage_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) holding == MODEL_W'(held_count) + MODEL_W'(returning));

  stage_free_miss :
  assert property (@(posedge clk) disable iff (!rst_n) miss_push_valid |-> miss_push_ready);

  // stage_count
  stage_count_places :
  assert property (@(posedge clk) disable iff (!rst_n) MODEL_W'(held_count) == placed);

  // stage_flags
  stage_flags_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (waiting & ~(owed & held)) == '0);

  stage_flags_late :
  assert property (@(posedge clk) disable iff (!rst_n) (late & (owed | waiting)) == '0);

  stage_flags_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed == (tickets | (fill_owing ? STAGE_SLOTS'(1) << fill_slot : '0)));

  stage_flags_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill_owing |-> owed[fill_slot]);

  stage_flags_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_next[0] <= (SLOT_COUNT_W + 1)'(STAGE_SLOTS)
      && queue_next[1] <= (SLOT_COUNT_W + 1)'(STAGE_SLOTS) && queue_next[2] <= (SLOT_COUNT_W + 1)'(STAGE_SLOTS));

  stage_flags_total :
  assert property (@(posedge clk) disable iff (!rst_n) MODEL_W'(free_count) + MODEL_W'(held_count)
      + MODEL_W'(owed_count) + MODEL_W'(late_count) == MODEL_W'(STAGE_SLOTS));
endmodule
