module vgd_formal_fifo_checker #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic               push_ready,
    input logic               pop_valid,
    input logic [  WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count,

    input logic [COUNT_W-1:0] model_count,
    input logic               watching,
    input logic [COUNT_W-1:0] ahead,
    input logic [  WIDTH-1:0] watched_data
);
  // fifo_order
  fifo_order_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count
      && pop_valid == (model_count != '0) && push_ready == (model_count != COUNT_W'(DEPTH)));

  fifo_order_head :
  assert property (@(posedge clk) disable iff (!rst_n) watching && ahead == '0
      |-> pop_valid && pop_data == watched_data);
endmodule
