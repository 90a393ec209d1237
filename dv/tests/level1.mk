# Level 1 on Vnet: the transient window, a workload step, the apply checks
# and the rail holds, each at the default size and compared with the model
# every cycle. The own-drop tests disable the meter at idle before a heavy
# load, step the load with the meter on at the default size and at 4 x 1, and
# hold the estimate against the plant's own drop at both sizes.

LEVEL1_TESTS := top_level1_sag top_level1_workload_step top_level1_apply_checks top_level1_dead_regulator \
  top_level1_dead_regulator_reset_shift top_level1_no_telemetry top_owndrop_meter_off top_owndrop_workload_step \
  top_owndrop_estimate

TESTS += $(LEVEL1_TESTS)

$(addprefix $(BUILD)/results/,$(addsuffix .res,$(LEVEL1_TESTS))): $(BUILD)/results/%.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,$*,$(call top_run,default,$(patsubst top_%,%,$*),--model))

TESTS += top_owndrop_workload_step_min top_owndrop_estimate_min

$(BUILD)/results/top_owndrop_workload_step_min.res: $(BUILD)/top/min/lm_top_tb
	$(call run_test,top_owndrop_workload_step_min,$(call top_run,min,owndrop_workload_step,--model))

$(BUILD)/results/top_owndrop_estimate_min.res: $(BUILD)/top/min/lm_top_tb
	$(call run_test,top_owndrop_estimate_min,$(call top_run,min,owndrop_estimate,--model))
