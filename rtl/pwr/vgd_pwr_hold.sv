module vgd_pwr_hold (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        quiet,
    input  logic        restart,
    input  logic [15:0] hysteresis,
    output logic        expired
);
  logic [15:0] count;
  logic        waiting;

  assign waiting = count < hysteresis;
  assign expired = quiet && !waiting;

  // quiet cycles seen so far, saturating at the hysteresis
  always_ff @(posedge clk) begin
    if (!rst_n || !quiet || restart) count <= '0;
    else if (waiting) count <= count + 16'd1;
  end
endmodule
