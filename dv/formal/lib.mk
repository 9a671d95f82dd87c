# library proofs, each a SymbiYosys run on a harness in dv/formal
LIB_PROVE = $(PYTHON) dv/formal/cel_lib_prove.py
LIB_PROVE_RUN = $(LIB_PROVE) prove $@ --dir $(BUILD)/formal/lib

LIB_SECDED_SRC := rtl/lib/cel_hsiao_pkg.sv rtl/lib/cel_secded_enc.sv rtl/lib/cel_secded_dec.sv
LIB_WORD_SRC := $(LIB_SECDED_SRC) rtl/lib/cel_secded_word.sv

# every width of the two builds, which prove-lib-widths checks against the design
# words of three and four groups take minutes each, so they run outside make formal
LIB_WORD_SHORT := 8 15 17 20 30 42 65 75 77 125 128
LIB_WORD_LONG := 168 218 239 240 245 249 256
LIB_WORD_WIDTHS := $(LIB_WORD_SHORT) $(LIB_WORD_LONG)
LIB_CRC_WIDTHS := 128 256
# the parity wrapper is proved at the small build's 256-bit frame words only, because the wider
# words do not finish within the ten-minute limit
LIB_PARITY_WIDTHS := 256
LIB_PARITY_GROUP := 64

LIB_PROVE_SHORT := prove-lib-widths prove-lib-secded \
  $(addprefix prove-lib-secded-word-,$(LIB_WORD_SHORT)) \
  $(addprefix prove-lib-crc32c-,$(LIB_CRC_WIDTHS))
LIB_PROVE_LONG := $(addprefix prove-lib-secded-word-,$(LIB_WORD_LONG)) \
  $(addprefix prove-lib-parity-,$(LIB_PARITY_WIDTHS)) prove-lib-fifo-ecc-8

PROVE_TARGETS += $(LIB_PROVE_SHORT)
PROVE_LONG_TARGETS += $(LIB_PROVE_LONG)

.PHONY: prove-lib $(LIB_PROVE_SHORT) $(LIB_PROVE_LONG)
prove-lib: $(LIB_PROVE_SHORT) $(LIB_PROVE_LONG)

prove-lib-widths:
	@$(LIB_PROVE) widths $@ --expect "secded_word=$(LIB_WORD_WIDTHS)" \
	  --expect "crc32c=$(LIB_CRC_WIDTHS)"

prove-lib-secded:
	@$(LIB_PROVE_RUN) --top cel_lib_secded_proof --min-asserts 7 \
	  --files $(LIB_SECDED_SRC) dv/formal/cel_lib_secded_proof.sv

$(addprefix prove-lib-secded-word-,$(LIB_WORD_WIDTHS)): prove-lib-secded-word-%:
	@$(LIB_PROVE_RUN) --top cel_lib_secded_word_proof --param WIDTH=$* --min-asserts 6 \
	  --files $(LIB_WORD_SRC) dv/formal/cel_lib_secded_word_proof.sv

$(addprefix prove-lib-crc32c-,$(LIB_CRC_WIDTHS)): prove-lib-crc32c-%:
	@$(LIB_PROVE_RUN) --top cel_lib_crc32c_proof --param W=$* --ok \
	  --files rtl/lib/cel_crc32c.sv dv/formal/cel_lib_crc32c_proof.sv

# the parity wrapper reads a model of its RAM, dv/formal/cel_lib_sram_model.sv
$(addprefix prove-lib-parity-,$(LIB_PARITY_WIDTHS)): prove-lib-parity-%:
	@$(LIB_PROVE_RUN) --top cel_lib_parity_proof --param WIDTH=$* \
	  --param GROUP_W=$(LIB_PARITY_GROUP) --min-asserts 2 \
	  --files dv/formal/cel_lib_sram_model.sv rtl/lib/cel_sram_parity_1r1w.sv \
	  dv/formal/cel_lib_parity_proof.sv

# the FIFO of the large build's 8-bit queue, held in a four-word model of its RAM, from reset
prove-lib-fifo-ecc-8:
	@$(LIB_PROVE_RUN) --top cel_lib_fifo_ecc_proof --param WIDTH=8 --ok --mode bmc --depth 8 \
	  --engine "smtbmc yices" \
	  --files dv/formal/cel_lib_sram_store_model.sv $(LIB_WORD_SRC) \
	  rtl/lib/cel_sram_secded_1r1w.sv rtl/lib/cel_fifo_ecc.sv dv/formal/cel_lib_fifo_ecc_proof.sv
