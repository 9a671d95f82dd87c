# the bench logs every codeword it receives, and check_encoded.py compares it with the codec model
# and checks H*c = 0 with galois, one log per code file
ENC_RTL := rtl/cel_pkg.sv rtl/enc/cel_enc_pkg.sv \
  rtl/lib/cel_macro_pkg.sv rtl/lib/cel_hsiao_pkg.sv rtl/lib/cel_sram_1r1w.sv \
  rtl/lib/cel_secded_enc.sv rtl/lib/cel_secded_dec.sv rtl/lib/cel_secded_word.sv \
  rtl/lib/cel_sram_secded_1r1w.sv rtl/lib/cel_fifo.sv rtl/lib/cel_fifo_ecc.sv rtl/lib/cel_circ_shift.sv \
  rtl/lib/cel_qc_accum.sv rtl/lib/cel_code_colmem_ecc.sv rtl/lib/cel_code_colmem.sv \
  rtl/lib/cel_crc32c.sv \
  rtl/lib/cel_lfsr.sv rtl/lib/cel_scrambler.sv $(wildcard rtl/lib/macro/*.sv) \
  rtl/enc/cel_enc_codes.sv rtl/enc/cel_enc_ctx.sv rtl/enc/cel_enc_fetch.sv \
  rtl/enc/cel_enc_assemble.sv rtl/enc/cel_enc_scramble.sv rtl/enc/cel_enc_parity.sv \
  rtl/enc/cel_enc_outbuf.sv rtl/enc/cel_encoder.sv
ENC_CODES := mb9 mb8 mb16 w5 twin v16 v9
# the bench flips bits in the flop model of the code copy and the output buffers
ENC_DEFINE_large := -DCEL_SRAM_BEHAVIOURAL
ENC_DEFINE_small := -DCEL_SMALL -DCEL_SRAM_BEHAVIOURAL
ENC_SEED ?= 11

UNIT_TESTS += test-enc-large test-enc-small

.PHONY: test-enc-large test-enc-small
test-enc-large test-enc-small: test-enc-%: $(ENC_RTL) dv/unit/enc/tb_cel_encoder.sv
	@rm -rf $(BUILD)/enc/$*/logs && mkdir -p $(BUILD)/enc/$*/logs
	$(VERILATOR) $(VFLAGS_SIM) $(ENC_DEFINE_$*) --top-module tb_cel_encoder \
	  -Mdir $(BUILD)/enc/$*/obj -o tb $(ENC_RTL) dv/unit/enc/tb_cel_encoder.sv \
	  > $(BUILD)/enc/$*/build.log 2>&1 || (tail -20 $(BUILD)/enc/$*/build.log; exit 1)
	$(BUILD)/enc/$*/obj/tb +build=$* +cases=dv/tests/cases +logdir=$(BUILD)/enc/$*/logs \
	  +seed=$(ENC_SEED) +verilator+rand+reset+2 +verilator+seed+$(ENC_SEED)
	@for code in $(ENC_CODES); do \
	  $(PYTHON) dv/model/check_encoded.py $(BUILD)/enc/$*/logs/enc_$*_$$code.log || exit 1; \
	done
