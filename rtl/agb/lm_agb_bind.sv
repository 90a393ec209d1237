// Checker binding for the adaptive guardband.

bind lm_agb lm_agb_chk u_lm_agb_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_units_tick_q   (regs_units_tick_q),
    .regs_units_ctrl_q   (regs_units_ctrl_q),
    .window              (regs_agb_cfg_q.window),
    .step                (regs_agb_cfg_q.step),
    .regs_agb_guardband_q(regs_agb_guardband_q),
    .fuse_lm_agb_min     (fuse_lm_agb_min),
    .fuse_lm_agb_max     (fuse_lm_agb_max),
    .snsif_agb_blind_q   (snsif_agb_blind_q),
    .vfseq_agb_fault_q   (vfseq_agb_fault_q),
    .safe_agb_hold_q     (safe_agb_hold_q),
    .snsif_agb_timeout_q (snsif_agb_timeout_q),
    .agb_vfseq_offset_q  (agb_vfseq_offset_q),
    .agb_regs_stat_q     (agb_regs_stat_q),
    .agb_regs_busy_q     (agb_regs_busy_q),
    .loaded_q            (loaded_q)
);
