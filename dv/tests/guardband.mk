.PHONY: guardband

TESTS += top_guardband_short

$(BUILD)/results/top_guardband_short.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,top_guardband_short,$(call top_run,default,guardband_short,))

guardband: $(BUILD)/top/default/lm_top_tb
	@mkdir -p $(BUILD)/reports
	$(call top_run,default,guardband,--full --report $(BUILD)/reports/guardband.txt)
