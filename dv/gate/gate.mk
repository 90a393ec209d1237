# Gate-level runs of the laid-out size point. lm_top is laid out unit by
# unit, so the gate-level lm_top is assembled from the routed netlist of each
# unit that has one. gatesim runs it under the C++ harness, and resetx runs
# it from X with Icarus and the ASAP7 cell models.

GATE_DIR := $(BUILD)/gate
GATE_DEFS := $(subst -D ,-D,$(PNR_DEFS))
GATE_STDCELL = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MODELS = $(sort $(wildcard $(GATE_STDCELL)/asap7sc7p5t_*_RVT_*.v)) $(GATE_STDCELL)/empty.v
GATE_LIBS = $$($(PNR_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')

# UNITS
# A unit counts as routed when its flow run has written the parasitics,
# which the flow writes after the final netlist. The units are taken from
# PNR_ROUTED_DIR, so a run can use the routed units of another copy of the
# repository. The other units stay RTL under the harness and the
# synthesized netlist of the block under Icarus, which does not read the
# RTL. GATE_UNITS narrows the routed units taken to those it names, and
# GATE_NETLIST_<unit> replaces a unit's final netlist by that of an earlier
# stage (netlist.v of make pnr-stage).
gate_final = $(PNR_ROUTED_DIR)/$(1)/flow/results/asap7/$(1)/base/6_final
gate_routed = $(or $(GATE_NETLIST_$(1)),$(call gate_final,$(1)).v)
gate_present = $(strip $(if $(GATE_NETLIST_$(1)),$(wildcard $(GATE_NETLIST_$(1))),\
  $(if $(wildcard $(call gate_final,$(1)).spef),$(wildcard $(call gate_final,$(1)).v))))
GATE_UNITS ?=
GATE_ROUTED_UNITS := $(strip $(foreach u,$(or $(GATE_UNITS),$(PNR_UNITS)),\
  $(if $(call gate_present,$(u)),$(u))))
ifneq ($(GATE_UNITS),)
ifneq ($(GATE_ROUTED_UNITS),$(strip $(GATE_UNITS)))
$(error GATE_UNITS names a unit with no routed netlist: $(filter-out $(GATE_ROUTED_UNITS),$(GATE_UNITS)))
endif
endif
GATE_SOURCE_RECORDS = $(foreach u,$(GATE_ROUTED_UNITS),$(GATE_DIR)/$(u)_source.txt)
GATE_UNIT_LIST := $(GATE_DIR)/units.txt

.PHONY: gate-force

# The list names the source of every unit, one line each. It is rewritten
# only when that changes, so the models that depend on it are rebuilt then.
# A unit left out by GATE_UNITS is listed as such, not as missing.
gate_comma := ,
gate_source = $(if $(GATE_NETLIST_$(1)),netlist of GATE_NETLIST_$(1),routed netlist)
gate_unit_line = $(strip $(if $(filter $(1),$(GATE_ROUTED_UNITS)),\
  $(1): $(call gate_source,$(1)) $(call gate_routed,$(1)),\
  $(if $(and $(GATE_UNITS),$(call gate_present,$(1))),$(1): RTL$(gate_comma) left out by GATE_UNITS,\
  $(1): RTL$(gate_comma) not routed (no $(call gate_final,$(1)).spef))))

$(GATE_UNIT_LIST): gate-force
	@mkdir -p $(@D)
	@rm -f $@.new
	@$(foreach u,$(PNR_UNITS),echo "$(call gate_unit_line,$(u))" >> $@.new;)
	@echo "$(words $(GATE_ROUTED_UNITS)) of $(words $(PNR_UNITS)) units from layout" >> $@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

# A routed netlist may come from another copy, whose time stamps say
# nothing about our build, so each one is recorded by path and checksum.
define gate_source_rule
$(GATE_DIR)/$(1)_source.txt: gate-force
	@mkdir -p $$(@D)
	@test -f $(call gate_routed,$(1)) || { echo "gate: no netlist $(call gate_routed,$(1))"; exit 1; }
	@echo "$(call gate_routed,$(1)) $$$$(md5sum < $(call gate_routed,$(1)) | cut -d ' ' -f 1)" > $$@.new
	@cmp -s $$@.new $$@ && rm $$@.new || mv $$@.new $$@
endef
$(foreach u,$(PNR_UNITS),$(eval $(call gate_source_rule,$(u))))

# FUNCTIONAL NETLISTS
# Verilator had not finished reading the primitive tables of the cell models
# after 20 minutes on the whole block, so for the harness yosys reads the
# cell functions from the liberty files of the flow, flattens each routed
# unit into them and writes plain Verilog. The clock gate is given as a
# statetable, which yosys does not read, so its function comes from
# dv/gate/lm_gate_icg.v. The physical-only cells come from the empty modules
# of the flow. The netlist is replaced only when its text changes, so a
# rerun of the final stages that leaves the cells as they were does not
# rebuild the model.
define gate_unit_rule
$(GATE_DIR)/$(1)_gate.v: $(GATE_DIR)/$(1)_source.txt dv/gate/lm_gate_icg.v
	@mkdir -p $$(@D)
	@libs="$$(GATE_LIBS)"; test -n "$$$$libs" || { echo "gate: no liberty files"; exit 1; }; \
	read_libs=""; for lib in $$$$libs; do read_libs="$$$$read_libs read_liberty -ignore_miss_func $$$$lib;"; done; \
	TMPDIR=/tmp $(YOSYS) -q -l $(GATE_DIR)/flatten_$(1).log -p "$$$$read_libs \
	  read_verilog dv/gate/lm_gate_icg.v; proc; read_verilog $(GATE_STDCELL)/empty.v; \
	  read_verilog $(call gate_routed,$(1)); hierarchy -check -top $(1); flatten; opt_clean -purge; \
	  write_verilog -noattr $$@.new"
	@cmp -s $$@.new $$@ && rm $$@.new || mv $$@.new $$@
endef
$(foreach u,$(PNR_UNITS),$(eval $(call gate_unit_rule,$(u))))

# The RTL of lm_top and of every unit not routed, with the routed units as
# netlists
GATE_RTL_FILES := $(shell sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' $(RTL_F))
GATE_SOURCES := $(filter-out $(foreach u,$(GATE_ROUTED_UNITS),$(filter-out %_pkg.sv,\
  $(filter rtl/$(u:lm_%=%)/%,$(GATE_RTL_FILES)))),$(GATE_RTL_FILES)) \
  $(foreach u,$(GATE_ROUTED_UNITS),$(GATE_DIR)/$(u)_gate.v)

# SIZE POINTS
# layout is the RTL at the laid-out size and gate the assembled lm_top. Both
# link the harness, plant and reference model of the other size points.
SIZE_DEFS_layout = $(GATE_DEFS)
SIZE_DEFS_gate = $(GATE_DEFS)
TOP_VL_OPT_layout := -O1
TOP_VL_OPT_gate := -O1
HARNESS_OPT_layout := -O2
HARNESS_OPT_gate := -O2
$(foreach s,layout gate,$(eval $(call harness_objects_rule,$(s))))
$(foreach s,layout gate,$(eval $(call top_tb_rule,$(s))))

# The unit netlists keep only their ports, so the bound checkers are left out.
$(BUILD)/top/gate/obj/libVlm_top.a: $(GATE_SOURCES) $(GATE_UNIT_LIST)
	@test -n "$(GATE_ROUTED_UNITS)" || { echo "gate: no unit has a routed netlist, run make pnr-units"; exit 1; }
	@rm -rf $(@D)
	@mkdir -p $(@D)
	$(VERILATOR) --cc $(VL_SIM_FLAGS) $(GATE_DEFS) --top-module lm_top $(GATE_SOURCES) --Mdir $(@D) \
	  > $(BUILD)/top/gate/verilate.log 2>&1 || { tail -40 $(BUILD)/top/gate/verilate.log; exit 1; }
	$(call vl_make,$(@D),Vlm_top,$(TOP_VL_OPT_gate),,1) >> $(BUILD)/top/gate/verilate.log 2>&1 \
	  || { tail -40 $(BUILD)/top/gate/verilate.log; exit 1; }

# TESTS
$(BUILD)/results/gate_smoke_rtl.res: $(BUILD)/top/layout/lm_top_tb
	$(call run_test,gate_smoke_rtl,$(call top_run,layout,gate_smoke,--model))

$(BUILD)/results/gate_smoke.res: $(BUILD)/top/gate/lm_top_tb
	$(call run_test,gate_smoke,$(call top_run,gate,gate_smoke,--model))

.PHONY: gatesim resetx gate-units-gatesim gate-units-resetx

# The sources are printed first, so that a failed build still states them.
gate-units-gatesim: $(GATE_UNIT_LIST)
	@sed 's/^/gatesim: /' $<

gatesim: gate-units-gatesim $(BUILD)/results/gate_smoke_rtl.res $(BUILD)/results/gate_smoke.res
	@echo "gatesim: gate_smoke $$(cat $(BUILD)/results/gate_smoke.res), gate_smoke_rtl $$(cat $(BUILD)/results/gate_smoke_rtl.res)"
	@grep -q PASS $(BUILD)/results/gate_smoke_rtl.res && grep -q PASS $(BUILD)/results/gate_smoke.res

# SYNTHESIZED BLOCK
# The whole block at the laid-out size through the flow's synthesis, with
# every unit a module of its own as in make synth
GATE_SYNTH_DIR := $(PNR_SIZE_DIR)/synth
GATE_SYNTH := $(GATE_SYNTH_DIR)/flow/results/asap7/lm_top/base/1_2_yosys.v

$(GATE_SYNTH): $(SYNTH_INPUTS)
	@rm -rf $(GATE_SYNTH_DIR)/flow
	@mkdir -p $(GATE_SYNTH_DIR)
	TMPDIR=/tmp NUM_CORES=$(SYNTH_CORES) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(GATE_SYNTH_DIR)/flow) \
	  LM_SIZE_DEFINES="$(PNR_DEFS)" synth > $(GATE_SYNTH_DIR)/flow.log 2>&1 \
	  || { tail -n 30 $(GATE_SYNTH_DIR)/flow.log; echo "gate: synthesis failed"; exit 1; }

# RESET CHECK
# The synthesized block keeps each unit as a module named after its
# instance, and the routed netlist of a unit takes its place under that
# name. The reads cover every register address of the C header at the
# laid-out size, with the active copies of the configuration.
gate_size = $(patsubst -D$(1)=%,%,$(filter -D$(1)=%,$(GATE_DEFS)))
gate_instance = $(shell sed -n 's/^  $(1) \(u_[a-z]*\) .*/\1/p' rtl/top/lm_top.sv)

$(GATE_DIR)/registers.hex: sw/lm_regs.h dv/gate/register_list.py
	@mkdir -p $(@D)
	@python3 dv/gate/register_list.py sw/lm_regs.h $@ $(call gate_size,LM_NUM_CORES) \
	  $(call gate_size,LM_NUM_RAILS) $(call gate_size,LM_NUM_EVENTS)

$(GATE_DIR)/lm_top_resetx.v: $(GATE_SYNTH) $(GATE_SOURCE_RECORDS) $(GATE_UNIT_LIST) dv/gate/assemble.py
	@mkdir -p $(@D)
	@python3 dv/gate/assemble.py --synth $(GATE_SYNTH) --out $@ \
	  $(foreach u,$(GATE_ROUTED_UNITS),--unit $(u)=$(call gate_instance,$(u))=$(call gate_routed,$(u)))

$(GATE_DIR)/resetx.vvp: $(GATE_DIR)/lm_top_resetx.v dv/gate/lm_gate_resetx_tb.sv rtl/common/lm_pkg.sv
	@mkdir -p $(@D)
	iverilog -g2012 $(GATE_DEFS) -s lm_gate_resetx_tb -o $@ rtl/common/lm_pkg.sv \
	  dv/gate/lm_gate_resetx_tb.sv $< $(GATE_MODELS) > $(GATE_DIR)/resetx_build.log 2>&1 \
	  || { grep -v "sorry: ifnone" $(GATE_DIR)/resetx_build.log | tail -20; exit 1; }

gate-units-resetx: $(GATE_UNIT_LIST)
	@sed 's/^/resetx: /; s/: RTL,/: synthesized netlist,/' $<

resetx: gate-units-resetx $(GATE_DIR)/resetx.vvp $(GATE_DIR)/registers.hex
	@vvp -n $(GATE_DIR)/resetx.vvp +regs=$(GATE_DIR)/registers.hex > $(GATE_DIR)/resetx.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/resetx.log; exit 1; }
	@grep "^resetx:" $(GATE_DIR)/resetx.log | grep -v " reads by " | tail -n 22
	@grep -q "^resetx: PASS" $(GATE_DIR)/resetx.log
