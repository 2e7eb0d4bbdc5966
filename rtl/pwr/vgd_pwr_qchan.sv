module vgd_pwr_qchan (
    input  logic clk,
    input  logic rst_n,
    input  logic flush_on_quiesce,
    input  logic all_idle,
    input  logic any_wake,
    input  logic qreqn,
    output logic qacceptn,
    output logic qdeny,
    output logic stopped,
    output logic stop_next,
    output logic flush_next,
    output logic atc_flush,
    input  logic atc_flush_done
);
  typedef enum logic [2:0] {
    Q_RUN,
    Q_FLUSH,
    Q_FLUSH_WAIT,
    Q_SETTLE,
    Q_STOPPED,
    Q_DENIED
  } q_state_t;

  q_state_t state;
  q_state_t state_next;
  logic     quiescent;

  assign quiescent = all_idle && !any_wake;

  always_comb begin
    state_next = state;
    unique case (state)
      Q_RUN: begin
        if (!qreqn) begin
          if (!quiescent) state_next = Q_DENIED;
          else if (flush_on_quiesce) state_next = Q_FLUSH;
          else state_next = Q_STOPPED;
        end
      end
      Q_FLUSH, Q_FLUSH_WAIT: begin
        if (atc_flush_done) state_next = Q_SETTLE;
        else state_next = Q_FLUSH_WAIT;
      end
      // the ATC's registered idle is still low in the cycle of atc_flush_done, so decide a cycle
      // later; a controller that raised qreqn during the flush gets neither answer
      Q_SETTLE: begin
        if (qreqn) state_next = Q_RUN;
        else if (quiescent) state_next = Q_STOPPED;
        else state_next = Q_DENIED;
      end
      Q_STOPPED, Q_DENIED: begin
        if (qreqn) state_next = Q_RUN;
      end
      default: state_next = Q_RUN;
    endcase
  end

  // handshake outputs come straight from flops, so they never glitch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= Q_RUN;
      qacceptn  <= 1'b1;
      qdeny     <= 1'b0;
      stopped   <= 1'b0;
      atc_flush <= 1'b0;
    end else begin
      state     <= state_next;
      qacceptn  <= state_next != Q_STOPPED;
      qdeny     <= state_next == Q_DENIED;
      stopped   <= state_next == Q_STOPPED;
      atc_flush <= state_next == Q_FLUSH;
    end
  end

  assign stop_next = state_next == Q_STOPPED;
  assign flush_next = state_next == Q_FLUSH || state_next == Q_FLUSH_WAIT;
endmodule
