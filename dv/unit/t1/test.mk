# tier-1 engine unit test, both builds; every expected value comes from dv/model/t1_model.py
T1_RTL := rtl/cel_pkg.sv $(sort $(wildcard rtl/lib/*.sv rtl/lib/macro/*.sv)) \
  $(sort $(wildcard rtl/t1/*.sv))
T1_TB := dv/unit/t1/tb_t1_engine.sv
T1_SEED ?= 5
T1_Z_large := 256
T1_Z_small := 128
T1_SUITES_large := func perf
T1_SUITES_small := func

UNIT_TESTS += test-t1-large test-t1-small
MODEL_TESTS += model-t1

.PHONY: test-t1-large test-t1-small model-t1

# the engine is a hierarchical block verilated with the top-level bench's sources and its options
# other than coverage
$(BUILD)/t1-%/obj/tb: rtl/cel_%.f $(T1_RTL) $(T1_TB) $(wildcard dv/tb/*.sv dv/tb/*.vlt)
	@mkdir -p $(BUILD)/t1-$*
	$(call TB_VERILATE,$(BUILD)/t1-$*/obj,rtl/cel_$*.f,tb_t1_engine,tb,$(BUILD)/t1-$*/build.log) \
	  || (tail -20 $(BUILD)/t1-$*/build.log; exit 1)

# every suite runs even when an earlier one fails
test-t1-large test-t1-small: test-t1-%: $(BUILD)/t1-%/obj/tb
	@rc=0; for suite in $(T1_SUITES_$*); do \
	  $(PYTHON) dv/unit/t1/t1_vectors.py $(BUILD)/t1-$*/$$suite.txt --suite $$suite \
	    --z $(T1_Z_$*) || rc=1; \
	  $(BUILD)/t1-$*/obj/tb +vectors=$(BUILD)/t1-$*/$$suite.txt +suite=$$suite \
	    +verilator+rand+reset+2 +verilator+seed+$(T1_SEED) || rc=1; \
	done; exit $$rc

model-t1:
	$(PYTHON) dv/model/t1_check.py
