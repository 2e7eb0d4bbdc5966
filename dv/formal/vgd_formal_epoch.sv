module vgd_formal_epoch
  import vgd_pkg::*;
#(
    parameter  int unsigned COUNT_W = 3,
    localparam int unsigned MODEL_W = COUNT_W + 2
) (
    input logic clk,
    input logic rst_n,

    input logic count_lookup,
    input logic count_fill,
    input logic count_record,
    input logic count_read_lookup,
    input logic count_read_answer,
    input logic count_walk,

    input logic               release_mem,
    input logic [EPOCH_W-1:0] release_mem_epoch,
    input logic               release_up,
    input logic [EPOCH_W-1:0] release_up_epoch,
    input logic               release_record,
    input logic [EPOCH_W-1:0] release_record_epoch,
    input logic               release_read_mem,
    input logic [EPOCH_W-1:0] release_read_mem_epoch,
    input logic               release_read_up,
    input logic [EPOCH_W-1:0] release_read_up_epoch,
    input logic               release_walk_mem,
    input logic [EPOCH_W-1:0] release_walk_mem_epoch,
    input logic               release_walk_up,
    input logic [EPOCH_W-1:0] release_walk_up_epoch,

    input  logic                               advance,
    output logic [   EPOCH_W-1:0]              epoch,
    output logic [NUM_EPOCHS-1:0]              epoch_idle,
    output logic [NUM_EPOCHS-1:0][COUNT_W-1:0] count,
    output logic [NUM_EPOCHS-1:0][COUNT_W-1:0] read_count,

    // outstanding accesses per epoch, counted here from the handshakes
    output logic [NUM_EPOCHS-1:0][MODEL_W-1:0] outstanding,
    output logic [NUM_EPOCHS-1:0][MODEL_W-1:0] read_outstanding,
    output logic [NUM_EPOCHS-1:0][MODEL_W-1:0] outstanding_next,
    output logic [NUM_EPOCHS-1:0][MODEL_W-1:0] read_outstanding_next,
    output logic [NUM_EPOCHS-1:0][        1:0] released,
    output logic [NUM_EPOCHS-1:0][        2:0] read_released,
    output logic [   EPOCH_W-1:0]              last_epoch,
    output logic                               last_advance,
    output logic                               last_running
);
  vgd_atc_epoch #(
      .COUNT_W(COUNT_W),
      .WRITE_PATH(1'b1)
  ) u_epoch (
      .clk(clk),
      .rst_n(rst_n),
      .count_lookup(count_lookup),
      .count_fill(count_fill),
      .count_record(count_record),
      .count_read_lookup(count_read_lookup),
      .count_read_answer(count_read_answer),
      .count_walk(count_walk),
      .release_mem(release_mem),
      .release_mem_epoch(release_mem_epoch),
      .release_up(release_up),
      .release_up_epoch(release_up_epoch),
      .release_record(release_record),
      .release_record_epoch(release_record_epoch),
      .release_read_mem(release_read_mem),
      .release_read_mem_epoch(release_read_mem_epoch),
      .release_read_up(release_read_up),
      .release_read_up_epoch(release_read_up_epoch),
      .release_walk_mem(release_walk_mem),
      .release_walk_mem_epoch(release_walk_mem_epoch),
      .release_walk_up(release_walk_up),
      .release_walk_up_epoch(release_walk_up_epoch),
      .advance(advance),
      .epoch(epoch),
      .epoch_idle(epoch_idle),
      .count(count),
      .read_count(read_count)
  );

  // the counters take the releases of writes and records a cycle after they arrive, so the
  // model applies them a cycle late too
  logic               late_mem;
  logic [EPOCH_W-1:0] late_mem_epoch;
  logic               late_up;
  logic [EPOCH_W-1:0] late_up_epoch;
  logic               late_record;
  logic [EPOCH_W-1:0] late_record_epoch;
  logic [NUM_EPOCHS-1:0][1:0] arriving;
  logic               late_walk_mem;
  logic [EPOCH_W-1:0] late_walk_mem_epoch;
  logic               late_walk_up;
  logic [EPOCH_W-1:0] late_walk_up_epoch;
  logic [NUM_EPOCHS-1:0][1:0] read_arriving;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_mem <= 1'b0;
      late_up <= 1'b0;
      late_record <= 1'b0;
      late_walk_mem <= 1'b0;
      late_walk_up <= 1'b0;
    end else begin
      late_mem <= release_mem;
      late_up <= release_up;
      late_record <= release_record;
      late_walk_mem <= release_walk_mem;
      late_walk_up <= release_walk_up;
    end
    late_walk_mem_epoch <= release_walk_mem_epoch;
    late_walk_up_epoch <= release_walk_up_epoch;
    late_mem_epoch <= release_mem_epoch;
    late_up_epoch <= release_up_epoch;
    late_record_epoch <= release_record_epoch;
  end

  // accesses are counted in the current epoch and released against their own
  always_comb begin
    for (int e = 0; e < NUM_EPOCHS; e++) begin
      logic [1:0] added;
      logic [1:0] read_added;

      added = '0;
      read_added = '0;
      if (epoch == EPOCH_W'(e)) begin
        added = 2'(count_lookup) + 2'(count_fill) + 2'(count_record);
        read_added = 2'(count_read_lookup) + 2'(count_read_answer) + 2'(count_walk);
      end
      released[e] = 2'(late_mem && late_mem_epoch == EPOCH_W'(e))
          + 2'(late_up && late_up_epoch == EPOCH_W'(e))
          + 2'(late_record && late_record_epoch == EPOCH_W'(e));
      arriving[e] = 2'(release_mem && release_mem_epoch == EPOCH_W'(e))
          + 2'(release_up && release_up_epoch == EPOCH_W'(e))
          + 2'(release_record && release_record_epoch == EPOCH_W'(e));
      read_released[e] = 3'(release_read_mem && release_read_mem_epoch == EPOCH_W'(e))
          + 3'(release_read_up && release_read_up_epoch == EPOCH_W'(e))
          + 3'(late_walk_mem && late_walk_mem_epoch == EPOCH_W'(e))
          + 3'(late_walk_up && late_walk_up_epoch == EPOCH_W'(e));
      read_arriving[e] = 2'(release_walk_mem && release_walk_mem_epoch == EPOCH_W'(e))
          + 2'(release_walk_up && release_walk_up_epoch == EPOCH_W'(e));
      outstanding_next[e] = outstanding[e] + MODEL_W'(added) - MODEL_W'(released[e]);
      read_outstanding_next[e] = read_outstanding[e] + MODEL_W'(read_added) - MODEL_W'(read_released[e]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      read_outstanding <= '0;
      last_running <= 1'b0;
    end else begin
      outstanding <= outstanding_next;
      read_outstanding <= read_outstanding_next;
      last_running <= 1'b1;
    end
    last_epoch   <= epoch;
    last_advance <= advance;
  end

`ifdef FORMAL
  localparam logic [MODEL_W-1:0] COUNT_MAX = MODEL_W'((1 << COUNT_W) - 1);

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // only counted accesses are released, and no more are outstanding than a counter holds
  always_comb begin
    if (rst_n) begin
      for (int e = 0; e < NUM_EPOCHS; e++) begin
        assume (MODEL_W'(released[e]) + MODEL_W'(arriving[e]) <= outstanding[e]);
        assume (MODEL_W'(read_released[e]) + MODEL_W'(read_arriving[e]) <= read_outstanding[e]);
        assume (outstanding_next[e] <= COUNT_MAX);
        assume (read_outstanding_next[e] <= COUNT_MAX);
      end
    end
  end

  // every counter equals its outstanding accesses
  always_comb begin
    if (started && rst_n) begin
`ifdef PROP_EPOCH_COUNT
      for (int e = 0; e < NUM_EPOCHS; e++) begin
        assert (MODEL_W'(count[e]) == outstanding[e]);
        assert (MODEL_W'(read_count[e]) == read_outstanding[e]);
        assert (epoch_idle[e] == (outstanding[e] == '0 && read_outstanding[e] == '0));
      end
`endif
    end
  end

  // the epoch moves on only when asked, by one, into an epoch with nothing outstanding
  always_comb begin
    if (started && rst_n && last_running && epoch != last_epoch) begin
`ifdef PROP_EPOCH_ADVANCE
      assert (last_advance);
      assert (epoch == last_epoch + 1'b1);
      assert (outstanding[epoch] == '0);
      assert (read_outstanding[epoch] == '0);
`endif
    end
  end
`endif
endmodule
