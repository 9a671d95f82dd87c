# the bench keeps its own reference of the log, the counters and the hint rule
LOG_RTL := rtl/cel_pkg.sv rtl/lib/cel_macro_pkg.sv rtl/lib/cel_sram_1r1w.sv rtl/lib/cel_fifo.sv rtl/lib/cel_fifo_ecc.sv \
  rtl/lib/cel_hsiao_pkg.sv rtl/lib/cel_secded_enc.sv rtl/lib/cel_secded_dec.sv rtl/lib/cel_secded_word.sv \
  rtl/lib/cel_sram_secded_1r1w.sv \
  $(wildcard rtl/lib/macro/*.sv) rtl/oc/cel_log_pkg.sv rtl/oc/cel_log_merge.sv rtl/oc/cel_log_drain.sv \
  rtl/oc/cel_log_stats.sv rtl/oc/cel_err_log.sv
LOG_DEFINE_large :=
LOG_DEFINE_small := -DCEL_SMALL
LOG_SEED ?= 1

UNIT_TESTS += unit-log-large unit-log-small

.PHONY: unit-log-large unit-log-small

# the large build's two runs are short against its compile
unit-log-large: SIM_CXX_OPT := -O0

unit-log-large unit-log-small: unit-log-%: $(LOG_RTL) dv/unit/log/tb_err_log.sv
	@mkdir -p $(BUILD)/log/$*
	$(VERILATOR) $(VFLAGS_SIM) $(LOG_DEFINE_$*) --top-module tb_err_log \
	  -Mdir $(BUILD)/log/$*/obj -o tb $(LOG_RTL) dv/unit/log/tb_err_log.sv \
	  > $(BUILD)/log/$*/build.log 2>&1 || (tail -20 $(BUILD)/log/$*/build.log; exit 1)
	$(BUILD)/log/$*/obj/tb +verilator+seed+$(LOG_SEED) +verilator+rand+reset+2
	$(call LOG_LATE_RUN,$(BUILD)/log/$*,$@)

# The second run raises events after their slot's post, so a_event_before_post must fire once for
# each of them and for nothing else. The error limit keeps the run going after the first failure,
# so that the bench still checks that those events carry no tag.
# $(1) bench folder, $(2) target name
define LOG_LATE_RUN
	$(1)/obj/tb +verilator+seed+$(LOG_SEED) +verilator+rand+reset+2 +LATE_EVENTS \
	  +verilator+error+limit+1000000 > $(1)/late.log 2>&1; status=$$?; \
	  raised=$$(sed -n 's/^late events raised: //p' $(1)/late.log); \
	  fired=$$(grep -c 'Assertion failed in .*\.a_event_before_post' $(1)/late.log); \
	  failed=$$(grep -c 'Assertion failed' $(1)/late.log); \
	  if [ $$status -eq 0 ] && grep -q '^PASS' $(1)/late.log && [ -n "$$raised" ] && \
	    [ "$$raised" -gt 0 ] && [ "$$fired" -eq "$$raised" ] && [ "$$failed" -eq "$$fired" ]; then \
	    echo "PASS: $(2) late events: a_event_before_post fired $$fired times for $$raised events"; \
	  else \
	    tail -20 $(1)/late.log; \
	    echo "FAIL: $(2) late events: $$fired firings for $${raised:-no} events, $$failed failures, exit $$status"; \
	    exit 1; \
	  fi
endef

# the frame-buffer owner table, on its own
LOG_BUFFERS_RTL := rtl/cel_pkg.sv rtl/oc/cel_log_pkg.sv rtl/oc/cel_log_buffers.sv

UNIT_TESTS += unit-log-buffers unit-log-buffers-small

.PHONY: unit-log-buffers unit-log-buffers-small
unit-log-buffers: LOG_BUFFERS_BUILD := large
unit-log-buffers-small: LOG_BUFFERS_BUILD := small
unit-log-buffers unit-log-buffers-small: SIM_CXX_OPT := -O0
unit-log-buffers unit-log-buffers-small: $(LOG_BUFFERS_RTL) dv/unit/log/tb_log_buffers.sv
	@mkdir -p $(BUILD)/log-buffers/$(LOG_BUFFERS_BUILD)
	$(VERILATOR) $(VFLAGS_SIM) $(LOG_DEFINE_$(LOG_BUFFERS_BUILD)) --top-module tb_log_buffers \
	  -Mdir $(BUILD)/log-buffers/$(LOG_BUFFERS_BUILD)/obj -o tb $(LOG_BUFFERS_RTL) \
	  dv/unit/log/tb_log_buffers.sv > $(BUILD)/log-buffers/$(LOG_BUFFERS_BUILD)/build.log 2>&1 || \
	  (tail -20 $(BUILD)/log-buffers/$(LOG_BUFFERS_BUILD)/build.log; exit 1)
	$(BUILD)/log-buffers/$(LOG_BUFFERS_BUILD)/obj/tb +verilator+seed+$(LOG_SEED) +verilator+rand+reset+2
