# register file alone and code table behind the register file; both through the top are tb-regs
REGS_UNITS := regs code-table
REGS_BUILDS := large small
REGS_SEED ?= 5

REGS_TOP_regs := tb_cel_regs
REGS_TOP_code-table := tb_cel_code_table

REGS_SRC_regs_large := rtl/cel_pkg.sv rtl/trk/cel_trk_pkg.sv rtl/regs/cel_regs.sv
REGS_SRC_regs_small := -DCEL_SMALL rtl/cel_pkg.sv rtl/trk/cel_trk_pkg.sv rtl/regs/cel_regs.sv
REGS_SRC_code-table_large := -f rtl/cel_large.f
REGS_SRC_code-table_small := -f rtl/cel_small.f

REGS_TARGETS := $(foreach u,$(REGS_UNITS),$(addprefix unit-$(u)-,$(REGS_BUILDS)))

UNIT_TESTS += $(REGS_TARGETS)

.PHONY: $(REGS_TARGETS)

# the run is short against the C++ compile, so these benches are compiled at -O0
$(REGS_TARGETS): SIM_CXX_OPT := -O0

# random initial state, fixed seed
define REGS_RULE
unit-$(1)-$(2):
	@mkdir -p $$(BUILD)/regs/$(1)-$(2)
	$$(VERILATOR) $$(VFLAGS_SIM) --top-module $$(REGS_TOP_$(1)) -Mdir $$(BUILD)/regs/$(1)-$(2) -o tb \
	  $$(REGS_SRC_$(1)_$(2)) dv/unit/regs/$$(REGS_TOP_$(1)).sv \
	  > $$(BUILD)/regs/$(1)-$(2)/build.log 2>&1 || (tail -20 $$(BUILD)/regs/$(1)-$(2)/build.log; exit 1)
	$$(BUILD)/regs/$(1)-$(2)/tb +cases=dv/tests/cases \
	  +verilator+rand+reset+2 +verilator+seed+$$(REGS_SEED)
endef

$(foreach u,$(REGS_UNITS),$(foreach b,$(REGS_BUILDS),$(eval $(call REGS_RULE,$(u),$(b)))))
