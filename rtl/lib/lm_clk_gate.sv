// Integrated clock gate, behavioural model for simulation.

module lm_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_mode,
    output logic clk_gated
);

  logic en_latched;

  // Latch transparent while the clock is low, so the enable cannot glitch the
  // gated clock during the high phase.
  always_latch begin
    if (!clk) begin
      en_latched = en | test_mode;
    end
  end

  assign clk_gated = clk & en_latched;

endmodule
