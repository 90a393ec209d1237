# Reference model tests: the model alone, and lm_top compared with the model.

ifndef harness_link
include dv/harness/harness.mk
endif

MODEL_SRCS := $(wildcard dv/model/*.cpp)
MODEL_HDRS := $(wildcard dv/model/*.h) sw/lm_regs.h
MODEL_TB_SRCS := $(MODEL_SRCS) dv/model/tests/model_bench.cpp dv/model/tests/model_top.cpp
MODEL_SEED ?= 1

# The model alone links the model objects of the default size point.
MODEL_UNIT_OBJS := $(patsubst %.cpp,$(BUILD)/top/default/cxx/%.o,$(MODEL_SRCS))

$(BUILD)/model/model_unit.o: dv/model/tests/model_unit.cpp $(MODEL_HDRS)
	@mkdir -p $(@D)
	$(OBJCACHE) $(HARNESS_CXX) -std=c++17 -O1 -Wall -Wextra -Idv/model -Isw -c -o $@ $<

$(BUILD)/model/model_unit: $(BUILD)/model/model_unit.o $(MODEL_UNIT_OBJS)
	$(HARNESS_CXX) -o $@ $^

# The model objects are shared with lm_top_tb of the same size point.
define model_tb_rule
$$(BUILD)/model/$(1)/model_tb: $$(BUILD)/top/$(1)/obj/libVlm_top.a $$(call harness_objects,$(1),$$(MODEL_TB_SRCS))
	@$$(call harness_link,$(1),$$@,$$(MODEL_TB_SRCS),dv/model dv/model/tests)
endef
$(foreach s,$(TOP_SIZES),$(eval $(call model_tb_rule,$(s))))

# $(call model_run,SIZE,TEST,SEED)
model_run = $(BUILD)/model/$(1)/model_tb +verilator+rand+reset+2 +verilator+seed+$(3) \
  --seed $(3) --test $(2)

MODEL_TOP_TESTS := model_pipeline model_randcfg model_fastrand model_regrand model_faults model_fastvnet \
  model_tables model_fastown model_alertloop model_alertregs model_alert

TESTS += model_unit $(MODEL_TOP_TESTS) model_randcfg_seed2 model_randcfg_seed3 model_alertloop_seed2 model_randcfg_min \
  model_randcfg_max model_fastrand_min model_fastrand_max model_fastown_min model_alertloop_min model_alertloop_max model_alert_seed2

$(BUILD)/results/model_unit.res: $(BUILD)/model/model_unit
	$(call run_test,model_unit,$(BUILD)/model/model_unit)

$(addprefix $(BUILD)/results/,$(addsuffix .res,$(MODEL_TOP_TESTS))): $(BUILD)/results/%.res: $(BUILD)/model/default/model_tb
	$(call run_test,$*,$(call model_run,default,$(patsubst model_%,%,$*),$(MODEL_SEED)))

$(BUILD)/results/model_randcfg_seed2.res: $(BUILD)/model/default/model_tb
	$(call run_test,model_randcfg_seed2,$(call model_run,default,randcfg,2))

$(BUILD)/results/model_alert_seed2.res: $(BUILD)/model/default/model_tb
	$(call run_test,model_alert_seed2,$(call model_run,default,alert,2))

$(BUILD)/results/model_randcfg_seed3.res: $(BUILD)/model/default/model_tb
	$(call run_test,model_randcfg_seed3,$(call model_run,default,randcfg,3))

$(BUILD)/results/model_alertloop_seed2.res: $(BUILD)/model/default/model_tb
	$(call run_test,model_alertloop_seed2,$(call model_run,default,alertloop,2))

# The smallest and largest size points reuse the sweep builds of lm_top
$(BUILD)/results/model_randcfg_min.res: $(BUILD)/model/min/model_tb
	$(call run_test,model_randcfg_min,$(call model_run,min,randcfg,1))

$(BUILD)/results/model_randcfg_max.res: $(BUILD)/model/max/model_tb
	$(call run_test,model_randcfg_max,$(call model_run,max,randcfg,1) --intervals 30)

$(BUILD)/results/model_fastrand_min.res: $(BUILD)/model/min/model_tb
	$(call run_test,model_fastrand_min,$(call model_run,min,fastrand,1))

$(BUILD)/results/model_fastrand_max.res: $(BUILD)/model/max/model_tb
	$(call run_test,model_fastrand_max,$(call model_run,max,fastrand,1) --intervals 16)

$(BUILD)/results/model_fastown_min.res: $(BUILD)/model/min/model_tb
	$(call run_test,model_fastown_min,$(call model_run,min,fastown,1))

$(BUILD)/results/model_alertloop_min.res: $(BUILD)/model/min/model_tb
	$(call run_test,model_alertloop_min,$(call model_run,min,alertloop,1))

$(BUILD)/results/model_alertloop_max.res: $(BUILD)/model/max/model_tb
	$(call run_test,model_alertloop_max,$(call model_run,max,alertloop,1) --intervals 40)
