# SYN_DESIGN picks the block: t1 (T1_UNIT, cel_t1_engine by default), t2 (T2_UNIT, cel_t2_engine by
# default) or top (cel_top). Each takes its build from T1_BUILD, T2_BUILD or TOP_BUILD, large or
# small. An engine is synthesized with its units as black boxes, and the top with its engines as
# black boxes, so every unit is a run of its own and the timing run links their netlists.
SYN_DESIGN ?= top
T1_UNIT ?= cel_t1_engine
T2_UNIT ?= cel_t2_engine
T1_BUILD ?= small
T2_BUILD ?= large
TOP_BUILD ?= large
SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
CEL_ROOT := $(patsubst %/,%,$(dir $(SYN_DIR)))
include $(SYN_DIR)/units.mk

export PLATFORM = asap7

ifeq ($(SYN_DESIGN),t1)
export DESIGN_NAME = $(T1_UNIT)
export DESIGN_NICKNAME = $(T1_UNIT)_$(T1_BUILD)
export VERILOG_DEFINES = $(if $(filter small,$(T1_BUILD)),-D CEL_SMALL)
export VERILOG_FILES = $(CEL_ROOT)/rtl/cel_pkg.sv \
  $(sort $(wildcard $(CEL_ROOT)/rtl/lib/*.sv)) \
  $(sort $(wildcard $(CEL_ROOT)/rtl/t1/*.sv))
ifeq ($(T1_UNIT),cel_t1_engine)
export SYNTH_BLACKBOXES = $(T1_UNITS)
endif
else ifeq ($(SYN_DESIGN),t2)
export DESIGN_NAME = $(T2_UNIT)
export DESIGN_NICKNAME = $(T2_UNIT)_$(T2_BUILD)
export VERILOG_DEFINES = $(if $(filter small,$(T2_BUILD)),-D CEL_SMALL)
export VERILOG_FILES = $(addprefix $(CEL_ROOT)/,$(filter-out +% rtl/lib/macro/%,\
  $(shell cat $(CEL_ROOT)/rtl/t2/cel_t2.f)))
ifeq ($(T2_UNIT),cel_t2_engine)
export SYNTH_BLACKBOXES = $(T2_UNITS)
endif
else ifeq ($(SYN_DESIGN),unit)
include $(SYN_DIR)/pnr.mk
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)_$(call pnr_build,$(PNR_UNIT))
export VERILOG_DEFINES = $(if $(filter small,$(call pnr_build,$(PNR_UNIT))),-D CEL_SMALL)
export VERILOG_FILES = $(addprefix $(CEL_ROOT)/,$(filter-out +% rtl/lib/macro/%,\
  $(shell cat $(CEL_ROOT)/rtl/cel_$(call pnr_build,$(PNR_UNIT)).f)))
export VERILOG_TOP_PARAMS = $(PNR_PARAMS_$(PNR_UNIT))
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION_$(PNR_UNIT)),$(PNR_UTILIZATION))
export CORE_ASPECT_RATIO = $(or $(PNR_ASPECT_$(PNR_UNIT)),1)
export PRE_IO_PLACEMENT_TCL = $(SYN_DIR)/clock_pin.tcl
# Buffers every 40 µm on the clock trunk and leaf clusters of at most 10 sinks within 20 µm keep the
# insertion delay of the register tree near 240 ps at the fast corner, under what the 5 % input
# hold budget and hold repair can absorb. The defaults gave 370 ps on the frame-buffer bank.
export CTS_BUF_DISTANCE = 40
export CTS_CLUSTER_SIZE = 10
export CTS_CLUSTER_DIAMETER = 20
# hold repair's target slack, in ps, where a unit's routed parasitics undo what repair left
export HOLD_SLACK_MARGIN = $(or $(PNR_HOLD_MARGIN_$(PNR_UNIT)),0)
# The platform keeps every xp cell out, the hold buffers HB1xp67 to HB4xp67 among them. The layouts
# may use those, because an input captured by a flop waits out the whole clock-tree delay beyond
# the 5 % input hold budget, and with BUFx2 alone the resizer reached its buffer limit on the
# frame-buffer bank's write data. The list is the platform's without them, and it overrides the
# platform's, which is read after this file.
override export DONT_USE_CELLS = *x1p*_ASAP7* A*xp*_ASAP7* HA*xp*_ASAP7* I*xp*_ASAP7* M*xp*_ASAP7* \
  N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*
else
export DESIGN_NAME = cel_top
export DESIGN_NICKNAME = cel_top_$(TOP_BUILD)
export SYNTH_BLACKBOXES = cel_t1_engine cel_t2_engine
export VERILOG_FILES = $(addprefix $(CEL_ROOT)/,$(filter-out +% rtl/lib/macro/%,\
  $(shell cat $(CEL_ROOT)/rtl/cel_$(TOP_BUILD).f)))
export VERILOG_DEFINES = $(if $(filter small,$(TOP_BUILD)),-D CEL_SMALL)
endif
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/blackbox_cost.tcl

# Every module above SYNTH_MINIMUM_KEEP_SIZE NAND2 equivalents stays a module of its own, which
# keeps the per-unit report and lets ABC work on one module at a time. The slang frontend makes one
# module per instance, so repeated instances are still synthesized once each.
# a unit for layout is flattened, because placement and timing repair work on one netlist
export SYNTH_HIERARCHICAL = $(if $(filter unit,$(SYN_DESIGN)),0,1)
export SYNTH_MINIMUM_KEEP_SIZE ?= 1000

export SDC_FILE = $(SYN_DIR)/constraint.sdc

# ABC's area script maps a lane group of cel_t1_vn in about a minute where the speed script takes
# six to eight, and its mapping of that group has a longest path of about 1,100 ps
export ABC_AREA ?= 1

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# the simulation models stay out of synthesis, and the macros come in as Liberty black boxes
MACROS := $(basename $(notdir $(wildcard $(CEL_ROOT)/rtl/lib/macro/*.sv)))
# the top's timing run adds the engine models (SYN_MODEL_LEFS, SYN_MODEL_LIBS_WC and _BC)
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef) $(SYN_MODEL_LEFS)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(SYN_MODEL_LIBS_WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(SYN_MODEL_LIBS_BC)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# the platform adder map is left out on purpose
export ADDER_MAP_FILE :=

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
