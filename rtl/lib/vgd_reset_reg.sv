module vgd_reset_reg (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n,
    output logic running
);
  // the flop is the reset itself, so it has no reset of its own; a held rst_in_n clears it
  // within one edge
  always_ff @(posedge clk) begin
    rst_out_n <= rst_in_n;
  end

  // set at the first edge out of reset, so that no ready is high until then
  always_ff @(posedge clk) begin
    if (!rst_out_n) running <= 1'b0;
    else running <= 1'b1;
  end
endmodule
