bind vgd_port_write vgd_port_checker #(
    .CLIENTS(CLIENTS),
    .USER_W (USER_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .aw_valid(aw_valid),
    .aw_ready(aw_ready),
    .w_valid(w_valid),
    .w_ready(w_ready),
    .b_valid(b_valid),
    .order_push(aw_grant_valid && aw_space),
    .order_push_ready(order_push_ready),
    .order_pop(order_pop),
    .order_valid(order_valid),
    .m_awvalid(m_awvalid),
    .m_awready(m_awready),
    .m_awid(m_awid),
    .m_awaddr(m_awaddr),
    .m_awlen(m_awlen),
    .m_awsize(m_awsize),
    .m_awuser(m_awuser),
    .m_wvalid(m_wvalid),
    .m_wready(m_wready),
    .m_wdata(m_wdata),
    .m_wstrb(m_wstrb),
    .m_wlast(m_wlast)
);

bind vgd_mem_port vgd_port_reset_checker #(
    .WIDTH(17)
) u_reset_checker (
    .clk(clk),
    .rst_n(unit_rst_n),
    .handshake({
      m_mem_awvalid, m_mem_wvalid, m_mem_bready, m_mem_arvalid, m_mem_rready,
      inb_wr.aw_ready, inb_wr.w_ready, inb_wr.b_valid,
      cpl_wr.aw_ready, cpl_wr.w_ready, cpl_wr.b_valid,
      ring_rd.ar_ready, ring_rd.r_valid,
      sgl_rd.ar_ready, sgl_rd.r_valid,
      wrp_rd.ar_ready, wrp_rd.r_valid
    })
);

bind vgd_up_port vgd_port_reset_checker #(
    .WIDTH(18)
) u_reset_checker (
    .clk(clk),
    .rst_n(unit_rst_n),
    .handshake({
      m_up_awvalid, m_up_wvalid, m_up_bready, m_up_arvalid, m_up_rready,
      inb_wr.aw_ready, inb_wr.w_ready, inb_wr.b_valid,
      cpl_wr.aw_ready, cpl_wr.w_ready, cpl_wr.b_valid,
      sub_wr.aw_ready, sub_wr.w_ready, sub_wr.b_valid,
      sgl_rd.ar_ready, sgl_rd.r_valid,
      wrp_rd.ar_ready, wrp_rd.r_valid
    })
);

bind vgd_mem_port vgd_port_read_checker #(
    .READERS(3)
) u_read_checker (
    .clk(clk),
    .rst_n(unit_rst_n),
    .request(ar_request),
    .grant(ar_grant),
    .hold_valid({wrp_hold_valid, sgl_hold_valid, r_hold_valid})
);

bind vgd_up_port vgd_port_read_checker #(
    .READERS(2)
) u_read_checker (
    .clk(clk),
    .rst_n(unit_rst_n),
    .request(ar_request),
    .grant(ar_grant),
    .hold_valid({wrp_hold_valid, sgl_hold_valid})
);
