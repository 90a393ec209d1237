# Top-level tests of the wake scheduler, the adaptive guardband, the
# staggered increases, the blind rule and the deferred apply, each compared
# with the reference model every cycle.

NEWUNIT_TESTS := top_didt_burst top_didt_review top_didt_random top_didt_reset top_didt_droop_freq \
  top_didt_violation top_newregs top_regs_defer top_agb_quiet_down top_agb_stretch_up top_agb_hold \
  top_agb_commanded top_agb_stretch_rate top_sensors_off_increase \
  top_stagger

TESTS += $(NEWUNIT_TESTS)

$(addprefix $(BUILD)/results/,$(addsuffix .res,$(NEWUNIT_TESTS))): $(BUILD)/results/%.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,$*,$(call top_run,default,$(patsubst top_%,%,$*),--model))
