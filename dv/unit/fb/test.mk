FB_RTL := rtl/cel_pkg.sv rtl/lib/cel_macro_pkg.sv rtl/lib/cel_sram_1rw.sv rtl/lib/cel_sram_1r1w.sv \
  rtl/lib/cel_fifo.sv rtl/lib/cel_fifo_ecc.sv rtl/lib/cel_hsiao_pkg.sv rtl/lib/cel_secded_enc.sv rtl/lib/cel_secded_dec.sv \
  rtl/lib/cel_secded_word.sv rtl/lib/cel_sram_secded_1r1w.sv \
  $(wildcard rtl/lib/macro/*.sv) \
  rtl/fb/cel_fb_rr_arb.sv rtl/fb/cel_fb_addr.sv rtl/fb/cel_fb_wr_port.sv \
  rtl/fb/cel_fb_slots.sv rtl/fb/cel_fb_bank.sv rtl/fb/cel_fb_rd_lane.sv rtl/fb/cel_fb_soft.sv \
  rtl/fb/cel_frame_buf.sv
# properties of the hard-read slot allocator, shared with its proof
FB_PROPS := dv/formal/cel_fb_slots_props.sv dv/formal/cel_fb_slots_bind.sv
FB_DEFINE_large :=
FB_DEFINE_small := -DCEL_SMALL
FB_SEED ?= 12345

UNIT_TESTS += unit-fb-large unit-fb-small unit-fb-arb

.PHONY: unit-fb-large unit-fb-small unit-fb-arb

# random initial state of every flop and RAM word, fixed seeds
unit-fb-large unit-fb-small: unit-fb-%:
	@mkdir -p $(BUILD)/unit-fb-$*
	$(VERILATOR) $(VFLAGS_SIM) -DCEL_SRAM_BEHAVIOURAL $(FB_DEFINE_$*) \
	  -Mdir $(BUILD)/unit-fb-$* --top-module tb_frame_buf -o tb $(FB_RTL) \
	  $(FB_PROPS) dv/unit/fb/tb_frame_buf.sv \
	  > $(BUILD)/unit-fb-$*/build.log 2>&1 || (tail -20 $(BUILD)/unit-fb-$*/build.log; exit 1)
	$(BUILD)/unit-fb-$*/tb +seed=$(FB_SEED) +verilator+seed+7 +verilator+rand+reset+2

unit-fb-arb:
	@mkdir -p $(BUILD)/unit-fb-arb
	$(VERILATOR) $(VFLAGS_SIM) -Mdir $(BUILD)/unit-fb-arb --top-module tb_fb_rr_arb -o tb \
	  rtl/fb/cel_fb_rr_arb.sv dv/unit/fb/tb_fb_rr_arb.sv \
	  > $(BUILD)/unit-fb-arb/build.log 2>&1 || (tail -20 $(BUILD)/unit-fb-arb/build.log; exit 1)
	$(BUILD)/unit-fb-arb/tb
