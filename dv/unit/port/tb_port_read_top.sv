module tb_port_read_top
  import vgd_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // readers: the ring, the walker and the write path on m_mem, the walker and the write path on m_up
    input  logic                   ring_ar_valid,
    output logic                   ring_ar_ready,
    input  logic [CLIENT_ID_W-1:0] ring_ar_id,
    input  logic [     ADDR_W-1:0] ring_ar_addr,
    input  logic [      LEN_W-1:0] ring_ar_len,
    output logic                   ring_r_valid,
    output logic [CLIENT_ID_W-1:0] ring_r_id,
    output logic [     DATA_W-1:0] ring_r_data,
    output logic [            1:0] ring_r_resp,
    output logic                   ring_r_last,

    input  logic                   wmem_ar_valid,
    output logic                   wmem_ar_ready,
    input  logic [CLIENT_ID_W-1:0] wmem_ar_id,
    input  logic [     ADDR_W-1:0] wmem_ar_addr,
    output logic                   wmem_r_valid,
    output logic [CLIENT_ID_W-1:0] wmem_r_id,
    output logic [     DATA_W-1:0] wmem_r_data,
    output logic [            1:0] wmem_r_resp,
    output logic                   wmem_r_last,

    input  logic                   smem_ar_valid,
    output logic                   smem_ar_ready,
    input  logic [CLIENT_ID_W-1:0] smem_ar_id,
    input  logic [     ADDR_W-1:0] smem_ar_addr,
    output logic                   smem_r_valid,
    output logic [CLIENT_ID_W-1:0] smem_r_id,
    output logic [     DATA_W-1:0] smem_r_data,
    output logic [            1:0] smem_r_resp,
    output logic                   smem_r_last,

    input  logic                   sup_ar_valid,
    output logic                   sup_ar_ready,
    input  logic [CLIENT_ID_W-1:0] sup_ar_id,
    input  logic [     ADDR_W-1:0] sup_ar_addr,
    input  logic [  UP_USER_W-1:0] sup_ar_user,
    output logic                   sup_r_valid,
    output logic [CLIENT_ID_W-1:0] sup_r_id,
    output logic [     DATA_W-1:0] sup_r_data,
    output logic [            1:0] sup_r_resp,
    output logic                   sup_r_last,

    input  logic                   wup_ar_valid,
    output logic                   wup_ar_ready,
    input  logic [CLIENT_ID_W-1:0] wup_ar_id,
    input  logic [     ADDR_W-1:0] wup_ar_addr,
    input  logic [  UP_USER_W-1:0] wup_ar_user,
    output logic                   wup_r_valid,
    output logic [CLIENT_ID_W-1:0] wup_r_id,
    output logic [     DATA_W-1:0] wup_r_data,
    output logic [            1:0] wup_r_resp,
    output logic                   wup_r_last,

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
    input  logic                 m_up_rlast
);
  vgd_axi_wr_if #(.USER_W(UP_USER_W)) up_client[3] ();
  vgd_axi_wr_if mem_client[2] ();
  vgd_axi_rd_if ring_rd ();
  vgd_axi_rd_if wrp_mem_rd ();
  vgd_axi_rd_if #(.USER_W(UP_USER_W)) wrp_up_rd ();
  vgd_axi_rd_if sgl_mem_rd ();
  vgd_axi_rd_if #(.USER_W(UP_USER_W)) sgl_up_rd ();

  // writers stay idle here
  for (genvar c = 0; c < 3; c++) begin : g_up
    assign up_client[c].aw_valid = 1'b0;
    assign up_client[c].aw_id = '0;
    assign up_client[c].aw_addr = '0;
    assign up_client[c].aw_len = '0;
    assign up_client[c].aw_size = '0;
    assign up_client[c].aw_user = '0;
    assign up_client[c].w_valid = 1'b0;
    assign up_client[c].w_data = '0;
    assign up_client[c].w_strb = '0;
    assign up_client[c].w_last = 1'b0;
  end

  for (genvar c = 0; c < 2; c++) begin : g_mem
    assign mem_client[c].aw_valid = 1'b0;
    assign mem_client[c].aw_id = '0;
    assign mem_client[c].aw_addr = '0;
    assign mem_client[c].aw_len = '0;
    assign mem_client[c].aw_size = '0;
    assign mem_client[c].aw_user = '0;
    assign mem_client[c].w_valid = 1'b0;
    assign mem_client[c].w_data = '0;
    assign mem_client[c].w_strb = '0;
    assign mem_client[c].w_last = 1'b0;
  end

  // readers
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

  assign wrp_mem_rd.ar_valid = wmem_ar_valid;
  assign wmem_ar_ready = wrp_mem_rd.ar_ready;
  assign wrp_mem_rd.ar_id = wmem_ar_id;
  assign wrp_mem_rd.ar_addr = wmem_ar_addr;
  assign wrp_mem_rd.ar_len = '0;
  assign wrp_mem_rd.ar_size = SIZE_W'(BEAT_SHIFT);
  assign wrp_mem_rd.ar_user = '0;
  assign wmem_r_valid = wrp_mem_rd.r_valid;
  assign wmem_r_id = wrp_mem_rd.r_id;
  assign wmem_r_data = wrp_mem_rd.r_data;
  assign wmem_r_resp = wrp_mem_rd.r_resp;
  assign wmem_r_last = wrp_mem_rd.r_last;

  assign sgl_mem_rd.ar_valid = smem_ar_valid;
  assign smem_ar_ready = sgl_mem_rd.ar_ready;
  assign sgl_mem_rd.ar_id = smem_ar_id;
  assign sgl_mem_rd.ar_addr = smem_ar_addr;
  assign sgl_mem_rd.ar_len = '0;
  assign sgl_mem_rd.ar_size = SIZE_W'(BEAT_SHIFT);
  assign sgl_mem_rd.ar_user = '0;
  assign smem_r_valid = sgl_mem_rd.r_valid;
  assign smem_r_id = sgl_mem_rd.r_id;
  assign smem_r_data = sgl_mem_rd.r_data;
  assign smem_r_resp = sgl_mem_rd.r_resp;
  assign smem_r_last = sgl_mem_rd.r_last;

  assign sgl_up_rd.ar_valid = sup_ar_valid;
  assign sup_ar_ready = sgl_up_rd.ar_ready;
  assign sgl_up_rd.ar_id = sup_ar_id;
  assign sgl_up_rd.ar_addr = sup_ar_addr;
  assign sgl_up_rd.ar_len = '0;
  assign sgl_up_rd.ar_size = SIZE_W'(BEAT_SHIFT);
  assign sgl_up_rd.ar_user = sup_ar_user;
  assign sup_r_valid = sgl_up_rd.r_valid;
  assign sup_r_id = sgl_up_rd.r_id;
  assign sup_r_data = sgl_up_rd.r_data;
  assign sup_r_resp = sgl_up_rd.r_resp;
  assign sup_r_last = sgl_up_rd.r_last;

  assign wrp_up_rd.ar_valid = wup_ar_valid;
  assign wup_ar_ready = wrp_up_rd.ar_ready;
  assign wrp_up_rd.ar_id = wup_ar_id;
  assign wrp_up_rd.ar_addr = wup_ar_addr;
  assign wrp_up_rd.ar_len = '0;
  assign wrp_up_rd.ar_size = SIZE_W'(BEAT_SHIFT);
  assign wrp_up_rd.ar_user = wup_ar_user;
  assign wup_r_valid = wrp_up_rd.r_valid;
  assign wup_r_id = wrp_up_rd.r_id;
  assign wup_r_data = wrp_up_rd.r_data;
  assign wup_r_resp = wrp_up_rd.r_resp;
  assign wup_r_last = wrp_up_rd.r_last;

  // write channels of the masters, unused
  logic              up_awvalid;
  logic [M_ID_W-1:0] up_awid;
  logic [ADDR_W-1:0] up_awaddr;
  logic [ LEN_W-1:0] up_awlen;
  logic [SIZE_W-1:0] up_awsize;
  logic [       1:0] up_awburst;
  logic [UP_USER_W-1:0] up_awuser;
  logic              up_wvalid;
  logic [DATA_W-1:0] up_wdata;
  logic [STRB_W-1:0] up_wstrb;
  logic              up_wlast;
  logic              up_bready;
  logic              mem_awvalid;
  logic [M_ID_W-1:0] mem_awid;
  logic [ADDR_W-1:0] mem_awaddr;
  logic [ LEN_W-1:0] mem_awlen;
  logic [SIZE_W-1:0] mem_awsize;
  logic [       1:0] mem_awburst;
  logic              mem_wvalid;
  logic [DATA_W-1:0] mem_wdata;
  logic [STRB_W-1:0] mem_wstrb;
  logic              mem_wlast;
  logic              mem_bready;

  vgd_up_port #(
      .WRITE_PATH(WRITE_PATH)
  ) u_up (
      .clk(clk),
      .rst_n(rst_n),
      .sgl_rd(sgl_up_rd),
      .wrp_rd(wrp_up_rd),
      .inb_wr(up_client[0]),
      .cpl_wr(up_client[1]),
      .sub_wr(up_client[2]),
      .m_up_awvalid(up_awvalid),
      .m_up_awready(1'b1),
      .m_up_awid(up_awid),
      .m_up_awaddr(up_awaddr),
      .m_up_awlen(up_awlen),
      .m_up_awsize(up_awsize),
      .m_up_awburst(up_awburst),
      .m_up_awuser(up_awuser),
      .m_up_wvalid(up_wvalid),
      .m_up_wready(1'b1),
      .m_up_wdata(up_wdata),
      .m_up_wstrb(up_wstrb),
      .m_up_wlast(up_wlast),
      .m_up_bvalid(1'b0),
      .m_up_bready(up_bready),
      .m_up_bid('0),
      .m_up_bresp('0),
      .m_up_arvalid(m_up_arvalid),
      .m_up_arready(m_up_arready),
      .m_up_arid(m_up_arid),
      .m_up_araddr(m_up_araddr),
      .m_up_arlen(m_up_arlen),
      .m_up_arsize(m_up_arsize),
      .m_up_arburst(m_up_arburst),
      .m_up_aruser(m_up_aruser),
      .m_up_rvalid(m_up_rvalid),
      .m_up_rready(m_up_rready),
      .m_up_rid(m_up_rid),
      .m_up_rdata(m_up_rdata),
      .m_up_rresp(m_up_rresp),
      .m_up_rlast(m_up_rlast)
  );

  vgd_mem_port #(
      .WRITE_PATH(WRITE_PATH)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .ring_rd(ring_rd),
      .sgl_rd(sgl_mem_rd),
      .wrp_rd(wrp_mem_rd),
      .inb_wr(mem_client[0]),
      .cpl_wr(mem_client[1]),
      .m_mem_awvalid(mem_awvalid),
      .m_mem_awready(1'b1),
      .m_mem_awid(mem_awid),
      .m_mem_awaddr(mem_awaddr),
      .m_mem_awlen(mem_awlen),
      .m_mem_awsize(mem_awsize),
      .m_mem_awburst(mem_awburst),
      .m_mem_wvalid(mem_wvalid),
      .m_mem_wready(1'b1),
      .m_mem_wdata(mem_wdata),
      .m_mem_wstrb(mem_wstrb),
      .m_mem_wlast(mem_wlast),
      .m_mem_bvalid(1'b0),
      .m_mem_bready(mem_bready),
      .m_mem_bid('0),
      .m_mem_bresp('0),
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
