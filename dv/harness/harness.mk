# Verilated lm_top as a library, one build per size point, the harness
# objects of each size point and the link rule that every top-level test
# binary uses.

VL_ROOT := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)
TOP_RTL_FILES = $(shell cat $(RTL_F) 2>/dev/null) $(if $(wildcard $(CHK_F)),$(shell cat $(CHK_F)))
TOP_CHK_OPT = $(if $(wildcard $(CHK_F)),-f $(CHK_F))
TOP_SIZES := default min max wide1 odd

# C++ OPTIMIZATION
# The default point carries the long target runs and is compiled at -O1.
# -O2 is not used, because g++ took over 500 s on one file of the model, and
# with the construction code left at -O1 target_limits ran 25 % slower. The
# min point is compiled at -O1 as well, which costs 10 s more of compile than
# -O0 and cuts its runs to a fifth. The other points are compiled without
# optimization, because their runs are short or few and their build time
# dominates.
TOP_VL_OPT_default := -O1
TOP_VL_OPT_min := -O1
TOP_VL_OPT_max := -O0
TOP_VL_OPT_wide1 := -O0
TOP_VL_OPT_odd := -O0

# The harness, plant and reference model are compiled at -O2 for the default
# and max points, which carry the long runs, and at -O1 for the min point.
# There -O1 costs 10 s more of compile than -O0 and halves the runs, while
# -O2 would cost 65 s more. The wide1 and odd points are used by make sweep
# alone.
HARNESS_SRCS := dv/harness/harness.cpp
HARNESS_HDRS := dv/harness/harness.h sw/lm_regs.h
HARNESS_CXX ?= g++
HARNESS_OPT_default := -O2
HARNESS_OPT_min := -O1
HARNESS_OPT_max := -O2
HARNESS_OPT_wide1 := -O1
HARNESS_OPT_odd := -O1
HARNESS_INCLUDES := dv/harness sw dv/plant dv/tests dv/model dv/model/tests
HARNESS_ALL_HDRS = $(wildcard $(addsuffix /*.h,$(HARNESS_INCLUDES)))

# LM_TOP LIBRARY
# Verilator only writes the C++ here. The sub-make compiles it inside the job
# slots of the calling make, so a 2-core run never has more than two
# compilers going.
.PRECIOUS: $(BUILD)/top/%/obj/libVlm_top.a
$(BUILD)/top/%/obj/libVlm_top.a: $(TOP_RTL_FILES) $(RTL_F)
	@mkdir -p $(@D)
	$(VERILATOR) --cc $(VL_SIM_FLAGS) --top-module lm_top \
	  $(SIZE_DEFS_$*) -f $(RTL_F) $(TOP_CHK_OPT) --Mdir $(@D) > $(BUILD)/top/$*/verilate.log 2>&1 \
	  || { tail -40 $(BUILD)/top/$*/verilate.log; exit 1; }
	$(call vl_make,$(@D),Vlm_top,$(TOP_VL_OPT_$*),,1) >> $(BUILD)/top/$*/verilate.log 2>&1 \
	  || { tail -40 $(BUILD)/top/$*/verilate.log; exit 1; }

# HARNESS OBJECTS
# Every test binary of a size point links the same objects, so the reference
# model, the plant and the harness are compiled once per size point. Only
# harness.cpp includes the verilated header, and the rest compile while
# Verilator runs.
define harness_objects_rule
$$(BUILD)/top/$(1)/cxx/%.o: %.cpp $$(HARNESS_ALL_HDRS)
	@mkdir -p $$(@D)
	$$(OBJCACHE) $$(HARNESS_CXX) -std=gnu++17 $$(HARNESS_OPT_$(1)) -Wall \
	  -isystem $$(BUILD)/top/$(1)/obj -isystem $$(VL_ROOT)/include -isystem $$(VL_ROOT)/include/vltstd \
	  $$(addprefix -I,$$(HARNESS_INCLUDES)) $$(SIZE_DEFS_$(1)) -c -o $$@ $$<

$$(BUILD)/top/$(1)/cxx/dv/harness/harness.o: $$(BUILD)/top/$(1)/obj/libVlm_top.a
endef
$(foreach s,$(TOP_SIZES),$(eval $(call harness_objects_rule,$(s))))

# $(call harness_objects,SIZE,SOURCES)
harness_objects = $(patsubst %.cpp,$(BUILD)/top/$(1)/cxx/%.o,$(2) $(HARNESS_SRCS))

# $(call harness_link,SIZE,OUTPUT,SOURCES,INCLUDE_DIRS)
# The rule that calls it lists $(call harness_objects,SIZE,SOURCES) and the
# library as prerequisites. The include folders are those of the objects.
harness_link = mkdir -p $(dir $(2)) && $(HARNESS_CXX) -o $(2) $(call harness_objects,$(1),$(3)) \
  $(BUILD)/top/$(1)/obj/libVlm_top.a $(BUILD)/top/$(1)/obj/libverilated.a -pthread -latomic
