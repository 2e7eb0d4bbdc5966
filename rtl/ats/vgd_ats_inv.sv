module vgd_ats_inv
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    vgd_inv_if.ats inv,

    input  logic     ats_inv_valid,
    output logic     ats_inv_ready,
    input  ats_inv_t ats_inv,

    output logic                 ats_invcpl_valid,
    input  logic                 ats_invcpl_ready,
    output logic [INV_SLOTS-1:0] ats_invcpl_itags,

    output logic pending
);
  localparam int unsigned PROBES = 3;
  localparam int unsigned SEQ_W = SET_W + 1;
  localparam int unsigned LOG2_W = 7;
  localparam int unsigned OWNER_DEPTH = 8;
  localparam int unsigned OWNER_COUNT_W = $clog2(OWNER_DEPTH + 1);
  localparam int unsigned DRAINS = 3;
  localparam logic [LOG2_W-1:0] WHOLE_SPACE_LOG2 = 7'd64;
  localparam logic [5:0] REQUEST_WHOLE_LOG2 = 6'd63;
  localparam logic [5:0] WORK_LOG2_MAX = 6'd63;
  localparam logic [5:0] WHOLE_SPACE_WORK = 6'd0;
  localparam logic [SEQ_W-1:0] LAP_LAST = SEQ_W'(ATC_SETS - 1);

  typedef struct packed {
    logic [ITAG_W-1:0] itag;
    logic global_inv;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    logic [PROBES-1:0][SET_W-1:0] sets;
  } probe_entry_t;

  typedef struct packed {
    logic [ITAG_W-1:0] itag;
    logic pasid_valid;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] base;
    logic [LOG2_W-1:0] log2;
  } join_entry_t;

  typedef struct packed {
    logic sweep;
    logic last;
    logic [ITAG_W-1:0] itag;
    logic [SEQ_W-1:0] seq;
  } owner_t;

  logic active;
  logic accept;
  logic [INV_SLOTS-1:0] busy;
  logic request_valid;
  ats_inv_t request;

  logic request_probe;
  logic [LOG2_W-1:0] request_log2;
  logic [VPN_W-1:0] request_mask;
  probe_entry_t probe_push;
  join_entry_t join_push;

  logic probe_valid;
  probe_entry_t probe_head;
  logic probe_pop;
  logic [1:0] probe_step;
  logic probe_last;
  logic [SET_W-1:0] probe_set;
  logic join_valid;
  join_entry_t join_head;
  logic join_pop;
  logic join_stage_valid;
  join_entry_t join_stage;
  logic [VPN_W-1:0] join_stage_mask;

  logic work_valid_q;
  inv_work_t work_q;
  owner_t work_owner_q;
  logic work_taken;
  logic load;
  logic pick_sweep;
  logic prefer_sweep;
  logic sweep_active;
  logic [OWNER_COUNT_W-1:0] owner_count;
  owner_t done_owner;

  logic [SEQ_W-1:0] seq;
  logic [SEQ_W-1:0] seq_next;
  logic lap_pending;
  logic [INV_SLOTS-1:0] in_sweep;
  logic [INV_SLOTS-1:0] end_issued;
  logic [SEQ_W-1:0] end_seq[INV_SLOTS];
  logic [INV_SLOTS-1:0] sweep_hits;
  logic [INV_SLOTS-1:0] sweep_remaining;
  logic run_pasid_valid;
  logic [PASID_W-1:0] run_pasid;
  logic [VPN_W-1:0] run_base;
  logic [VPN_W-1:0] run_mask;
  logic [LOG2_W-1:0] run_log2;
  logic merge_valid;
  join_entry_t merge_new;
  logic [VPN_W-1:0] merge_new_mask;
  logic [VPN_W-1:0] merge_mask;
  logic merge_pasid_valid;
  logic [VPN_W-1:0] join_difference;
  logic merge_fresh;
  logic [VPN_W-1:0] write_mask;

  logic [INV_SLOTS-1:0] applied;
  logic [INV_SLOTS-1:0] open_batch;
  logic [INV_SLOTS-1:0] open_next;
  logic advance_q;
  logic [EPOCH_W-1:0] next_epoch;
  logic take;
  logic [DRAINS-1:0] drain_valid;
  logic [DRAINS-1:0] drain_valid_next;
  logic [DRAINS-1:0] drain_release;
  logic [NUM_EPOCHS-1:0] drain_epochs[DRAINS];
  logic [INV_SLOTS-1:0] drain_itags[DRAINS];
  logic [DRAINS-1:0] drain_take;
  logic [INV_SLOTS-1:0] released;

  logic cpl_valid_q;
  logic [INV_SLOTS-1:0] cpl_itags_q;
  logic [INV_SLOTS-1:0] cpl_pending;
  logic [INV_SLOTS-1:0] cpl_sent;

  function automatic logic [VPN_W-1:0] size_mask(logic [LOG2_W-1:0] log2);
    for (int i = 0; i < VPN_W; i++) size_mask[i] = (log2 > LOG2_W'(PAGE_SHIFT + i));
  endfunction

  function automatic logic [LOG2_W-1:0] mask_log2(logic [VPN_W-1:0] mask);
    mask_log2 = LOG2_W'(PAGE_SHIFT);
    for (int i = 0; i < VPN_W; i++) begin
      if (mask[i]) mask_log2 = LOG2_W'(PAGE_SHIFT + i + 1);
    end
  endfunction

  // every bit at or below the highest differing bit, as a log-depth prefix OR
  function automatic logic [VPN_W-1:0] fill_down(logic [VPN_W-1:0] value);
    fill_down = value;
    for (int shift = 1; shift < VPN_W; shift = shift * 2) fill_down = fill_down | (fill_down >> shift);
  endfunction

  // intake
  always_ff @(posedge clk) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  assign ats_inv_ready = active;
  assign accept = ats_inv_valid && ats_inv_ready && !busy[ats_inv.itag];
  assign cpl_sent = (cpl_valid_q && ats_invcpl_ready) ? cpl_itags_q : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
      request_valid <= 1'b0;
    end else begin
      busy <= (busy & ~cpl_sent) | (accept ? (INV_SLOTS'(1) << ats_inv.itag) : '0);
      request_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) request <= ats_inv;
  end

  // decode
  assign request_probe = request.global_inv || (request.pasid_valid && (request.size_log2 <= 6'(PAGE_SHIFT)));
  assign request_log2 = (request.size_log2 >= REQUEST_WHOLE_LOG2) ? WHOLE_SPACE_LOG2 : LOG2_W'(request.size_log2);
  assign request_mask = size_mask(request_log2);

  always_comb begin
    probe_push.itag = request.itag;
    probe_push.global_inv = request.global_inv;
    probe_push.pasid = request.pasid;
    probe_push.vpn = request.vpn;
    probe_push.sets[0] = atc_set_index(request.pasid, request.vpn, PAGE_4K);
    probe_push.sets[1] = atc_set_index(request.pasid, request.vpn, PAGE_64K);
    probe_push.sets[2] = atc_set_index(request.pasid, request.vpn, PAGE_2M);

    join_push.itag = request.itag;
    join_push.pasid_valid = request.pasid_valid;
    join_push.pasid = request.pasid;
    join_push.base = request.vpn & ~request_mask;
    join_push.log2 = request_log2;
  end

  vgd_fifo #(
      .WIDTH($bits(probe_entry_t)),
      .DEPTH(INV_SLOTS)
  ) u_probe_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(request_valid && request_probe),
      /* verilator lint_off PINCONNECTEMPTY */
      // one entry per busy itag at most
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data(probe_push),
      .pop_valid(probe_valid),
      .pop_ready(probe_pop),
      .pop_data(probe_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  vgd_fifo #(
      .WIDTH($bits(join_entry_t)),
      .DEPTH(INV_SLOTS)
  ) u_join_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(request_valid && !request_probe),
      /* verilator lint_off PINCONNECTEMPTY */
      // one entry per busy itag at most
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data(join_push),
      .pop_valid(join_valid),
      .pop_ready(join_pop),
      .pop_data(join_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // sweep merge in three stages, one join every two cycles
  assign join_pop = join_valid && !join_stage_valid;
  assign join_difference = (run_base ^ join_stage.base) & ~join_stage_mask & ~run_mask;
  assign sweep_remaining = in_sweep & ~sweep_hits;
  assign merge_fresh = (sweep_remaining == '0);
  assign write_mask = merge_fresh ? merge_new_mask : merge_mask;

  // the next join reads the parameters written by the previous one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      join_stage_valid <= 1'b0;
      merge_valid <= 1'b0;
    end else begin
      join_stage_valid <= join_pop;
      merge_valid <= join_stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (join_pop) begin
      join_stage <= join_head;
      join_stage_mask <= size_mask(join_head.log2);
    end
  end

  always_ff @(posedge clk) begin
    if (join_stage_valid) begin
      merge_new <= join_stage;
      merge_new_mask <= join_stage_mask;
      merge_mask <= fill_down(join_difference) | join_stage_mask | run_mask;
      merge_pasid_valid <= run_pasid_valid && join_stage.pasid_valid && (run_pasid == join_stage.pasid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_pasid_valid <= 1'b0;
      run_pasid <= '0;
      run_base <= '0;
      run_mask <= '0;
      run_log2 <= LOG2_W'(PAGE_SHIFT);
    end else if (merge_valid) begin
      run_mask <= write_mask;
      run_log2 <= merge_fresh ? merge_new.log2 : mask_log2(merge_mask);
      if (merge_fresh) begin
        run_pasid_valid <= merge_new.pasid_valid;
        run_pasid <= merge_new.pasid;
        run_base <= merge_new.base;
      end else begin
        run_pasid_valid <= merge_pasid_valid;
        run_base <= run_base & ~write_mask;
      end
    end
  end

  // sweep slots
  always_comb begin
    for (int s = 0; s < INV_SLOTS; s++) begin
      sweep_hits[s] = inv.work_done && done_owner.sweep && in_sweep[s] && (end_seq[s] == done_owner.seq);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_sweep <= '0;
    end else begin
      in_sweep <= sweep_remaining | (merge_valid ? (INV_SLOTS'(1) << merge_new.itag) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < INV_SLOTS; s++) end_seq[s] <= '0;
    end else if (merge_valid) begin
      end_seq[merge_new.itag] <= seq_next + LAP_LAST;
    end
  end

  // the next sweep item starts the lap of a join; one loaded in the join's own cycle does not
  always_ff @(posedge clk) begin
    if (!rst_n) lap_pending <= 1'b0;
    else if (merge_valid) lap_pending <= 1'b1;
    else if (load && pick_sweep) lap_pending <= 1'b0;
  end

  // the sweep stops once every lap end has been issued
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_issued <= '0;
    end else begin
      for (int s = 0; s < INV_SLOTS; s++) begin
        if (load && pick_sweep && in_sweep[s] && (end_seq[s] == seq)) end_issued[s] <= 1'b1;
      end
      if (merge_valid) end_issued[merge_new.itag] <= 1'b0;
    end
  end

  // work issue, probes and sweep items alternate
  assign sweep_active = ((in_sweep & ~end_issued) != '0);
  assign pick_sweep = sweep_active && (!probe_valid || prefer_sweep);
  assign work_taken = work_valid_q && inv.work_ready;
  assign load = (!work_valid_q || inv.work_ready) && (probe_valid || sweep_active)
      && (owner_count < OWNER_COUNT_W'(OWNER_DEPTH - 1));
  always_comb begin
    unique case (probe_step)
      2'd1: probe_set = probe_head.sets[1];
      2'd2: probe_set = probe_head.sets[2];
      default: probe_set = probe_head.sets[0];
    endcase
    if (probe_head.global_inv) probe_set = '0;
  end

  assign probe_last = probe_head.global_inv || (probe_step == 2'(PROBES - 1));
  assign probe_pop  = load && !pick_sweep && probe_last;
  assign seq_next   = seq + SEQ_W'(load && pick_sweep);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      work_valid_q <= 1'b0;
      prefer_sweep <= 1'b0;
      probe_step <= '0;
      seq <= '0;
    end else begin
      if (load) begin
        work_valid_q <= 1'b1;
        prefer_sweep <= !pick_sweep;
      end else if (work_taken) begin
        work_valid_q <= 1'b0;
      end
      if (load && !pick_sweep) probe_step <= probe_last ? '0 : probe_step + 1'b1;
      seq <= seq_next;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      if (pick_sweep) begin
        work_q.kind <= INV_SWEEP;
        work_q.set <= seq[SET_W-1:0];
        work_q.pasid_valid <= run_pasid_valid;
        work_q.pasid <= run_pasid;
        work_q.vpn <= run_base;
        // the work field cannot carry 64; the ATC reads zero as the whole address space
        work_q.size_log2 <= (run_log2 > LOG2_W'(WORK_LOG2_MAX)) ? WHOLE_SPACE_WORK : run_log2[5:0];
        work_q.first <= lap_pending;
        work_owner_q.sweep <= 1'b1;
        work_owner_q.last <= 1'b0;
        work_owner_q.itag <= '0;
        work_owner_q.seq <= seq;
      end else begin
        work_q.kind <= probe_head.global_inv ? INV_GLOBAL : INV_PROBE;
        work_q.set <= probe_set;
        work_q.pasid_valid <= !probe_head.global_inv;
        work_q.pasid <= probe_head.pasid;
        work_q.vpn <= probe_head.vpn;
        work_q.size_log2 <= probe_head.global_inv ? WORK_LOG2_MAX : 6'(PAGE_SHIFT);
        work_q.first <= (probe_step == 2'd0);
        work_owner_q.sweep <= 1'b0;
        work_owner_q.last <= probe_last;
        work_owner_q.itag <= probe_head.itag;
        work_owner_q.seq <= '0;
      end
    end
  end

  assign inv.work_valid = work_valid_q;
  assign inv.work = work_q;

  // items in the ATC, in acceptance order
  vgd_fifo #(
      .WIDTH($bits(owner_t)),
      .DEPTH(OWNER_DEPTH)
  ) u_owner_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(work_taken),
      /* verilator lint_off PINCONNECTEMPTY */
      // load stops one entry short of full
      .push_ready(),
      .pop_valid(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data(work_owner_q),
      .pop_ready(inv.work_done),
      .pop_data(done_owner),
      .count(owner_count)
  );

  // open batch and epoch advance
  assign applied = sweep_hits
      | ((inv.work_done && !done_owner.sweep && done_owner.last) ? (INV_SLOTS'(1) << done_owner.itag) : '0);
  assign next_epoch = inv.epoch + 1'b1;
  assign take = advance_q && inv.epoch_idle[next_epoch];
  assign open_next = (take ? '0 : open_batch) | applied;

  always_comb begin
    logic claimed;

    claimed  = 1'b0;
    released = '0;
    for (int d = 0; d < DRAINS; d++) begin
      drain_release[d] = drain_valid[d] && ((drain_epochs[d] & ~inv.epoch_idle) == '0);
      drain_take[d] = take && !drain_valid[d] && !claimed;
      claimed = claimed || drain_take[d];
      drain_valid_next[d] = (drain_valid[d] && !drain_release[d]) || drain_take[d];
      if (drain_release[d]) released = released | drain_itags[d];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_batch  <= '0;
      advance_q   <= 1'b0;
      drain_valid <= '0;
      for (int d = 0; d < DRAINS; d++) begin
        drain_epochs[d] <= '0;
        drain_itags[d]  <= '0;
      end
    end else begin
      open_batch  <= open_next;
      advance_q   <= (open_next != '0) && (drain_valid_next != '1);
      drain_valid <= drain_valid_next;
      for (int d = 0; d < DRAINS; d++) begin
        if (drain_take[d]) begin
          drain_epochs[d] <= ~inv.epoch_idle;
          drain_itags[d]  <= open_batch;
        end else begin
          drain_epochs[d] <= drain_epochs[d] & ~inv.epoch_idle;
        end
      end
    end
  end

  assign inv.advance = advance_q;

  // completions, gathered while a transfer is held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_valid_q <= 1'b0;
      cpl_itags_q <= '0;
      cpl_pending <= '0;
    end else if (!cpl_valid_q || ats_invcpl_ready) begin
      cpl_valid_q <= ((cpl_pending | released) != '0);
      cpl_itags_q <= cpl_pending | released;
      cpl_pending <= '0;
    end else begin
      cpl_pending <= cpl_pending | released;
    end
  end

  assign ats_invcpl_valid = cpl_valid_q;
  assign ats_invcpl_itags = cpl_itags_q;

  assign pending = busy != '0;
endmodule
