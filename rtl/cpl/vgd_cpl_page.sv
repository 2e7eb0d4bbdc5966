module vgd_cpl_page
  import vgd_pkg::*;
#(
    localparam int unsigned RECORDS = 1 << MISS_ID_W
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    input  logic [  RECORDS-1:0]            request_slots,
    input  logic [  RECORDS-1:0]            waiting_slots,
    input  logic [  RECORDS-1:0][RID_W-1:0] slot_rid,
    output logic                            pick,
    output logic [MISS_ID_W-1:0]            pick_id,

    output logic [MISS_ID_W-1:0] send_id,
    input  logic [  PASID_W-1:0] send_pasid,
    input  logic [    VPN_W-1:0] send_vpn,

    output logic [RECORDS-1:0] answered,
    output logic               answer_success,
    output logic               unexpected_response,
    output logic               busy,

    vgd_stream_if.source page_req,
    vgd_stream_if.sink   page_rsp
);
  logic pick_valid;
  logic send_valid;
  logic load;
  logic response_valid;
  page_rsp_t response;

  // slots that found their page not present, one at a time
  vgd_rr_arbiter #(
      .WIDTH(RECORDS)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .request(request_slots),
      .advance(pick),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant(),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(pick_id),
      .grant_valid(pick_valid)
  );

  // the pick is registered before the slot's address is read
  assign pick = pick_valid && !send_valid;
  assign load = send_valid && (!page_req.valid || page_req.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) send_valid <= 1'b0;
    else if (pick) send_valid <= 1'b1;
    else if (load) send_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (pick) send_id <= pick_id;
  end

  // page request, read and write, answered under the RID
  always_ff @(posedge clk) begin
    if (!rst_n) page_req.valid <= 1'b0;
    else if (load) page_req.valid <= 1'b1;
    else if (page_req.ready) page_req.valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      page_req.data.waiter <= {1'b0, slot_rid[send_id]};
      page_req.data.pasid <= send_pasid;
      page_req.data.vpn <= send_vpn;
      page_req.data.write <= 1'b1;
    end
  end

  // responses, registered and then matched by RID against the waiting slots
  assign page_rsp.ready = running;

  always_ff @(posedge clk) begin
    if (!rst_n) response_valid <= 1'b0;
    else response_valid <= page_rsp.valid && running;
  end

  always_ff @(posedge clk) begin
    if (page_rsp.valid && running) response <= page_rsp.data;
  end

  always_comb begin
    for (int i = 0; i < RECORDS; i++) begin
      answered[i] = response_valid && waiting_slots[i] && !response.waiter[RID_W]
          && (slot_rid[i] == response.waiter[RID_W-1:0]);
    end
  end

  assign answer_success = response.success;
  assign unexpected_response = response_valid && (answered == '0);
  assign busy = send_valid || page_req.valid || response_valid;
endmodule
