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
  logic [NUM_EPOCHS-1:0][1:0] read_released;
  logic [EPOCH_W-1:0] last_epoch;
  logic last_advance;
  logic last_running;

  // ports 0 to 2 release inbound accesses, 3 and 4 write-path ones
  always @(negedge clk) begin
    int   budget[2] [NUM_EPOCHS];
    int   space [2];
    logic adds  [5];

    for (int e = 0; e < NUM_EPOCHS; e++) begin
      budget[0][e] = int'(outstanding[e]);
      budget[1][e] = int'(read_outstanding[e]);
    end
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
    space[0] = EPOCH_MAX - budget[0][epoch];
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
  end

  final begin
    $display("cycles %0d", cycle);
    $display("events fifo_watched %0d", fifo_watched);
    $display("events arb_grants %0d arb_long_waits %0d", arb_grants, arb_long_waits);
    $display("events epoch_advances %0d epoch_full %0d", epoch_advances, epoch_full);
    $display("events rob_beats %0d rob_full %0d", rob_beats, rob_full);
  end
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
