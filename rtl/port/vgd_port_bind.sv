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
