# Short target runs in the test list, and the full limit-loop runs.

TARGET_TESTS := target_latency target_capping target_limits target_windup target_metering

TESTS += $(TARGET_TESTS)

$(BUILD)/results/target_latency.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,target_latency,$(call top_run,default,latency_short,--model))

$(BUILD)/results/target_capping.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,target_capping,$(call top_run,default,capping,--model))

$(BUILD)/results/target_limits.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,target_limits,$(call top_run,default,limits,--model))

$(BUILD)/results/target_windup.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,target_windup,$(call top_run,default,windup,--model))

$(BUILD)/results/target_metering.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,target_metering,$(call top_run,default,metering,--model))

# FULL RUNS
.PHONY: limits windup

limits: $(BUILD)/top/default/lm_top_tb
	@mkdir -p $(BUILD)/reports
	$(call top_run,default,limits,--full --model --report $(BUILD)/reports/limits.txt)

windup: $(BUILD)/top/default/lm_top_tb
	@mkdir -p $(BUILD)/reports
	$(call top_run,default,windup,--full --model --report $(BUILD)/reports/windup.txt)
