// Checker bindings for the supervisor and its log picker.

bind lm_safe lm_safe_chk u_safe_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .safe_en              (safe_en),
    .regs_units_safe_cfg_q(regs_units_safe_cfg_q),
    .regs_safe_cmd_q      (regs_safe_cmd_q),
    .regs_units_stamp_q   (regs_units_stamp_q),
    .core_cause           (core_cause),
    .rail_cause           (rail_cause),
    .pkg_cause            (pkg_cause),
    .core_fault_q         (core_fault_q),
    .rail_fault_q         (rail_fault_q),
    .pkg_fault_q          (pkg_fault_q),
    .raise_q              (raise_q),
    .core_failsafe_q      (core_failsafe_q),
    .rail_failsafe_q      (rail_failsafe_q),
    .pkg_failsafe_q       (pkg_failsafe_q),
    .core_level_q         (core_level_q),
    .pick_valid_q         (pick_valid_q),
    .pick_code_q          (pick_code_q),
    .pick_index_q         (pick_index_q),
    .log_head_q           (log_head_q),
    .log_count_q          (log_count_q),
    .log_overflow_q       (log_overflow_q),
    .log_drop_q           (log_drop_q)
);

bind lm_safe_pick lm_safe_pick_chk u_pick_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .safe_en       (safe_en),
    .core_raise    (core_raise),
    .rail_raise    (rail_raise),
    .pkg_raise     (pkg_raise),
    .core_pending_q(core_pending_q),
    .rail_pending_q(rail_pending_q),
    .pkg_pending_q (pkg_pending_q),
    .pick_valid_q  (pick_valid_q),
    .pick_code_q   (pick_code_q),
    .pick_index_q  (pick_index_q)
);
