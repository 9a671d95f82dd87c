SHELL := /bin/bash
BUILD ?= build
NUM_CORES ?= 4
SYN_JOBS ?= 3
T1_UNIT ?= cel_t1_engine
T1_BUILD ?= small
T2_UNIT ?= cel_t2_engine
T2_BUILD ?= large
TOP_BUILD ?= large
BUILDS := small large

include units.mk

ROOT := $(abspath $(CURDIR)/..)
WORK := $(if $(filter /%,$(BUILD)),$(BUILD),$(ROOT)/$(BUILD))/syn
RTL := $(shell find $(ROOT)/rtl -name '*.sv' -o -name '*.f')
SYNTH_SETUP := $(RTL) config.mk units.mk constraint.sdc blackbox_cost.tcl link_units.py

export TMPDIR := /tmp

# flow call, folders and make variables of one run: $(1) is t1, t2 or top, $(2) the unit and $(3)
# the build
ORFS = $(MAKE) -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(WORK)/$(1) \
  SYN_DESIGN=$(1) $(call run_vars,$(1),$(2),$(3)) NUM_CORES=$(NUM_CORES)
run_vars = $(if $(filter t1,$(1)),T1_UNIT=$(2) T1_BUILD=$(3),$(if $(filter t2,$(1)),\
  T2_UNIT=$(2) T2_BUILD=$(3),TOP_BUILD=$(3)))
nick = $(if $(filter top,$(1)),cel_top,$(2))_$(3)
results = $(WORK)/$(1)/results/asap7/$(call nick,$(1),$(2),$(3))/base
reports = $(WORK)/$(1)/reports/asap7/$(call nick,$(1),$(2),$(3))/base
summary = $(call reports,$(1),$(2),$(3))/synth_units.txt
times = $(WORK)/times/$(call nick,$(1),$(2),$(3))
target = $(strip $(if $(filter top,$(1)),synth-top TOP_BUILD=$(3),synth-$(1) $(call run_vars,$(1),$(2),$(3))))

# A step of a run, with its wall time and the command that repeats the run. The file is the target
# of the step, so it is written last.
timed = start=$$$$(date +%s) && $(3) && \
  echo "$(2) $$$$(( $$$$(date +%s) - start )) s make -C syn $(4)" > $(1).tmp && mv $(1).tmp $(1)

.PHONY: synth synth-all synth-t1 synth-t2 synth-top synth-top-alone netlist-top top-synth netlist-t1 netlist-t2 check-flow flops-t2 cells-t1-checks

check-flow:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME must point to the OpenROAD flow scripts"; exit 1)

# Synthesis of a unit, an engine with its units as black boxes, or the top with both engines as
# black boxes. $(4) are the black boxes, whose parameters are cut and whose instances are listed.
define netlist_run
$(call times,$(1),$(2),$(3)).synthesis: $(SYNTH_SETUP) | check-flow
	mkdir -p $(WORK)/times
	$(call timed,$$@,synthesis,$(call ORFS,$(1),$(2),$(3)) $(call results,$(1),$(2),$(3))/1_2_yosys.v \
	  $(if $(4),&& python3 link_units.py $(call results,$(1),$(2),$(3))/1_2_yosys.v $(4) \
	  > $(call results,$(1),$(2),$(3))/unit_instances.txt),$(call target,$(1),$(2),$(3)))
endef

# Timing of a unit alone.
define unit_timing
$(call summary,$(1),$(2),$(3)): $(call times,$(1),$(2),$(3)).synthesis sta.tcl
	$(call timed,$(call times,$(1),$(2),$(3)).timing,timing,$(call ORFS,$(1),$(2),$(3)) run \
	  RUN_SCRIPT=$(CURDIR)/sta.tcl RUN_LOG_NAME_STEM=synth_sta,$(call target,$(1),$(2),$(3)))
endef

# Timing of an engine with the unit netlists linked under it. It also writes the timing model that
# the top reads at each corner.
define engine_timing
$(call summary,$(1),$(2),$(3)): $(call times,$(1),$(2),$(3)).synthesis \
  $(foreach unit,$(4),$(call summary,$(1),$(unit),$(3))) sta.tcl model_lef.py
	$(call timed,$(call times,$(1),$(2),$(3)).timing,timing,$(call ORFS,$(1),$(2),$(3)) run \
	  RUN_SCRIPT=$(CURDIR)/sta.tcl RUN_LOG_NAME_STEM=synth_sta \
	  SYN_LINK_NETLISTS='$(foreach unit,$(4),$(call results,$(1),$(unit),$(3))/1_2_yosys.v)' \
	  SYN_REQUIRED_UNITS="$$$$(cat $(call results,$(1),$(2),$(3))/unit_instances.txt)" \
	  SYN_MODEL=$(call results,$(1),$(2),$(3))/model \
	  && python3 model_lef.py $(call results,$(1),$(2),$(3))/model_WC.lib \
	  > $(call results,$(1),$(2),$(3))/$(2).lef,$(call target,$(1),$(2),$(3)))
endef

# Timing of the top with the engine models, so that every path into and out of an engine instance is
# timed. OpenROAD names a LEF library after its file and skips a second library of the same name,
# so each model's abstract is named after its engine.
ENGINES = $(call results,t1,cel_t1_engine,$(1)) $(call results,t2,cel_t2_engine,$(1))
ENGINE_LEFS = $(call results,t1,cel_t1_engine,$(1))/cel_t1_engine.lef \
  $(call results,t2,cel_t2_engine,$(1))/cel_t2_engine.lef
define top_timing
$(call summary,top,top,$(1)): $(call times,top,top,$(1)).synthesis \
  $(call summary,t1,cel_t1_engine,$(1)) $(call summary,t2,cel_t2_engine,$(1)) sta.tcl
	$(call timed,$(call times,top,top,$(1)).timing,timing,$(call ORFS,top,top,$(1)) run \
	  RUN_SCRIPT=$(CURDIR)/sta.tcl RUN_LOG_NAME_STEM=synth_sta \
	  SYN_MODEL_LIBS_WC='$(foreach engine,$(call ENGINES,$(1)),$(engine)/model_WC.lib)' \
	  SYN_MODEL_LIBS_BC='$(foreach engine,$(call ENGINES,$(1)),$(engine)/model_BC.lib)' \
	  SYN_MODEL_LEFS='$(call ENGINE_LEFS,$(1))' \
	  SYN_DETAIL_UNITS='$(TOP_DETAIL_UNITS)' \
	  SYN_REQUIRED_UNITS="$$$$(cat $(call results,top,top,$(1))/unit_instances.txt)",\
	  $(call target,top,top,$(1)))
endef

# Timing of the top alone: every engine is an empty module, so paths into and out of the engines
# are not timed. It writes its reports under top-alone/.
define top_alone
$(WORK)/top-alone/reports/asap7/cel_top_$(1)/base/synth_units.txt: $(call times,top,top,$(1)).synthesis \
  sta.tcl engine_shell.py
	mkdir -p $(WORK)/top-alone/results/asap7/cel_top_$(1)/base
	cp $(call results,top,top,$(1))/1_2_yosys.v $(call results,top,top,$(1))/1_2_yosys.sdc \
	  $(WORK)/top-alone/results/asap7/cel_top_$(1)/base/
	python3 engine_shell.py $(call results,top,top,$(1))/1_2_yosys.v cel_t1_engine cel_t2_engine \
	  > $(WORK)/top-alone/results/asap7/cel_top_$(1)/base/engine_shell.v
	$(call timed,$(WORK)/times/cel_top_alone_$(1).timing,timing,$(call ORFS,top-alone,top,$(1)) run \
	  SYN_DESIGN=top RUN_SCRIPT=$(CURDIR)/sta.tcl RUN_LOG_NAME_STEM=synth_sta \
	  SYN_LINK_NETLISTS=$(WORK)/top-alone/results/asap7/cel_top_$(1)/base/engine_shell.v \
	  SYN_DETAIL_UNITS='$(TOP_DETAIL_UNITS)',synth-top-alone TOP_BUILD=$(1))
endef

$(foreach build,$(BUILDS),\
  $(eval $(call top_alone,$(build)))\
  $(foreach unit,$(T1_UNITS),$(eval $(call netlist_run,t1,$(unit),$(build))) \
    $(eval $(call unit_timing,t1,$(unit),$(build))))\
  $(foreach unit,$(T2_UNITS),$(eval $(call netlist_run,t2,$(unit),$(build))) \
    $(eval $(call unit_timing,t2,$(unit),$(build))))\
  $(eval $(call netlist_run,t1,cel_t1_engine,$(build),$(T1_UNITS)))\
  $(eval $(call engine_timing,t1,cel_t1_engine,$(build),$(T1_UNITS)))\
  $(eval $(call netlist_run,t2,cel_t2_engine,$(build),$(T2_UNITS)))\
  $(eval $(call engine_timing,t2,cel_t2_engine,$(build),$(T2_UNITS)))\
  $(eval $(call netlist_run,top,top,$(build),cel_t1_engine cel_t2_engine))\
  $(eval $(call top_timing,$(build))))

# a submodule that is not a unit of the lists, named by T1_UNIT, runs alone
$(if $(filter-out $(T1_UNITS) cel_t1_engine,$(T1_UNIT)),\
  $(eval $(call netlist_run,t1,$(T1_UNIT),$(T1_BUILD))) \
  $(eval $(call unit_timing,t1,$(T1_UNIT),$(T1_BUILD))))

# every run of both builds, SYN_JOBS at a time, then the summary of their reports
synth:
	$(MAKE) -j$(SYN_JOBS) synth-all
	python3 read_reports.py $(WORK)

synth-all: $(foreach build,$(BUILDS),$(call summary,top,top,$(build)))

# one run, with the runs it links
synth-t1: $(call summary,t1,$(T1_UNIT),$(T1_BUILD))
synth-t2: $(call summary,t2,$(T2_UNIT),$(T2_BUILD))
synth-top: $(call summary,top,top,$(TOP_BUILD))
synth-top-alone: $(WORK)/top-alone/reports/asap7/cel_top_$(TOP_BUILD)/base/synth_units.txt
netlist-top top-synth: $(call times,top,top,$(TOP_BUILD)).synthesis
netlist-t1: $(call times,t1,$(T1_UNIT),$(T1_BUILD)).synthesis
netlist-t2: $(call times,t2,$(T2_UNIT),$(T2_BUILD)).synthesis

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

# Layout of one unit, from its own synthesis through routing and the final report, at the build
# that syn/pnr.mk gives it. The sign-off script then times the routed unit at both corners.
include pnr.mk
PNR_UNIT ?= cel_code_table
# The flow's make runs one step at a time. Its floorplan copies an SDC file that no rule names as
# a target, so a parallel make stops there before the floorplan has written it.
PNR = $(MAKE) -j1 -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/config.mk WORK_HOME=$(WORK)/pnr SYN_DESIGN=unit \
  PNR_UNIT=$(1) NUM_CORES=$(2)

# The detailed router needs memory in proportion to its threads, and with three it was stopped by
# the memory limit of the build machine, so the steps from detailed routing on run on one.
PNR_ROUTE_CORES ?= 1
# layouts that run at once in make pnr
PNR_JOBS ?= 2
pnr_nick = $(1)_$(call pnr_build,$(1))
pnr_results = $(WORK)/pnr/results/asap7/$(call pnr_nick,$(1))/base
pnr_reports = $(WORK)/pnr/reports/asap7/$(call pnr_nick,$(1))/base

define pnr_run
$(WORK)/times/$(call pnr_nick,$(1)).layout: $(SYNTH_SETUP) pnr.mk clock_pin.tcl | check-flow
	mkdir -p $(WORK)/times
	$(call timed,$$@,layout,$(call PNR,$(1),$(NUM_CORES)) $(call pnr_results,$(1))/5_1_grt.odb && \
	  $(call PNR,$(1),$(PNR_ROUTE_CORES)) $(call pnr_results,$(1))/6_final.v \
	  $(call pnr_results,$(1))/6_final.sdc,pnr-unit PNR_UNIT=$(1))

$(call pnr_reports,$(1))/pnr_summary.txt: $(WORK)/times/$(call pnr_nick,$(1)).layout pnr_sta.tcl
	$(call timed,$(WORK)/times/$(call pnr_nick,$(1)).signoff,signoff,$(call PNR,$(1),$(NUM_CORES)) run \
	  RUN_SCRIPT=$(CURDIR)/pnr_sta.tcl RUN_LOG_NAME_STEM=pnr_sta,pnr-unit PNR_UNIT=$(1))
endef
$(foreach unit,$(PNR_UNITS),$(eval $(call pnr_run,$(unit))))

.PHONY: pnr pnr-unit pnr-all
# every unit of the list, PNR_JOBS at a time, then the summary of their reports; a failed layout
# does not stop the others, and fails the target even where an older report is still there
pnr:
	status=0; $(MAKE) -k -j$(PNR_JOBS) pnr-all || status=1; \
	  python3 read_pnr.py $(WORK)/pnr $(WORK)/times $(foreach unit,$(PNR_UNITS),$(call pnr_nick,$(unit))) \
	  && exit $$status

pnr-all: $(foreach unit,$(PNR_UNITS),$(call pnr_reports,$(unit))/pnr_summary.txt)

pnr-unit: $(call pnr_reports,$(PNR_UNIT))/pnr_summary.txt
	python3 read_pnr.py $(WORK)/pnr $(WORK)/times $(call pnr_nick,$(PNR_UNIT))
