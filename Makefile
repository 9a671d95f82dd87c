SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3
VERILATOR ?= verilator
# one generated file per compile job, so the C++ build spreads over the jobs and ccache can reuse
# every file that a change leaves alone
VFLAGS_SIM := --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -O2 -j 2 \
  -CFLAGS -O1 --output-split 5000 --output-split-cfuncs 1000 --output-groups 0

export TMPDIR := /tmp

# with ccache installed, a rebuild after a one-line change (every mutant) compiles only the C++
# files that changed
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

.PHONY: all ci lint elab test mutants mutants-draw synth t1-explore clean
all: lint elab test

# test fragments append their target names to UNIT_TESTS, TB_TESTS and MODEL_TESTS
UNIT_TESTS :=
TB_TESTS :=
MODEL_TESTS :=
-include $(sort $(wildcard dv/unit/*/test.mk))
-include dv/tb/tb.mk
-include dv/model/model.mk

ci: lint elab test mutants

# lint
LINT_BUILDS := large small
lint: $(addprefix lint-,$(LINT_BUILDS)) lint-t2

# slang runs its default warning set as errors; -Weverything adds unused-signal and
# case-default groups that repeat Verilator's -Wall and flag its unused_ idiom
lint-%: rtl/cel_%.f
	$(VERILATOR) --lint-only -Wall --top-module cel_top rtl/lint.vlt -f $<
	slang --quiet -Werror -f $< --top cel_top

# elaboration: no latch, loop, undriven or multiply driven net
# The hierarchy is kept so that each module is elaborated once, which keeps the large build near
# 3 GB instead of over 8 GB flat. Latches and drivers are checked module by module. Loops across
# module boundaries are then searched with scc on the flattened design after every flip-flop is
# deleted, so only combinational logic is left. Paths through the combinational read port of a
# memory held in flops are not part of that search.
elab: $(addprefix elab-,$(LINT_BUILDS))

elab-%: rtl/cel_%.f
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$*.log -p "read_slang --ignore-assertions --keep-hierarchy -f $< \
	  --top cel_top; hierarchy -check -top cel_top; proc; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert; \
	  delete t:\$$*dff* t:\$$ff; opt_clean; flatten; opt_clean; \
	  scc -select; select -assert-none %"

# tests: every listed target runs; known failures are reported but do not fail the run
# the top-level bench is built while the model and unit tests run, and its own tests start after
test:
	$(PYTHON) dv/run_tests.py -j $(JOBS) --known dv/known_failures.txt --log-dir $(BUILD)/logs \
	  --limit 1200 --prebuild tb-build $(MODEL_TESTS) $(UNIT_TESTS) --after $(TB_TESTS)

# deliberate test bugs, applied to copies
mutants:
	$(PYTHON) dv/mutants/run_mutants.py -j $(JOBS) dv/mutants/mutants.tsv

mutants-draw:
	$(PYTHON) dv/mutants/draw_mutants.py dv/mutants/mutants.tsv

synth:
	$(MAKE) -C syn synth

t1-explore:
	$(PYTHON) dv/model/t1_explore.py

clean:
	rm -rf $(BUILD)
