bind vgd_formal_fifo vgd_formal_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push_ready(push_ready),
    .pop_valid(pop_valid),
    .pop_data(pop_data),
    .count(count),
    .model_count(model_count),
    .watching(watching),
    .ahead(ahead),
    .watched_data(watched_data)
);

bind vgd_formal_arbiter vgd_formal_arbiter_checker #(
    .WIDTH(WIDTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .request(request),
    .grant(grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid),
    .waited(waited)
);

bind vgd_formal_epoch vgd_formal_epoch_checker #(
    .COUNT_W(COUNT_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .epoch(epoch),
    .epoch_idle(epoch_idle),
    .count(count),
    .read_count(read_count),
    .outstanding(outstanding),
    .read_outstanding(read_outstanding),
    .outstanding_next(outstanding_next),
    .read_outstanding_next(read_outstanding_next),
    .released(released),
    .read_released(read_released)
);

bind vgd_formal_rob vgd_formal_rob_checker #(
    .BEATS(BEATS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid),
    .alloc_ready(alloc_ready),
    .alloc_index(alloc_index),
    .fill_valid(fill_valid),
    .fill_index(fill_index),
    .beat_valid(beat_valid),
    .beat_ready(beat_ready),
    .beat(beat),
    .empty(empty),
    .filled(filled),
    .model_id(model_id),
    .model_last(model_last),
    .model_refused(model_refused),
    .model_resp(model_resp),
    .model_tail(model_tail),
    .model_head(model_head),
    .model_used(model_used),
    .alloc_fits(alloc_fits),
    .fill_allowed(fill_allowed),
    .stall_cycles(stall_cycles)
);
