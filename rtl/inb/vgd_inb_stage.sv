module vgd_inb_stage
  import vgd_pkg::*;
  import vgd_inb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [63:12] hbm_base,
    input logic [63:12] hbm_limit,

    input  logic                  beat_valid,
    output logic                  beat_ready,
    input  logic                  beat_first,
    input  logic                  beat_last,
    input  logic     [DATA_W-1:0] beat_data,
    input  logic     [STRB_W-1:0] beat_strb,
    // response, id and CQ fields belong to the writer
    /* verilator lint_off UNUSEDSIGNAL */
    input  decided_t              burst,
    /* verilator lint_on UNUSEDSIGNAL */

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

    output logic busy
);
  localparam int unsigned ROW_W = DATA_W + STRB_W;
  localparam int unsigned SLOT_COUNT_W = $clog2(STAGE_SLOTS + 1);

  // per-slot state: held until drained or discarded, owed until its fill
  logic [STAGE_SLOTS-1:0] held;
  logic [STAGE_SLOTS-1:0] owed;
  logic [STAGE_SLOTS-1:0] waiting;
  logic [STAGE_SLOTS-1:0] filled;
  logic [STAGE_SLOTS-1:0] late;
  logic [EPOCH_W-1:0] late_epoch[STAGE_SLOTS];
  logic [WHEEL_W-1:0] miss_index[STAGE_SLOTS];

  // beat free lists, one per bank
  logic [BANK_BEATS-1:0] beat_free[2];
  logic bank_any[2];
  logic [BANK_ADDR_W-1:0] bank_pick[2];

  for (genvar b = 0; b < 2; b++) begin : g_bank_pick
    vgd_inb_pick #(
        .GROUPS(BANK_BEATS / 32)
    ) u_pick (
        .request(beat_free[b]),
        .found  (bank_any[b]),
        .index  (bank_pick[b])
    );
  end

  // slot free list
  // held and filled take the lowest free slot, the one slot_pick names, in one-hot form to keep
  // the pick's encoder and the index decoder off their path. a prefix or of log depth finds it,
  // because synthesis builds x & -x as a ripple across all slots
  logic slot_any;
  logic [STAGE_SLOT_W-1:0] slot_pick;
  logic [STAGE_SLOTS-1:0] slot_free;
  logic [STAGE_SLOTS-1:0] slot_free_upto;
  logic [STAGE_SLOTS-1:0] slot_first;

  assign slot_free = ~(held | owed | late);

  always_comb begin
    slot_free_upto = slot_free;
    for (int span = 1; span < STAGE_SLOTS; span = span * 2) slot_free_upto = slot_free_upto | (slot_free_upto << span);
  end

  assign slot_first = slot_free & ~(slot_free_upto << 1);

  vgd_inb_pick #(
      .GROUPS(STAGE_SLOTS / 32)
  ) u_slot_pick (
      .request(~(held | owed | late)),
      .found  (slot_any),
      .index  (slot_pick)
  );

  // reader view, needed first because the writer takes the other bank
  logic read_fire;
  logic read_lane;
  logic [BEAT_REF_W-1:0] read_ref;

  // writer bank: opposite the reader, else alternate
  logic prefer_bank;
  logic write_bank;
  logic write_room;
  logic [STAGE_SLOT_W-1:0] cur_slot;
  logic [STAGE_SLOT_W-1:0] write_slot;
  logic [2:0][BEAT_REF_W-1:0] burst_refs;
  logic [1:0] beat_index;
  logic [BEAT_REF_W-1:0] write_ref;
  logic miss_push_ready;
  logic write;

  always_comb begin
    if (read_fire) write_bank = !read_ref[BEAT_REF_W-1];
    else if (bank_any[prefer_bank]) write_bank = prefer_bank;
    else write_bank = !prefer_bank;
    write_room = bank_any[write_bank];
  end

  assign beat_ready = write_room && (!beat_first || slot_any)
      && (burst.translated || miss_push_ready);
  assign write = beat_valid && beat_ready;
  assign write_slot = beat_first ? slot_pick : cur_slot;
  assign write_ref = {write_bank, bank_pick[write_bank]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_bank <= 1'b0;
      beat_index  <= '0;
    end else if (write) begin
      if (!read_fire) prefer_bank <= !write_bank;
      beat_index <= beat_last ? '0 : beat_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      cur_slot <= write_slot;
      burst_refs[beat_index] <= write_ref;
    end
  end

  // descriptor of the finished burst
  stage_desc_t desc_write;
  logic finish;
  logic finish_route;

  assign finish = write && beat_last;
  assign finish_route = !burst.local_route;

  always_comb begin
    desc_write.tag = burst.tag;
    desc_write.len = burst.len[1:0];
    desc_write.beats = {write_ref, burst_refs};
    desc_write.beats[beat_index] = write_ref;
    desc_write.offset = burst.address[PAGE_SHIFT-1:0];
    desc_write.page = burst.address[ADDR_W-1:PAGE_SHIFT];
    desc_write.epoch = burst.epoch;
  end

  stage_desc_t desc_read;
  logic desc_read_valid;
  logic [STAGE_SLOT_W-1:0] desc_read_slot;

  vgd_ram_1r1w #(
      .DEPTH(STAGE_SLOTS),
      .WIDTH($bits(stage_desc_t))
  ) u_desc (
      .clk(clk),
      .write(finish),
      .write_addr(write_slot),
      .write_data(desc_write),
      .read(desc_read_valid),
      .read_addr(desc_read_slot),
      .read_data(desc_read)
  );

  // misses wait for the ATC, and time out on the wheel
  stage_miss_t miss_push;
  logic miss_push_valid;
  logic miss_fire;
  logic [STAGE_SLOT_W-1:0] miss_slot;
  logic [WHEEL_W-1:0] now;
  logic wheel_due;
  logic [WHEEL_W-1:0] wheel_due_index;
  logic [STAGE_SLOT_W-1:0] wheel_slot;

  assign miss_push_valid = finish && !burst.translated;
  assign miss_push.slot = write_slot;
  assign miss_push.stream = burst.stream;
  assign miss_push.pasid = burst.pasid;
  assign miss_push.vpn = burst.address[ADDR_W-1:PAGE_SHIFT];
  assign miss_push.page_size = burst.page_size;

  vgd_inb_wheel u_wheel (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(miss_push_valid),
      .push_ready(miss_push_ready),
      .push(miss_push),
      .miss_valid(miss_valid),
      .miss_ready(miss_ready),
      .miss(miss),
      .fire(miss_fire),
      .fire_slot(miss_slot),
      .now(now),
      .due(wheel_due),
      .due_index(wheel_due_index),
      .due_slot(wheel_slot)
  );

  // fills are registered, then resolved against the slot
  logic fill_stage_valid;
  inbound_fill_t fill_stage;
  logic [STAGE_SLOT_W-1:0] fill_slot;
  logic [VPN_W-1:0] fill_physical;
  logic fill_route;
  logic fill_in_time;
  logic fill_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) fill_stage_valid <= 1'b0;
    else fill_stage_valid <= fill_valid;
  end

  // the fill carries the 4 KiB page, so the route needs no slot read; it is decided as the fill
  // is registered, to keep the window compares off the ready queues' write enables
  always_ff @(posedge clk) begin
    if (fill_valid) begin
      fill_stage <= fill;
      fill_route <= !page_local(fill.ppn, hbm_base, hbm_limit);
    end
  end

  assign fill_slot = fill_stage.ticket[STAGE_SLOT_W-1:0];
  assign fill_physical = fill_stage.ppn;
  assign fill_in_time = fill_stage_valid && waiting[fill_slot];
  assign fill_hit = fill_stage.result == XLATE_HIT;

  // a fill in the cycle of the timeout wins, so a fill 256 cycles after the miss is used
  logic expire;

  assign expire = wheel_due && waiting[wheel_slot] && miss_index[wheel_slot] == wheel_due_index
      && !(fill_stage_valid && fill_slot == wheel_slot);

  stage_fill_t fill_write;

  assign fill_write.page  = fill_physical;
  assign fill_write.epoch = fill_stage.epoch;

  stage_fill_t fill_read;

  vgd_ram_1r1w #(
      .DEPTH(STAGE_SLOTS),
      .WIDTH($bits(stage_fill_t))
  ) u_fill (
      .clk(clk),
      .write(fill_in_time && fill_hit),
      .write_addr(fill_slot),
      .write_data(fill_write),
      .read(desc_read_valid),
      .read_addr(desc_read_slot),
      .read_data(fill_read)
  );

  // ready bursts per route, and bursts to discard
  logic ready_pop_valid[2];
  logic ready_pop[2];
  logic [STAGE_SLOT_W-1:0] ready_head[2];
  /* verilator lint_off UNUSEDSIGNAL */
  // each slot is queued at most once, so the counts never pass the depth
  logic [SLOT_COUNT_W-1:0] ready_count[2];
  logic [SLOT_COUNT_W-1:0] discard_count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar r = 0; r < 2; r++) begin : g_ready
    vgd_inb_slot_fifo #(
        .WIDTH(STAGE_SLOT_W),
        .DEPTH(STAGE_SLOTS)
    ) u_ready (
        .clk(clk),
        .rst_n(rst_n),
        .first_valid(finish && burst.translated && finish_route == 1'(r)),
        .first_data(write_slot),
        .second_valid(fill_in_time && fill_hit && fill_route == 1'(r)),
        .second_data(fill_slot),
        .pop_valid(ready_pop_valid[r]),
        .pop_ready(ready_pop[r]),
        .pop_data(ready_head[r]),
        .count(ready_count[r])
    );
  end

  logic discard_pop_valid;
  logic discard_pop;
  logic [STAGE_SLOT_W-1:0] discard_head;

  vgd_inb_slot_fifo #(
      .WIDTH(STAGE_SLOT_W),
      .DEPTH(STAGE_SLOTS)
  ) u_discard (
      .clk(clk),
      .rst_n(rst_n),
      .first_valid(fill_in_time && !fill_hit),
      .first_data(fill_slot),
      .second_valid(expire),
      .second_data(wheel_slot),
      .pop_valid(discard_pop_valid),
      .pop_ready(discard_pop),
      .pop_data(discard_head),
      .count(discard_count)
  );

  // reader lanes, one per route
  typedef struct packed {
    logic [STAGE_SLOT_W-1:0] slot;
    logic [TAG_W-1:0] tag;
    logic [1:0] len;
    logic [1:0] index;
    logic [3:0][BEAT_REF_W-1:0] beats;
    logic [ADDR_W-1:0] address;
    logic [EPOCH_W-1:0] epoch;
  } lane_t;

  logic landing;
  logic [1:0] landing_user;
  logic [STAGE_SLOT_W-1:0] landing_slot;
  logic landing_filled;
  lane_t fresh;
  lane_t cur[2];
  logic cur_valid[2];
  lane_t view[2];
  logic view_valid[2];
  logic view_last[2];
  logic lane_want[2];
  logic lane_open[2];
  logic beat_landing;
  logic beat_landing_lane;
  logic beat_landing_bank;
  logic beat_landing_last;
  logic beat_turn;

  always_comb begin
    fresh.slot = landing_slot;
    fresh.tag = desc_read.tag;
    fresh.len = desc_read.len;
    fresh.index = '0;
    fresh.beats = desc_read.beats;
    fresh.address = {landing_filled ? fill_read.page : desc_read.page, desc_read.offset};
    fresh.epoch = landing_filled ? fill_read.epoch : desc_read.epoch;
  end

  for (genvar r = 0; r < 2; r++) begin : g_lane
    logic fresh_here;
    logic [2:0] queued;

    assign fresh_here = landing && landing_user == 2'(r);
    assign view[r] = fresh_here ? fresh : cur[r];
    assign view_valid[r] = fresh_here || cur_valid[r];
    assign view_last[r] = view[r].index == view[r].len;

    // beats read earlier land in the issue queue this cycle or are already there
    assign queued = 3'(out_count[r]) + 3'(beat_landing && beat_landing_lane == 1'(r));
    assign lane_want[r] = view_valid[r] && queued < 3'(OUT_BEATS) && (view[r].index != '0 || start_ready[r]);

    // a lane takes a new descriptor when it is empty or reading its last beat now
    assign lane_open[r] = !view_valid[r] || (read_fire && read_lane == 1'(r) && view_last[r]);
  end

  always_comb begin
    if (lane_want[0] && lane_want[1]) read_lane = beat_turn;
    else read_lane = lane_want[1];
    read_fire = lane_want[0] || lane_want[1];
    read_ref  = view[read_lane].beats[view[read_lane].index];
  end

  for (genvar r = 0; r < 2; r++) begin : g_start
    assign start_valid[r] = read_fire && read_lane == 1'(r) && view[r].index == '0;
  end

  assign start_addr  = view[read_lane].address;
  assign start_len   = LEN_W'(view[read_lane].len);
  assign start_tag   = view[read_lane].tag;
  assign start_epoch = view[read_lane].epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid[0] <= 1'b0;
      cur_valid[1] <= 1'b0;
      beat_turn <= 1'b0;
      beat_landing <= 1'b0;
    end else begin
      for (int r = 0; r < 2; r++) begin
        cur_valid[r] <= view_valid[r] && !(read_fire && read_lane == 1'(r) && view_last[r]);
      end
      if (lane_want[0] && lane_want[1]) beat_turn <= !beat_turn;
      beat_landing <= read_fire;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      if (view_valid[r]) begin
        cur[r] <= view[r];
        if (read_fire && read_lane == 1'(r)) cur[r].index <= view[r].index + 1'b1;
      end
    end
    if (read_fire) begin
      beat_landing_lane <= read_lane;
      beat_landing_bank <= read_ref[BEAT_REF_W-1];
      beat_landing_last <= view_last[read_lane];
    end
  end

  // one descriptor read per cycle, rotating over the two lanes and the discards
  logic [2:0] desc_want;
  logic [1:0] desc_turn;
  logic [1:0] desc_grant;
  logic discard_busy;

  assign desc_want[0] = ready_pop_valid[0] && lane_open[0];
  assign desc_want[1] = ready_pop_valid[1] && lane_open[1];
  assign desc_want[2] = discard_pop_valid && !discard_busy;

  always_comb begin
    desc_grant = desc_turn;
    desc_read_valid = 1'b0;
    for (int k = 2; k >= 0; k--) begin
      logic [1:0] user;
      user = (32'(desc_turn) + 32'(k) >= 3) ? 2'(32'(desc_turn) + 32'(k) - 3) : 2'(32'(desc_turn) + 32'(k));
      // user is below 3 for every desc_turn; the range test keeps the read of desc_want in range
      if (32'(user) < 3 && desc_want[user]) begin
        desc_grant = user;
        desc_read_valid = 1'b1;
      end
    end
    ready_pop[0] = desc_read_valid && desc_grant == 2'd0;
    ready_pop[1] = desc_read_valid && desc_grant == 2'd1;
    discard_pop  = desc_read_valid && desc_grant == 2'd2;
    unique case (desc_grant)
      2'd0: desc_read_slot = ready_head[0];
      2'd1: desc_read_slot = ready_head[1];
      default: desc_read_slot = discard_head;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_turn <= '0;
      landing   <= 1'b0;
    end else begin
      if (desc_read_valid) desc_turn <= (desc_grant == 2'd2) ? 2'd0 : desc_grant + 1'b1;
      landing <= desc_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_read_valid) begin
      landing_user   <= desc_grant;
      landing_slot   <= desc_read_slot;
      landing_filled <= filled[desc_read_slot];
    end
  end

  // discarded bursts free their beats and release their count
  logic discard_landing;

  assign discard_landing = landing && landing_user == 2'd2;
  assign discard_busy = discard_valid || discard_landing;

  always_ff @(posedge clk) begin
    if (!rst_n) discard_valid <= 1'b0;
    else if (discard_landing) discard_valid <= 1'b1;
    else if (discard_ready) discard_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (discard_landing) discard_tag <= desc_read.tag;
  end

  // staging banks
  logic [ROW_W-1:0] bank_read[2];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic bank_write;
    logic bank_read_now;

    assign bank_write = write && write_bank == 1'(b);
    assign bank_read_now = read_fire && read_ref[BEAT_REF_W-1] == 1'(b);

    vgd_ram_1p #(
        .DEPTH(BANK_BEATS),
        .WIDTH(ROW_W)
    ) u_ram (
        .clk(clk),
        .enable(bank_write || bank_read_now),
        .write(bank_write),
        .addr(bank_write ? bank_pick[b] : read_ref[BANK_ADDR_W-1:0]),
        .write_data({beat_strb, beat_data}),
        .read_data(bank_read[b])
    );
  end

  for (genvar r = 0; r < 2; r++) begin : g_out
    assign out_valid[r] = beat_landing && beat_landing_lane == 1'(r);
  end

  assign {out_strb, out_data} = bank_read[beat_landing_bank];
  assign out_last = beat_landing_last;

  // late HIT fills are released one at a time from their slots
  logic late_any;
  logic [STAGE_SLOT_W-1:0] late_pick;

  vgd_inb_pick #(
      .GROUPS(STAGE_SLOTS / 32)
  ) u_late_pick (
      .request(late),
      .found  (late_any),
      .index  (late_pick)
  );

  assign late_release_valid = late_any;
  assign late_release_epoch = late_epoch[late_pick];

  // slot and beat state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      owed <= '0;
      waiting <= '0;
      filled <= '0;
      late <= '0;
      beat_free[0] <= '1;
      beat_free[1] <= '1;
    end else begin
      if (write) begin
        beat_free[write_bank][bank_pick[write_bank]] <= 1'b0;
        for (int k = 0; k < STAGE_SLOTS; k++) begin
          if (beat_first && slot_first[k]) begin
            held[k]   <= 1'b1;
            filled[k] <= 1'b0;
          end
        end
      end
      if (read_fire) begin
        beat_free[read_ref[BEAT_REF_W-1]][read_ref[BANK_ADDR_W-1:0]] <= 1'b1;
        if (view_last[read_lane]) held[view[read_lane].slot] <= 1'b0;
      end
      if (discard_landing) begin
        held[landing_slot] <= 1'b0;
        for (int k = 0; k < 4; k++) begin
          if (2'(k) <= desc_read.len) begin
            beat_free[desc_read.beats[k][BEAT_REF_W-1]][desc_read.beats[k][BANK_ADDR_W-1:0]] <= 1'b1;
          end
        end
      end
      if (miss_fire) begin
        owed[miss_slot] <= 1'b1;
        waiting[miss_slot] <= 1'b1;
      end
      if (fill_stage_valid) begin
        owed[fill_slot] <= 1'b0;
        waiting[fill_slot] <= 1'b0;
        if (fill_in_time && fill_hit) filled[fill_slot] <= 1'b1;
        if (!waiting[fill_slot] && fill_hit) late[fill_slot] <= 1'b1;
      end
      if (expire) waiting[wheel_slot] <= 1'b0;
      if (late_release_valid && late_release_ready) late[late_pick] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (miss_fire) miss_index[miss_slot] <= now;
    if (fill_stage_valid && !waiting[fill_slot]) late_epoch[fill_slot] <= fill_stage.epoch;
  end

  assign busy = held != '0 || late != '0 || fill_stage_valid || landing || beat_landing;
endmodule
