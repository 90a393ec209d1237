SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

# The whole block, or one of its units when the caller names it in LM_UNIT
LM_UNIT ?=
export DESIGN_NAME = $(if $(LM_UNIT),$(LM_UNIT),lm_top)
export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = asap7

# SOURCES
# The product file list without the bound checkers. The clock gate takes its
# library view from syn/, so the behavioural latch model is left out.
RTL_FILES := $(shell sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' $(REPO_DIR)/rtl/lm_top.f)
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(filter-out rtl/lib/lm_clk_gate.sv,$(RTL_FILES))) \
  $(SYN_DIR)/lm_clk_gate.sv
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# Size macros, at their defaults unless the caller names a size point
LM_SIZE_DEFINES ?= -D LM_NUM_CORES=32 -D LM_NUM_RAILS=4 -D LM_SENSOR_W=8 \
  -D LM_NUM_EVENTS=16 -D LM_ACT_W=16
export VERILOG_DEFINES = $(LM_SIZE_DEFINES)

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Every unit instantiated in lm_top stays a module of its own, so cells, area
# and path ends can be given per unit. The frontend names a module after its
# instance, and everything below a unit is flattened into it.
TOP_UNITS := $(shell sed -n 's/^  \(lm_[a-z]*\) \(u_[a-z]*\) .*/\1$$lm_top.\2/p' \
  $(REPO_DIR)/rtl/top/lm_top.sv)
# A unit on its own is flattened.
ifeq ($(LM_UNIT),)
export SYNTH_HIERARCHICAL = 1
export SYNTH_KEEP_MODULES = $(TOP_UNITS)
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
endif

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# A unit on its own has every bus to its neighbours as ports, 6,850 bits for
# lm_regs at 8 x 2, more than the die edge at 45% utilization holds at the
# flow's spacing of two tracks (0.096 um on M4 and M5). lm_regs alone gets a
# larger die instead, whose perimeter holds about 7,700 pins at that spacing.
ifeq ($(LM_UNIT),lm_regs)
export CORE_UTILIZATION = 16
endif

# lm_pmeter, lm_vfseq and lm_snsif left 5,233, 6,719 and 2,338 violations
# after the first detailed-routing pass at 45% utilization, each of them a
# unit with wide multipliers or comparators, and
# detailed routing of the first two ran for over three hours without
# converging. They get a larger die so that global routing leaves the
# detailed router room; the cells and the constraints are unchanged.
ifneq ($(filter $(LM_UNIT),lm_pmeter lm_vfseq lm_snsif),)
export CORE_UTILIZATION = 30
endif

# lm_vfseq's paths from the V-F table words to the rail targets end within
# about 10 ps of the period at WC after global routing, and detailed routing
# can take more than that. Its timing repair aims at 30 ps of setup slack
# so that the routed unit keeps positive slack.
ifneq ($(filter $(LM_UNIT),lm_vfseq),)
export SETUP_SLACK_MARGIN = 30
endif

# The minimum input delays take fast-corner figures at both corners, so at
# WC, where our trees are longest, every input of a unit is padded for hold.
# The hold repair after CTS of lm_therm and lm_alloc needs more buffers than
# the default cap of 20% of their cells (it stops at -103.7 ps on the sensor
# codes of lm_therm with 995 buffers, and at -100.9 ps on the operand flops
# of lm_alloc with 1,834), so their repair runs in a hook with a cap of 60%.
ifneq ($(filter $(LM_UNIT),lm_therm lm_alloc),)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(SYN_DIR)/cts_repair.tcl
endif
