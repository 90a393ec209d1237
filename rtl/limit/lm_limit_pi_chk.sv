// Assertions on the shared PI datapath, bound into lm_limit_pi.

module lm_limit_pi_chk #(
    parameter int unsigned STATE_W = 32,
    parameter int unsigned SUM_W   = 35,
    parameter int unsigned RANGE_W = 16,
    parameter int unsigned FRAC_W  = 16
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      track_valid,
    input logic signed [  SUM_W-1:0] track_value,
    input logic signed [  SUM_W-1:0] track_low,
    input logic signed [  SUM_W-1:0] track_high,
    input logic                      track_below,
    input logic                      track_above,
    input logic                      wb_valid,
    input logic        [STATE_W-1:0] wb_state,
    input logic        [RANGE_W-1:0] wb_range
);

  a_tracking_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_valid |-> track_value >= track_low && track_value <= track_high);

  a_saturation :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_valid |-> SUM_W'(wb_state) <= (SUM_W'(wb_range) << FRAC_W));

  // COVER POINTS
  c_track_low :
  cover property (@(posedge clk) disable iff (!rst_n) track_valid && track_below);

  c_track_high :
  cover property (@(posedge clk) disable iff (!rst_n) track_valid && track_above);

endmodule
