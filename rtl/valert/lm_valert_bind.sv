// Binds the regulator alert checker.

bind lm_valert lm_valert_chk u_valert_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .tick        (regs_units_tick_q),
    .active      (active),
    .en_vfseq    (regs_units_ctrl_q.en_vfseq),
    .safe_rail   (safe_valert_rail_q),
    .vfseq_stat  (vfseq_valert_stat_q),
    .level       (regs_valert_cfg_q.level),
    .filtered    (filtered),
    .trip_q      (trip_q),
    .hold_q      (hold_q),
    .level_q     (valert_droop_level_q),
    .vfseq_hold_q(valert_vfseq_hold_q),
    .pub_q       (valert_units_pub_q),
    .stuck_q     (valert_safe_stuck_q),
    .handoff_q   (valert_safe_handoff_q)
);
