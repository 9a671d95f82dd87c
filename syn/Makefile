SHELL := /bin/bash
BUILD ?= build
NUM_CORES ?= 4
T1_UNIT ?= cel_t1_engine
T1_BUILD ?= small
T2_BUILD ?= large

# submodules of cel_t1_engine, for a run unit by unit
T1_UNITS := cel_t1_code_copy cel_t1_frame_ctrl cel_t1_prep cel_t1_sched cel_t1_word_pipe \
  cel_t1_lfsr_bank cel_t1_checks cel_t1_front cel_t1_edge_mem cel_t1_vn cel_t1_back \
  cel_t1_frame_mem cel_t1_count cel_t1_unload

ROOT := $(abspath $(CURDIR)/..)
WORK := $(if $(filter /%,$(BUILD)),$(BUILD),$(ROOT)/$(BUILD))/syn
ORFS = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(WORK)/$(1) \
  SYN_DESIGN=$(1) T1_UNIT=$(T1_UNIT) T1_BUILD=$(T1_BUILD) T2_BUILD=$(T2_BUILD) NUM_CORES=$(NUM_CORES)

# the top is synthesized with the tier-1 engine as a black box, and its timing links the engine's
# own large-build netlist under every instance
ENGINE_NETLIST := $(WORK)/t1/results/asap7/cel_t1_engine_large/base/1_2_yosys.v
TOP_NETLIST := $(WORK)/top/results/asap7/cel_top_large/base/1_2_yosys.v
TOP_ENGINES := $(foreach engine,0 1 2 3,g_t1[$(engine)].u_t1_engine)

export TMPDIR := /tmp

.PHONY: synth synth-top top-netlist synth-engine synth-t1 synth-t1-units synth-t2 flops-t2 check-flow \
  cells-t1-checks

check-flow:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME must point to the OpenROAD flow scripts"; exit 1)

# stock synthesis, then the timing of the netlist at both corners
# Yosys writes the engine's local parameters on every black-box instance, and the Verilog reader of
# OpenSTA takes no parameter values on an instance, so they are cut from the top netlist.
synth: synth-engine top-netlist
	$(call ORFS,top) run RUN_SCRIPT=$(CURDIR)/sta.tcl RUN_LOG_NAME_STEM=synth_sta \
	  SYN_LINK_NETLISTS=$(ENGINE_NETLIST) SYN_REQUIRED_UNITS='$(TOP_ENGINES)'

top-netlist: check-flow
	$(call ORFS,top) $(TOP_NETLIST)
	perl -0pi -e 's/^(  cel_t1_engine) #\(\n(?:    \.\w+\([^()\n]*\),?\n)*  \) /$$1 /mg' $(TOP_NETLIST)
	! grep -q '#(' $(TOP_NETLIST)

# the rest of cel_top alone: every engine is an empty module, so paths into and out of the engines
# are not timed
synth-top: top-netlist
	python3 engine_shell.py $(TOP_NETLIST) > $(WORK)/top/engine_shell.v
	$(call ORFS,top) run RUN_SCRIPT=$(CURDIR)/sta.tcl RUN_LOG_NAME_STEM=synth_sta \
	  SYN_LINK_NETLISTS=$(WORK)/top/engine_shell.v

synth-engine: check-flow
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(WORK)/t1 SYN_DESIGN=t1 \
	  T1_UNIT=cel_t1_engine T1_BUILD=large NUM_CORES=$(NUM_CORES) $(ENGINE_NETLIST)

synth-t1: check-flow
	$(call ORFS,t1) synth
	$(call ORFS,t1) run RUN_SCRIPT=$(CURDIR)/sta.tcl RUN_LOG_NAME_STEM=synth_sta

synth-t2: check-flow
	$(call ORFS,t2) synth
	$(call ORFS,t2) run RUN_SCRIPT=$(CURDIR)/sta.tcl RUN_LOG_NAME_STEM=synth_sta

# flip-flop bits of the tier-2 engine as written, before synthesis merges or removes any; the
# register files come in as Liberty black boxes
T2_FILES := $(addprefix $(ROOT)/,$(filter-out rtl/lib/macro/%,$(shell cat $(ROOT)/rtl/t2/cel_t2.f)))
T2_FLOPS := $(WORK)/t2/flops_$(T2_BUILD).txt
flops-t2: check-flow
	mkdir -p $(dir $(T2_FLOPS))
	yosys -q -p "$(foreach lib,$(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_*.lib),\
	  read_liberty -lib $(lib);) read_slang --ignore-assertions $(if $(filter small,$(T2_BUILD)),-D CEL_SMALL) \
	  --top cel_t2_engine $(T2_FILES); proc; opt_clean; memory; opt_clean; tee -q -o $(T2_FLOPS) stat -width"
	awk '$$2 ~ /^\$$.*dff.*_[0-9]+$$/ { n = split($$2, w, "_"); bits += $$1 * w[n] } \
	  END { if (bits == 0) { print "FAIL: flops-t2: no flip-flop in $(T2_FLOPS)"; exit 1 } \
	  print "cel_t2_engine $(T2_BUILD): " bits " flip-flop bits" }' $(T2_FLOPS)

# Yosys generic cells of the tier-1 check network alone, mapped by the stock synth script
T1_CHECKS_FILES := $(addprefix $(ROOT)/rtl/,cel_pkg.sv t1/cel_t1_check_row.sv t1/cel_t1_check_read.sv \
  t1/cel_t1_checks.sv)
T1_CHECKS_STAT := $(WORK)/t1/checks_cells_$(T1_BUILD).txt
cells-t1-checks:
	mkdir -p $(dir $(T1_CHECKS_STAT))
	yosys -q -p "read_slang --ignore-assertions $(if $(filter small,$(T1_BUILD)),-D CEL_SMALL) \
	  --top cel_t1_checks $(T1_CHECKS_FILES); synth -flatten -top cel_t1_checks; \
	  tee -q -o $(T1_CHECKS_STAT) stat"
	awk '$$2 == "cells" { cells = $$1 } END { if (cells == 0) { \
	  print "FAIL: cells-t1-checks: no cell count in $(T1_CHECKS_STAT)"; exit 1 } \
	  print "cel_t1_checks $(T1_BUILD): " cells " generic cells" }' $(T1_CHECKS_STAT)

synth-t1-units: check-flow
	for unit in $(T1_UNITS); do $(MAKE) synth-t1 T1_UNIT=$$unit || exit 1; done
