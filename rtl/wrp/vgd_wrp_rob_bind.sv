bind vgd_wrp_rob vgd_wrp_rob_checker #(
    .BEATS(BEATS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid),
    .alloc_ready(alloc_ready),
    .alloc_id(alloc_id),
    .alloc_len(alloc_len),
    .alloc_refused(alloc_refused),
    .alloc_index(alloc_index),
    .fill_valid(fill_valid),
    .fill_index(fill_index),
    .fill_data(fill_data),
    .fill_resp(fill_resp),
    .beat_valid(beat_valid),
    .beat_ready(beat_ready),
    .beat(beat),
    .empty(empty),
    .out_push(read_valid),
    .out_push_ready(out_push_ready)
);
