# Reference model tests: the model alone, and lm_top compared with the model.

ifndef harness_link
include dv/harness/harness.mk
endif

MODEL_SRCS := $(wildcard dv/model/*.cpp)
MODEL_HDRS := $(wildcard dv/model/*.h) sw/lm_regs.h
MODEL_TB_SRCS := $(MODEL_SRCS) dv/model/tests/model_bench.cpp dv/model/tests/model_top.cpp
MODEL_SEED ?= 1

$(BUILD)/model/model_unit: $(MODEL_SRCS) $(MODEL_HDRS) dv/model/tests/model_unit.cpp
	@mkdir -p $(@D)
	$(HARNESS_CXX) -std=c++17 -O1 -Wall -Wextra -Idv/model -Isw -o $@ dv/model/tests/model_unit.cpp $(MODEL_SRCS)

$(BUILD)/model/%/model_tb: $(BUILD)/top/%/obj/libVlm_top.a $(MODEL_TB_SRCS) $(MODEL_HDRS) \
    dv/model/tests/model_bench.h $(HARNESS_SRCS) $(HARNESS_HDRS)
	@$(call harness_link,$*,$@,$(MODEL_TB_SRCS),dv/model dv/model/tests)

# $(call model_run,SIZE,TEST,SEED)
model_run = $(BUILD)/model/$(1)/model_tb +verilator+rand+reset+2 +verilator+seed+$(3) \
  --seed $(3) --test $(2)

MODEL_TOP_TESTS := model_pipeline model_randcfg model_fastrand model_regrand model_faults

TESTS += model_unit $(MODEL_TOP_TESTS) model_randcfg_seed2 model_randcfg_seed3 model_randcfg_min \
  model_randcfg_max model_fastrand_min model_fastrand_max

$(BUILD)/results/model_unit.res: $(BUILD)/model/model_unit
	$(call run_test,model_unit,$(BUILD)/model/model_unit)

$(addprefix $(BUILD)/results/,$(addsuffix .res,$(MODEL_TOP_TESTS))): $(BUILD)/results/%.res: $(BUILD)/model/default/model_tb
	$(call run_test,$*,$(call model_run,default,$(patsubst model_%,%,$*),$(MODEL_SEED)))

$(BUILD)/results/model_randcfg_seed2.res: $(BUILD)/model/default/model_tb
	$(call run_test,model_randcfg_seed2,$(call model_run,default,randcfg,2))

$(BUILD)/results/model_randcfg_seed3.res: $(BUILD)/model/default/model_tb
	$(call run_test,model_randcfg_seed3,$(call model_run,default,randcfg,3))

# The smallest and largest size points reuse the sweep builds of lm_top
$(BUILD)/results/model_randcfg_min.res: $(BUILD)/model/min/model_tb
	$(call run_test,model_randcfg_min,$(call model_run,min,randcfg,1))

$(BUILD)/results/model_randcfg_max.res: $(BUILD)/model/max/model_tb
	$(call run_test,model_randcfg_max,$(call model_run,max,randcfg,1) --intervals 30)

$(BUILD)/results/model_fastrand_min.res: $(BUILD)/model/min/model_tb
	$(call run_test,model_fastrand_min,$(call model_run,min,fastrand,1))

$(BUILD)/results/model_fastrand_max.res: $(BUILD)/model/max/model_tb
	$(call run_test,model_fastrand_max,$(call model_run,max,fastrand,1) --intervals 16)
