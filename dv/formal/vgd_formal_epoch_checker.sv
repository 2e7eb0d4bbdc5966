module vgd_formal_epoch_checker
  import vgd_pkg::*;
#(
    parameter  int unsigned COUNT_W = 3,
    localparam int unsigned MODEL_W = COUNT_W + 2
) (
    input logic clk,
    input logic rst_n,

    input logic                               advance,
    input logic [   EPOCH_W-1:0]              epoch,
    input logic [NUM_EPOCHS-1:0]              epoch_idle,
    input logic [NUM_EPOCHS-1:0][COUNT_W-1:0] count,
    input logic [NUM_EPOCHS-1:0][COUNT_W-1:0] read_count,

    input logic [NUM_EPOCHS-1:0][MODEL_W-1:0] outstanding,
    input logic [NUM_EPOCHS-1:0][MODEL_W-1:0] read_outstanding,
    input logic [NUM_EPOCHS-1:0][MODEL_W-1:0] outstanding_next,
    input logic [NUM_EPOCHS-1:0][MODEL_W-1:0] read_outstanding_next,
    input logic [NUM_EPOCHS-1:0][        1:0] released,
    input logic [NUM_EPOCHS-1:0][        1:0] arriving,
    input logic [NUM_EPOCHS-1:0][        2:0] read_released,
    input logic [NUM_EPOCHS-1:0][        1:0] read_arriving
);
  localparam logic [MODEL_W-1:0] COUNT_MAX = MODEL_W'((1 << COUNT_W) - 1);

  for (genvar e = 0; e < NUM_EPOCHS; e++) begin : g_epoch
    // releases of counted accesses only, within the counter range
    env_epoch_release :
    assume property (@(posedge clk) disable iff (!rst_n)
        MODEL_W'(released[e]) + MODEL_W'(arriving[e]) <= outstanding[e]
        && MODEL_W'(read_released[e]) + MODEL_W'(read_arriving[e]) <= read_outstanding[e]);

    env_epoch_range :
    assume property (@(posedge clk) disable iff (!rst_n)
        outstanding_next[e] <= COUNT_MAX && read_outstanding_next[e] <= COUNT_MAX);

    // epoch_count
    epoch_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n) MODEL_W'(count[e]) == outstanding[e]
        && MODEL_W'(read_count[e]) == read_outstanding[e]
        && epoch_idle[e] == (outstanding[e] == '0 && read_outstanding[e] == '0));
  end

  // epoch_advance
  epoch_advance_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n ##1 epoch != $past(
      epoch
  ) |-> $past(
      advance
  ) && epoch == $past(
      epoch
  ) + 1'b1 && outstanding[epoch] == '0 && read_outstanding[epoch] == '0);
endmodule
