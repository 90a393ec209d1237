// Assertions on one core's stretch hold and staged throttle release.

module lm_droop_core_chk
  import lm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  droop_en,
    input logic [           7:0] stretch_hold,
    input logic [   CYCLE_W-1:0] ramp_dwell,
    input logic [NUM_LEVELS-1:0] level_d,
    input logic [NUM_LEVELS-1:0] level_q,
    input logic                  stretch_q,
    input logic [THROTTLE_W-1:0] ramp_q,
    input logic [   CYCLE_W-1:0] dwell_q,
    input logic [THROTTLE_W-1:0] target,
    input logic [THROTTLE_W-1:0] alert_level_q
);

  localparam int unsigned LEN_W = 9;

  // HISTORY
  logic                  past_valid_q;
  logic [     LEN_W-1:0] length_q;
  logic                  must_stretch_q;
  logic                  level2_q;
  logic                  enabled_q;
  logic                  dwelling_q;
  logic [THROTTLE_W-1:0] ramp_past_q;
  logic [THROTTLE_W-1:0] target_q;
  logic                  raise_q;
  logic [           7:0] hold_start_q;  // stretch_hold seen when the stretch started
  logic [THROTTLE_W-1:0] alert_past_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      length_q     <= '0;
    end else begin
      past_valid_q <= 1'b1;
      if (!stretch_q) begin
        length_q <= '0;
      end else if (length_q != '1) begin
        length_q <= length_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    must_stretch_q <= droop_en && stretch_q && ((LEN_W + 1)'(length_q) + 1'b1 < (LEN_W + 1)'(hold_start_q));
    if (!stretch_q) begin
      hold_start_q <= stretch_hold;
    end
    level2_q <= droop_en && level_d[1];
    enabled_q <= droop_en;
    dwelling_q     <= droop_en && ramp_q > target && (level_d & ~level_q) == '0
        && (CYCLE_W + 1)'(dwell_q) + 1'b1 < (CYCLE_W + 1)'(ramp_dwell);
    ramp_past_q <= ramp_q;
    alert_past_q <= alert_level_q;
    target_q <= target;
    raise_q <= droop_en && target >= ramp_q;
  end

  // STRETCH
  a_stretch_min :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && must_stretch_q |-> stretch_q);

  a_stretch_on_level :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && level2_q |-> stretch_q);

  // RAMP
  a_ramp_dwell :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && dwelling_q |-> ramp_q == ramp_past_q);

  a_ramp_down_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && enabled_q |-> ramp_q >= ramp_past_q || ramp_q == ramp_past_q - 1'b1);

  a_ramp_up_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && enabled_q |-> ramp_q <= ramp_past_q || ramp_q == target_q);

  a_ramp_reaches_target :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q && raise_q |-> ramp_q == target_q);

  // The ramp never sits below the alert level of the cycle before, whatever
  // the enables, so a cleared trip leaves through the ramp.
  a_ramp_alert_floor :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid_q |-> ramp_q >= alert_past_q);

  // COVER POINTS
  c_ramp_from_alert :
  cover property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && alert_level_q == '0 && ramp_q == alert_past_q && alert_past_q != '0);

  c_stretch_hold :
  cover property (@(posedge clk) disable iff (!rst_n) past_valid_q && must_stretch_q && !level2_q);

  c_ramp_dwell :
  cover property (@(posedge clk) disable iff (!rst_n) past_valid_q && dwelling_q);

  c_ramp_step_down :
  cover property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && enabled_q && ramp_past_q != '0 && ramp_q == ramp_past_q - 1'b1);

endmodule
