# expected ones counts, syndrome weights and verdicts come from the codec model
PC_RTL := rtl/cel_pkg.sv rtl/lib/cel_macro_pkg.sv rtl/lib/cel_hsiao_pkg.sv rtl/lib/cel_sram_1r1w.sv \
  rtl/lib/cel_secded_enc.sv rtl/lib/cel_secded_dec.sv rtl/lib/cel_secded_word.sv \
  rtl/lib/cel_sram_secded_1r1w.sv rtl/lib/cel_fifo.sv rtl/lib/cel_fifo_ecc.sv \
  rtl/lib/cel_circ_shift.sv rtl/lib/cel_qc_accum.sv rtl/lib/cel_code_colmem_ecc.sv \
  rtl/pc/cel_pc_popcount.sv rtl/pc/cel_pc_weight.sv rtl/pc/cel_precheck.sv \
  $(wildcard rtl/lib/macro/*.sv)
PC_DEFINE_large := -DCEL_SRAM_BEHAVIOURAL
PC_DEFINE_small := -DCEL_SRAM_BEHAVIOURAL -DCEL_SMALL
PC_Z_large := 256
PC_Z_small := 128

UNIT_TESTS += unit-pc-large unit-pc-small

.PHONY: unit-pc-large unit-pc-small

# random initial state of every flop and RAM word, fixed seeds
unit-pc-large unit-pc-small: unit-pc-%:
	@mkdir -p $(BUILD)/unit-pc-$*
	$(PYTHON) dv/unit/pc/gen_pc_vectors.py --z $(PC_Z_$*) --out $(BUILD)/unit-pc-$*/vectors.txt
	$(VERILATOR) $(VFLAGS_SIM) $(PC_DEFINE_$*) \
	  -Mdir $(BUILD)/unit-pc-$* --top-module tb_precheck -o tb $(PC_RTL) \
	  dv/unit/pc/tb_precheck.sv \
	  > $(BUILD)/unit-pc-$*/build.log 2>&1 || (tail -20 $(BUILD)/unit-pc-$*/build.log; exit 1)
	$(BUILD)/unit-pc-$*/tb +vectors=$(BUILD)/unit-pc-$*/vectors.txt +verilator+seed+7 \
	  +verilator+rand+reset+2
