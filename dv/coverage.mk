# COVERAGE
# make coverage runs the test list of make test on coverage builds of the
# same testbenches, under $(COV_BUILD), then merges the data and reports line,
# branch and cover-point figures per unit against COV_TARGET. The test rules
# are the ones make test uses. The sub-make only changes the build folder,
# adds the coverage options and the coverage writer to every Verilator call,
# and gives each test its own data file, so the runs spread over COV_JOBS
# parallel jobs and verilator_coverage merges their files at the end. As in
# make test, the lm_top binaries are built in a first pass and the long runs
# start first. The report fails the target when a test failed that is not
# known to fail, or when a test left no result or no data file.

COV_BUILD ?= $(BUILD)/cov
COV_JOBS ?= 8
COV_TARGET ?= 90
COV_WAIVERS := dv/coverage_waivers.txt

# Tests that run no Verilated model and so write no data. The target result
# of the short guardband run reads the log of top_guardband_short.
COV_NO_RTL := model_unit top_guardband_short_target

COV_VERILATOR = $(VERILATOR) --coverage-line --coverage-user \
  $(abspath dv/coverage/lm_cov_dump.sv) $(abspath dv/coverage/lm_cov_bind.sv) \
  $(abspath dv/coverage/lm_cov_dump.cpp)

.PHONY: coverage coverage-report coverage-tests

# A precompiled header of the construction code made by an earlier build at
# another optimization level is refused by g++, and make would not rebuild
# it, so it is removed once when the builds move to -O0.
coverage:
	@rm -rf $(COV_BUILD)/results $(COV_BUILD)/data $(COV_BUILD)/logs
	@if [ ! -e $(COV_BUILD)/slow_O0.stamp ]; then \
	  rm -f $(COV_BUILD)/top/*/obj/*__pch.h.slow.gch; mkdir -p $(COV_BUILD); touch $(COV_BUILD)/slow_O0.stamp; fi
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory BUILD=$(COV_BUILD) LM_COVERAGE_RUN=1 JOBS=$(COV_JOBS) \
	  VL_OPT_SLOW=-O0 VERILATOR="$(COV_VERILATOR)" coverage-tests; \
	echo "coverage: builds and runs took $$(( $$(date +%s) - start )) s on $(COV_JOBS) jobs"
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@python3 dv/coverage/report.py --data $(COV_BUILD)/data --results $(COV_BUILD)/results \
	  --known dv/known_failing.txt --waivers $(COV_WAIVERS) --target $(COV_TARGET) \
	  --out $(COV_BUILD)/report --no-rtl "$(COV_NO_RTL)" --tests "$(TESTS)"

ifdef LM_COVERAGE_RUN

# The two passes of make test. The lists are expanded in the recipe,
# because the Makefile sets them after this file is read.
coverage-tests:
	$(if $(strip $(TOP_BINARIES)),@$(MAKE) --no-print-directory -k -j$(JOBS) $(TOP_BINARIES) || true)
	$(if $(strip $(TEST_ORDER)),@$(MAKE) --no-print-directory -k -j$(JOBS) $(TEST_ORDER) || true)

# The run_test of make test with the data file of the test in the environment
define run_test
	@mkdir -p $(BUILD)/results $(BUILD)/logs $(BUILD)/data
	@rm -f $(BUILD)/data/$(1).dat $(BUILD)/data/$(1).dat.*
	@if ( export LM_COVERAGE_DAT=$(abspath $(BUILD))/data/$(1).dat; $(2) ) > $(BUILD)/logs/$(1).log 2>&1; then \
	  echo PASS > $(BUILD)/results/$(1).res; echo "PASS $(1)"; \
	else \
	  echo FAIL > $(BUILD)/results/$(1).res; echo "FAIL $(1) (log: $(BUILD)/logs/$(1).log)"; \
	fi
endef

endif
