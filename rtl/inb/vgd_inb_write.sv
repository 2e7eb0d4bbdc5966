module vgd_inb_write
  import vgd_pkg::*;
  import vgd_inb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     decided_valid,
    output logic     decided_ready,
    // address, translation and lookup fields belong to staging
    /* verilator lint_off UNUSEDSIGNAL */
    input  decided_t decided,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic              w_valid,
    output logic              w_ready,
    input  logic [DATA_W-1:0] w_data,
    input  logic [STRB_W-1:0] w_strb,
    input  logic              w_last,

    output logic              b_valid,
    input  logic              b_ready,
    output logic [S_ID_W-1:0] b_id,
    output logic [       1:0] b_resp,

    output logic stage_valid,
    input  logic stage_ready,
    output logic stage_first,

    output logic       cqe_valid,
    input  logic       cqe_ready,
    output cqe_write_t cqe,

    output logic reject,

    output logic busy
);
  localparam int unsigned B_DEPTH = 4;
  localparam int unsigned CQ_BEATS = 4;
  localparam int unsigned CQ_ENTRIES = CQ_BEATS * CQE_PER_BEAT;

  logic [1:0] beat_index;
  logic b_push_ready;
  logic accept;
  logic finish;
  logic cq_busy;
  logic cq_failed;

  // write data routing; data beats go to staging, refused bursts are dropped
  always_comb begin
    w_ready = 1'b0;
    if (decided_valid && b_push_ready) begin
      unique case (decided.kind)
        BURST_CQ: w_ready = !cq_busy;
        BURST_DATA: w_ready = stage_ready;
        default: w_ready = 1'b1;
      endcase
    end
  end

  assign accept = w_valid && w_ready;
  assign finish = accept && w_last;
  assign decided_ready = finish;
  assign stage_valid = w_valid && decided_valid && b_push_ready && decided.kind == BURST_DATA;
  assign stage_first = beat_index == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) beat_index <= '0;
    else if (finish) beat_index <= '0;
    else if (accept) beat_index <= beat_index + 1'b1;
  end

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

  // whole CQ bursts are held here and released only when every beat passed its check
  logic cq_accept;
  logic cq_release;
  logic [CQ_BEATS-1:0][DATA_W-1:0] cq_data;
  logic [CQ_ENTRIES-1:0] cq_collected;
  logic [CQ_ENTRIES-1:0] cqe_pending;
  logic [CQ_ENTRIES-1:0] cqe_pending_next;
  logic [SQ_IDX_W-1:0] cq_base[CQ_BEATS];
  logic [CQ_BEATS-1:0] cq_admin_beat;
  logic [DRIVE_W-1:0] cqe_drive;
  logic [$clog2(CQ_ENTRIES)-1:0] cqe_pick;
  logic [1:0] cqe_beat;
  logic [$clog2(CQE_PER_BEAT)-1:0] cqe_lane;

  assign cq_accept = accept && decided.kind == BURST_CQ;
  assign cq_release = finish && decided.kind == BURST_CQ && !cq_failed && !cq_beat_bad;
  assign cq_busy = |cqe_pending;

  logic [$clog2(CQ_ENTRIES)-1:0] cqe_pick_next;

  always_comb begin
    cqe_pending_next = cqe_pending;
    if (cq_release) begin
      cqe_pending_next = cq_collected;
      cqe_pending_next[beat_index*CQE_PER_BEAT+:CQE_PER_BEAT] = cq_entries;
    end else if (cqe_valid && cqe_ready) begin
      cqe_pending_next[cqe_pick] = 1'b0;
    end
  end

  always_comb begin
    cqe_pick_next = '0;
    for (int k = CQ_ENTRIES - 1; k >= 0; k--) if (cqe_pending_next[k]) cqe_pick_next = ($clog2(CQ_ENTRIES))'(k);
  end

  // The lowest pending entry is picked from the next pending set and registered, so the wide
  // entry select toward the completion queue starts at a flop.
  always_ff @(posedge clk) begin
    if (!rst_n) cqe_pick <= '0;
    else cqe_pick <= cqe_pick_next;
  end

  assign cqe_beat  = cqe_pick[$clog2(CQ_ENTRIES)-1:$clog2(CQE_PER_BEAT)];
  assign cqe_lane  = cqe_pick[$clog2(CQE_PER_BEAT)-1:0];
  assign cqe_valid = cq_busy;
  assign cqe.drive = cqe_drive;
  assign cqe.admin = cq_admin_beat[cqe_beat];
  assign cqe.slot  = cq_base[cqe_beat] + SQ_IDX_W'(cqe_lane);
  assign cqe.entry = cq_data[cqe_beat][cqe_lane*CQE_W+:CQE_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cq_failed <= 1'b0;
      cq_collected <= '0;
      cqe_pending <= '0;
    end else begin
      if (finish) begin
        cq_failed <= 1'b0;
        cq_collected <= '0;
      end else if (cq_accept) begin
        if (cq_beat_bad) cq_failed <= 1'b1;
        cq_collected[beat_index*CQE_PER_BEAT+:CQE_PER_BEAT] <= cq_entries;
      end
      cqe_pending <= cqe_pending_next;
    end
  end

  always_ff @(posedge clk) begin
    if (cq_accept) begin
      cq_data[beat_index] <= w_data;
      cq_base[beat_index] <= cq_slot_base;
      cq_admin_beat[beat_index] <= cq_admin;
      cqe_drive <= decided.tag[DRIVE_W-1:0];
    end
  end

  // write responses
  logic [1:0] finish_resp;

  always_comb begin
    finish_resp = decided.resp;
    if (decided.kind == BURST_CQ && (cq_failed || cq_beat_bad)) finish_resp = RESP_SLVERR;
  end

  assign reject = finish && finish_resp != RESP_OKAY;

  /* verilator lint_off UNUSEDSIGNAL */
  // watched by the checker only
  logic [$clog2(B_DEPTH+1)-1:0] b_count;
  /* verilator lint_on UNUSEDSIGNAL */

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

  assign busy = b_count != '0 || cq_collected != '0 || cqe_pending != '0;
endmodule
