// Power window filter with 20 fraction bits and a first-sample load.

module lm_limit_ewma
  import lm_pkg::*;
#(
    parameter int unsigned FRAC_W  = 20,
    parameter int unsigned SHIFT_W = 5
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               load,
    input  logic               update_en,
    input  logic [SHIFT_W-1:0] shift,
    input  logic [POWER_W-1:0] power,
    output logic [POWER_W-1:0] average
);

  localparam int unsigned STATE_W = POWER_W + FRAC_W;
  localparam int unsigned DIFF_W = STATE_W + 1;
  localparam int unsigned LOW_W = STATE_W / 2;
  localparam int unsigned HIGH_W = STATE_W - LOW_W;

  logic        [STATE_W-1:0] state_q;
  logic                      borrow;
  logic        [ FRAC_W-1:0] diff_frac;
  logic signed [  POWER_W:0] diff_int;
  logic signed [ DIFF_W-1:0] diff_q;
  logic        [STATE_W-1:0] step_q;
  logic        [    LOW_W:0] low_d;
  logic        [    LOW_W:0] low_q;
  logic        [ HIGH_W-1:0] high_d;
  logic        [STATE_W-1:0] state_d;

  // DIFFERENCE
  // The sample has no fraction bits, so the fraction of the difference is a
  // negation and the integer part a 25-bit subtract with the borrow.
  assign borrow = |state_q[FRAC_W-1:0];
  assign diff_frac = -state_q[FRAC_W-1:0];
  assign diff_int = $signed({1'b0, power} - {1'b0, average} - {{POWER_W{1'b0}}, borrow});

  // The difference, step and low half are loaded in every cycle of the pass.
  // Each is read only in the step after the one that forms it, and the state
  // and sample hold still until the update, so they need no enable.
  always_ff @(posedge clk) begin
    diff_q <= $signed({diff_int, diff_frac});
  end

  // SCALED STEP
  always_ff @(posedge clk) begin
    step_q <= STATE_W'($unsigned(diff_q >>> shift));
  end

  // STATE UPDATE, LOW HALF
  assign low_d = (LOW_W + 1)'(state_q[LOW_W-1:0]) + (LOW_W + 1)'(step_q[LOW_W-1:0]);

  always_ff @(posedge clk) begin
    low_q <= low_d;
  end

  // STATE UPDATE, HIGH HALF
  // The sum always lies between the old state and the sample, so the step is
  // added modulo the state width.
  assign high_d = state_q[STATE_W-1:LOW_W] + $unsigned(
      step_q[STATE_W-1:LOW_W]
  ) + HIGH_W'(low_q[LOW_W]);

  always_comb begin
    state_d = state_q;
    if (clear) begin
      state_d = '0;
    end else if (update_en) begin
      if (load) begin
        state_d = {power, FRAC_W'(0)};
      end else begin
        state_d = {high_d, low_q[LOW_W-1:0]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else if (clear || update_en) begin
      state_q <= state_d;
    end
  end

  assign average = state_q[STATE_W-1:FRAC_W];

endmodule
