# tier-2 models, target run and engine unit test
MODEL_TESTS += model-tlc-channel model-t2-reference

.PHONY: model-tlc-channel model-t2-reference
model-tlc-channel:
	$(PYTHON) dv/model/tlc_channel.py

model-t2-reference:
	$(PYTHON) dv/model/t2_reference.py

MODEL_TESTS += model-t2

.PHONY: model-t2
model-t2:
	$(PYTHON) dv/model/t2_model.py

# engine unit test, both builds; the message RAM faults come from a copy of the RAM model
T2_RTL := $(filter-out rtl/lib/cel_sram_1r1w.sv,$(shell cat rtl/t2/cel_t2.f 2>/dev/null))
T2_TB := dv/unit/t2/tb_t2_fault_pkg.sv dv/unit/t2/tb_t2_engine.sv
T2_SEED ?= 3
T2_Z_large := 256
T2_Z_small := 128
T2_DEFINE_large :=
T2_DEFINE_small := -DCEL_SMALL

UNIT_TESTS += test-t2-large test-t2-small

.PHONY: test-t2-large test-t2-small lint-t2 t2-target test-t2-target-short
.PRECIOUS: $(BUILD)/t2-%/cel_sram_1r1w.sv
$(BUILD)/t2-%/cel_sram_1r1w.sv: rtl/lib/cel_sram_1r1w.sv dv/unit/t2/t2_fault_ram.py
	@mkdir -p $(@D)
	$(PYTHON) dv/unit/t2/t2_fault_ram.py $< $@

$(BUILD)/t2-%/obj/tb: $(T2_RTL) $(T2_TB) $(BUILD)/t2-%/cel_sram_1r1w.sv
	@test -n "$(T2_RTL)" || (echo "FAIL: t2-engine: rtl/t2/cel_t2.f is missing or empty"; exit 1)
	$(VERILATOR) $(VFLAGS_SIM) -DCEL_SRAM_BEHAVIOURAL $(T2_DEFINE_$*) --timescale 1ns/1ps \
	  --top-module tb_t2_engine -Mdir $(BUILD)/t2-$*/obj -o tb \
	  $(filter %_pkg.sv,$(T2_RTL)) dv/unit/t2/tb_t2_fault_pkg.sv $(BUILD)/t2-$*/cel_sram_1r1w.sv \
	  $(filter-out %_pkg.sv,$(T2_RTL)) dv/unit/t2/tb_t2_engine.sv \
	  > $(BUILD)/t2-$*/build.log 2>&1 || (tail -30 $(BUILD)/t2-$*/build.log; exit 1)

test-t2-large test-t2-small: test-t2-%: $(BUILD)/t2-%/obj/tb
	$(PYTHON) dv/unit/t2/t2_vectors.py $(BUILD)/t2-$*/vectors.txt --z $(T2_Z_$*)
	$(BUILD)/t2-$*/obj/tb +vectors=$(BUILD)/t2-$*/vectors.txt +verilator+rand+reset+2 \
	  +verilator+seed+$(T2_SEED)

# both builds of the engine's file list
lint-t2:
	$(VERILATOR) --lint-only -Wall --top-module cel_t2_engine rtl/lint.vlt -f rtl/t2/cel_t2.f
	$(VERILATOR) --lint-only -Wall -DCEL_SMALL --top-module cel_t2_engine rtl/lint.vlt \
	  -f rtl/t2/cel_t2.f
	slang --quiet -Werror -f rtl/t2/cel_t2.f --top cel_t2_engine
	slang --quiet -Werror -D CEL_SMALL -f rtl/t2/cel_t2.f --top cel_t2_engine
	@echo "PASS: lint-t2"

# about 30 minutes on three busy cores; the short run (about 2 minutes) is part of make test
t2-target:
	$(PYTHON) dv/model/t2_target.py

MODEL_TESTS += test-t2-target-short
test-t2-target-short:
	$(PYTHON) dv/model/t2_target.py --frames 150 --points 14.2,14.0,13.8,13.6 --workers 2 \
	  --name test-t2-target-short
