# coverage of the bench runs; include from the repository root Makefile
# Every top-level run of make test writes its data file next to its log. make coverage merges the
# runs of each bench folder that has a log, so run the tests of a build before its report.
COV_DIR := $(BUILD)/coverage
COV_BENCHES ?= small large
COV_BENCH_small := $(TB_SMALL_DIR)
COV_BENCH_large := $(TB_DIR)
COV_BENCH_unit-large := $(BUILD)/cov-unit/large
COV_BENCH_unit-small := $(BUILD)/cov-unit/small

.PHONY: coverage coverage-unit
coverage:
	$(PYTHON) dv/coverage_report.py $(foreach b,$(COV_BENCHES),--bench $(b)=$(COV_BENCH_$(b))) \
	  --waivers dv/coverage_waivers.txt --out $(COV_DIR)/report.txt

# The unit benches are built again with line coverage in a folder of their own, one target at a
# time, because a bench without the file plusarg writes coverage.dat into the working folder. A
# target that runs its bench twice keeps the data of its last run. The tier-1 bench is left out:
# it is a hierarchical build with the generated main, whose coverage write at exit reads the
# counters of the block's deleted model, so the engine is measured in the top-level benches.
COV_UNIT_BUILD := $(BUILD)/cov-unit/build
COV_UNIT_TESTS := $(filter-out test-t1-%,$(UNIT_TESTS))
coverage-unit:
	@mkdir -p $(COV_BENCH_unit-large) $(COV_BENCH_unit-small)
	@rc=0; for target in $(COV_UNIT_TESTS); do \
	  case $$target in *-small) group=small;; *) group=large;; esac; \
	  folder=$(BUILD)/cov-unit/$$group; \
	  rm -f coverage.dat; \
	  echo "coverage-unit: $$target"; \
	  $(MAKE) --no-print-directory BUILD=$(COV_UNIT_BUILD) SIM_COV_VFLAGS=--coverage-line \
	    $$target > $$folder/$$target.log 2>&1 || { echo "FAIL: $$target"; rc=1; }; \
	  if [ -f coverage.dat ]; then mv coverage.dat $$folder/$$target.cov.dat; fi; \
	done; exit $$rc
