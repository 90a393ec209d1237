# Top-level tests of the supervisor, each compared with the reference model
# every cycle.

SAFE_TESTS := top_safe_regs top_safe_vr_timeout top_safe_clk_timeout top_safe_tel_stale top_safe_therm top_safe_blind \
  top_safe_unexpected_ack top_safe_raise_again top_safe_log_overflow top_safe_capping_silent_rail \
  top_safe_dr7 top_safe_reset top_safe_wake_bound

TESTS += $(SAFE_TESTS)

$(addprefix $(BUILD)/results/,$(addsuffix .res,$(SAFE_TESTS))): $(BUILD)/results/%.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,$*,$(call top_run,default,$(patsubst top_%,%,$*),--model))
