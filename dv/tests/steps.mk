# All-core current steps and frequency increases with switching clock generators.

.PHONY: current_step

TESTS += top_current_step_short

$(BUILD)/results/top_current_step_short.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,top_current_step_short,$(call top_run,default,current_step_short,--model))

current_step: $(BUILD)/top/default/lm_top_tb
	@mkdir -p $(BUILD)/reports
	$(call top_run,default,current_step,--full --report $(BUILD)/reports/current_step.txt)
