module vgd_cpl_checker
  import vgd_pkg::*;
#(
    localparam int unsigned RECORDS = 1 << MISS_ID_W
) (
    input logic clk,
    input logic rst_n,

    input logic                       fence_arm_valid,
    input logic                       fence_arm_ready,
    input logic         [  TAG_W-1:0] fence_arm_data,
    input logic                       tag_free_valid,
    input logic                       tag_free_ready,
    input logic         [  TAG_W-1:0] tag_free_data,
    input logic                       unpin_valid,
    input logic                       unpin_ready,
    input logic         [ SLOT_W-1:0] unpin_data,
    input logic                       sq_head_valid,
    input logic                       sq_head_ready,
    input sq_head_t                   sq_head_data,
    input logic                       admin_cqe_valid,
    input logic                       admin_cqe_ready,
    input admin_cqe_t                 admin_cqe_data,
    input logic                       release_record_valid,
    input logic                       release_record_ready,
    input logic         [EPOCH_W-1:0] release_record_data,
    input logic                       irq_valid,
    input logic                       irq_ready,
    input logic         [ RING_W-1:0] irq_data,
    input logic                       halt_valid,
    input logic                       halt_ready,
    input ring_halt_t                 halt_data,
    input logic                       release_rid_valid,
    input logic                       release_rid_ready,
    input rid_release_t               release_rid_data,
    input logic                       xlate_valid,
    input logic                       xlate_ready,
    input xlate_req_t                 xlate_data,
    input logic                       page_req_valid,
    input logic                       page_req_ready,
    input page_req_t                  page_req_data,
    input logic                       page_rsp_ready,
    input logic                       replay_valid,
    input logic                       replay_ready,
    input replay_t                    replay_data,
    input logic                       cqe_seen_valid,
    input logic                       cqe_seen_ready,
    input logic         [  TAG_W-1:0] cqe_seen_data,
    input logic                       abort_cqe_valid,
    input logic                       abort_cqe_ready,
    input admin_cqe_t                 abort_cqe_data,

    input logic [RECORDS-1:0]            page_wait_slots,
    input logic [RECORDS-1:0][RID_W-1:0] slot_rid,

    input logic                   mem_aw_valid,
    input logic                   mem_aw_ready,
    input logic [     ADDR_W-1:0] mem_aw_addr,
    input logic [CLIENT_ID_W-1:0] mem_aw_id,
    input logic [      LEN_W-1:0] mem_aw_len,
    input logic                   mem_w_valid,
    input logic                   mem_w_ready,
    input logic [     STRB_W-1:0] mem_w_strb,
    input logic                   up_aw_valid,
    input logic                   up_aw_ready,
    input logic [     ADDR_W-1:0] up_aw_addr,
    input logic [CLIENT_ID_W-1:0] up_aw_id,
    input logic [      LEN_W-1:0] up_aw_len,
    input logic [     SIZE_W-1:0] up_aw_size,
    input logic [  UP_USER_W-1:0] up_aw_user,
    input logic                   up_w_valid,
    input logic                   up_w_ready,
    input logic [     STRB_W-1:0] up_w_strb,

    input logic open_ready,
    input logic cut_ready,
    input logic cqe_ready,
    input logic fence_done_ready,
    input logic replay_end_ready,
    input logic recovery_ready,

    input logic table_underflow,
    input logic table_overflow,
    input logic unexpected_answer,
    input logic unexpected_response,
    input logic unexpected_page_response,
    input logic replay_overflow,

    input logic update_valid,
    input logic update_cause,
    input logic update_again,
    input logic update_contained,
    input logic update_discarded,
    input logic update_retryable,
    input logic update_aborted,

    input logic abort_meets_done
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

  // sources hold valid and data until the transfer
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fence_arm_valid && !fence_arm_ready |=> fence_arm_valid && $stable(
      fence_arm_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tag_free_valid && !tag_free_ready |=> tag_free_valid && $stable(
      tag_free_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) unpin_valid && !unpin_ready |=> unpin_valid && $stable(
      unpin_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      sq_head_valid && !sq_head_ready |=> sq_head_valid && $stable(
      sq_head_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      admin_cqe_valid && !admin_cqe_ready |=> admin_cqe_valid && $stable(
      admin_cqe_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      release_record_valid && !release_record_ready |=> release_record_valid
      && $stable(
      release_record_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) irq_valid && !irq_ready |=> irq_valid && $stable(
      irq_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) halt_valid && !halt_ready |=> halt_valid && $stable(
      halt_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      release_rid_valid && !release_rid_ready |=> release_rid_valid && $stable(
      release_rid_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) xlate_valid && !xlate_ready |=> xlate_valid && $stable(
      xlate_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      page_req_valid && !page_req_ready |=> page_req_valid && $stable(
      page_req_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      replay_valid && !replay_ready |=> replay_valid && $stable(
      replay_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cqe_seen_valid && !cqe_seen_ready |=> cqe_seen_valid && $stable(
      cqe_seen_data
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      abort_cqe_valid && !abort_cqe_ready |=> abort_cqe_valid && $stable(
      abort_cqe_data
  ));

  // abort completions carry an Abort CID
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      abort_cqe_valid |-> abort_cqe_data.entry[3*32+TAG_W+:CID_W-TAG_W] == ABORT_CID_BASE[CID_W-1:TAG_W]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_aw_valid && !mem_aw_ready |=> mem_aw_valid && $stable(
      {mem_aw_addr, mem_aw_id}
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mem_w_valid && !mem_w_ready |=> mem_w_valid && $stable(
      mem_w_strb
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) up_aw_valid && !up_aw_ready |=> up_aw_valid && $stable(
      {up_aw_addr, up_aw_id, up_aw_size}
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) up_w_valid && !up_w_ready |=> up_w_valid && $stable(
      up_w_strb
  ));

  // request pass and record state
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !table_underflow);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !table_overflow);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !unexpected_answer);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !unexpected_response);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !unexpected_page_response);

  // a record page request asks for read and write under the RID of a waiting slot
  logic [RECORDS-1:0] page_req_owner;

  always_comb begin
    for (int i = 0; i < RECORDS; i++) begin
      page_req_owner[i] = page_wait_slots[i] && ({1'b0, slot_rid[i]} == page_req_data.waiter);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      page_req_valid |-> page_req_data.write && $onehot(
      page_req_owner
  ));

  record_page_req_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) page_req_valid && page_req_ready);

  fresh_record_xlate_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) xlate_valid && xlate_ready && xlate_data.fresh);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !replay_overflow);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) release_rid_valid |-> !halt_valid && !irq_valid);

  // replays by cause, and a cause met at the replay limit
  replay_discarded_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) update_valid && update_again && update_discarded);

  replay_retryable_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) update_valid && update_again && update_retryable);

  replay_timeout_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) update_valid && update_again && update_aborted);

  replay_limit_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      update_valid && update_cause && !update_contained && !update_again);

  // an abort in the cycle its command's fence completion retires, also read by the top-level tests
  logic abort_at_done  /*verilator public_flat_rd*/;

  assign abort_at_done = abort_meets_done;

  abort_at_done_c :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) abort_at_done);

  // write shapes
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mem_aw_valid |-> mem_aw_len == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) up_aw_valid |-> up_aw_len == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      up_aw_valid && up_aw_id[CLIENT_ID_W-1] |-> up_aw_size == 3'd2 && up_aw_user == AT_UNTRANSLATED);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      up_aw_valid && !up_aw_id[CLIENT_ID_W-1] |-> up_aw_user == AT_TRANSLATED && up_aw_addr[3:0] == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mem_aw_valid |-> mem_aw_addr[3:0] == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mem_w_valid |-> $countones(
      mem_w_strb
  ) == RECORD_BYTES);

  // nothing offered or accepted in reset
  assert property (@(posedge clk) in_reset |-> !(fence_arm_valid || tag_free_valid || unpin_valid
      || sq_head_valid || admin_cqe_valid || release_record_valid || irq_valid || halt_valid
      || release_rid_valid || xlate_valid || mem_aw_valid || mem_w_valid || up_aw_valid || up_w_valid
      || replay_valid || cqe_seen_valid || abort_cqe_valid || page_req_valid));
  assert property (@(posedge clk) in_reset |-> !(open_ready || cut_ready || cqe_ready || fence_done_ready
      || replay_end_ready || recovery_ready || page_rsp_ready));
endmodule
