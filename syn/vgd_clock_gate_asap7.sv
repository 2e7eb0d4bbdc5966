module vgd_clock_gate (
    input  logic clk_in,
    input  logic enable,
    input  logic test_enable,
    output logic clk_out
);
  // the platform bars ICG cells from free use, so the gate is placed by hand
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_in),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(clk_out)
  );
endmodule
