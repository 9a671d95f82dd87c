AXI_UNIT_SRC := rtl/cel_pkg.sv rtl/lib/cel_macro_pkg.sv rtl/lib/cel_fifo.sv rtl/lib/cel_fifo_ecc.sv rtl/lib/cel_sram_1r1w.sv \
  rtl/lib/cel_hsiao_pkg.sv rtl/lib/cel_secded_enc.sv rtl/lib/cel_secded_dec.sv rtl/lib/cel_secded_word.sv \
  rtl/lib/cel_sram_secded_1r1w.sv \
  $(wildcard rtl/lib/macro/*.sv) rtl/axi/cel_axi_split.sv rtl/axi/cel_axi_rd.sv rtl/axi/cel_axi_wr.sv \
  rtl/axi/cel_axi_mgr.sv \
  dv/unit/axi/tb_axi_mem.sv dv/unit/axi/tb_cel_axi_mgr.sv
AXI_DEFINE_large :=
AXI_DEFINE_small := -DCEL_SMALL

UNIT_TESTS += unit-axi-large unit-axi-small

.PHONY: unit-axi-large unit-axi-small

# the run is short against the C++ compile, so the bench is compiled at -O0
unit-axi-large unit-axi-small: SIM_CXX_OPT := -O0

# random initial state, fixed seed
unit-axi-large unit-axi-small: unit-axi-%:
	@mkdir -p $(BUILD)/unit-axi-$*
	$(VERILATOR) $(VFLAGS_SIM) $(AXI_DEFINE_$*) --Mdir $(BUILD)/unit-axi-$* \
	  --top-module tb_cel_axi_mgr -o tb $(AXI_UNIT_SRC) \
	  > $(BUILD)/unit-axi-$*/build.log 2>&1 || (tail -20 $(BUILD)/unit-axi-$*/build.log; exit 1)
	$(BUILD)/unit-axi-$*/tb +verilator+seed+7 +verilator+rand+reset+2
