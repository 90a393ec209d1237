LOOPS_RTL := rtl/common/lm_pkg.sv rtl/lib/lm_clk_gate.sv rtl/lib/lm_clk_gate_bank.sv \
  rtl/limit/lm_limit_ewma.sv rtl/limit/lm_limit_pi.sv rtl/limit/lm_limit.sv \
  rtl/limit/lm_limit_chk.sv rtl/limit/lm_limit_pi_chk.sv rtl/limit/lm_limit_bind.sv \
  rtl/alloc/lm_alloc.sv rtl/alloc/lm_alloc_chk.sv rtl/alloc/lm_alloc_bind.sv \
  dv/unit/limit/tb_loops.sv
LOOPS_CPP := dv/unit/limit/loops_main.cpp dv/unit/limit/limit_tests.cpp dv/unit/alloc/alloc_tests.cpp
LOOPS_HDR := dv/unit/limit/loops_bench.h dv/unit/limit/limit_model.h dv/unit/alloc/alloc_model.h

# One build per size point, named CORESxRAILS
$(BUILD)/unit/limit/%/obj/tb: $(LOOPS_RTL) $(LOOPS_CPP) $(LOOPS_HDR)
	@mkdir -p $(@D)
	@cores=$(word 1,$(subst x, ,$*)); rails=$(word 2,$(subst x, ,$*)); \
	$(VERILATOR) --cc --exe $(VL_SIM_FLAGS) --top-module tb_loops \
	  -DLM_NUM_CORES=$$cores -DLM_NUM_RAILS=$$rails \
	  -Mdir $(@D) -o tb $(LOOPS_RTL) $(LOOPS_CPP) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }; \
	$(call vl_make,$(@D),Vtb_loops,-O1,-std=c++17 -DTB_CORES=$$cores -DTB_RAILS=$$rails) >> $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# $(1) test, $(2) size, $(3) seed
define LOOPS_TEST_RULE
TESTS += $(1)_$(2)
$$(BUILD)/results/$(1)_$(2).res: $$(BUILD)/unit/limit/$(2)/obj/tb
	$$(call run_test,$(1)_$(2),$$< --test $(1) --seed $(3) +verilator+rand+reset+2 +verilator+seed+$(3))
endef

$(eval $(call LOOPS_TEST_RULE,limit_random,4x1,101))
$(eval $(call LOOPS_TEST_RULE,limit_random,32x4,102))
$(eval $(call LOOPS_TEST_RULE,limit_random,64x8,103))
$(eval $(call LOOPS_TEST_RULE,limit_capping,4x1,111))
$(eval $(call LOOPS_TEST_RULE,limit_capping,32x4,112))
$(eval $(call LOOPS_TEST_RULE,limit_capping,64x8,113))
$(eval $(call LOOPS_TEST_RULE,limit_burst,4x1,161))
$(eval $(call LOOPS_TEST_RULE,limit_burst,32x4,162))
$(eval $(call LOOPS_TEST_RULE,limit_burst,64x8,163))
$(eval $(call LOOPS_TEST_RULE,limit_floor,4x1,121))
$(eval $(call LOOPS_TEST_RULE,limit_floor,32x4,122))
$(eval $(call LOOPS_TEST_RULE,limit_floor,64x8,123))
$(eval $(call LOOPS_TEST_RULE,limit_bumpless,4x1,131))
$(eval $(call LOOPS_TEST_RULE,limit_bumpless,32x4,132))
$(eval $(call LOOPS_TEST_RULE,limit_bumpless,64x8,133))
$(eval $(call LOOPS_TEST_RULE,limit_stale,4x1,141))
$(eval $(call LOOPS_TEST_RULE,limit_stale,32x4,142))
$(eval $(call LOOPS_TEST_RULE,limit_stale,64x8,143))
$(eval $(call LOOPS_TEST_RULE,limit_current,4x1,181))
$(eval $(call LOOPS_TEST_RULE,limit_current,32x4,182))
$(eval $(call LOOPS_TEST_RULE,limit_current,64x8,183))
$(eval $(call LOOPS_TEST_RULE,limit_thermal,4x1,151))
$(eval $(call LOOPS_TEST_RULE,limit_thermal,32x4,152))
$(eval $(call LOOPS_TEST_RULE,limit_thermal,64x8,153))
$(eval $(call LOOPS_TEST_RULE,limit_alert,4x1,191))
$(eval $(call LOOPS_TEST_RULE,limit_alert,32x4,192))
$(eval $(call LOOPS_TEST_RULE,limit_alert,64x8,193))
$(eval $(call LOOPS_TEST_RULE,limit_alert_random,4x1,195))
$(eval $(call LOOPS_TEST_RULE,limit_alert_random,32x4,196))
$(eval $(call LOOPS_TEST_RULE,limit_alert_random,64x8,197))

# Early ticks overrun on purpose, so the no-overrun assertion is turned off.
define EARLY_TEST_RULE
TESTS += $(1)_$(2)
$$(BUILD)/results/$(1)_$(2).res: $$(BUILD)/unit/limit/$(2)/obj/tb
	$$(call run_test,$(1)_$(2),$$< --test $(1) --seed $(3) +verilator+rand+reset+2 +verilator+seed+$(3) +lm_early_ticks)
endef

$(eval $(call EARLY_TEST_RULE,limit_early,4x1,171))
$(eval $(call EARLY_TEST_RULE,limit_early,32x4,172))
$(eval $(call EARLY_TEST_RULE,limit_early,64x8,173))
