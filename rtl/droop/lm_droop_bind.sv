// Binds the fast response checkers.

bind lm_droop lm_droop_chk u_droop_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .droop_en        (droop_en),
    .protect_q       (protect_q),
    .throttle_l1     (regs_droop_cfg_q.throttle_l1),
    .throttle_l2     (regs_droop_cfg_q.throttle_l2),
    .set_s1          (snsif_droop_set_s1),
    .rail_set_s1     (snsif_droop_rail_set_s1),
    .therm_level_q   (therm_droop_level_q),
    .safe_level_q    (safe_droop_level_q),
    .alert_level_q   (valert_droop_level_q),
    .stretch_s2      (lm_core_stretch),
    .throttle_s3     (lm_core_throttle),
    .rail_droop_q    (droop_units_rail_droop_q),
    .l1_events_q     (l1_events_q),
    .l2_events_q     (l2_events_q),
    .stretch_cycles_q(stretch_cycles_q)
);

bind lm_droop_core lm_droop_core_chk u_core_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .droop_en     (droop_en),
    .stretch_hold (cfg.stretch_hold),
    .ramp_dwell   (cfg.ramp_dwell),
    .level_d      (level_d),
    .level_q      (level_q),
    .stretch_q    (stretch_q),
    .ramp_q       (ramp_q),
    .dwell_q      (dwell_q),
    .target       (target),
    .alert_level_q(alert_level_q)
);
