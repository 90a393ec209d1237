AGB_SIZES := default min max
AGB_CYCLES_default := 300000
AGB_CYCLES_min := 300000
AGB_CYCLES_max := 300000
AGB_SEED_default := 5
AGB_SEED_min := 17
AGB_SEED_max := 29
AGB_RTL := rtl/common/lm_pkg.sv rtl/lib/lm_clk_gate.sv rtl/agb/lm_agb.sv \
  rtl/agb/lm_agb_chk.sv rtl/agb/lm_agb_bind.sv dv/unit/agb/tb_agb_top.sv
AGB_TB := dv/unit/agb/tb_agb.cpp dv/unit/pmeter/tb_bits.h dv/unit/tb_plusarg.h

TESTS += $(addprefix agb_,$(AGB_SIZES))

.PRECIOUS: $(BUILD)/unit/agb/%/Vtb_agb_top

$(BUILD)/unit/agb/%/Vtb_agb_top: $(AGB_RTL) $(AGB_TB)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_agb_top --Mdir $(@D) \
	  $(SIZE_DEFS_$*) $(AGB_RTL) $(abspath dv/unit/agb/tb_agb.cpp) \
	  > $(@D)/build.log 2>&1
	$(call vl_make,$(@D),Vtb_agb_top,-O1,$(SIZE_DEFS_$*)) >> $(@D)/build.log 2>&1

$(BUILD)/results/agb_%.res: $(BUILD)/unit/agb/%/Vtb_agb_top
	$(call run_test,agb_$*,$< +verilator+rand+reset+2 +verilator+seed+$(AGB_SEED_$*) +seed=$(AGB_SEED_$*) +cycles=$(AGB_CYCLES_$*) +lm_early_ticks)
