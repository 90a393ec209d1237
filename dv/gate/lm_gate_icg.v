// Functional model of the ASAP7 integrated clock gate for gate-level runs.

// The liberty gives this cell as a statetable, which yosys does not read, so
// its function is written out here. The enable is latched while the clock is
// low and gates the next high phase.
module ICGx1_ASAP7_75t_R (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);

  reg enable_latched;

  always @(CLK or ENA or SE) begin
    if (!CLK) begin
      enable_latched = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_latched;

endmodule
