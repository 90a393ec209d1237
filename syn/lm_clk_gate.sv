// Integrated clock gate, mapped to the ASAP7 clock-gate cell for synthesis.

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
