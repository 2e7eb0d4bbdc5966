module vgd_formal_slots_checker #(
    parameter  int unsigned WIDTH   = 3,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             first_valid,
    input logic             second_valid,
    input logic             pop_valid,
    input logic             pop_ready,
    input logic [WIDTH-1:0] pop_data,
    input logic [COUNT_W-1:0] count,

    input logic [COUNT_W-1:0] model_count,
    input logic               watching,
    input logic [COUNT_W-1:0] ahead,
    input logic [  WIDTH-1:0] watched_data
);
  // each slot is queued at most once, so the pushes never pass the depth
  env_slots_depth :
  assume property (@(posedge clk) disable iff (!rst_n) (COUNT_W + 1)'(model_count) + (COUNT_W + 1)'(first_valid)
      + (COUNT_W + 1)'(second_valid) <= (COUNT_W + 1)'(DEPTH) + (COUNT_W + 1)'(pop_valid && pop_ready));

  // slot_order
  slot_order_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count && pop_valid == (model_count != '0));

  slot_order_head :
  assert property (@(posedge clk) disable iff (!rst_n) watching && ahead == '0
      |-> pop_valid && pop_data == watched_data);
endmodule
