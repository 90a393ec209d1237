// Per-core droop levels, stretch timer, staged throttle release and output flops.

module lm_droop_core
  import lm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           droop_en,
    input  logic                           protect_q,
    input  logic                           droop_en_q,
    input  lm_droop_cfg_t                  cfg,
    input  logic          [NUM_LEVELS-1:0] set_s1,
    input  logic          [NUM_LEVELS-1:0] hold_s1,
    input  logic          [NUM_LEVELS-1:0] rail_set_s1,
    input  logic          [NUM_LEVELS-1:0] rail_hold_s1,
    input  logic          [THROTTLE_W-1:0] therm_level_q,
    input  logic          [THROTTLE_W-1:0] safe_level_q,
    input  logic          [THROTTLE_W-1:0] alert_level_q,
    output logic          [NUM_LEVELS-1:0] level_d,
    output logic                           stretch_d,
    output logic                           stretch_q,
    output logic                           stretch_s2,
    output logic          [THROTTLE_W-1:0] throttle_s3
);

  localparam int unsigned HOLD_W = 8;
  localparam int unsigned DWELL_W = CYCLE_W;

  // LEVELS
  logic [NUM_LEVELS-1:0] level_q;

  assign level_d = {NUM_LEVELS{droop_en}}
      & (set_s1 | rail_set_s1 | (level_q & (hold_s1 | rail_hold_s1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      level_q <= level_d;
    end
  end

  // STRETCH
  logic [HOLD_W-1:0] hold_left_q;
  logic [HOLD_W-1:0] hold_left_d;

  always_comb begin
    if (!droop_en) begin
      stretch_d   = 1'b0;
      hold_left_d = '0;
    end else if (!stretch_q) begin
      stretch_d   = level_d[1];
      hold_left_d = (level_d[1] && cfg.stretch_hold != '0) ? cfg.stretch_hold - 1'b1 : '0;
    end else begin
      stretch_d   = level_d[1] || (hold_left_q != '0);
      hold_left_d = (hold_left_q != '0) ? hold_left_q - 1'b1 : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stretch_q   <= 1'b0;
      hold_left_q <= '0;
    end else begin
      stretch_q   <= stretch_d;
      hold_left_q <= hold_left_d;
    end
  end

  // THROTTLE RAMP
  logic [THROTTLE_W-1:0] target;
  logic [THROTTLE_W-1:0] target_l1;
  logic [THROTTLE_W-1:0] target_l2;
  logic                  rise;
  logic [THROTTLE_W-1:0] ramp_q;
  logic [THROTTLE_W-1:0] ramp_d;
  logic [   DWELL_W-1:0] dwell_q;
  logic [   DWELL_W-1:0] dwell_d;

  logic [THROTTLE_W-1:0] target_droop;

  assign target_l1    = level_d[0] ? cfg.throttle_l1 : '0;
  assign target_l2    = level_d[1] ? cfg.throttle_l2 : '0;
  assign target_droop = (target_l1 > target_l2) ? target_l1 : target_l2;
  assign target       = (alert_level_q > target_droop) ? alert_level_q : target_droop;
  assign rise         = (level_d & ~level_q) != '0;

  // The ramp keeps running with the droop response off, so an alert level
  // still leaves through it. Only the cycle that switches the response off
  // drops the droop part at once.
  always_comb begin
    if (!droop_en && droop_en_q) begin
      ramp_d  = alert_level_q;
      dwell_d = '0;
    end else if (target >= ramp_q || rise) begin
      ramp_d  = (target > ramp_q) ? target : ramp_q;
      dwell_d = '0;
    end else if ((DWELL_W + 1)'(dwell_q) + 1'b1 >= (DWELL_W + 1)'(cfg.ramp_dwell)) begin
      ramp_d  = ramp_q - 1'b1;
      dwell_d = '0;
    end else begin
      ramp_d  = ramp_q;
      dwell_d = dwell_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_q  <= '0;
      dwell_q <= '0;
    end else begin
      ramp_q  <= ramp_d;
      dwell_q <= dwell_d;
    end
  end

  // OUTPUT FLOPS
  // Reset leaves both outputs at their safest values until the protection ends.
  logic [THROTTLE_W-1:0] level_max;

  always_comb begin
    level_max = ramp_q;
    if (therm_level_q > level_max) begin
      level_max = therm_level_q;
    end
    if (safe_level_q > level_max) begin
      level_max = safe_level_q;
    end
    if (alert_level_q > level_max) begin
      level_max = alert_level_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stretch_s2  <= 1'b1;
      throttle_s3 <= THROTTLE_MAX;
    end else begin
      stretch_s2  <= protect_q || stretch_d;
      throttle_s3 <= protect_q ? THROTTLE_MAX : level_max;
    end
  end

endmodule
