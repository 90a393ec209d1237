.PHONY: current_step

PLANT_TESTS := top_current_step_short top_stagger_switch top_climb_vector top_wake_current top_wrong_fuse

TESTS += $(PLANT_TESTS)

$(addprefix $(BUILD)/results/,$(addsuffix .res,$(PLANT_TESTS))): $(BUILD)/results/%.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,$*,$(call top_run,default,$(patsubst top_%,%,$*),--model))

current_step: $(BUILD)/top/default/lm_top_tb
	@mkdir -p $(BUILD)/reports
	$(call top_run,default,current_step,--full --report $(BUILD)/reports/current_step.txt)
