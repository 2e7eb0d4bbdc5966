module vgd_formal_slots #(
    parameter  int unsigned WIDTH   = 3,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             first_valid,
    input logic [WIDTH-1:0] first_data,
    input logic             second_valid,
    input logic [WIDTH-1:0] second_data,

    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data,

    output logic [COUNT_W-1:0] count,

    // marks the first or the second push of a cycle to follow through the queue
    input logic [1:0] watch,

    // model of the occupancy and of the watched entry
    output logic [COUNT_W-1:0] model_count,
    output logic               watching,
    output logic [COUNT_W-1:0] ahead,
    output logic [  WIDTH-1:0] watched_data
);
  logic pop;
  logic [COUNT_W-1:0] pushes;
  logic watch_first;
  logic watch_second;

  vgd_inb_slot_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .first_valid(first_valid),
      .first_data(first_data),
      .second_valid(second_valid),
      .second_data(second_data),
      .pop_valid(pop_valid),
      .pop_ready(pop_ready),
      .pop_data(pop_data),
      .count(count)
  );

  assign pop = pop_valid && pop_ready;
  assign pushes = COUNT_W'(first_valid) + COUNT_W'(second_valid);
  assign watch_first = !watching && watch[0] && first_valid;
  assign watch_second = !watching && !watch_first && watch[1] && second_valid;

  // the second push of a cycle queues behind the first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
      watching <= 1'b0;
      ahead <= '0;
      watched_data <= '0;
    end else begin
      model_count <= model_count + pushes - COUNT_W'(pop);
      if (watch_first) begin
        watching <= 1'b1;
        ahead <= model_count - COUNT_W'(pop);
        watched_data <= first_data;
      end else if (watch_second) begin
        watching <= 1'b1;
        ahead <= model_count - COUNT_W'(pop) + COUNT_W'(first_valid);
        watched_data <= second_data;
      end else if (watching && pop) begin
        if (ahead == '0) watching <= 1'b0;
        else ahead <= ahead - 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // each slot is queued at most once, so the pushes never pass the depth
  always_comb begin
    if (rst_n) assume ((COUNT_W + 1)'(model_count) + (COUNT_W + 1)'(pushes) <= (COUNT_W + 1)'(DEPTH)
        + (COUNT_W + 1)'(pop));
  end

  always_comb begin
    if (started && rst_n) begin
`ifdef PROP_SLOT_ORDER
      assert (count == model_count);
      assert (pop_valid == (model_count != '0));
      if (watching && ahead == '0) assert (pop_valid && pop_data == watched_data);
`endif
    end
  end
`endif
endmodule
