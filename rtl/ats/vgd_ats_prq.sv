module vgd_ats_prq
  import vgd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PRG_W:0] prg_credits,
    input logic [   31:0] prg_timeout,

    vgd_stream_if.sink   page_req,
    vgd_stream_if.source page_rsp,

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
  localparam int unsigned TICK_W = 6;
  localparam int unsigned TICKS_W = 32 - TICK_W + 1;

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
  logic active;
  logic [COUNT_W-1:0] limit;
  logic no_credit;
  logic timeout_enable;
  logic [TICKS_W-1:0] timeout_ticks;
  logic [TICK_W-1:0] tick;

  group_state_e state[PRG_SLOTS];
  logic [GENERATION_W-1:0] generation[PRG_SLOTS];
  logic [PRQ_WAITER_W-1:0] waiter[PRG_SLOTS];
  logic [PASID_W-1:0] group_pasid[PRG_SLOTS];
  logic success[PRG_SLOTS];
  logic [TICK_W-1:0] phase[PRG_SLOTS];
  logic [TICKS_W-1:0] remaining[PRG_SLOTS];
  logic [PRG_SLOTS-1:0] expired;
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
  logic sent;
  logic [INDEX_W-1:0] sent_index;

  logic response_valid;
  logic response_early;
  ats_prgrsp_t response;
  logic [INDEX_W-1:0] response_index;
  logic response_match;
  logic [PRG_SLOTS-1:0] expiring;
  logic [PRG_SLOTS-1:0] time_out_mask;
  logic [INDEX_W-1:0] time_out_index;
  logic time_out;

  logic [PRG_SLOTS-1:0] ready_mask;
  logic [INDEX_W-1:0] answer_index;
  logic answer_valid;
  logic answer_load;
  logic rsp_valid_q;
  page_rsp_t rsp_q;
  logic [INDEX_W-1:0] rsp_index_q;
  logic released;

  // settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      limit <= '0;
      no_credit <= 1'b0;
      timeout_enable <= 1'b0;
      timeout_ticks <= '0;
      tick <= '0;
    end else begin
      active <= 1'b1;
      no_credit <= (prg_credits == '0);
      if ((prg_credits == '0) || (prg_credits > (PRG_W + 1)'(PRG_SLOTS))) limit <= COUNT_W'(PRG_SLOTS);
      else limit <= COUNT_W'(prg_credits);
      timeout_enable <= (prg_timeout != '0);
      timeout_ticks <= TICKS_W'((33'(prg_timeout) + 33'((1 << TICK_W) - 1)) >> TICK_W);
      tick <= tick + 1'b1;
    end
  end

  // intake
  always_comb begin
    free_index = '0;
    for (int g = PRG_SLOTS - 1; g >= 0; g--) begin
      free_mask[g] = (state[g] == GROUP_FREE);
      if (free_mask[g]) free_index = INDEX_W'(g);
    end
  end

  assign request = page_req.data;
  assign page_req.ready = active && (used < limit);
  assign accept = page_req.valid && page_req.ready;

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
  assign response_match = response_valid && !response_early && (state[response_index] == GROUP_WAIT)
      && (generation[response_index] == response.prg_index[PRG_W-1:INDEX_W])
      && (group_pasid[response_index] == response.pasid);

  // timers count whole 64-cycle periods from the send
  always_comb begin
    for (int g = 0; g < PRG_SLOTS; g++) begin
      expiring[g] = timeout_enable && (state[g] == GROUP_WAIT) && (tick == phase[g]) && (remaining[g] == TICKS_W'(1));
      time_out_mask[g] = expired[g] && (state[g] == GROUP_WAIT) && !(response_match && (response_index == INDEX_W'(g)));
    end
    time_out_index = '0;
    for (int g = PRG_SLOTS - 1; g >= 0; g--) begin
      if (time_out_mask[g]) time_out_index = INDEX_W'(g);
    end
  end

  assign time_out = (time_out_mask != '0);

  // answers to the splitter
  always_comb begin
    for (int g = 0; g < PRG_SLOTS; g++) ready_mask[g] = (state[g] == GROUP_READY);
  end

  vgd_rr_arbiter #(
      .WIDTH(PRG_SLOTS)
  ) u_answer_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(ready_mask),
      .advance(answer_load),
      /* verilator lint_off PINCONNECTEMPTY */
      .grant(),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_index(answer_index),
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
      rsp_q.waiter  <= waiter[answer_index];
      rsp_q.success <= success[answer_index];
      rsp_index_q   <= answer_index;
    end
  end

  assign page_rsp.valid = rsp_valid_q;
  assign page_rsp.data  = rsp_q;

  // group slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
      expired <= '0;
      for (int g = 0; g < PRG_SLOTS; g++) begin
        state[g] <= GROUP_FREE;
        generation[g] <= '0;
        success[g] <= 1'b0;
        phase[g] <= '0;
        remaining[g] <= '0;
      end
    end else begin
      used <= used + COUNT_W'(accept) - COUNT_W'(released);

      for (int g = 0; g < PRG_SLOTS; g++) begin
        if (expiring[g]) expired[g] <= 1'b1;
        if (state[g] == GROUP_WAIT && tick == phase[g] && remaining[g] != '0)
          remaining[g] <= remaining[g] - 1'b1;
      end

      if (accept) begin
        state[free_index]   <= no_credit ? GROUP_READY : GROUP_QUEUED;
        success[free_index] <= 1'b0;
      end

      if (sent) begin
        state[sent_index] <= GROUP_WAIT;
        phase[sent_index] <= tick;
        remaining[sent_index] <= timeout_ticks;
        expired[sent_index] <= 1'b0;
      end

      if (response_match) begin
        state[response_index]   <= GROUP_READY;
        success[response_index] <= (response.code == PRG_SUCCESS);
      end

      if (time_out) begin
        state[time_out_index]   <= GROUP_READY;
        success[time_out_index] <= 1'b0;
      end

      if (answer_load) state[answer_index] <= GROUP_ANSWER;

      if (released) begin
        state[rsp_index_q] <= GROUP_FREE;
        generation[rsp_index_q] <= generation[rsp_index_q] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      waiter[free_index] <= request.waiter;
      group_pasid[free_index] <= request.pasid;
    end
  end

  // statistics
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_event <= 1'b0;
      drop_event <= 1'b0;
    end else begin
      timeout_event <= time_out;
      drop_event <= response_valid && !response_match;
    end
  end

  assign pending = used != '0;
endmodule
