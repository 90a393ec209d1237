# Regulator alert: the harness drive and plant comparator in the test list,
# and the trip latency and closed-loop runs of make alert.

ALERT_TESTS := top_alert_drive top_alert_plant

TESTS += $(ALERT_TESTS)

$(addprefix $(BUILD)/results/,$(addsuffix .res,$(ALERT_TESTS))): $(BUILD)/results/%.res: $(BUILD)/top/default/lm_top_tb
	$(call run_test,$*,$(call top_run,default,$(patsubst top_%,%,$*)))

# MAKE ALERT
# Each run writes its own report and log, and report.txt collects the
# verdicts and figures in the order below.
.PHONY: alert

ALERT_DIR = $(BUILD)/alert
ALERT_RUNS := alert_drive:default alert_plant:default alert_latency:default alert_latency:wide1 \
  alert_closed_loop:default

alert: $(BUILD)/top/default/lm_top_tb $(BUILD)/top/wide1/lm_top_tb
	@mkdir -p $(ALERT_DIR)
	@rm -f $(ALERT_DIR)/report.txt
	@fail=0; for run in $(ALERT_RUNS); do \
	  test=$${run%%:*}; size=$${run##*:}; name=$${test}_$$size; rm -f $(ALERT_DIR)/$$name.txt; \
	  if $(BUILD)/top/$$size/lm_top_tb +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED) --seed $(TOP_SEED) \
	    --cases dv/tests/cases --test $$test --model --report $(ALERT_DIR)/$$name.txt \
	    > $(ALERT_DIR)/$$name.log 2>&1; then \
	    echo "PASS $$test size $$size" >> $(ALERT_DIR)/report.txt; \
	  else echo "FAIL $$test size $$size (log $(ALERT_DIR)/$$name.log)" >> $(ALERT_DIR)/report.txt; fail=1; fi; \
	  if [ -f $(ALERT_DIR)/$$name.txt ]; then sed 's/^/  /' $(ALERT_DIR)/$$name.txt >> $(ALERT_DIR)/report.txt; fi; \
	done; cat $(ALERT_DIR)/report.txt; exit $$fail
