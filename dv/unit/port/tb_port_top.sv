module tb_port_top
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // upstream port clients: inb, cpl, sub
    input  logic [              2:0] up_aw_valid,
    output logic [              2:0] up_aw_ready,
    input  logic [3*CLIENT_ID_W-1:0] up_aw_id,
    input  logic [     3*ADDR_W-1:0] up_aw_addr,
    input  logic [      3*LEN_W-1:0] up_aw_len,
    input  logic [     3*SIZE_W-1:0] up_aw_size,
    input  logic [  3*UP_USER_W-1:0] up_aw_user,
    input  logic [              2:0] up_w_valid,
    output logic [              2:0] up_w_ready,
    input  logic [     3*DATA_W-1:0] up_w_data,
    input  logic [     3*STRB_W-1:0] up_w_strb,
    input  logic [              2:0] up_w_last,
    output logic [              2:0] up_b_valid,
    output logic [3*CLIENT_ID_W-1:0] up_b_id,
    output logic [          3*2-1:0] up_b_resp,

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
    output logic                 m_up_rready,

    // memory port clients: inb, cpl writers and the ring reader
    input  logic [              1:0] mem_aw_valid,
    output logic [              1:0] mem_aw_ready,
    input  logic [2*CLIENT_ID_W-1:0] mem_aw_id,
    input  logic [     2*ADDR_W-1:0] mem_aw_addr,
    input  logic [      2*LEN_W-1:0] mem_aw_len,
    input  logic [     2*SIZE_W-1:0] mem_aw_size,
    input  logic [              1:0] mem_w_valid,
    output logic [              1:0] mem_w_ready,
    input  logic [     2*DATA_W-1:0] mem_w_data,
    input  logic [     2*STRB_W-1:0] mem_w_strb,
    input  logic [              1:0] mem_w_last,
    output logic [              1:0] mem_b_valid,
    output logic [2*CLIENT_ID_W-1:0] mem_b_id,
    output logic [          2*2-1:0] mem_b_resp,
    input  logic                     ring_ar_valid,
    output logic                     ring_ar_ready,
    input  logic [  CLIENT_ID_W-1:0] ring_ar_id,
    input  logic [       ADDR_W-1:0] ring_ar_addr,
    input  logic [        LEN_W-1:0] ring_ar_len,
    output logic                     ring_r_valid,
    output logic [  CLIENT_ID_W-1:0] ring_r_id,
    output logic [       DATA_W-1:0] ring_r_data,
    output logic [              1:0] ring_r_resp,
    output logic                     ring_r_last,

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
    input  logic              m_mem_rlast
);
  vgd_axi_wr_if #(.USER_W(UP_USER_W)) up_client[3] ();
  vgd_axi_wr_if mem_client[2] ();
  vgd_axi_rd_if ring_rd ();
  vgd_axi_rd_if wrp_mem_rd ();
  vgd_axi_rd_if #(.USER_W(UP_USER_W)) wrp_up_rd ();
  vgd_axi_rd_if sgl_mem_rd ();
  vgd_axi_rd_if #(.USER_W(UP_USER_W)) sgl_up_rd ();

  // the write bench leaves the write-path and walker readers idle
  assign sgl_mem_rd.ar_valid = 1'b0;
  assign sgl_mem_rd.ar_id = '0;
  assign sgl_mem_rd.ar_addr = '0;
  assign sgl_mem_rd.ar_len = '0;
  assign sgl_mem_rd.ar_size = '0;
  assign sgl_mem_rd.ar_user = '0;
  assign sgl_up_rd.ar_valid = 1'b0;
  assign sgl_up_rd.ar_id = '0;
  assign sgl_up_rd.ar_addr = '0;
  assign sgl_up_rd.ar_len = '0;
  assign sgl_up_rd.ar_size = '0;
  assign sgl_up_rd.ar_user = '0;
  assign wrp_mem_rd.ar_valid = 1'b0;
  assign wrp_mem_rd.ar_id = '0;
  assign wrp_mem_rd.ar_addr = '0;
  assign wrp_mem_rd.ar_len = '0;
  assign wrp_mem_rd.ar_size = '0;
  assign wrp_mem_rd.ar_user = '0;
  assign wrp_up_rd.ar_valid = 1'b0;
  assign wrp_up_rd.ar_id = '0;
  assign wrp_up_rd.ar_addr = '0;
  assign wrp_up_rd.ar_len = '0;
  assign wrp_up_rd.ar_size = '0;
  assign wrp_up_rd.ar_user = '0;

  for (genvar c = 0; c < 3; c++) begin : g_up
    assign up_client[c].aw_valid = up_aw_valid[c];
    assign up_aw_ready[c] = up_client[c].aw_ready;
    assign up_client[c].aw_id = up_aw_id[c*CLIENT_ID_W+:CLIENT_ID_W];
    assign up_client[c].aw_addr = up_aw_addr[c*ADDR_W+:ADDR_W];
    assign up_client[c].aw_len = up_aw_len[c*LEN_W+:LEN_W];
    assign up_client[c].aw_size = up_aw_size[c*SIZE_W+:SIZE_W];
    assign up_client[c].aw_user = up_aw_user[c*UP_USER_W+:UP_USER_W];
    assign up_client[c].w_valid = up_w_valid[c];
    assign up_w_ready[c] = up_client[c].w_ready;
    assign up_client[c].w_data = up_w_data[c*DATA_W+:DATA_W];
    assign up_client[c].w_strb = up_w_strb[c*STRB_W+:STRB_W];
    assign up_client[c].w_last = up_w_last[c];
    assign up_b_valid[c] = up_client[c].b_valid;
    assign up_b_id[c*CLIENT_ID_W+:CLIENT_ID_W] = up_client[c].b_id;
    assign up_b_resp[c*2+:2] = up_client[c].b_resp;
  end

  for (genvar c = 0; c < 2; c++) begin : g_mem
    assign mem_client[c].aw_valid = mem_aw_valid[c];
    assign mem_aw_ready[c] = mem_client[c].aw_ready;
    assign mem_client[c].aw_id = mem_aw_id[c*CLIENT_ID_W+:CLIENT_ID_W];
    assign mem_client[c].aw_addr = mem_aw_addr[c*ADDR_W+:ADDR_W];
    assign mem_client[c].aw_len = mem_aw_len[c*LEN_W+:LEN_W];
    assign mem_client[c].aw_size = mem_aw_size[c*SIZE_W+:SIZE_W];
    assign mem_client[c].aw_user = '0;
    assign mem_client[c].w_valid = mem_w_valid[c];
    assign mem_w_ready[c] = mem_client[c].w_ready;
    assign mem_client[c].w_data = mem_w_data[c*DATA_W+:DATA_W];
    assign mem_client[c].w_strb = mem_w_strb[c*STRB_W+:STRB_W];
    assign mem_client[c].w_last = mem_w_last[c];
    assign mem_b_valid[c] = mem_client[c].b_valid;
    assign mem_b_id[c*CLIENT_ID_W+:CLIENT_ID_W] = mem_client[c].b_id;
    assign mem_b_resp[c*2+:2] = mem_client[c].b_resp;
  end

  assign ring_rd.ar_valid = ring_ar_valid;
  assign ring_ar_ready = ring_rd.ar_ready;
  assign ring_rd.ar_id = ring_ar_id;
  assign ring_rd.ar_addr = ring_ar_addr;
  assign ring_rd.ar_len = ring_ar_len;
  assign ring_rd.ar_size = SIZE_W'(BEAT_SHIFT);
  assign ring_rd.ar_user = '0;
  assign ring_r_valid = ring_rd.r_valid;
  assign ring_r_id = ring_rd.r_id;
  assign ring_r_data = ring_rd.r_data;
  assign ring_r_resp = ring_rd.r_resp;
  assign ring_r_last = ring_rd.r_last;

  logic up_arready_unused;
  logic [M_ID_W-1:0] up_ar_id_unused;
  logic [ADDR_W-1:0] up_ar_addr_unused;
  logic [LEN_W-1:0] up_ar_len_unused;
  logic [SIZE_W-1:0] up_ar_size_unused;
  logic [1:0] up_ar_burst_unused;
  logic [UP_USER_W-1:0] up_ar_user_unused;
  assign up_arready_unused = 1'b1;

  vgd_up_port u_up (
      .clk(clk),
      .rst_n(rst_n),
      .sgl_rd(sgl_up_rd),
      .wrp_rd(wrp_up_rd),
      .inb_wr(up_client[0]),
      .cpl_wr(up_client[1]),
      .sub_wr(up_client[2]),
      .m_up_awvalid(m_up_awvalid),
      .m_up_awready(m_up_awready),
      .m_up_awid(m_up_awid),
      .m_up_awaddr(m_up_awaddr),
      .m_up_awlen(m_up_awlen),
      .m_up_awsize(m_up_awsize),
      .m_up_awburst(m_up_awburst),
      .m_up_awuser(m_up_awuser),
      .m_up_wvalid(m_up_wvalid),
      .m_up_wready(m_up_wready),
      .m_up_wdata(m_up_wdata),
      .m_up_wstrb(m_up_wstrb),
      .m_up_wlast(m_up_wlast),
      .m_up_bvalid(m_up_bvalid),
      .m_up_bready(m_up_bready),
      .m_up_bid(m_up_bid),
      .m_up_bresp(m_up_bresp),
      .m_up_arvalid(m_up_arvalid),
      .m_up_arready(up_arready_unused),
      .m_up_arid(up_ar_id_unused),
      .m_up_araddr(up_ar_addr_unused),
      .m_up_arlen(up_ar_len_unused),
      .m_up_arsize(up_ar_size_unused),
      .m_up_arburst(up_ar_burst_unused),
      .m_up_aruser(up_ar_user_unused),
      .m_up_rvalid(1'b0),
      .m_up_rready(m_up_rready),
      .m_up_rid('0),
      .m_up_rdata('0),
      .m_up_rresp('0),
      .m_up_rlast(1'b0)
  );

  vgd_mem_port u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .ring_rd(ring_rd),
      .sgl_rd(sgl_mem_rd),
      .wrp_rd(wrp_mem_rd),
      .inb_wr(mem_client[0]),
      .cpl_wr(mem_client[1]),
      .m_mem_awvalid(m_mem_awvalid),
      .m_mem_awready(m_mem_awready),
      .m_mem_awid(m_mem_awid),
      .m_mem_awaddr(m_mem_awaddr),
      .m_mem_awlen(m_mem_awlen),
      .m_mem_awsize(m_mem_awsize),
      .m_mem_awburst(m_mem_awburst),
      .m_mem_wvalid(m_mem_wvalid),
      .m_mem_wready(m_mem_wready),
      .m_mem_wdata(m_mem_wdata),
      .m_mem_wstrb(m_mem_wstrb),
      .m_mem_wlast(m_mem_wlast),
      .m_mem_bvalid(m_mem_bvalid),
      .m_mem_bready(m_mem_bready),
      .m_mem_bid(m_mem_bid),
      .m_mem_bresp(m_mem_bresp),
      .m_mem_arvalid(m_mem_arvalid),
      .m_mem_arready(m_mem_arready),
      .m_mem_arid(m_mem_arid),
      .m_mem_araddr(m_mem_araddr),
      .m_mem_arlen(m_mem_arlen),
      .m_mem_arsize(m_mem_arsize),
      .m_mem_arburst(m_mem_arburst),
      .m_mem_rvalid(m_mem_rvalid),
      .m_mem_rready(m_mem_rready),
      .m_mem_rid(m_mem_rid),
      .m_mem_rdata(m_mem_rdata),
      .m_mem_rresp(m_mem_rresp),
      .m_mem_rlast(m_mem_rlast)
  );
endmodule
