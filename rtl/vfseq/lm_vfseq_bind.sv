// Checker binding for every rail of the V-F sequencer.

bind lm_vfseq_rail lm_vfseq_chk u_vfseq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .use_ratio_q (use_ratio_q),
    .use_vcode_q (u_plan.use_vcode_q),
    .use_offset_q(u_plan.use_offset_q),
    .volt_known_q(volt_known_q),
    .vcode_ack_q (vcode_ack_q),
    .core_known_q(core_known_q),
    .core_ratio_q(core_ratio_q),
    .core_issue  (core_issue),
    .lm_clk_ratio(lm_clk_ratio),
    .lm_clk_req  (lm_clk_req),
    .clk_lm_ack  (clk_lm_ack),
    .lm_vr_code  (lm_vr_code),
    .lm_vr_slew  (lm_vr_slew),
    .lm_vr_req   (lm_vr_req),
    .vr_lm_ack   (vr_lm_ack),
    .rail_droop  (rail_droop),
    .snsif_need  (snsif_need),
    .incr_spacing(incr_spacing),
    .incr_step   (incr_step)
);
