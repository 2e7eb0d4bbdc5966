module vgd_ats_prq
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PRG_W:0] prg_credits,
    input logic [   31:0] prg_timeout,

    vgd_stream_if.sink   page_req,
    vgd_stream_if.source page_rsp,
    vgd_stream_if.sink   record_page_req,
    vgd_stream_if.source record_page_rsp,

    output logic     ats_prq_valid,
    input  logic     ats_prq_ready,
    output ats_prq_t ats_prq,

    input  logic        ats_prgrsp_valid,
    output logic        ats_prgrsp_ready,
    input  ats_prgrsp_t ats_prgrsp,

    output logic timeout_event,
    output logic drop_event,

    output logic pending
);
  localparam int unsigned INDEX_W = $clog2(PRG_SLOTS);
  localparam int unsigned GENERATION_W = PRG_W - INDEX_W;
  localparam int unsigned COUNT_W = INDEX_W + 1;
  localparam int unsigned TIME_W = 32;
  localparam int unsigned HALF_W = TIME_W / 2;

  typedef enum logic [2:0] {
    GROUP_FREE,
    GROUP_QUEUED,
    GROUP_WAIT,
    GROUP_READY,
    GROUP_ANSWER
  } group_state_e;

  typedef struct packed {
    logic [INDEX_W-1:0] index;
    logic [GENERATION_W-1:0] generation;
    logic [PASID_W-1:0] pasid;
    logic [VPN_W-1:0] vpn;
    logic write;
  } send_entry_t;

  page_req_t request;
  logic room;
  logic pick_record;
  logic prefer_record;
  logic active;
  logic [COUNT_W-1:0] limit;
  logic no_credit;
  logic [TIME_W-1:0] now;
  logic [TIME_W-1:0] now_last;
  logic [HALF_W-1:0] now_upper_next;
  logic [HALF_W:0] deadline_lower;
  logic [HALF_W-1:0] deadline_upper;
  logic [HALF_W-1:0] deadline_upper_carry;
  logic [TIME_W-1:0] send_deadline;
  logic send_timed;

  group_state_e state[PRG_SLOTS];
  logic [GENERATION_W-1:0] generation[PRG_SLOTS];
  logic [PRQ_WAITER_W-1:0] waiter[PRG_SLOTS];
  logic [PASID_W-1:0] group_pasid[PRG_SLOTS];
  logic success[PRG_SLOTS];
  logic [TIME_W-1:0] deadline[PRG_SLOTS];
  logic [PRG_SLOTS-1:0] timed;
  logic [PRG_SLOTS-1:0] expired;
  logic [PRG_SLOTS-1:0] waiting;
  logic [PRG_SLOTS-1:0] from_record;
  logic [COUNT_W-1:0] used;

  logic [PRG_SLOTS-1:0] free_mask;
  logic [INDEX_W-1:0] free_index;
  logic accept;
  send_entry_t send_push;
  logic send_valid;
  send_entry_t send_head;
  logic send_pop;
  logic prq_valid_q;
  ats_prq_t prq_q;
  logic [PRG_SLOTS-1:0] prq_slot_q;
  logic sent;
  logic [INDEX_W-1:0] sent_index;

  logic response_valid;
  logic response_early;
  ats_prgrsp_t response;
  logic [INDEX_W-1:0] response_index;
  logic response_hit;
  logic check_valid_q;
  logic check_success_q;
  logic [PRG_SLOTS-1:0] hit_q;
  logic [PRG_SLOTS-1:0] matched;
  logic response_match;
  logic [PRG_SLOTS-1:0] time_out_mask;
  logic [INDEX_W-1:0] time_out_index;
  logic time_out;

  logic [PRG_SLOTS-1:0] ready_mask;
  logic [PRG_SLOTS-1:0] answer_grant;
  logic [INDEX_W-1:0] answer_index;
  page_rsp_t answer_pick;
  logic answer_valid;
  logic answer_load;
  logic rsp_valid_q;
  page_rsp_t rsp_q;
  logic [INDEX_W-1:0] rsp_index_q;
  logic released;
  logic [PRG_SLOTS-1:0] record_answer_grant;
  logic [INDEX_W-1:0] record_answer_index;
  page_rsp_t record_answer_pick;
  logic record_answer_valid;
  logic record_answer_load;
  logic record_rsp_valid_q;
  page_rsp_t record_rsp_q;
  logic [INDEX_W-1:0] record_rsp_index_q;
  logic record_released;

  // deadline sum in halves, the upper one picked by the lower carry
  assign deadline_lower = (HALF_W + 1)'(now[HALF_W-1:0]) + (HALF_W + 1)'(prg_timeout[HALF_W-1:0]);
  assign deadline_upper = now[TIME_W-1:HALF_W] + prg_timeout[TIME_W-1:HALF_W];
  assign deadline_upper_carry = now_upper_next + prg_timeout[TIME_W-1:HALF_W];

  // settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      limit <= '0;
      no_credit <= 1'b0;
      now <= '0;
      now_last <= '0;
      now_upper_next <= HALF_W'(1);
      send_deadline <= '0;
      send_timed <= 1'b0;
    end else begin
      active <= 1'b1;
      no_credit <= (prg_credits == '0);
      if ((prg_credits == '0) || (prg_credits > (PRG_W + 1)'(PRG_SLOTS))) limit <= COUNT_W'(PRG_SLOTS);
      else limit <= COUNT_W'(prg_credits);
      now <= now + 1'b1;
      now_last <= now;
      if (now[HALF_W-1:0] == '1) now_upper_next <= now_upper_next + 1'b1;
      send_deadline <= {
        deadline_lower[HALF_W] ? deadline_upper_carry : deadline_upper, deadline_lower[HALF_W-1:0]
      };
      send_timed <= (prg_timeout != '0);
    end
  end

  // intake, slots taken round robin
  always_comb begin
    for (int g = 0; g < PRG_SLOTS; g++) free_mask[g] = (state[g] == GROUP_FREE);
  end

  vgd_rr_arbiter #(
      .WIDTH(PRG_SLOTS)
  ) u_slot_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(free_mask),
      .advance(accept),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant(),
      .grant_index(free_index),
      // a slot is free whenever a credit is
      .grant_valid()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // the two sources take turns when both wait
  assign room = active && (used < limit);
  assign pick_record = record_page_req.valid && (!page_req.valid || prefer_record);
  assign page_req.ready = room && !pick_record;
  assign record_page_req.ready = room && pick_record;
  assign request = pick_record ? record_page_req.data : page_req.data;
  assign accept = room && (page_req.valid || record_page_req.valid);

  always_ff @(posedge clk) begin
    if (!rst_n) prefer_record <= 1'b0;
    else if (accept) prefer_record <= !pick_record;
  end

  assign send_push.index = free_index;
  assign send_push.generation = generation[free_index];
  assign send_push.pasid = request.pasid;
  assign send_push.vpn = request.vpn;
  assign send_push.write = request.write;

  vgd_fifo #(
      .WIDTH($bits(send_entry_t)),
      .DEPTH(PRG_SLOTS)
  ) u_send_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(accept && !no_credit),
      /* verilator lint_off PINCONNECTEMPTY */
      // one entry per group slot at most
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data(send_push),
      .pop_valid(send_valid),
      .pop_ready(send_pop),
      .pop_data(send_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // page requests in acceptance order
  assign send_pop = send_valid && (!prq_valid_q || ats_prq_ready);
  assign sent = prq_valid_q && ats_prq_ready;
  assign sent_index = prq_q.prg_index[INDEX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) prq_valid_q <= 1'b0;
    else if (send_pop) prq_valid_q <= 1'b1;
    else if (sent) prq_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (send_pop) begin
      prq_slot_q <= PRG_SLOTS'(1) << send_head.index;
      prq_q.prg_index <= {send_head.generation, send_head.index};
      prq_q.pasid <= send_head.pasid;
      prq_q.vpn <= send_head.vpn;
      prq_q.read <= 1'b1;
      prq_q.write <= send_head.write;
      prq_q.last <= 1'b1;
    end
  end

  assign ats_prq_valid = prq_valid_q;
  assign ats_prq = prq_q;

  // responses
  assign ats_prgrsp_ready = active;

  // a response that arrives with its own page request cannot answer it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
      response_early <= 1'b0;
    end else begin
      response_valid <= ats_prgrsp_valid && ats_prgrsp_ready;
      response_early <= sent && (sent_index == ats_prgrsp.prg_index[INDEX_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (ats_prgrsp_valid && ats_prgrsp_ready) response <= ats_prgrsp;
  end

  assign response_index = response.prg_index[INDEX_W-1:0];
  assign response_hit = response_valid && !response_early && waiting[response_index]
      && (generation[response_index] == response.prg_index[PRG_W-1:INDEX_W])
      && (group_pasid[response_index] == response.pasid);

  // match registered, applied if the group still waits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
      hit_q <= '0;
    end else begin
      check_valid_q <= response_valid;
      hit_q <= response_hit ? (PRG_SLOTS'(1) << response_index) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (response_valid) check_success_q <= (response.code == PRG_SUCCESS);
  end

  assign matched = hit_q & waiting;
  assign response_match = (matched != '0);

  // timers, expired groups taken round robin
  always_comb begin
    for (int g = 0; g < PRG_SLOTS; g++) begin
      waiting[g] = (state[g] == GROUP_WAIT);
      time_out_mask[g] = expired[g] && waiting[g] && !matched[g];
    end
  end

  vgd_rr_arbiter #(
      .WIDTH(PRG_SLOTS)
  ) u_time_out_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(time_out_mask),
      .advance(time_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant(),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(time_out_index),
      .grant_valid(time_out)
  );

  // answers, each on the channel of its group's source
  // the answer and its index are taken from the one-hot grant by and-or trees, because the
  // arbiter's own index encoder is a priority chain too slow to feed the answer mux
  always_comb begin
    for (int g = 0; g < PRG_SLOTS; g++) ready_mask[g] = (state[g] == GROUP_READY);
  end

  function automatic logic [INDEX_W-1:0] index_of(logic [PRG_SLOTS-1:0] onehot);
    index_of = '0;
    for (int b = 0; b < INDEX_W; b++) begin
      for (int g = 0; g < PRG_SLOTS; g++) begin
        if (((g >> b) & 1) == 1) index_of[b] = index_of[b] | onehot[g];
      end
    end
  endfunction

  assign answer_index = index_of(answer_grant);
  assign record_answer_index = index_of(record_answer_grant);

  always_comb begin
    answer_pick = '0;
    record_answer_pick = '0;
    for (int g = 0; g < PRG_SLOTS; g++) begin
      answer_pick.waiter = answer_pick.waiter | ({PRQ_WAITER_W{answer_grant[g]}} & waiter[g]);
      answer_pick.success = answer_pick.success | (answer_grant[g] & success[g]);
      record_answer_pick.waiter = record_answer_pick.waiter | ({PRQ_WAITER_W{record_answer_grant[g]}} & waiter[g]);
      record_answer_pick.success = record_answer_pick.success | (record_answer_grant[g] & success[g]);
    end
  end

  vgd_rr_arbiter #(
      .WIDTH(PRG_SLOTS)
  ) u_answer_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(ready_mask & ~from_record),
      .advance(answer_load),
      .grant(answer_grant),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant_index(),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_valid(answer_valid)
  );

  assign released = rsp_valid_q && page_rsp.ready;
  assign answer_load = answer_valid && (!rsp_valid_q || page_rsp.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) rsp_valid_q <= 1'b0;
    else if (answer_load) rsp_valid_q <= 1'b1;
    else if (released) rsp_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (answer_load) begin
      rsp_q <= answer_pick;
      rsp_index_q <= answer_index;
    end
  end

  assign page_rsp.valid = rsp_valid_q;
  assign page_rsp.data  = rsp_q;

  vgd_rr_arbiter #(
      .WIDTH(PRG_SLOTS)
  ) u_record_answer_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(ready_mask & from_record),
      .advance(record_answer_load),
      .grant(record_answer_grant),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant_index(),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_valid(record_answer_valid)
  );

  assign record_released = record_rsp_valid_q && record_page_rsp.ready;
  assign record_answer_load = record_answer_valid && (!record_rsp_valid_q || record_page_rsp.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) record_rsp_valid_q <= 1'b0;
    else if (record_answer_load) record_rsp_valid_q <= 1'b1;
    else if (record_released) record_rsp_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (record_answer_load) begin
      record_rsp_q <= record_answer_pick;
      record_rsp_index_q <= record_answer_index;
    end
  end

  assign record_page_rsp.valid = record_rsp_valid_q;
  assign record_page_rsp.data  = record_rsp_q;

  // group slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
      expired <= '0;
      for (int g = 0; g < PRG_SLOTS; g++) begin
        state[g] <= GROUP_FREE;
        generation[g] <= '0;
        success[g] <= 1'b0;
        timed[g] <= 1'b0;
      end
    end else begin
      used <= used + COUNT_W'(accept) - COUNT_W'(released) - COUNT_W'(record_released);

      for (int g = 0; g < PRG_SLOTS; g++) begin
        // the deadline is one short, so it is compared with the previous count
        if (timed[g] && waiting[g] && (deadline[g] == now_last)) expired[g] <= 1'b1;
      end

      if (accept) begin
        state[free_index]   <= no_credit ? GROUP_READY : GROUP_QUEUED;
        success[free_index] <= 1'b0;
      end

      for (int g = 0; g < PRG_SLOTS; g++) begin
        if (sent && prq_slot_q[g]) begin
          state[g]   <= GROUP_WAIT;
          timed[g]   <= send_timed;
          expired[g] <= 1'b0;
        end

        if (matched[g]) begin
          state[g]   <= GROUP_READY;
          success[g] <= check_success_q;
        end
      end

      if (time_out) begin
        state[time_out_index]   <= GROUP_READY;
        success[time_out_index] <= 1'b0;
      end

      for (int g = 0; g < PRG_SLOTS; g++) begin
        if (answer_load && answer_grant[g]) state[g] <= GROUP_ANSWER;
        if (record_answer_load && record_answer_grant[g]) state[g] <= GROUP_ANSWER;
      end

      if (released) begin
        state[rsp_index_q] <= GROUP_FREE;
        generation[rsp_index_q] <= generation[rsp_index_q] + 1'b1;
      end
      if (record_released) begin
        state[record_rsp_index_q] <= GROUP_FREE;
        generation[record_rsp_index_q] <= generation[record_rsp_index_q] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < PRG_SLOTS; g++) begin
      if (sent && prq_slot_q[g]) deadline[g] <= send_deadline;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      waiter[free_index] <= request.waiter;
      group_pasid[free_index] <= request.pasid;
      from_record[free_index] <= pick_record;
    end
  end

  // statistics
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_event <= 1'b0;
      drop_event <= 1'b0;
    end else begin
      timeout_event <= time_out;
      drop_event <= check_valid_q && !response_match;
    end
  end

  assign pending = used != '0;
endmodule
