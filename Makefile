SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3
VERILATOR ?= verilator
# The generated files of a unit bench are compiled in four groups each of fast and slow code.
# Every file includes a precompiled header of about 90 MB in the larger benches, whose load
# cost more than the file's own code, so one file per compile job took about 40% more CPU
# time (test-t2-large). A one-line change alters most of the generated files anyway, so ccache
# reused few of them in a mutant copy.
# benches whose run is short against their C++ compile set SIM_CXX_OPT to -O0 in their fragment
SIM_CXX_OPT ?= -O1
VFLAGS_SIM = --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -O2 -j 2 \
  -CFLAGS $(SIM_CXX_OPT) --output-split 5000 --output-split-cfuncs 1000 --output-groups 4 \
  $(if $(filter -O0,$(SIM_CXX_OPT)),$(SIM_PCH_SHARE)) $(SIM_COV_VFLAGS)
# at -O0 the fast and slow files are compiled alike and share one precompiled header
SIM_PCH_SHARE = -MAKEFLAGS OPT_FAST= -MAKEFLAGS --file=$(abspath dv/unit/sim_cxx.mk)
# make coverage-unit sets the line coverage flag
SIM_COV_VFLAGS ?=

export TMPDIR := /tmp
# the runner already runs JOBS targets at once, so numpy's BLAS in each model keeps to one thread
export OPENBLAS_NUM_THREADS := 1

# with ccache installed, a rebuild after a one-line change (every mutant) compiles only the C++
# files that changed
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

.PHONY: all ci lint elab test mutants mutants-draw synth pnr gls t1-explore clean
all: lint elab test

# test fragments append their target names to UNIT_TESTS, TB_TESTS and MODEL_TESTS, and the
# full-length forms of the tests that make test runs short to FULL_TESTS
UNIT_TESTS :=
TB_TESTS :=
MODEL_TESTS :=
FULL_TESTS :=
# proof fragments append their targets to PROVE_TARGETS (under five minutes together, in make ci)
# and to PROVE_LONG_TARGETS (outside make ci)
PROVE_TARGETS :=
PROVE_LONG_TARGETS :=
-include $(sort $(wildcard dv/unit/*/test.mk))
-include dv/tb/tb.mk
-include dv/model/model.mk
-include dv/mutants/mutants.mk
-include $(sort $(wildcard dv/formal/*.mk))
-include dv/coverage.mk
-include dv/gls/gls.mk

ci: lint elab test formal mutants

# formal proofs: an undecided proof fails
.PHONY: formal formal-all
formal: $(PROVE_TARGETS)
	@test -n "$(strip $(PROVE_TARGETS))" || { echo "FAIL: formal: no proof target"; exit 1; }

formal-all: $(PROVE_TARGETS) $(PROVE_LONG_TARGETS)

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
# deleted. No opt_clean runs between the deletion and the search, because it would also remove
# the next-state logic that fed only flip-flops, and a loop within it. Paths through the
# combinational read port of a memory held in flops are not part of that search.
# The tier-1 engine has no parameters, so it is elaborated once on its own, and cel_top is read
# with its instances as black boxes. A black box could hide a loop that passes through an
# engine, so the engine's run also fails when any input other than i_rst_n reaches an output
# without a flip-flop in between (memory read ports count as combinational there). Its reset
# does reach o_unload_valid through the output FIFO, so the top's run fails when an engine
# output reaches an engine's reset without a flip-flop in between.
elab: $(addprefix elab-,$(LINT_BUILDS))

ELAB_ENGINE := cel_t1_engine
ELAB_CHECKS = hierarchy -check -top $(1); proc; opt_clean; \
  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
  check -assert; \
  delete t:\$$*dff* t:\$$ff; flatten; \
  scc -select; select -assert-none %; select -clear

$(addprefix elab-,$(LINT_BUILDS)): elab-%: elab-engine-% elab-top-%

elab-engine-%: rtl/cel_%.f
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/engine-$*.log -p "read_slang --ignore-assertions --keep-hierarchy \
	  -f $< --top $(ELAB_ENGINE); $(call ELAB_CHECKS,$(ELAB_ENGINE)); \
	  opt_clean; insbuf; select -assert-none i:* i:i_rst_n %d %co* o:* %i"

elab-top-%: rtl/cel_%.f
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/top-$*.log -p "read_slang --ignore-assertions --keep-hierarchy \
	  --blackboxed-module $(ELAB_ENGINE) -f $< --top cel_top; $(call ELAB_CHECKS,cel_top); \
	  insbuf; select -assert-any t:$(ELAB_ENGINE); \
	  select -assert-none t:$(ELAB_ENGINE) %x:+[i_rst_n] t:$(ELAB_ENGINE) %d \
	  %ci*:-$(ELAB_ENGINE) t:$(ELAB_ENGINE) %co t:$(ELAB_ENGINE) %d %i"

# tests: every listed target runs; known failures are reported but do not fail the run
# make test, which CI runs, takes the models, the unit tests and the small build's top-level
# bench. The large build's top-level bench and its tier-1 unit bench run in make test-large, and
# make test-all runs both. Each top-level bench is built once while the model and unit tests run, and its own
# tests start after it, the longest targets of the durations table first.
TB_SMALL_TESTS := $(filter tb-small-%,$(TB_TESTS))
TB_LARGE_TESTS := $(filter-out $(TB_SMALL_TESTS),$(TB_TESTS))
T1_UNIT_TESTS := $(filter test-t1-%,$(UNIT_TESTS))
RUN_TESTS = $(PYTHON) dv/run_tests.py -j $(JOBS) --known dv/known_failures.txt \
  --log-dir $(BUILD)/logs/$(1) --limit 2400 \
  $(foreach t,$(TB_TRK_SHORT_TARGETS),--limit-of $(t)=$(TB_TRK_SHORT_LIMIT)) \
  $(foreach t,$(TB_TRK_FULL_TARGETS),--limit-of $(t)=$(TB_TRK_FULL_LIMIT)) \
  --durations dv/test_durations.txt
CI_TARGETS := $(MODEL_TESTS) $(filter-out $(T1_UNIT_TESTS),$(UNIT_TESTS))
SMALL_BENCH := --prebuild tb-small-build --after $(filter test-t1-small,$(T1_UNIT_TESTS)) \
  $(TB_SMALL_TESTS)
LARGE_BENCH := --prebuild tb-build --after $(filter test-t1-large,$(T1_UNIT_TESTS)) \
  $(TB_LARGE_TESTS)

.PHONY: test-large test-all test-full test-mutants
test:
	$(call RUN_TESTS,test) --targets $(CI_TARGETS) $(SMALL_BENCH)

# make test and make mutants in one pool, which .ci/run uses: a mutant row takes a core that
# the last tests leave idle, and starts after its own test so that it reuses the test's objects
test-mutants:
	$(call RUN_TESTS,test) --targets $(CI_TARGETS) $(SMALL_BENCH) --mutants dv/mutants/mutants.tsv \
	  --mutant-list $(MUTANTS_CI_LIST) --mutant-pending dv/mutants/pending.txt

test-large:
	$(call RUN_TESTS,test-large) $(LARGE_BENCH)

test-all:
	$(call RUN_TESTS,test-all) --targets $(CI_TARGETS) $(LARGE_BENCH) $(SMALL_BENCH)

# the full-length forms, outside CI; they need both top-level benches
test-full:
	$(call RUN_TESTS,test-full) --targets $(FULL_TESTS) \
	  --prebuild tb-build --after $(filter-out tb-small-%,$(TB_FULL_TESTS)) \
	  --prebuild tb-small-build --after $(filter tb-small-%,$(TB_FULL_TESTS))

# deliberate test bugs, applied to copies: make mutants runs the rows of the CI list, and
# make mutants-all every row of the table
RUN_MUTANTS = $(PYTHON) dv/mutants/run_mutants.py -j $(JOBS) --durations dv/test_durations.txt \
  --known dv/known_failures.txt --pending dv/mutants/pending.txt dv/mutants/mutants.tsv
MUTANTS_CI_LIST := dv/mutants/ci_rows.txt

.PHONY: mutants-all
mutants:
	$(RUN_MUTANTS) --list $(MUTANTS_CI_LIST)

mutants-all:
	$(RUN_MUTANTS)

mutants-draw:
	$(PYTHON) dv/mutants/draw_mutants.py dv/mutants/mutants.tsv

synth:
	$(MAKE) -C syn synth

# every unit layout, two at a time, or PNR_UNIT for one of them
PNR_CORES ?= 2
pnr:
	$(MAKE) -C syn $(if $(PNR_UNIT),pnr-unit PNR_UNIT=$(PNR_UNIT),pnr) NUM_CORES=$(PNR_CORES)

t1-explore:
	$(PYTHON) dv/model/t1_explore.py

clean:
	rm -rf $(BUILD)
