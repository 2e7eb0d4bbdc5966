module vgd_split_pages
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,

    input  logic                    load,
    input  logic [PRQ_WAITER_W-1:0] load_waiter,
    input  logic [     PASID_W-1:0] load_pasid,
    input  logic [       VPN_W-1:0] load_vpn,
    input  logic                    load_write,
    input  logic                    load_walk,
    output logic                    busy,

    output logic      response_valid,
    output page_rsp_t response,
    input  logic      response_pop,
    output logic      response_room,

    vgd_stream_if.source page_req,
    vgd_stream_if.sink   page_rsp
);
  // one request at a time, loaded only while the register is empty
  always_ff @(posedge clk) begin
    if (!rst_n) busy <= 1'b0;
    else if (load) busy <= 1'b1;
    else if (page_req.ready) busy <= 1'b0;
  end

  // a page of a list, kept for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic walk;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (load) begin
      walk <= load_walk;
      page_req.data.waiter <= load_waiter;
      page_req.data.pasid <= load_pasid;
      page_req.data.vpn <= load_vpn;
      page_req.data.write <= load_write;
    end
  end

  assign page_req.valid = busy;

  // responses are taken in every cycle after reset; the ATS engine holds at most PRG_SLOTS
  // requests, so the queue cannot fill
  assign page_rsp.ready = running;

  vgd_fifo #(
      .WIDTH($bits(page_rsp_t)),
      .DEPTH(PRG_SLOTS)
  ) u_responses (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(page_rsp.valid && page_rsp.ready),
      .push_ready(response_room),
      .push_data(page_rsp.data),
      .pop_valid(response_valid),
      .pop_ready(response_pop),
      .pop_data(response),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );
endmodule
