module vgd_inb_count
  import vgd_pkg::*;
#(
    parameter int unsigned DEC_SOURCES = 3,
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic               tag_write_valid,
    input logic [  TAG_W-1:0] tag_write_tag,
    input logic [DRIVE_W-1:0] tag_write_drive,
    input logic [  GEN_W-1:0] tag_write_generation,

    input logic abort_valid,
    input cid_t abort,

    // replay marks of the write path, applied in a cycle without an abort mark
    input  logic read_mark_valid,
    output logic read_mark_ready,
    input  cid_t read_mark,

    input logic             inc_valid,
    input logic [TAG_W-1:0] inc_tag,
    input logic             count_pending,

    input  logic [TAG_W-1:0] fence_lookup_tag,
    output logic             fence_lookup_fenced,
    output logic             fence_waiting,

    input  logic             fence_arm_valid,
    output logic             fence_arm_ready,
    input  logic [TAG_W-1:0] fence_arm_tag,

    input  logic             dec_valid[DEC_SOURCES],
    output logic             dec_ready[DEC_SOURCES],
    input  logic [TAG_W-1:0] dec_tag  [DEC_SOURCES],
    input  logic             dec_mark [DEC_SOURCES],

    output logic             fence_done_valid,
    input  logic             fence_done_ready,
    output logic [TAG_W-1:0] fence_done_tag,
    output logic             fence_done_replay,

    input  logic [TAG_W-1:0] write_lookup_tag,
    output logic             write_lookup_live,
    output logic             write_lookup_discard,

    input  logic [  TAG_W-1:0] read_lookup_tag  [3],
    output logic               read_lookup_live [3],
    output logic [DRIVE_W-1:0] read_lookup_drive[3],
    output logic               read_lookup_discard,

    output logic replay_mark,

    output logic busy
);
  localparam int unsigned COUNT_W = OUTSTANDING_W;
  localparam int unsigned GROUPS = NUM_TAGS / 32;
  localparam int unsigned SOURCE_W = $clog2(DEC_SOURCES);

  // per-tag state in flops
  logic [NUM_TAGS-1:0] live;
  logic [NUM_TAGS-1:0] replay;
  logic [NUM_TAGS-1:0] aborted;
  logic [NUM_TAGS-1:0] armed;
  logic [NUM_TAGS-1:0] done;
  logic [NUM_TAGS-1:0] inc_fresh;
  logic [NUM_TAGS-1:0] dec_fresh;
  logic [NUM_TAGS-1:0] fenced;
  logic [ DRIVE_W-1:0] tag_drive [NUM_TAGS];

  assign write_lookup_live = live[write_lookup_tag];
  assign write_lookup_discard = replay[write_lookup_tag] || aborted[write_lookup_tag];

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      read_lookup_live[i]  = live[read_lookup_tag[i]];
      read_lookup_drive[i] = tag_drive[read_lookup_tag[i]];
    end
  end

  if (WRITE_PATH) begin : g_read_discard
    assign read_lookup_discard = replay[read_lookup_tag[0]] || aborted[read_lookup_tag[0]];
  end else begin : g_no_read_discard
    assign read_lookup_discard = 1'b0;
  end

  // increment and fence issue
  logic fence_accept;
  logic issue_valid;
  logic issue_fence;
  logic [TAG_W-1:0] issue_tag;

  // A fence waits until no burst that passed the fenced check is still uncounted, so every write to
  // the tag is either counted before the fence or refused after it. Admission stops while it waits.
  assign fence_arm_ready = !inc_valid && !count_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) fence_waiting <= 1'b0;
    else fence_waiting <= fence_arm_valid && !fence_arm_ready;
  end
  assign fence_accept = fence_arm_valid && fence_arm_ready;

  // The fenced bit is looked up for the burst entering stage two and registered, with this cycle's
  // fence and tag_write applied, to keep the 1,024-way select out of fence_arm_ready.
  always_ff @(posedge clk) begin
    fence_lookup_fenced <= (fenced[fence_lookup_tag] || (fence_accept && fence_arm_tag == fence_lookup_tag))
        && !(tag_write_valid && tag_write_tag == fence_lookup_tag);
  end

  assign issue_valid = inc_valid || fence_accept;
  assign issue_fence = !inc_valid;
  assign issue_tag   = inc_valid ? inc_tag : fence_arm_tag;

  // Decrement issue, round robin over the sources. last_source and pick only ever hold a source
  // number, so the range tests on source numbers below never fail.
  logic [SOURCE_W-1:0] last_source;
  logic [SOURCE_W-1:0] pick;
  logic pick_valid;
  logic [TAG_W-1:0] pick_tag;
  logic pick_mark;

  always_comb begin
    pick = last_source;
    pick_valid = 1'b0;
    for (int k = 1; k <= DEC_SOURCES; k++) begin
      logic [  SOURCE_W:0] source;
      logic [SOURCE_W-1:0] candidate;
      source = (SOURCE_W + 1)'(last_source) + (SOURCE_W + 1)'(k);
      if (source >= (SOURCE_W + 1)'(DEC_SOURCES)) source = source - (SOURCE_W + 1)'(DEC_SOURCES);
      candidate = SOURCE_W'(source);
      if (!pick_valid && (32'(candidate) < DEC_SOURCES && dec_valid[candidate])) begin
        pick_valid = 1'b1;
        pick = candidate;
      end
    end
    for (int s = 0; s < DEC_SOURCES; s++) begin
      dec_ready[s] = pick_valid && (pick == SOURCE_W'(s));
    end
  end

  assign pick_tag  = (32'(pick) < DEC_SOURCES) ? dec_tag[pick] : '0;
  assign pick_mark = (32'(pick) < DEC_SOURCES) && dec_mark[pick];

  always_ff @(posedge clk) begin
    if (!rst_n) last_source <= '0;
    else if (pick_valid) last_source <= pick;
  end

  // counter copies: A is read by its own pipeline, B by the other one
  logic [COUNT_W-1:0] inc_a_data;
  logic [COUNT_W-1:0] inc_b_data;
  logic [COUNT_W-1:0] dec_a_data;
  logic [COUNT_W-1:0] dec_b_data;
  logic inc_write;
  logic [TAG_W-1:0] inc_write_tag;
  logic [COUNT_W-1:0] inc_write_value;
  logic dec_write;
  logic [TAG_W-1:0] dec_write_tag;
  logic [COUNT_W-1:0] dec_write_value;

  vgd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(COUNT_W)
  ) u_inc_a (
      .clk(clk),
      .write(inc_write),
      .write_addr(inc_write_tag),
      .write_data(inc_write_value),
      .read(issue_valid),
      .read_addr(issue_tag),
      .read_data(inc_a_data)
  );

  vgd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(COUNT_W)
  ) u_dec_b (
      .clk(clk),
      .write(dec_write),
      .write_addr(dec_write_tag),
      .write_data(dec_write_value),
      .read(issue_valid),
      .read_addr(issue_tag),
      .read_data(dec_b_data)
  );

  vgd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(COUNT_W)
  ) u_dec_a (
      .clk(clk),
      .write(dec_write),
      .write_addr(dec_write_tag),
      .write_data(dec_write_value),
      .read(pick_valid),
      .read_addr(pick_tag),
      .read_data(dec_a_data)
  );

  vgd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(COUNT_W)
  ) u_inc_b (
      .clk(clk),
      .write(inc_write),
      .write_addr(inc_write_tag),
      .write_data(inc_write_value),
      .read(pick_valid),
      .read_addr(pick_tag),
      .read_data(inc_b_data)
  );

  // compare stage registers
  logic inc_stage_valid;
  logic inc_stage_fence;
  logic [TAG_W-1:0] inc_stage_tag;
  logic inc_stage_inc_fresh;
  logic inc_stage_dec_fresh;
  logic dec_stage_valid;
  logic dec_stage_mark;
  logic [TAG_W-1:0] dec_stage_tag;
  logic dec_stage_inc_fresh;
  logic dec_stage_dec_fresh;

  // writes of the previous cycle, missed by this cycle's read
  logic [COUNT_W-1:0] inc_last_value;
  logic [COUNT_W-1:0] dec_last_value;

  // The forwarding matches are decided in the read cycle and registered, because the tag
  // compares in the compare cycle sat in front of the adders and the counter write fan-out.
  logic inc_own_last;
  logic inc_dec_now;
  logic inc_dec_last;
  logic dec_own_last;
  logic dec_inc_now;
  logic dec_inc_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_stage_valid <= 1'b0;
      dec_stage_valid <= 1'b0;
      inc_own_last <= 1'b0;
      inc_dec_now <= 1'b0;
      inc_dec_last <= 1'b0;
      dec_own_last <= 1'b0;
      dec_inc_now <= 1'b0;
      dec_inc_last <= 1'b0;
    end else begin
      inc_stage_valid <= issue_valid;
      dec_stage_valid <= pick_valid;
      inc_own_last <= inc_write && inc_write_tag == issue_tag;
      inc_dec_now <= pick_valid && pick_tag == issue_tag;
      inc_dec_last <= dec_write && dec_write_tag == issue_tag;
      dec_own_last <= dec_write && dec_write_tag == pick_tag;
      dec_inc_now <= inc_valid && inc_tag == pick_tag;
      dec_inc_last <= inc_write && inc_write_tag == pick_tag;
    end
  end

  // The fresh bits are sampled with the RAM read, so both miss the same writes and the forwarding
  // below covers them. A tag_write in the read cycle clears the sample as it clears the bit.
  logic issue_cleared;
  logic [DEC_SOURCES-1:0] source_inc_fresh;
  logic [DEC_SOURCES-1:0] source_dec_fresh;

  assign issue_cleared = tag_write_valid && tag_write_tag == issue_tag;

  // Each source's fresh bits are selected before the source choice, to keep the round robin out of
  // the 1,024-way select.
  always_comb begin
    for (int s = 0; s < DEC_SOURCES; s++) begin
      logic cleared;
      cleared = tag_write_valid && tag_write_tag == dec_tag[s];
      source_inc_fresh[s] = inc_fresh[dec_tag[s]] && !cleared;
      source_dec_fresh[s] = dec_fresh[dec_tag[s]] && !cleared;
    end
  end

  always_ff @(posedge clk) begin
    inc_stage_fence <= issue_fence;
    inc_stage_tag <= issue_tag;
    inc_stage_inc_fresh <= inc_fresh[issue_tag] && !issue_cleared;
    inc_stage_dec_fresh <= dec_fresh[issue_tag] && !issue_cleared;
    dec_stage_mark <= pick_mark;
    dec_stage_tag <= pick_tag;
    dec_stage_inc_fresh <= 32'(pick) < DEC_SOURCES && source_inc_fresh[pick];
    dec_stage_dec_fresh <= 32'(pick) < DEC_SOURCES && source_dec_fresh[pick];
    inc_last_value <= inc_write_value;
    dec_last_value <= dec_write_value;
  end

  // increment stage
  logic [COUNT_W-1:0] inc_old;
  logic [COUNT_W-1:0] dec_seen_by_fence;
  logic fence_zero;

  always_comb begin
    if (inc_own_last) inc_old = inc_last_value;
    else if (inc_stage_inc_fresh) inc_old = inc_a_data;
    else inc_old = '0;

    if (inc_dec_now) dec_seen_by_fence = dec_write_value;
    else if (inc_dec_last) dec_seen_by_fence = dec_last_value;
    else if (inc_stage_dec_fresh) dec_seen_by_fence = dec_b_data;
    else dec_seen_by_fence = '0;
  end

  assign inc_write = inc_stage_valid && !inc_stage_fence;
  assign inc_write_tag = inc_stage_tag;
  assign inc_write_value = inc_old + 1'b1;
  assign fence_zero = inc_old == dec_seen_by_fence;

  // update stage, one cycle after the compare
  logic fence_update;
  logic fence_update_zero;
  logic [TAG_W-1:0] fence_update_tag;
  logic dec_update;
  logic [TAG_W-1:0] dec_update_tag;

  // decrement stage
  logic [COUNT_W-1:0] dec_old;
  logic [COUNT_W-1:0] inc_seen_by_dec;
  logic dec_armed;
  logic dec_zero;

  always_comb begin
    if (dec_own_last) dec_old = dec_last_value;
    else if (dec_stage_dec_fresh) dec_old = dec_a_data;
    else dec_old = '0;

    if (dec_inc_now) inc_seen_by_dec = inc_write_value;
    else if (dec_inc_last) inc_seen_by_dec = inc_last_value;
    else if (dec_stage_inc_fresh) inc_seen_by_dec = inc_b_data;
    else inc_seen_by_dec = '0;
  end

  // The armed bit lags the compare by the update stage, so the update in flight is forwarded.
  always_comb begin
    dec_armed = armed[dec_stage_tag];
    if (fence_update && !fence_update_zero && fence_update_tag == dec_stage_tag) dec_armed = 1'b1;
    if (dec_update && dec_update_tag == dec_stage_tag) dec_armed = 1'b0;
  end

  assign dec_write = dec_stage_valid;
  assign dec_write_tag = dec_stage_tag;
  assign dec_write_value = dec_old + 1'b1;
  assign dec_zero = dec_stage_valid && dec_armed && (dec_write_value == inc_seen_by_dec);

  // A tag_write in the compare cycle cancels the update, as it would have cleared the bits.
  logic fence_cleared;
  logic dec_cleared;

  assign fence_cleared = tag_write_valid && tag_write_tag == inc_stage_tag;
  assign dec_cleared   = tag_write_valid && tag_write_tag == dec_stage_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_update <= 1'b0;
      dec_update   <= 1'b0;
    end else begin
      fence_update <= inc_stage_valid && inc_stage_fence && !fence_cleared;
      dec_update   <= dec_zero && !dec_cleared;
    end
  end

  always_ff @(posedge clk) begin
    fence_update_zero <= fence_zero;
    fence_update_tag <= inc_stage_tag;
    dec_update_tag <= dec_stage_tag;
  end

  // abort and read marks: generation read in the cycle of the mark, compared in the next
  logic generation_read_valid;
  cid_t generation_request;
  logic abort_stage_valid;
  logic mark_waiting;
  logic mark_stage_valid;
  cid_t abort_stage;
  logic [GEN_W-1:0] generation_read;
  logic generation_bypass_valid;
  logic [TAG_W-1:0] generation_bypass_tag;
  logic [GEN_W-1:0] generation_bypass;
  logic [GEN_W-1:0] abort_current;
  logic abort_hit;
  logic mark_hit;

  if (WRITE_PATH) begin : g_read_mark
    // A read mark taken beside an abort mark waits in a register until a cycle without one, so
    // the ready comes from a flop and not through the abort valid of another unit.
    logic mark_take;
    logic mark_read;
    cid_t mark_held;

    assign read_mark_ready = !mark_waiting;
    assign mark_take = read_mark_valid && read_mark_ready;
    assign mark_read = !abort_valid && (mark_waiting || mark_take);
    assign generation_read_valid = abort_valid || mark_read;
    assign generation_request = abort_valid ? abort : mark_waiting ? mark_held : read_mark;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mark_waiting <= 1'b0;
        mark_stage_valid <= 1'b0;
      end else begin
        mark_waiting <= abort_valid && (mark_waiting || mark_take);
        mark_stage_valid <= mark_read;
      end
    end

    always_ff @(posedge clk) begin
      if (mark_take) mark_held <= read_mark;
    end
  end else begin : g_no_read_mark
    assign read_mark_ready = 1'b0;
    assign generation_read_valid = abort_valid;
    assign generation_request = abort;
    assign mark_stage_valid = 1'b0;
    assign mark_waiting = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_mark;
    assign unused_mark = ^{read_mark_valid, read_mark};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  vgd_ram_1r1w #(
      .DEPTH(NUM_TAGS),
      .WIDTH(GEN_W)
  ) u_generation (
      .clk(clk),
      .write(tag_write_valid),
      .write_addr(tag_write_tag),
      .write_data(tag_write_generation),
      .read(generation_read_valid),
      .read_addr(generation_request.tag),
      .read_data(generation_read)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_stage_valid <= 1'b0;
      generation_bypass_valid <= 1'b0;
    end else begin
      abort_stage_valid <= abort_valid;
      generation_bypass_valid <= tag_write_valid;
    end
  end

  always_ff @(posedge clk) begin
    abort_stage <= generation_request;
    generation_bypass_tag <= tag_write_tag;
    generation_bypass <= tag_write_generation;
  end

  // a tag_write in the read cycle is not seen by the read
  assign abort_current = (generation_bypass_valid && generation_bypass_tag == abort_stage.tag)
      ? generation_bypass : generation_read;
  assign abort_hit = abort_stage_valid && live[abort_stage.tag] && abort_current == abort_stage.generation;
  assign mark_hit = mark_stage_valid && live[abort_stage.tag] && abort_current == abort_stage.generation;

  // fence done, picked 32 x 32
  // The group is chosen a cycle ahead from the done flags as they were, which
  // keeps the group summary off the path from the flags back into themselves.
  // A group emptied since then gives a cycle with no pick.
  logic [GROUPS-1:0] group_any;
  logic [4:0] group_next;
  logic [4:0] group_pick;
  logic [4:0] bit_pick;
  logic [31:0] group_bits;
  logic any_done;
  logic [TAG_W-1:0] done_pick;
  logic load_done;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) group_any[g] = |done[g*32+:32];
    group_next = '0;
    for (int g = GROUPS - 1; g >= 0; g--) if (group_any[g]) group_next = 5'(g);
    group_bits = done[32*group_pick+:32];
    bit_pick   = '0;
    for (int b = 31; b >= 0; b--) if (group_bits[b]) bit_pick = 5'(b);
  end

  assign any_done  = |group_bits;
  assign done_pick = {group_pick, bit_pick};
  assign load_done = any_done && (!fence_done_valid || fence_done_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) group_pick <= '0;
    else group_pick <= group_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_done_valid <= 1'b0;
    end else if (!fence_done_valid || fence_done_ready) begin
      fence_done_valid <= any_done;
    end
  end

  always_ff @(posedge clk) begin
    if (load_done) begin
      fence_done_tag <= done_pick;
      fence_done_replay <= replay[done_pick] || aborted[done_pick]
          || ((abort_hit || mark_hit) && abort_stage.tag == done_pick);
    end
  end

  // replay marks, counted once per command
  logic new_mark;
  logic marks_pending;

  assign new_mark = dec_stage_valid && dec_stage_mark && !replay[dec_stage_tag];

  if (WRITE_PATH) begin : g_mark_count
    // Both kinds of mark can be new in one cycle, so the pulses are queued. They are registered
    // first to keep the replay-bit select out of the counter's adder.
    logic new_read_mark;
    logic own_counted;
    logic read_counted;
    logic [15:0] pending;

    assign new_read_mark = mark_hit && !replay[abort_stage.tag]
        && !(dec_stage_valid && dec_stage_mark && dec_stage_tag == abort_stage.tag);
    assign marks_pending = pending != '0 || own_counted || read_counted;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        own_counted <= 1'b0;
        read_counted <= 1'b0;
        pending <= '0;
        replay_mark <= 1'b0;
      end else begin
        own_counted <= new_mark;
        read_counted <= new_read_mark;
        pending <= pending + 16'(own_counted) + 16'(read_counted) - 16'(pending != '0);
        replay_mark <= pending != '0;
      end
    end
  end else begin : g_own_count
    assign marks_pending = 1'b0;

    always_ff @(posedge clk) begin
      if (!rst_n) replay_mark <= 1'b0;
      else replay_mark <= new_mark;
    end
  end

  // tag state updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      replay <= '0;
      aborted <= '0;
      armed <= '0;
      done <= '0;
      inc_fresh <= '0;
      dec_fresh <= '0;
      fenced <= '0;
    end else begin
      if (fence_accept) fenced[fence_arm_tag] <= 1'b1;
      if (inc_write) inc_fresh[inc_write_tag] <= 1'b1;
      if (dec_write) dec_fresh[dec_write_tag] <= 1'b1;
      if (dec_stage_valid && dec_stage_mark) replay[dec_stage_tag] <= 1'b1;
      if (mark_hit) replay[abort_stage.tag] <= 1'b1;
      if (abort_hit) aborted[abort_stage.tag] <= 1'b1;
      if (fence_update) begin
        if (fence_update_zero) done[fence_update_tag] <= 1'b1;
        else armed[fence_update_tag] <= 1'b1;
      end
      if (dec_update) begin
        done[dec_update_tag]  <= 1'b1;
        armed[dec_update_tag] <= 1'b0;
      end
      if (load_done) begin
        done[done_pick] <= 1'b0;
        live[done_pick] <= 1'b0;
      end
      if (tag_write_valid) begin
        live[tag_write_tag] <= 1'b1;
        replay[tag_write_tag] <= 1'b0;
        aborted[tag_write_tag] <= 1'b0;
        armed[tag_write_tag] <= 1'b0;
        done[tag_write_tag] <= 1'b0;
        inc_fresh[tag_write_tag] <= 1'b0;
        dec_fresh[tag_write_tag] <= 1'b0;
        fenced[tag_write_tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_write_valid) tag_drive[tag_write_tag] <= tag_write_drive;
  end

  assign busy = armed != '0 || done != '0 || inc_stage_valid || dec_stage_valid || fence_update ||
      abort_stage_valid || mark_waiting || mark_stage_valid || marks_pending || fence_done_valid;
endmodule
