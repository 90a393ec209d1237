# $(1) test, $(2) size, $(3) seed
define ALLOC_TEST_RULE
TESTS += $(1)_$(2)
$$(BUILD)/results/$(1)_$(2).res: $$(BUILD)/unit/limit/$(2)/obj/tb
	$$(call run_test,$(1)_$(2),$$< --test $(1) --seed $(3) +verilator+rand+reset+2 +verilator+seed+$(3))
endef

$(eval $(call ALLOC_TEST_RULE,alloc_directed,4x1,11))
$(eval $(call ALLOC_TEST_RULE,alloc_directed,32x4,12))
$(eval $(call ALLOC_TEST_RULE,alloc_directed,64x8,13))
$(eval $(call ALLOC_TEST_RULE,alloc_random,4x1,21))
$(eval $(call ALLOC_TEST_RULE,alloc_random,32x4,22))
$(eval $(call ALLOC_TEST_RULE,alloc_random,64x8,23))
$(eval $(call ALLOC_TEST_RULE,alloc_alert,4x1,41))
$(eval $(call ALLOC_TEST_RULE,alloc_alert,32x4,42))
$(eval $(call ALLOC_TEST_RULE,alloc_alert,64x8,43))

# Early ticks overrun on purpose, so the no-overrun assertion is turned off.
define ALLOC_EARLY_TEST_RULE
TESTS += $(1)_$(2)
$$(BUILD)/results/$(1)_$(2).res: $$(BUILD)/unit/limit/$(2)/obj/tb
	$$(call run_test,$(1)_$(2),$$< --test $(1) --seed $(3) +verilator+rand+reset+2 +verilator+seed+$(3) +lm_early_ticks)
endef

$(eval $(call ALLOC_EARLY_TEST_RULE,alloc_early,4x1,31))
$(eval $(call ALLOC_EARLY_TEST_RULE,alloc_early,32x4,32))
$(eval $(call ALLOC_EARLY_TEST_RULE,alloc_early,64x8,33))
