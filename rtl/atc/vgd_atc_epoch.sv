module vgd_atc_epoch
  import vgd_pkg::*;
#(
    parameter int unsigned COUNT_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic count_lookup,
    input logic count_fill,
    input logic count_record,

    input logic               release_mem,
    input logic [EPOCH_W-1:0] release_mem_epoch,
    input logic               release_up,
    input logic [EPOCH_W-1:0] release_up_epoch,
    input logic               release_record,
    input logic [EPOCH_W-1:0] release_record_epoch,

    input  logic                               advance,
    output logic [   EPOCH_W-1:0]              epoch,
    output logic [NUM_EPOCHS-1:0]              epoch_idle,
    output logic [NUM_EPOCHS-1:0][COUNT_W-1:0] count
);
  logic [EPOCH_W-1:0] next_epoch;

  assign next_epoch = epoch + 1'b1;

  for (genvar e = 0; e < NUM_EPOCHS; e++) begin : g_idle
    assign epoch_idle[e] = (count[e] == '0);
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
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      for (int e = 0; e < NUM_EPOCHS; e++) begin
        logic [1:0] increments;
        logic [1:0] decrements;

        increments = '0;
        decrements = '0;
        if (epoch == EPOCH_W'(e)) begin
          increments = 2'(count_lookup) + 2'(count_fill) + 2'(count_record);
        end
        decrements = 2'(release_mem && (release_mem_epoch == EPOCH_W'(e)))
            + 2'(release_up && (release_up_epoch == EPOCH_W'(e)))
            + 2'(release_record && (release_record_epoch == EPOCH_W'(e)));
        count[e] <= count[e] + COUNT_W'(increments) - COUNT_W'(decrements);
      end
    end
  end
endmodule
