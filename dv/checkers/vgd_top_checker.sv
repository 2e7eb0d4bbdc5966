module vgd_top_checker
  import vgd_pkg::*;
#(
    // both builds are checked alike since the read-only build reads on m_up too
    /* verilator lint_off UNUSEDPARAM */
    parameter bit WRITE_PATH = 1'b0,
    /* verilator lint_on UNUSEDPARAM */
    // set for a build without the power manager, whose Q-channel stays in the run state
    parameter bit QCHANNEL_IDLE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // registers
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [LITE_ADDR_W-1:0] s_axil_awaddr,
    input logic [            2:0] s_axil_awprot,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [LITE_DATA_W-1:0] s_axil_wdata,
    input logic [            3:0] s_axil_wstrb,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [LITE_ADDR_W-1:0] s_axil_araddr,
    input logic [            2:0] s_axil_arprot,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [LITE_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,

    // inbound drive traffic
    input logic                s_axi_awvalid,
    input logic                s_axi_awready,
    input logic [  S_ID_W-1:0] s_axi_awid,
    input logic [  ADDR_W-1:0] s_axi_awaddr,
    input logic [   LEN_W-1:0] s_axi_awlen,
    input logic [  SIZE_W-1:0] s_axi_awsize,
    input logic [         1:0] s_axi_awburst,
    input logic [S_USER_W-1:0] s_axi_awuser,
    input logic                s_axi_wvalid,
    input logic                s_axi_wready,
    input logic [  DATA_W-1:0] s_axi_wdata,
    input logic [  STRB_W-1:0] s_axi_wstrb,
    input logic                s_axi_wlast,
    input logic                s_axi_bvalid,
    input logic                s_axi_bready,
    input logic [  S_ID_W-1:0] s_axi_bid,
    input logic [         1:0] s_axi_bresp,
    input logic                s_axi_arvalid,
    input logic                s_axi_arready,
    input logic [  S_ID_W-1:0] s_axi_arid,
    input logic [  ADDR_W-1:0] s_axi_araddr,
    input logic [   LEN_W-1:0] s_axi_arlen,
    input logic [  SIZE_W-1:0] s_axi_arsize,
    input logic [         1:0] s_axi_arburst,
    input logic [S_USER_W-1:0] s_axi_aruser,
    input logic                s_axi_rvalid,
    input logic                s_axi_rready,
    input logic [  S_ID_W-1:0] s_axi_rid,
    input logic [  DATA_W-1:0] s_axi_rdata,
    input logic [         1:0] s_axi_rresp,
    input logic                s_axi_rlast,

    // accelerator memory
    input logic              m_mem_awvalid,
    input logic              m_mem_awready,
    input logic [M_ID_W-1:0] m_mem_awid,
    input logic [ADDR_W-1:0] m_mem_awaddr,
    input logic [ LEN_W-1:0] m_mem_awlen,
    input logic [SIZE_W-1:0] m_mem_awsize,
    input logic [       1:0] m_mem_awburst,
    input logic              m_mem_wvalid,
    input logic              m_mem_wready,
    input logic [DATA_W-1:0] m_mem_wdata,
    input logic [STRB_W-1:0] m_mem_wstrb,
    input logic              m_mem_wlast,
    input logic              m_mem_bvalid,
    input logic              m_mem_bready,
    input logic [M_ID_W-1:0] m_mem_bid,
    input logic [       1:0] m_mem_bresp,
    input logic              m_mem_arvalid,
    input logic              m_mem_arready,
    input logic [M_ID_W-1:0] m_mem_arid,
    input logic [ADDR_W-1:0] m_mem_araddr,
    input logic [ LEN_W-1:0] m_mem_arlen,
    input logic [SIZE_W-1:0] m_mem_arsize,
    input logic [       1:0] m_mem_arburst,
    input logic              m_mem_rvalid,
    input logic              m_mem_rready,
    input logic [M_ID_W-1:0] m_mem_rid,
    input logic [DATA_W-1:0] m_mem_rdata,
    input logic [       1:0] m_mem_rresp,
    input logic              m_mem_rlast,

    // upstream
    input logic                 m_up_awvalid,
    input logic                 m_up_awready,
    input logic [   M_ID_W-1:0] m_up_awid,
    input logic [   ADDR_W-1:0] m_up_awaddr,
    input logic [    LEN_W-1:0] m_up_awlen,
    input logic [   SIZE_W-1:0] m_up_awsize,
    input logic [          1:0] m_up_awburst,
    input logic [UP_USER_W-1:0] m_up_awuser,
    input logic                 m_up_wvalid,
    input logic                 m_up_wready,
    input logic [   DATA_W-1:0] m_up_wdata,
    input logic [   STRB_W-1:0] m_up_wstrb,
    input logic                 m_up_wlast,
    input logic                 m_up_bvalid,
    input logic                 m_up_bready,
    input logic [   M_ID_W-1:0] m_up_bid,
    input logic [          1:0] m_up_bresp,
    input logic                 m_up_arvalid,
    input logic                 m_up_arready,
    input logic [   M_ID_W-1:0] m_up_arid,
    input logic [   ADDR_W-1:0] m_up_araddr,
    input logic [    LEN_W-1:0] m_up_arlen,
    input logic [   SIZE_W-1:0] m_up_arsize,
    input logic [          1:0] m_up_arburst,
    input logic [UP_USER_W-1:0] m_up_aruser,
    input logic                 m_up_rvalid,
    input logic                 m_up_rready,
    input logic [   M_ID_W-1:0] m_up_rid,
    input logic [   DATA_W-1:0] m_up_rdata,
    input logic [          1:0] m_up_rresp,
    input logic                 m_up_rlast,

    // translation requests and completions
    input logic                 ats_treq_valid,
    input logic                 ats_treq_ready,
    input logic [MISS_ID_W-1:0] ats_treq_id,
    input logic                 ats_treq_pasid_valid,
    input logic [  PASID_W-1:0] ats_treq_pasid,
    input logic [    VPN_W-1:0] ats_treq_vpn,
    input logic                 ats_treq_no_write,
    input logic                 ats_tcpl_valid,
    input logic                 ats_tcpl_ready,
    input logic [MISS_ID_W-1:0] ats_tcpl_id,
    input logic [          1:0] ats_tcpl_status,
    input logic [    VPN_W-1:0] ats_tcpl_ppn,
    input logic [          1:0] ats_tcpl_page_size,
    input logic                 ats_tcpl_read,
    input logic                 ats_tcpl_write,

    // invalidation requests and completions
    input logic                 ats_inv_valid,
    input logic                 ats_inv_ready,
    input logic [   ITAG_W-1:0] ats_inv_itag,
    input logic                 ats_inv_pasid_valid,
    input logic [  PASID_W-1:0] ats_inv_pasid,
    input logic                 ats_inv_global,
    input logic [    VPN_W-1:0] ats_inv_vpn,
    input logic [          5:0] ats_inv_size_log2,
    input logic                 ats_invcpl_valid,
    input logic                 ats_invcpl_ready,
    input logic [INV_SLOTS-1:0] ats_invcpl_itags,

    // page requests and group responses
    input logic               ats_prq_valid,
    input logic               ats_prq_ready,
    input logic [  PRG_W-1:0] ats_prq_prg_index,
    input logic [PASID_W-1:0] ats_prq_pasid,
    input logic [  VPN_W-1:0] ats_prq_vpn,
    input logic               ats_prq_read,
    input logic               ats_prq_write,
    input logic               ats_prq_last,
    input logic               ats_prgrsp_valid,
    input logic               ats_prgrsp_ready,
    input logic [  PRG_W-1:0] ats_prgrsp_prg_index,
    input logic [PASID_W-1:0] ats_prgrsp_pasid,
    input logic [        3:0] ats_prgrsp_code,

    // quiescence
    input logic qreqn,
    input logic qacceptn,
    input logic qdeny,
    input logic qactive,

    input logic [NUM_GROUPS-1:0] irq_group
);

  // reset edges: R0 is the first edge with rst_n sampled low, D0 the first one high again
  localparam int unsigned QUIET_FROM_EDGE = 4;
  localparam int unsigned RELEASE_EDGES = 3;

  int unsigned low_edges;
  int unsigned high_edges;
  logic reset_window;

  initial begin
    low_edges  = 0;
    high_edges = RELEASE_EDGES;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (high_edges != 0) low_edges <= 1;
      else if (low_edges < 1024) low_edges <= low_edges + 1;
      high_edges <= 0;
    end else if (high_edges < RELEASE_EDGES) begin
      high_edges <= high_edges + 1;
    end
  end

  // the cycles after R4 up to D2, rst_n high in the last three of them
  assign reset_window = low_edges > QUIET_FROM_EDGE && high_edges < RELEASE_EDGES;

  // every valid and ready output
  logic [29:0] handshake_outputs;

  assign handshake_outputs = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    m_mem_awvalid,
    m_mem_wvalid,
    m_mem_bready,
    m_mem_arvalid,
    m_mem_rready,
    m_up_awvalid,
    m_up_wvalid,
    m_up_bready,
    m_up_arvalid,
    m_up_rready,
    ats_treq_valid,
    ats_tcpl_ready,
    ats_inv_ready,
    ats_invcpl_valid,
    ats_prq_valid,
    ats_prgrsp_ready,
    4'b0000
  };

  reset_quiet_a :
  assert property (@(posedge clk) reset_window |-> handshake_outputs == '0)
  else $error("valid or ready output high in reset: %b", handshake_outputs);

  reset_irq_a :
  assert property (@(posedge clk) reset_window |-> irq_group == '0)
  else $error("irq_group %b in reset", irq_group);

  reset_qchannel_a :
  assert property (@(posedge clk) reset_window |-> qacceptn && qactive && !qdeny)
  else $error("Q-channel in reset: qacceptn %b qactive %b qdeny %b", qacceptn, qactive, qdeny);

  reset_released_c :
  cover property (@(posedge clk) reset_window && rst_n ##1 reset_window ##1 reset_window ##1 !reset_window);

  irq_known_a :
  assert property (@(posedge clk) !$isunknown(irq_group))
  else $error("irq_group unknown");

  // AXI4 ports
  vgd_axi_slave_checker #(
      .NAME("s_axi")
  ) u_s_axi (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axi_awvalid),
      .awready(s_axi_awready),
      .awid   (s_axi_awid),
      .awaddr (s_axi_awaddr),
      .awlen  (s_axi_awlen),
      .awsize (s_axi_awsize),
      .awburst(s_axi_awburst),
      .awuser (s_axi_awuser),
      .wvalid (s_axi_wvalid),
      .wready (s_axi_wready),
      .wdata  (s_axi_wdata),
      .wstrb  (s_axi_wstrb),
      .wlast  (s_axi_wlast),
      .bvalid (s_axi_bvalid),
      .bready (s_axi_bready),
      .bid    (s_axi_bid),
      .bresp  (s_axi_bresp),
      .arvalid(s_axi_arvalid),
      .arready(s_axi_arready),
      .arid   (s_axi_arid),
      .araddr (s_axi_araddr),
      .arlen  (s_axi_arlen),
      .arsize (s_axi_arsize),
      .arburst(s_axi_arburst),
      .aruser (s_axi_aruser),
      .rvalid (s_axi_rvalid),
      .rready (s_axi_rready),
      .rid    (s_axi_rid),
      .rdata  (s_axi_rdata),
      .rresp  (s_axi_rresp),
      .rlast  (s_axi_rlast)
  );

  vgd_axi_master_checker #(
      .USER_W  (1),
      .HAS_USER(1'b0),
      .NAME    ("m_mem")
  ) u_m_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .stopped(!qacceptn || reset_window),
      .awvalid(m_mem_awvalid),
      .awready(m_mem_awready),
      .awid   (m_mem_awid),
      .awaddr (m_mem_awaddr),
      .awlen  (m_mem_awlen),
      .awsize (m_mem_awsize),
      .awburst(m_mem_awburst),
      .awuser (1'b0),
      .wvalid (m_mem_wvalid),
      .wready (m_mem_wready),
      .wdata  (m_mem_wdata),
      .wstrb  (m_mem_wstrb),
      .wlast  (m_mem_wlast),
      .bvalid (m_mem_bvalid),
      .bready (m_mem_bready),
      .bid    (m_mem_bid),
      .bresp  (m_mem_bresp),
      .arvalid(m_mem_arvalid),
      .arready(m_mem_arready),
      .arid   (m_mem_arid),
      .araddr (m_mem_araddr),
      .arlen  (m_mem_arlen),
      .arsize (m_mem_arsize),
      .arburst(m_mem_arburst),
      .aruser (1'b0),
      .rvalid (m_mem_rvalid),
      .rready (m_mem_rready),
      .rid    (m_mem_rid),
      .rdata  (m_mem_rdata),
      .rresp  (m_mem_rresp),
      .rlast  (m_mem_rlast)
  );

  vgd_axi_master_checker #(
      .USER_W  (UP_USER_W),
      .HAS_USER(1'b1),
      .NAME    ("m_up")
  ) u_m_up (
      .clk    (clk),
      .rst_n  (rst_n),
      .stopped(!qacceptn || reset_window),
      .awvalid(m_up_awvalid),
      .awready(m_up_awready),
      .awid   (m_up_awid),
      .awaddr (m_up_awaddr),
      .awlen  (m_up_awlen),
      .awsize (m_up_awsize),
      .awburst(m_up_awburst),
      .awuser (m_up_awuser),
      .wvalid (m_up_wvalid),
      .wready (m_up_wready),
      .wdata  (m_up_wdata),
      .wstrb  (m_up_wstrb),
      .wlast  (m_up_wlast),
      .bvalid (m_up_bvalid),
      .bready (m_up_bready),
      .bid    (m_up_bid),
      .bresp  (m_up_bresp),
      .arvalid(m_up_arvalid),
      .arready(m_up_arready),
      .arid   (m_up_arid),
      .araddr (m_up_araddr),
      .arlen  (m_up_arlen),
      .arsize (m_up_arsize),
      .arburst(m_up_arburst),
      .aruser (m_up_aruser),
      .rvalid (m_up_rvalid),
      .rready (m_up_rready),
      .rid    (m_up_rid),
      .rdata  (m_up_rdata),
      .rresp  (m_up_rresp),
      .rlast  (m_up_rlast)
  );

  // upstream reads (segment reads in both builds, source reads in the read-write build) are translated
  up_read_user_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_up_arvalid |-> m_up_aruser == AT_TRANSLATED)
  else $error("m_up read with ARUSER %0d", m_up_aruser);

  // AXI4-Lite
  vgd_handshake_checker #(
      .WIDTH(LITE_ADDR_W + 3),
      .NAME ("s_axil AW")
  ) u_lite_aw (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_awvalid),
      .ready  (s_axil_awready),
      .payload({s_axil_awaddr, s_axil_awprot})
  );

  vgd_handshake_checker #(
      .WIDTH(LITE_DATA_W + 4),
      .NAME ("s_axil W")
  ) u_lite_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_wvalid),
      .ready  (s_axil_wready),
      .payload({s_axil_wdata, s_axil_wstrb})
  );

  vgd_handshake_checker #(
      .WIDTH(2),
      .NAME ("s_axil B")
  ) u_lite_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_bvalid),
      .ready  (s_axil_bready),
      .payload(s_axil_bresp)
  );

  vgd_handshake_checker #(
      .WIDTH(LITE_ADDR_W + 3),
      .NAME ("s_axil AR")
  ) u_lite_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_arvalid),
      .ready  (s_axil_arready),
      .payload({s_axil_araddr, s_axil_arprot})
  );

  vgd_handshake_checker #(
      .WIDTH(LITE_DATA_W + 2),
      .NAME ("s_axil R")
  ) u_lite_r (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (s_axil_rvalid),
      .ready  (s_axil_rready),
      .payload({s_axil_rdata, s_axil_rresp})
  );

  logic [31:0] lite_aw_total;
  logic [31:0] lite_w_total;
  logic [31:0] lite_b_total;
  logic [31:0] lite_ar_total;
  logic [31:0] lite_r_total;
  logic [LITE_ADDR_W-1:0] lite_write_address;
  logic [PRG_W:0] lite_write_data;
  logic [31:0] lite_write_word;
  logic [PRG_W:0] prg_credits;
  logic [31:0] prg_timeout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lite_aw_total <= '0;
      lite_w_total <= '0;
      lite_b_total <= '0;
      lite_ar_total <= '0;
      lite_r_total <= '0;
      lite_write_address <= '0;
      lite_write_data <= '0;
      lite_write_word <= '0;
      prg_credits <= PRG_CREDITS_RESET;
      prg_timeout <= PRG_TIMEOUT_RESET;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        lite_aw_total <= lite_aw_total + 32'd1;
        lite_write_address <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        lite_w_total <= lite_w_total + 32'd1;
        lite_write_data <= s_axil_wdata[PRG_W:0];
        lite_write_word <= s_axil_wdata;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        lite_b_total <= lite_b_total + 32'd1;
        if (s_axil_bresp == RESP_OKAY && lite_write_address == REG_PRG_CREDITS)
          prg_credits <= lite_write_data;
        if (s_axil_bresp == RESP_OKAY && lite_write_address == REG_PRG_TIMEOUT)
          prg_timeout <= lite_write_word;
      end
      if (s_axil_arvalid && s_axil_arready) lite_ar_total <= lite_ar_total + 32'd1;
      if (s_axil_rvalid && s_axil_rready) lite_r_total <= lite_r_total + 32'd1;
    end
  end

  lite_b_after_aw_w_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> lite_b_total < lite_aw_total && lite_b_total < lite_w_total)
  else $error("s_axil: B before both AW and W");

  lite_r_after_ar_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> lite_r_total < lite_ar_total)
  else $error("s_axil: R with no read outstanding");

  lite_first_cycle_c :
  cover property (@(posedge clk) reset_window ##1 !reset_window && s_axil_awvalid && s_axil_awready);

  // translation requests and completions
  vgd_handshake_checker #(
      .WIDTH(MISS_ID_W + 1 + PASID_W + VPN_W + 1),
      .NAME ("ats_treq")
  ) u_treq (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ats_treq_valid),
      .ready  (ats_treq_ready),
      .payload({ats_treq_id, ats_treq_pasid_valid, ats_treq_pasid, ats_treq_vpn, ats_treq_no_write})
  );

  vgd_handshake_checker #(
      .WIDTH(MISS_ID_W + 2 + VPN_W + 2 + 2),
      .NAME ("ats_tcpl")
  ) u_tcpl (
      .clk(clk),
      .rst_n(rst_n),
      .valid(ats_tcpl_valid),
      .ready(ats_tcpl_ready),
      .payload({
        ats_tcpl_id, ats_tcpl_status, ats_tcpl_ppn, ats_tcpl_page_size, ats_tcpl_read, ats_tcpl_write
      })
  );

  logic [MISS_ENTRIES-1:0] treq_open;
  logic treq_fire;
  logic tcpl_fire;

  assign treq_fire = ats_treq_valid && ats_treq_ready;
  assign tcpl_fire = ats_tcpl_valid && ats_tcpl_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      treq_open <= '0;
    end else begin
      for (int unsigned id = 0; id < MISS_ENTRIES; id++) begin
        if (treq_fire && ats_treq_id == MISS_ID_W'(id)) treq_open[id] <= 1'b1;
        else if (tcpl_fire && ats_tcpl_id == MISS_ID_W'(id)) treq_open[id] <= 1'b0;
      end
    end
  end

  treq_pasid_a :
  assert property (@(posedge clk) disable iff (!rst_n) ats_treq_valid |-> ats_treq_pasid_valid)
  else $error("ats_treq without a PASID");

  treq_id_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) treq_fire |-> !treq_open[ats_treq_id])
  else $error("ats_treq id %0d reused while outstanding", ats_treq_id);

  tcpl_ready_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) |treq_open && qacceptn |-> ats_tcpl_ready)
  else $error("ats_tcpl_ready low with translation requests %h open", treq_open);

  env_tcpl_status_a :
  assert property (@(posedge clk) disable iff (!rst_n) ats_tcpl_valid |-> ats_tcpl_status != 2'd3 && ats_tcpl_page_size != 2'd3)
  else $error("ats_tcpl with reserved status or page size");

  tcpl_backpressure_c :
  cover property (@(posedge clk) disable iff (!rst_n) ats_tcpl_valid && !ats_tcpl_ready);

  treq_full_c :
  cover property (@(posedge clk) disable iff (!rst_n) &treq_open);

  // invalidations
  vgd_handshake_checker #(
      .WIDTH(ITAG_W + 1 + PASID_W + 1 + VPN_W + 6),
      .NAME ("ats_inv")
  ) u_inv (
      .clk(clk),
      .rst_n(rst_n),
      .valid(ats_inv_valid),
      .ready(ats_inv_ready),
      .payload({
        ats_inv_itag, ats_inv_pasid_valid, ats_inv_pasid, ats_inv_global, ats_inv_vpn, ats_inv_size_log2
      })
  );

  vgd_handshake_checker #(
      .WIDTH(INV_SLOTS),
      .NAME ("ats_invcpl")
  ) u_invcpl (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ats_invcpl_valid),
      .ready  (ats_invcpl_ready),
      .payload(ats_invcpl_itags)
  );

  logic [INV_SLOTS-1:0] inv_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inv_open <= '0;
    end else begin
      for (int unsigned itag = 0; itag < INV_SLOTS; itag++) begin
        if (ats_inv_valid && ats_inv_ready && ats_inv_itag == ITAG_W'(itag)) inv_open[itag] <= 1'b1;
        else if (ats_invcpl_valid && ats_invcpl_ready && ats_invcpl_itags[itag]) inv_open[itag] <= 1'b0;
      end
    end
  end

  invcpl_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ats_invcpl_valid |-> ats_invcpl_itags != '0 && (ats_invcpl_itags & ~inv_open) == '0)
  else $error("ats_invcpl itags %h, open %h", ats_invcpl_itags, inv_open);

  env_inv_itag_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) ats_inv_valid && ats_inv_ready |-> !inv_open[ats_inv_itag])
  else $error("ats_inv itag %0d reused while in flight", ats_inv_itag);

  // page requests and group credits
  vgd_handshake_checker #(
      .WIDTH(PRG_W + PASID_W + VPN_W + 3),
      .NAME ("ats_prq")
  ) u_prq (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ats_prq_valid),
      .ready  (ats_prq_ready),
      .payload({ats_prq_prg_index, ats_prq_pasid, ats_prq_vpn, ats_prq_read, ats_prq_write, ats_prq_last})
  );

  vgd_handshake_checker #(
      .WIDTH(PRG_W + PASID_W + 4),
      .NAME ("ats_prgrsp")
  ) u_prgrsp (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ats_prgrsp_valid),
      .ready  (ats_prgrsp_ready),
      .payload({ats_prgrsp_prg_index, ats_prgrsp_pasid, ats_prgrsp_code})
  );

  // groups by slot. A group with no response gives its credit back at the
  // earliest cycle PRG_TIMEOUT allows, so that a slot reused too early fails.
  localparam int PRG_SLOTS = 32;
  logic [PRG_SLOTS-1:0] prg_open;
  logic [PRG_SLOTS-1:0] prg_expired;
  logic [PRG_W-1:0] prg_index[PRG_SLOTS];
  logic [31:0] prg_sent[PRG_SLOTS];
  logic [31:0] prg_clock;
  logic [PRG_W:0] prg_open_count;
  logic [4:0] prq_slot;
  logic [4:0] prgrsp_slot;
  logic prq_fire;
  logic prgrsp_fire;
  logic prq_new_group;
  logic prgrsp_closes;

  assign prq_slot = ats_prq_prg_index[4:0];
  assign prgrsp_slot = ats_prgrsp_prg_index[4:0];
  assign prq_fire = ats_prq_valid && ats_prq_ready;
  assign prgrsp_fire = ats_prgrsp_valid && ats_prgrsp_ready;
  assign prq_new_group = prq_fire && !(prg_open[prq_slot] && prg_index[prq_slot] == ats_prq_prg_index);
  assign prgrsp_closes = prgrsp_fire && prg_open[prgrsp_slot] && prg_index[prgrsp_slot] == ats_prgrsp_prg_index;

  always_comb begin
    for (int slot = 0; slot < PRG_SLOTS; slot++)
      prg_expired[slot] = prg_open[slot] && prg_timeout != '0 && prg_clock - prg_sent[slot] >= prg_timeout;
    prg_open_count = (PRG_W + 1)'($countones(prg_open & ~prg_expired));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prg_open <= '0;
      prg_clock <= '0;
    end else begin
      prg_clock <= prg_clock + 32'd1;
      prg_open <= prg_open & ~prg_expired;
      if (prgrsp_closes) prg_open[prgrsp_slot] <= 1'b0;
      if (prq_new_group) begin
        prg_open[prq_slot] <= 1'b1;
        prg_index[prq_slot] <= ats_prq_prg_index;
        prg_sent[prq_slot] <= prg_clock;
      end
    end
  end

  // a group fails after the drive wrote while it was open
  logic written_while_open;

  always_ff @(posedge clk) begin
    if (!rst_n || prg_open_count == '0) written_while_open <= 1'b0;
    else if (s_axi_wvalid && s_axi_wready) written_while_open <= 1'b1;
  end

  prq_failure_mid_command_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      prgrsp_closes && ats_prgrsp_code != PRG_SUCCESS && written_while_open);

  prg_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n) prq_new_group |-> prg_open_count < prg_credits)
  else
    $error(
        "page-request group %0d opened with %0d open and %0d credits",
        ats_prq_prg_index,
        prg_open_count,
        prg_credits
    );

  // release without the power manager: the Q-channel stays in the run state
  if (QCHANNEL_IDLE) begin : g_qchannel_idle
    qreq_seen_c :
    cover property (@(posedge clk) disable iff (!rst_n) !qreqn);

    qchannel_run_a :
    assert property (@(posedge clk) disable iff (!rst_n) qacceptn && !qdeny && qactive)
    else $error("Q-channel left the run state: qacceptn %b qdeny %b qactive %b", qacceptn, qdeny, qactive);
  end

  // coalesced doorbells: one write per address outstanding
  localparam int DOORBELL_SLOTS = 32;
  logic [DOORBELL_SLOTS-1:0] doorbell_open;
  logic [ADDR_W-1:0] doorbell_address[DOORBELL_SLOTS];
  logic [M_ID_W-1:0] doorbell_id[DOORBELL_SLOTS];
  logic [31:0] doorbell_age[DOORBELL_SLOTS];
  logic [31:0] doorbell_clock;
  logic doorbell_fire;
  logic doorbell_duplicate;
  logic doorbell_full;
  int doorbell_free;
  int doorbell_oldest;

  assign doorbell_fire = m_up_awvalid && m_up_awready && m_up_awuser == AT_UNTRANSLATED;

  always_comb begin
    doorbell_duplicate = 1'b0;
    doorbell_free = -1;
    doorbell_oldest = -1;
    for (int slot = 0; slot < DOORBELL_SLOTS; slot++) begin
      if (doorbell_open[slot] && doorbell_address[slot] == m_up_awaddr) doorbell_duplicate = 1'b1;
      if (!doorbell_open[slot] && doorbell_free < 0) doorbell_free = slot;
      if (doorbell_open[slot] && doorbell_id[slot] == m_up_bid &&
          (doorbell_oldest < 0 || doorbell_age[slot] < doorbell_age[doorbell_oldest]))
        doorbell_oldest = slot;
    end
    doorbell_full = doorbell_free < 0;
  end

  // a B retires the oldest doorbell of its ID; a data write of the same ID
  // before it would be retired first, which only makes the check looser
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      doorbell_open  <= '0;
      doorbell_clock <= '0;
    end else begin
      doorbell_clock <= doorbell_clock + 32'd1;
      if (m_up_bvalid && m_up_bready && doorbell_oldest >= 0) doorbell_open[doorbell_oldest] <= 1'b0;
      if (doorbell_fire && !doorbell_full) begin
        doorbell_open[doorbell_free] <= 1'b1;
        doorbell_address[doorbell_free] <= m_up_awaddr;
        doorbell_id[doorbell_free] <= m_up_awid;
        doorbell_age[doorbell_free] <= doorbell_clock;
      end
    end
  end

  doorbell_single_a :
  assert property (@(posedge clk) disable iff (!rst_n) doorbell_fire |-> !doorbell_duplicate)
  else $error("second doorbell write to %h while one is outstanding", m_up_awaddr);

  doorbell_slots_a :
  assert property (@(posedge clk) disable iff (!rst_n) doorbell_fire |-> !doorbell_full)
  else $error("more than %0d doorbell writes outstanding, beyond the checker's table", DOORBELL_SLOTS);

  irq_rise_c :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(|irq_group));

endmodule
