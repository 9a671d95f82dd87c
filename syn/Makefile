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

export TMPDIR := /tmp

.PHONY: synth synth-t1 synth-t1-units synth-t2 check-flow

check-flow:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME must point to the OpenROAD flow scripts"; exit 1)

# stock synthesis, then the timing of the netlist at both corners
synth: check-flow
	$(call ORFS,top) synth
	$(call ORFS,top) run RUN_SCRIPT=$(CURDIR)/sta.tcl RUN_LOG_NAME_STEM=synth_sta

synth-t1: check-flow
	$(call ORFS,t1) synth
	$(call ORFS,t1) run RUN_SCRIPT=$(CURDIR)/sta.tcl RUN_LOG_NAME_STEM=synth_sta

synth-t2: check-flow
	$(call ORFS,t2) synth
	$(call ORFS,t2) run RUN_SCRIPT=$(CURDIR)/sta.tcl RUN_LOG_NAME_STEM=synth_sta

synth-t1-units: check-flow
	for unit in $(T1_UNITS); do $(MAKE) synth-t1 T1_UNIT=$$unit || exit 1; done
