// Binds the register-file checker.

bind lm_regs lm_regs_chk u_regs_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .apb_paddr           (apb_paddr),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pwrite          (apb_pwrite),
    .apb_pwdata          (apb_pwdata),
    .apb_pready          (apb_pready),
    .apb_pslverr         (apb_pslverr),
    .apb_prdata          (apb_prdata),
    .lm_irq              (lm_irq),
    .regs_units_tick_q   (regs_units_tick_q),
    .regs_units_applied_q(regs_units_applied_q),
    .active_q            (cfg_units_active_q),
    .shadow_q            (u_cfg.shadow_q),
    .shadow_write        (u_cfg.shadow_write),
    .bad_clr_q           (regs_snsif_cmd_q.bad_clr),
    .fault_clr_q         (regs_therm_cmd_q.fault_clr),
    .didt_cmd_q          (regs_didt_cmd_q),
    .safe_cmd_q          (regs_safe_cmd_q),
    .lock_q              (u_cfg.lock_q),
    .pending_q           (u_cfg.pending_q),
    .apply_defer         (u_cfg.apply_defer),
    .irq_status_q        (u_count.irq_status_q),
    .irq_enable_q        (u_count.irq_enable_q)
);
