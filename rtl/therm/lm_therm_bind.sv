// Checker binding for the thermal intake.

bind lm_therm lm_therm_chk u_lm_therm_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .therm_lm_code      (therm_lm_code),
    .regs_units_tick_q  (regs_units_tick_q),
    .regs_units_ctrl_q  (regs_units_ctrl_q),
    .crit_set           (regs_therm_cfg_q.crit_set),
    .crit_clr           (regs_therm_cfg_q.crit_clr),
    .emerg_throttle     (regs_therm_cfg_q.emerg_throttle),
    .regs_therm_cmd_q   (regs_therm_cmd_q),
    .therm_units_pub_q  (therm_units_pub_q),
    .therm_droop_level_q(therm_droop_level_q),
    .therm_vfseq_force_q(therm_vfseq_force_q),
    .therm_regs_busy_q  (therm_regs_busy_q),
    .crit_q             (crit_q),
    .fault_q            (fault_q),
    .fault_set          (fault_set)
);
