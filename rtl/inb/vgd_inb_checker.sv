module vgd_inb_checker
  import vgd_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic              s_axi_awvalid,
    input logic              s_axi_awready,
    input logic              s_axi_wready,
    input logic              s_axi_arvalid,
    input logic              s_axi_arready,
    input logic              s_axi_bvalid,
    input logic              s_axi_bready,
    input logic [S_ID_W-1:0] s_axi_bid,
    input logic [       1:0] s_axi_bresp,
    input logic              s_axi_rvalid,
    input logic              s_axi_rready,
    input logic [S_ID_W-1:0] s_axi_rid,
    input logic [       1:0] s_axi_rresp,
    input logic              s_axi_rlast,

    input logic                          miss_valid,
    input logic                          miss_ready,
    input inbound_miss_t                 miss,
    input logic                          lookup_valid,
    input logic                          release_mem_valid,
    input logic                          release_mem_ready,
    input logic                          release_up_valid,
    input logic                          release_up_ready,
    input logic                          fence_arm_valid,
    input logic                          fence_arm_ready,
    input logic           [   TAG_W-1:0] fence_arm,
    input logic                          stage_two_valid,
    input logic           [   TAG_W-1:0] stage_two_tag,
    input logic                          stage_two_fenced,
    input logic           [NUM_TAGS-1:0] fenced,
    input logic                          fence_done_valid,
    input logic                          fence_done_ready,
    input fence_done_t                   fence_done,
    input logic                          cqe_valid,
    input logic                          cqe_ready,
    input cqe_write_t                    cqe,
    input logic                          read_valid,
    input logic                          read_ready,
    input aperture_read_t                read,
    input logic                          rdata_ready,

    input logic              mem_aw_valid,
    input logic              mem_aw_ready,
    input logic [ADDR_W-1:0] mem_aw_addr,
    input logic              mem_w_valid,
    input logic              mem_w_ready,
    input logic              mem_w_last,
    input logic              up_aw_valid,
    input logic              up_aw_ready,
    input logic [ADDR_W-1:0] up_aw_addr,
    input logic              up_w_valid,
    input logic              up_w_ready,
    input logic              up_w_last,

    input logic decided_push_valid,
    input logic decided_push_ready,
    input logic b_push_valid,
    input logic b_push_ready,
    input logic mem_dec_push_valid,
    input logic mem_dec_push_ready,
    input logic up_dec_push_valid,
    input logic up_dec_push_ready,
    input logic stage_miss_push_valid,
    input logic stage_miss_push_ready,
    input logic mem_beat_push_valid,
    input logic mem_beat_push_ready,
    input logic up_beat_push_valid,
    input logic up_beat_push_ready,
    input logic stage_miss_fire,
    input logic stage_miss_owed,
    input logic stage_fill_valid,
    input logic stage_fill_owed,
    input logic stage_read_fire,
    input logic stage_read_free,
    input logic stage_write,
    input logic stage_write_free,
    input logic request_push_valid,
    input logic request_push_ready,
    input logic order_push_valid,
    input logic order_push_ready,

    input logic                  tag_write_valid,
    input logic [     TAG_W-1:0] tag_write_tag,
    input logic [     GEN_W-1:0] tag_write_generation,
    input logic [  NUM_TAGS-1:0] live,
    input logic                  abort_mark_valid,
    input logic                  abort_mark_ready,
    input cid_t                  abort_mark,
    input logic [NUM_DRIVES-1:0] contained,
    input logic                  write_decode_valid,
    input logic [     TAG_W-1:0] write_decode_tag,
    input logic                  write_decode_found,
    input logic [   DRIVE_W-1:0] write_decode_requester,
    input logic                  write_decode_data,
    input logic [           1:0] write_decode_resp,
    input logic                  read_decode_valid,
    input logic                  read_decode_found,
    input logic [   DRIVE_W-1:0] read_decode_requester,
    input logic                  read_decode_forward,
    input logic                  tag_write_source,
    input logic                  source_valid,
    input logic                  source_ready,
    input wrp_read_t             source,
    input logic                  source_rdata_ready,
    input logic                  read_mark_valid,
    input logic                  read_mark_ready,

    input logic                                  issue_start,
    input logic [                   EPOCH_W-1:0] issue_epoch,
    input logic [                   EPOCH_W-1:0] atc_epoch,
    input logic                                  stage_slot_any,
    input logic                                  stage_finish,
    input logic [vgd_inb_pkg::STAGE_SLOT_W-1:0]  stage_finish_slot,
    input logic [                     TAG_W-1:0] stage_finish_tag,
    input logic [ vgd_inb_pkg::STAGE_SLOTS-1:0]  stage_waiting,
    input logic                                  read_list,
    input logic [                     TAG_W-1:0] read_list_tag
);

  // the registered reset and the reset register ahead of it start from random values, so a single
  // low sample at power-up can be followed by a high one; nothing is checked before two low
  // samples in a row
  logic reset_low;
  logic reset_seen;
  initial begin
    reset_low  = 1'b0;
    reset_seen = 1'b0;
  end
  always @(posedge clk) begin
    reset_low <= !rst_n;
    if (!rst_n && reset_low) reset_seen <= 1'b1;
  end

  // quiet in every cycle after an edge with the registered reset low, up to the edge at
  // which running rises
  logic in_reset;
  initial in_reset = 1'b0;
  always @(posedge clk) in_reset <= !rst_n;

  assert property (@(posedge clk) in_reset |-> !(s_axi_awready || s_axi_wready || s_axi_arready || s_axi_bvalid
      || s_axi_rvalid || miss_valid || lookup_valid || release_mem_valid || release_up_valid || fence_arm_ready
      || fence_done_valid || cqe_valid || read_valid || rdata_ready || mem_aw_valid || mem_w_valid
      || up_aw_valid || up_w_valid || abort_mark_ready || source_valid || source_rdata_ready
      || read_mark_ready));

  // sources hold their offer
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) miss_valid && !miss_ready |=> miss_valid && $stable(
      miss
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_done_valid && !fence_done_ready |=> fence_done_valid && $stable(
      fence_done
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) cqe_valid && !cqe_ready |=> cqe_valid && $stable(cqe));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) source_valid && !source_ready |=> source_valid && $stable(
      source
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_valid && !read_ready |=> read_valid && $stable(
      read
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_aw_valid && !mem_aw_ready |=> mem_aw_valid && $stable(
      mem_aw_addr
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) up_aw_valid && !up_aw_ready |=> up_aw_valid && $stable(
      up_aw_addr
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mem_w_valid && !mem_w_ready |=> mem_w_valid && $stable(
      mem_w_last
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) up_w_valid && !up_w_ready |=> up_w_valid && $stable(
      up_w_last
  ));

  // one fence_done per accepted fence_arm
  logic [NUM_TAGS-1:0] armed;
  always_ff @(posedge clk) begin
    if (!rst_n) armed <= '0;
    else begin
      if (fence_done_valid && fence_done_ready) armed[fence_done.tag] <= 1'b0;
      if (fence_arm_valid && fence_arm_ready) armed[fence_arm] <= 1'b1;
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_done_valid |-> armed[fence_done.tag]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_arm_valid && fence_arm_ready |-> !armed[fence_arm]);

  // the registered fenced bit of stage two matches a direct read
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stage_two_valid |-> stage_two_fenced == fenced[stage_two_tag]);

  // epoch releases are never refused
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) release_mem_valid |-> release_mem_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) release_up_valid |-> release_up_ready);

  // internal queues are sized so that no push is ever refused
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) decided_push_valid |-> decided_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) b_push_valid |-> b_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mem_dec_push_valid |-> mem_dec_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) up_dec_push_valid |-> up_dec_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stage_miss_push_valid |-> stage_miss_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mem_beat_push_valid |-> mem_beat_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) up_beat_push_valid |-> up_beat_push_ready);

  // tickets: never reused before their fill, and every fill answers an owed ticket
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stage_miss_fire |-> !stage_miss_owed);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stage_fill_valid |-> stage_fill_owed);

  // staging beats: written only when free, read only when in use
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stage_write |-> stage_write_free);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) stage_read_fire |-> !stage_read_free);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) request_push_valid |-> request_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) order_push_valid |-> order_push_ready);

  // abort marks are taken in every cycle out of reset
  assert property (@(posedge clk) reset_seen && !in_reset |-> abort_mark_ready);

  // own copy of the abort rule: a mark naming the live command's generation takes effect in the
  // cycle after its handshake, and a tag_write in that cycle wins
  logic [GEN_W-1:0] generation[NUM_TAGS];
  logic [NUM_TAGS-1:0] aborted;
  logic mark_valid;
  cid_t mark;

  always_ff @(posedge clk) begin
    if (tag_write_valid) generation[tag_write_tag] <= tag_write_generation;
    mark <= abort_mark;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_valid <= 1'b0;
      aborted <= '0;
    end else begin
      mark_valid <= abort_mark_valid && abort_mark_ready;
      if (mark_valid && live[mark.tag] && generation[mark.tag] == mark.generation) aborted[mark.tag] <= 1'b1;
      if (tag_write_valid) aborted[tag_write_tag] <= 1'b0;
    end
  end

  // data for an aborted command is never forwarded, and its fence reports a replay
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_decode_valid && aborted[write_decode_tag] |-> !write_decode_data);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_done_valid && aborted[fence_done.tag] |-> fence_done.replay);

  // an access handshaked in the cycle after its requester's contained bit is refused
  logic [NUM_DRIVES-1:0] contained_before;
  logic [NUM_DRIVES-1:0] write_contained;
  logic [NUM_DRIVES-1:0] read_contained;

  always_ff @(posedge clk) begin
    if (!rst_n) contained_before <= '0;
    else contained_before <= contained;
    if (s_axi_awvalid && s_axi_awready) write_contained <= contained_before;
    if (s_axi_arvalid && s_axi_arready) read_contained <= contained_before;
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_decode_valid && write_decode_found && write_contained[write_decode_requester]
      |-> write_decode_resp != RESP_OKAY);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_decode_valid && read_decode_found && read_contained[read_decode_requester] |-> !read_decode_forward);

  // corner cases and limits
  logic [TAG_W-1:0] slot_tag[vgd_inb_pkg::STAGE_SLOTS];
  logic arm_tag_staged;

  always_ff @(posedge clk) begin
    if (stage_finish) slot_tag[stage_finish_slot] <= stage_finish_tag;
  end

  always_comb begin
    arm_tag_staged = 1'b0;
    for (int s = 0; s < vgd_inb_pkg::STAGE_SLOTS; s++) begin
      if (stage_waiting[s] && slot_tag[s] == fence_arm) arm_tag_staged = 1'b1;
    end
  end

  inv_before_issue_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) issue_start && issue_epoch != atc_epoch);

  cqe_while_staged_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_arm_valid && fence_arm_ready && arm_tag_staged);

  staging_full_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) !stage_slot_any);

  aborted_list_read_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_decode_valid && read_list && read_decode_forward && aborted[read_list_tag]);

  // write-path channels: idle in the read-only build; a read mark taken beside an abort mark
  // waits until a cycle without one, and no read mark is taken while it waits
  if (WRITE_PATH) begin : g_source_rules
    logic [NUM_TAGS-1:0] source_command;
    logic read_mark_waiting;

    always_ff @(posedge clk) begin
      if (tag_write_valid) source_command[tag_write_tag] <= tag_write_source;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) read_mark_waiting <= 1'b0;
      else read_mark_waiting <= abort_mark_valid && abort_mark_ready
          && (read_mark_waiting || (read_mark_valid && read_mark_ready));
    end

    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_mark_waiting |-> !read_mark_ready);
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !in_reset && !read_mark_waiting |-> read_mark_ready);
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        write_decode_valid && source_command[write_decode_tag] |-> !write_decode_data);

    read_mark_beside_abort_c :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        read_mark_valid && read_mark_ready && abort_mark_valid && abort_mark_ready);

    read_mark_waits_c :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        read_mark_waiting && abort_mark_valid && read_mark_valid);
  end else begin : g_no_source
    assert property (@(posedge clk) !(source_valid || source_rdata_ready || read_mark_ready));

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_source;
    assign unused_source = ^{tag_write_source, read_mark_valid};
    /* verilator lint_on UNUSEDSIGNAL */
  end
endmodule
