# Level 1 on Vnet: the transient window, a workload step, the apply checks
# and the rail holds, each at the default size and compared with the model
# every cycle.

LEVEL1_TESTS := top_level1_sag top_level1_workload_step top_level1_apply_checks top_level1_dead_regulator \
  top_level1_dead_regulator_reset_shift top_level1_no_telemetry

TESTS += $(LEVEL1_TESTS)

$(addprefix $(BUILD)/results/,$(addsuffix .res,$(LEVEL1_TESTS))): $(BUILD)/results/%.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,$*,$(call top_run,default,$(patsubst top_%,%,$*),--model))
