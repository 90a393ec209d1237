# Supervisor unit tests at 4 x 1, 32 x 4 and 64 x 8.

SAFE_SIZES := min default max
SAFE_RTL := rtl/common/lm_pkg.sv rtl/lib/lm_first_set.sv rtl/safe/lm_safe_record.sv \
  rtl/safe/lm_safe_pick.sv rtl/safe/lm_safe_log.sv rtl/safe/lm_safe.sv rtl/safe/lm_safe_chk.sv \
  rtl/safe/lm_safe_pick_chk.sv rtl/safe/lm_safe_bind.sv dv/unit/safe/tb_safe_top.sv
SAFE_TB := dv/unit/safe/tb_safe.cpp dv/unit/snsif/tb_port_bits.h dv/unit/tb_plusarg.h

SAFE_SEED_min := 31
SAFE_SEED_default := 37
SAFE_SEED_max := 41
SAFE_CYCLES_min := 300000
SAFE_CYCLES_default := 200000
SAFE_CYCLES_max := 100000

TESTS += $(addprefix safe_,$(SAFE_SIZES))

.PRECIOUS: $(BUILD)/unit/safe/%/Vtb_safe_top

$(BUILD)/unit/safe/%/Vtb_safe_top: $(SAFE_RTL) $(SAFE_TB)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_safe_top --Mdir $(@D) \
	  $(SIZE_DEFS_$*) $(SAFE_RTL) $(abspath dv/unit/safe/tb_safe.cpp) \
	  > $(@D)/build.log 2>&1
	$(call vl_make,$(@D),Vtb_safe_top,-O1,$(SIZE_DEFS_$*)) >> $(@D)/build.log 2>&1

$(BUILD)/results/safe_%.res: $(BUILD)/unit/safe/%/Vtb_safe_top
	$(call run_test,safe_$*,$< +verilator+rand+reset+2 +verilator+seed+$(SAFE_SEED_$*) \
	  +seed=$(SAFE_SEED_$*) +cycles=$(SAFE_CYCLES_$*))

# Longest flop-to-flop path of the supervisor in two-input gates, at 32 x 4
# and 64 x 8.
.PHONY: safe-depth

safe-depth:
	@mkdir -p $(BUILD)/safe-depth
	@set -e; $(foreach s,default max, \
	  DEFS="$(SIZE_DEFS_$(s))" TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/safe-depth/$(s).log \
	    -c dv/unit/safe/depth.tcl > /dev/null; \
	  echo "safe-depth $(s): $$(grep -o 'length=[0-9]*' $(BUILD)/safe-depth/$(s).log | tr '\n' ' ')";)
