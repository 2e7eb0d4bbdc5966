module vgd_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [WIDTH-1:0]         write_data,
    output logic [WIDTH-1:0]         read_data
);
  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) storage[addr] <= write_data;
      else read_data <= storage[addr];
    end
  end
endmodule
