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
    .arriving(arriving),
    .read_released(read_released),
    .read_arriving(read_arriving)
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

bind vgd_formal_rid vgd_formal_rid_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .take_valid(take_valid),
    .take(take),
    .take_rid(take_rid),
    .give(give),
    .give_rid(give_rid),
    .free_count(free_count),
    .owned(owned),
    .watched(watched),
    .ahead(ahead),
    .model_free(model_free)
);

bind vgd_formal_tags vgd_formal_tags_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .free_valid(free_valid),
    .free_ready(free_ready),
    .free_tag(free_tag),
    .main_valid(main_valid),
    .main_tag(main_tag),
    .main_generation(main_generation),
    .control_valid(control_valid),
    .control_tag(control_tag),
    .control_generation(control_generation),
    .take_main(take_main),
    .take_control(take_control),
    .renew(renew),
    .renew_tag(renew_tag),
    .owned(owned),
    .watched(watched),
    .watched_main(watched_main),
    .ahead(ahead),
    .main_free(main_free),
    .next_generation(next_generation)
);

bind vgd_formal_cut vgd_formal_cut_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cut_push(cut_push),
    .cut_data(cut_data),
    .cut_room(cut_room),
    .command_push(command_push),
    .command_after_cut(command_after_cut),
    .command_room(command_room),
    .command_valid(command_valid),
    .flags(flags),
    .queued(queued),
    .cuts_ahead(cuts_ahead)
);

bind vgd_formal_slots vgd_formal_slots_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .first_valid(first_valid),
    .second_valid(second_valid),
    .pop_valid(pop_valid),
    .pop_ready(pop_ready),
    .pop_data(pop_data),
    .count(count),
    .model_count(model_count),
    .watching(watching),
    .ahead(ahead),
    .watched_data(watched_data)
);

bind vgd_formal_prq vgd_formal_prq_checker #(
    .ELAPSED_W(ELAPSED_W)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .prg_timeout(prg_timeout),
    .watched_sent(watched_sent),
    .elapsed(elapsed),
    .watched_waiting(watched_waiting)
);

bind vgd_formal_count vgd_formal_count_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tag_write_valid(tag_write_valid),
    .tag_write_tag(tag_write_tag),
    .inc_valid(inc_valid),
    .inc_tag(inc_tag),
    .fence_arm_valid(fence_arm_valid),
    .fence_arm_tag(fence_arm_tag),
    .fence_done_valid(fence_done_valid),
    .fence_done_tag(fence_done_tag),
    .watched(watched),
    .live_model(live_model),
    .fenced_model(fenced_model),
    .outstanding(outstanding),
    .dec_waiting(dec_waiting)
);

bind vgd_formal_rcv vgd_formal_rcv_checker #(
    .ELAPSED_W(ELAPSED_W),
    .SLACK(SLACK)
) u_checker (
    .clk(clk),
    .rst_n(unit_rst_n),
    .drive_enable(drive_enable),
    .drive_acl(drive_acl),
    .drive_timeout(drive_timeout),
    .command_valid(command_valid),
    .command_ready(command_ready),
    .command_data(command_data),
    .contained(contained),
    .watched(watched),
    .live_model(live_model),
    .watching(watching),
    .clean(clean),
    .watched_drive(watched_drive),
    .elapsed(elapsed),
    .watched_timeout(watched_timeout),
    .found(found)
);

bind vgd_formal_stage vgd_formal_stage_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .beat_valid(beat_valid),
    .beat_first(beat_first),
    .fill_valid(fill_valid),
    .fill(fill),
    .held(held),
    .owed(owed),
    .waiting(waiting),
    .late(late),
    .taken(taken),
    .taken_slot(taken_slot),
    .queue_next(queue_next),
    .miss_push_valid(miss_push_valid),
    .miss_push_ready(miss_push_ready),
    .lane_free(lane_free),
    .lane_free_slot(lane_free_slot),
    .discard_free(discard_free),
    .discard_free_slot(discard_free_slot),
    .fill_owing(fill_owing),
    .fill_slot(fill_slot),
    .watched(watched),
    .watched_places(watched_places),
    .watched_queued(watched_queued),
    .watched_pushes(watched_pushes),
    .watched_discarding(watched_discarding),
    .held_count(held_count),
    .free_count(free_count),
    .owed_count(owed_count),
    .late_count(late_count),
    .placed(placed),
    .in_burst(in_burst),
    .tickets(tickets),
    .holding(holding),
    .returning(returning)
);

bind vgd_formal_sgl vgd_formal_sgl_checker u_checker (
    .clk(clk),
    .rst_n(unit_rst_n),
    .start_valid(start_valid),
    .start(start),
    .segment_valid(segment_valid),
    .segment(segment),
    .take_valid(take_valid),
    .take_slot(take_slot),
    .resume_valid(resume_valid),
    .resume_slot(resume_slot),
    .finish_valid(finish_valid),
    .finish_slot(finish_slot),
    .elem_valid(elem_valid),
    .elem(elem),
    .slot_free(slot_free),
    .drive_full(drive_full),
    .elem_ready(elem_ready),
    .xlate_rsp_valid(xlate_rsp_valid),
    .xlate_rsp(xlate_rsp),
    .mem_r_valid(mem_r_valid),
    .mem_r_id(mem_r_id),
    .up_r_valid(up_r_valid),
    .up_r_id(up_r_id),
    .live(live),
    .walk_length(walk_length),
    .walk_generation(walk_generation),
    .segment_owed(segment_owed),
    .resume_owed(resume_owed),
    .lookups(lookups),
    .mem_reads(mem_reads),
    .up_reads(up_reads),
    .shown(shown),
    .held(held),
    .took(took),
    .took_slot(took_slot),
    .took_live(took_live),
    .ended(ended),
    .total(total),
    .data_seen(data_seen),
    .data_position(data_position),
    .order_seen(order_seen),
    .order_position(order_position)
);
