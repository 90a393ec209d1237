DROOP_SIZES := default min max
# The runs are short, so the C++ is built without optimization.
DROOP_COPT ?= -O0
DROOP_RTL := rtl/common/lm_pkg.sv rtl/droop/lm_droop_core.sv rtl/droop/lm_droop.sv \
  rtl/droop/lm_droop_chk.sv rtl/droop/lm_droop_core_chk.sv rtl/droop/lm_droop_bind.sv \
  dv/unit/droop/tb_droop_top.sv
DROOP_TB := dv/unit/droop/tb_droop.cpp dv/unit/snsif/tb_port_bits.h dv/unit/tb_plusarg.h

TESTS += $(addprefix droop_,$(DROOP_SIZES))

.PRECIOUS: $(BUILD)/unit/droop/%/Vtb_droop_top

$(BUILD)/unit/droop/%/Vtb_droop_top: $(DROOP_RTL) $(DROOP_TB)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_droop_top --Mdir $(@D) \
	  $(SIZE_DEFS_$*) $(DROOP_RTL) $(abspath dv/unit/droop/tb_droop.cpp) \
	  > $(@D)/build.log 2>&1
	$(call vl_make,$(@D),Vtb_droop_top,$(DROOP_COPT),$(SIZE_DEFS_$*)) >> $(@D)/build.log 2>&1

$(BUILD)/results/droop_%.res: $(BUILD)/unit/droop/%/Vtb_droop_top
	$(call run_test,droop_$*,$< +verilator+rand+reset+2 +verilator+seed+5 +seed=5 +cycles=80000)
