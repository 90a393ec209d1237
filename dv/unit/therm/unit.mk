THERM_SIZES := default max
THERM_RTL := rtl/common/lm_pkg.sv rtl/lib/lm_clk_gate.sv rtl/lib/lm_clk_gate_bank.sv rtl/therm/lm_therm.sv \
  rtl/therm/lm_therm_chk.sv rtl/therm/lm_therm_bind.sv dv/unit/therm/tb_therm_top.sv
THERM_TB := dv/unit/therm/tb_therm.cpp dv/unit/pmeter/tb_bits.h

TESTS += $(addprefix therm_,$(THERM_SIZES))

.PRECIOUS: $(BUILD)/unit/therm/%/Vtb_therm_top

$(BUILD)/unit/therm/%/Vtb_therm_top: $(THERM_RTL) $(THERM_TB)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_therm_top --Mdir $(@D) \
	  $(SIZE_DEFS_$*) $(THERM_RTL) $(abspath dv/unit/therm/tb_therm.cpp) \
	  > $(@D)/build.log 2>&1
	$(call vl_make,$(@D),Vtb_therm_top,-O0,$(SIZE_DEFS_$*)) >> $(@D)/build.log 2>&1

$(BUILD)/results/therm_%.res: $(BUILD)/unit/therm/%/Vtb_therm_top
	$(call run_test,therm_$*,$< +verilator+rand+reset+2 +verilator+seed+11 +lm_early_ticks)
