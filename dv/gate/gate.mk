# Gate-level runs of the laid-out size point: the routed netlist under the
# C++ harness and the synthesized netlist through a reset check with Icarus
# and the ASAP7 cell models.

GATE_DIR := $(BUILD)/gate
GATE_DEFS := $(subst -D ,-D,$(PNR_DEFS))
GATE_STDCELL = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MODELS = $(sort $(wildcard $(GATE_STDCELL)/asap7sc7p5t_*_RVT_*.v)) $(GATE_STDCELL)/empty.v
GATE_ROUTED := $(PNR_RESULTS)/6_final.v
GATE_SYNTH := $(PNR_RESULTS)/1_2_yosys.v

.PHONY: gatesim resetx

# FUNCTIONAL NETLIST
# Verilator had not finished reading the primitive tables of the cell models
# at this size after 20 minutes, so for the harness yosys reads the cell
# functions from the liberty files of the flow, flattens the routed netlist
# into them and writes plain Verilog. The clock gate is given as a
# statetable, which yosys does not read, so its function comes from
# dv/gate/lm_gate_icg.v. The physical-only cells come from the empty modules
# of the flow.
$(GATE_DIR)/lm_top_gate.v: $(GATE_ROUTED) dv/gate/lm_gate_icg.v
	@test -f $(GATE_ROUTED) || { echo "gate: no routed netlist, run make pnr first"; exit 1; }
	@mkdir -p $(@D)
	@libs="$$($(PNR_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	test -n "$$libs" || { echo "gate: no liberty files"; exit 1; }; \
	read_libs=""; for lib in $$libs; do read_libs="$$read_libs read_liberty -ignore_miss_func $$lib;"; done; \
	TMPDIR=/tmp $(YOSYS) -q -l $(GATE_DIR)/flatten.log -p "$$read_libs \
	  read_verilog dv/gate/lm_gate_icg.v; proc; read_verilog $(GATE_STDCELL)/empty.v; \
	  read_verilog $(GATE_ROUTED); \
	  hierarchy -check -top lm_top; flatten; opt_clean -purge; write_verilog -noattr $@"

# SIZE POINTS
# layout is the RTL at the laid-out size and gate its routed netlist. Both
# link the harness, plant and reference model of the other size points.
SIZE_DEFS_layout = $(GATE_DEFS)
SIZE_DEFS_gate = $(GATE_DEFS)
TOP_VL_OPT_layout := -O1
TOP_VL_OPT_gate := -O1
HARNESS_OPT_layout := -O2
HARNESS_OPT_gate := -O2
$(foreach s,layout gate,$(eval $(call harness_objects_rule,$(s))))
$(foreach s,layout gate,$(eval $(call top_tb_rule,$(s))))

# The netlist keeps only the ports of lm_top, so the bound checkers are left out.
$(BUILD)/top/gate/obj/libVlm_top.a: $(GATE_DIR)/lm_top_gate.v
	@mkdir -p $(@D)
	$(VERILATOR) --cc $(VL_SIM_FLAGS) --top-module lm_top $< --Mdir $(@D) \
	  > $(BUILD)/top/gate/verilate.log 2>&1 || { tail -40 $(BUILD)/top/gate/verilate.log; exit 1; }
	$(call vl_make,$(@D),Vlm_top,$(TOP_VL_OPT_gate),,1) >> $(BUILD)/top/gate/verilate.log 2>&1 \
	  || { tail -40 $(BUILD)/top/gate/verilate.log; exit 1; }

# TESTS
$(BUILD)/results/gate_smoke_rtl.res: $(BUILD)/top/layout/lm_top_tb
	$(call run_test,gate_smoke_rtl,$(call top_run,layout,gate_smoke,--model))

$(BUILD)/results/gate_smoke.res: $(BUILD)/top/gate/lm_top_tb
	$(call run_test,gate_smoke,$(call top_run,gate,gate_smoke,--model))

gatesim: $(BUILD)/results/gate_smoke_rtl.res $(BUILD)/results/gate_smoke.res
	@grep -q PASS $(BUILD)/results/gate_smoke_rtl.res && grep -q PASS $(BUILD)/results/gate_smoke.res

# RESET CHECK
# The reads cover every register address of the C header at the laid-out
# size, with the active copies of the configuration.
gate_size = $(patsubst -D$(1)=%,%,$(filter -D$(1)=%,$(GATE_DEFS)))

$(GATE_DIR)/registers.hex: sw/lm_regs.h dv/gate/register_list.py
	@mkdir -p $(@D)
	@python3 dv/gate/register_list.py sw/lm_regs.h $@ $(call gate_size,LM_NUM_CORES) \
	  $(call gate_size,LM_NUM_RAILS) $(call gate_size,LM_NUM_EVENTS)

$(GATE_DIR)/resetx.vvp: $(GATE_SYNTH) dv/gate/lm_gate_resetx_tb.sv rtl/common/lm_pkg.sv
	@test -f $(GATE_SYNTH) || { echo "gate: no synthesized netlist, run make pnr first"; exit 1; }
	@mkdir -p $(@D)
	iverilog -g2012 $(GATE_DEFS) -s lm_gate_resetx_tb -o $@ rtl/common/lm_pkg.sv \
	  dv/gate/lm_gate_resetx_tb.sv $(GATE_SYNTH) $(GATE_MODELS) > $(GATE_DIR)/resetx_build.log 2>&1 \
	  || { grep -v "sorry: ifnone" $(GATE_DIR)/resetx_build.log | tail -20; exit 1; }

resetx: $(GATE_DIR)/resetx.vvp $(GATE_DIR)/registers.hex
	@vvp -n $< +regs=$(GATE_DIR)/registers.hex > $(GATE_DIR)/resetx.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/resetx.log; exit 1; }
	@grep "^resetx:" $(GATE_DIR)/resetx.log | grep -v " reads by " | tail -n 22
	@grep -q "^resetx: PASS" $(GATE_DIR)/resetx.log
