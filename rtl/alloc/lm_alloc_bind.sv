// Binds the allocator checker.

bind lm_alloc lm_alloc_chk u_alloc_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_units_tick_q(regs_units_tick_q),
    .floor            (regs_alloc_cfg_q.floor),
    .cap              (limit_alloc_pub_q.cap),
    .alert_cap        (valert_alloc_cap_q),
    .budget           (limit_alloc_pub_q.budget),
    .alloc_units_pub_q(alloc_units_pub_q),
    .alloc_regs_busy_q(alloc_regs_busy_q),
    .pass_start       (state_q == ST_START),
    .enable           (enable),
    .target_q         (target_q),
    .result_sum_q     (result_sum_q),
    .infeasible_q     (infeasible_q)
);
