module vgd_port_write
  import vgd_pkg::*;
#(
    parameter int unsigned CLIENTS = 3,
    parameter int unsigned USER_W = 1,
    parameter logic [CLIENTS-1:0][1:0] CLIENT_NUMBER = '0,
    parameter int unsigned ORDER_DEPTH = 8,
    localparam int unsigned INDEX_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    input  logic [    CLIENTS-1:0]                  aw_valid,
    output logic [    CLIENTS-1:0]                  aw_ready,
    input  logic [    CLIENTS-1:0][CLIENT_ID_W-1:0] aw_id,
    input  logic [    CLIENTS-1:0][     ADDR_W-1:0] aw_addr,
    input  logic [    CLIENTS-1:0][      LEN_W-1:0] aw_len,
    input  logic [    CLIENTS-1:0][     SIZE_W-1:0] aw_size,
    input  logic [    CLIENTS-1:0][     USER_W-1:0] aw_user,
    input  logic [    CLIENTS-1:0]                  w_valid,
    output logic [    CLIENTS-1:0]                  w_ready,
    input  logic [    CLIENTS-1:0][     DATA_W-1:0] w_data,
    input  logic [    CLIENTS-1:0][     STRB_W-1:0] w_strb,
    input  logic [    CLIENTS-1:0]                  w_last,
    output logic [    CLIENTS-1:0]                  b_valid,
    output logic [CLIENT_ID_W-1:0]                  b_id,
    output logic [            1:0]                  b_resp,

    output logic              m_awvalid,
    input  logic              m_awready,
    output logic [M_ID_W-1:0] m_awid,
    output logic [ADDR_W-1:0] m_awaddr,
    output logic [ LEN_W-1:0] m_awlen,
    output logic [SIZE_W-1:0] m_awsize,
    output logic [USER_W-1:0] m_awuser,
    output logic              m_wvalid,
    input  logic              m_wready,
    output logic [DATA_W-1:0] m_wdata,
    output logic [STRB_W-1:0] m_wstrb,
    output logic              m_wlast,
    input  logic              m_bvalid,
    input  logic [M_ID_W-1:0] m_bid,
    input  logic [       1:0] m_bresp,

    output logic busy
);
  localparam int unsigned AW_W = M_ID_W + ADDR_W + LEN_W + SIZE_W + USER_W;
  localparam int unsigned W_W = DATA_W + STRB_W + 1;

  logic [CLIENTS-1:0] aw_request;
  logic [CLIENTS-1:0] aw_grant;
  logic [INDEX_W-1:0] aw_grant_index;
  logic aw_grant_valid;
  logic aw_space;
  logic aw_skid_ready;
  logic aw_skid_valid;
  logic [AW_W-1:0] aw_skid_data;
  logic [AW_W-1:0] aw_out;
  logic aw_out_valid;

  logic order_push_ready;
  logic order_valid;
  logic [INDEX_W-1:0] order_head;
  logic order_pop;

  logic w_head_valid;
  logic w_head_last;
  logic w_skid_ready;
  logic w_skid_valid;
  logic [W_W-1:0] w_skid_data;
  logic [W_W-1:0] w_out;
  logic w_out_valid;
  logic w_take;

  logic b_hold_valid;
  logic [M_ID_W-1:0] b_hold_id;
  logic [1:0] b_hold_resp;

  // address arbitration
  assign aw_space   = aw_skid_ready && order_push_ready && running;
  assign aw_request = aw_valid & {CLIENTS{aw_space}};
  assign aw_ready   = aw_grant & {CLIENTS{aw_space}};

  vgd_rr_arbiter #(
      .WIDTH(CLIENTS)
  ) u_aw_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(aw_request),
      .advance(aw_space),
      .grant(aw_grant),
      .grant_index(aw_grant_index),
      .grant_valid(aw_grant_valid)
  );

  assign aw_skid_valid = aw_grant_valid;

  // the arbiter never gives an index past the last client, so the zero there is never sent
  assign aw_skid_data = (32'(aw_grant_index) < CLIENTS) ? {
    CLIENT_NUMBER[aw_grant_index],
    aw_id[aw_grant_index],
    aw_addr[aw_grant_index],
    aw_len[aw_grant_index],
    aw_size[aw_grant_index],
    aw_user[aw_grant_index]
  } : '0;

  vgd_skid #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_skid_valid),
      .in_ready(aw_skid_ready),
      .in_data(aw_skid_data),
      .out_valid(aw_out_valid),
      .out_ready(m_awready),
      .out_data(aw_out)
  );

  assign m_awvalid = aw_out_valid;
  assign {m_awid, m_awaddr, m_awlen, m_awsize, m_awuser} = aw_out;

  // write data follows the order of address grants
  // occupancy is not needed, push_ready already limits the grants
  /* verilator lint_off PINCONNECTEMPTY */
  vgd_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(aw_grant_valid && aw_space),
      .push_ready(order_push_ready),
      .push_data(aw_grant_index),
      .pop_valid(order_valid),
      .pop_ready(order_pop),
      .pop_data(order_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // the order FIFO holds only granted clients, so the zeros past the last client are never taken
  assign w_head_valid = (32'(order_head) < CLIENTS) && w_valid[order_head];
  assign w_head_last = (32'(order_head) < CLIENTS) && w_last[order_head];
  assign w_skid_data = (32'(order_head) < CLIENTS) ?
      {w_data[order_head], w_strb[order_head], w_head_last} : '0;

  assign w_take = order_valid && w_skid_ready;
  assign w_skid_valid = w_take && w_head_valid;
  assign order_pop = w_skid_valid && w_head_last;

  always_comb begin
    w_ready = '0;
    w_ready[order_head] = w_take;
  end

  vgd_skid #(
      .WIDTH(W_W)
  ) u_w_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(w_skid_valid),
      .in_ready(w_skid_ready),
      .in_data(w_skid_data),
      .out_valid(w_out_valid),
      .out_ready(m_wready),
      .out_data(w_out)
  );

  assign m_wvalid = w_out_valid;
  assign {m_wdata, m_wstrb, m_wlast} = w_out;

  // responses routed back by the client number in the top bits of the id; m_*_bready follows
  // running, so a response is taken only while it is set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_hold_valid <= 1'b0;
    end else begin
      b_hold_valid <= m_bvalid && running;
    end
  end

  always_ff @(posedge clk) begin
    b_hold_id   <= m_bid;
    b_hold_resp <= m_bresp;
  end

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      b_valid[c] = b_hold_valid && (b_hold_id[M_ID_W-1-:2] == CLIENT_NUMBER[c]);
    end
  end

  assign b_id = b_hold_id[CLIENT_ID_W-1:0];
  assign b_resp = b_hold_resp;

  assign busy = (|aw_valid) || (|w_valid) || aw_out_valid || w_out_valid || order_valid ||
      b_hold_valid || m_bvalid;
endmodule
