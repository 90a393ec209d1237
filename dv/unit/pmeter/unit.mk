PMETER_SIZES := min default max odd
PMETER_RTL := rtl/common/lm_pkg.sv rtl/lib/lm_clk_gate.sv rtl/lib/lm_clk_gate_bank.sv rtl/pmeter/lm_pmeter_mac.sv \
  rtl/pmeter/lm_pmeter_vlaw.sv rtl/pmeter/lm_pmeter_post.sv rtl/pmeter/lm_pmeter_tel.sv \
  rtl/pmeter/lm_pmeter_cal.sv \
  rtl/pmeter/lm_pmeter.sv rtl/pmeter/lm_pmeter_chk.sv rtl/pmeter/lm_pmeter_bind.sv \
  dv/unit/pmeter/tb_pmeter_top.sv
PMETER_TB := dv/unit/pmeter/tb_pmeter.cpp dv/unit/pmeter/tb_bits.h

TESTS += $(addprefix pmeter_,$(PMETER_SIZES))

.PRECIOUS: $(BUILD)/unit/pmeter/%/Vtb_pmeter_top

$(BUILD)/unit/pmeter/%/Vtb_pmeter_top: $(PMETER_RTL) $(PMETER_TB)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_pmeter_top --Mdir $(@D) \
	  $(SIZE_DEFS_$*) $(PMETER_RTL) \
	  $(abspath dv/unit/pmeter/tb_pmeter.cpp) > $(@D)/build.log 2>&1
	$(call vl_make,$(@D),Vtb_pmeter_top,-O0,$(SIZE_DEFS_$*)) >> $(@D)/build.log 2>&1

$(BUILD)/results/pmeter_%.res: $(BUILD)/unit/pmeter/%/Vtb_pmeter_top
	$(call run_test,pmeter_$*,$< +verilator+rand+reset+2 +verilator+seed+23 +lm_early_ticks)
