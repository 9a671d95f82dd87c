CHAN_UNIT_SRC := rtl/cel_pkg.sv rtl/lib/cel_macro_pkg.sv rtl/lib/cel_sram_1r1w.sv \
  rtl/lib/cel_fifo.sv rtl/lib/cel_fifo_ecc.sv rtl/lib/cel_hsiao_pkg.sv rtl/lib/cel_secded_enc.sv rtl/lib/cel_secded_dec.sv \
  rtl/lib/cel_secded_word.sv rtl/lib/cel_sram_secded_1r1w.sv rtl/chan/cel_chan_pkg.sv rtl/chan/cel_chan_req.sv rtl/chan/cel_chan_rd.sv \
  rtl/chan/cel_chan_wr.sv rtl/chan/cel_chan_port.sv
# properties of the credit count, shared with its proof
CHAN_UNIT_PROPS := dv/formal/cel_chan_req_props.sv dv/formal/cel_chan_req_bind.sv
CHAN_UNIT_TESTS := unit-chan-port-large unit-chan-port-small

UNIT_TESTS += $(CHAN_UNIT_TESTS)

.PHONY: $(CHAN_UNIT_TESTS)

# random initial state on two fixed seeds
unit-chan-port-large unit-chan-port-small: unit-chan-port-%:
	@mkdir -p $(BUILD)/unit-chan-port-$*
	$(VERILATOR) $(VFLAGS_SIM) $(if $(filter small,$*),-DCEL_SMALL) \
	  --Mdir $(BUILD)/unit-chan-port-$* --top-module tb_chan_port -o tb \
	  $(CHAN_UNIT_SRC) $(CHAN_UNIT_PROPS) dv/unit/chan/tb_chan_port.sv
	$(BUILD)/unit-chan-port-$*/tb +verilator+seed+1 +verilator+rand+reset+2
	$(BUILD)/unit-chan-port-$*/tb +verilator+seed+3 +seed=3 +verilator+rand+reset+2
