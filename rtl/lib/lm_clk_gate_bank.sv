// Bank of clock gates, one per enable, all held open by the gate reset.

module lm_clk_gate_bank #(
    parameter int unsigned NUM_GATES = 1
) (
    input  logic                 clk,
    input  logic                 test_mode,
    input  logic                 gate_reset,
    input  logic [NUM_GATES-1:0] en,
    output logic [NUM_GATES-1:0] clk_gated
);

  for (genvar g = 0; g < NUM_GATES; g++) begin : g_gate
    lm_clk_gate u_gate (
        .clk      (clk),
        .en       (en[g] || gate_reset),
        .test_mode(test_mode),
        .clk_gated(clk_gated[g])
    );
  end

endmodule
