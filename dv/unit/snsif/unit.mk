SNSIF_SIZES := default min wide1 max
SNSIF_CYCLES_default := 120000
SNSIF_CYCLES_min := 120000
SNSIF_CYCLES_wide1 := 25000
SNSIF_CYCLES_max := 25000
# The runs are short, so the C++ is built without optimization. The 64-core
# points are compiled at -O1, which costs 27 s more per build and cuts the
# run at 64 x 8 from 66 s to 6 s of CPU.
SNSIF_COPT ?= -O0
SNSIF_COPT_wide1 := -O1
SNSIF_COPT_max := -O1
SNSIF_RTL := rtl/common/lm_pkg.sv rtl/lib/lm_clk_gate.sv rtl/lib/lm_clk_gate_bank.sv rtl/snsif/lm_snsif_own.sv rtl/snsif/lm_snsif_track.sv rtl/snsif/lm_snsif.sv \
  rtl/snsif/lm_snsif_chk.sv rtl/snsif/lm_snsif_bind.sv dv/unit/snsif/tb_snsif_top.sv
SNSIF_TB := dv/unit/snsif/tb_snsif.cpp dv/unit/snsif/tb_port_bits.h dv/unit/tb_plusarg.h

TESTS += $(addprefix snsif_,$(SNSIF_SIZES))

.PRECIOUS: $(BUILD)/unit/snsif/%/Vtb_snsif_top

$(BUILD)/unit/snsif/%/Vtb_snsif_top: $(SNSIF_RTL) $(SNSIF_TB)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_snsif_top --Mdir $(@D) \
	  $(SIZE_DEFS_$*) $(SNSIF_RTL) $(abspath dv/unit/snsif/tb_snsif.cpp) \
	  > $(@D)/build.log 2>&1
	$(call vl_make,$(@D),Vtb_snsif_top,$(or $(SNSIF_COPT_$*),$(SNSIF_COPT)),$(SIZE_DEFS_$*)) >> $(@D)/build.log 2>&1

$(BUILD)/results/snsif_%.res: $(BUILD)/unit/snsif/%/Vtb_snsif_top
	$(call run_test,snsif_$*,$< +verilator+rand+reset+2 +verilator+seed+7 +seed=7 +cycles=$(SNSIF_CYCLES_$*))
