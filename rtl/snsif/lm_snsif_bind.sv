// Binds the sensor intake checker.

bind lm_snsif lm_snsif_chk u_snsif_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .intake_en   (intake_en),
    .code_s0     (code_s0),
    .state_bits  (state_bits),
    .bad_q       (bad_q),
    .enabled     (enabled),
    .range_lo    (regs_snsif_cfg_q.range_lo),
    .range_hi    (regs_snsif_cfg_q.range_hi),
    .sensor_off  (regs_snsif_cfg_q.sensor_off),
    .rail_valid  (vfseq_snsif_valid_q),
    .vote        (regs_snsif_cfg_q.vote),
    .bad_clr     (regs_snsif_cmd_q.bad_clr),
    .thr_set_q   (thr_set_q),
    .thr_rel_q   (thr_rel_q),
    .need_used_q (need_used_q),
    .visit_write (visit_write),
    .visit_sensor(visit_sensor),
    .blind_q     (blind_q),
    .set_s1      (snsif_droop_set_s1),
    .hold_s1     (snsif_droop_hold_s1),
    .rail_set_s1 (snsif_droop_rail_set_s1),
    .rail_hold_s1(snsif_droop_rail_hold_s1),
    .need_in     (vfseq_snsif_need_q),
    .need_q      (snsif_vfseq_need_q)
);
