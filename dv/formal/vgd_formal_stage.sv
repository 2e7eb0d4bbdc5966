module vgd_formal_stage
  import vgd_pkg::*;
  import vgd_inb_pkg::*;
#(
    localparam int unsigned SLOT_COUNT_W = $clog2(STAGE_SLOTS + 1),
    localparam int unsigned MODEL_W = SLOT_COUNT_W + 2
) (
    input logic clk,
    input logic rst_n,

    input logic [63:12] hbm_base,
    input logic [63:12] hbm_limit,

    input  logic              beat_valid,
    output logic              beat_ready,
    input  logic              beat_first,
    input  logic              beat_last,
    input  logic [DATA_W-1:0] beat_data,
    input  logic [STRB_W-1:0] beat_strb,
    input  decided_t          burst,

    output logic          miss_valid,
    input  logic          miss_ready,
    output inbound_miss_t miss,
    input  logic          fill_valid,
    input  inbound_fill_t fill,

    output logic               late_release_valid,
    input  logic               late_release_ready,
    output logic [EPOCH_W-1:0] late_release_epoch,

    output logic                           start_valid[2],
    input  logic                           start_ready[2],
    output logic [             ADDR_W-1:0] start_addr,
    output logic [              LEN_W-1:0] start_len,
    output logic [              TAG_W-1:0] start_tag,
    output logic [            EPOCH_W-1:0] start_epoch,
    output logic                           out_valid  [2],
    input  logic [$clog2(OUT_BEATS+1)-1:0] out_count  [2],
    output logic [             DATA_W-1:0] out_data,
    output logic [             STRB_W-1:0] out_strb,
    output logic                           out_last,

    output logic             discard_valid,
    input  logic             discard_ready,
    output logic [TAG_W-1:0] discard_tag,

    output logic busy,

    // slot to follow, sampled in reset
    input logic [STAGE_SLOT_W-1:0] watch_slot,

    // slot flags of the stage
    output logic [STAGE_SLOTS-1:0] held,
    output logic [STAGE_SLOTS-1:0] owed,
    output logic [STAGE_SLOTS-1:0] waiting,
    output logic [STAGE_SLOTS-1:0] late,

    // handouts, queue pushes and frees inside the stage
    output logic                    taken,
    output logic [STAGE_SLOT_W-1:0] taken_slot,
    output logic [  SLOT_COUNT_W:0] queue_next  [3],
    output logic                    miss_push_valid,
    output logic                    miss_push_ready,
    output logic                    lane_free,
    output logic [STAGE_SLOT_W-1:0] lane_free_slot,
    output logic                    discard_free,
    output logic [STAGE_SLOT_W-1:0] discard_free_slot,
    output logic                    fill_owing,
    output logic [STAGE_SLOT_W-1:0] fill_slot,

    // the watched slot: its places, entries in the queues, pushes this cycle, and whether it is
    // on the discard path
    output logic [STAGE_SLOT_W-1:0] watched,
    output logic [     MODEL_W-1:0] watched_places,
    output logic [     MODEL_W-1:0] watched_queued,
    output logic [             2:0] watched_pushes,
    output logic                    watched_discarding,

    // slot counts of the flags
    output logic [SLOT_COUNT_W-1:0] held_count,
    output logic [SLOT_COUNT_W-1:0] free_count,
    output logic [SLOT_COUNT_W-1:0] owed_count,
    output logic [SLOT_COUNT_W-1:0] late_count,
    output logic [     MODEL_W-1:0] placed,

    // model from the ports: a burst being written, the tickets out at the ATC, and the slots
    // taken and not yet given back on the out or discard port
    output logic                   in_burst,
    output logic [STAGE_SLOTS-1:0] tickets,
    output logic [    MODEL_W-1:0] holding,
    output logic [            1:0] returning
);
  localparam int unsigned QUEUE_PTR_W = $clog2(STAGE_SLOTS);
  localparam int unsigned MISS_PTR_W = $clog2(MISS_DEPTH);
  localparam int unsigned MISS_COUNT_W = $clog2(MISS_DEPTH + 1);

  vgd_inb_stage u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .hbm_base(hbm_base),
      .hbm_limit(hbm_limit),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat_first(beat_first),
      .beat_last(beat_last),
      .beat_data(beat_data),
      .beat_strb(beat_strb),
      .burst(burst),
      .miss_valid(miss_valid),
      .miss_ready(miss_ready),
      .miss(miss),
      .fill_valid(fill_valid),
      .fill(fill),
      .late_release_valid(late_release_valid),
      .late_release_ready(late_release_ready),
      .late_release_epoch(late_release_epoch),
      .start_valid(start_valid),
      .start_ready(start_ready),
      .start_addr(start_addr),
      .start_len(start_len),
      .start_tag(start_tag),
      .start_epoch(start_epoch),
      .out_valid(out_valid),
      .out_count(out_count),
      .out_data(out_data),
      .out_strb(out_strb),
      .out_last(out_last),
      .discard_valid(discard_valid),
      .discard_ready(discard_ready),
      .discard_tag(discard_tag),
      .busy(busy)
  );

  // stage state
  assign held = u_stage.held;
  assign owed = u_stage.owed;
  assign waiting = u_stage.waiting;
  assign late = u_stage.late;

  assign taken = beat_valid && beat_ready && beat_first;
  assign taken_slot = u_stage.write_slot;
  assign miss_push_valid = u_stage.miss_push_valid;
  assign miss_push_ready = u_stage.miss_push_ready;
  assign lane_free = u_stage.read_fire && u_stage.view_last[u_stage.read_lane];
  assign lane_free_slot = u_stage.view[u_stage.read_lane].slot;
  assign discard_free = u_stage.discard_landing;
  assign discard_free_slot = u_stage.landing_slot;
  assign fill_owing = u_stage.fill_stage_valid;
  assign fill_slot = u_stage.fill_slot;

  // queue occupancy after this cycle's pushes and pops
  assign queue_next[0] = (SLOT_COUNT_W + 1)'(u_stage.g_ready[0].u_ready.count)
      + (SLOT_COUNT_W + 1)'(u_stage.g_ready[0].u_ready.first_valid)
      + (SLOT_COUNT_W + 1)'(u_stage.g_ready[0].u_ready.second_valid)
      - (SLOT_COUNT_W + 1)'(u_stage.g_ready[0].u_ready.pop);
  assign queue_next[1] = (SLOT_COUNT_W + 1)'(u_stage.g_ready[1].u_ready.count)
      + (SLOT_COUNT_W + 1)'(u_stage.g_ready[1].u_ready.first_valid)
      + (SLOT_COUNT_W + 1)'(u_stage.g_ready[1].u_ready.second_valid)
      - (SLOT_COUNT_W + 1)'(u_stage.g_ready[1].u_ready.pop);
  assign queue_next[2] = (SLOT_COUNT_W + 1)'(u_stage.u_discard.count)
      + (SLOT_COUNT_W + 1)'(u_stage.u_discard.first_valid)
      + (SLOT_COUNT_W + 1)'(u_stage.u_discard.second_valid)
      - (SLOT_COUNT_W + 1)'(u_stage.u_discard.pop);

  // live entries of the queues; the miss queue depth is a power of two, so its offsets wrap like
  // its pointers
  logic ready_live[2][STAGE_SLOTS];
  logic discard_live[STAGE_SLOTS];
  logic miss_live[MISS_DEPTH];
  logic [STAGE_SLOT_W-1:0] miss_slot[MISS_DEPTH];

  always_comb begin
    for (int i = 0; i < STAGE_SLOTS; i++) begin
      logic [QUEUE_PTR_W-1:0] offset;
      offset = QUEUE_PTR_W'(i) - u_stage.g_ready[0].u_ready.read_ptr;
      ready_live[0][i] = SLOT_COUNT_W'(offset) < u_stage.g_ready[0].u_ready.count;
      offset = QUEUE_PTR_W'(i) - u_stage.g_ready[1].u_ready.read_ptr;
      ready_live[1][i] = SLOT_COUNT_W'(offset) < u_stage.g_ready[1].u_ready.count;
      offset = QUEUE_PTR_W'(i) - u_stage.u_discard.read_ptr;
      discard_live[i] = SLOT_COUNT_W'(offset) < u_stage.u_discard.count;
    end
    for (int i = 0; i < MISS_DEPTH; i++) begin
      logic [MISS_PTR_W-1:0] offset;
      stage_miss_t entry;
      offset = MISS_PTR_W'(i) - u_stage.u_wheel.u_miss.read_ptr;
      entry = u_stage.u_wheel.u_miss.storage[i];
      miss_live[i] = MISS_COUNT_W'(offset) < u_stage.u_wheel.u_miss.used;
      miss_slot[i] = entry.slot;
    end
  end

  // places of a slot from its take to its free: the burst being written, the miss queue, the
  // wait for its fill, the ready and discard queues, the descriptor read and the reader lanes
  logic landing_lane;
  logic landing_discard;

  assign landing_lane = u_stage.landing && u_stage.landing_user != 2'd2;
  assign landing_discard = u_stage.landing && u_stage.landing_user == 2'd2;

  always_comb begin
    watched_queued = '0;
    watched_discarding = landing_discard && u_stage.landing_slot == watched;
    for (int i = 0; i < STAGE_SLOTS; i++) begin
      watched_queued += MODEL_W'(ready_live[0][i] && u_stage.g_ready[0].u_ready.storage[i] == watched);
      watched_queued += MODEL_W'(ready_live[1][i] && u_stage.g_ready[1].u_ready.storage[i] == watched);
      watched_queued += MODEL_W'(discard_live[i] && u_stage.u_discard.storage[i] == watched);
      watched_discarding |= discard_live[i] && u_stage.u_discard.storage[i] == watched;
    end
    for (int i = 0; i < MISS_DEPTH; i++) watched_queued += MODEL_W'(miss_live[i] && miss_slot[i] == watched);

    watched_places = watched_queued + MODEL_W'(waiting[watched]);
    watched_places += MODEL_W'(in_burst && u_stage.cur_slot == watched);
    watched_places += MODEL_W'(u_stage.landing && u_stage.landing_slot == watched);
    watched_places += MODEL_W'(u_stage.cur_valid[0] && u_stage.cur[0].slot == watched);
    watched_places += MODEL_W'(u_stage.cur_valid[1] && u_stage.cur[1].slot == watched);

    watched_pushes = 3'(miss_push_valid && u_stage.miss_push.slot == watched);
    watched_pushes += 3'(u_stage.g_ready[0].u_ready.first_valid && u_stage.g_ready[0].u_ready.first_data == watched);
    watched_pushes += 3'(u_stage.g_ready[0].u_ready.second_valid && u_stage.g_ready[0].u_ready.second_data == watched);
    watched_pushes += 3'(u_stage.g_ready[1].u_ready.first_valid && u_stage.g_ready[1].u_ready.first_data == watched);
    watched_pushes += 3'(u_stage.g_ready[1].u_ready.second_valid && u_stage.g_ready[1].u_ready.second_data == watched);
    watched_pushes += 3'(u_stage.u_discard.first_valid && u_stage.u_discard.first_data == watched);
    watched_pushes += 3'(u_stage.u_discard.second_valid && u_stage.u_discard.second_data == watched);
  end

  // flag counts, summed over groups of eight slots
  localparam int unsigned GROUPS = STAGE_SLOTS / 8;

  function automatic logic [3:0] count_group(input logic [7:0] bits);
    count_group = '0;
    for (int i = 0; i < 8; i++) count_group += 4'(bits[i]);
  endfunction

  function automatic logic [SLOT_COUNT_W-1:0] count_ones(input logic [STAGE_SLOTS-1:0] bits);
    count_ones = '0;
    for (int g = 0; g < GROUPS; g++) count_ones += SLOT_COUNT_W'(count_group(bits[8*g+:8]));
  endfunction

  // slots in the burst being written, the queues, the waits for a fill, the descriptor read and
  // the lanes
  assign placed = MODEL_W'(in_burst) + MODEL_W'(u_stage.landing) + MODEL_W'(u_stage.cur_valid[0])
      + MODEL_W'(u_stage.cur_valid[1]) + MODEL_W'(u_stage.g_ready[0].u_ready.count)
      + MODEL_W'(u_stage.g_ready[1].u_ready.count) + MODEL_W'(u_stage.u_discard.count)
      + MODEL_W'(u_stage.u_wheel.u_miss.used) + MODEL_W'(count_ones(waiting));

  assign held_count = count_ones(held);
  assign free_count = count_ones(~(held | owed | late));
  assign owed_count = count_ones(~held & owed);
  assign late_count = count_ones(~held & late);

  // model: a slot is given back by the last beat of its lane or by a new discard offer
  logic miss_fire;
  logic discard_offered;

  assign miss_fire = miss_valid && miss_ready;
  assign returning = 2'((out_valid[0] || out_valid[1]) && out_last) + 2'(discard_valid && !discard_offered);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched <= watch_slot;
      in_burst <= 1'b0;
      tickets <= '0;
      holding <= '0;
      discard_offered <= 1'b0;
    end else begin
      if (beat_valid && beat_ready) in_burst <= !beat_last;
      if (fill_valid) tickets[fill.ticket[STAGE_SLOT_W-1:0]] <= 1'b0;
      if (miss_fire) tickets[miss.ticket[STAGE_SLOT_W-1:0]] <= 1'b1;
      holding <= holding + MODEL_W'(taken) - MODEL_W'(returning);
      discard_offered <= discard_valid;
    end
  end

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // the writer marks the first beat of each burst, and the ATC fills each ticket once
  always_comb begin
    if (rst_n) begin
      if (beat_valid) assume (beat_first == !in_burst);
      if (fill_valid) begin
        assume (fill.ticket[TICKET_W-1:STAGE_SLOT_W] == '0);
        assume (tickets[fill.ticket[STAGE_SLOT_W-1:0]]);
      end
    end
  end

  // live entries of the queues kept as flags, set by a push and cleared by a pop, so that the
  // places of a slot follow the queues without pointer arithmetic
  logic [STAGE_SLOTS-1:0] marked[3];
  logic [MISS_DEPTH-1:0] miss_marked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked <= '{default: '0};
      miss_marked <= '0;
    end else begin
      if (u_stage.g_ready[0].u_ready.pop) marked[0][u_stage.g_ready[0].u_ready.read_ptr] <= 1'b0;
      if (u_stage.g_ready[0].u_ready.first_valid) marked[0][u_stage.g_ready[0].u_ready.write_ptr] <= 1'b1;
      if (u_stage.g_ready[0].u_ready.second_valid) marked[0][u_stage.g_ready[0].u_ready.second_ptr] <= 1'b1;
      if (u_stage.g_ready[1].u_ready.pop) marked[1][u_stage.g_ready[1].u_ready.read_ptr] <= 1'b0;
      if (u_stage.g_ready[1].u_ready.first_valid) marked[1][u_stage.g_ready[1].u_ready.write_ptr] <= 1'b1;
      if (u_stage.g_ready[1].u_ready.second_valid) marked[1][u_stage.g_ready[1].u_ready.second_ptr] <= 1'b1;
      if (u_stage.u_discard.pop) marked[2][u_stage.u_discard.read_ptr] <= 1'b0;
      if (u_stage.u_discard.first_valid) marked[2][u_stage.u_discard.write_ptr] <= 1'b1;
      if (u_stage.u_discard.second_valid) marked[2][u_stage.u_discard.second_ptr] <= 1'b1;
      if (u_stage.u_wheel.u_miss.pop) miss_marked[u_stage.u_wheel.u_miss.read_ptr] <= 1'b0;
      if (u_stage.u_wheel.u_miss.push) miss_marked[u_stage.u_wheel.u_miss.write_ptr] <= 1'b1;
    end
  end

  // the watched slot's places as flags, so that being in two places needs no count
  localparam int unsigned PLACES = 5 + 3 * STAGE_SLOTS + MISS_DEPTH;

  logic watched_hit[PLACES];
  logic watched_seen;
  logic watched_twice;
  logic watched_in_queue;

  always_comb begin
    watched_hit[0] = in_burst && u_stage.cur_slot == watched;
    watched_hit[1] = waiting[watched];
    watched_hit[2] = u_stage.landing && u_stage.landing_slot == watched;
    watched_hit[3] = u_stage.cur_valid[0] && u_stage.cur[0].slot == watched;
    watched_hit[4] = u_stage.cur_valid[1] && u_stage.cur[1].slot == watched;
    for (int i = 0; i < STAGE_SLOTS; i++) begin
      watched_hit[5+3*i] = marked[0][i] && u_stage.g_ready[0].u_ready.storage[i] == watched;
      watched_hit[6+3*i] = marked[1][i] && u_stage.g_ready[1].u_ready.storage[i] == watched;
      watched_hit[7+3*i] = marked[2][i] && u_stage.u_discard.storage[i] == watched;
    end
    for (int i = 0; i < MISS_DEPTH; i++) watched_hit[5+3*STAGE_SLOTS+i] = miss_marked[i] && miss_slot[i] == watched;
    watched_seen = 1'b0;
    watched_twice = 1'b0;
    watched_in_queue = 1'b0;
    for (int p = 5; p < PLACES; p++) watched_in_queue |= watched_hit[p];
    for (int p = 0; p < PLACES; p++) begin
      watched_twice |= watched_seen && watched_hit[p];
      watched_seen |= watched_hit[p];
    end
  end

`ifdef STAGE_INVARIANTS
  // Each job proves one group of invariants and assumes every group one cycle late, through a
  // register, so that a cycle's proof rests on earlier cycles only and the induction over time
  // stays sound; the jobs stand together. Facts about every slot that the counts need are proven
  // for the watched slot, which is free, so they hold for every slot.
  logic [QUEUE_PTR_W-1:0] queue_read[3];
  logic [QUEUE_PTR_W-1:0] queue_write[3];
  logic [SLOT_COUNT_W-1:0] queue_count[3];

  assign queue_read[0] = u_stage.g_ready[0].u_ready.read_ptr;
  assign queue_read[1] = u_stage.g_ready[1].u_ready.read_ptr;
  assign queue_read[2] = u_stage.u_discard.read_ptr;
  assign queue_write[0] = u_stage.g_ready[0].u_ready.write_ptr;
  assign queue_write[1] = u_stage.g_ready[1].u_ready.write_ptr;
  assign queue_write[2] = u_stage.u_discard.write_ptr;
  assign queue_count[0] = u_stage.g_ready[0].u_ready.count;
  assign queue_count[1] = u_stage.g_ready[1].u_ready.count;
  assign queue_count[2] = u_stage.u_discard.count;

  // the marks of a queue run from its read pointer to its write pointer, stated by the edges of
  // the run, which the solver proves far faster than a subtraction of pointers per entry
  function automatic logic marks_agree(input logic [STAGE_SLOTS-1:0] marks, input logic [QUEUE_PTR_W-1:0] read,
                                       input logic [QUEUE_PTR_W-1:0] write, input logic [SLOT_COUNT_W-1:0] count);
    if (count == '0) begin
      marks_agree = marks == '0;
    end else if (count == SLOT_COUNT_W'(STAGE_SLOTS)) begin
      marks_agree = marks == '1;
    end else begin
      marks_agree = marks[read] && !marks[write];
      for (int i = 0; i < STAGE_SLOTS; i++) begin
        if (QUEUE_PTR_W'(i) != read && QUEUE_PTR_W'(i) != write) begin
          marks_agree &= marks[i] == marks[QUEUE_PTR_W'(i+STAGE_SLOTS-1)];
        end
      end
    end
  endfunction

  // registers, and the queues with their marks
  logic registers_hold;
  logic queues_hold;

  always_comb begin
    registers_hold = u_stage.u_wheel.u_miss.used <= MISS_COUNT_W'(MISS_DEPTH);
    registers_hold &= u_stage.u_wheel.u_miss.write_ptr
        == u_stage.u_wheel.u_miss.read_ptr + MISS_PTR_W'(u_stage.u_wheel.u_miss.used);
    registers_hold &= u_stage.desc_turn != 2'd3;
    if (u_stage.landing) begin
      registers_hold &= u_stage.landing_user != 2'd3;
      if (u_stage.landing_user == 2'd0) registers_hold &= !u_stage.cur_valid[0];
      if (u_stage.landing_user == 2'd1) registers_hold &= !u_stage.cur_valid[1];
      if (u_stage.landing_user == 2'd2) registers_hold &= !discard_valid;
    end

    queues_hold = 1'b1;
    for (int i = 0; i < MISS_DEPTH; i++) queues_hold &= miss_marked[i] == miss_live[i];
    for (int q = 0; q < 3; q++) begin
      queues_hold &= queue_count[q] <= SLOT_COUNT_W'(STAGE_SLOTS);
      queues_hold &= queue_write[q] == queue_read[q] + QUEUE_PTR_W'(queue_count[q]);
      queues_hold &= marks_agree(marked[q], queue_read[q], queue_write[q], queue_count[q]);
    end
  end

  // the watched slot: one place while held and none otherwise, its flags, and the frees and
  // misses that name it
  logic watched_unowed;
  logic places_hold;

  always_comb begin
    watched_unowed = in_burst && u_stage.cur_slot == watched;
    watched_unowed |= landing_lane && u_stage.landing_slot == watched;
    watched_unowed |= u_stage.cur_valid[0] && u_stage.cur[0].slot == watched;
    watched_unowed |= u_stage.cur_valid[1] && u_stage.cur[1].slot == watched;
    for (int i = 0; i < STAGE_SLOTS; i++) begin
      watched_unowed |= marked[0][i] && u_stage.g_ready[0].u_ready.storage[i] == watched;
      watched_unowed |= marked[1][i] && u_stage.g_ready[1].u_ready.storage[i] == watched;
    end
    for (int i = 0; i < MISS_DEPTH; i++) watched_unowed |= miss_marked[i] && miss_slot[i] == watched;

    places_hold = watched_seen == held[watched] && !watched_twice;
    if (waiting[watched]) places_hold &= owed[watched] && held[watched];
    if (late[watched]) places_hold &= !owed[watched] && !waiting[watched];
    if (watched_unowed) places_hold &= !owed[watched] && !late[watched];
    if (lane_free && lane_free_slot == watched) places_hold &= held[watched] && !waiting[watched];
    if (discard_free && discard_free_slot == watched) places_hold &= held[watched] && !waiting[watched];
    if (lane_free && discard_free) places_hold &= lane_free_slot != watched || discard_free_slot != watched;
    if (u_stage.miss_fire && u_stage.miss_slot == watched) begin
      places_hold &= held[watched] && !waiting[watched] && !owed[watched] && !late[watched];
      places_hold &= !(lane_free && lane_free_slot == watched) && !(discard_free && discard_free_slot == watched);
    end
  end

  // the same facts for every slot, which the watched slot stands for
  logic facts_hold;

  always_comb begin
    facts_hold = 1'b1;
    if (lane_free) facts_hold &= held[lane_free_slot] && !waiting[lane_free_slot];
    if (discard_free) facts_hold &= held[discard_free_slot] && !waiting[discard_free_slot];
    if (lane_free && discard_free) facts_hold &= lane_free_slot != discard_free_slot;
    if (u_stage.miss_fire) begin
      facts_hold &= held[u_stage.miss_slot] && !waiting[u_stage.miss_slot] && !owed[u_stage.miss_slot]
          && !late[u_stage.miss_slot];
      if (lane_free) facts_hold &= u_stage.miss_slot != lane_free_slot;
      if (discard_free) facts_hold &= u_stage.miss_slot != discard_free_slot;
    end
  end

  // counts of held and waiting slots, kept from the takes, frees, misses, fills and timeouts per
  // group of eight and by place, so that the solver relates two cycles in small steps rather
  // than over all slots at once
  logic [STAGE_SLOTS-1:0] pending_fill;
  logic [3:0] group_held[GROUPS];
  logic [3:0] group_waiting[GROUPS];
  logic [MODEL_W-1:0] group_total;
  logic [MODEL_W-1:0] waiting_total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_held <= '{default: '0};
      group_waiting <= '{default: '0};
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        group_held[g] <= group_held[g] + 4'(taken && taken_slot / 8 == STAGE_SLOT_W'(g))
            - 4'(lane_free && lane_free_slot / 8 == STAGE_SLOT_W'(g))
            - 4'(discard_free && discard_free_slot / 8 == STAGE_SLOT_W'(g));
        group_waiting[g] <= group_waiting[g] + 4'(u_stage.miss_fire && u_stage.miss_slot / 8 == STAGE_SLOT_W'(g))
            - 4'(u_stage.fill_in_time && fill_slot / 8 == STAGE_SLOT_W'(g))
            - 4'(u_stage.expire && u_stage.wheel_slot / 8 == STAGE_SLOT_W'(g));
      end
    end
  end

  // the held slots are also counted by where they are: in the burst being written, queued (in a
  // queue or waiting for a fill), or read (the descriptor read and the lanes)
  logic [MODEL_W-1:0] holders;
  logic [MODEL_W-1:0] queued;
  logic [MODEL_W-1:0] waits;
  logic [MODEL_W-1:0] reading;
  logic finish;
  logic pop;

  assign finish = beat_valid && beat_ready && beat_last;
  assign pop = u_stage.desc_read_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holders <= '0;
      queued <= '0;
      waits <= '0;
      reading <= '0;
    end else begin
      holders <= holders + MODEL_W'(taken) - MODEL_W'(lane_free) - MODEL_W'(discard_free);
      queued <= queued + MODEL_W'(finish) - MODEL_W'(pop);
      waits <= waits + MODEL_W'(u_stage.miss_fire) - MODEL_W'(u_stage.fill_in_time) - MODEL_W'(u_stage.expire);
      reading <= reading + MODEL_W'(pop) - MODEL_W'(lane_free) - MODEL_W'(discard_free);
    end
  end

  always_comb begin
    group_total = '0;
    waiting_total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_total += MODEL_W'(group_held[g]);
      waiting_total += MODEL_W'(group_waiting[g]);
    end
  end

  assign pending_fill = fill_owing ? STAGE_SLOTS'(1) << fill_slot : '0;

  logic places_counted;
  logic counts_hold;

  always_comb begin
    counts_hold = 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      counts_hold &= group_held[g] == count_group(held[8*g+:8]);
      counts_hold &= group_waiting[g] == count_group(waiting[8*g+:8]);
    end
    counts_hold &= holders == group_total;
    counts_hold &= waits == waiting_total;
    counts_hold &= holding == holders + MODEL_W'(returning);

    places_counted = holders == MODEL_W'(in_burst) + queued + reading;
    places_counted &= queued == MODEL_W'(queue_count[0]) + MODEL_W'(queue_count[1]) + MODEL_W'(queue_count[2])
        + MODEL_W'(u_stage.u_wheel.u_miss.used) + waits;
    places_counted &= reading == MODEL_W'(u_stage.landing) + MODEL_W'(u_stage.cur_valid[0])
        + MODEL_W'(u_stage.cur_valid[1]);
  end

  // flags of all slots
  logic flags_hold;

  always_comb begin
    flags_hold = (waiting & ~(owed & held)) == '0;
    flags_hold &= (late & (owed | waiting)) == '0;
    flags_hold &= owed == (tickets | pending_fill);
    flags_hold &= (tickets & pending_fill) == '0;
  end

  // room in the queues follows from the counts of the same cycle
  logic room_hold;

  always_comb begin
    room_hold = 1'b1;
    for (int q = 0; q < 3; q++) room_hold &= queue_next[q] <= (SLOT_COUNT_W + 1)'(STAGE_SLOTS);
  end

  // each job assumes the groups its step needs
  logic registers_before;
  logic queues_before;
  logic places_before;
  logic facts_before;
  logic counts_before;
  logic room_before;
  logic flags_before;
  logic counted_before;

  always_ff @(posedge clk) begin
    flags_before <= !rst_n || flags_hold;
    counted_before <= !rst_n || places_counted;
    registers_before <= !rst_n || registers_hold;
    queues_before <= !rst_n || queues_hold;
    places_before <= !rst_n || places_hold;
    facts_before <= !rst_n || facts_hold;
    counts_before <= !rst_n || counts_hold;
    room_before <= !rst_n || room_hold;
  end

  always_comb begin
    if (started) begin
      assume (registers_before && facts_before && counts_before && flags_before && counted_before);
`ifndef STAGE_COUNT_INVARIANTS
      assume (queues_before && places_before && room_before);
`endif
    end
    if (started && rst_n) begin
`ifdef STAGE_QUEUE_INVARIANTS
      // the count groups are proven without this job, so they may be assumed in the same cycle
      assume (counts_hold && places_counted);
      assert (registers_hold && queues_hold && room_hold && flags_hold);
`endif
`ifdef STAGE_PLACE_INVARIANTS
      assert (places_hold);
`endif
`ifdef STAGE_COUNT_INVARIANTS
      assert (counts_hold);
`endif
`ifdef STAGE_PLACE_COUNT_INVARIANTS
      assert (places_counted);
`endif
    end
  end
`endif

  always_comb begin
    if (started && rst_n) begin
`ifdef PROP_STAGE_TAKE
      if (taken) assert (!held[taken_slot] && !owed[taken_slot] && !late[taken_slot]);
      if (taken && taken_slot == watched) assert (!watched_seen);
      if (watched_pushes != '0) begin
        assert (watched_pushes == 3'd1 && !watched_in_queue);
        assert (held[watched] || (taken && taken_slot == watched));
      end
      if (lane_free && lane_free_slot == watched) assert (held[watched]);
      if (discard_free && discard_free_slot == watched) assert (held[watched]);
      if (lane_free && discard_free) assert (lane_free_slot != watched || discard_free_slot != watched);
      assert (watched_seen == held[watched] && !watched_twice);
      if (held[watched] && !waiting[watched] && (owed[watched] || late[watched])) assert (watched_discarding);
`endif
`ifdef PROP_STAGE_FREE
      assert (holding == MODEL_W'(held_count) + MODEL_W'(returning));
      if (miss_push_valid) assert (miss_push_ready);
`endif
`ifdef PROP_STAGE_COUNT
      assert (holders == MODEL_W'(in_burst) + queued + reading);
`endif
`ifdef PROP_STAGE_FLAGS
      assert ((waiting & ~(owed & held)) == '0);
      assert ((late & (owed | waiting)) == '0);
      assert (owed == (tickets | (fill_owing ? STAGE_SLOTS'(1) << fill_slot : '0)));
      for (int q = 0; q < 3; q++) assert (queue_next[q] <= (SLOT_COUNT_W + 1)'(STAGE_SLOTS));
      assert ((~held & owed & late) == '0);
      if (fill_owing) assert (owed[fill_slot]);
`endif
    end
  end
`endif
endmodule
