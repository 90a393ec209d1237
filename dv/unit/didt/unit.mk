# Di/dt wake scheduler unit tests at 4 x 1, 32 x 4 and 64 x 1.

DIDT_SIZES := min default wide1
DIDT_RTL := rtl/common/lm_pkg.sv rtl/didt/lm_didt_age.sv rtl/didt/lm_didt_bucket.sv \
  rtl/didt/lm_didt_rail.sv rtl/didt/lm_didt.sv rtl/didt/lm_didt_chk.sv rtl/didt/lm_didt_bind.sv \
  dv/unit/didt/tb_didt_top.sv
DIDT_TB := dv/unit/didt/tb_didt.cpp dv/unit/snsif/tb_port_bits.h dv/unit/tb_plusarg.h

DIDT_SEED_min := 11
DIDT_SEED_default := 17
DIDT_SEED_wide1 := 23
DIDT_CYCLES_min := 200000
DIDT_CYCLES_default := 200000
DIDT_CYCLES_wide1 := 60000

TESTS += $(addprefix didt_,$(DIDT_SIZES))

.PRECIOUS: $(BUILD)/unit/didt/%/Vtb_didt_top

# Verilator's DFG peephole pass takes about 380 s on the 64-entry age matrix
# of the 64 x 1 point, so that point is verilated without DFG (47 s).
DIDT_VL_OPT_wide1 := -fno-dfg

# The coverage build of the 64 x 1 point is compiled at -O0. At -O1 g++ had
# not finished the one file of its model after 37 minutes of CPU, because the
# coverage counters of the age matrix make one very large function.
DIDT_C_OPT_wide1 := $(if $(LM_COVERAGE_RUN),-O0,-O1)

$(BUILD)/unit/didt/%/Vtb_didt_top: $(DIDT_RTL) $(DIDT_TB)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_didt_top --Mdir $(@D) $(DIDT_VL_OPT_$*) \
	  $(SIZE_DEFS_$*) $(DIDT_RTL) $(abspath dv/unit/didt/tb_didt.cpp) \
	  > $(@D)/build.log 2>&1
	$(call vl_make,$(@D),Vtb_didt_top,$(or $(DIDT_C_OPT_$*),-O1),$(SIZE_DEFS_$*)) >> $(@D)/build.log 2>&1

$(BUILD)/results/didt_%.res: $(BUILD)/unit/didt/%/Vtb_didt_top
	$(call run_test,didt_$*,$< +verilator+rand+reset+2 +verilator+seed+$(DIDT_SEED_$*) \
	  +seed=$(DIDT_SEED_$*) +cycles=$(DIDT_CYCLES_$*))

# Longest flop-to-flop path of the scheduler in two-input gates, at 32 x 4
# and 64 x 1, first in full and then without the grant counters.
.PHONY: didt-depth

didt-depth:
	@mkdir -p $(BUILD)/didt-depth
	@set -e; $(foreach s,default wide1, \
	  DEFS="$(SIZE_DEFS_$(s))" TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/didt-depth/$(s).log \
	    -c dv/unit/didt/depth.tcl > /dev/null; \
	  echo "didt-depth $(s): $$(grep -o 'length=[0-9]*' $(BUILD)/didt-depth/$(s).log | tr '\n' ' ')";)
