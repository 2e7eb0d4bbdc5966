module vgd_formal_tb
  import vgd_pkg::*;
(
    input logic clk
);
  // the bound checkers read the wrapper outputs that the stimulus does not
  /* verilator lint_off UNUSEDSIGNAL */
  localparam int unsigned FIFO_WIDTH = 8;
  localparam int unsigned FIFO_DEPTH = 3;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned ARB_WIDTH = 4;
  localparam int unsigned ARB_INDEX_W = $clog2(ARB_WIDTH);
  localparam int unsigned ARB_WAIT_W = $clog2(ARB_WIDTH + 1);
  localparam int unsigned EPOCH_COUNT_W = 3;
  localparam int unsigned EPOCH_MODEL_W = EPOCH_COUNT_W + 2;
  localparam int unsigned EPOCH_MAX = (1 << EPOCH_COUNT_W) - 1;
  localparam int unsigned ROB_BEATS = 8;
  localparam int unsigned ROB_INDEX_W = $clog2(ROB_BEATS);
  localparam int unsigned ROB_COUNT_W = $clog2(ROB_BEATS + 1);
  localparam int unsigned MAIN_TAGS = 32'(CONTROL_TAG_FIRST);
  localparam int unsigned SLOT_WIDTH = 3;
  localparam int unsigned SLOT_DEPTH = 8;
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOT_DEPTH + 1);
  localparam int unsigned PRQ_INDEX_W = $clog2(PRG_SLOTS);
  localparam int unsigned PRQ_TIMEOUT = 60;
  localparam int unsigned PRQ_PENDING = 16;
  localparam int unsigned COUNT_TAGS = 8;
  localparam int unsigned RCV_TAGS = 16;
  localparam int unsigned RESET_CYCLES = 4;

  int unsigned cycle;
  logic rst_n;

  // events seen, so that a run that never reached a case fails
  int unsigned fifo_watched;
  int unsigned arb_grants;
  int unsigned arb_long_waits;
  int unsigned epoch_advances;
  int unsigned epoch_full;
  int unsigned rob_beats;
  int unsigned rob_full;
  int unsigned rid_turns;
  int unsigned tag_turns;
  int unsigned cut_orders;
  int unsigned slot_heads;
  int unsigned prq_timeouts;
  int unsigned count_fences;
  int unsigned rcv_finds;
  int unsigned stage_takes;
  int unsigned stage_frees;
  int unsigned stage_late_releases;
  int unsigned sgl_restarts;
  int unsigned sgl_data_orders;
  int unsigned sgl_last_elems;

  // reset at the start and now and then
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    cycle = 0;
    rst_n = 1'b0;
  end

  always @(negedge clk) begin
    rst_n <= (cycle >= RESET_CYCLES) && ($urandom_range(4095) != 0);
  end

  // fifo
  logic fifo_push_valid;
  logic fifo_push_ready;
  logic [FIFO_WIDTH-1:0] fifo_push_data;
  logic fifo_pop_valid;
  logic fifo_pop_ready;
  logic [FIFO_WIDTH-1:0] fifo_pop_data;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic fifo_watch;
  logic [FIFO_COUNT_W-1:0] fifo_model_count;
  logic fifo_watching;
  logic [FIFO_COUNT_W-1:0] fifo_ahead;
  logic [FIFO_WIDTH-1:0] fifo_watched_data;

  always @(negedge clk) begin
    fifo_push_valid <= $urandom_range(99) < 60;
    fifo_push_data <= FIFO_WIDTH'($urandom);
    fifo_pop_ready <= $urandom_range(99) < 50;
    fifo_watch <= $urandom_range(99) < 30;
  end

  vgd_formal_fifo #(
      .WIDTH(FIFO_WIDTH),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(fifo_push_valid),
      .push_ready(fifo_push_ready),
      .push_data(fifo_push_data),
      .pop_valid(fifo_pop_valid),
      .pop_ready(fifo_pop_ready),
      .pop_data(fifo_pop_data),
      .count(fifo_count),
      .watch(fifo_watch),
      .model_count(fifo_model_count),
      .watching(fifo_watching),
      .ahead(fifo_ahead),
      .watched_data(fifo_watched_data)
  );

  // arbiter, each request held until it is granted and taken
  logic [ARB_WIDTH-1:0] arb_request;
  logic arb_advance;
  logic [ARB_WIDTH-1:0] arb_grant;
  logic [ARB_INDEX_W-1:0] arb_grant_index;
  logic arb_grant_valid;
  logic [ARB_WIDTH-1:0][ARB_WAIT_W-1:0] arb_waited;

  always @(negedge clk) begin
    arb_advance <= $urandom_range(99) < 70;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arb_request <= '0;
    end else begin
      for (int r = 0; r < ARB_WIDTH; r++) begin
        if (arb_advance && arb_grant[r]) arb_request[r] <= $urandom_range(99) < 50;
        else if (!arb_request[r]) arb_request[r] <= $urandom_range(99) < 40;
      end
    end
  end

  vgd_formal_arbiter #(
      .WIDTH(ARB_WIDTH)
  ) u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(arb_request),
      .advance(arb_advance),
      .grant(arb_grant),
      .grant_index(arb_grant_index),
      .grant_valid(arb_grant_valid),
      .waited(arb_waited)
  );

  // epoch counters, releasing only what was counted
  logic count_lookup;
  logic count_fill;
  logic count_record;
  logic count_read_lookup;
  logic count_read_answer;
  logic release_valid[5];
  logic [EPOCH_W-1:0] release_epoch[5];
  logic epoch_advance;
  logic [EPOCH_W-1:0] epoch;
  logic [NUM_EPOCHS-1:0] epoch_idle;
  logic [NUM_EPOCHS-1:0][EPOCH_COUNT_W-1:0] epoch_count;
  logic [NUM_EPOCHS-1:0][EPOCH_COUNT_W-1:0] epoch_read_count;
  logic [NUM_EPOCHS-1:0][EPOCH_MODEL_W-1:0] outstanding;
  logic [NUM_EPOCHS-1:0][EPOCH_MODEL_W-1:0] read_outstanding;
  logic [NUM_EPOCHS-1:0][EPOCH_MODEL_W-1:0] outstanding_next;
  logic [NUM_EPOCHS-1:0][EPOCH_MODEL_W-1:0] read_outstanding_next;
  logic [NUM_EPOCHS-1:0][1:0] released;
  logic [NUM_EPOCHS-1:0][2:0] read_released;
  logic [EPOCH_W-1:0] last_epoch;
  logic last_advance;
  logic last_running;

  // ports 0 to 2 release inbound accesses, 3 and 4 write-path ones
  always @(negedge clk) begin
    int   budget[2] [NUM_EPOCHS];
    int   space [2];
    logic adds  [5];

    for (int e = 0; e < NUM_EPOCHS; e++) begin
      budget[0][e] = int'(outstanding[e]) - int'(released[e]);
      budget[1][e] = int'(read_outstanding[e]);
    end
    // write and record releases leave the counters a cycle late, so their room is known now
    space[0] = EPOCH_MAX - budget[0][epoch];
    for (int port = 0; port < 5; port++) begin
      int set;
      int e;
      set = (port < 3) ? 0 : 1;
      e   = $urandom_range(NUM_EPOCHS - 1);
      release_epoch[port] <= EPOCH_W'(e);
      release_valid[port] <= 1'b0;
      if ($urandom_range(99) < 45 && budget[set][e] > 0) begin
        release_valid[port] <= 1'b1;
        budget[set][e]--;
      end
    end
    space[1] = EPOCH_MAX - budget[1][epoch];
    for (int add = 0; add < 5; add++) begin
      int set;
      set = (add < 3) ? 0 : 1;
      adds[add] = 1'b0;
      if ($urandom_range(99) < 35 && space[set] > 0) begin
        adds[add] = 1'b1;
        space[set]--;
      end
    end
    count_lookup <= adds[0];
    count_fill <= adds[1];
    count_record <= adds[2];
    count_read_lookup <= adds[3];
    count_read_answer <= adds[4];
    epoch_advance <= $urandom_range(99) < 20;
  end

  vgd_formal_epoch #(
      .COUNT_W(EPOCH_COUNT_W)
  ) u_epoch (
      .clk(clk),
      .rst_n(rst_n),
      .count_lookup(count_lookup),
      .count_fill(count_fill),
      .count_record(count_record),
      .count_read_lookup(count_read_lookup),
      .count_read_answer(count_read_answer),
      // the walker's counts and releases stay idle here; the epoch proofs take them free
      .count_walk(1'b0),
      .release_mem(release_valid[0]),
      .release_mem_epoch(release_epoch[0]),
      .release_up(release_valid[1]),
      .release_up_epoch(release_epoch[1]),
      .release_record(release_valid[2]),
      .release_record_epoch(release_epoch[2]),
      .release_read_mem(release_valid[3]),
      .release_read_mem_epoch(release_epoch[3]),
      .release_read_up(release_valid[4]),
      .release_read_up_epoch(release_epoch[4]),
      .release_walk_mem(1'b0),
      .release_walk_mem_epoch('0),
      .release_walk_up(1'b0),
      .release_walk_up_epoch('0),
      .advance(epoch_advance),
      .epoch(epoch),
      .epoch_idle(epoch_idle),
      .count(epoch_count),
      .read_count(epoch_read_count),
      .outstanding(outstanding),
      .read_outstanding(read_outstanding),
      .outstanding_next(outstanding_next),
      .read_outstanding_next(read_outstanding_next),
      .released(released),
      .read_released(read_released),
      .last_epoch(last_epoch),
      .last_advance(last_advance),
      .last_running(last_running)
  );

  // reorder buffer, filling allocated beats in random order
  logic rob_alloc_valid;
  logic rob_alloc_ready;
  logic [S_ID_W-1:0] rob_alloc_id;
  logic [1:0] rob_alloc_len;
  logic rob_alloc_refused;
  logic [ROB_INDEX_W-1:0] rob_alloc_index;
  logic [2:0] rob_fill_valid;
  logic [2:0][ROB_INDEX_W-1:0] rob_fill_index;
  logic [1:0][DATA_W-1:0] rob_fill_data;
  logic [2:0][1:0] rob_fill_resp;
  logic rob_beat_valid;
  logic rob_beat_ready;
  wrp_beat_t rob_beat;
  logic rob_empty;
  logic [ROB_BEATS-1:0] rob_allocated;
  logic [ROB_BEATS-1:0] rob_filled;
  logic [ROB_BEATS-1:0][S_ID_W-1:0] rob_model_id;
  logic [ROB_BEATS-1:0] rob_model_last;
  logic [ROB_BEATS-1:0] rob_model_refused;
  logic [ROB_BEATS-1:0][1:0] rob_model_resp;
  logic [ROB_INDEX_W-1:0] rob_model_tail;
  logic [ROB_INDEX_W-1:0] rob_model_head;
  logic rob_alloc_fits;
  logic [2:0] rob_fill_allowed;
  logic [2:0] rob_stall_cycles;
  logic [ROB_COUNT_W-1:0] rob_model_used;

  always @(negedge clk) begin
    logic [ROB_BEATS-1:0] taken;

    rob_alloc_valid <= $urandom_range(99) < 50;
    rob_alloc_id <= S_ID_W'($urandom);
    rob_alloc_len <= 2'($urandom);
    rob_alloc_refused <= $urandom_range(99) < 10;
    rob_beat_ready <= $urandom_range(99) < 70;
    taken = '0;
    for (int p = 0; p < 3; p++) begin
      int start;
      rob_fill_valid[p] <= 1'b0;
      rob_fill_index[p] <= '0;
      rob_fill_resp[p]  <= 2'($urandom);
      start = $urandom_range(ROB_BEATS - 1);
      if ($urandom_range(99) < 40) begin
        for (int step = 0; step < ROB_BEATS; step++) begin
          int e;
          e = (start + step) % ROB_BEATS;
          if (!taken[e] && rob_allocated[e] && !rob_filled[e]) begin
            rob_fill_valid[p] <= 1'b1;
            rob_fill_index[p] <= ROB_INDEX_W'(e);
            taken[e] = 1'b1;
            break;
          end
        end
      end
    end
    for (int b = 0; b < 2; b++) begin
      for (int word = 0; word < DATA_W / 32; word++) begin
        rob_fill_data[b][word*32+:32] <= $urandom;
      end
    end
  end

  vgd_formal_rob #(
      .BEATS(ROB_BEATS)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(rob_alloc_valid),
      .alloc_ready(rob_alloc_ready),
      .alloc_id(rob_alloc_id),
      .alloc_len(rob_alloc_len),
      .alloc_refused(rob_alloc_refused),
      .alloc_index(rob_alloc_index),
      .fill_valid(rob_fill_valid),
      .fill_index(rob_fill_index),
      .fill_data(rob_fill_data),
      .fill_resp(rob_fill_resp),
      .beat_valid(rob_beat_valid),
      .beat_ready(rob_beat_ready),
      .beat(rob_beat),
      .empty(rob_empty),
      .allocated(rob_allocated),
      .filled(rob_filled),
      .model_id(rob_model_id),
      .model_last(rob_model_last),
      .model_refused(rob_model_refused),
      .model_resp(rob_model_resp),
      .model_tail(rob_model_tail),
      .model_head(rob_model_head),
      .model_used(rob_model_used),
      .alloc_fits(rob_alloc_fits),
      .fill_allowed(rob_fill_allowed),
      .stall_cycles(rob_stall_cycles)
  );

  // rid pool, giving back random held rids
  logic rid_init_done;
  logic rid_take_valid;
  logic rid_take;
  logic [RID_W-1:0] rid_take_rid;
  logic rid_give;
  logic [RID_W-1:0] rid_give_rid;
  logic [RID_W:0] rid_free_count;
  logic [RID_W-1:0] rid_watch;
  logic [NUM_RIDS-1:0] rid_owned;
  logic [RID_W-1:0] rid_watched;
  logic [RID_W:0] rid_ahead;
  logic [RID_W:0] rid_model_free;

  always @(negedge clk) begin
    int start;

    rid_take <= rid_take_valid && $urandom_range(99) < 50;
    rid_watch <= RID_W'($urandom);
    rid_give <= 1'b0;
    rid_give_rid <= '0;
    start = $urandom_range(NUM_RIDS - 1);
    if (rst_n && $urandom_range(99) < 48) begin
      for (int step = 0; step < NUM_RIDS; step++) begin
        int r;
        r = (start + step) % NUM_RIDS;
        if (rid_owned[r]) begin
          rid_give <= 1'b1;
          rid_give_rid <= RID_W'(r);
          break;
        end
      end
    end
  end

  vgd_formal_rid u_rid (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(rid_init_done),
      .take_valid(rid_take_valid),
      .take(rid_take),
      .take_rid(rid_take_rid),
      .give(rid_give),
      .give_rid(rid_give_rid),
      .free_count(rid_free_count),
      .watch_rid(rid_watch),
      .owned(rid_owned),
      .watched(rid_watched),
      .ahead(rid_ahead),
      .model_free(rid_model_free)
  );

  // splitter tags: one commit a cycle, frees and renewals of held tags
  logic tag_ready;
  logic tag_free_valid;
  logic tag_free_ready;
  logic [TAG_W-1:0] tag_free_tag;
  logic tag_main_valid;
  logic tag_main_pending;
  logic [TAG_W-1:0] tag_main_tag;
  logic [GEN_W-1:0] tag_main_generation;
  logic tag_control_valid;
  logic [TAG_W-1:0] tag_control_tag;
  logic [GEN_W-1:0] tag_control_generation;
  logic tag_take_main;
  logic tag_take_control;
  logic tag_renew;
  logic [TAG_W-1:0] tag_renew_tag;
  logic [GEN_W-1:0] tag_renew_generation;
  logic tag_control_freed;
  logic [TAG_W-1:0] tag_watch;
  logic [NUM_TAGS-1:0] tag_owned;
  logic [TAG_W-1:0] tag_watched;
  logic tag_watched_main;
  logic [TAG_W:0] tag_ahead;
  logic [TAG_W:0] tag_main_free;
  logic [GEN_W-1:0] tag_held_generation;
  logic [GEN_W-1:0] tag_next_generation;

  always @(negedge clk) begin
    int pick;
    int start;
    int found[2];

    tag_watch <= ($urandom_range(1) == 0) ? TAG_W'(MAIN_TAGS + $urandom_range(NUM_TAGS - MAIN_TAGS - 1))
        : TAG_W'($urandom_range(MAIN_TAGS - 1));
    found[0] = -1;
    found[1] = -1;
    for (int k = 0; k < 2; k++) begin
      start = $urandom_range(NUM_TAGS - 1);
      for (int step = 0; step < NUM_TAGS; step++) begin
        int t;
        t = (start + step) % NUM_TAGS;
        if (tag_owned[t] && t != found[0]) begin
          found[k] = t;
          break;
        end
      end
    end
    pick = $urandom_range(99);
    tag_take_main <= 1'b0;
    tag_take_control <= 1'b0;
    tag_renew <= 1'b0;
    tag_renew_tag <= '0;
    tag_renew_generation <= GEN_W'($urandom);
    if (rst_n && pick < 45 && tag_main_valid) tag_take_main <= 1'b1;
    else if (rst_n && pick < 55 && tag_control_valid) tag_take_control <= 1'b1;
    else if (rst_n && pick < 60 && found[1] >= 0) begin
      tag_renew <= 1'b1;
      tag_renew_tag <= TAG_W'(found[1]);
    end
    tag_free_valid <= rst_n && found[0] >= 0 && $urandom_range(99) < 44;
    tag_free_tag <= (found[0] >= 0) ? TAG_W'(found[0]) : '0;
  end

  vgd_formal_tags u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .ready(tag_ready),
      .free_valid(tag_free_valid),
      .free_ready(tag_free_ready),
      .free_tag(tag_free_tag),
      .main_valid(tag_main_valid),
      .main_pending(tag_main_pending),
      .main_tag(tag_main_tag),
      .main_generation(tag_main_generation),
      .control_valid(tag_control_valid),
      .control_tag(tag_control_tag),
      .control_generation(tag_control_generation),
      .take_main(tag_take_main),
      .take_control(tag_take_control),
      .renew(tag_renew),
      .renew_tag(tag_renew_tag),
      .renew_generation(tag_renew_generation),
      .control_freed(tag_control_freed),
      .watch_tag(tag_watch),
      .owned(tag_owned),
      .watched(tag_watched),
      .watched_main(tag_watched_main),
      .ahead(tag_ahead),
      .main_free(tag_main_free),
      .held_generation(tag_held_generation),
      .next_generation(tag_next_generation)
  );

  // splitter outputs: a cut and its command together, lone cuts and replays
  logic cut_push;
  cut_t cut_data;
  logic cut_room;
  logic command_push;
  logic command_after_cut;
  command_t command_data;
  logic command_room;
  logic cut_valid;
  logic cut_ready;
  cut_t cut_out;
  logic command_valid;
  logic command_ready;
  command_t command_out;
  logic [1:0] cut_flags;
  logic [1:0] cut_queued;
  logic [2:0] cut_ahead;

  always @(negedge clk) begin
    int pick;

    pick = $urandom_range(99);
    cut_push <= 1'b0;
    command_push <= 1'b0;
    command_after_cut <= 1'b0;
    cut_data <= cut_t'({$urandom, $urandom});
    command_data <= command_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    if (rst_n && pick < 40 && cut_room && command_room) begin
      cut_push <= 1'b1;
      command_push <= 1'b1;
      command_after_cut <= 1'b1;
      cut_data.command <= 1'b1;
    end else if (rst_n && pick < 55 && cut_room) begin
      cut_push <= 1'b1;
      cut_data.command <= 1'b0;
    end else if (rst_n && pick < 70 && command_room) begin
      command_push <= 1'b1;
    end
    cut_ready <= $urandom_range(99) < 40;
    command_ready <= $urandom_range(99) < 70;
  end

  vgd_formal_cut u_cut (
      .clk(clk),
      .rst_n(rst_n),
      .cut_push(cut_push),
      .cut_data(cut_data),
      .cut_room(cut_room),
      .command_push(command_push),
      .command_after_cut(command_after_cut),
      .command_data(command_data),
      .command_room(command_room),
      .cut_valid(cut_valid),
      .cut_ready(cut_ready),
      .cut_out(cut_out),
      .command_valid(command_valid),
      .command_ready(command_ready),
      .command_out(command_out),
      .flags(cut_flags),
      .queued(cut_queued),
      .cuts_ahead(cut_ahead)
  );

  // inbound slot queue, never pushed past its depth
  logic slot_first_valid;
  logic [SLOT_WIDTH-1:0] slot_first_data;
  logic slot_second_valid;
  logic [SLOT_WIDTH-1:0] slot_second_data;
  logic slot_pop_valid;
  logic slot_pop_ready;
  logic [SLOT_WIDTH-1:0] slot_pop_data;
  logic [SLOT_COUNT_W-1:0] slot_count;
  logic [1:0] slot_watch;
  logic [SLOT_COUNT_W-1:0] slot_model_count;
  logic slot_watching;
  logic [SLOT_COUNT_W-1:0] slot_ahead;
  logic [SLOT_WIDTH-1:0] slot_watched_data;

  always @(negedge clk) begin
    int space;
    logic pop_ready;
    logic first;
    logic second;

    pop_ready = $urandom_range(99) < 50;
    space = int'(SLOT_DEPTH) - int'(slot_model_count) + int'(pop_ready && slot_pop_valid);
    first = $urandom_range(99) < 45 && space > 0;
    second = $urandom_range(99) < 35 && space > int'(first);
    slot_pop_ready <= pop_ready;
    slot_first_valid <= first;
    slot_second_valid <= second;
    slot_first_data <= SLOT_WIDTH'($urandom);
    slot_second_data <= SLOT_WIDTH'($urandom);
    slot_watch <= ($urandom_range(99) < 30) ? 2'($urandom) : 2'b00;
  end

  vgd_formal_slots #(
      .WIDTH(SLOT_WIDTH),
      .DEPTH(SLOT_DEPTH)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .first_valid(slot_first_valid),
      .first_data(slot_first_data),
      .second_valid(slot_second_valid),
      .second_data(slot_second_data),
      .pop_valid(slot_pop_valid),
      .pop_ready(slot_pop_ready),
      .pop_data(slot_pop_data),
      .count(slot_count),
      .watch(slot_watch),
      .model_count(slot_model_count),
      .watching(slot_watching),
      .ahead(slot_ahead),
      .watched_data(slot_watched_data)
  );

  // page requests, answered late, early or never by the agent
  logic prq_req_valid;
  logic prq_req_ready;
  page_req_t prq_req_data;
  logic prq_rsp_valid;
  logic prq_rsp_ready;
  page_rsp_t prq_rsp_data;
  logic prq_record_req_valid;
  logic prq_record_req_ready;
  page_req_t prq_record_req_data;
  logic prq_record_rsp_valid;
  logic prq_record_rsp_ready;
  page_rsp_t prq_record_rsp_data;
  logic prq_valid;
  logic prq_ready;
  ats_prq_t prq;
  logic prgrsp_valid;
  logic prgrsp_ready;
  ats_prgrsp_t prgrsp;
  logic prq_timeout_event;
  logic prq_drop_event;
  logic prq_pending;
  logic [PRQ_INDEX_W-1:0] prq_watch;
  logic [PRQ_INDEX_W-1:0] prq_watched;
  logic prq_watched_sent;
  logic [33:0] prq_elapsed;
  logic prq_watched_waiting;
  logic [PRQ_PENDING-1:0] answer_used;
  ats_prgrsp_t answer[PRQ_PENDING];
  int unsigned answer_due[PRQ_PENDING];
  int answer_pick;

  always @(negedge clk) begin
    prq_req_valid <= $urandom_range(99) < 30;
    prq_req_data <= page_req_t'({$urandom, $urandom, $urandom});
    prq_ready <= $urandom_range(99) < 70;
    prq_rsp_ready <= $urandom_range(99) < 60;
    prq_record_req_valid <= $urandom_range(99) < 20;
    prq_record_req_data <= page_req_t'({$urandom, $urandom, $urandom});
    prq_record_rsp_ready <= $urandom_range(99) < 60;
    prq_watch <= PRQ_INDEX_W'($urandom);
    answer_pick = -1;
    for (int a = 0; a < PRQ_PENDING; a++) begin
      if (answer_pick < 0 && answer_used[a] && answer_due[a] <= cycle) answer_pick = a;
    end
    prgrsp_valid <= 1'b0;
    if (answer_pick >= 0) begin
      prgrsp_valid <= 1'b1;
      prgrsp <= answer[answer_pick];
    end else if ($urandom_range(99) < 2) begin
      prgrsp_valid <= 1'b1;
      prgrsp <= ats_prgrsp_t'({$urandom, $urandom});
    end
  end

  // a sent request is answered after 1 to 100 cycles, or not at all
  always @(posedge clk) begin
    if (!rst_n) begin
      answer_used <= '0;
    end else begin
      if (prgrsp_valid && prgrsp_ready && answer_pick >= 0) answer_used[answer_pick] <= 1'b0;
      if (prq_valid && prq_ready && $urandom_range(99) < 60) begin
        for (int a = 0; a < PRQ_PENDING; a++) begin
          if (!answer_used[a] && a != answer_pick) begin
            answer_used[a] <= 1'b1;
            answer[a].prg_index <= prq.prg_index;
            answer[a].pasid <= prq.pasid;
            answer[a].code <= ($urandom_range(99) < 80) ? 4'd0 : 4'($urandom);
            answer_due[a] <= cycle + $urandom_range(1, 100);
            break;
          end
        end
      end
    end
  end

  vgd_formal_prq u_prq (
      .clk(clk),
      .rst_n(rst_n),
      .prg_credits((PRG_W + 1)'(8)),
      .prg_timeout(32'(PRQ_TIMEOUT)),
      .page_req_valid(prq_req_valid),
      .page_req_ready(prq_req_ready),
      .page_req_data(prq_req_data),
      .page_rsp_valid(prq_rsp_valid),
      .page_rsp_ready(prq_rsp_ready),
      .page_rsp_data(prq_rsp_data),
      .record_page_req_valid(prq_record_req_valid),
      .record_page_req_ready(prq_record_req_ready),
      .record_page_req_data(prq_record_req_data),
      .record_page_rsp_valid(prq_record_rsp_valid),
      .record_page_rsp_ready(prq_record_rsp_ready),
      .record_page_rsp_data(prq_record_rsp_data),
      .ats_prq_valid(prq_valid),
      .ats_prq_ready(prq_ready),
      .ats_prq(prq),
      .ats_prgrsp_valid(prgrsp_valid),
      .ats_prgrsp_ready(prgrsp_ready),
      .ats_prgrsp(prgrsp),
      .timeout_event(prq_timeout_event),
      .drop_event(prq_drop_event),
      .pending(prq_pending),
      .watch_group(prq_watch),
      .watched(prq_watched),
      .watched_sent(prq_watched_sent),
      .elapsed(prq_elapsed),
      .watched_waiting(prq_watched_waiting)
  );

  // outstanding-write counters on eight tags: commands, counted writes, B responses and fences
  logic count_tag_write;
  logic [TAG_W-1:0] count_write_tag;
  logic count_abort_valid;
  cid_t count_abort;
  logic count_inc;
  logic [TAG_W-1:0] count_inc_tag;
  logic count_pending;
  logic count_fence_lookup_fenced;
  logic count_fence_waiting;
  logic count_arm_valid;
  logic count_arm_ready;
  logic [TAG_W-1:0] count_arm_tag;
  logic [2:0] count_dec_valid;
  logic [2:0] count_dec_ready;
  logic [2:0][TAG_W-1:0] count_dec_tag;
  logic [2:0] count_dec_mark;
  logic count_done_valid;
  logic count_done_ready;
  logic [TAG_W-1:0] count_done_tag;
  logic count_done_replay;
  logic count_replay_mark;
  logic count_busy;
  logic [TAG_W-1:0] count_watch;
  logic [TAG_W-1:0] count_watched;
  logic count_live;
  logic count_fenced;
  logic [OUTSTANDING_W:0] count_outstanding;
  logic [1:0] count_dec_waiting;
  logic [COUNT_TAGS-1:0] cmd_live;
  logic [COUNT_TAGS-1:0] cmd_fenced;
  int cmd_outstanding[COUNT_TAGS];
  logic [2:0] count_dec_taken;

  always @(negedge clk) begin
    int t;
    int claimed[COUNT_TAGS];

    count_watch <= TAG_W'($urandom_range(COUNT_TAGS - 1));
    count_pending <= $urandom_range(99) < 10;
    count_done_ready <= $urandom_range(99) < 70;
    count_abort_valid <= $urandom_range(99) < 1;
    count_abort <= cid_t'($urandom);

    t = $urandom_range(COUNT_TAGS - 1);
    count_tag_write <= rst_n && !cmd_live[t] && $urandom_range(99) < 20;
    count_write_tag <= TAG_W'(t);

    t = $urandom_range(COUNT_TAGS - 1);
    count_inc <= rst_n && cmd_live[t] && !cmd_fenced[t] && $urandom_range(99) < 40
        && cmd_outstanding[t] < (1 << OUTSTANDING_W) - 2;
    count_inc_tag <= TAG_W'(t);

    if (!(count_arm_valid && !count_arm_ready)) begin
      t = $urandom_range(COUNT_TAGS - 1);
      count_arm_valid <= rst_n && cmd_live[t] && !cmd_fenced[t] && $urandom_range(99) < 10;
      count_arm_tag <= TAG_W'(t);
    end

    // a B response is claimed by its source until taken
    for (int u = 0; u < COUNT_TAGS; u++) claimed[u] = 0;
    for (int s = 0; s < 3; s++) begin
      if (count_dec_valid[s] && !count_dec_taken[s]) claimed[count_dec_tag[s]]++;
    end
    for (int s = 0; s < 3; s++) begin
      if (!(count_dec_valid[s] && !count_dec_taken[s])) begin
        t = $urandom_range(COUNT_TAGS - 1);
        count_dec_valid[s] <= 1'b0;
        if (rst_n && cmd_outstanding[t] - claimed[t] > 0 && $urandom_range(99) < 50) begin
          count_dec_valid[s] <= 1'b1;
          count_dec_tag[s] <= TAG_W'(t);
          claimed[t]++;
        end
        count_dec_mark[s] <= $urandom_range(99) < 5;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_live <= '0;
      cmd_fenced <= '0;
      for (int u = 0; u < COUNT_TAGS; u++) cmd_outstanding[u] <= 0;
      count_arm_valid <= 1'b0;
      count_dec_valid <= '0;
      count_dec_taken <= '0;
    end else begin
      count_dec_taken <= count_dec_valid & count_dec_ready;
      for (int u = 0; u < COUNT_TAGS; u++) begin
        int change;
        change = 0;
        if (count_inc && count_inc_tag == TAG_W'(u)) change++;
        for (int s = 0; s < 3; s++) begin
          if (count_dec_valid[s] && count_dec_ready[s] && count_dec_tag[s] == TAG_W'(u)) change--;
        end
        cmd_outstanding[u] <= cmd_outstanding[u] + change;
        if (count_tag_write && count_write_tag == TAG_W'(u)) begin
          cmd_live[u] <= 1'b1;
          cmd_fenced[u] <= 1'b0;
          cmd_outstanding[u] <= 0;
        end
        if (count_arm_valid && count_arm_ready && count_arm_tag == TAG_W'(u)) cmd_fenced[u] <= 1'b1;
        if (count_done_valid && count_done_ready && count_done_tag == TAG_W'(u)) cmd_live[u] <= 1'b0;
      end
    end
  end

  vgd_formal_count u_count (
      .clk(clk),
      .rst_n(rst_n),
      .tag_write_valid(count_tag_write),
      .tag_write_tag(count_write_tag),
      .tag_write_drive('0),
      .tag_write_generation(GEN_W'($urandom)),
      .abort_valid(count_abort_valid),
      .abort(count_abort),
      .inc_valid(count_inc),
      .inc_tag(count_inc_tag),
      .count_pending(count_pending),
      .fence_lookup_tag('0),
      .fence_lookup_fenced(count_fence_lookup_fenced),
      .fence_waiting(count_fence_waiting),
      .fence_arm_valid(count_arm_valid),
      .fence_arm_ready(count_arm_ready),
      .fence_arm_tag(count_arm_tag),
      .dec_valid(count_dec_valid),
      .dec_ready(count_dec_ready),
      .dec_tag(count_dec_tag),
      .dec_mark(count_dec_mark),
      .fence_done_valid(count_done_valid),
      .fence_done_ready(count_done_ready),
      .fence_done_tag(count_done_tag),
      .fence_done_replay(count_done_replay),
      .replay_mark(count_replay_mark),
      .busy(count_busy),
      .watch_tag(count_watch),
      .watched(count_watched),
      .live_model(count_live),
      .fenced_model(count_fenced),
      .outstanding(count_outstanding),
      .dec_waiting(count_dec_waiting)
  );

  // recovery unit: commands on sixteen tags, each completed 1 to 600 cycles after placement and
  // freed a few cycles later; events are taken slowly
  logic [NUM_DRIVES-1:0] rcv_enable;
  logic [NUM_DRIVES-1:0][3:0] rcv_acl;
  logic [NUM_DRIVES-1:0][31:0] rcv_timeout;
  logic rcv_command_valid;
  logic rcv_command_ready;
  command_t rcv_command;
  logic rcv_free_valid;
  logic rcv_free_ready;
  logic [TAG_W-1:0] rcv_free_tag;
  logic rcv_seen_valid;
  logic [TAG_W-1:0] rcv_seen_tag;
  logic rcv_admin_ready;
  logic rcv_recovery_ready;
  logic rcv_mark_ready;
  logic [NUM_DRIVES-1:0] rcv_contained;
  logic rcv_timeout_event;
  logic rcv_idle;
  logic [TAG_W-1:0] rcv_watch;
  logic [TAG_W-1:0] rcv_watched;
  logic rcv_live;
  logic rcv_watching;
  logic rcv_clean;
  logic [DRIVE_W-1:0] rcv_watched_drive;
  logic [32:0] rcv_elapsed;
  logic [31:0] rcv_watched_timeout;
  logic rcv_found;
  logic [RCV_TAGS-1:0] tag_live;
  logic [RCV_TAGS-1:0] tag_seen;
  int unsigned tag_due[RCV_TAGS];

  always_comb begin
    for (int d = 0; d < NUM_DRIVES; d++) begin
      rcv_enable[d] = 1'b1;
      rcv_acl[d] = 4'(d);
      rcv_timeout[d] = (d == 1) ? 32'd0 : 32'(150 + 50 * d);
    end
  end

  always @(negedge clk) begin
    int t;

    t = $urandom_range(RCV_TAGS - 1);
    rcv_command_valid <= rst_n && !tag_live[t] && $urandom_range(99) < 20;
    rcv_command <= command_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    rcv_command.tag <= TAG_W'(t);
    rcv_command.drive <= DRIVE_W'($urandom);
    rcv_command_ready <= $urandom_range(99) < 80;
    rcv_seen_valid <= 1'b0;
    rcv_free_valid <= 1'b0;
    for (int u = 0; u < RCV_TAGS; u++) begin
      if (rst_n && tag_live[u] && !tag_seen[u] && tag_due[u] <= cycle && !rcv_seen_valid) begin
        rcv_seen_valid <= 1'b1;
        rcv_seen_tag <= TAG_W'(u);
      end
    end
    t = $urandom_range(RCV_TAGS - 1);
    if (rst_n && tag_live[t] && tag_seen[t] && tag_due[t] + 4 <= cycle) begin
      rcv_free_valid <= 1'b1;
      rcv_free_tag <= TAG_W'(t);
    end
    rcv_free_ready <= $urandom_range(99) < 70;
    rcv_admin_ready <= $urandom_range(99) < 50;
    rcv_recovery_ready <= $urandom_range(99) < 5;
    rcv_mark_ready <= $urandom_range(99) < 5;
    rcv_watch <= TAG_W'($urandom_range(RCV_TAGS - 1));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_live <= '0;
      tag_seen <= '0;
    end else begin
      if (rcv_command_valid && rcv_command_ready) begin
        tag_live[rcv_command.tag] <= 1'b1;
        tag_seen[rcv_command.tag] <= 1'b0;
        tag_due[rcv_command.tag] <= cycle + $urandom_range(1, 600);
      end
      if (rcv_seen_valid) tag_seen[rcv_seen_tag] <= 1'b1;
      if (rcv_free_valid && rcv_free_ready) tag_live[rcv_free_tag] <= 1'b0;
    end
  end

  vgd_formal_rcv u_rcv (
      .clk(clk),
      .rst_n(rst_n),
      .drive_enable(rcv_enable),
      .drive_acl(rcv_acl),
      .drive_timeout(rcv_timeout),
      .command_valid(rcv_command_valid),
      .command_ready(rcv_command_ready),
      .command_data(rcv_command),
      .tag_free_valid(rcv_free_valid),
      .tag_free_ready(rcv_free_ready),
      .tag_free_tag(rcv_free_tag),
      .cqe_seen_valid(rcv_seen_valid),
      .cqe_seen_tag(rcv_seen_tag),
      .abort_cqe_valid(1'b0),
      .abort_cqe_data('0),
      .mailbox_valid(1'b0),
      .mailbox_data('0),
      .admin_ready(rcv_admin_ready),
      .recovery_ready(rcv_recovery_ready),
      .abort_mark_ready(rcv_mark_ready),
      .contained(rcv_contained),
      .timeout_event(rcv_timeout_event),
      .idle(rcv_idle),
      .watch_tag(rcv_watch),
      .watched(rcv_watched),
      .live_model(rcv_live),
      .watching(rcv_watching),
      .clean(rcv_clean),
      .watched_drive(rcv_watched_drive),
      .elapsed(rcv_elapsed),
      .watched_timeout(rcv_watched_timeout),
      .found(rcv_found)
  );

  // inbound staging: bursts of one to four beats, and an ATC that answers each miss after 1 to
  // 40 cycles or, for one miss in ten, after 250 to 300 cycles, past the staging timeout
  localparam int unsigned STAGE_SLOTS = vgd_inb_pkg::STAGE_SLOTS;
  localparam int unsigned STAGE_SLOT_W = vgd_inb_pkg::STAGE_SLOT_W;
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_SLOTS + 1);
  localparam int unsigned STAGE_OUT_W = $clog2(vgd_inb_pkg::OUT_BEATS + 1);
  localparam int unsigned STAGE_WATCHED = 8;

  logic stage_beat_valid;
  logic stage_beat_ready;
  logic stage_beat_first;
  logic stage_beat_last;
  logic [DATA_W-1:0] stage_beat_data;
  vgd_inb_pkg::decided_t stage_burst;
  logic [1:0] stage_beat_number;
  logic stage_miss_valid;
  logic stage_miss_ready;
  inbound_miss_t stage_miss;
  logic stage_fill_valid;
  inbound_fill_t stage_fill;
  logic stage_late_valid;
  logic stage_late_ready;
  logic [EPOCH_W-1:0] stage_late_epoch;
  logic stage_start_valid[2];
  logic stage_start_ready[2];
  logic [ADDR_W-1:0] stage_start_addr;
  logic [LEN_W-1:0] stage_start_len;
  logic [TAG_W-1:0] stage_start_tag;
  logic [EPOCH_W-1:0] stage_start_epoch;
  logic stage_out_valid[2];
  logic [STAGE_OUT_W-1:0] stage_out_count[2];
  logic [DATA_W-1:0] stage_out_data;
  logic [STRB_W-1:0] stage_out_strb;
  logic stage_out_last;
  logic stage_discard_valid;
  logic stage_discard_ready;
  logic [TAG_W-1:0] stage_discard_tag;
  logic stage_busy;
  logic [STAGE_SLOT_W-1:0] stage_watch;
  logic [STAGE_SLOTS-1:0] stage_held;
  logic [STAGE_SLOTS-1:0] stage_owed;
  logic [STAGE_SLOTS-1:0] stage_waiting;
  logic [STAGE_SLOTS-1:0] stage_late;
  logic stage_taken;
  logic [STAGE_SLOT_W-1:0] stage_taken_slot;
  logic [STAGE_COUNT_W:0] stage_queue_next[3];
  logic stage_miss_push_valid;
  logic stage_miss_push_ready;
  logic stage_lane_free;
  logic [STAGE_SLOT_W-1:0] stage_lane_free_slot;
  logic stage_discard_free;
  logic [STAGE_SLOT_W-1:0] stage_discard_free_slot;
  logic stage_fill_owing;
  logic [STAGE_SLOT_W-1:0] stage_fill_slot;
  logic [STAGE_SLOT_W-1:0] stage_watched;
  logic [STAGE_COUNT_W+1:0] stage_watched_places;
  logic [STAGE_COUNT_W+1:0] stage_watched_queued;
  logic [2:0] stage_watched_pushes;
  logic stage_watched_discarding;
  logic [STAGE_COUNT_W-1:0] stage_held_count;
  logic [STAGE_COUNT_W-1:0] stage_free_count;
  logic [STAGE_COUNT_W-1:0] stage_owed_count;
  logic [STAGE_COUNT_W-1:0] stage_late_count;
  logic [STAGE_COUNT_W+1:0] stage_placed;
  logic stage_in_burst;
  logic [STAGE_SLOTS-1:0] stage_tickets;
  logic [STAGE_COUNT_W+1:0] stage_holding;
  logic [1:0] stage_returning;
  logic [STAGE_SLOTS-1:0] stage_asked;
  int unsigned stage_due[STAGE_SLOTS];

  always @(negedge clk) begin
    int pick;
    logic [1:0] len;

    len = stage_in_burst ? stage_burst.len[1:0] : 2'($urandom_range(3));
    if (!stage_in_burst) begin
      stage_burst <= vgd_inb_pkg::decided_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      stage_burst.len <= LEN_W'(len);
      stage_burst.translated <= $urandom_range(99) < 60;
    end
    stage_beat_valid <= $urandom_range(99) < 60;
    stage_beat_first <= !stage_in_burst;
    stage_beat_last <= (stage_in_burst ? stage_beat_number : 2'd0) == len;
    stage_beat_data <= DATA_W'({32{$urandom}});
    stage_miss_ready <= $urandom_range(99) < 50;
    stage_late_ready <= $urandom_range(99) < 50;
    stage_discard_ready <= $urandom_range(99) < 50;
    stage_start_ready[0] <= $urandom_range(99) < 70;
    stage_start_ready[1] <= $urandom_range(99) < 70;
    stage_out_count[0] <= STAGE_OUT_W'($urandom_range(vgd_inb_pkg::OUT_BEATS));
    stage_out_count[1] <= STAGE_OUT_W'($urandom_range(vgd_inb_pkg::OUT_BEATS));
    stage_watch <= STAGE_SLOT_W'($urandom_range(STAGE_WATCHED - 1));

    pick = -1;
    for (int t = 0; t < STAGE_SLOTS; t++) begin
      if (pick < 0 && stage_asked[t] && stage_due[t] <= cycle) pick = t;
    end
    stage_fill_valid <= pick >= 0;
    stage_fill.ticket <= TICKET_W'(pick);
    stage_fill.result <= ($urandom_range(99) < 80) ? XLATE_HIT : xlate_result_e'($urandom_range(1, 3));
    stage_fill.ppn <= VPN_W'({$urandom, $urandom});
    stage_fill.epoch <= EPOCH_W'($urandom);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_beat_number <= '0;
      stage_asked <= '0;
    end else begin
      if (stage_beat_valid && stage_beat_ready) stage_beat_number <= stage_beat_last ? 2'd0 : stage_beat_number + 1'b1;
      if (stage_fill_valid) stage_asked[stage_fill.ticket[STAGE_SLOT_W-1:0]] <= 1'b0;
      if (stage_miss_valid && stage_miss_ready) begin
        stage_asked[stage_miss.ticket[STAGE_SLOT_W-1:0]] <= 1'b1;
        stage_due[stage_miss.ticket[STAGE_SLOT_W-1:0]] <= cycle
            + (($urandom_range(99) < 10) ? $urandom_range(250, 300) : $urandom_range(1, 40));
      end
    end
  end

  vgd_formal_stage u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .hbm_base(52'h0_0000_0008_0000),
      .hbm_limit(52'h0_0000_0010_0000),
      .beat_valid(stage_beat_valid),
      .beat_ready(stage_beat_ready),
      .beat_first(stage_beat_first),
      .beat_last(stage_beat_last),
      .beat_data(stage_beat_data),
      .beat_strb('1),
      .burst(stage_burst),
      .miss_valid(stage_miss_valid),
      .miss_ready(stage_miss_ready),
      .miss(stage_miss),
      .fill_valid(stage_fill_valid),
      .fill(stage_fill),
      .late_release_valid(stage_late_valid),
      .late_release_ready(stage_late_ready),
      .late_release_epoch(stage_late_epoch),
      .start_valid(stage_start_valid),
      .start_ready(stage_start_ready),
      .start_addr(stage_start_addr),
      .start_len(stage_start_len),
      .start_tag(stage_start_tag),
      .start_epoch(stage_start_epoch),
      .out_valid(stage_out_valid),
      .out_count(stage_out_count),
      .out_data(stage_out_data),
      .out_strb(stage_out_strb),
      .out_last(stage_out_last),
      .discard_valid(stage_discard_valid),
      .discard_ready(stage_discard_ready),
      .discard_tag(stage_discard_tag),
      .busy(stage_busy),
      .watch_slot(stage_watch),
      .held(stage_held),
      .owed(stage_owed),
      .waiting(stage_waiting),
      .late(stage_late),
      .taken(stage_taken),
      .taken_slot(stage_taken_slot),
      .queue_next(stage_queue_next),
      .miss_push_valid(stage_miss_push_valid),
      .miss_push_ready(stage_miss_push_ready),
      .lane_free(stage_lane_free),
      .lane_free_slot(stage_lane_free_slot),
      .discard_free(stage_discard_free),
      .discard_free_slot(stage_discard_free_slot),
      .fill_owing(stage_fill_owing),
      .fill_slot(stage_fill_slot),
      .watched(stage_watched),
      .watched_places(stage_watched_places),
      .watched_queued(stage_watched_queued),
      .watched_pushes(stage_watched_pushes),
      .watched_discarding(stage_watched_discarding),
      .held_count(stage_held_count),
      .free_count(stage_free_count),
      .owed_count(stage_owed_count),
      .late_count(stage_late_count),
      .placed(stage_placed),
      .in_burst(stage_in_burst),
      .tickets(stage_tickets),
      .holding(stage_holding),
      .returning(stage_returning)
  );

  // walker, driven by a splitter that keeps to the interface rules, an ATC that answers each lookup
  // after 1 to 8 cycles and memory ports that return each read after 1 to 12 cycles, in any order
  localparam int unsigned SGL_IDS = SGL_SLOTS * 2;
  localparam int unsigned SGL_HELD_W = $clog2(SGL_SLOTS + 1);
  localparam int unsigned SGL_DESCS = BEAT_BYTES / SGL_DESC_BYTES;
  localparam int unsigned SGL_POSITION_W = 4 + $clog2(SGL_DESCS);

  logic sgl_start_valid;
  sgl_start_t sgl_start;
  logic sgl_segment_valid;
  sgl_segment_t sgl_segment;
  logic sgl_take_valid;
  logic [SGL_SLOT_W-1:0] sgl_take_slot;
  logic sgl_resume_valid;
  logic [SGL_SLOT_W-1:0] sgl_resume_slot;
  logic sgl_finish_valid;
  logic [SGL_SLOT_W-1:0] sgl_finish_slot;
  logic sgl_elem_valid;
  sgl_elem_t sgl_elem;
  logic [SGL_SLOTS-1:0] sgl_slot_free;
  logic [NUM_DRIVES-1:0] sgl_drive_full;
  logic [SGL_SLOTS-1:0] sgl_elem_ready;
  logic sgl_req_valid;
  logic sgl_req_ready;
  xlate_req_t sgl_req;
  logic sgl_rsp_valid;
  xlate_rsp_t sgl_rsp;
  logic sgl_mem_ar_valid;
  logic sgl_mem_ar_ready;
  logic [CLIENT_ID_W-1:0] sgl_mem_ar_id;
  logic sgl_mem_r_valid;
  logic [CLIENT_ID_W-1:0] sgl_mem_r_id;
  logic [1:0] sgl_mem_r_resp;
  logic [SGL_DESCS-1:0][2:0] sgl_mem_r_kind;
  logic [SGL_DESCS-1:0][11:0] sgl_mem_r_length;
  logic [SGL_DESCS-1:0][11:0] sgl_mem_r_addr;
  logic sgl_up_ar_valid;
  logic sgl_up_ar_ready;
  logic [CLIENT_ID_W-1:0] sgl_up_ar_id;
  logic sgl_up_r_valid;
  logic [CLIENT_ID_W-1:0] sgl_up_r_id;
  logic [1:0] sgl_up_r_resp;
  logic [SGL_DESCS-1:0][2:0] sgl_up_r_kind;
  logic [SGL_DESCS-1:0][11:0] sgl_up_r_length;
  logic [SGL_DESCS-1:0][11:0] sgl_up_r_addr;
  logic sgl_release_mem_ready;
  logic sgl_release_up_ready;
  logic sgl_idle;
  logic [SGL_SLOTS-1:0] sgl_live;
  logic [SGL_SLOTS-1:0] sgl_started;
  logic [SGL_SLOTS-1:0][DRIVE_W-1:0] sgl_walk_drive;
  logic [SGL_SLOTS-1:0][REQ_BYTES_W-1:0] sgl_walk_length;
  logic [SGL_SLOTS-1:0] sgl_walk_generation;
  logic [SGL_SLOTS-1:0] sgl_segment_owed;
  logic [SGL_SLOTS-1:0] sgl_resume_owed;
  logic [SGL_SLOTS-1:0][1:0] sgl_lookups;
  logic [SGL_IDS-1:0][1:0] sgl_mem_reads;
  logic [SGL_IDS-1:0][1:0] sgl_up_reads;
  logic [SGL_SLOTS-1:0][3:0] sgl_beats;
  logic [SGL_IDS-1:0][SGL_POSITION_W:0] sgl_mem_tag;
  logic [SGL_IDS-1:0][SGL_POSITION_W:0] sgl_up_tag;
  logic sgl_shown;
  logic [NUM_DRIVES-1:0][SGL_HELD_W-1:0] sgl_held;
  logic sgl_took;
  logic [SGL_SLOT_W-1:0] sgl_took_slot;
  logic sgl_took_live;
  logic [SGL_SLOTS-1:0] sgl_ended;
  logic [SGL_SLOTS-1:0][REQ_BYTES_W:0] sgl_total;
  logic [SGL_SLOTS-1:0] sgl_data_seen;
  logic [SGL_SLOTS-1:0][SGL_POSITION_W-1:0] sgl_data_position;
  logic [SGL_SLOTS-1:0] sgl_order_seen;
  logic [SGL_SLOTS-1:0][SGL_POSITION_W-1:0] sgl_order_position;

  // lookups and reads waiting for their answers
  logic [SGL_SLOTS-1:0] sgl_asked;
  int unsigned sgl_asked_due[SGL_SLOTS];
  logic [SGL_SLOTS-1:0][MISS_ID_W-1:0] sgl_asked_id;
  logic [SGL_IDS-1:0] sgl_mem_asked;
  logic [SGL_IDS-1:0] sgl_up_asked;
  int unsigned sgl_mem_due[SGL_IDS];
  int unsigned sgl_up_due[SGL_IDS];

  function automatic logic [SGL_DESCS-1:0][2:0] sgl_kinds();
    logic [SGL_DESCS-1:0][2:0] kinds;
    for (int k = 0; k < SGL_DESCS; k++) begin
      int roll;
      roll = $urandom_range(99);
      kinds[k] = roll < 60 ? 3'(SGL_TYPE_DATA) : roll < 90 ? 3'(SGL_TYPE_BUCKET)
          : roll < 95 ? 3'(SGL_TYPE_SEGMENT) : roll < 99 ? 3'(SGL_TYPE_LAST_SEGMENT) : 3'($urandom_range(4, 7));
    end
    return kinds;
  endfunction

  function automatic logic [SGL_DESCS-1:0][11:0] sgl_lengths();
    logic [SGL_DESCS-1:0][11:0] lengths;
    for (int k = 0; k < SGL_DESCS; k++) begin
      lengths[k] = ($urandom_range(99) < 10) ? 12'($urandom) : 12'($urandom_range(0, 8) << 9);
      if ($urandom_range(99) < 20) lengths[k] = 12'($urandom_range(1, 16) << 4);
    end
    return lengths;
  endfunction

  function automatic logic [SGL_DESCS-1:0][11:0] sgl_addresses();
    logic [SGL_DESCS-1:0][11:0] addresses;
    for (int k = 0; k < SGL_DESCS; k++) begin
      addresses[k] = ($urandom_range(99) < 80) ? 12'($urandom_range(0, 7) << 9)
          : ($urandom_range(99) < 90) ? 12'($urandom_range(0, 255) << 4) : 12'($urandom);
    end
    return addresses;
  endfunction

  always @(negedge clk) begin
    int pick;
    int start_pick;
    int drive_pick;
    int offset;
    int bytes;

    sgl_start_valid <= 1'b0;
    sgl_segment_valid <= 1'b0;
    sgl_take_valid <= 1'b0;
    sgl_resume_valid <= 1'b0;
    sgl_finish_valid <= 1'b0;

    // a new walk in a free slot, for a drive below its cap
    start_pick = $urandom_range(SGL_SLOTS - 1);
    drive_pick = $urandom_range(NUM_DRIVES - 1);
    if ($urandom_range(99) < 20 && sgl_slot_free[start_pick] && !sgl_drive_full[drive_pick]) begin
      sgl_start_valid <= 1'b1;
      sgl_start.slot <= SGL_SLOT_W'(start_pick);
      sgl_start.drive <= DRIVE_W'(drive_pick);
      sgl_start.pasid <= PASID_W'($urandom);
      sgl_start.lba_shift <= 4'd9;
      sgl_start.length <= REQ_BYTES_W'($urandom_range(1, 24) << 9);
      sgl_start.write <= $urandom_range(99) < 20;
    end

    // the pulses of the walks already started
    pick = $urandom_range(SGL_SLOTS - 1);
    offset = $urandom_range(255) << 4;
    bytes = $urandom_range(1, (4096 - offset) / 16) * 16;
    if ($urandom_range(99) < 60 && sgl_segment_owed[pick] && !(sgl_start_valid && sgl_start.slot == SGL_SLOT_W'(pick))) begin
      sgl_segment_valid <= 1'b1;
      sgl_segment.slot <= SGL_SLOT_W'(pick);
      sgl_segment.va <= {40'($urandom), 12'(offset)};
      sgl_segment.bytes <= SGL_SEG_BYTES_W'(($urandom_range(99) < 70) ? (bytes > 256 ? 256 : bytes) : bytes);
      sgl_segment.last <= $urandom_range(1);
    end
    pick = $urandom_range(SGL_SLOTS - 1);
    if ($urandom_range(99) < 50 && sgl_elem_ready[pick]) begin
      sgl_take_valid <= 1'b1;
      sgl_take_slot <= SGL_SLOT_W'(pick);
    end
    pick = $urandom_range(SGL_SLOTS - 1);
    if ($urandom_range(99) < 30 && sgl_resume_owed[pick]) begin
      sgl_resume_valid <= 1'b1;
      sgl_resume_slot <= SGL_SLOT_W'(pick);
    end
    pick = $urandom_range(SGL_SLOTS - 1);
    if (sgl_live[pick] && (($urandom_range(99) < 40 && sgl_ended[pick]) || $urandom_range(999) < 3)) begin
      sgl_finish_valid <= 1'b1;
      sgl_finish_slot <= SGL_SLOT_W'(pick);
    end

    // answers
    sgl_req_ready <= $urandom_range(99) < 70;
    pick = -1;
    for (int s = 0; s < SGL_SLOTS; s++) begin
      if (pick < 0 && sgl_asked[s] && sgl_asked_due[s] <= cycle) pick = s;
    end
    sgl_rsp_valid <= pick >= 0;
    sgl_rsp.id <= pick >= 0 ? sgl_asked_id[pick] : '0;
    sgl_rsp.result <= ($urandom_range(99) < 85) ? XLATE_HIT : xlate_result_e'($urandom_range(1, 3));
    sgl_rsp.ppn <= VPN_W'({$urandom, $urandom});
    sgl_rsp.page_size <= PAGE_4K;
    sgl_rsp.slot <= '0;
    sgl_rsp.epoch <= EPOCH_W'($urandom);

    sgl_mem_ar_ready <= $urandom_range(99) < 70;
    sgl_up_ar_ready <= $urandom_range(99) < 70;
    pick = -1;
    offset = $urandom_range(SGL_IDS - 1);
    for (int i = 0; i < SGL_IDS; i++) begin
      if (pick < 0 && sgl_mem_asked[(i + offset) % SGL_IDS] && sgl_mem_due[(i + offset) % SGL_IDS] <= cycle) begin
        pick = (i + offset) % SGL_IDS;
      end
    end
    sgl_mem_r_valid <= pick >= 0;
    sgl_mem_r_id <= CLIENT_ID_W'(pick >= 0 ? pick : 0);
    sgl_mem_r_resp <= ($urandom_range(99) < 2) ? RESP_SLVERR : RESP_OKAY;
    sgl_mem_r_kind <= sgl_kinds();
    sgl_mem_r_length <= sgl_lengths();
    sgl_mem_r_addr <= sgl_addresses();
    pick = -1;
    offset = $urandom_range(SGL_IDS - 1);
    for (int i = 0; i < SGL_IDS; i++) begin
      if (pick < 0 && sgl_up_asked[(i + offset) % SGL_IDS] && sgl_up_due[(i + offset) % SGL_IDS] <= cycle) begin
        pick = (i + offset) % SGL_IDS;
      end
    end
    sgl_up_r_valid <= pick >= 0;
    sgl_up_r_id <= CLIENT_ID_W'(pick >= 0 ? pick : 0);
    sgl_up_r_resp <= ($urandom_range(99) < 2) ? RESP_DECERR : RESP_OKAY;
    sgl_up_r_kind <= sgl_kinds();
    sgl_up_r_length <= sgl_lengths();
    sgl_up_r_addr <= sgl_addresses();
    sgl_release_mem_ready <= $urandom_range(99) < 70;
    sgl_release_up_ready <= $urandom_range(99) < 70;
  end

  // a walk reads fewer than 16 beats, so that the position tags do not wrap
  logic sgl_mem_ar_open;
  logic sgl_up_ar_open;

  assign sgl_mem_ar_open = sgl_mem_ar_ready && sgl_beats[sgl_mem_ar_id[CLIENT_ID_W-1:1]] != '1;
  assign sgl_up_ar_open = sgl_up_ar_ready && sgl_beats[sgl_up_ar_id[CLIENT_ID_W-1:1]] != '1;

  // the walker leaves reset a cycle after the testbench, through its reset register
  always @(posedge clk) begin
    if (!rst_n || !u_sgl.unit_rst_n) begin
      sgl_asked <= '0;
      sgl_mem_asked <= '0;
      sgl_up_asked <= '0;
    end else begin
      if (sgl_rsp_valid) sgl_asked[SGL_SLOT_W'(sgl_rsp.id)] <= 1'b0;
      if (sgl_req_valid && sgl_req_ready) begin
        sgl_asked[SGL_SLOT_W'(sgl_req.id)] <= 1'b1;
        sgl_asked_id[SGL_SLOT_W'(sgl_req.id)] <= sgl_req.id;
        sgl_asked_due[SGL_SLOT_W'(sgl_req.id)] <= cycle + $urandom_range(1, 8);
      end
      if (sgl_mem_r_valid) sgl_mem_asked[sgl_mem_r_id] <= 1'b0;
      if (sgl_mem_ar_valid && sgl_mem_ar_open) begin
        sgl_mem_asked[sgl_mem_ar_id] <= 1'b1;
        sgl_mem_due[sgl_mem_ar_id] <= cycle + $urandom_range(1, 12);
      end
      if (sgl_up_r_valid) sgl_up_asked[sgl_up_r_id] <= 1'b0;
      if (sgl_up_ar_valid && sgl_up_ar_open) begin
        sgl_up_asked[sgl_up_ar_id] <= 1'b1;
        sgl_up_due[sgl_up_ar_id] <= cycle + $urandom_range(1, 12);
      end
    end
  end

  vgd_formal_sgl u_sgl (
      .clk(clk),
      .rst_n(rst_n),
      .hbm_base(52'h0_0000_0008_0000),
      .hbm_limit(52'h8_0000_0000_0000),
      .start_valid(sgl_start_valid),
      .start(sgl_start),
      .segment_valid(sgl_segment_valid),
      .segment(sgl_segment),
      .take_valid(sgl_take_valid),
      .take_slot(sgl_take_slot),
      .resume_valid(sgl_resume_valid),
      .resume_slot(sgl_resume_slot),
      .finish_valid(sgl_finish_valid),
      .finish_slot(sgl_finish_slot),
      .elem_valid(sgl_elem_valid),
      .elem(sgl_elem),
      .slot_free(sgl_slot_free),
      .drive_full(sgl_drive_full),
      .elem_ready(sgl_elem_ready),
      .xlate_req_valid(sgl_req_valid),
      .xlate_req_ready(sgl_req_ready),
      .xlate_req(sgl_req),
      .xlate_rsp_valid(sgl_rsp_valid),
      .xlate_rsp(sgl_rsp),
      .mem_ar_valid(sgl_mem_ar_valid),
      .mem_ar_ready(sgl_mem_ar_open),
      .mem_ar_id(sgl_mem_ar_id),
      .mem_r_valid(sgl_mem_r_valid),
      .mem_r_id(sgl_mem_r_id),
      .mem_r_resp(sgl_mem_r_resp),
      .mem_r_kind(sgl_mem_r_kind),
      .mem_r_length(sgl_mem_r_length),
      .mem_r_addr(sgl_mem_r_addr),
      .up_ar_valid(sgl_up_ar_valid),
      .up_ar_ready(sgl_up_ar_open),
      .up_ar_id(sgl_up_ar_id),
      .up_r_valid(sgl_up_r_valid),
      .up_r_id(sgl_up_r_id),
      .up_r_resp(sgl_up_r_resp),
      .up_r_kind(sgl_up_r_kind),
      .up_r_length(sgl_up_r_length),
      .up_r_addr(sgl_up_r_addr),
      .release_mem_ready(sgl_release_mem_ready),
      .release_up_ready(sgl_release_up_ready),
      .idle(sgl_idle),
      .live(sgl_live),
      .started(sgl_started),
      .walk_drive(sgl_walk_drive),
      .walk_length(sgl_walk_length),
      .walk_generation(sgl_walk_generation),
      .segment_owed(sgl_segment_owed),
      .resume_owed(sgl_resume_owed),
      .lookups(sgl_lookups),
      .mem_reads(sgl_mem_reads),
      .up_reads(sgl_up_reads),
      .beats(sgl_beats),
      .mem_tag(sgl_mem_tag),
      .up_tag(sgl_up_tag),
      .shown(sgl_shown),
      .held(sgl_held),
      .took(sgl_took),
      .took_slot(sgl_took_slot),
      .took_live(sgl_took_live),
      .ended(sgl_ended),
      .total(sgl_total),
      .data_seen(sgl_data_seen),
      .data_position(sgl_data_position),
      .order_seen(sgl_order_seen),
      .order_position(sgl_order_position)
  );

  // event counts
  always @(posedge clk) begin
    if (rst_n) begin
      if (fifo_watching && fifo_ahead == '0 && fifo_pop_ready) fifo_watched <= fifo_watched + 1;
      if (arb_advance && arb_grant_valid) arb_grants <= arb_grants + 1;
      for (int r = 0; r < ARB_WIDTH; r++) begin
        if (arb_advance && arb_grant[r] && arb_waited[r] == ARB_WAIT_W'(ARB_WIDTH - 1)) begin
          arb_long_waits <= arb_long_waits + 1;
        end
      end
      if (last_running && epoch != last_epoch) epoch_advances <= epoch_advances + 1;
      if (outstanding[epoch] == EPOCH_MODEL_W'(EPOCH_MAX)) epoch_full <= epoch_full + 1;
      if (rob_beat_valid && rob_beat_ready) rob_beats <= rob_beats + 1;
      if (rob_model_used == ROB_COUNT_W'(ROB_BEATS)) rob_full <= rob_full + 1;
      if (rid_take && rid_take_valid && rid_take_rid == rid_watched) rid_turns <= rid_turns + 1;
      if ((tag_take_main && tag_main_tag == tag_watched) || (tag_take_control && tag_control_tag == tag_watched)) begin
        tag_turns <= tag_turns + 1;
      end
      if (command_valid && command_ready && cut_flags[0]) cut_orders <= cut_orders + 1;
      if (slot_watching && slot_ahead == '0 && slot_pop_ready) slot_heads <= slot_heads + 1;
      if (prq_timeout_event) prq_timeouts <= prq_timeouts + 1;
      if (count_done_valid && count_done_ready && count_done_tag == count_watched) count_fences <= count_fences + 1;
      if (rcv_found && rcv_clean) rcv_finds <= rcv_finds + 1;
      if (stage_taken && stage_taken_slot == stage_watched) stage_takes <= stage_takes + 1;
      if ((stage_lane_free && stage_lane_free_slot == stage_watched)
          || (stage_discard_free && stage_discard_free_slot == stage_watched)) begin
        stage_frees <= stage_frees + 1;
      end
      if (stage_late_valid && stage_late_ready) stage_late_releases <= stage_late_releases + 1;
      if (sgl_start_valid && sgl_started[sgl_start.slot]) sgl_restarts <= sgl_restarts + 1;
      if (sgl_elem_valid && sgl_elem.kind == SGL_ELEM_DATA && sgl_data_seen[sgl_elem.slot]) sgl_data_orders <= sgl_data_orders + 1;
      if (sgl_elem_valid && sgl_elem.last && (sgl_elem.kind == SGL_ELEM_DATA || sgl_elem.kind == SGL_ELEM_BUCKET)) begin
        sgl_last_elems <= sgl_last_elems + 1;
      end
    end
  end

  initial begin
    fifo_watched = 0;
    arb_grants = 0;
    arb_long_waits = 0;
    epoch_advances = 0;
    epoch_full = 0;
    rob_beats = 0;
    rob_full = 0;
    rid_turns = 0;
    tag_turns = 0;
    cut_orders = 0;
    slot_heads = 0;
    prq_timeouts = 0;
    count_fences = 0;
    rcv_finds = 0;
    stage_takes = 0;
    stage_frees = 0;
    stage_late_releases = 0;
    sgl_restarts = 0;
    sgl_data_orders = 0;
    sgl_last_elems = 0;
  end

  final begin
    $display("cycles %0d", cycle);
    $display("events fifo_watched %0d", fifo_watched);
    $display("events arb_grants %0d arb_long_waits %0d", arb_grants, arb_long_waits);
    $display("events epoch_advances %0d epoch_full %0d", epoch_advances, epoch_full);
    $display("events rob_beats %0d rob_full %0d", rob_beats, rob_full);
    $display("events rid_turns %0d tag_turns %0d", rid_turns, tag_turns);
    $display("events cut_orders %0d slot_heads %0d", cut_orders, slot_heads);
    $display("events prq_timeouts %0d count_fences %0d", prq_timeouts, count_fences);
    $display("events rcv_finds %0d", rcv_finds);
    $display("events stage_takes %0d stage_frees %0d stage_late_releases %0d", stage_takes, stage_frees,
             stage_late_releases);
    $display("events sgl_restarts %0d sgl_data_orders %0d sgl_last_elems %0d", sgl_restarts, sgl_data_orders,
             sgl_last_elems);
  end
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
