module vgd_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] write_addr,
    input  logic [WIDTH-1:0]         write_data,
    input  logic                     read,
    input  logic [$clog2(DEPTH)-1:0] read_addr,
    output logic [WIDTH-1:0]         read_data
);
  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge clk) begin
    if (write) storage[write_addr] <= write_data;
  end

  // a read of the address being written returns the old contents
  always_ff @(posedge clk) begin
    if (read) read_data <= storage[read_addr];
  end
endmodule
