// Assertions on the shared PI datapath, bound into lm_limit_pi.

module lm_limit_pi_chk #(
    parameter int unsigned STATE_W   = 32,
    parameter int unsigned SUM_W     = 35,
    parameter int unsigned RANGE_W   = 16,
    parameter int unsigned FRAC_W    = 16,
    parameter int unsigned ERR_RAW_W = 27,
    parameter int unsigned ERR_W     = 24
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        sat_valid,
    input logic signed [ERR_RAW_W-1:0] sat_raw_error,
    input logic signed [ERR_RAW_W-1:0] sat_band_high,
    input logic signed [ERR_RAW_W-1:0] sat_band_above,
    input logic signed [ERR_RAW_W-1:0] sat_settle,
    input logic                        sat_deadband,
    input logic signed [ERR_RAW_W-1:0] sat_far,
    input logic                        sat_chase_in,
    input logic signed [    ERR_W-1:0] sat_error,
    input logic                        sat_chase_out,
    input logic                        sat_approach_out,
    input logic                        track_valid,
    input logic signed [    SUM_W-1:0] track_value,
    input logic signed [    SUM_W-1:0] track_low,
    input logic signed [    SUM_W-1:0] track_high,
    input logic                        track_below,
    input logic                        track_above,
    input logic                        wb_valid,
    input logic        [  STATE_W-1:0] wb_state,
    input logic        [  RANGE_W-1:0] wb_range
);

  logic in_band;
  logic chasing;

  assign in_band = (sat_raw_error < sat_band_high) && (sat_raw_error > -sat_band_above);
  assign chasing = sat_chase_in && (sat_raw_error < -sat_settle);

  // DEAD BAND AND CHASE
  a_band_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    sat_valid && in_band && !chasing |-> sat_error == '0);

  a_error_sign :
  assert property (@(posedge clk) disable iff (!rst_n)
    sat_valid && !(in_band && !chasing) |->
        (sat_error < 0) == (sat_raw_error < 0) && (sat_error <= 0 || sat_raw_error > 0));

  // A current loop more than a quarter of its setpoint below it approaches.
  // An approaching loop is a current loop below its band, and it integrates
  // between 0 and half its distance to the lower band edge.
  a_approach_below_band :
  assert property (@(posedge clk) disable iff (!rst_n)
    sat_valid && sat_approach_out |-> sat_deadband && (sat_raw_error >= sat_band_high));

  a_approach_far :
  assert property (@(posedge clk) disable iff (!rst_n)
    sat_valid && sat_deadband && (sat_raw_error > sat_far) |-> sat_approach_out);

  a_approach_half_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
    sat_valid && sat_approach_out |->
        sat_error >= 0 && (ERR_RAW_W + 1)'(sat_error) * 2
        <= (ERR_RAW_W + 1)'(sat_raw_error - sat_band_high));

  a_chase_direction :
  assert property (@(posedge clk) disable iff (!rst_n)
    sat_valid |-> sat_chase_out == (sat_error < 0));

  // STATE BOUNDS
  a_tracking_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_valid |-> track_value >= track_low && track_value <= track_high);

  a_saturation :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_valid |-> SUM_W'(wb_state) <= (SUM_W'(wb_range) << FRAC_W));

  // COVER POINTS
  c_chase_inside :
  cover property (@(posedge clk) disable iff (!rst_n) sat_valid && in_band && chasing);

  c_approach_halved :
  cover property (@(posedge clk) disable iff (!rst_n)
    sat_valid && sat_approach_out && (sat_raw_error > sat_band_high + 1) && (sat_error > 0));

  c_chase_ends :
  cover property (@(posedge clk) disable iff (!rst_n)
    sat_valid && in_band && sat_chase_in && !chasing);

  c_track_low :
  cover property (@(posedge clk) disable iff (!rst_n) track_valid && track_below);

  c_track_high :
  cover property (@(posedge clk) disable iff (!rst_n) track_valid && track_above);

endmodule
