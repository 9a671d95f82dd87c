# the bench models every neighbour of the sequencer from its unit description, with random
# latency and backpressure, and computes each job's outcome from its scenario
SEQ_RTL := rtl/cel_pkg.sv rtl/t2/cel_t2_pkg.sv rtl/oc/cel_oc_pkg.sv rtl/lib/cel_macro_pkg.sv rtl/lib/cel_sram_1r1w.sv \
  rtl/lib/cel_hsiao_pkg.sv rtl/lib/cel_secded_enc.sv rtl/lib/cel_secded_dec.sv rtl/lib/cel_secded_word.sv \
  rtl/lib/cel_sram_secded_1r1w.sv \
  rtl/lib/cel_fifo.sv rtl/lib/cel_fifo_ecc.sv $(wildcard rtl/lib/macro/*.sv) rtl/trk/cel_trk_pkg.sv rtl/oc/cel_log_pkg.sv rtl/seq/cel_seq_pkg.sv rtl/seq/cel_seq_slots.sv \
  rtl/seq/cel_seq_pending.sv rtl/seq/cel_seq_events.sv rtl/seq/cel_seq_chan_req.sv rtl/seq/cel_seq_fields.sv rtl/seq/cel_seq_result.sv \
  rtl/seq/cel_seq_step.sv \
  rtl/seq/cel_seq_recovery.sv rtl/seq/cel_seq_t2_port.sv \
  rtl/seq/cel_seq_engine_port.sv rtl/seq/cel_seq_check_mux.sv rtl/seq/cel_recovery_seq.sv
# properties of the recovery slot allocator, shared with its proof
SEQ_PROPS := dv/formal/cel_seq_recovery_props.sv dv/formal/cel_seq_recovery_bind.sv
# the RAMs are built as flops, where the bench flips bits of the stored words
SEQ_DEFINE_large := -DCEL_SRAM_BEHAVIOURAL
SEQ_DEFINE_small := -DCEL_SMALL -DCEL_SRAM_BEHAVIOURAL
SEQ_SEED ?= 5
SEQ_SEED_2 ?= 11

UNIT_TESTS += test-seq-large test-seq-small

.PHONY: test-seq-large test-seq-small

# the large build's two runs are short against its compile
test-seq-large: SIM_CXX_OPT := -O0

test-seq-large test-seq-small: test-seq-%: $(SEQ_RTL) $(SEQ_PROPS) dv/unit/seq/tb_recovery_seq.sv
	@mkdir -p $(BUILD)/seq/$*
	$(VERILATOR) $(VFLAGS_SIM) $(SEQ_DEFINE_$*) --top-module tb_recovery_seq \
	  -Mdir $(BUILD)/seq/$*/obj -o tb $(SEQ_RTL) $(SEQ_PROPS) dv/unit/seq/tb_recovery_seq.sv \
	  > $(BUILD)/seq/$*/build.log 2>&1 || (tail -20 $(BUILD)/seq/$*/build.log; exit 1)
	$(BUILD)/seq/$*/obj/tb +verilator+seed+$(SEQ_SEED) +verilator+rand+reset+2
	$(BUILD)/seq/$*/obj/tb +verilator+seed+$(SEQ_SEED_2) +seed=$(SEQ_SEED_2) +verilator+rand+reset+2
