# Register-file unit tests, one testbench build per size point.

REGS_SIZES := default min max
REGS_RTL := rtl/common/lm_pkg.sv rtl/lib/lm_first_set.sv rtl/lib/lm_clk_gate.sv rtl/lib/lm_clk_gate_bank.sv rtl/regs/lm_regs_pkg.sv rtl/regs/lm_regs_apb.sv \
  rtl/regs/lm_regs_time.sv rtl/regs/lm_regs_cfg_decode.sv \
  rtl/regs/lm_regs_cfg_write_sense.sv rtl/regs/lm_regs_cfg_write_power.sv rtl/regs/lm_regs_cfg_write_vf.sv \
  rtl/regs/lm_regs_cfg_write.sv rtl/regs/lm_regs_cfg_read.sv \
  rtl/regs/lm_regs_check.sv rtl/regs/lm_regs_cfg.sv rtl/regs/lm_regs_stat.sv \
  rtl/regs/lm_regs_count.sv rtl/regs/lm_regs_safe.sv rtl/regs/lm_regs.sv rtl/regs/lm_regs_chk.sv rtl/regs/lm_regs_bind.sv
REGS_CPP := dv/unit/regs/tb_regs.cpp dv/unit/regs/regs_model.cpp
REGS_HDR := dv/unit/regs/regs_model.h sw/lm_regs.h

.PRECIOUS: $(BUILD)/unit/regs/%/Vlm_regs

$(BUILD)/unit/regs/%/Vlm_regs: $(REGS_RTL) $(REGS_CPP) $(REGS_HDR)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe $(VL_SIM_FLAGS) --top-module lm_regs $(SIZE_DEFS_$*) \
	  --Mdir $(@D) -o Vlm_regs $(REGS_RTL) $(abspath $(REGS_CPP)) > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }
	$(call vl_make,$(@D),Vlm_regs,-O1,-std=c++17 -I$(abspath sw) $(SIZE_DEFS_$*)) >> $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

# $(1) test, $(2) size, $(3) seed
define REGS_TEST_RULE
TESTS += regs_$(1)_$(2)
$$(BUILD)/results/regs_$(1)_$(2).res: $$(BUILD)/unit/regs/$(2)/Vlm_regs
	$$(call run_test,regs_$(1)_$(2),$$< --test $(1) --seed $(3) +verilator+rand+reset+2 +verilator+seed+$(3))
endef

$(eval $(call REGS_TEST_RULE,access,default,1))
$(eval $(call REGS_TEST_RULE,access,min,2))
$(eval $(call REGS_TEST_RULE,access,max,3))
$(eval $(call REGS_TEST_RULE,apply,default,4))
$(eval $(call REGS_TEST_RULE,apply,min,5))
$(eval $(call REGS_TEST_RULE,reset,default,6))
$(eval $(call REGS_TEST_RULE,irq,default,7))
$(eval $(call REGS_TEST_RULE,irq,min,8))
$(eval $(call REGS_TEST_RULE,counters,default,9))
$(eval $(call REGS_TEST_RULE,counters,max,10))
$(eval $(call REGS_TEST_RULE,random,default,11))
$(eval $(call REGS_TEST_RULE,random,min,12))
$(eval $(call REGS_TEST_RULE,random,max,13))
$(eval $(call REGS_TEST_RULE,didt_agb,default,14))
$(eval $(call REGS_TEST_RULE,didt_agb,min,15))
$(eval $(call REGS_TEST_RULE,didt_agb,wide1,16))
$(eval $(call REGS_TEST_RULE,defer,default,17))
$(eval $(call REGS_TEST_RULE,defer,max,18))
$(eval $(call REGS_TEST_RULE,safe,default,19))
$(eval $(call REGS_TEST_RULE,safe,min,20))
$(eval $(call REGS_TEST_RULE,safe,max,21))
$(eval $(call REGS_TEST_RULE,table,default,22))
$(eval $(call REGS_TEST_RULE,table,min,23))
$(eval $(call REGS_TEST_RULE,table,max,24))
$(eval $(call REGS_TEST_RULE,alert,default,25))
$(eval $(call REGS_TEST_RULE,alert,min,26))
$(eval $(call REGS_TEST_RULE,alert,max,27))
