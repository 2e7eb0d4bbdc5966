module vgd_wrp_issue
  import vgd_pkg::*;
  import vgd_wrp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // translated pieces and late hits routed to this port
    input  logic                       push_valid,
    input  issue_t                     push,
    output logic   [ISSUE_COUNT_W-1:0] count,
    input  logic                       skip_valid,
    input  logic   [      EPOCH_W-1:0] skip_epoch,

    // one-beat reads
    output logic                   ar_valid,
    input  logic                   ar_ready,
    output logic [CLIENT_ID_W-1:0] ar_id,
    output logic [     ADDR_W-1:0] ar_addr,
    input  logic                   r_valid,
    input  logic [CLIENT_ID_W-1:0] r_id,
    input  logic [     DATA_W-1:0] r_data,
    input  logic [            1:0] r_resp,

    // beat results into the reorder buffer
    output logic                   fill_valid,
    output logic [ROB_INDEX_W-1:0] fill_index,
    output logic [     DATA_W-1:0] fill_data,
    output logic [            1:0] fill_resp,

    // epoch release of every counted piece
    output logic               release_valid,
    input  logic               release_ready,
    output logic [EPOCH_W-1:0] release_epoch,
    output logic               throttle,

    // pieces that memory answered with an error
    output logic mark_valid,
    input  logic mark_take,
    output cid_t mark_cid,

    output logic idle
);
  // pieces waiting for an id
  logic   head_valid;
  logic   head_go;
  issue_t head;
  logic   push_ready;

  vgd_fifo #(
      .WIDTH($bits(issue_t)),
      .DEPTH(ISSUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data(push),
      .pop_valid(head_valid),
      .pop_ready(head_go),
      .pop_data(head),
      .count(count)
  );

  // id pool; an id that met an error is kept until its mark is sent
  logic [PORT_IDS-1:0] busy;
  logic [PORT_IDS-1:0] mark_pending;
  beat_ref_t id_beat[PORT_IDS];
  logic [EPOCH_W-1:0] id_epoch[PORT_IDS];
  logic id_any;
  logic [CLIENT_ID_W-1:0] id_free;

  assign id_any  = busy != '1;
  assign id_free = first_port(~busy);

  // address register
  assign head_go = head_valid && id_any && (!ar_valid || ar_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) ar_valid <= 1'b0;
    else if (head_go) ar_valid <= 1'b1;
    else if (ar_ready) ar_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (head_go) begin
      ar_id   <= id_free;
      ar_addr <= {head.page, head.line, BEAT_SHIFT'(0)};
    end
  end

  always_ff @(posedge clk) begin
    if (head_go) begin
      id_beat[id_free]  <= head.beat;
      id_epoch[id_free] <= head.epoch;
    end
  end

  // read data
  logic r_error;
  logic [CLIENT_ID_W-1:0] mark_id;

  assign r_error = r_resp != RESP_OKAY;
  assign fill_valid = r_valid;
  assign fill_index = id_beat[r_id].index;
  assign fill_data = r_error ? '0 : r_data;
  assign fill_resp = r_error ? RESP_SLVERR : RESP_OKAY;

  assign mark_valid = mark_pending != '0;
  assign mark_id = first_port(mark_pending);
  assign mark_cid = id_beat[mark_id].cid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
      mark_pending <= '0;
    end else begin
      if (head_go) busy[id_free] <= 1'b1;
      if (r_valid) begin
        if (r_error) mark_pending[r_id] <= 1'b1;
        else busy[r_id] <= 1'b0;
      end
      if (mark_valid && mark_take) begin
        mark_pending[mark_id] <= 1'b0;
        busy[mark_id] <= 1'b0;
      end
    end
  end

  // releases owed per epoch
  logic [RELEASE_W-1:0] owed[NUM_EPOCHS];
  logic [NUM_EPOCHS-1:0] owed_any;
  logic [EPOCH_W-1:0] owed_pick;
  logic release_load;

  always_comb begin
    owed_pick = '0;
    for (int e = NUM_EPOCHS - 1; e >= 0; e--) begin
      owed_any[e] = owed[e] != '0;
      if (owed_any[e]) owed_pick = EPOCH_W'(e);
    end
  end

  assign release_load = owed_any != '0 && (!release_valid || release_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_EPOCHS; e++) owed[e] <= '0;
    end else begin
      for (int e = 0; e < NUM_EPOCHS; e++) begin
        owed[e] <= owed[e] + RELEASE_W'(r_valid && id_epoch[r_id] == EPOCH_W'(e))
            + RELEASE_W'(skip_valid && skip_epoch == EPOCH_W'(e))
            - RELEASE_W'(release_load && owed_pick == EPOCH_W'(e));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) release_valid <= 1'b0;
    else if (release_load) release_valid <= 1'b1;
    else if (release_ready) release_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (release_load) release_epoch <= owed_pick;
  end

  // stop new lookups while the releases fall far behind
  always_comb begin
    throttle = 1'b0;
    for (int e = 0; e < NUM_EPOCHS; e++) throttle = throttle || owed[e][RELEASE_W-1];
  end

  assign idle = !head_valid && !ar_valid && busy == '0 && owed_any == '0 && !release_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_push_ready;
  assign unused_push_ready = push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
endmodule
