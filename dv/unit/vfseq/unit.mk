# V-F sequencer unit tests.

VFSEQ_SCENARIOS := random droop table vr_never vr_late clk_dead reset reset_wait need enable saturate tick_target raise wait_targets \
  stagger_spacing stagger_step stagger_droop stagger_target stagger_bringup floors agb_raise agb_raise_held agb_lower safe_rail \
  lookup_table lookup_offset lookup_target late_agents adopt_refuse adopt_stray adopt_top
# Regulator faults in a decrease, under droop and at bring-up, and the enable dropped in bring-up
VFSEQ_SCENARIOS += vr_down_timeout enable_bringup failsafe_droop vr_boot_timeout
# Regulator alert hold: increases held, decreases served, a held climb resumes
VFSEQ_SCENARIOS += alert_hold alert_stagger alert_random
# The runs are short, so the C++ is built without optimization.
VFSEQ_COPT ?= -O0
VFSEQ_RTL := rtl/common/lm_pkg.sv rtl/lib/lm_first_set.sv rtl/vfseq/lm_vfseq_hs.sv \
  rtl/vfseq/lm_vfseq_core.sv rtl/vfseq/lm_vfseq_stagger.sv \
  rtl/vfseq/lm_vfseq_lookup.sv rtl/vfseq/lm_vfseq_max.sv \
  rtl/vfseq/lm_vfseq_vsched.sv rtl/vfseq/lm_vfseq_vmodel.sv rtl/vfseq/lm_vfseq_plan.sv rtl/vfseq/lm_vfseq_step.sv rtl/vfseq/lm_vfseq_rail.sv rtl/vfseq/lm_vfseq.sv \
  rtl/vfseq/lm_vfseq_chk.sv rtl/vfseq/lm_vfseq_stat_chk.sv rtl/vfseq/lm_vfseq_bind.sv dv/unit/vfseq/tb_vfseq_top.sv
VFSEQ_TB := dv/unit/vfseq/tb_vfseq.cpp

TESTS += $(addprefix vfseq_,$(VFSEQ_SCENARIOS)) vfseq_random_min vfseq_random_max vfseq_random_wide1

.PRECIOUS: $(BUILD)/unit/vfseq/%/Vtb_vfseq_top

$(BUILD)/unit/vfseq/%/Vtb_vfseq_top: $(VFSEQ_RTL) $(VFSEQ_TB)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_vfseq_top --Mdir $(@D) \
	  $(SIZE_DEFS_$*) $(VFSEQ_RTL) $(abspath $(VFSEQ_TB)) \
	  > $(@D)/build.log 2>&1
	$(call vl_make,$(@D),Vtb_vfseq_top,$(VFSEQ_COPT),$(SIZE_DEFS_$*)) >> $(@D)/build.log 2>&1

$(BUILD)/results/vfseq_random_min.res: $(BUILD)/unit/vfseq/min/Vtb_vfseq_top
	$(call run_test,vfseq_random_min,$< +test=random +seed=5 +verilator+rand+reset+2 +verilator+seed+5)

$(BUILD)/results/vfseq_random_max.res: $(BUILD)/unit/vfseq/max/Vtb_vfseq_top
	$(call run_test,vfseq_random_max,$< +test=random +seed=9 +verilator+rand+reset+2 +verilator+seed+9)

$(BUILD)/results/vfseq_random_wide1.res: $(BUILD)/unit/vfseq/wide1/Vtb_vfseq_top
	$(call run_test,vfseq_random_wide1,$< +test=random +seed=13 +verilator+rand+reset+2 +verilator+seed+13)

$(BUILD)/results/vfseq_%.res: $(BUILD)/unit/vfseq/default/Vtb_vfseq_top
	$(call run_test,vfseq_$*,$< +test=$* +seed=3 +verilator+rand+reset+2 +verilator+seed+3)
