VALERT_SIZES := default min max wide1
VALERT_CYCLES_default := 400000
VALERT_CYCLES_min := 400000
VALERT_CYCLES_max := 200000
VALERT_CYCLES_wide1 := 200000
VALERT_SEED_default := 3
VALERT_SEED_min := 13
VALERT_SEED_max := 23
VALERT_SEED_wide1 := 31
VALERT_RTL := rtl/common/lm_pkg.sv rtl/lib/lm_sync.sv rtl/valert/lm_valert.sv \
  rtl/valert/lm_valert_chk.sv rtl/valert/lm_valert_bind.sv dv/unit/valert/tb_valert_top.sv
VALERT_TB := dv/unit/valert/tb_valert.cpp dv/unit/pmeter/tb_bits.h dv/unit/tb_plusarg.h

TESTS += $(addprefix valert_,$(VALERT_SIZES))

.PRECIOUS: $(BUILD)/unit/valert/%/Vtb_valert_top

$(BUILD)/unit/valert/%/Vtb_valert_top: $(VALERT_RTL) $(VALERT_TB)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_valert_top --Mdir $(@D) \
	  $(SIZE_DEFS_$*) $(VALERT_RTL) $(abspath dv/unit/valert/tb_valert.cpp) \
	  > $(@D)/build.log 2>&1
	$(call vl_make,$(@D),Vtb_valert_top,-O1,$(SIZE_DEFS_$*)) >> $(@D)/build.log 2>&1

$(BUILD)/results/valert_%.res: $(BUILD)/unit/valert/%/Vtb_valert_top
	$(call run_test,valert_$*,$< +verilator+rand+reset+2 +verilator+seed+$(VALERT_SEED_$*) \
	  +seed=$(VALERT_SEED_$*) +cycles=$(VALERT_CYCLES_$*))
