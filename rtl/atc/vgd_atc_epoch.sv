module vgd_atc_epoch
  import vgd_pkg::*;
#(
    parameter int unsigned COUNT_W = 16,
    parameter bit WRITE_PATH = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic count_lookup,
    input logic count_fill,
    input logic count_record,
    input logic count_read_lookup,
    input logic count_read_answer,
    input logic count_walk,

    input  logic               release_mem,
    input  logic [EPOCH_W-1:0] release_mem_epoch,
    input  logic               release_up,
    input  logic [EPOCH_W-1:0] release_up_epoch,
    input  logic               release_record,
    input  logic [EPOCH_W-1:0] release_record_epoch,
    input  logic               release_read_mem,
    input  logic [EPOCH_W-1:0] release_read_mem_epoch,
    input  logic               release_read_up,
    input  logic [EPOCH_W-1:0] release_read_up_epoch,
    input  logic               release_walk_mem,
    input  logic [EPOCH_W-1:0] release_walk_mem_epoch,
    input  logic               release_walk_up,
    input  logic [EPOCH_W-1:0] release_walk_up_epoch,
    output logic               release_pending,

    input  logic                               advance,
    output logic [   EPOCH_W-1:0]              epoch,
    output logic [NUM_EPOCHS-1:0]              epoch_idle,
    output logic [NUM_EPOCHS-1:0][COUNT_W-1:0] count,
    output logic [NUM_EPOCHS-1:0][COUNT_W-1:0] read_count
);
  logic [EPOCH_W-1:0] next_epoch;
  logic [NUM_EPOCHS-1:0][1:0] arriving;
  logic [NUM_EPOCHS-1:0][COUNT_W-1:0] held;
  logic [NUM_EPOCHS-1:0][1:0] read_arriving;
  logic [NUM_EPOCHS-1:0][COUNT_W-1:0] read_held;
  logic release_mem_late;
  logic [EPOCH_W-1:0] release_mem_late_epoch;
  logic release_up_late;
  logic [EPOCH_W-1:0] release_up_late_epoch;
  logic release_record_late;
  logic [EPOCH_W-1:0] release_record_late_epoch;
  logic release_walk_mem_late;
  logic [EPOCH_W-1:0] release_walk_mem_late_epoch;
  logic release_walk_up_late;
  logic [EPOCH_W-1:0] release_walk_up_late_epoch;

  // releases arrive late from the inbound router, so they reach the counters a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_mem_late <= 1'b0;
      release_up_late <= 1'b0;
      release_record_late <= 1'b0;
      release_walk_mem_late <= 1'b0;
      release_walk_up_late <= 1'b0;
    end else begin
      release_mem_late <= release_mem;
      release_up_late <= release_up;
      release_record_late <= release_record;
      release_walk_mem_late <= release_walk_mem;
      release_walk_up_late <= release_walk_up;
    end
  end

  always_ff @(posedge clk) begin
    release_mem_late_epoch <= release_mem_epoch;
    release_up_late_epoch <= release_up_epoch;
    release_record_late_epoch <= release_record_epoch;
    release_walk_mem_late_epoch <= release_walk_mem_epoch;
    release_walk_up_late_epoch <= release_walk_up_epoch;
  end

  assign release_pending = release_mem_late || release_up_late || release_record_late || release_walk_mem_late
      || release_walk_up_late;

  assign next_epoch = epoch + 1'b1;

  for (genvar e = 0; e < NUM_EPOCHS; e++) begin : g_idle
    assign epoch_idle[e] = (held[e] == '0) && (arriving[e] == '0) && (read_held[e] == '0)
        && (read_arriving[e] == '0);
  end

  // current epoch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch <= '0;
    end else if (advance && epoch_idle[next_epoch]) begin
      epoch <= next_epoch;
    end
  end

  // outstanding accesses per epoch
  // The counts come from the tag compare late in the cycle, so they are registered before they
  // reach the adders. The idle test and the count seen outside add the registered counts back,
  // so an access is visible there from the cycle after its read, as if it had been added then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arriving <= '0;
      held <= '0;
    end else begin
      for (int e = 0; e < NUM_EPOCHS; e++) begin
        logic [1:0] decrements;

        arriving[e] <= (epoch == EPOCH_W'(e))
            ? 2'(count_lookup) + 2'(count_fill) + 2'(count_record) : 2'd0;
        decrements = 2'(release_mem_late && (release_mem_late_epoch == EPOCH_W'(e)))
            + 2'(release_up_late && (release_up_late_epoch == EPOCH_W'(e)))
            + 2'(release_record_late && (release_record_late_epoch == EPOCH_W'(e)));
        held[e] <= held[e] + COUNT_W'(arriving[e]) - COUNT_W'(decrements);
      end
    end
  end

  for (genvar e = 0; e < NUM_EPOCHS; e++) begin : g_count
    assign count[e] = held[e] + COUNT_W'(arriving[e]);
  end

  // Reads (the write path's source reads and the walker's segment reads) have counters of their
  // own, which keeps the adders of the inbound counters off the longer sum. The write-path terms
  // are constant in the read-only build. Their counts come from the second-stage compare and are
  // registered as the inbound ones are.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_arriving <= '0;
      read_held <= '0;
    end else begin
      for (int e = 0; e < NUM_EPOCHS; e++) begin
        logic [2:0] decrements;

        read_arriving[e] <= (epoch == EPOCH_W'(e))
            ? 2'(WRITE_PATH && count_read_lookup) + 2'(WRITE_PATH && count_read_answer) + 2'(count_walk) : 2'd0;
        decrements = 3'(WRITE_PATH && release_read_mem && (release_read_mem_epoch == EPOCH_W'(e)))
            + 3'(WRITE_PATH && release_read_up && (release_read_up_epoch == EPOCH_W'(e)))
            + 3'(release_walk_mem_late && (release_walk_mem_late_epoch == EPOCH_W'(e)))
            + 3'(release_walk_up_late && (release_walk_up_late_epoch == EPOCH_W'(e)));
        read_held[e] <= read_held[e] + COUNT_W'(read_arriving[e]) - COUNT_W'(decrements);
      end
    end
  end

  for (genvar e = 0; e < NUM_EPOCHS; e++) begin : g_read_count
    assign read_count[e] = read_held[e] + COUNT_W'(read_arriving[e]);
  end
endmodule
