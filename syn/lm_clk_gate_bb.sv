// Black-box view of the clock gate for elaboration checks.

(* blackbox *)
module lm_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_mode,
    output logic clk_gated
);
endmodule
