module vgd_formal_count
  import vgd_pkg::*;
#(
    localparam int unsigned DEC_SOURCES = 3,
    localparam int unsigned COUNT_W = OUTSTANDING_W
) (
    input logic clk,
    input logic rst_n,

    input logic               tag_write_valid,
    input logic [  TAG_W-1:0] tag_write_tag,
    input logic [DRIVE_W-1:0] tag_write_drive,
    input logic [  GEN_W-1:0] tag_write_generation,

    input logic abort_valid,
    input cid_t abort,

    input logic             inc_valid,
    input logic [TAG_W-1:0] inc_tag,
    input logic             count_pending,

    input  logic [TAG_W-1:0] fence_lookup_tag,
    output logic             fence_lookup_fenced,
    output logic             fence_waiting,

    input  logic             fence_arm_valid,
    output logic             fence_arm_ready,
    input  logic [TAG_W-1:0] fence_arm_tag,

    input  logic [DEC_SOURCES-1:0]            dec_valid,
    output logic [DEC_SOURCES-1:0]            dec_ready,
    input  logic [DEC_SOURCES-1:0][TAG_W-1:0] dec_tag,
    input  logic [DEC_SOURCES-1:0]            dec_mark,

    output logic             fence_done_valid,
    input  logic             fence_done_ready,
    output logic [TAG_W-1:0] fence_done_tag,
    output logic             fence_done_replay,

    output logic replay_mark,
    output logic busy,

    // tag to follow, sampled in reset
    input logic [TAG_W-1:0] watch_tag,

    // the watched tag's command, its fence and its writes not yet acknowledged
    output logic [TAG_W-1:0] watched,
    output logic             live_model,
    output logic             fenced_model,
    output logic [COUNT_W:0] outstanding,
    output logic [      1:0] dec_waiting
);
  logic dec_valid_array[DEC_SOURCES];
  logic dec_ready_array[DEC_SOURCES];
  logic [TAG_W-1:0] dec_tag_array[DEC_SOURCES];
  logic dec_mark_array[DEC_SOURCES];
  logic [TAG_W-1:0] read_lookup_tag[3];
  logic inc_fire;
  logic dec_fire;
  logic fence_fire;
  logic done_fire;

  for (genvar s = 0; s < DEC_SOURCES; s++) begin : g_source
    assign dec_valid_array[s] = dec_valid[s];
    assign dec_ready[s] = dec_ready_array[s];
    assign dec_tag_array[s] = dec_tag[s];
    assign dec_mark_array[s] = dec_mark[s];
  end

  assign read_lookup_tag = '{default: '0};

  vgd_inb_count #(
      .DEC_SOURCES(DEC_SOURCES),
      .WRITE_PATH(1'b0)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .tag_write_valid(tag_write_valid),
      .tag_write_tag(tag_write_tag),
      .tag_write_drive(tag_write_drive),
      .tag_write_generation(tag_write_generation),
      .abort_valid(abort_valid),
      .abort(abort),
      .read_mark_valid(1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      .read_mark_ready(),
      .read_mark('0),
      .inc_valid(inc_valid),
      .inc_tag(inc_tag),
      .count_pending(count_pending),
      .fence_lookup_tag(fence_lookup_tag),
      .fence_lookup_fenced(fence_lookup_fenced),
      .fence_waiting(fence_waiting),
      .fence_arm_valid(fence_arm_valid),
      .fence_arm_ready(fence_arm_ready),
      .fence_arm_tag(fence_arm_tag),
      .dec_valid(dec_valid_array),
      .dec_ready(dec_ready_array),
      .dec_tag(dec_tag_array),
      .dec_mark(dec_mark_array),
      .fence_done_valid(fence_done_valid),
      .fence_done_ready(fence_done_ready),
      .fence_done_tag(fence_done_tag),
      .fence_done_replay(fence_done_replay),
      .write_lookup_tag('0),
      .write_lookup_live(),
      .write_lookup_discard(),
      .read_lookup_tag(read_lookup_tag),
      .read_lookup_live(),
      .read_lookup_drive(),
      .read_lookup_discard(),
      /* verilator lint_on PINCONNECTEMPTY */
      .replay_mark(replay_mark),
      .busy(busy)
  );

  assign inc_fire = inc_valid && inc_tag == watched;
  assign fence_fire = fence_arm_valid && fence_arm_ready && fence_arm_tag == watched;
  assign done_fire = fence_done_valid && fence_done_ready && fence_done_tag == watched;

  always_comb begin
    dec_fire = 1'b0;
    dec_waiting = '0;
    for (int s = 0; s < DEC_SOURCES; s++) begin
      if (dec_valid[s] && dec_ready[s] && dec_tag[s] == watched) dec_fire = 1'b1;
      if (dec_valid[s] && dec_tag[s] == watched) dec_waiting = dec_waiting + 1'b1;
    end
  end

  // a command lives from its tag write until its fence completion is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched <= watch_tag;
      live_model <= 1'b0;
      fenced_model <= 1'b0;
      outstanding <= '0;
    end else begin
      if (tag_write_valid && tag_write_tag == watched) begin
        live_model <= 1'b1;
        fenced_model <= 1'b0;
        outstanding <= '0;
      end else begin
        if (fence_fire) fenced_model <= 1'b1;
        if (done_fire) begin
          live_model <= 1'b0;
          fenced_model <= 1'b0;
        end
        outstanding <= outstanding + (COUNT_W + 1)'(inc_fire) - (COUNT_W + 1)'(dec_fire);
      end
    end
  end

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // a tag is written again only after its fence completed, writes are counted only for a live
  // command before its fence, and every B response belongs to a counted write
  always_comb begin
    if (rst_n) begin
      if (tag_write_valid && tag_write_tag == watched) assume (!live_model);
      if (inc_fire) assume (live_model && !fenced_model && outstanding < (COUNT_W + 1)'((1 << COUNT_W) - 1));
      if (fence_arm_valid && fence_arm_tag == watched) assume (live_model && !fenced_model);
      assume ((COUNT_W + 1)'(dec_waiting) <= outstanding);
    end
  end

  // the counters of the watched tag against the model, so that the proof closes by induction
  logic [COUNT_W-1:0] inc_committed;
  logic [COUNT_W-1:0] dec_committed;
  logic inc_staged;
  logic dec_staged;
  logic fence_staged;
  logic fence_updating;
  logic dec_updating;
  logic done_pending;
  logic [2:0] phases;

  assign inc_committed = u_count.inc_fresh[watched] ? u_count.u_inc_a.g_flops.storage[watched] : '0;
  assign dec_committed = u_count.dec_fresh[watched] ? u_count.u_dec_a.g_flops.storage[watched] : '0;
  assign inc_staged = u_count.inc_stage_valid && !u_count.inc_stage_fence && u_count.inc_stage_tag == watched;
  assign dec_staged = u_count.dec_stage_valid && u_count.dec_stage_tag == watched;
  assign fence_staged = u_count.inc_stage_valid && u_count.inc_stage_fence && u_count.inc_stage_tag == watched;
  assign fence_updating = u_count.fence_update && u_count.fence_update_tag == watched;
  assign dec_updating = u_count.dec_update && u_count.dec_update_tag == watched;
  assign done_pending = fence_done_valid && fence_done_tag == watched;
  assign phases = 3'(fence_staged) + 3'(fence_updating) + 3'(u_count.armed[watched]) + 3'(u_count.done[watched])
      + 3'(done_pending);

  always_comb begin
    if (started && rst_n) begin
`ifdef COUNT_INVARIANTS
      if (u_count.inc_fresh[watched]) begin
        assert (u_count.u_inc_a.g_flops.storage[watched] == u_count.u_inc_b.g_flops.storage[watched]);
      end
      if (u_count.dec_fresh[watched]) begin
        assert (u_count.u_dec_a.g_flops.storage[watched] == u_count.u_dec_b.g_flops.storage[watched]);
      end
      assert (outstanding <= (COUNT_W + 1)'((1 << COUNT_W) - 1));
      assert (u_count.last_source < 2'(DEC_SOURCES));
      assert (u_count.group_pick < 5'(NUM_TAGS / 32));
      if (!live_model) begin
        assert (outstanding == '0 && !fenced_model);
        assert (!inc_staged && !dec_staged && phases == '0 && !dec_updating);
      end else begin
        assert (inc_committed + COUNT_W'(inc_staged) - dec_committed - COUNT_W'(dec_staged) == COUNT_W'(outstanding));
        if (u_count.inc_stage_valid && u_count.inc_stage_tag == watched) begin
          assert (u_count.inc_old == inc_committed);
        end
        if (dec_staged) begin
          assert (u_count.dec_old == dec_committed);
          assert (u_count.inc_seen_by_dec == inc_committed + COUNT_W'(inc_staged));
        end
        if (fence_staged) assert (u_count.dec_seen_by_fence == dec_committed + COUNT_W'(dec_staged));
      end
      if (!fenced_model) begin
        assert (phases == '0 && !dec_updating);
      end else begin
        assert (live_model && !inc_staged && phases == 3'd1);
        if (fence_updating && u_count.fence_update_zero) assert (outstanding == '0);
        if (fence_updating && !u_count.fence_update_zero && outstanding == '0) assert (dec_staged);
        if (dec_updating) assert (u_count.armed[watched] && outstanding == '0);
        if (u_count.armed[watched] && outstanding == '0) assert (dec_staged || dec_updating);
        if (u_count.done[watched] || done_pending) assert (outstanding == '0 && !dec_staged && !dec_updating);
      end
`endif
    end
  end

  // the fence of a command completes only when every counted write has its B response
  always_comb begin
    if (started && rst_n) begin
`ifdef PROP_COUNT_FENCE
      if (fence_done_valid && fence_done_tag == watched) assert (live_model && fenced_model && outstanding == '0);
`endif
    end
  end
`endif
endmodule
