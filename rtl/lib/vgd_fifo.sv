module vgd_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic             clk,
    input  logic             rst_n,

    input  logic             push_valid,
    output logic             push_ready,
    input  logic [WIDTH-1:0] push_data,

    output logic             pop_valid,
    input  logic             pop_ready,
    output logic [WIDTH-1:0] pop_data,

    output logic [$clog2(DEPTH+1)-1:0] count
);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] storage[DEPTH];
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic [COUNT_W-1:0] used;
  logic push;
  logic pop;

  assign push_ready = (used != COUNT_W'(DEPTH));
  assign pop_valid = (used != '0);
  // read_ptr wraps at DEPTH - 1, so the zero past the last entry is never popped
  assign pop_data = (32'(read_ptr) < DEPTH) ? storage[read_ptr] : '0;
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;
  assign count = used;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) next_ptr = '0;
    else next_ptr = ptr + 1'b1;
  endfunction

  // pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      used <= '0;
    end else begin
      if (push) write_ptr <= next_ptr(write_ptr);
      if (pop) read_ptr <= next_ptr(read_ptr);
      if (push && !pop) used <= used + 1'b1;
      else if (pop && !push) used <= used - 1'b1;
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (push) storage[write_ptr] <= push_data;
  end
endmodule
