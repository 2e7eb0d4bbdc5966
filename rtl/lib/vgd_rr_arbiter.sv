module vgd_rr_arbiter #(
    parameter  int unsigned WIDTH   = 4,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [  WIDTH-1:0] request,
    input  logic               advance,
    output logic [  WIDTH-1:0] grant,
    output logic [INDEX_W-1:0] grant_index,
    output logic               grant_valid
);
  logic [WIDTH-1:0] above_last;
  logic [WIDTH-1:0] masked;
  logic [WIDTH-1:0] pick_from;

  // requests above the last grant go first
  assign masked = request & above_last;
  assign pick_from = (masked != '0) ? masked : request;
  assign grant = pick_from & (~pick_from + 1'b1);
  assign grant_valid = (request != '0);

  always_comb begin
    grant_index = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (grant[i]) grant_index = INDEX_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_last <= '1;
    end else if (advance && grant_valid) begin
      above_last <= ~((grant << 1) - 1'b1);
    end
  end
endmodule
