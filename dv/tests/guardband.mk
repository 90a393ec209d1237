.PHONY: guardband

TESTS += top_guardband_short top_guardband_short_target top_guardband_ir_low

# The short target run has two results. top_guardband_short is its exit
# code, which carries the timing-failure, invariant, harness and model
# checks, and top_guardband_short_target is the verdict of its saving and
# quiet share, read from the same log.
$(BUILD)/results/top_guardband_short.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,top_guardband_short,$(call top_run,default,guardband_short,--model))

$(BUILD)/results/top_guardband_short_target.res: $(BUILD)/results/top_guardband_short.res
	$(call run_test,top_guardband_short_target,grep "^target \|_target:" $(BUILD)/logs/top_guardband_short.log; \
	  grep -q "^PASS guardband_short_target:" $(BUILD)/logs/top_guardband_short.log)

$(BUILD)/results/top_guardband_ir_low.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,top_guardband_ir_low,$(call top_run,default,guardband_ir_low,--model))

# Each resonance is its own run with its three bounds, so make -j2 runs two
# of them side by side. The report joins them, and the target fails when any
# run failed a check or missed the target.
GUARDBAND_MHZ := 50 100 150

# Bench options of the resonance runs, empty for the judged run.
# +l1_window=W and +l1_margins=SET/RELEASE replace the reset level-1 setting,
# +gb_fixed=C0,C1,C2,C3 measures the fixed run at those codes without the
# search, +gb_bounds=0 skips the bounds, +gb_fusemin=0 skips the
# fused-minimum characterization and leaves the minimum open, and +gb_trace
# prints the rail's history before each timing failure of the adaptive run.
# +gb_l2=SET/RELEASE and +gb_ramp=DWELL replace the level-2 margins (4/5)
# and the throttle ramp step (64) of every run with the droop response, and
# +gb_die=SEED runs on the die of that silicon seed (7 when not given).
GUARDBAND_ARGS ?=

$(BUILD)/reports/guardband_%.txt: $(BUILD)/top/default/lm_top_tb
	@mkdir -p $(BUILD)/reports
	$(call top_run,default,guardband_$*,--full --model --report $@.part $(GUARDBAND_ARGS)) \
	  > $(BUILD)/reports/guardband_$*.log 2>&1; \
	  status=$$?; mv $@.part $@; echo "guardband $* MHz: exit $$status" >> $@; \
	  if grep -q "^PASS guardband_$*_target:" $(BUILD)/reports/guardband_$*.log; then \
	    echo "guardband $* MHz target: met" >> $@; else echo "guardband $* MHz target: missed" >> $@; fi; exit 0

# The cost of the droop response on the vector and compute workloads runs
# beside them.
$(BUILD)/reports/guardband_cost.txt: $(BUILD)/top/default/lm_top_tb
	@mkdir -p $(BUILD)/reports
	$(call top_run,default,guardband_cost,--full --model --report $@.part) > $(BUILD)/reports/guardband_cost.log 2>&1; \
	  status=$$?; mv $@.part $@; echo "guardband cost: exit $$status" >> $@; exit 0

guardband: $(addprefix $(BUILD)/reports/guardband_,$(addsuffix .txt,$(GUARDBAND_MHZ) cost))
	@cat $^ > $(BUILD)/reports/guardband.txt
	@cat $(BUILD)/reports/guardband.txt
	@! grep -q "exit [1-9]\|target: missed" $(BUILD)/reports/guardband.txt

# PLACEMENT SWEEP
# Level 2 at each assert/release pair and the throttle ramp at each step, on
# two dies other than the judged one (silicon seed 7), at every resonance.
# Each run holds the product path and the bench response at edge 0 and edge
# 1 at one setting, and each die's fixed baseline is its own run. Run it
# with make -j3 guardband_sweep.
SWEEP_DIES := 11 12
SWEEP_L2 := 1-2 2-3 3-4 4-5
SWEEP_RAMP := 64 16
SWEEP_DIR := $(BUILD)/reports/sweep

sweep_word = $(word $(1),$(subst _, ,$(2)))

$(SWEEP_DIR)/baseline_%.txt: $(BUILD)/top/default/lm_top_tb
	@mkdir -p $(SWEEP_DIR)
	$(call top_run,default,guardband_baseline_$(call sweep_word,2,$*),--full --report $@.part \
	  +gb_die=$(call sweep_word,1,$*)) > $(SWEEP_DIR)/baseline_$*.log 2>&1
	@mv $@.part $@

$(SWEEP_DIR)/run_%.txt: $(BUILD)/top/default/lm_top_tb
	@mkdir -p $(SWEEP_DIR)
	$(call top_run,default,guardband_sweep_$(call sweep_word,2,$*),--full --report $@.part \
	  +gb_die=$(call sweep_word,1,$*) +gb_l2=$(subst -,/,$(call sweep_word,3,$*)) \
	  +gb_ramp=$(call sweep_word,4,$*)) > $(SWEEP_DIR)/run_$*.log 2>&1
	@mv $@.part $@

SWEEP_BASELINES := $(foreach d,$(SWEEP_DIES),$(foreach m,$(GUARDBAND_MHZ),$(SWEEP_DIR)/baseline_$(d)_$(m).txt))
SWEEP_RUNS := $(foreach d,$(SWEEP_DIES),$(foreach m,$(GUARDBAND_MHZ),$(foreach l,$(SWEEP_L2),\
  $(foreach p,$(SWEEP_RAMP),$(SWEEP_DIR)/run_$(d)_$(m)_$(l)_$(p).txt))))

.PHONY: guardband_sweep
guardband_sweep: $(SWEEP_BASELINES) $(SWEEP_RUNS)
	@python3 dv/tests/guardband_sweep.py $(SWEEP_DIR) > $(BUILD)/reports/guardband_sweep.txt
	@cat $(BUILD)/reports/guardband_sweep.txt

# The fused-minimum characterization of the full runs on its own, at each
# resonance
$(BUILD)/reports/guardband_minimum_%.txt: $(BUILD)/top/default/lm_top_tb
	@mkdir -p $(BUILD)/reports
	$(call top_run,default,guardband_minimum_$*,--full --report $@.part $(GUARDBAND_ARGS)) \
	  > $(BUILD)/reports/guardband_minimum_$*.log 2>&1
	@mv $@.part $@

.PHONY: guardband_minimum
guardband_minimum: $(addprefix $(BUILD)/reports/guardband_minimum_,$(addsuffix .txt,$(GUARDBAND_MHZ)))
	@cat $^
