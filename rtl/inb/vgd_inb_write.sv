module vgd_inb_write
  import vgd_pkg::*;
  import vgd_inb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [63:12] hbm_base,
    input logic [63:12] hbm_limit,

    input  logic     decided_valid,
    output logic     decided_ready,
    input  decided_t decided,

    input  logic              w_valid,
    output logic              w_ready,
    input  logic [DATA_W-1:0] w_data,
    input  logic [STRB_W-1:0] w_strb,
    input  logic              w_last,

    output logic              b_valid,
    input  logic              b_ready,
    output logic [S_ID_W-1:0] b_id,
    output logic [       1:0] b_resp,

    output logic          miss_valid,
    input  logic          miss_ready,
    output inbound_miss_t miss,
    input  logic          fill_valid,
    input  inbound_fill_t fill,

    output logic               late_release_valid,
    input  logic               late_release_ready,
    output logic [EPOCH_W-1:0] late_release_epoch,

    output logic       cqe_valid,
    input  logic       cqe_ready,
    output cqe_write_t cqe,

    output logic               start_valid[2],
    input  logic               start_ready[2],
    output logic [ ADDR_W-1:0] start_addr,
    output logic [  LEN_W-1:0] start_len,
    output logic [  TAG_W-1:0] start_tag,
    output logic [EPOCH_W-1:0] start_epoch,
    output logic               beat_valid [2],
    input  logic               beat_ready [2],

    output logic             discard_valid,
    input  logic             discard_ready,
    output logic [TAG_W-1:0] discard_tag,

    output logic reject
);
  localparam int unsigned B_DEPTH = 4;
  localparam int unsigned LATE_DEPTH = 4;

  // translation state of the burst at the head
  logic started;
  logic [1:0] beat_index;
  logic cq_failed;
  logic filled;
  logic dropped;
  logic [VPN_W-1:0] fill_page;
  logic [EPOCH_W-1:0] fill_epoch;
  logic fill_local;
  logic miss_sent;
  logic [WAIT_W-1:0] waited;
  logic [TICKET_W-1:0] ticket;
  logic [TICKET_W-1:0] next_ticket;
  logic [STAGE_TICKETS-1:0] ticket_busy;

  logic head_data;
  logic head_translated;
  logic head_local;
  logic [ADDR_W-1:0] head_addr;
  logic [EPOCH_W-1:0] head_epoch;
  logic b_push_ready;
  logic accept;
  logic finish;

  assign head_data = decided_valid && decided.kind == BURST_DATA && !dropped;
  assign head_translated = decided.translated || filled;
  assign head_local = decided.translated ? decided.local_route : fill_local;
  assign head_addr = decided.translated ? decided.address : {fill_page, decided.address[PAGE_SHIFT-1:0]};
  assign head_epoch = decided.translated ? decided.epoch : fill_epoch;

  // miss request for an untranslated head
  assign miss_valid = rst_n && head_data && !decided.translated && !miss_sent && !ticket_busy[next_ticket];
  assign miss.ticket = next_ticket;
  assign miss.stream = decided.stream;
  assign miss.pasid = decided.pasid;
  assign miss.vpn = decided.address[ADDR_W-1:PAGE_SHIFT];
  assign miss.page_size = decided.page_size;

  logic miss_accept;
  logic fill_mine;
  logic fill_used;
  logic timed_out;
  logic fail_now;
  logic fail_pending;
  logic drop_now;
  logic [VPN_W-1:0] fill_physical;

  assign miss_accept = miss_valid && miss_ready;
  assign fill_mine = fill_valid && miss_sent && !filled && !dropped && decided_valid && fill.ticket == ticket;
  assign fill_used = fill_mine && waited <= WAIT_W'(STAGE_TIMEOUT);
  assign timed_out = miss_sent && !filled && !dropped && !fail_pending && waited > WAIT_W'(STAGE_TIMEOUT);
  assign fail_now = head_data && ((fill_used && fill.result != XLATE_HIT) || timed_out);
  assign fill_physical = physical_page(fill.ppn, decided.address[ADDR_W-1:PAGE_SHIFT], decided.page_size);

  // a failed fill or a timeout discards the burst, releases its count and marks the command
  assign discard_valid = rst_n && head_data && fail_pending;
  assign discard_tag = decided.tag;
  assign drop_now = discard_valid && discard_ready;

  // write data routing
  logic route;
  logic cqe_busy;
  logic data_go;

  assign route   = head_local ? 1'b0 : 1'b1;
  assign data_go = head_data && head_translated && beat_ready[route] && (started || start_ready[route]);

  always_comb begin
    w_ready = 1'b0;
    if (rst_n && decided_valid && b_push_ready) begin
      unique case (decided.kind)
        BURST_CQ: w_ready = !cqe_busy;
        BURST_DATA: w_ready = dropped || data_go;
        default: w_ready = 1'b1;
      endcase
    end
  end

  assign accept = w_valid && w_ready;
  assign finish = accept && w_last;
  assign decided_ready = finish;

  for (genvar m = 0; m < 2; m++) begin : g_route
    assign start_valid[m] = accept && head_data && !started && route == 1'(m);
    assign beat_valid[m]  = accept && head_data && route == 1'(m);
  end

  assign start_addr  = head_addr;
  assign start_len   = decided.len;
  assign start_tag   = decided.tag;
  assign start_epoch = head_epoch;

  // completion queue beat check
  logic [BEAT_ADDR_W-1:0] cq_beat;
  logic cq_io;
  logic cq_admin;
  logic [SQ_IDX_W-1:0] cq_slot_base;
  logic [CQE_PER_BEAT-1:0] cq_entries;
  logic cq_beat_bad;

  assign cq_beat = decided.beat + BEAT_ADDR_W'(beat_index);
  assign cq_io = cq_beat >= CQ_FIRST_BEAT && cq_beat < CQ_END_BEAT;
  assign cq_admin = cq_beat == ACQ_BEAT;
  assign cq_slot_base = cq_admin ? '0 : {cq_beat[3:0], 3'b000};

  always_comb begin
    cq_beat_bad = 1'b0;
    for (int k = 0; k < CQE_PER_BEAT; k++) begin
      logic [15:0] lanes;
      lanes = w_strb[k*16+:16];
      cq_entries[k] = &lanes;
      if (lanes != '0) begin
        if (!(&lanes)) cq_beat_bad = 1'b1;
        else if (!cq_io && !cq_admin) cq_beat_bad = 1'b1;
        else if (cq_io && (cq_slot_base + SQ_IDX_W'(k)) > decided.depth_m1) cq_beat_bad = 1'b1;
      end
    end
  end

  // completion entries leave one per cycle in lane order
  logic [CQE_PER_BEAT-1:0] cqe_pending;
  logic [DATA_W-1:0] cqe_beat;
  logic [SQ_IDX_W-1:0] cqe_slot_base;
  logic [DRIVE_W-1:0] cqe_drive;
  logic cqe_admin;
  logic [$clog2(CQE_PER_BEAT)-1:0] cqe_lane;
  logic cq_load;

  assign cqe_busy = |cqe_pending;
  assign cq_load  = accept && decided.kind == BURST_CQ && !cq_failed && !cq_beat_bad && (|cq_entries);

  always_comb begin
    cqe_lane = '0;
    for (int k = CQE_PER_BEAT - 1; k >= 0; k--) if (cqe_pending[k]) cqe_lane = 3'(k);
  end

  assign cqe_valid = rst_n && cqe_busy;
  assign cqe.drive = cqe_drive;
  assign cqe.admin = cqe_admin;
  assign cqe.slot  = cqe_slot_base + SQ_IDX_W'(cqe_lane);
  assign cqe.entry = cqe_beat[cqe_lane*CQE_W+:CQE_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cqe_pending <= '0;
    end else if (cq_load) begin
      cqe_pending <= cq_entries;
    end else if (cqe_valid && cqe_ready) begin
      cqe_pending[cqe_lane] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cq_load) begin
      cqe_beat <= w_data;
      cqe_slot_base <= cq_slot_base;
      cqe_drive <= decided.tag[DRIVE_W-1:0];
      cqe_admin <= cq_admin;
    end
  end

  // head state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      beat_index <= '0;
      cq_failed <= 1'b0;
      filled <= 1'b0;
      dropped <= 1'b0;
      miss_sent <= 1'b0;
      waited <= '0;
      fail_pending <= 1'b0;
    end else if (finish) begin
      started <= 1'b0;
      beat_index <= '0;
      cq_failed <= 1'b0;
      filled <= 1'b0;
      dropped <= 1'b0;
      miss_sent <= 1'b0;
      waited <= '0;
      fail_pending <= 1'b0;
    end else begin
      if (accept) begin
        started <= 1'b1;
        beat_index <= beat_index + 1'b1;
        if (decided.kind == BURST_CQ && cq_beat_bad) cq_failed <= 1'b1;
      end
      if (miss_accept) begin
        miss_sent <= 1'b1;
        waited <= WAIT_W'(1);
      end else if (miss_sent && !filled && !dropped && !fail_pending && waited != '1) begin
        waited <= waited + 1'b1;
      end
      if (fill_used && fill.result == XLATE_HIT) filled <= 1'b1;
      if (fail_now) fail_pending <= 1'b1;
      if (drop_now) begin
        dropped <= 1'b1;
        fail_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_used) begin
      fill_page  <= fill_physical;
      fill_epoch <= fill.epoch;
      fill_local <= (fill_physical >= hbm_base) && (fill_physical < hbm_limit);
    end
  end

  // tickets are taken in order and each waits for its own fill before reuse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_ticket <= '0;
      ticket <= '0;
      ticket_busy <= '0;
    end else begin
      if (miss_accept) begin
        ticket <= next_ticket;
        next_ticket <= next_ticket + 1'b1;
        ticket_busy[next_ticket] <= 1'b1;
      end
      if (fill_valid) ticket_busy[fill.ticket] <= 1'b0;
    end
  end

  // a HIT fill that found no burst still counted an access, so release it
  logic late_push;
  /* verilator lint_off UNUSEDSIGNAL */
  // watched by the checker only
  logic late_push_ready;
  logic [$clog2(LATE_DEPTH+1)-1:0] late_count;
  logic [$clog2(B_DEPTH+1)-1:0] b_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign late_push = rst_n && fill_valid && !fill_used && fill.result == XLATE_HIT && ticket_busy[fill.ticket];

  vgd_fifo #(
      .WIDTH(EPOCH_W),
      .DEPTH(LATE_DEPTH)
  ) u_late (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(late_push),
      .push_ready(late_push_ready),
      .push_data(fill.epoch),
      .pop_valid(late_release_valid),
      .pop_ready(late_release_ready),
      .pop_data(late_release_epoch),
      .count(late_count)
  );

  // write responses
  logic [1:0] finish_resp;

  always_comb begin
    finish_resp = decided.resp;
    if (decided.kind == BURST_CQ && (cq_failed || cq_beat_bad)) finish_resp = RESP_SLVERR;
  end

  assign reject = finish && finish_resp != RESP_OKAY;

  vgd_fifo #(
      .WIDTH(S_ID_W + 2),
      .DEPTH(B_DEPTH)
  ) u_b (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(finish),
      .push_ready(b_push_ready),
      .push_data({decided.id, finish_resp}),
      .pop_valid(b_valid),
      .pop_ready(b_ready),
      .pop_data({b_id, b_resp}),
      .count(b_count)
  );
endmodule
