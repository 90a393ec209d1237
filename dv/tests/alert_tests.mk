# Top-level tests of the regulator alert, each compared with the reference
# model every cycle.

ALERT_TOP_TESTS := top_alert_rising_targets top_alert_dominant_core top_alert_loop_status top_alert_tick_cycle \
  top_alert_glitch top_alert_every_rail top_alert_during_droop top_alert_during_increase top_alert_retrip top_alert_clk_noack \
  top_alert_across_reset top_alert_first_cycle top_alert_stuck top_alert_handoff_timeout \
  top_alert_disable_tripped top_alert_apply_checks

TESTS += $(ALERT_TOP_TESTS)

$(addprefix $(BUILD)/results/,$(addsuffix .res,$(ALERT_TOP_TESTS))): $(BUILD)/results/%.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,$*,$(call top_run,default,$(patsubst top_%,%,$*),--model))
