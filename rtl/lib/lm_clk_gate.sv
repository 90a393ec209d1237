// Integrated clock gate, behavioural model for simulation.

module lm_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_mode,
    output logic clk_gated
);

  logic en_latched;

  // Enable latch, transparent low
  always_latch begin
    if (!clk) begin
      en_latched = en | test_mode;
    end
  end

  assign clk_gated = clk & en_latched;

endmodule
