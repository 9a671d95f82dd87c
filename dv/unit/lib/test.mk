LIB_UNIT_TESTS := sram fifo circ_shift crc32c secded lfsr qc_accum code_colmem
LIB_UNIT_SRC := rtl/cel_pkg.sv $(wildcard rtl/lib/*.sv) $(wildcard rtl/lib/macro/*.sv)

UNIT_TESTS += $(addprefix unit-lib-,$(LIB_UNIT_TESTS))

.PHONY: $(addprefix unit-lib-,$(LIB_UNIT_TESTS))

# random initial state, fixed seed
$(addprefix unit-lib-,$(LIB_UNIT_TESTS)): unit-lib-%:
	@mkdir -p $(BUILD)/unit-lib-$*
	$(VERILATOR) $(VFLAGS_SIM) --Mdir $(BUILD)/unit-lib-$* --top-module tb_$* -o tb \
	  $(LIB_UNIT_SRC) dv/unit/lib/tb_$*.sv
	$(BUILD)/unit-lib-$*/tb +verilator+seed+1 +verilator+rand+reset+2
