# the tracker model writes the inputs of every cycle and the state it expects after them
TRK_RTL := rtl/cel_pkg.sv rtl/trk/cel_trk_pkg.sv rtl/trk/cel_rl_tracker.sv
TRK_DEFINE_large :=
TRK_DEFINE_small := -DCEL_SMALL
TRK_CHANNELS_large := 4
TRK_CHANNELS_small := 2
TRK_SEED ?= 1

UNIT_TESTS += unit-trk-large unit-trk-small

.PHONY: unit-trk-large unit-trk-small
unit-trk-large unit-trk-small: unit-trk-%: $(TRK_RTL) dv/unit/trk/tb_rl_tracker.sv
	@mkdir -p $(BUILD)/trk/$*
	$(PYTHON) dv/unit/trk/gen_trk_vectors.py --channels $(TRK_CHANNELS_$*) --seed $(TRK_SEED) \
	  --out $(BUILD)/trk/$*/vectors.txt
	$(VERILATOR) $(VFLAGS_SIM) $(TRK_DEFINE_$*) --top-module tb_rl_tracker \
	  -Mdir $(BUILD)/trk/$*/obj -o tb $(TRK_RTL) dv/unit/trk/tb_rl_tracker.sv \
	  > $(BUILD)/trk/$*/build.log 2>&1 || (tail -20 $(BUILD)/trk/$*/build.log; exit 1)
	$(BUILD)/trk/$*/obj/tb +vectors=$(BUILD)/trk/$*/vectors.txt \
	  +verilator+seed+$(TRK_SEED) +verilator+rand+reset+2

# the model's own checks, and the share of drifted reads it keeps within one step of the best
# level on the NAND channel model; make test reads 24 pages per die and level, the full run 64
MODEL_TESTS += model-rl-tracker rl-tracker-drift
FULL_TESTS += rl-tracker-drift-full
TRK_DRIFT_SHORT_PAGES := 24

.PHONY: model-rl-tracker rl-tracker-drift rl-tracker-drift-full
model-rl-tracker:
	$(PYTHON) dv/model/rl_tracker.py

rl-tracker-drift:
	$(PYTHON) dv/model/rl_tracker.py --measure --pages $(TRK_DRIFT_SHORT_PAGES)

rl-tracker-drift-full:
	$(PYTHON) dv/model/rl_tracker.py --measure
