# the bench keeps its own reference of the log, the counters and the hint rule
LOG_RTL := rtl/cel_pkg.sv rtl/lib/cel_macro_pkg.sv rtl/lib/cel_sram_1r1w.sv rtl/lib/cel_fifo.sv rtl/lib/cel_fifo_ecc.sv \
  rtl/lib/cel_hsiao_pkg.sv rtl/lib/cel_secded_enc.sv rtl/lib/cel_secded_dec.sv rtl/lib/cel_secded_word.sv \
  rtl/lib/cel_sram_secded_1r1w.sv \
  $(wildcard rtl/lib/macro/*.sv) rtl/oc/cel_log_pkg.sv rtl/oc/cel_log_merge.sv \
  rtl/oc/cel_log_stats.sv rtl/oc/cel_err_log.sv
LOG_DEFINE_large :=
LOG_DEFINE_small := -DCEL_SMALL
LOG_SEED ?= 1

UNIT_TESTS += unit-log-large unit-log-small

.PHONY: unit-log-large unit-log-small
unit-log-large unit-log-small: unit-log-%: $(LOG_RTL) dv/unit/log/tb_err_log.sv
	@mkdir -p $(BUILD)/log/$*
	$(VERILATOR) $(VFLAGS_SIM) $(LOG_DEFINE_$*) --top-module tb_err_log \
	  -Mdir $(BUILD)/log/$*/obj -o tb $(LOG_RTL) dv/unit/log/tb_err_log.sv \
	  > $(BUILD)/log/$*/build.log 2>&1 || (tail -20 $(BUILD)/log/$*/build.log; exit 1)
	$(BUILD)/log/$*/obj/tb +verilator+seed+$(LOG_SEED) +verilator+rand+reset+2
