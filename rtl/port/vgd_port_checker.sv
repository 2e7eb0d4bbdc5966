module vgd_port_checker
  import vgd_pkg::*;
#(
    parameter int unsigned CLIENTS = 3,
    parameter int unsigned USER_W  = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [CLIENTS-1:0] aw_valid,
    input logic [CLIENTS-1:0] aw_ready,
    input logic [CLIENTS-1:0] w_valid,
    input logic [CLIENTS-1:0] w_ready,
    input logic [CLIENTS-1:0] b_valid,
    input logic               order_push,
    input logic               order_push_ready,
    input logic               order_pop,
    input logic               order_valid,

    input logic              m_awvalid,
    input logic              m_awready,
    input logic [M_ID_W-1:0] m_awid,
    input logic [ADDR_W-1:0] m_awaddr,
    input logic [ LEN_W-1:0] m_awlen,
    input logic [SIZE_W-1:0] m_awsize,
    input logic [USER_W-1:0] m_awuser,
    input logic              m_wvalid,
    input logic              m_wready,
    input logic [DATA_W-1:0] m_wdata,
    input logic [STRB_W-1:0] m_wstrb,
    input logic              m_wlast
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

  // master side holds its offer
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_awvalid && !m_awready |=> m_awvalid && $stable(
      {m_awid, m_awaddr, m_awlen, m_awsize, m_awuser}
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_wvalid && !m_wready |=> m_wvalid && $stable(
      {m_wdata, m_wstrb, m_wlast}
  ));

  // grants
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(aw_ready));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(w_ready));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(b_valid));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (aw_ready & ~aw_valid) == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) w_ready != '0 |-> order_valid);

  // write order fifo
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) order_push |-> order_push_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) order_pop |-> order_valid);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_valid;
  assign unused_valid = ^w_valid;
  /* verilator lint_on UNUSEDSIGNAL */
endmodule

module vgd_port_read_checker #(
    parameter int unsigned READERS = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic [READERS-1:0] request,
    input logic [READERS-1:0] grant,
    input logic [READERS-1:0] hold_valid
);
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

  // one AR grant per cycle, only to a reader that asks, and each R beat to one reader
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(grant));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (grant & ~request) == '0);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(hold_valid));
endmodule
