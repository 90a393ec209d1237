# Top-level tests and target measurements on the harness and plant.

ifndef harness_link
include dv/harness/harness.mk
endif

TOP_SRCS := $(wildcard dv/tests/*.cpp) $(wildcard dv/plant/*.cpp) $(wildcard dv/model/*.cpp)
TOP_HDRS := $(wildcard dv/tests/*.h) $(wildcard dv/plant/*.h) $(wildcard dv/model/*.h) \
  dv/harness/model_hook.h $(HARNESS_HDRS)
TOP_SEED ?= 1

define top_tb_rule
$$(BUILD)/top/$(1)/lm_top_tb: $$(BUILD)/top/$(1)/obj/libVlm_top.a $$(call harness_objects,$(1),$$(TOP_SRCS))
	@$$(call harness_link,$(1),$$@,$$(TOP_SRCS),dv/plant dv/tests dv/model)
endef
$(foreach s,$(TOP_SIZES),$(eval $(call top_tb_rule,$(s))))

# $(call top_run,SIZE,TEST,EXTRA)
top_run = $(BUILD)/top/$(1)/lm_top_tb +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) \
  --seed $(TOP_SEED) --cases dv/tests/cases --test $(2) $(3)

# CI TESTS AT THE DEFAULT SIZE
TOP_TESTS := top_plant_check top_regs_smoke top_reset_traffic top_reset_protect top_latency_short \
  top_vote top_sensor_faults top_commanded_step top_droop_freq_change top_shadow_tick \
  top_vr_noack top_clk_noack top_reset_low_rails top_irq_edges top_threshold_edges \
  top_therm_filter_step top_table_top_ratio

# The sweep at 64 x 8 and the droop after an increase at 64 x 1 run in make
# sweep, which builds those sizes anyway, so make test does not build lm_top
# at 64 x 1 and keeps one short sweep, at 4 x 1.
TESTS += $(TOP_TESTS) top_sweep_min top_threshold_edges_min top_increase_droop_min

# The CI tests also compare every cycle with the reference model.
$(addprefix $(BUILD)/results/,$(addsuffix .res,$(TOP_TESTS))): $(BUILD)/results/%.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,$*,$(call top_run,default,$(patsubst top_%,%,$*),--model))

# Reset from random flop values, on eight seeds of the initial values
RESET_START_SEEDS := 1 2 3 4 5 6 7 8
TESTS += top_reset_start

$(BUILD)/results/top_reset_start.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,top_reset_start,set -e; for s in $(RESET_START_SEEDS); do \
	  $(BUILD)/top/default/lm_top_tb +verilator+rand+reset+2 +verilator+seed+$$s --seed $$s \
	  --cases dv/tests/cases --test reset_start --model; done)

$(BUILD)/results/top_sweep_min.res: $(BUILD)/top/min/lm_top_tb
	$(call run_test,top_sweep_min,$(call top_run,min,sweep,--model))

$(BUILD)/results/top_sweep_max.res: $(BUILD)/top/max/lm_top_tb
	$(call run_test,top_sweep_max,$(call top_run,max,sweep,--model))

# At 6-bit codes the gain is below one code per voltage code, so the
# thresholds round where they do not at the default size.
$(BUILD)/results/top_threshold_edges_min.res: $(BUILD)/top/min/lm_top_tb
	$(call run_test,top_threshold_edges_min,$(call top_run,min,threshold_edges,--model))

# A droop right after an increase that raised the need, on one rail of 4 and
# of 64 cores
$(BUILD)/results/top_increase_droop_min.res: $(BUILD)/top/min/lm_top_tb
	$(call run_test,top_increase_droop_min,$(call top_run,min,increase_droop,--model))

# Baselines taken during a droop at 4 x 1, then random droops after the
# warm-up, on eight seeds of the stimulus. At 32 x 4 firmware also raises
# base_shift from 6 to 8 in the apply after the one that enables the intake.
WARMUP_DROOP_SEEDS := 1 2 3 4 5 6 7 8
TESTS += top_warmup_droop_min top_warmup_shift_raise

# $(call warmup_seeds,SIZE,TEST)
warmup_seeds = fail=0; for s in $(WARMUP_DROOP_SEEDS); do \
  $(BUILD)/top/$(1)/lm_top_tb +verilator+rand+reset+2 +verilator+seed+$$s --seed $$s \
  --cases dv/tests/cases --test $(2) --model || fail=1; done; exit $$fail

$(BUILD)/results/top_warmup_droop_min.res: $(BUILD)/top/min/lm_top_tb
	$(call run_test,top_warmup_droop_min,$(call warmup_seeds,min,warmup_droop))

$(BUILD)/results/top_warmup_shift_raise.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,top_warmup_shift_raise,$(call warmup_seeds,default,warmup_shift_raise))

$(BUILD)/results/top_increase_droop_wide1.res: $(BUILD)/top/wide1/lm_top_tb
	$(call run_test,top_increase_droop_wide1,$(call top_run,wide1,increase_droop,--model))

# TARGET MEASUREMENTS
.PHONY: latency capping metering sweep

latency: $(BUILD)/top/default/lm_top_tb
	@mkdir -p $(BUILD)/reports
	$(call top_run,default,latency_full,--full --model --report $(BUILD)/reports/latency.txt)

capping: $(BUILD)/top/default/lm_top_tb
	@mkdir -p $(BUILD)/reports
	$(call top_run,default,capping,--full --model --report $(BUILD)/reports/capping.txt)

metering: $(BUILD)/top/default/lm_top_tb
	@mkdir -p $(BUILD)/reports
	$(call top_run,default,metering,--full --model --report $(BUILD)/reports/metering.txt)

SWEEP_SIZES := min max wide1 odd

sweep: $(addprefix $(BUILD)/top/,$(addsuffix /lm_top_tb,$(SWEEP_SIZES)))
	@mkdir -p $(BUILD)/reports
	@rm -f $(BUILD)/reports/sweep.txt
	@set -e; fail=0; for s in $(SWEEP_SIZES); do \
	  if $(BUILD)/top/$$s/lm_top_tb +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) \
	    --seed $(TOP_SEED) --cases dv/tests/cases --test sweep --full \
	    --report $(BUILD)/reports/sweep_$$s.txt > $(BUILD)/reports/sweep_$$s.log 2>&1; then \
	    echo "PASS sweep size $$s" | tee -a $(BUILD)/reports/sweep.txt; \
	  else echo "FAIL sweep size $$s (log $(BUILD)/reports/sweep_$$s.log)" | tee -a $(BUILD)/reports/sweep.txt; fail=1; fi; \
	done; \
	if $(call top_run,wide1,increase_droop,--model) > $(BUILD)/reports/increase_droop_wide1.log 2>&1; then \
	  echo "PASS increase_droop size wide1" | tee -a $(BUILD)/reports/sweep.txt; \
	else echo "FAIL increase_droop size wide1 (log $(BUILD)/reports/increase_droop_wide1.log)" \
	  | tee -a $(BUILD)/reports/sweep.txt; fail=1; fi; exit $$fail
