# Laomedeia-PMC build, lint, elaboration and tests.

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

# SIZE POINTS
SIZE ?= default
SIZE_DEFS_default :=
SIZE_DEFS_min := -DLM_NUM_CORES=4 -DLM_NUM_RAILS=1 -DLM_SENSOR_W=6 -DLM_NUM_EVENTS=8 -DLM_ACT_W=8
SIZE_DEFS_max := -DLM_NUM_CORES=64 -DLM_NUM_RAILS=8 -DLM_SENSOR_W=10 -DLM_NUM_EVENTS=16 -DLM_ACT_W=16
SIZE_DEFS_wide1 := -DLM_NUM_CORES=64 -DLM_NUM_RAILS=1 -DLM_SENSOR_W=8 -DLM_NUM_EVENTS=16 -DLM_ACT_W=16
SIZE_DEFS_odd := -DLM_NUM_CORES=40 -DLM_NUM_RAILS=8 -DLM_SENSOR_W=8 -DLM_NUM_EVENTS=16 -DLM_ACT_W=16
LINT_SIZES := default min max

RTL_F := rtl/lm_top.f
CHK_F := rtl/lm_checkers.f

# COMPILER CACHE
# Verilator's C++ compiles go through ccache when it is installed. The cache
# lives in the build folder, so a clean build starts cold, and the mutant
# copies share it with the test builds of the same run. Paths are taken
# relative to the repository, so a copy hits the entries of the original.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif

# Common Verilator options for every simulation build
VL_SIM_FLAGS := -Werror-USERFATAL --assert --x-assign unique --x-initial unique -Wno-fatal \
  -Wno-lint -Wno-style --timescale 1ns/1ps -O2

# VERILATED BUILDS
# Verilator writes the C++ with --cc and no --build, and vl_make compiles it
# in a sub-make that takes its jobs from the calling make. A unit model is
# compiled as one file, because at these sizes split files cost more in
# precompiled headers than they save (droop at 32 x 4: 20 s of CPU against
# 34 s). lm_top keeps its split files, which finish sooner on two cores.
# The run-time library is compiled with the same flags in every build, so
# ccache compiles it once per run. It is compiled at -O2, because its
# assertion switch test runs for every assertion on every cycle. That takes
# 5 s more of compile per run and saves about 6 % of every long run.
# VL_OPT_SLOW, when set, replaces C_OPT for the code that runs once at
# construction. make coverage sets it to -O0, because the coverage point
# table of lm_top is one function that g++ took over 20 minutes on at -O1.
# $(call vl_make,MDIR,PREFIX,C_OPT,TB_CFLAGS[,PARALLEL])
VL_RUNTIME_OPT := -O2
vl_make = $(MAKE) --no-print-directory -C $(1) -f $(2).mk -f $(CURDIR)/dv/harness/verilated_user.mk \
  VM_PARALLEL_BUILDS=$(or $(5),0) OPT_FAST="$(3)" OPT_SLOW="$(or $(VL_OPT_SLOW),$(3))" \
  OPT_GLOBAL="$(VL_RUNTIME_OPT)" TB_CFLAGS="$(4)"

.PHONY: all lint elab test clean help

all: lint elab test

help:
	@echo "make lint | elab | test | coverage | formal | synth | pnr | pnr-units | pnr-summary | pnr-port-hold | gatesim | resetx | clean"

# LINT
# Each size point is its own target, so make -j runs them side by side.
lint: $(addprefix lint-size-,$(LINT_SIZES))
	@echo "lint passed"

lint-size-%:
	@echo "verilator lint, size $*"
	@$(VERILATOR) --lint-only -Wall --top-module lm_top rtl/lint/verilator.vlt \
	  $(SIZE_DEFS_$*) -f $(RTL_F)
	@echo "slang, size $*"
	@$(SLANG) --top lm_top -Weverything -Werror $$(sed 's/#.*//' rtl/lint/slang.waivers) \
	  $(SIZE_DEFS_$*) -f $(RTL_F) -q

# ELABORATION
# The largest size point takes longest, so it starts first under make -j.
ELAB_ORDER := max default min

elab: $(addprefix elab-size-,$(ELAB_ORDER))
	@echo "elab passed"

elab-size-%:
	@mkdir -p $(BUILD)/elab
	@echo "yosys elaboration, size $*"
	@DEFS="$(SIZE_DEFS_$*)" RTL_F=$(RTL_F) TMPDIR=/tmp $(YOSYS) -q \
	  -l $(BUILD)/elab/elab_$*.log -c syn/elab.tcl

# TESTS
# Each fragment appends names to TESTS and gives a rule for $(BUILD)/results/NAME.res
# written by $(call run_test,NAME,COMMAND).
TESTS :=
RESULTS = $(addprefix $(BUILD)/results/,$(addsuffix .res,$(TESTS)))

define run_test
	@mkdir -p $(BUILD)/results $(BUILD)/logs
	@if ( $(2) ) > $(BUILD)/logs/$(1).log 2>&1; then \
	  echo PASS > $(BUILD)/results/$(1).res; echo "PASS $(1)"; \
	else \
	  echo FAIL > $(BUILD)/results/$(1).res; echo "FAIL $(1) (log: $(BUILD)/logs/$(1).log)"; \
	fi
endef

-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/tests/top.mk
-include dv/tests/model.mk
-include $(filter-out dv/tests/top.mk dv/tests/model.mk,$(sort $(wildcard dv/tests/*.mk)))
-include dv/formal/formal.mk
-include dv/coverage.mk

# JOB ORDER
# make starts goals in the order given. The runs that took over 20 s on two
# cores go first, longest first, so that the last minutes are not spent on
# one long run with the other core idle. The other top-level tests follow,
# and the unit builds and their short runs fill the gaps.
LONG_TESTS := target_metering target_windup target_capping top_sweep_max model_randcfg_max \
  target_limits top_guardband_short top_climb_vector model_fastrand_max top_droop_freq_change \
  top_warmup_shift_raise
LONG_FIRST = $(addprefix $(BUILD)/results/,$(addsuffix .res,$(filter $(TESTS),$(LONG_TESTS))))
TOP_FIRST = $(filter $(BUILD)/results/top_% $(BUILD)/results/model_% $(BUILD)/results/target_%,$(RESULTS))
TEST_ORDER = $(LONG_FIRST) $(filter-out $(LONG_FIRST),$(TOP_FIRST)) \
  $(filter-out $(LONG_FIRST) $(TOP_FIRST),$(RESULTS))

# make -j queues a job when its prerequisites are done, behind every job
# queued before it. The lm_top binaries are therefore built in a first pass,
# or their links would wait for every unit build. A failure here is reported
# again by the second pass. The first pass builds only the binaries that a
# test of the list runs, which it reads from make's rule database as the
# first prerequisite of each result, so lm_top_tb at 64 x 8 is not built
# for the model tests alone.
TOP_BINARIES := $(foreach s,default max min,$(BUILD)/top/$(s)/lm_top_tb $(BUILD)/model/$(s)/model_tb)
test_binaries = $(MAKE) --no-print-directory -pq $(firstword $(RESULTS)) 2>/dev/null \
  | sed -n 's@^$(BUILD)/results/\([^:]*\)\.res: \([^ ]*\).*@\1 \2@p' \
  | awk -v tests="$(TESTS)" -v binaries="$(TOP_BINARIES)" \
  'BEGIN { split(tests, t, " "); for (i in t) run[t[i]] = 1; \
  split(binaries, b, " "); for (i in b) top[b[i]] = 1 } run[$$1] && top[$$2] { print $$2 }' | sort -u

# A pass with no goals would make the default goal, so an empty list skips it.
test:
	@rm -rf $(BUILD)/results
	@binaries="$$($(test_binaries))"; \
	if [ -n "$$binaries" ]; then $(MAKE) --no-print-directory -k -j$(JOBS) $$binaries || true; fi
	$(if $(strip $(TEST_ORDER)),@$(MAKE) --no-print-directory -k -j$(JOBS) $(TEST_ORDER))
	@python3 dv/summarize.py $(BUILD)/results dv/known_failing.txt $(TESTS)

clean:
	rm -rf $(BUILD)

# MUTANTS
# Each mutant is applied to a copy under $(BUILD)/mutants and never to the
# product RTL. The copies start from the unit builds that make test left in
# $(BUILD). UNITS selects rows by unit, and an empty UNITS on the command
# line is refused so CI cannot fall back to every row by accident.
MUTANT_JOBS ?= 2

.PHONY: mutants mutants-draw

mutants:
	@$(if $(filter command line environment,$(origin UNITS)),$(if $(strip $(UNITS)),,\
	  echo "mutants: UNITS is empty" && exit 1))
	python3 dv/mutants/run.py --build $(BUILD)/mutants --seed $(BUILD) --jobs $(MUTANT_JOBS) \
	  --units "$(UNITS)"

mutants-draw:
	python3 dv/mutants/draw.py $(UNIT) $(addprefix --test ,$(MUTANT_TEST)) \
	  $(if $(MUTANT_FILES),--files "$(MUTANT_FILES)") $(addprefix --lines ,$(MUTANT_LINES)) \
	  $(if $(MUTANT_COUNT),--count $(MUTANT_COUNT))

# SWEEP
# Lint and elaborate lm_top at every size point. A point is a SIZE_DEFS_ name.
# The simulation sweep at the corners is the separate sweep target.
SIZE_DEFS_c8r8 := -DLM_NUM_CORES=8 -DLM_NUM_RAILS=8 -DLM_SENSOR_W=7 -DLM_NUM_EVENTS=12 -DLM_ACT_W=9
SIZE_DEFS_c16r2 := -DLM_NUM_CORES=16 -DLM_NUM_RAILS=2 -DLM_SENSOR_W=9 -DLM_NUM_EVENTS=10 -DLM_ACT_W=12
SWEEP_POINTS := min default max wide1 odd c8r8 c16r2

.PHONY: sweep-lint

sweep-lint:
	@rm -rf $(BUILD)/sweep-lint
	@$(MAKE) --no-print-directory -k $(addprefix sweep-lint-,$(SWEEP_POINTS))
	@echo "sweep-lint passed: $(SWEEP_POINTS)"

sweep-lint-%:
	@mkdir -p $(BUILD)/sweep-lint
	@$(if $(filter $*,$(SWEEP_POINTS)),true,echo "sweep-lint: unknown point $*" && exit 1)
	@echo "sweep-lint $*: $(or $(SIZE_DEFS_$*),default sizes)"
	@$(VERILATOR) --lint-only -Wall --top-module lm_top rtl/lint/verilator.vlt \
	  $(SIZE_DEFS_$*) -f $(RTL_F) > $(BUILD)/sweep-lint/lint_$*.log 2>&1 \
	  || { cat $(BUILD)/sweep-lint/lint_$*.log; echo "sweep-lint $*: verilator lint failed"; exit 1; }
	@$(SLANG) --top lm_top -Weverything -Werror $$(sed 's/#.*//' rtl/lint/slang.waivers) \
	  $(SIZE_DEFS_$*) -f $(RTL_F) -q > $(BUILD)/sweep-lint/slang_$*.log 2>&1 \
	  || { cat $(BUILD)/sweep-lint/slang_$*.log; echo "sweep-lint $*: slang failed"; exit 1; }
	@DEFS="$(SIZE_DEFS_$*)" RTL_F=$(RTL_F) TMPDIR=/tmp $(YOSYS) -q \
	  -l $(BUILD)/sweep-lint/elab_$*.log -c syn/elab.tcl \
	  || { echo "sweep-lint $*: yosys elaboration failed"; exit 1; }

# SYNTHESIS
# The stock OpenROAD flow synthesizes the default size into $(SYNTH_DIR)/flow,
# then OpenSTA times the netlist at the slow corner and syn/report.py sums up.
# The flow does not track its own settings, so any change to them or to the
# RTL starts it again from a clean result folder.
SYNTH_DIR := $(BUILD)/synth
SYNTH_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(SYNTH_DIR)/flow)
SYNTH_NETLIST := $(SYNTH_DIR)/flow/results/asap7/lm_top/base/1_2_yosys.v
SYNTH_INPUTS := $(shell sed 's/#.*//' $(RTL_F)) syn/config.mk syn/constraints.sdc \
  syn/lm_clk_gate.sv
SYNTH_CORES ?= 2

.PHONY: synth

$(SYNTH_NETLIST): $(SYNTH_INPUTS)
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" \
	  || { echo "synth: FLOW_HOME does not point at the OpenROAD flow"; exit 1; }
	@rm -rf $(SYNTH_DIR)/flow
	@mkdir -p $(SYNTH_DIR)
	@start=$$(date +%s); \
	TMPDIR=/tmp NUM_CORES=$(SYNTH_CORES) $(SYNTH_FLOW) synth > $(SYNTH_DIR)/flow.log 2>&1 \
	  || { tail -n 30 $(SYNTH_DIR)/flow.log; echo "synth: the flow failed"; exit 1; }; \
	echo "flow $$(( $$(date +%s) - start )) s" > $(SYNTH_DIR)/flow_time.txt

synth: $(SYNTH_NETLIST)
	@rm -f $(SYNTH_DIR)/summary.rpt $(SYNTH_DIR)/paths.rpt $(SYNTH_DIR)/endpoints.tsv \
	  $(SYNTH_DIR)/cells.tsv
	@libs="$$($(SYNTH_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	test -n "$$libs" || { echo "synth: no slow-corner liberty files"; exit 1; }; \
	start=$$(date +%s); \
	STA_LIBS="$$libs" STA_NETLIST=$(SYNTH_NETLIST) STA_SDC=syn/constraints.sdc \
	  STA_OUT=$(SYNTH_DIR) TMPDIR=/tmp sta -no_init -no_splash -exit syn/sta.tcl \
	  > $(SYNTH_DIR)/sta.log 2>&1 || { tail -n 20 $(SYNTH_DIR)/sta.log; exit 1; }; \
	echo "sta $$(( $$(date +%s) - start )) s" > $(SYNTH_DIR)/sta_time.txt
	@cat $(SYNTH_DIR)/flow_time.txt $(SYNTH_DIR)/sta_time.txt
	@python3 syn/report.py $(SYNTH_DIR) $(SYNTH_DIR)/flow/reports/asap7/lm_top/base

# LAYOUT
# The stock flow lays out one reduced size point through routing, then
# OpenSTA times the routed netlist with its extracted parasitics at each
# corner and syn/pnr_report.py sums up. The report fails on negative slack
# at any corner, on a DRC violation and on a net that the extracted
# parasitics show unrouted or open. The size is a make variable, and the
# RTL, constraints and flow settings are those of make synth. PNR_UNIT names
# one unit of lm_top to lay out on its own, and without it the whole block
# is laid out.
PNR_SIZE ?= 8x2
PNR_UNIT ?=
PNR_DEFS_8x2 := -D LM_NUM_CORES=8 -D LM_NUM_RAILS=2 -D LM_SENSOR_W=8 -D LM_NUM_EVENTS=16 -D LM_ACT_W=16
PNR_DEFS := $(PNR_DEFS_$(PNR_SIZE))
PNR_TOP := $(if $(PNR_UNIT),$(PNR_UNIT),lm_top)
PNR_SIZE_DIR := $(BUILD)/pnr_$(PNR_SIZE)
PNR_DIR := $(PNR_SIZE_DIR)/$(PNR_TOP)
# The flow runs one step at a time, without the jobs and keep-going of
# make pnr-units. Its floorplan step writes 2_1_floorplan.sdc without naming
# it as a target, so a parallel make asks for that file before the step has
# run and gives up on it.
PNR_FLOW = $(MAKE) --no-print-directory -j1 -S -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/flow) \
  LM_SIZE_DEFINES="$(PNR_DEFS)" LM_UNIT=$(PNR_UNIT)
PNR_RESULTS := $(PNR_DIR)/flow/results/asap7/$(PNR_TOP)/base
PNR_FINAL := $(PNR_RESULTS)/6_final.odb
PNR_CORES ?= 2
PNR_CORNERS := WC BC

# Units in the order they are laid out, the largest at 8 x 2 first, and the
# units whose RTL holds a clock gate
PNR_UNITS := lm_regs lm_pmeter lm_vfseq lm_limit lm_alloc lm_snsif lm_therm lm_didt lm_safe \
  lm_droop lm_agb lm_valert
PNR_GATED := $(foreach u,$(PNR_UNITS),$(if $(shell grep -l lm_clk_gate rtl/$(u:lm_%=%)/*.sv),$(u)))
PNR_REPORT_FLAGS = --top $(PNR_TOP) $(if $(PNR_UNIT),--unit) \
  $(if $(filter $(PNR_TOP),lm_top $(PNR_GATED)),--gated)

.PHONY: pnr pnr-units pnr-summary

$(PNR_FINAL): $(SYNTH_INPUTS)
	@test -n "$(PNR_DEFS)" || { echo "pnr: no size point $(PNR_SIZE)"; exit 1; }
	@test -z "$(PNR_UNIT)" -o -n "$(filter $(PNR_UNIT),$(PNR_UNITS))" \
	  || { echo "pnr: $(PNR_UNIT) is not a unit of lm_top"; exit 1; }
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" \
	  || { echo "pnr: FLOW_HOME does not point at the OpenROAD flow"; exit 1; }
	@rm -rf $(PNR_DIR)/flow $(PNR_DIR)/sta_* $(PNR_DIR)/report.txt
	@mkdir -p $(PNR_DIR)
	@start=$$(date +%s); \
	TMPDIR=/tmp NUM_CORES=$(PNR_CORES) $(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 \
	  || { tail -n 30 $(PNR_DIR)/flow.log; echo "pnr: the flow failed on $(PNR_TOP)"; exit 1; }; \
	echo "flow $$(( $$(date +%s) - start )) s" > $(PNR_DIR)/flow_time.txt

# $(call pnr_sta,NETLIST,SPEF,OUT_DIR,PROPAGATED) times a netlist at every corner.
define pnr_sta
	@set -e; for corner in $(PNR_CORNERS); do \
	  libs="$$($(PNR_FLOW) print-$${corner}_LIB_FILES | sed -n "s/^$${corner}_LIB_FILES: //p")"; \
	  test -n "$$libs" || { echo "pnr: no $$corner liberty files"; exit 1; }; \
	  rm -rf $(3)/sta_$$corner; \
	  STA_LIBS="$$libs" STA_NETLIST=$(1) STA_SPEF=$(2) STA_SDC=syn/constraints.sdc \
	    STA_TOP=$(PNR_TOP) STA_OUT=$(3)/sta_$$corner STA_PROPAGATED=$(4) TMPDIR=/tmp \
	    sta -no_init -no_splash -exit syn/pnr_sta.tcl > $(3)/sta_$$corner.log 2>&1 \
	    || { tail -n 20 $(3)/sta_$$corner.log; echo "pnr: OpenSTA failed at $$corner"; exit 1; }; \
	done
endef

pnr: $(PNR_FINAL)
	$(call pnr_sta,$(PNR_RESULTS)/6_final.v,$(PNR_RESULTS)/6_final.spef,$(PNR_DIR),1)
	@python3 syn/pnr_report.py $(PNR_REPORT_FLAGS) $(PNR_DIR) final $(PNR_CORNERS) \
	  | tee $(PNR_DIR)/report.txt; test $${PIPESTATUS[0]} -eq 0

# UNIT BY UNIT
# Two units at a time, the largest first. A unit that fails leaves its log
# in the size folder and the others go on. The summary then lists every
# missed target, and the target fails if a unit or the summary failed.
PNR_UNIT_JOBS ?= 2

pnr-units:
	@mkdir -p $(PNR_SIZE_DIR)
	@$(MAKE) --no-print-directory -k -j$(PNR_UNIT_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS)); \
	units=$$?; \
	$(MAKE) --no-print-directory pnr-summary && test $$units -eq 0

pnr-unit-%:
	@echo "pnr: $* started $$(date -u +%H:%M:%S)"
	@$(MAKE) --no-print-directory pnr PNR_UNIT=$* > $(PNR_SIZE_DIR)/$*.log 2>&1 \
	  && echo "pnr: $* done $$(date -u +%H:%M:%S)" \
	  || { echo "pnr: $* failed $$(date -u +%H:%M:%S), see $(PNR_SIZE_DIR)/$*.log"; exit 1; }

pnr-summary:
	@python3 syn/pnr_report.py --summary --gated-units "$(PNR_GATED)" --corners "$(PNR_CORNERS)" \
	  $(PNR_SIZE_DIR) $(PNR_UNITS)

# ROUTED UNITS
# The checks of routed units (pnr-port-hold, gatesim, resetx) read them from
# PNR_ROUTED_DIR, our own size folder unless it names that of another copy
# of the repository. Their own outputs stay in our build folder.
PNR_ROUTED_DIR ?= $(PNR_SIZE_DIR)

# PORT HOLD
# The paths from one input port of a routed unit, timed at every corner with
# the extracted parasitics. By default this is apb_psel of lm_regs, whose
# hold buffers cost the setup budget unless the minimum input delays carry
# the clock-latency allowance of the constraints.
PNR_HOLD_UNIT ?= lm_regs
PNR_HOLD_PORT ?= apb_psel
PNR_HOLD_RESULTS = $(PNR_ROUTED_DIR)/$(PNR_HOLD_UNIT)/flow/results/asap7/$(PNR_HOLD_UNIT)/base
PNR_HOLD_DIR = $(BUILD)/pnr_hold/$(PNR_HOLD_UNIT)_$(PNR_HOLD_PORT)

.PHONY: pnr-port-hold

pnr-port-hold:
	@test -f $(PNR_HOLD_RESULTS)/6_final.spef -a -f $(PNR_HOLD_RESULTS)/6_final.v \
	  || { echo "pnr-port-hold: $(PNR_HOLD_UNIT) is not routed, no $(PNR_HOLD_RESULTS)/6_final.spef"; \
	  exit 1; }
	@rm -rf $(PNR_HOLD_DIR)
	@mkdir -p $(PNR_HOLD_DIR)
	@set -e; for corner in $(PNR_CORNERS); do \
	  libs="$$($(PNR_FLOW) print-$${corner}_LIB_FILES | sed -n "s/^$${corner}_LIB_FILES: //p")"; \
	  test -n "$$libs" || { echo "pnr-port-hold: no $$corner liberty files"; exit 1; }; \
	  STA_LIBS="$$libs" STA_NETLIST=$(PNR_HOLD_RESULTS)/6_final.v STA_SPEF=$(PNR_HOLD_RESULTS)/6_final.spef \
	    STA_SDC=syn/constraints.sdc STA_TOP=$(PNR_HOLD_UNIT) STA_PORT=$(PNR_HOLD_PORT) \
	    STA_OUT=$(PNR_HOLD_DIR)/sta_$$corner TMPDIR=/tmp \
	    sta -no_init -no_splash -exit syn/pnr_port_hold.tcl > $(PNR_HOLD_DIR)/sta_$$corner.log 2>&1 \
	    || { tail -n 20 $(PNR_HOLD_DIR)/sta_$$corner.log; echo "pnr-port-hold: OpenSTA failed at $$corner"; \
	    exit 1; }; \
	  grep -q "^port hold: reports written" $(PNR_HOLD_DIR)/sta_$$corner.log \
	    || { tail -n 20 $(PNR_HOLD_DIR)/sta_$$corner.log; echo "pnr-port-hold: OpenSTA stopped at $$corner"; \
	    exit 1; }; \
	done
	@python3 syn/pnr_port_hold.py --top $(PNR_HOLD_UNIT) --port $(PNR_HOLD_PORT) $(PNR_HOLD_DIR) \
	  $(PNR_CORNERS) | tee $(PNR_HOLD_DIR)/report.txt; test $${PIPESTATUS[0]} -eq 0

# STAGE TIMING
# A stage before routing (PNR_STAGE: 3_place, 4_cts or 5_1_grt of a flow run
# that has reached it) is timed the same way with parasitics estimated from
# the placement or the global route. It does not start the flow.
PNR_STAGE ?= 4_cts
PNR_STAGE_DIR := $(PNR_DIR)/stage_$(PNR_STAGE)
PNR_STAGE_PARASITICS = $(if $(filter 5_1_grt,$(PNR_STAGE)),global_routing,placement)

PNR_STAGE_PROPAGATED = $(if $(filter 3_place,$(PNR_STAGE)),0,1)

.PHONY: pnr-stage

$(PNR_STAGE_DIR)/netlist.v: $(PNR_RESULTS)/$(PNR_STAGE).odb syn/pnr_export.tcl
	@rm -rf $(PNR_STAGE_DIR)
	@mkdir -p $(PNR_STAGE_DIR)
	@libs="$$($(PNR_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	EXPORT_LIBS="$$libs" EXPORT_ODB=$< EXPORT_SDC=syn/constraints.sdc \
	  EXPORT_RC=$(FLOW_HOME)/platforms/asap7/setRC.tcl EXPORT_PARASITICS=$(PNR_STAGE_PARASITICS) \
	  EXPORT_OUT=$(PNR_STAGE_DIR) TMPDIR=/tmp openroad -exit -no_init -no_splash syn/pnr_export.tcl \
	  > $(PNR_STAGE_DIR)/export.log 2>&1 \
	  || { tail -n 20 $(PNR_STAGE_DIR)/export.log; echo "pnr-stage: export failed"; exit 1; }

pnr-stage: $(PNR_STAGE_DIR)/netlist.v
	$(call pnr_sta,$<,$(PNR_STAGE_DIR)/parasitics.spef,$(PNR_STAGE_DIR),$(PNR_STAGE_PROPAGATED))
	@python3 syn/pnr_report.py $(PNR_REPORT_FLAGS) $(PNR_DIR) $(PNR_STAGE) $(PNR_CORNERS)

-include dv/gate/gate.mk
