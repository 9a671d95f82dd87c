# the codec model writes the decoded codewords and their expected verdicts, the bench checks the
# results, the write requests and beats and the memory contents against them
OC_RTL := rtl/cel_pkg.sv rtl/lib/cel_macro_pkg.sv rtl/lib/cel_hsiao_pkg.sv rtl/lib/cel_sram_1r1w.sv \
  rtl/lib/cel_secded_enc.sv rtl/lib/cel_secded_dec.sv rtl/lib/cel_secded_word.sv \
  rtl/lib/cel_sram_secded_1r1w.sv rtl/lib/cel_fifo.sv rtl/lib/cel_fifo_ecc.sv \
  rtl/lib/cel_crc32c.sv \
  rtl/lib/cel_circ_shift.sv rtl/lib/cel_qc_accum.sv rtl/lib/cel_code_colmem_ecc.sv rtl/lib/cel_lfsr.sv \
  rtl/lib/cel_scrambler.sv rtl/oc/cel_oc_pkg.sv rtl/oc/cel_oc_input.sv rtl/oc/cel_oc_syndrome.sv \
  rtl/oc/cel_oc_payload.sv rtl/oc/cel_oc_frames.sv rtl/oc/cel_oc_writer.sv rtl/oc/cel_oc_dump.sv \
  rtl/oc/cel_out_check.sv \
  $(wildcard rtl/lib/macro/*.sv)
OC_DEFINE_large := -DCEL_SRAM_BEHAVIOURAL
OC_DEFINE_small := -DCEL_SRAM_BEHAVIOURAL -DCEL_SMALL
OC_Z_large := 256
OC_Z_small := 128
OC_SEED ?= 3

UNIT_TESTS += test-oc-large test-oc-small

.PHONY: test-oc-large test-oc-small

# the run is short against the C++ compile, so the bench is compiled at -O0
test-oc-large test-oc-small: SIM_CXX_OPT := -O0

test-oc-large test-oc-small: test-oc-%: $(OC_RTL) dv/unit/oc/tb_cel_out_check.sv
	@mkdir -p $(BUILD)/oc/$*
	$(PYTHON) dv/unit/oc/gen_oc_vectors.py --z $(OC_Z_$*) --out $(BUILD)/oc/$*/vectors.txt
	$(VERILATOR) $(VFLAGS_SIM) $(OC_DEFINE_$*) --top-module tb_cel_out_check \
	  -Mdir $(BUILD)/oc/$*/obj -o tb $(OC_RTL) dv/unit/oc/tb_cel_out_check.sv \
	  > $(BUILD)/oc/$*/build.log 2>&1 || (tail -20 $(BUILD)/oc/$*/build.log; exit 1)
	$(BUILD)/oc/$*/obj/tb +build=$* +vectors=$(BUILD)/oc/$*/vectors.txt \
	  +verilator+seed+$(OC_SEED) +verilator+rand+reset+2
