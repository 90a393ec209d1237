rtl/common/lm_pkg.sv
rtl/regs/lm_regs_pkg.sv
rtl/lib/lm_clk_gate.sv
rtl/lib/lm_clk_gate_bank.sv
rtl/lib/lm_rst_sync.sv
rtl/lib/lm_first_set.sv
rtl/lib/lm_sync.sv
rtl/regs/lm_regs_apb.sv
rtl/regs/lm_regs_time.sv
rtl/regs/lm_regs_cfg_decode.sv
rtl/regs/lm_regs_cfg_write_sense.sv
rtl/regs/lm_regs_cfg_write_power.sv
rtl/regs/lm_regs_cfg_write_vf.sv
rtl/regs/lm_regs_cfg_write.sv
rtl/regs/lm_regs_cfg_read.sv
rtl/regs/lm_regs_cfg.sv
rtl/regs/lm_regs_check.sv
rtl/regs/lm_regs_stat.sv
rtl/regs/lm_regs_count.sv
rtl/regs/lm_regs_safe.sv
rtl/regs/lm_regs.sv
rtl/snsif/lm_snsif_own.sv
rtl/snsif/lm_snsif_track.sv
rtl/snsif/lm_snsif.sv
rtl/droop/lm_droop_core.sv
rtl/droop/lm_droop.sv
rtl/therm/lm_therm.sv
rtl/pmeter/lm_pmeter_mac.sv
rtl/pmeter/lm_pmeter_vlaw.sv
rtl/pmeter/lm_pmeter_post.sv
rtl/pmeter/lm_pmeter_tel.sv
rtl/pmeter/lm_pmeter_cal.sv
rtl/pmeter/lm_pmeter.sv
rtl/limit/lm_limit_ewma.sv
rtl/limit/lm_limit_pi.sv
rtl/limit/lm_limit.sv
rtl/alloc/lm_alloc.sv
rtl/vfseq/lm_vfseq_lookup.sv
rtl/vfseq/lm_vfseq_max.sv
rtl/vfseq/lm_vfseq_hs.sv
rtl/vfseq/lm_vfseq_vsched.sv
rtl/vfseq/lm_vfseq_vmodel.sv
rtl/vfseq/lm_vfseq_core.sv
rtl/vfseq/lm_vfseq_stagger.sv
rtl/vfseq/lm_vfseq_plan.sv
rtl/vfseq/lm_vfseq_step.sv
rtl/vfseq/lm_vfseq_rail.sv
rtl/vfseq/lm_vfseq.sv
rtl/agb/lm_agb.sv
rtl/didt/lm_didt_age.sv
rtl/didt/lm_didt_bucket.sv
rtl/didt/lm_didt_rail.sv
rtl/didt/lm_didt.sv
rtl/safe/lm_safe_record.sv
rtl/safe/lm_safe_pick.sv
rtl/safe/lm_safe_log.sv
rtl/safe/lm_safe.sv
rtl/valert/lm_valert.sv
rtl/top/lm_top.sv
