module vgd_mem_port
  import vgd_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    vgd_axi_rd_if.slave ring_rd,
    vgd_axi_rd_if.slave sgl_rd,
    vgd_axi_rd_if.slave wrp_rd,
    vgd_axi_wr_if.slave inb_wr,
    vgd_axi_wr_if.slave cpl_wr,

    output logic              m_mem_awvalid,
    input  logic              m_mem_awready,
    output logic [M_ID_W-1:0] m_mem_awid,
    output logic [ADDR_W-1:0] m_mem_awaddr,
    output logic [ LEN_W-1:0] m_mem_awlen,
    output logic [SIZE_W-1:0] m_mem_awsize,
    output logic [       1:0] m_mem_awburst,
    output logic              m_mem_wvalid,
    input  logic              m_mem_wready,
    output logic [DATA_W-1:0] m_mem_wdata,
    output logic [STRB_W-1:0] m_mem_wstrb,
    output logic              m_mem_wlast,
    input  logic              m_mem_bvalid,
    output logic              m_mem_bready,
    input  logic [M_ID_W-1:0] m_mem_bid,
    input  logic [       1:0] m_mem_bresp,
    output logic              m_mem_arvalid,
    input  logic              m_mem_arready,
    output logic [M_ID_W-1:0] m_mem_arid,
    output logic [ADDR_W-1:0] m_mem_araddr,
    output logic [ LEN_W-1:0] m_mem_arlen,
    output logic [SIZE_W-1:0] m_mem_arsize,
    output logic [       1:0] m_mem_arburst,
    input  logic              m_mem_rvalid,
    output logic              m_mem_rready,
    input  logic [M_ID_W-1:0] m_mem_rid,
    input  logic [DATA_W-1:0] m_mem_rdata,
    input  logic [       1:0] m_mem_rresp,
    input  logic              m_mem_rlast,

    output logic idle
);
  localparam logic [1:0] CLIENT_RING = 2'd0;
  localparam logic [1:0] CLIENT_INB = 2'd1;
  localparam logic [1:0] CLIENT_CPL = 2'd2;
  localparam logic [1:0] CLIENT_WRP = 2'd3;
  // read IDs only, the write IDs of the completion engine use the same number
  localparam logic [1:0] CLIENT_SGL = 2'd2;
  localparam int unsigned WRITERS = 2;
  localparam int unsigned AR_W = M_ID_W + ADDR_W + LEN_W + SIZE_W;
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic [WRITERS-1:0] aw_valid;
  logic [WRITERS-1:0] aw_ready;
  logic [WRITERS-1:0][CLIENT_ID_W-1:0] aw_id;
  logic [WRITERS-1:0][ADDR_W-1:0] aw_addr;
  logic [WRITERS-1:0][LEN_W-1:0] aw_len;
  logic [WRITERS-1:0][SIZE_W-1:0] aw_size;
  logic [WRITERS-1:0][0:0] aw_user;
  logic [WRITERS-1:0] w_valid;
  logic [WRITERS-1:0] w_ready;
  logic [WRITERS-1:0][DATA_W-1:0] w_data;
  logic [WRITERS-1:0][STRB_W-1:0] w_strb;
  logic [WRITERS-1:0] w_last;
  logic [WRITERS-1:0] b_valid;
  logic [CLIENT_ID_W-1:0] b_id;
  logic [1:0] b_resp;
  logic write_busy;
  logic [0:0] m_mem_awuser;

  logic ar_skid_ready;
  logic ar_out_valid;
  logic [AR_W-1:0] ar_out;
  logic r_hold_valid;
  logic [M_ID_W-1:0] r_hold_id;
  logic [DATA_W-1:0] r_hold_data;
  logic [1:0] r_hold_resp;
  logic r_hold_last;
  (* keep *) logic [CLIENT_ID_W-1:0] sgl_hold_id;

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
  assign aw_valid = {cpl_wr.aw_valid, inb_wr.aw_valid};
  assign aw_id = {cpl_wr.aw_id, inb_wr.aw_id};
  assign aw_addr = {cpl_wr.aw_addr, inb_wr.aw_addr};
  assign aw_len = {cpl_wr.aw_len, inb_wr.aw_len};
  assign aw_size = {cpl_wr.aw_size, inb_wr.aw_size};
  assign aw_user = {cpl_wr.aw_user, inb_wr.aw_user};
  assign w_valid = {cpl_wr.w_valid, inb_wr.w_valid};
  assign w_data = {cpl_wr.w_data, inb_wr.w_data};
  assign w_strb = {cpl_wr.w_strb, inb_wr.w_strb};
  assign w_last = {cpl_wr.w_last, inb_wr.w_last};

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

  vgd_port_write #(
      .CLIENTS(WRITERS),
      .USER_W(1),
      .CLIENT_NUMBER({CLIENT_CPL, CLIENT_INB})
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
      .m_awvalid(m_mem_awvalid),
      .m_awready(m_mem_awready),
      .m_awid(m_mem_awid),
      .m_awaddr(m_mem_awaddr),
      .m_awlen(m_mem_awlen),
      .m_awsize(m_mem_awsize),
      .m_awuser(m_mem_awuser),
      .m_wvalid(m_mem_wvalid),
      .m_wready(m_mem_wready),
      .m_wdata(m_mem_wdata),
      .m_wstrb(m_mem_wstrb),
      .m_wlast(m_mem_wlast),
      .m_bvalid(m_mem_bvalid),
      .m_bid(m_mem_bid),
      .m_bresp(m_mem_bresp),
      .busy(write_busy)
  );

  assign m_mem_awburst = BURST_INCR;
  assign m_mem_bready  = running;

  // reads: the ring, the walker and, in the read-write build, the write path, in turn
  logic ar_in_valid;
  logic [AR_W-1:0] ar_in;
  logic wrp_ar_valid;
  logic [2:0] ar_request;
  logic [2:0] ar_grant;
  logic [1:0] ar_grant_index;
  logic ar_grant_valid;
  logic sgl_hold_valid;
  logic wrp_hold_valid;

  vgd_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk(clk),
      .rst_n(unit_rst_n),
      .in_valid(ar_in_valid),
      .in_ready(ar_skid_ready),
      .in_data(ar_in),
      .out_valid(ar_out_valid),
      .out_ready(m_mem_arready),
      .out_data(ar_out)
  );

  assign m_mem_arvalid = ar_out_valid;
  assign {m_mem_arid, m_mem_araddr, m_mem_arlen, m_mem_arsize} = ar_out;
  assign m_mem_arburst = BURST_INCR;
  assign m_mem_rready = running;

  // the client number in the top ID bits routes R back
  assign ar_request = {wrp_ar_valid, sgl_rd.ar_valid, ring_rd.ar_valid} & {3{ar_skid_ready && running}};

  vgd_rr_arbiter #(
      .WIDTH(3)
  ) u_ar_arbiter (
      .clk(clk),
      .rst_n(unit_rst_n),
      .request(ar_request),
      .advance(1'b1),
      .grant(ar_grant),
      .grant_index(ar_grant_index),
      .grant_valid(ar_grant_valid)
  );

  always_comb begin
    unique case (ar_grant_index)
      2'd1: ar_in = {CLIENT_SGL, sgl_rd.ar_id, sgl_rd.ar_addr, sgl_rd.ar_len, sgl_rd.ar_size};
      2'd2: ar_in = {CLIENT_WRP, wrp_rd.ar_id, wrp_rd.ar_addr, wrp_rd.ar_len, wrp_rd.ar_size};
      default: ar_in = {CLIENT_RING, ring_rd.ar_id, ring_rd.ar_addr, ring_rd.ar_len, ring_rd.ar_size};
    endcase
  end

  assign ar_in_valid = ar_grant_valid;
  assign ring_rd.ar_ready = ar_grant[0];
  assign sgl_rd.ar_ready = ar_grant[1];

  always_ff @(posedge clk) begin
    r_hold_id   <= m_mem_rid;
    sgl_hold_id <= m_mem_rid[CLIENT_ID_W-1:0];
    r_hold_data <= m_mem_rdata;
    r_hold_resp <= m_mem_rresp;
    r_hold_last <= m_mem_rlast;
  end

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      r_hold_valid   <= 1'b0;
      sgl_hold_valid <= 1'b0;
      wrp_hold_valid <= 1'b0;
    end else begin
      r_hold_valid   <= m_mem_rvalid && m_mem_rready && (m_mem_rid[M_ID_W-1-:2] == CLIENT_RING);
      sgl_hold_valid <= m_mem_rvalid && m_mem_rready && (m_mem_rid[M_ID_W-1-:2] == CLIENT_SGL);
      wrp_hold_valid <= WRITE_PATH && m_mem_rvalid && m_mem_rready && (m_mem_rid[M_ID_W-1-:2] == CLIENT_WRP);
    end
  end

  assign ring_rd.r_valid = r_hold_valid;
  assign ring_rd.r_id = r_hold_id[CLIENT_ID_W-1:0];
  assign ring_rd.r_data = r_hold_data;
  assign ring_rd.r_resp = r_hold_resp;
  assign ring_rd.r_last = r_hold_last;

  assign sgl_rd.r_valid = sgl_hold_valid;
  assign sgl_rd.r_id = sgl_hold_id;
  assign sgl_rd.r_data = r_hold_data;
  assign sgl_rd.r_resp = r_hold_resp;
  assign sgl_rd.r_last = r_hold_last;

  if (WRITE_PATH) begin : g_wrp_read
    (* keep *) logic [CLIENT_ID_W-1:0] wrp_hold_id;

    always_ff @(posedge clk) begin
      wrp_hold_id <= m_mem_rid[CLIENT_ID_W-1:0];
    end

    assign wrp_ar_valid = wrp_rd.ar_valid;
    assign wrp_rd.ar_ready = ar_grant[2];
    assign wrp_rd.r_valid = wrp_hold_valid;
    assign wrp_rd.r_id = wrp_hold_id;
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
    assign unused_wrp = ^{wrp_rd.ar_valid, ar_grant[2], wrp_hold_valid};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // ring, walker and write-path reads carry no user bits, and the memory port has no write user
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_bits;
  assign unused_bits = ^{ring_rd.ar_user, sgl_rd.ar_user, wrp_rd.ar_user, m_mem_awuser, r_hold_id[M_ID_W-1-:2]};
  /* verilator lint_on UNUSEDSIGNAL */

  // power manager idle
  logic work_now;
  logic work_last;

  assign work_now = write_busy || ring_rd.ar_valid || sgl_rd.ar_valid || wrp_ar_valid || ar_out_valid
      || m_mem_rvalid || r_hold_valid || sgl_hold_valid || wrp_hold_valid;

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
