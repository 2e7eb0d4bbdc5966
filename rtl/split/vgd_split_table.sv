module vgd_split_table #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                     write,
    input logic [$clog2(DEPTH)-1:0] write_addr,
    input logic [        WIDTH-1:0] write_data,

    input  logic                     read,
    input  logic [$clog2(DEPTH)-1:0] read_addr,
    output logic [        WIDTH-1:0] read_data
);
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  // write stage at the memory inputs
  logic staged;
  logic [ADDR_W-1:0] staged_addr;
  logic [WIDTH-1:0] staged_data;

  always_ff @(posedge clk) begin
    if (!rst_n) staged <= 1'b0;
    else staged <= write;
  end

  always_ff @(posedge clk) begin
    if (write) begin
      staged_addr <= write_addr;
      staged_data <= write_data;
    end
  end

  // there is no forwarding, a row read in the cycle after its write returns the old row
  vgd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .write(staged),
      .write_addr(staged_addr),
      .write_data(staged_data),
      .read(read),
      .read_addr(read_addr),
      .read_data(read_data)
  );
endmodule
