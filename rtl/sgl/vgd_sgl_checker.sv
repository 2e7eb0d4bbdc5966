module vgd_sgl_checker
  import vgd_pkg::*;
  import vgd_sgl_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,

    input logic                          start_valid,
    input sgl_start_t                    start,
    input logic                          segment_valid,
    input sgl_segment_t                  segment,
    input logic                          take_valid,
    input logic         [SGL_SLOT_W-1:0] take_slot,
    input logic                          resume_valid,
    input logic         [SGL_SLOT_W-1:0] resume_slot,
    input logic                          finish_valid,
    input logic         [SGL_SLOT_W-1:0] finish_slot,
    input logic                          elem_valid,
    input sgl_elem_t                     elem,
    input logic         [ SGL_SLOTS-1:0] slot_free,
    input logic         [NUM_DRIVES-1:0] drive_full,
    input logic         [ SGL_SLOTS-1:0] elem_ready,

    input logic       req_valid,
    input logic       req_ready,
    input xlate_req_t req,
    input logic       rsp_valid,
    input xlate_rsp_t rsp,

    input logic               release_mem_valid,
    input logic               release_mem_ready,
    input logic [EPOCH_W-1:0] release_mem_epoch,
    input logic               release_up_valid,
    input logic               release_up_ready,
    input logic [EPOCH_W-1:0] release_up_epoch,

    input logic                   mem_ar_valid,
    input logic                   mem_ar_ready,
    input logic [CLIENT_ID_W-1:0] mem_ar_id,
    input logic [     ADDR_W-1:0] mem_ar_addr,
    input logic [      LEN_W-1:0] mem_ar_len,
    input logic [     SIZE_W-1:0] mem_ar_size,
    input logic                   mem_r_valid,
    input logic [CLIENT_ID_W-1:0] mem_r_id,
    input logic                   up_ar_valid,
    input logic                   up_ar_ready,
    input logic [CLIENT_ID_W-1:0] up_ar_id,
    input logic [     ADDR_W-1:0] up_ar_addr,
    input logic [      LEN_W-1:0] up_ar_len,
    input logic [     SIZE_W-1:0] up_ar_size,
    input logic [  UP_USER_W-1:0] up_ar_user,
    input logic                   up_r_valid,
    input logic [CLIENT_ID_W-1:0] up_r_id,

    input logic        [SGL_SLOTS-1:0] used,
    input logic        [SGL_SLOTS-1:0] finished,
    input logic        [  DRIVE_W-1:0] drive          [SGL_SLOTS],
    input read_state_e                 read_state     [SGL_SLOTS],
    input logic                        decode_valid,
    input half_t                       decode_half,
    input logic                        decode_past_end,
    input logic                        decode_ok,
    input logic        [          3:0] decode_kind,
    input logic                        answer_valid,
    input logic                        answer_skip,
    input logic                        answer_up,
    input logic        [REQ_BYTES_W-1:0] read_remaining [SGL_SLOTS],
    input logic                        scan_valid     [2],
    input logic        [ SGL_SLOT_W-1:0] scan_slot      [2],
    input logic        [REQ_BYTES_W-1:0] scan_length    [2],

    input logic idle
);
  localparam int unsigned IDS = 1 << CLIENT_ID_W;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned SCANS = 2;

  // nothing is checked before two low samples of the reset in a row, because the reset registers
  // start from random values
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

  logic in_reset;
  initial in_reset = 1'b0;
  always @(posedge clk) in_reset <= !rst_n;

  // quiet in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) in_reset |-> !elem_valid && !req_valid && !release_mem_valid && !release_up_valid
      && !mem_ar_valid && !up_ar_valid && slot_free == '0 && elem_ready == '0 && drive_full == '0);

  // offers are held until taken
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) req_valid && !req_ready |=> req_valid && $stable(
      req
  ));
  a_release_mem_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      release_mem_valid && !release_mem_ready |=> release_mem_valid && $stable(
      release_mem_epoch
  ));
  a_release_up_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      release_up_valid && !release_up_ready |=> release_up_valid && $stable(
      release_up_epoch
  ));
  a_mem_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_ar_valid && !mem_ar_ready |=> mem_ar_valid && $stable(
      {mem_ar_id, mem_ar_addr, mem_ar_len, mem_ar_size}
  ));
  a_up_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) up_ar_valid && !up_ar_ready |=> up_ar_valid && $stable(
      {up_ar_id, up_ar_addr, up_ar_len, up_ar_size, up_ar_user}
  ));

  // single aligned beats, translated upstream
  a_mem_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_ar_valid |-> mem_ar_len == '0 && mem_ar_size == SIZE_W'(BEAT_SHIFT) && mem_ar_addr[BEAT_SHIFT-1:0] == '0);
  a_up_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      up_ar_valid |-> up_ar_len == '0 && up_ar_size == SIZE_W'(BEAT_SHIFT) && up_ar_addr[BEAT_SHIFT-1:0] == '0
      && up_ar_user == AT_TRANSLATED);

  // segment lookups read without a pin
  a_lookup_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) req_valid |-> !req.need_write && !req.pin);

  // the splitter's side of the interface
  a_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      start_valid |-> slot_free[start.slot] && !drive_full[start.drive]);
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take_valid |-> elem_ready[take_slot]);
  a_segment_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      segment_valid |-> used[segment.slot] && !finished[segment.slot]);
  a_resume_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      resume_valid |-> used[resume_slot] && !finished[resume_slot]);
  a_finish_live :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      finish_valid |-> used[finish_slot] && !finished[finish_slot]);

  // a start shows at once, an element follows its take exactly once
  a_start_shown :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) start_valid |=> !slot_free[$past(
      start.slot
  )]);
  a_elem_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || in_reset) elem_valid == $past(
      take_valid
  ) && (!elem_valid || elem.slot == $past(
      take_slot
  )));

  // nothing is offered after a finish, nor after the walk's last element
  logic [SGL_SLOTS-1:0] ended;
  always_ff @(posedge clk) begin
    if (!rst_n) ended <= '0;
    else begin
      if (elem_valid && (elem.kind == SGL_ELEM_ERROR
          || (elem.last && (elem.kind == SGL_ELEM_DATA || elem.kind == SGL_ELEM_BUCKET))))
        ended[elem.slot] <= 1'b1;
      if (start_valid) ended[start.slot] <= 1'b0;
    end
  end
  a_finish_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) finish_valid |=> !elem_ready[$past(
      finish_slot
  )]);
  a_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (elem_ready & ended) == '0);

  // a segment only for a slot waiting for one, a resume only after a page found not present
  a_segment_waited :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      segment_valid |-> read_state[segment.slot] == READ_WAIT_SEGMENT);
  a_resume_waited :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      resume_valid |-> read_state[resume_slot] == READ_WAIT_RESUME);

  // the in-order decode meets a Segment descriptor that passed its checks only after the scan presented it
  a_segment_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      decode_valid && decode_half.content == CONTENT_BEAT && !decode_past_end && decode_ok
      && (decode_kind == SGL_TYPE_SEGMENT || decode_kind == SGL_TYPE_LAST_SEGMENT) |-> decode_half.ahead);

  // a scan reads the slot's length two stages before its result, so the length must hold until then
  for (genvar p = 0; p < SCANS; p++) begin : g_scan
    a_scan_length_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        scan_valid[p] |-> scan_length[p] == read_remaining[scan_slot[p]]);
  end

  // flags from the slots
  a_slot_free_flops :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) running && $past(
      running
  ) |-> slot_free == ~used);
  a_ready_finished :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (elem_ready & finished) == '0);
  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (elem_ready & ~used) == '0);

  for (genvar d = 0; d < NUM_DRIVES; d++) begin : g_drive
    logic [$clog2(SGL_SLOTS+1)-1:0] held;
    always_comb begin
      held = '0;
      for (int s = 0; s < SGL_SLOTS; s++)
      held = held + ($clog2(SGL_SLOTS + 1))'(used[s] && drive[s] == DRIVE_W'(d));
    end
    a_drive_full :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) drive_full[d] == (held >= ($clog2(
        SGL_SLOTS + 1
    ))'(SGL_DRIVE_SLOTS)));
    a_drive_cap :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) held <= ($clog2(
        SGL_SLOTS + 1
    ))'(SGL_DRIVE_SLOTS));
  end

  // lookups: one per slot, each answered once, none for a free slot
  logic [SGL_SLOTS-1:0] lookup_open;
  always_ff @(posedge clk) begin
    if (!rst_n) lookup_open <= '0;
    else begin
      if (rsp_valid) lookup_open[SGL_SLOT_W'(rsp.id)] <= 1'b0;
      if (req_valid && req_ready) lookup_open[SGL_SLOT_W'(req.id)] <= 1'b1;
    end
  end
  a_lookup_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      req_valid && req_ready |-> !lookup_open[SGL_SLOT_W'(req.id)] && used[SGL_SLOT_W'(req.id)]);
  a_rsp_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rsp_valid |-> lookup_open[SGL_SLOT_W'(rsp.id)]);

  // read ids unique over both ports until their beat returns; one read per slot
  logic [IDS-1:0] read_open;
  logic [SGL_SLOTS-1:0] slot_reading;
  always_ff @(posedge clk) begin
    if (!rst_n) read_open <= '0;
    else begin
      if (mem_r_valid) read_open[mem_r_id] <= 1'b0;
      if (up_r_valid) read_open[up_r_id] <= 1'b0;
      if (mem_ar_valid && mem_ar_ready) read_open[mem_ar_id] <= 1'b1;
      if (up_ar_valid && up_ar_ready) read_open[up_ar_id] <= 1'b1;
    end
  end
  for (genvar s = 0; s < SGL_SLOTS; s++) begin : g_reading
    assign slot_reading[s] = read_open[2*s] || read_open[2*s+1];
  end

  a_mem_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_ar_valid && mem_ar_ready |-> !read_open[mem_ar_id] && used[mem_ar_id[CLIENT_ID_W-1:1]]);
  a_up_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      up_ar_valid && up_ar_ready |-> !read_open[up_ar_id] && used[up_ar_id[CLIENT_ID_W-1:1]]);
  a_ids_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mem_ar_valid && up_ar_valid && mem_ar_ready && up_ar_ready |-> mem_ar_id != up_ar_id);
  a_mem_r_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mem_r_valid |-> read_open[mem_r_id]);
  a_up_r_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) up_r_valid |-> read_open[up_r_id]);
  a_read_slot_used :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (slot_reading & ~used) == '0);
  a_lookup_slot_used :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (lookup_open & ~used) == '0);
  a_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      start_valid |-> !slot_reading[start.slot] && !lookup_open[start.slot]);
  for (genvar s = 0; s < SGL_SLOTS; s++) begin : g_one_read
    a_one_read :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(read_open[2*s] && read_open[2*s+1]));
    a_lookup_or_read :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(lookup_open[s] && slot_reading[s]));
  end

  // every counted hit is released once: after its beat returns, or at once when it is not read
  logic [COUNT_W-1:0] owed_mem;
  logic [COUNT_W-1:0] owed_up;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_mem <= '0;
      owed_up  <= '0;
    end else begin
      owed_mem <= owed_mem + COUNT_W'(mem_r_valid) + COUNT_W'(answer_valid && answer_skip && !answer_up)
          - COUNT_W'(release_mem_valid && release_mem_ready);
      owed_up <= owed_up + COUNT_W'(up_r_valid) + COUNT_W'(answer_valid && answer_skip && answer_up)
          - COUNT_W'(release_up_valid && release_up_ready);
    end
  end
  a_release_mem_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      release_mem_valid && release_mem_ready |-> owed_mem != '0);
  a_release_up_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      release_up_valid && release_up_ready |-> owed_up != '0);

  // idle only with nothing in use, owed or offered
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      idle |-> used == '0 && lookup_open == '0 && read_open == '0 && owed_mem == '0 && owed_up == '0
      && !req_valid && !mem_ar_valid && !up_ar_valid && !elem_valid);

  // cases worth seeing
  c_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) elem_valid && elem.kind == SGL_ELEM_SEGMENT);
  c_not_present :
  cover property (@(posedge clk) disable iff (!rst_n) elem_valid && elem.kind == SGL_ELEM_NOT_PRESENT);
  c_both_returns :
  cover property (@(posedge clk) disable iff (!rst_n) mem_r_valid && up_r_valid);
  c_late_return :
  cover property (@(posedge clk) disable iff (!rst_n) mem_r_valid && finished[mem_r_id[CLIENT_ID_W-1:1]]);
  c_drive_full :
  cover property (@(posedge clk) disable iff (!rst_n) drive_full != '0);
  c_unread_hit :
  cover property (@(posedge clk) disable iff (!rst_n) answer_valid && answer_skip);
endmodule
