# Verilated lm_top as a library, one build per size point, and the link rule
# that every top-level test binary uses.

VL_ROOT := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)
TOP_RTL_FILES = $(shell cat $(RTL_F) 2>/dev/null) $(if $(wildcard $(CHK_F)),$(shell cat $(CHK_F)))
TOP_CHK_OPT = $(if $(wildcard $(CHK_F)),-f $(CHK_F))
TOP_VL_JOBS ?= 2

# The sweep points are built without C++ optimization, because their runs are
# short and their build time dominates.
TOP_VL_OPT_min := -CFLAGS -O0
TOP_VL_OPT_max := -CFLAGS -O0
TOP_VL_OPT_wide1 := -CFLAGS -O0
TOP_VL_OPT_odd := -CFLAGS -O0

HARNESS_SRCS := dv/harness/harness.cpp
HARNESS_HDRS := dv/harness/harness.h sw/lm_regs.h
HARNESS_CXX ?= g++
HARNESS_OPT ?= -O2

# $(BUILD)/top/SIZE/obj holds the library of size point SIZE
.PRECIOUS: $(BUILD)/top/%/obj/libVlm_top.a
$(BUILD)/top/%/obj/libVlm_top.a: $(TOP_RTL_FILES) $(RTL_F)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --build -j $(TOP_VL_JOBS) $(VL_SIM_FLAGS) $(TOP_VL_OPT_$*) --top-module lm_top \
	  $(SIZE_DEFS_$*) -f $(RTL_F) $(TOP_CHK_OPT) --Mdir $(@D) > $(BUILD)/top/$*/verilate.log 2>&1 \
	  || { tail -40 $(BUILD)/top/$*/verilate.log; exit 1; }

# $(call harness_link,SIZE,OUTPUT,SOURCES,INCLUDE_DIRS)
harness_link = mkdir -p $(dir $(2)) && $(HARNESS_CXX) -std=gnu++17 $(HARNESS_OPT) -Wall \
  -isystem $(BUILD)/top/$(1)/obj -isystem $(VL_ROOT)/include -isystem $(VL_ROOT)/include/vltstd \
  -Idv/harness -Isw $(addprefix -I,$(4)) $(SIZE_DEFS_$(1)) -o $(2) $(3) $(HARNESS_SRCS) \
  $(BUILD)/top/$(1)/obj/libVlm_top.a $(BUILD)/top/$(1)/obj/libverilated.a -pthread -latomic
