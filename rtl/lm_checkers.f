rtl/agb/lm_agb_chk.sv
rtl/alloc/lm_alloc_chk.sv
rtl/didt/lm_didt_chk.sv
rtl/droop/lm_droop_chk.sv
rtl/droop/lm_droop_core_chk.sv
rtl/limit/lm_limit_chk.sv
rtl/limit/lm_limit_pi_chk.sv
rtl/pmeter/lm_pmeter_chk.sv
rtl/regs/lm_regs_chk.sv
rtl/safe/lm_safe_chk.sv
rtl/safe/lm_safe_pick_chk.sv
rtl/snsif/lm_snsif_chk.sv
rtl/therm/lm_therm_chk.sv
rtl/valert/lm_valert_chk.sv
rtl/vfseq/lm_vfseq_chk.sv
rtl/vfseq/lm_vfseq_stat_chk.sv
rtl/agb/lm_agb_bind.sv
rtl/alloc/lm_alloc_bind.sv
rtl/didt/lm_didt_bind.sv
rtl/droop/lm_droop_bind.sv
rtl/limit/lm_limit_bind.sv
rtl/pmeter/lm_pmeter_bind.sv
rtl/regs/lm_regs_bind.sv
rtl/safe/lm_safe_bind.sv
rtl/snsif/lm_snsif_bind.sv
rtl/therm/lm_therm_bind.sv
rtl/valert/lm_valert_bind.sv
rtl/vfseq/lm_vfseq_bind.sv
