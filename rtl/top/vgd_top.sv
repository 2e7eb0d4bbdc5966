module vgd_top
  import vgd_pkg::*;
#(
    parameter bit WRITE_PATH = 1'b0
) (
    input  logic                   clk,
    input  logic                   rst_n,

    // registers
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [LITE_ADDR_W-1:0] s_axil_awaddr,
    input  logic [2:0]             s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [LITE_DATA_W-1:0] s_axil_wdata,
    input  logic [3:0]             s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [1:0]             s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [LITE_ADDR_W-1:0] s_axil_araddr,
    input  logic [2:0]             s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [LITE_DATA_W-1:0] s_axil_rdata,
    output logic [1:0]             s_axil_rresp,

    // inbound drive traffic
    input  logic                   s_axi_awvalid,
    output logic                   s_axi_awready,
    input  logic [S_ID_W-1:0]      s_axi_awid,
    input  logic [ADDR_W-1:0]      s_axi_awaddr,
    input  logic [LEN_W-1:0]       s_axi_awlen,
    input  logic [SIZE_W-1:0]      s_axi_awsize,
    input  logic [1:0]             s_axi_awburst,
    input  logic [S_USER_W-1:0]    s_axi_awuser,
    input  logic                   s_axi_wvalid,
    output logic                   s_axi_wready,
    input  logic [DATA_W-1:0]      s_axi_wdata,
    input  logic [STRB_W-1:0]      s_axi_wstrb,
    input  logic                   s_axi_wlast,
    output logic                   s_axi_bvalid,
    input  logic                   s_axi_bready,
    output logic [S_ID_W-1:0]      s_axi_bid,
    output logic [1:0]             s_axi_bresp,
    input  logic                   s_axi_arvalid,
    output logic                   s_axi_arready,
    input  logic [S_ID_W-1:0]      s_axi_arid,
    input  logic [ADDR_W-1:0]      s_axi_araddr,
    input  logic [LEN_W-1:0]       s_axi_arlen,
    input  logic [SIZE_W-1:0]      s_axi_arsize,
    input  logic [1:0]             s_axi_arburst,
    input  logic [S_USER_W-1:0]    s_axi_aruser,
    output logic                   s_axi_rvalid,
    input  logic                   s_axi_rready,
    output logic [S_ID_W-1:0]      s_axi_rid,
    output logic [DATA_W-1:0]      s_axi_rdata,
    output logic [1:0]             s_axi_rresp,
    output logic                   s_axi_rlast,

    // accelerator memory
    output logic                   m_mem_awvalid,
    input  logic                   m_mem_awready,
    output logic [M_ID_W-1:0]      m_mem_awid,
    output logic [ADDR_W-1:0]      m_mem_awaddr,
    output logic [LEN_W-1:0]       m_mem_awlen,
    output logic [SIZE_W-1:0]      m_mem_awsize,
    output logic [1:0]             m_mem_awburst,
    output logic                   m_mem_wvalid,
    input  logic                   m_mem_wready,
    output logic [DATA_W-1:0]      m_mem_wdata,
    output logic [STRB_W-1:0]      m_mem_wstrb,
    output logic                   m_mem_wlast,
    input  logic                   m_mem_bvalid,
    output logic                   m_mem_bready,
    input  logic [M_ID_W-1:0]      m_mem_bid,
    input  logic [1:0]             m_mem_bresp,
    output logic                   m_mem_arvalid,
    input  logic                   m_mem_arready,
    output logic [M_ID_W-1:0]      m_mem_arid,
    output logic [ADDR_W-1:0]      m_mem_araddr,
    output logic [LEN_W-1:0]       m_mem_arlen,
    output logic [SIZE_W-1:0]      m_mem_arsize,
    output logic [1:0]             m_mem_arburst,
    input  logic                   m_mem_rvalid,
    output logic                   m_mem_rready,
    input  logic [M_ID_W-1:0]      m_mem_rid,
    input  logic [DATA_W-1:0]      m_mem_rdata,
    input  logic [1:0]             m_mem_rresp,
    input  logic                   m_mem_rlast,

    // upstream
    output logic                   m_up_awvalid,
    input  logic                   m_up_awready,
    output logic [M_ID_W-1:0]      m_up_awid,
    output logic [ADDR_W-1:0]      m_up_awaddr,
    output logic [LEN_W-1:0]       m_up_awlen,
    output logic [SIZE_W-1:0]      m_up_awsize,
    output logic [1:0]             m_up_awburst,
    output logic [UP_USER_W-1:0]   m_up_awuser,
    output logic                   m_up_wvalid,
    input  logic                   m_up_wready,
    output logic [DATA_W-1:0]      m_up_wdata,
    output logic [STRB_W-1:0]      m_up_wstrb,
    output logic                   m_up_wlast,
    input  logic                   m_up_bvalid,
    output logic                   m_up_bready,
    input  logic [M_ID_W-1:0]      m_up_bid,
    input  logic [1:0]             m_up_bresp,
    output logic                   m_up_arvalid,
    input  logic                   m_up_arready,
    output logic [M_ID_W-1:0]      m_up_arid,
    output logic [ADDR_W-1:0]      m_up_araddr,
    output logic [LEN_W-1:0]       m_up_arlen,
    output logic [SIZE_W-1:0]      m_up_arsize,
    output logic [1:0]             m_up_arburst,
    output logic [UP_USER_W-1:0]   m_up_aruser,
    input  logic                   m_up_rvalid,
    output logic                   m_up_rready,
    input  logic [M_ID_W-1:0]      m_up_rid,
    input  logic [DATA_W-1:0]      m_up_rdata,
    input  logic [1:0]             m_up_rresp,
    input  logic                   m_up_rlast,

    // translation requests and completions
    output logic                   ats_treq_valid,
    input  logic                   ats_treq_ready,
    output logic [MISS_ID_W-1:0]   ats_treq_id,
    output logic                   ats_treq_pasid_valid,
    output logic [PASID_W-1:0]     ats_treq_pasid,
    output logic [VPN_W-1:0]       ats_treq_vpn,
    output logic                   ats_treq_no_write,
    input  logic                   ats_tcpl_valid,
    output logic                   ats_tcpl_ready,
    input  logic [MISS_ID_W-1:0]   ats_tcpl_id,
    input  logic [1:0]             ats_tcpl_status,
    input  logic [VPN_W-1:0]       ats_tcpl_ppn,
    input  logic [1:0]             ats_tcpl_page_size,
    input  logic                   ats_tcpl_read,
    input  logic                   ats_tcpl_write,

    // invalidation requests and completions
    input  logic                   ats_inv_valid,
    output logic                   ats_inv_ready,
    input  logic [ITAG_W-1:0]      ats_inv_itag,
    input  logic                   ats_inv_pasid_valid,
    input  logic [PASID_W-1:0]     ats_inv_pasid,
    input  logic                   ats_inv_global,
    input  logic [VPN_W-1:0]       ats_inv_vpn,
    input  logic [5:0]             ats_inv_size_log2,
    output logic                   ats_invcpl_valid,
    input  logic                   ats_invcpl_ready,
    output logic [INV_SLOTS-1:0]   ats_invcpl_itags,

    // page requests and group responses
    output logic                   ats_prq_valid,
    input  logic                   ats_prq_ready,
    output logic [PRG_W-1:0]       ats_prq_prg_index,
    output logic [PASID_W-1:0]     ats_prq_pasid,
    output logic [VPN_W-1:0]       ats_prq_vpn,
    output logic                   ats_prq_read,
    output logic                   ats_prq_write,
    output logic                   ats_prq_last,
    input  logic                   ats_prgrsp_valid,
    output logic                   ats_prgrsp_ready,
    input  logic [PRG_W-1:0]       ats_prgrsp_prg_index,
    input  logic [PASID_W-1:0]     ats_prgrsp_pasid,
    input  logic [3:0]             ats_prgrsp_code,

    // quiescence
    input  logic                   qreqn,
    output logic                   qacceptn,
    output logic                   qdeny,
    output logic                   qactive,

    output logic [NUM_GROUPS-1:0]  irq_group
);
  // unit clocks
  logic clk_regs;
  logic clk_ring;
  logic clk_split;
  logic clk_atc;
  logic clk_ats;
  logic clk_rcv;
  logic clk_sub;
  logic clk_inb;
  logic clk_cpl;
  logic clk_port;
  logic clk_sgl;

  // reset, taken in once here and again at each unit's boundary
  logic block_rst_n;

  vgd_reset_reg u_reset (
      .clk(clk),
      .rst_in_n(rst_n),
      .rst_out_n(block_rst_n),
      /* verilator lint_off PINCONNECTEMPTY */
      .running()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // channels
  vgd_cfg_if cfg ();
  vgd_ring_ctrl_if ring_ctrl ();
  vgd_stats_if stats ();
  vgd_tag_if tag_write ();
  vgd_xlate_if pre_xlate ();
  vgd_xlate_if record_xlate ();
  vgd_xlate_if walk_xlate ();
  vgd_sgl_if sgl_walk ();
  vgd_utlb_if utlb ();
  vgd_inv_if inv ();
  vgd_stream_if #(.T(page_req_t)) page_req ();
  vgd_stream_if #(.T(page_rsp_t)) page_rsp ();
  vgd_stream_if #(.T(page_req_t)) record_page_req ();
  vgd_stream_if #(.T(page_rsp_t)) record_page_rsp ();
  vgd_stream_if #(.T(replay_t)) replay ();
  vgd_stream_if #(.T(replay_end_t)) replay_end ();
  vgd_stream_if #(.T(recovery_event_t)) recovery ();
  vgd_stream_if #(.T(logic [TAG_W-1:0])) cqe_seen ();
  vgd_stream_if #(.T(admin_cqe_t)) abort_cqe ();
  vgd_stream_if #(.T(cid_t)) abort_mark ();
  vgd_stream_if #(.T(admin_sqe_t)) mailbox_sqe ();
  vgd_contain_if contain ();
  vgd_stream_if #(.T(request_t)) request ();
  vgd_stream_if #(.T(request_open_t)) open ();
  vgd_stream_if #(.T(rid_release_t)) release_rid ();
  vgd_stream_if #(.T(ring_halt_t)) halt ();
  vgd_stream_if #(.T(cut_t)) cut ();
  vgd_stream_if #(.T(logic [TAG_W-1:0])) tag_free ();
  vgd_stream_if #(.T(logic [DRIVE_W-1:0])) sq_reserve ();
  vgd_stream_if #(.T(command_t)) command ();
  vgd_stream_if #(.T(sq_head_t)) sq_head ();
  vgd_stream_if #(.T(admin_sqe_t)) admin_sqe ();
  vgd_stream_if #(.T(admin_cqe_t)) admin_cqe ();
  vgd_stream_if #(.T(logic [RING_W-1:0])) irq ();
  vgd_stream_if #(.T(logic [SLOT_W-1:0])) unpin_split ();
  vgd_stream_if #(.T(logic [SLOT_W-1:0])) unpin_cpl ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_mem ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_up ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_record ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_walk_mem ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_walk_up ();
  vgd_axi_rd_if sgl_mem_rd ();
  vgd_axi_rd_if #(.USER_W(UP_USER_W)) sgl_up_rd ();
  vgd_stream_if #(.T(logic [TAG_W-1:0])) fence_arm ();
  vgd_stream_if #(.T(fence_done_t)) fence_done ();
  vgd_stream_if #(.T(cqe_write_t)) cqe ();
  vgd_stream_if #(.T(aperture_read_t)) aperture_read ();
  vgd_stream_if #(.T(aperture_beat_t)) aperture_rdata ();
  vgd_axi_rd_if ring_rd ();
  vgd_axi_wr_if inb_mem_wr ();
  vgd_axi_wr_if cpl_mem_wr ();
  vgd_axi_wr_if #(.USER_W(UP_USER_W)) inb_up_wr ();
  vgd_axi_wr_if #(.USER_W(UP_USER_W)) cpl_up_wr ();
  vgd_axi_wr_if #(.USER_W(UP_USER_W)) sub_up_wr ();
  vgd_stream_if #(.T(wrp_read_t)) wrp_read ();
  vgd_stream_if #(.T(wrp_beat_t)) wrp_rdata ();
  vgd_stream_if #(.T(cid_t)) read_mark ();
  vgd_read_xlate_if read_xlate ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_read_mem ();
  vgd_stream_if #(.T(logic [EPOCH_W-1:0])) release_read_up ();
  vgd_axi_rd_if wrp_mem_rd ();
  vgd_axi_rd_if #(.USER_W(UP_USER_W)) wrp_up_rd ();

  ats_treq_t ats_treq;
  ats_tcpl_t ats_tcpl;
  ats_inv_t ats_inv;
  ats_prq_t ats_prq;
  ats_prgrsp_t ats_prgrsp;

  // translation agent fields
  assign ats_treq_id = ats_treq.id;
  assign ats_treq_pasid_valid = ats_treq.pasid_valid;
  assign ats_treq_pasid = ats_treq.pasid;
  assign ats_treq_vpn = ats_treq.vpn;
  assign ats_treq_no_write = ats_treq.no_write;
  assign ats_tcpl.id = ats_tcpl_id;
  assign ats_tcpl.status = tcpl_status_e'(ats_tcpl_status);
  assign ats_tcpl.ppn = ats_tcpl_ppn;
  assign ats_tcpl.page_size = page_size_e'(ats_tcpl_page_size);
  assign ats_tcpl.read = ats_tcpl_read;
  assign ats_tcpl.write = ats_tcpl_write;
  assign ats_inv.itag = ats_inv_itag;
  assign ats_inv.pasid_valid = ats_inv_pasid_valid;
  assign ats_inv.pasid = ats_inv_pasid;
  assign ats_inv.global_inv = ats_inv_global;
  assign ats_inv.vpn = ats_inv_vpn;
  assign ats_inv.size_log2 = ats_inv_size_log2;
  assign ats_prq_prg_index = ats_prq.prg_index;
  assign ats_prq_pasid = ats_prq.pasid;
  assign ats_prq_vpn = ats_prq.vpn;
  assign ats_prq_read = ats_prq.read;
  assign ats_prq_write = ats_prq.write;
  assign ats_prq_last = ats_prq.last;
  assign ats_prgrsp.prg_index = ats_prgrsp_prg_index;
  assign ats_prgrsp.pasid = ats_prgrsp_pasid;
  assign ats_prgrsp.code = ats_prgrsp_code;

  // power manager, on the ungated clock
  localparam int unsigned UNITS = WRITE_PATH ? 12 : 11;

  logic [UNITS-1:0] unit_enable;
  /* verilator lint_off UNUSEDSIGNAL */
  // observed by bound checkers
  logic stopped;
  /* verilator lint_on UNUSEDSIGNAL */
  logic idle_regs;
  logic idle_ring;
  logic idle_split;
  logic idle_atc;
  logic idle_ats;
  logic idle_sub;
  logic idle_inb;
  logic idle_cpl;
  logic idle_mem_port;
  logic idle_up_port;
  logic idle_rcv;
  logic idle_sgl;
  logic idle_wrp;
  logic atc_flush;
  logic atc_flush_done;
  logic unit_s_axil_awready;
  logic unit_s_axil_wready;
  logic unit_s_axil_arready;
  logic unit_s_axi_awready;
  logic unit_s_axi_wready;
  logic unit_s_axi_arready;
  logic unit_ats_tcpl_ready;
  logic unit_ats_inv_ready;
  logic unit_ats_prgrsp_ready;
  logic unit_m_mem_bready;
  logic unit_m_mem_rready;
  logic unit_m_up_bready;
  logic unit_m_up_rready;

  // the write path's bit is read in the read-write build only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [11:0] idle_all;
  /* verilator lint_on UNUSEDSIGNAL */

  assign idle_all = {
    idle_wrp,
    idle_sgl,
    idle_rcv,
    idle_mem_port,
    idle_cpl,
    idle_inb,
    idle_sub,
    idle_ats,
    idle_atc,
    idle_split,
    idle_ring,
    idle_regs
  };

  vgd_pwr #(
      .WRITE_PATH(WRITE_PATH)
  ) u_pwr (
      .clk(clk),
      .rst_n(block_rst_n),
      .flush_on_quiesce(cfg.flush_on_quiesce),
      .hysteresis(cfg.hysteresis),
      .unit_idle(idle_all[UNITS-1:0]),
      .up_port_idle(idle_up_port),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_arvalid(s_axi_arvalid),
      .ats_inv_valid(ats_inv_valid),
      .ats_tcpl_valid(ats_tcpl_valid),
      .ats_prgrsp_valid(ats_prgrsp_valid),
      .qreqn(qreqn),
      .qacceptn(qacceptn),
      .qdeny(qdeny),
      .qactive(qactive),
      .unit_enable(unit_enable),
      .stopped(stopped),
      .atc_flush(atc_flush),
      .atc_flush_done(atc_flush_done),
      .unit_s_axil_awready(unit_s_axil_awready),
      .unit_s_axil_wready(unit_s_axil_wready),
      .unit_s_axil_arready(unit_s_axil_arready),
      .unit_s_axi_awready(unit_s_axi_awready),
      .unit_s_axi_wready(unit_s_axi_wready),
      .unit_s_axi_arready(unit_s_axi_arready),
      .unit_ats_tcpl_ready(unit_ats_tcpl_ready),
      .unit_ats_inv_ready(unit_ats_inv_ready),
      .unit_ats_prgrsp_ready(unit_ats_prgrsp_ready),
      .unit_m_mem_bready(unit_m_mem_bready),
      .unit_m_mem_rready(unit_m_mem_rready),
      .unit_m_up_bready(unit_m_up_bready),
      .unit_m_up_rready(unit_m_up_rready),
      .s_axil_awready(s_axil_awready),
      .s_axil_wready(s_axil_wready),
      .s_axil_arready(s_axil_arready),
      .s_axi_awready(s_axi_awready),
      .s_axi_wready(s_axi_wready),
      .s_axi_arready(s_axi_arready),
      .ats_tcpl_ready(ats_tcpl_ready),
      .ats_inv_ready(ats_inv_ready),
      .ats_prgrsp_ready(ats_prgrsp_ready),
      .m_mem_bready(m_mem_bready),
      .m_mem_rready(m_mem_rready),
      .m_up_bready(m_up_bready),
      .m_up_rready(m_up_rready)
  );

  // clock gates
  vgd_clock_gate u_gate_regs (
      .clk_in(clk),
      .enable(unit_enable[0]),
      .test_enable(1'b0),
      .clk_out(clk_regs)
  );

  vgd_clock_gate u_gate_ring (
      .clk_in(clk),
      .enable(unit_enable[1]),
      .test_enable(1'b0),
      .clk_out(clk_ring)
  );

  vgd_clock_gate u_gate_split (
      .clk_in(clk),
      .enable(unit_enable[2]),
      .test_enable(1'b0),
      .clk_out(clk_split)
  );

  vgd_clock_gate u_gate_atc (
      .clk_in(clk),
      .enable(unit_enable[3]),
      .test_enable(1'b0),
      .clk_out(clk_atc)
  );

  vgd_clock_gate u_gate_ats (
      .clk_in(clk),
      .enable(unit_enable[4]),
      .test_enable(1'b0),
      .clk_out(clk_ats)
  );

  vgd_clock_gate u_gate_rcv (
      .clk_in(clk),
      .enable(unit_enable[9]),
      .test_enable(1'b0),
      .clk_out(clk_rcv)
  );

  vgd_clock_gate u_gate_sub (
      .clk_in(clk),
      .enable(unit_enable[5]),
      .test_enable(1'b0),
      .clk_out(clk_sub)
  );

  vgd_clock_gate u_gate_inb (
      .clk_in(clk),
      .enable(unit_enable[6]),
      .test_enable(1'b0),
      .clk_out(clk_inb)
  );

  vgd_clock_gate u_gate_cpl (
      .clk_in(clk),
      .enable(unit_enable[7]),
      .test_enable(1'b0),
      .clk_out(clk_cpl)
  );

  vgd_clock_gate u_gate_port (
      .clk_in(clk),
      .enable(unit_enable[8]),
      .test_enable(1'b0),
      .clk_out(clk_port)
  );

  vgd_clock_gate u_gate_sgl (
      .clk_in(clk),
      .enable(unit_enable[10]),
      .test_enable(1'b0),
      .clk_out(clk_sgl)
  );

  // units
  vgd_regs #(
      .WRITE_PATH(WRITE_PATH)
  ) u_regs (
      .clk(clk_regs),
      .rst_n(block_rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(unit_s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(unit_s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(unit_s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .cfg(cfg),
      .ring_ctrl(ring_ctrl),
      .irq(irq),
      .admin_sqe(mailbox_sqe),
      .admin_cqe(admin_cqe),
      .stats(stats),
      .contain(contain),
      .irq_group(irq_group),
      .idle(idle_regs)
  );

  vgd_ring #(
      .WRITE_PATH(WRITE_PATH)
  ) u_ring (
      .clk(clk_ring),
      .rst_n(block_rst_n),
      .cfg(cfg),
      .ring_ctrl(ring_ctrl),
      .mem_rd(ring_rd),
      .request(request),
      .open(open),
      .release_rid(release_rid),
      .halt(halt),
      .contain(contain),
      .idle(idle_ring)
  );

  vgd_split #(
      .WRITE_PATH(WRITE_PATH)
  ) u_split (
      .clk(clk_split),
      .rst_n(block_rst_n),
      .cfg(cfg),
      .request(request),
      .xlate(pre_xlate),
      .unpin(unpin_split),
      .sq_reserve(sq_reserve),
      .command(command),
      .tag_write(tag_write),
      .cut(cut),
      .tag_free(tag_free),
      .page_req(page_req),
      .page_rsp(page_rsp),
      .replay(replay),
      .replay_end(replay_end),
      .contain(contain),
      .walk(sgl_walk),
      .idle(idle_split)
  );

  vgd_sgl u_sgl (
      .clk(clk_sgl),
      .rst_n(block_rst_n),
      .cfg(cfg),
      .walk(sgl_walk),
      .xlate(walk_xlate),
      .release_mem(release_walk_mem),
      .release_up(release_walk_up),
      .mem_rd(sgl_mem_rd),
      .up_rd(sgl_up_rd),
      .idle(idle_sgl)
  );

  vgd_atc #(
      .WRITE_PATH(WRITE_PATH)
  ) u_atc (
      .clk(clk_atc),
      .rst_n(block_rst_n),
      .pre(pre_xlate),
      .record(record_xlate),
      .walk(walk_xlate),
      .utlb(utlb),
      .unpin_split(unpin_split),
      .unpin_cpl(unpin_cpl),
      .release_mem(release_mem),
      .release_up(release_up),
      .release_record(release_record),
      .read_xlate(read_xlate),
      .release_read_mem(release_read_mem),
      .release_read_up(release_read_up),
      .release_walk_mem(release_walk_mem),
      .release_walk_up(release_walk_up),
      .inv(inv),
      .ats_treq_valid(ats_treq_valid),
      .ats_treq_ready(ats_treq_ready),
      .ats_treq(ats_treq),
      .ats_tcpl_valid(ats_tcpl_valid),
      .ats_tcpl_ready(unit_ats_tcpl_ready),
      .ats_tcpl(ats_tcpl),
      .flush(atc_flush),
      .flush_done(atc_flush_done),
      .idle(idle_atc)
  );

  vgd_ats u_ats (
      .clk(clk_ats),
      .rst_n(block_rst_n),
      .cfg(cfg),
      .inv(inv),
      .page_req(page_req),
      .page_rsp(page_rsp),
      .record_page_req(record_page_req),
      .record_page_rsp(record_page_rsp),
      .stats(stats),
      .ats_inv_valid(ats_inv_valid),
      .ats_inv_ready(unit_ats_inv_ready),
      .ats_inv(ats_inv),
      .ats_invcpl_valid(ats_invcpl_valid),
      .ats_invcpl_ready(ats_invcpl_ready),
      .ats_invcpl_itags(ats_invcpl_itags),
      .ats_prq_valid(ats_prq_valid),
      .ats_prq_ready(ats_prq_ready),
      .ats_prq(ats_prq),
      .ats_prgrsp_valid(ats_prgrsp_valid),
      .ats_prgrsp_ready(unit_ats_prgrsp_ready),
      .ats_prgrsp(ats_prgrsp),
      .idle(idle_ats)
  );

  vgd_sub u_sub (
      .clk(clk_sub),
      .rst_n(block_rst_n),
      .cfg(cfg),
      .sq_reserve(sq_reserve),
      .command(command),
      .sq_head(sq_head),
      .admin_sqe(admin_sqe),
      .aperture_read(aperture_read),
      .aperture_rdata(aperture_rdata),
      .up_wr(sub_up_wr),
      .idle(idle_sub)
  );

  vgd_inb #(
      .WRITE_PATH(WRITE_PATH)
  ) u_inb (
      .clk(clk_inb),
      .rst_n(block_rst_n),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(unit_s_axi_awready),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awuser(s_axi_awuser),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(unit_s_axi_wready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(unit_s_axi_arready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_aruser(s_axi_aruser),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .cfg(cfg),
      .tag_write(tag_write),
      .utlb(utlb),
      .release_mem(release_mem),
      .release_up(release_up),
      .fence_arm(fence_arm),
      .fence_done(fence_done),
      .cqe(cqe),
      .aperture_read(aperture_read),
      .aperture_rdata(aperture_rdata),
      .wrp_read(wrp_read),
      .wrp_rdata(wrp_rdata),
      .read_mark(read_mark),
      .mem_wr(inb_mem_wr),
      .up_wr(inb_up_wr),
      .stats(stats),
      .abort_mark(abort_mark),
      .contain(contain),
      .idle(idle_inb)
  );

  vgd_cpl u_cpl (
      .clk(clk_cpl),
      .rst_n(block_rst_n),
      .cfg(cfg),
      .open(open),
      .cut(cut),
      .tag_write(tag_write),
      .cqe(cqe),
      .fence_arm(fence_arm),
      .fence_done(fence_done),
      .tag_free(tag_free),
      .unpin(unpin_cpl),
      .record(record_xlate),
      .record_page_req(record_page_req),
      .record_page_rsp(record_page_rsp),
      .release_record(release_record),
      .sq_head(sq_head),
      .admin_cqe(admin_cqe),
      .irq(irq),
      .release_rid(release_rid),
      .halt(halt),
      .mem_wr(cpl_mem_wr),
      .up_wr(cpl_up_wr),
      .stats(stats),
      .replay(replay),
      .replay_end(replay_end),
      .recovery(recovery),
      .cqe_seen(cqe_seen),
      .abort_cqe(abort_cqe),
      .idle(idle_cpl)
  );

  vgd_rcv u_rcv (
      .clk(clk_rcv),
      .rst_n(block_rst_n),
      .cfg(cfg),
      .command(command),
      .tag_free(tag_free),
      .cqe_seen(cqe_seen),
      .abort_cqe(abort_cqe),
      .mailbox_sqe(mailbox_sqe),
      .admin_sqe(admin_sqe),
      .recovery(recovery),
      .abort_mark(abort_mark),
      .contain(contain),
      .stats(stats),
      .idle(idle_rcv)
  );

  vgd_mem_port #(
      .WRITE_PATH(WRITE_PATH)
  ) u_mem_port (
      .clk(clk_port),
      .rst_n(block_rst_n),
      .ring_rd(ring_rd),
      .sgl_rd(sgl_mem_rd),
      .wrp_rd(wrp_mem_rd),
      .inb_wr(inb_mem_wr),
      .cpl_wr(cpl_mem_wr),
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
      .m_mem_bready(unit_m_mem_bready),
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
      .m_mem_rready(unit_m_mem_rready),
      .m_mem_rid(m_mem_rid),
      .m_mem_rdata(m_mem_rdata),
      .m_mem_rresp(m_mem_rresp),
      .m_mem_rlast(m_mem_rlast),
      .idle(idle_mem_port)
  );

  vgd_up_port #(
      .WRITE_PATH(WRITE_PATH)
  ) u_up_port (
      .clk(clk_port),
      .rst_n(block_rst_n),
      .sgl_rd(sgl_up_rd),
      .wrp_rd(wrp_up_rd),
      .inb_wr(inb_up_wr),
      .cpl_wr(cpl_up_wr),
      .sub_wr(sub_up_wr),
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
      .m_up_bready(unit_m_up_bready),
      .m_up_bid(m_up_bid),
      .m_up_bresp(m_up_bresp),
      .m_up_arvalid(m_up_arvalid),
      .m_up_arready(m_up_arready),
      .m_up_arid(m_up_arid),
      .m_up_araddr(m_up_araddr),
      .m_up_arlen(m_up_arlen),
      .m_up_arsize(m_up_arsize),
      .m_up_arburst(m_up_arburst),
      .m_up_aruser(m_up_aruser),
      .m_up_rvalid(m_up_rvalid),
      .m_up_rready(unit_m_up_rready),
      .m_up_rid(m_up_rid),
      .m_up_rdata(m_up_rdata),
      .m_up_rresp(m_up_rresp),
      .m_up_rlast(m_up_rlast),
      .idle(idle_up_port)
  );

  // write path, read-write build only
  if (WRITE_PATH) begin : g_write_path
    logic clk_wrp;

    vgd_clock_gate u_gate_wrp (
        .clk_in(clk),
        .enable(unit_enable[11]),
        .test_enable(1'b0),
        .clk_out(clk_wrp)
    );

    vgd_wrp u_wrp (
        .clk(clk_wrp),
        .rst_n(block_rst_n),
        .cfg(cfg),
        .tag_write(tag_write),
        .wrp_read(wrp_read),
        .wrp_rdata(wrp_rdata),
        .read_mark(read_mark),
        .read_xlate(read_xlate),
        .release_read_mem(release_read_mem),
        .release_read_up(release_read_up),
        .mem_rd(wrp_mem_rd),
        .up_rd(wrp_up_rd),
        .idle(idle_wrp)
    );
  end else begin : g_read_only
    // channels of the write path, held idle
    assign idle_wrp = 1'b1;
    assign wrp_read.ready = 1'b0;
    assign wrp_rdata.valid = 1'b0;
    assign wrp_rdata.data = '0;
    assign read_mark.valid = 1'b0;
    assign read_mark.data = '0;
    assign read_xlate.lookup_valid = 1'b0;
    assign read_xlate.lookup = '0;
    assign read_xlate.miss_valid = 1'b0;
    assign read_xlate.miss = '0;
    assign release_read_mem.valid = 1'b0;
    assign release_read_mem.data = '0;
    assign release_read_up.valid = 1'b0;
    assign release_read_up.data = '0;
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

    // the units' side of those channels is unread in this build
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_write_path;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_write_path = ^{
      wrp_read.valid,
      wrp_read.data,
      wrp_rdata.ready,
      read_mark.ready,
      read_xlate.lookup_valid,
      read_xlate.lookup,
      read_xlate.lookup_hit,
      read_xlate.lookup_ppn,
      read_xlate.lookup_epoch,
      read_xlate.miss_ready,
      read_xlate.answer_valid,
      read_xlate.answer,
      release_read_mem.ready,
      release_read_up.ready,
      wrp_mem_rd.ar_ready,
      wrp_mem_rd.r_valid,
      wrp_mem_rd.r_id,
      wrp_mem_rd.r_data,
      wrp_mem_rd.r_resp,
      wrp_mem_rd.r_last,
      wrp_up_rd.ar_ready,
      wrp_up_rd.r_valid,
      wrp_up_rd.r_id,
      wrp_up_rd.r_data,
      wrp_up_rd.r_resp,
      wrp_up_rd.r_last
    };
  end
endmodule
