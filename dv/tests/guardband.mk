.PHONY: guardband

TESTS += top_guardband_short top_guardband_ir_low

$(BUILD)/results/top_guardband_short.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,top_guardband_short,$(call top_run,default,guardband_short,))

$(BUILD)/results/top_guardband_ir_low.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,top_guardband_ir_low,$(call top_run,default,guardband_ir_low,))

# Each resonance is its own run with its three bounds, so make -j2 runs two
# of them side by side. The report joins them, and the target fails when any
# run missed.
GUARDBAND_MHZ := 50 100 150

# Bench options of the resonance runs, empty for the judged run.
# +l1_window=W and +l1_margins=SET/RELEASE replace the reset level-1 setting,
# +gb_fixed=C0,C1,C2,C3 measures the fixed run at those codes without the
# search, +gb_bounds=0 skips the bounds and +gb_trace prints the rail's
# history before each timing failure of the adaptive run.
GUARDBAND_ARGS ?=

$(BUILD)/reports/guardband_%.txt: $(BUILD)/top/default/lm_top_tb
	@mkdir -p $(BUILD)/reports
	$(call top_run,default,guardband_$*,--full --report $@.part $(GUARDBAND_ARGS)) > $(BUILD)/reports/guardband_$*.log 2>&1; \
	  status=$$?; mv $@.part $@; echo "guardband $* MHz: exit $$status" >> $@; exit 0

# The cost of the droop response on the vector and compute workloads runs
# beside them.
$(BUILD)/reports/guardband_cost.txt: $(BUILD)/top/default/lm_top_tb
	@mkdir -p $(BUILD)/reports
	$(call top_run,default,guardband_cost,--full --report $@.part) > $(BUILD)/reports/guardband_cost.log 2>&1; \
	  status=$$?; mv $@.part $@; echo "guardband cost: exit $$status" >> $@; exit 0

guardband: $(addprefix $(BUILD)/reports/guardband_,$(addsuffix .txt,$(GUARDBAND_MHZ) cost))
	@cat $^ > $(BUILD)/reports/guardband.txt
	@cat $(BUILD)/reports/guardband.txt
	@! grep -q "exit [1-9]" $(BUILD)/reports/guardband.txt
