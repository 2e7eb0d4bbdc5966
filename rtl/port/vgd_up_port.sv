module vgd_up_port
  import vgd_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    vgd_axi_rd_if.slave sgl_rd,
    vgd_axi_rd_if.slave wrp_rd,
    vgd_axi_wr_if.slave inb_wr,
    vgd_axi_wr_if.slave cpl_wr,
    vgd_axi_wr_if.slave sub_wr,

    output logic                 m_up_awvalid,
    input  logic                 m_up_awready,
    output logic [   M_ID_W-1:0] m_up_awid,
    output logic [   ADDR_W-1:0] m_up_awaddr,
    output logic [    LEN_W-1:0] m_up_awlen,
    output logic [   SIZE_W-1:0] m_up_awsize,
    output logic [          1:0] m_up_awburst,
    output logic [UP_USER_W-1:0] m_up_awuser,
    output logic                 m_up_wvalid,
    input  logic                 m_up_wready,
    output logic [   DATA_W-1:0] m_up_wdata,
    output logic [   STRB_W-1:0] m_up_wstrb,
    output logic                 m_up_wlast,
    input  logic                 m_up_bvalid,
    output logic                 m_up_bready,
    input  logic [   M_ID_W-1:0] m_up_bid,
    input  logic [          1:0] m_up_bresp,
    output logic                 m_up_arvalid,
    input  logic                 m_up_arready,
    output logic [   M_ID_W-1:0] m_up_arid,
    output logic [   ADDR_W-1:0] m_up_araddr,
    output logic [    LEN_W-1:0] m_up_arlen,
    output logic [   SIZE_W-1:0] m_up_arsize,
    output logic [          1:0] m_up_arburst,
    output logic [UP_USER_W-1:0] m_up_aruser,
    input  logic                 m_up_rvalid,
    output logic                 m_up_rready,
    input  logic [   M_ID_W-1:0] m_up_rid,
    input  logic [   DATA_W-1:0] m_up_rdata,
    input  logic [          1:0] m_up_rresp,
    input  logic                 m_up_rlast,

    output logic idle
);
  localparam logic [1:0] CLIENT_INB = 2'd1;
  localparam logic [1:0] CLIENT_CPL = 2'd2;
  localparam logic [1:0] CLIENT_SUB = 2'd3;
  localparam logic [1:0] CLIENT_WRP = 2'd3;
  // read IDs only
  localparam logic [1:0] CLIENT_SGL = 2'd2;
  localparam int unsigned WRITERS = 3;
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic [WRITERS-1:0] aw_valid;
  logic [WRITERS-1:0] aw_ready;
  logic [WRITERS-1:0][CLIENT_ID_W-1:0] aw_id;
  logic [WRITERS-1:0][ADDR_W-1:0] aw_addr;
  logic [WRITERS-1:0][LEN_W-1:0] aw_len;
  logic [WRITERS-1:0][SIZE_W-1:0] aw_size;
  logic [WRITERS-1:0][UP_USER_W-1:0] aw_user;
  logic [WRITERS-1:0] w_valid;
  logic [WRITERS-1:0] w_ready;
  logic [WRITERS-1:0][DATA_W-1:0] w_data;
  logic [WRITERS-1:0][STRB_W-1:0] w_strb;
  logic [WRITERS-1:0] w_last;
  logic [WRITERS-1:0] b_valid;
  logic [CLIENT_ID_W-1:0] b_id;
  logic [1:0] b_resp;
  logic write_busy;

  // reset, registered at the unit boundary
  logic unit_rst_n;
  logic running;

  vgd_reset_reg u_reset (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(unit_rst_n),
      .running(running)
  );

  // write clients
  assign aw_valid = {sub_wr.aw_valid, cpl_wr.aw_valid, inb_wr.aw_valid};
  assign aw_id = {sub_wr.aw_id, cpl_wr.aw_id, inb_wr.aw_id};
  assign aw_addr = {sub_wr.aw_addr, cpl_wr.aw_addr, inb_wr.aw_addr};
  assign aw_len = {sub_wr.aw_len, cpl_wr.aw_len, inb_wr.aw_len};
  assign aw_size = {sub_wr.aw_size, cpl_wr.aw_size, inb_wr.aw_size};
  assign aw_user = {sub_wr.aw_user, cpl_wr.aw_user, inb_wr.aw_user};
  assign w_valid = {sub_wr.w_valid, cpl_wr.w_valid, inb_wr.w_valid};
  assign w_data = {sub_wr.w_data, cpl_wr.w_data, inb_wr.w_data};
  assign w_strb = {sub_wr.w_strb, cpl_wr.w_strb, inb_wr.w_strb};
  assign w_last = {sub_wr.w_last, cpl_wr.w_last, inb_wr.w_last};

  assign inb_wr.aw_ready = aw_ready[0];
  assign inb_wr.w_ready = w_ready[0];
  assign inb_wr.b_valid = b_valid[0];
  assign inb_wr.b_id = b_id;
  assign inb_wr.b_resp = b_resp;
  assign cpl_wr.aw_ready = aw_ready[1];
  assign cpl_wr.w_ready = w_ready[1];
  assign cpl_wr.b_valid = b_valid[1];
  assign cpl_wr.b_id = b_id;
  assign cpl_wr.b_resp = b_resp;
  assign sub_wr.aw_ready = aw_ready[2];
  assign sub_wr.w_ready = w_ready[2];
  assign sub_wr.b_valid = b_valid[2];
  assign sub_wr.b_id = b_id;
  assign sub_wr.b_resp = b_resp;

  vgd_port_write #(
      .CLIENTS(WRITERS),
      .USER_W(UP_USER_W),
      .CLIENT_NUMBER({CLIENT_SUB, CLIENT_CPL, CLIENT_INB})
  ) u_write (
      .clk(clk),
      .rst_n(unit_rst_n),
      .running(running),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw_id(aw_id),
      .aw_addr(aw_addr),
      .aw_len(aw_len),
      .aw_size(aw_size),
      .aw_user(aw_user),
      .w_valid(w_valid),
      .w_ready(w_ready),
      .w_data(w_data),
      .w_strb(w_strb),
      .w_last(w_last),
      .b_valid(b_valid),
      .b_id(b_id),
      .b_resp(b_resp),
      .m_awvalid(m_up_awvalid),
      .m_awready(m_up_awready),
      .m_awid(m_up_awid),
      .m_awaddr(m_up_awaddr),
      .m_awlen(m_up_awlen),
      .m_awsize(m_up_awsize),
      .m_awuser(m_up_awuser),
      .m_wvalid(m_up_wvalid),
      .m_wready(m_up_wready),
      .m_wdata(m_up_wdata),
      .m_wstrb(m_up_wstrb),
      .m_wlast(m_up_wlast),
      .m_bvalid(m_up_bvalid),
      .m_bid(m_up_bid),
      .m_bresp(m_up_bresp),
      .busy(write_busy)
  );

  assign m_up_awburst = BURST_INCR;
  assign m_up_bready = running;

  // reads: the walker and, in the read-write build, the write path, in turn
  localparam int unsigned AR_W = M_ID_W + ADDR_W + LEN_W + SIZE_W + UP_USER_W;

  logic ar_skid_ready;
  logic ar_out_valid;
  logic [AR_W-1:0] ar_in;
  logic [AR_W-1:0] ar_out;
  logic wrp_ar_valid;
  logic [1:0] ar_request;
  logic [1:0] ar_grant;
  logic ar_grant_index;
  logic ar_grant_valid;
  logic sgl_hold_valid;
  logic wrp_hold_valid;
  logic read_busy;
  logic [M_ID_W-1:0] r_hold_id;
  logic [DATA_W-1:0] r_hold_data;
  logic [1:0] r_hold_resp;
  logic r_hold_last;

  // the client number in the top ID bits routes R back
  assign ar_request = {wrp_ar_valid, sgl_rd.ar_valid} & {2{ar_skid_ready && running}};

  vgd_rr_arbiter #(
      .WIDTH(2)
  ) u_ar_arbiter (
      .clk(clk),
      .rst_n(unit_rst_n),
      .request(ar_request),
      .advance(1'b1),
      .grant(ar_grant),
      .grant_index(ar_grant_index),
      .grant_valid(ar_grant_valid)
  );

  assign ar_in = ar_grant_index
      ? {CLIENT_WRP, wrp_rd.ar_id, wrp_rd.ar_addr, wrp_rd.ar_len, wrp_rd.ar_size, wrp_rd.ar_user}
      : {CLIENT_SGL, sgl_rd.ar_id, sgl_rd.ar_addr, sgl_rd.ar_len, sgl_rd.ar_size, sgl_rd.ar_user};

  vgd_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk(clk),
      .rst_n(unit_rst_n),
      .in_valid(ar_grant_valid),
      .in_ready(ar_skid_ready),
      .in_data(ar_in),
      .out_valid(ar_out_valid),
      .out_ready(m_up_arready),
      .out_data(ar_out)
  );

  assign sgl_rd.ar_ready = ar_grant[0];
  assign m_up_arvalid = ar_out_valid;
  assign {m_up_arid, m_up_araddr, m_up_arlen, m_up_arsize, m_up_aruser} = ar_out;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      sgl_hold_valid <= 1'b0;
      wrp_hold_valid <= 1'b0;
    end else begin
      sgl_hold_valid <= m_up_rvalid && m_up_rready && (m_up_rid[M_ID_W-1-:2] == CLIENT_SGL);
      wrp_hold_valid <= WRITE_PATH && m_up_rvalid && m_up_rready && (m_up_rid[M_ID_W-1-:2] == CLIENT_WRP);
    end
  end

  always_ff @(posedge clk) begin
    r_hold_id   <= m_up_rid;
    r_hold_data <= m_up_rdata;
    r_hold_resp <= m_up_rresp;
    r_hold_last <= m_up_rlast;
  end

  assign sgl_rd.r_valid = sgl_hold_valid;
  assign sgl_rd.r_id = r_hold_id[CLIENT_ID_W-1:0];
  assign sgl_rd.r_data = r_hold_data;
  assign sgl_rd.r_resp = r_hold_resp;
  assign sgl_rd.r_last = r_hold_last;

  if (WRITE_PATH) begin : g_wrp_read
    assign wrp_ar_valid = wrp_rd.ar_valid;
    assign wrp_rd.ar_ready = ar_grant[1];
    assign wrp_rd.r_valid = wrp_hold_valid;
    assign wrp_rd.r_id = r_hold_id[CLIENT_ID_W-1:0];
    assign wrp_rd.r_data = r_hold_data;
    assign wrp_rd.r_resp = r_hold_resp;
    assign wrp_rd.r_last = r_hold_last;
  end else begin : g_no_wrp_read
    assign wrp_ar_valid = 1'b0;
    assign wrp_rd.ar_ready = 1'b0;
    assign wrp_rd.r_valid = 1'b0;
    assign wrp_rd.r_id = '0;
    assign wrp_rd.r_data = '0;
    assign wrp_rd.r_resp = '0;
    assign wrp_rd.r_last = 1'b0;

    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_wrp;
    assign unused_wrp = ^{wrp_rd.ar_valid, ar_grant[1], wrp_hold_valid};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_client;
  assign unused_client = ^r_hold_id[M_ID_W-1-:2];
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_busy = sgl_rd.ar_valid || wrp_ar_valid || ar_out_valid || m_up_rvalid || sgl_hold_valid
      || wrp_hold_valid;

  assign m_up_arburst = BURST_INCR;
  assign m_up_rready = running;

  // power manager idle
  logic work_now;
  logic work_last;

  assign work_now = write_busy || read_busy;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      work_last <= 1'b1;
      idle <= 1'b0;
    end else begin
      work_last <= work_now;
      idle <= !work_now && !work_last;
    end
  end
endmodule
