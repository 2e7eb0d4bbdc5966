bind vgd_pwr vgd_pwr_checker #(
    .UNITS(UNITS),
    .FEEDS(FEEDS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .unit_idle(unit_idle),
    .woken(woken),
    .qreqn(qreqn),
    .qacceptn(qacceptn),
    .qdeny(qdeny),
    .unit_enable(unit_enable),
    .stopped(stopped),
    .atc_flush(atc_flush),
    .atc_flush_done(atc_flush_done)
);
