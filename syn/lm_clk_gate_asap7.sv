// Clock gate mapped onto the ASAP7 integrated clock-gate cell.

module lm_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_mode,
    output logic clk_gated
);

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_mode),
      .GCLK(clk_gated)
  );

endmodule
