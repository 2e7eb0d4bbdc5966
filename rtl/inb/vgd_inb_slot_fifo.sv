module vgd_inb_slot_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 256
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

    output logic [$clog2(DEPTH+1)-1:0] count
);
  localparam int unsigned PTR_W = $clog2(DEPTH);

  // depth power of two; two pushes in one cycle take consecutive entries
  logic [WIDTH-1:0] storage[DEPTH];
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] second_ptr;
  logic pop;
  logic [$clog2(DEPTH+1)-1:0] count_base;

  assign pop_valid = count != '0;
  assign pop_data = storage[read_ptr];
  assign pop = pop_valid && pop_ready;
  assign second_ptr = first_valid ? write_ptr + 1'b1 : write_ptr;

  // the second push arrives late, so it only chooses between two finished sums
  assign count_base = count + ($clog2(DEPTH + 1))'(first_valid) - ($clog2(DEPTH + 1))'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      write_ptr <= write_ptr + PTR_W'(first_valid) + PTR_W'(second_valid);
      if (pop) read_ptr <= read_ptr + 1'b1;
      count <= second_valid ? count_base + 1'b1 : count_base;
    end
  end

  always_ff @(posedge clk) begin
    if (first_valid) storage[write_ptr] <= first_data;
    if (second_valid) storage[second_ptr] <= second_data;
  end
endmodule
