module vgd_sgl_pick #(
    parameter  int unsigned WIDTH   = 32,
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
  // The round robin of the library arbiter, written with prefix ORs in place of its increment and
  // decrement and with the index encoded as an OR. Synthesis built those as ripple chains of up to 32
  // cells in the walker's slot picks.
  logic [WIDTH-1:0] above_last;
  logic [WIDTH-1:0] masked;
  logic [WIDTH-1:0] masked_first;
  logic [WIDTH-1:0] request_first;

  // bit i is set when any bit up to i is
  function automatic logic [WIDTH-1:0] reach(logic [WIDTH-1:0] bits);
    logic [WIDTH-1:0] seen;
    seen = bits;
    for (int span = 1; span < WIDTH; span = span * 2) begin
      for (int i = WIDTH - 1; i >= span; i--) seen[i] = seen[i] | seen[i-span];
    end
    return seen;
  endfunction

  assign masked = request & above_last;
  assign masked_first = masked & ~(reach(masked) << 1);
  assign request_first = request & ~(reach(request) << 1);
  assign grant = (masked != '0) ? masked_first : request_first;
  assign grant_valid = (request != '0);

  always_comb begin
    grant_index = '0;
    for (int i = 0; i < WIDTH; i++) grant_index = grant_index | (grant[i] ? INDEX_W'(i) : '0);
  end

  // requests above the last grant go first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_last <= '1;
    end else if (advance && grant_valid) begin
      above_last <= reach(grant) << 1;
    end
  end
endmodule
