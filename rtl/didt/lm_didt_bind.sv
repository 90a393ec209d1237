// Checker binding for every rail of the di/dt wake scheduler.

bind lm_didt_rail lm_didt_chk u_didt_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .didt_en         (didt_en),
    .cfg             (cfg),
    .violation_clr   (violation_clr),
    .core_lm_wake_req(core_lm_wake_req),
    .lm_core_wake_gnt(lm_core_wake_gnt),
    .grant_set       (grant_set),
    .tokens_q        (tokens_q),
    .grants_q        (grants_q),
    .violation_q     (violation_q),
    .violation_set_q (violation_set_q)
);
