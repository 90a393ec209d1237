# Level 1 on Vnet: the transient window, a workload step, the apply checks
# and the rail holds, each at the default size and compared with the model
# every cycle. The request freeze test takes a normal and a late raise. The
# own-drop tests disable the meter at idle before a heavy load, and step the
# load with the meter on at the default size and at 4 x 1. The step timing
# test steps the load in the middle of an interval and follows the estimate
# and the published rail current tick by tick, the vector test compares the
# estimate with the plant's energy, and the estimate test holds it against the
# plant's own drop, each at both sizes.

LEVEL1_TESTS := top_level1_sag top_level1_workload_step top_level1_apply_checks top_level1_dead_regulator \
  top_level1_dead_regulator_reset_shift top_level1_no_telemetry top_level1_request_freeze top_owndrop_meter_off \
  top_owndrop_workload_step top_owndrop_step_timing top_owndrop_vector_estimate top_owndrop_estimate

TESTS += $(LEVEL1_TESTS)

$(addprefix $(BUILD)/results/,$(addsuffix .res,$(LEVEL1_TESTS))): $(BUILD)/results/%.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,$*,$(call top_run,default,$(patsubst top_%,%,$*),--model))

OWNDROP_MIN_TESTS := top_owndrop_workload_step_min top_owndrop_step_timing_min top_owndrop_vector_estimate_min \
  top_owndrop_estimate_min

TESTS += $(OWNDROP_MIN_TESTS)

$(addprefix $(BUILD)/results/,$(addsuffix .res,$(OWNDROP_MIN_TESTS))): $(BUILD)/results/%_min.res: $(BUILD)/top/min/lm_top_tb
	$(call run_test,$*_min,$(call top_run,min,$(patsubst top_%,%,$*),--model))
