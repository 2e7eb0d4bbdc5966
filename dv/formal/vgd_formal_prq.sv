module vgd_formal_prq
  import vgd_pkg::*;
#(
    localparam int unsigned INDEX_W = $clog2(PRG_SLOTS),
    localparam int unsigned ELAPSED_W = 34
) (
    input logic clk,
    input logic rst_n,

    input logic [PRG_W:0] prg_credits,
    input logic [   31:0] prg_timeout,

    input  logic      page_req_valid,
    output logic      page_req_ready,
    input  page_req_t page_req_data,
    output logic      page_rsp_valid,
    input  logic      page_rsp_ready,
    output page_rsp_t page_rsp_data,

    input  logic      record_page_req_valid,
    output logic      record_page_req_ready,
    input  page_req_t record_page_req_data,
    output logic      record_page_rsp_valid,
    input  logic      record_page_rsp_ready,
    output page_rsp_t record_page_rsp_data,

    output logic     ats_prq_valid,
    input  logic     ats_prq_ready,
    output ats_prq_t ats_prq,

    input  logic        ats_prgrsp_valid,
    output logic        ats_prgrsp_ready,
    input  ats_prgrsp_t ats_prgrsp,

    output logic timeout_event,
    output logic drop_event,
    output logic pending,

    // group to follow, sampled in reset
    input logic [INDEX_W-1:0] watch_group,

    // cycles since the watched group's page request was last sent
    output logic [INDEX_W-1:0] watched,
    output logic watched_sent,
    output logic [ELAPSED_W-1:0] elapsed,
    output logic watched_waiting
);
  localparam int unsigned TIME_W = 32;

  vgd_stream_if #(.T(page_req_t)) page_req ();
  vgd_stream_if #(.T(page_rsp_t)) page_rsp ();
  vgd_stream_if #(.T(page_req_t)) record_page_req ();
  vgd_stream_if #(.T(page_rsp_t)) record_page_rsp ();

  logic sent;

  assign page_req.valid = page_req_valid;
  assign page_req.data = page_req_data;
  assign page_req_ready = page_req.ready;
  assign page_rsp_valid = page_rsp.valid;
  assign page_rsp_data = page_rsp.data;
  assign page_rsp.ready = page_rsp_ready;
  assign record_page_req.valid = record_page_req_valid;
  assign record_page_req.data = record_page_req_data;
  assign record_page_req_ready = record_page_req.ready;
  assign record_page_rsp_valid = record_page_rsp.valid;
  assign record_page_rsp_data = record_page_rsp.data;
  assign record_page_rsp.ready = record_page_rsp_ready;

  vgd_ats_prq u_prq (
      .clk(clk),
      .rst_n(rst_n),
      .prg_credits(prg_credits),
      .prg_timeout(prg_timeout),
      .page_req(page_req),
      .page_rsp(page_rsp),
      .record_page_req(record_page_req),
      .record_page_rsp(record_page_rsp),
      .ats_prq_valid(ats_prq_valid),
      .ats_prq_ready(ats_prq_ready),
      .ats_prq(ats_prq),
      .ats_prgrsp_valid(ats_prgrsp_valid),
      .ats_prgrsp_ready(ats_prgrsp_ready),
      .ats_prgrsp(ats_prgrsp),
      .timeout_event(timeout_event),
      .drop_event(drop_event),
      .pending(pending)
  );

  assign sent = ats_prq_valid && ats_prq_ready && ats_prq.prg_index[INDEX_W-1:0] == watched;

  // the group's state is read from the unit; its timer starts at the page request
  assign watched_waiting = u_prq.waiting[watched];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched <= watch_group;
      watched_sent <= 1'b0;
      elapsed <= '0;
    end else begin
      if (sent) begin
        watched_sent <= 1'b1;
        elapsed <= ELAPSED_W'(1);
      end else if (watched_sent && elapsed != '1) begin
        elapsed <= elapsed + 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic started = 1'b0;
  logic [31:0] first_timeout;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    first_timeout <= prg_timeout;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // PRG_TIMEOUT is held while groups are timed
  always_comb begin
    if (started) assume (prg_timeout == first_timeout);
  end

  // the unit's timers against the model, so that the proof closes by induction
  localparam int unsigned HALF_W = TIME_W / 2;

  logic [ELAPSED_W-1:0] limit;

  assign limit = ELAPSED_W'(prg_timeout);

  always_comb begin
    if (started && rst_n) begin
`ifdef PRQ_INVARIANTS
      assert (u_prq.now_upper_next == u_prq.now[TIME_W-1:HALF_W] + 1'b1);
      if (u_prq.active) begin
        assert (u_prq.now_last + 1'b1 == u_prq.now);
        assert (u_prq.send_deadline == u_prq.now_last + prg_timeout);
        assert (u_prq.send_timed == (prg_timeout != '0));
      end else begin
        assert (!u_prq.prq_valid_q && !watched_sent);
      end
      if (u_prq.prq_valid_q) assert (u_prq.prq_slot_q == PRG_SLOTS'(1) << u_prq.prq_q.prg_index[INDEX_W-1:0]);
      if (watched_waiting) begin
        assert (watched_sent && elapsed != '0);
        assert (u_prq.timed[watched] == (prg_timeout != '0));
        if (prg_timeout != '0) begin
          assert (u_prq.deadline[watched] == u_prq.now_last - TIME_W'(elapsed) + prg_timeout);
          assert (u_prq.expired[watched] == (elapsed > limit));
          assert (elapsed <= limit + ELAPSED_W'(64));
        end
      end
`endif
    end
  end

  // a group with no response leaves its wait within PRG_TIMEOUT and 64 cycles of its page request
  always_comb begin
    if (started && rst_n) begin
`ifdef PROP_PRQ_BOUND
      if (watched_waiting && prg_timeout != '0) assert (elapsed <= limit + ELAPSED_W'(64));
`endif
    end
  end
`endif
endmodule
