module vgd_split_xlate
  import vgd_pkg::*;
  import vgd_split_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               run_valid,
    input  logic [ENTRY_W-1:0] run_entry,
    input  logic             hold,
    output logic             run_pop,
    // the drive, list flag and walk slot in the row are for the engine
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_t          lookup_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             lookup_read_only,

    vgd_xlate_if.client xlate,

    output logic           answer_valid,
    output answer_t        answer,
    input  logic           answer_pop,
    output logic [PRE_SLOTS-1:0] slot_busy,
    output logic           answer_room
);
  logic [ENTRY_W-1:0] slot_entry[PRE_SLOTS];
  logic [RID_W-1:0] slot_rid[PRE_SLOTS];
  logic [PRE_SLOTS-1:0] slot_precheck;
  logic [PRE_SLOTS-1:0] slot_segment;
  logic segment_lookup;
  logic [SLOT_ID_W-1:0] free_slot;
  logic lookup_pending;
  logic [SLOT_ID_W-1:0] lookup_slot;
  xlate_req_t lookup_request;
  logic lookup_request_valid;
  answer_t answer_in;

  always_comb begin
    free_slot = '0;
    for (int i = PRE_SLOTS - 1; i >= 0; i--) begin
      if (!slot_busy[i]) free_slot = SLOT_ID_W'(i);
    end
  end

  // the lookup row is read on a pop, unless the engine owns the read port this cycle
  assign run_pop = run_valid && !hold && (slot_busy != '1) && !lookup_pending && !lookup_request_valid;

  // a segment page is only read, and its lookup pins nothing
  assign segment_lookup = lookup_data.checked && lookup_data.kind == PAGE_SEGMENT;

  assign xlate.req_valid = lookup_request_valid;
  assign xlate.req = lookup_request;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= '0;
      lookup_pending <= 1'b0;
      lookup_request_valid <= 1'b0;
    end else begin
      lookup_pending <= run_pop;
      if (lookup_pending) lookup_request_valid <= 1'b1;
      else if (xlate.req_ready) lookup_request_valid <= 1'b0;
      for (int i = 0; i < PRE_SLOTS; i++) begin
        if (run_pop && free_slot == SLOT_ID_W'(i)) slot_busy[i] <= 1'b1;
        else if (answer_pop && answer.id == SLOT_ID_W'(i)) slot_busy[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run_pop) begin
      slot_entry[free_slot] <= run_entry;
      lookup_slot <= free_slot;
    end
    if (lookup_pending) begin
      slot_rid[lookup_slot] <= lookup_data.rid;
      slot_precheck[lookup_slot] <= !lookup_data.checked;
      slot_segment[lookup_slot] <= segment_lookup;
      lookup_request.id <= lookup_slot;
      lookup_request.pasid <= lookup_data.pasid;
      lookup_request.vpn <= lookup_data.vpn;
      lookup_request.need_write <= !(lookup_data.checked && (lookup_read_only || segment_lookup));
      lookup_request.pin <= lookup_data.checked && !segment_lookup;
      lookup_request.fresh <= lookup_data.fresh;
    end
  end

  // answers queue for the engine
  // a slot stays busy until its answer is taken, which bounds the queue at one entry per slot
  always_comb begin
    answer_in.id = xlate.rsp.id;
    answer_in.entry = slot_entry[xlate.rsp.id];
    answer_in.rid = slot_rid[xlate.rsp.id];
    answer_in.precheck = slot_precheck[xlate.rsp.id];
    answer_in.segment = slot_segment[xlate.rsp.id];
    answer_in.result = xlate.rsp.result;
    answer_in.page_size = xlate.rsp.page_size;
    answer_in.slot = xlate.rsp.slot;
  end

  logic    queue_valid;
  logic    queue_ready;
  answer_t queue_data;

  vgd_fifo #(
      .WIDTH($bits(answer_t)),
      .DEPTH(PRE_SLOTS)
  ) u_answers (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(xlate.rsp_valid),
      .push_ready(answer_room),
      .push_data(answer_in),
      .pop_valid(queue_valid),
      .pop_ready(queue_ready),
      .pop_data(queue_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // the engine decodes the answer in the cycle it takes it, so the queue's read mux is kept
  // off that path by a register stage
  vgd_skid #(
      .WIDTH($bits(answer_t))
  ) u_answer_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_valid),
      .in_ready(queue_ready),
      .in_data(queue_data),
      .out_valid(answer_valid),
      .out_ready(answer_pop),
      .out_data(answer)
  );
endmodule
