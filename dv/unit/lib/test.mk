LIB_UNIT_TESTS := sram sram_secded sram_parity fifo circ_shift crc32c secded lfsr qc_accum code_colmem
LIB_UNIT_SRC := rtl/cel_pkg.sv $(sort $(wildcard rtl/lib/*_pkg.sv)) \
  $(filter-out %_pkg.sv,$(sort $(wildcard rtl/lib/*.sv))) $(sort $(wildcard rtl/lib/macro/*.sv))

# these modules take widths from cel_pkg, so they also run in the small build
LIB_SMALL_TESTS := lfsr qc_accum code_colmem

# the code copy's bench places faults in the flop model of its RAM
LIB_DEFINE_code_colmem := -DCEL_SRAM_BEHAVIOURAL
LIB_DEFINE_sram_parity := -DCEL_SRAM_BEHAVIOURAL

LIB_TARGETS := $(addprefix unit-lib-,$(LIB_UNIT_TESTS)) \
  $(addsuffix -small,$(addprefix unit-lib-,$(LIB_SMALL_TESTS)))

UNIT_TESTS += $(LIB_TARGETS)

.PHONY: $(LIB_TARGETS)

# the runs are short against the C++ compile, so these benches are compiled at -O0
$(LIB_TARGETS): SIM_CXX_OPT := -O0

# random initial state, fixed seed
$(addprefix unit-lib-,$(LIB_UNIT_TESTS)): unit-lib-%:
	@mkdir -p $(BUILD)/unit-lib-$*
	$(VERILATOR) $(VFLAGS_SIM) $(LIB_DEFINE_$*) --Mdir $(BUILD)/unit-lib-$* --top-module tb_$* -o tb \
	  $(LIB_UNIT_SRC) dv/unit/lib/tb_$*.sv \
	  > $(BUILD)/unit-lib-$*/build.log 2>&1 || (tail -20 $(BUILD)/unit-lib-$*/build.log; exit 1)
	$(BUILD)/unit-lib-$*/tb +verilator+seed+1 +verilator+rand+reset+2

$(addsuffix -small,$(addprefix unit-lib-,$(LIB_SMALL_TESTS))): unit-lib-%-small:
	@mkdir -p $(BUILD)/unit-lib-$*-small
	$(VERILATOR) $(VFLAGS_SIM) $(LIB_DEFINE_$*) -DCEL_SMALL --Mdir $(BUILD)/unit-lib-$*-small \
	  --top-module tb_$* \
	  -o tb $(LIB_UNIT_SRC) dv/unit/lib/tb_$*.sv \
	  > $(BUILD)/unit-lib-$*-small/build.log 2>&1 || (tail -20 $(BUILD)/unit-lib-$*-small/build.log; exit 1)
	$(BUILD)/unit-lib-$*-small/tb +verilator+seed+1 +verilator+rand+reset+2
