module vgd_wrp_xlate
  import vgd_pkg::*;
  import vgd_wrp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic   piece_valid,
    output logic   piece_ready,
    input  piece_t piece,

    vgd_read_xlate_if.reader read_xlate,

    input logic [63:12] hbm_base,
    input logic [63:12] hbm_limit,

    // translated pieces toward the two read ports
    input  logic   [ISSUE_COUNT_W-1:0] mem_count,
    input  logic   [ISSUE_COUNT_W-1:0] up_count,
    input  logic                       throttle,
    output logic                       mem_push_valid,
    output logic                       up_push_valid,
    output issue_t                     push,
    output logic                       mem_skip_valid,
    output logic                       up_skip_valid,
    output logic   [      EPOCH_W-1:0] skip_epoch,

    // beats whose translation timed out or failed
    output logic      fail_valid,
    input  logic      fail_take,
    output beat_ref_t fail_beat,

    output logic idle
);
  localparam int unsigned MISS_W = RXLATE_ID_W;
  localparam int unsigned TIMER_W = $clog2(STAGE_TIMEOUT) + 1;
  localparam int unsigned MISS_DEPTH = 4;

  // miss table
  logic [MISS_IDS-1:0] open;
  logic [MISS_IDS-1:0] waiting;
  logic [MISS_IDS-1:0] dead;
  logic [MISS_IDS-1:0] fail_pending;
  beat_ref_t entry_beat[MISS_IDS];
  logic [LINE_W-1:0] entry_line[MISS_IDS];
  logic [TIMER_W-1:0] entry_start[MISS_IDS];
  logic [TIMER_W-1:0] now;
  logic [TIMER_W-1:0] due_start;
  logic [MISS_IDS-1:0] free;
  logic free_any;
  logic [MISS_W-1:0] free_id;

  assign free = ~(open | fail_pending);
  assign free_any = free != '0;
  assign free_id = first_miss(free);
  assign due_start = now - TIMER_W'(STAGE_TIMEOUT);

  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // answers wait here, at most one per open id
  logic answer_valid;
  read_answer_t answer;
  logic answer_go;
  logic answer_hit;
  logic answer_take;
  logic room;
  logic r_valid;
  logic r_move;

  /* verilator lint_off UNUSEDSIGNAL */
  logic answer_push_ready;
  logic [$clog2(MISS_IDS+1)-1:0] answer_count;
  /* verilator lint_on UNUSEDSIGNAL */

  vgd_fifo #(
      .WIDTH($bits(read_answer_t)),
      .DEPTH(MISS_IDS)
  ) u_answers (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(read_xlate.answer_valid),
      .push_ready(answer_push_ready),
      .push_data(read_xlate.answer),
      .pop_valid(answer_valid),
      .pop_ready(answer_go),
      .pop_data(answer),
      .count(answer_count)
  );

  // the route is known only after translation, so pieces wait in the hold stage for their own port
  assign room = !r_valid || r_move;
  assign answer_hit = answer.result == XLATE_HIT;
  assign answer_go = answer_valid && (!answer_hit || room);
  assign answer_take = answer_valid && answer_hit && room;

  // lookup stage
  logic l_valid;
  piece_t l_piece;
  logic l_go;
  logic l_hit;
  logic l_miss;
  logic miss_push_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(MISS_DEPTH+1)-1:0] miss_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign l_go = l_valid && room && !answer_take && free_any && miss_push_ready && !throttle;
  assign l_hit = l_go && read_xlate.lookup_hit;
  assign l_miss = l_go && !read_xlate.lookup_hit;
  assign piece_ready = !l_valid || l_go;

  always_ff @(posedge clk) begin
    if (!rst_n) l_valid <= 1'b0;
    else if (piece_ready) l_valid <= piece_valid;
  end

  always_ff @(posedge clk) begin
    if (piece_ready && piece_valid) l_piece <= piece;
  end

  // a lookup is raised only when a hit can go on
  assign read_xlate.lookup_valid = l_go;
  assign read_xlate.lookup.stream = l_piece.stream;
  assign read_xlate.lookup.pasid = l_piece.pasid;
  assign read_xlate.lookup.vpn = l_piece.vpn;
  assign read_xlate.lookup.page_size = l_piece.page_size;

  read_miss_t miss_push;

  assign miss_push.id = free_id;
  assign miss_push.stream = l_piece.stream;
  assign miss_push.pasid = l_piece.pasid;
  assign miss_push.vpn = l_piece.vpn;
  assign miss_push.page_size = l_piece.page_size;

  vgd_fifo #(
      .WIDTH($bits(read_miss_t)),
      .DEPTH(MISS_DEPTH)
  ) u_misses (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(l_miss),
      .push_ready(miss_push_ready),
      .push_data(miss_push),
      .pop_valid(read_xlate.miss_valid),
      .pop_ready(read_xlate.miss_ready),
      .pop_data(read_xlate.miss),
      .count(miss_count)
  );

  // miss table state
  logic [MISS_IDS-1:0] expire;
  logic miss_taken;

  assign miss_taken = read_xlate.miss_valid && read_xlate.miss_ready;
  logic [MISS_W-1:0] fail_id;

  assign fail_valid = fail_pending != '0;
  assign fail_id = first_miss(fail_pending);
  assign fail_beat = entry_beat[fail_id];

  always_comb begin
    for (int i = 0; i < MISS_IDS; i++) begin
      expire[i] = waiting[i] && !dead[i] && entry_start[i] == due_start
          && !(read_xlate.answer_valid && read_xlate.answer.id == MISS_W'(i));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
      waiting <= '0;
      dead <= '0;
      fail_pending <= '0;
    end else begin
      for (int i = 0; i < MISS_IDS; i++) begin
        if (expire[i]) begin
          dead[i] <= 1'b1;
          fail_pending[i] <= 1'b1;
        end
      end
      if (l_miss) begin
        open[free_id] <= 1'b1;
        dead[free_id] <= 1'b0;
      end
      if (miss_taken) waiting[read_xlate.miss.id] <= 1'b1;
      if (read_xlate.answer_valid) waiting[read_xlate.answer.id] <= 1'b0;
      if (answer_go) begin
        open[answer.id] <= 1'b0;
        if (!answer_hit && !dead[answer.id]) begin
          dead[answer.id] <= 1'b1;
          fail_pending[answer.id] <= 1'b1;
        end
      end
      if (fail_valid && fail_take) fail_pending[fail_id] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (l_miss) begin
      entry_beat[free_id] <= l_piece.beat;
      entry_line[free_id] <= l_piece.line;
    end
  end

  // the timeout counts from the miss handshake
  always_ff @(posedge clk) begin
    if (miss_taken) entry_start[read_xlate.miss.id] <= now;
  end

  // route stage
  beat_ref_t r_beat;
  logic [VPN_W-1:0] r_page;
  logic [LINE_W-1:0] r_line;
  logic [EPOCH_W-1:0] r_epoch;
  logic r_skip;

  always_ff @(posedge clk) begin
    if (!rst_n) r_valid <= 1'b0;
    else if (room) r_valid <= l_hit || answer_take;
  end

  // Answers and micro-TLB hits both carry the 4 KiB page of the piece. The entry behind a hit can
  // be smaller than the size recorded for the command, so that size must not be applied here.
  always_ff @(posedge clk) begin
    if (answer_take) begin
      r_beat  <= entry_beat[answer.id];
      r_page  <= answer.ppn;
      r_line  <= entry_line[answer.id];
      r_epoch <= answer.epoch;
      r_skip  <= dead[answer.id];
    end else if (l_hit) begin
      r_beat  <= l_piece.beat;
      r_page  <= read_xlate.lookup_ppn;
      r_line  <= l_piece.line;
      r_epoch <= read_xlate.lookup_epoch;
      r_skip  <= 1'b0;
    end
  end

  logic r_local;

  assign r_local = (r_page >= hbm_base) && (r_page < hbm_limit);

  // hold stage
  logic h_valid;
  logic h_local;
  logic h_skip;
  logic h_go;
  issue_t h_issue;

  assign h_go = h_valid && (h_skip || (h_local ? 32'(mem_count) < ISSUE_DEPTH : 32'(up_count) < ISSUE_DEPTH));
  assign r_move = !h_valid || h_go;

  always_ff @(posedge clk) begin
    if (!rst_n) h_valid <= 1'b0;
    else if (r_move) h_valid <= r_valid;
  end

  always_ff @(posedge clk) begin
    if (r_valid && r_move) begin
      h_local <= r_local;
      h_skip <= r_skip;
      h_issue.beat <= r_beat;
      h_issue.page <= r_page;
      h_issue.line <= r_line;
      h_issue.epoch <= r_epoch;
    end
  end

  assign push = h_issue;
  assign mem_push_valid = h_go && !h_skip && h_local;
  assign up_push_valid = h_go && !h_skip && !h_local;

  // a hit answer after the timeout is released without a read
  assign mem_skip_valid = h_go && h_skip && h_local;
  assign up_skip_valid = h_go && h_skip && !h_local;
  assign skip_epoch = h_issue.epoch;

  assign idle = !l_valid && !r_valid && !h_valid && (open | fail_pending) == '0;
endmodule
