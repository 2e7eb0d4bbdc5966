module vgd_formal_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,

    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data,

    output logic [COUNT_W-1:0] count,

    // marks one push to follow through the fifo
    input logic watch,

    // model of the occupancy and of the watched entry
    output logic [COUNT_W-1:0] model_count,
    output logic               watching,
    output logic [COUNT_W-1:0] ahead,
    output logic [  WIDTH-1:0] watched_data
);
  logic push;
  logic pop;
  logic watch_start;

  vgd_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data(push_data),
      .pop_valid(pop_valid),
      .pop_ready(pop_ready),
      .pop_data(pop_data),
      .count(count)
  );

  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;
  assign watch_start = watch && push && !watching;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
      watching <= 1'b0;
      ahead <= '0;
      watched_data <= '0;
    end else begin
      model_count <= model_count + COUNT_W'(push) - COUNT_W'(pop);
      if (watch_start) begin
        watching <= 1'b1;
        ahead <= model_count - COUNT_W'(pop);
        watched_data <= push_data;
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

  // occupancy, full and empty follow the pushes and pops
  always_comb begin
    if (started && rst_n) begin
`ifdef PROP_FIFO_ORDER
      assert (count == model_count);
      assert (pop_valid == (model_count != '0));
      assert (push_ready == (model_count != COUNT_W'(DEPTH)));
`endif
    end
  end

  // the watched entry reaches the head after exactly the entries ahead of it, with its data
  always_comb begin
    if (started && rst_n && watching && ahead == '0) begin
`ifdef PROP_FIFO_ORDER
      assert (pop_valid);
      assert (pop_data == watched_data);
`endif
    end
  end
`endif
endmodule
