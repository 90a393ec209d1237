// Checker binding for the power meter.

bind lm_pmeter lm_pmeter_chk u_lm_pmeter_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_units_tick_q (regs_units_tick_q),
    .lm_core_act_snap  (lm_core_act_snap),
    .lm_core_act_idx   (lm_core_act_idx),
    .pmeter_units_pub_q(pmeter_units_pub_q),
    .pmeter_regs_busy_q(pmeter_regs_busy_q),
    .read_active       (u_mac.read_active),
    .serial_active_q   (u_mac.serial_active_q),
    .serial_load       (u_mac.serial_load),
    .stream_valid      (u_mac.stream_valid),
    .gain_q            (u_cal.gain_q),
    .vscale_write      (u_vlaw.tag5_q.valid),
    .vscale_rail       (u_vlaw.tag5_q.rail),
    .vlaw_mul_load     (vlaw_mul_load),
    .cal_mul_load      (cal_mul_load),
    .post_take         (u_post.tag1_q.valid),
    .post_rail         (u_post.tag1_q.rail)
);
