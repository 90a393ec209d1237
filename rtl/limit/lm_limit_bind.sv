// Binds the limit-loop checkers.

bind lm_limit lm_limit_chk u_limit_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_units_tick_q(regs_units_tick_q),
    .pkg_max          (regs_limit_cfg_q.pkg_max),
    .trim_range       (regs_limit_cfg_q.trim_range),
    .core_max         (regs_limit_cfg_q.core_max),
    .request          (regs_limit_cfg_q.request),
    .limit_units_pub_q(limit_units_pub_q),
    .limit_regs_busy_q(limit_regs_busy_q),
    .pub_budget       (pub_d.budget),
    .pub_sust_budget  (pub_d.sust_budget),
    .pub_burst_budget (pub_d.burst_budget),
    .pub_cap          (pub_d.cap),
    .pub_therm_ceil   (pub_d.therm_ceil),
    .pub_rail_ceil    (pub_d.rail_ceil),
    .primed_q         (primed_q),
    .trim_q           (trim_q),
    .sust_state_q     (sust_state_q),
    .burst_state_q    (burst_state_q),
    .rail_state_q     (rail_state_q),
    .therm_state_q    (therm_state_q)
);

bind lm_limit_pi lm_limit_pi_chk #(
    .STATE_W  (STATE_W),
    .SUM_W    (SUM_W),
    .RANGE_W  (BUDGET_W),
    .FRAC_W   (FRAC_W),
    .ERR_RAW_W(ERR_RAW_W),
    .ERR_W    (ERR_W)
) u_pi_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .sat_valid       (valid_q[2]),
    .sat_raw_error   (error_q.error),
    .sat_band_high   (band_high),
    .sat_band_above  (band_above),
    .sat_settle      (settle),
    .sat_deadband    (deadband),
    .sat_far         (far),
    .sat_chase_in    (error_q.chase),
    .sat_error       (sat_d.error),
    .sat_chase_out   (sat_d.chase),
    .sat_approach_out(sat_d.approach),
    .track_valid     (valid_q[7]),
    .track_value     (track_d.value),
    .track_low       (track_low),
    .track_high      (track_high),
    .track_below     (track_d.below),
    .track_above     (track_d.above),
    .wb_valid        (wb_valid),
    .wb_state        (wb_state),
    .wb_range        (final_range)
);
