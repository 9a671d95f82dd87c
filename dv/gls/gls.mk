# Gate-level checks of every unit that make pnr lays out, on the netlist that synthesis writes for
# its layout (1_2_yosys.v) or with GLS_NETLIST = 6_final.v on the routed one.
GLS_NETLIST ?= 1_2_yosys.v
GLS_UNITS := code-table regs axi chan-port
GLS_PNR := $(BUILD)/syn/pnr/results/asap7
GLS_CELLS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_MACROS := $(sort $(wildcard rtl/lib/macro/*.sv))

GLS_MODULE_code-table := cel_code_table
GLS_RTL_code-table := rtl/regs/cel_code_table.sv
GLS_TOP_code-table := tb_cel_code_table
GLS_SRC_code-table := rtl/cel_pkg.sv rtl/trk/cel_trk_pkg.sv rtl/lib/cel_macro_pkg.sv \
  rtl/regs/cel_regs.sv dv/unit/regs/tb_cel_code_table.sv
GLS_ARGS_code-table := +cases=dv/tests/cases +verilator+seed+5
# The layout has the large build's eight code-copy readers and the bench models three, so readers
# three to seven acknowledge with reader zero, which keeps every acknowledge a single pulse.
GLS_FILL_code-table := "i_bcast_ack={{5{i_bcast_ack[0]}}, i_bcast_ack}"

GLS_MODULE_regs := cel_regs
GLS_RTL_regs := rtl/regs/cel_regs.sv
GLS_TOP_regs := tb_cel_regs
GLS_SRC_regs := rtl/cel_pkg.sv rtl/trk/cel_trk_pkg.sv dv/unit/regs/tb_cel_regs.sv
GLS_ARGS_regs := +cases=dv/tests/cases +verilator+seed+5

GLS_MODULE_axi := cel_axi_mgr
GLS_RTL_axi := rtl/axi/cel_axi_mgr.sv
GLS_TOP_axi := tb_cel_axi_mgr
GLS_SRC_axi := rtl/cel_pkg.sv dv/unit/axi/tb_axi_mem.sv dv/unit/axi/tb_cel_axi_mgr.sv
GLS_ARGS_axi := +verilator+seed+7

GLS_MODULE_chan-port := cel_chan_port
GLS_RTL_chan-port := rtl/chan/cel_chan_port.sv
GLS_TOP_chan-port := tb_chan_port
GLS_SRC_chan-port := rtl/cel_pkg.sv rtl/lib/cel_macro_pkg.sv rtl/lib/cel_hsiao_pkg.sv \
  rtl/chan/cel_chan_pkg.sv dv/unit/chan/tb_chan_port.sv
GLS_ARGS_chan-port := +verilator+seed+1

GLS_TARGETS := $(addprefix gls-,$(GLS_UNITS))

.PHONY: gls $(GLS_TARGETS)
gls: $(GLS_TARGETS)

$(GLS_TARGETS): SIM_CXX_OPT := -O0

# Reset from X in Icarus, then the unit bench in Verilator from random state, both on the netlist
# behind the unit's own port list. A missing netlist, an X or a bench without its PASS line
# fails the target.
# The cell models declare `timescale 1ns/10ps, which would carry over into the bench read after
# them and stretch its clock a thousandfold against its absolute watchdog. Every module is held
# to the 1 ps default of the RTL runs, which is safe because the cell models carry no delays.
GLS_TIMESCALE := --timescale-override 1ps/1ps

define GLS_RULE
gls-$(1):
	@test -f $$(GLS_PNR)/$$(GLS_MODULE_$(1))_large/base/$$(GLS_NETLIST) || \
	  (echo "FAIL: gls-$(1): no netlist $$(GLS_PNR)/$$(GLS_MODULE_$(1))_large/base/$$(GLS_NETLIST)"; exit 1)
	@mkdir -p $$(BUILD)/gls/$(1)
	$$(PYTHON) dv/gls/gls_wrap.py $$(GLS_RTL_$(1)) $$(GLS_PNR)/$$(GLS_MODULE_$(1))_large/base/$$(GLS_NETLIST) \
	  $$(GLS_MODULE_$(1)) $$(BUILD)/gls/$(1)/netlist.v $$(BUILD)/gls/$(1)/wrapper.sv $$(GLS_FILL_$(1))
	$$(PYTHON) dv/gls/gls_reset.py $$(BUILD)/gls/$(1)/netlist.v $$(GLS_MODULE_$(1))_netlist \
	  $$(BUILD)/gls/$(1)/reset_tb.v
	nice -n 10 iverilog -g2012 -o $$(BUILD)/gls/$(1)/reset.vvp -s tb_gls_reset \
	  $$(BUILD)/gls/$(1)/reset_tb.v $$(BUILD)/gls/$(1)/netlist.v $$(GLS_CELLS) $$(GLS_MACROS) \
	  > $$(BUILD)/gls/$(1)/reset_build.log 2>&1 || (tail -20 $$(BUILD)/gls/$(1)/reset_build.log; exit 1)
	nice -n 10 vvp -n $$(BUILD)/gls/$(1)/reset.vvp | tee $$(BUILD)/gls/$(1)/reset.log
	nice -n 10 $$(VERILATOR) $$(VFLAGS_SIM) $$(GLS_TIMESCALE) -DCEL_GLS --top-module $$(GLS_TOP_$(1)) \
	  -Mdir $$(BUILD)/gls/$(1)/obj -o tb $$(GLS_CELLS) $$(GLS_MACROS) $$(BUILD)/gls/$(1)/netlist.v \
	  $$(GLS_SRC_$(1)) $$(BUILD)/gls/$(1)/wrapper.sv \
	  > $$(BUILD)/gls/$(1)/build.log 2>&1 || (tail -20 $$(BUILD)/gls/$(1)/build.log; exit 1)
	nice -n 10 $$(BUILD)/gls/$(1)/obj/tb $$(GLS_ARGS_$(1)) +verilator+rand+reset+2 \
	  | tee $$(BUILD)/gls/$(1)/test.log
	@grep -q '^PASS:' $$(BUILD)/gls/$(1)/reset.log && ! grep -q 'FAIL' $$(BUILD)/gls/$(1)/reset.log && \
	  grep -q '^PASS:' $$(BUILD)/gls/$(1)/test.log
endef

$(foreach unit,$(GLS_UNITS),$(eval $(call GLS_RULE,$(unit))))
