JOB_UNIT_SRC := rtl/cel_pkg.sv rtl/lib/cel_macro_pkg.sv rtl/lib/cel_hsiao_pkg.sv rtl/lib/cel_fifo.sv rtl/lib/cel_fifo_ecc.sv \
  rtl/lib/cel_sram_1r1w.sv rtl/lib/cel_secded_enc.sv rtl/lib/cel_secded_dec.sv \
  rtl/lib/cel_secded_word.sv rtl/lib/cel_sram_secded_1r1w.sv \
  $(wildcard rtl/lib/macro/*.sv) rtl/axi/cel_axi_split.sv rtl/axi/cel_axi_rd.sv \
  rtl/axi/cel_axi_wr.sv rtl/axi/cel_axi_mgr.sv \
  rtl/job/cel_job_fetch.sv rtl/job/cel_job_check.sv rtl/job/cel_job_table.sv \
  rtl/job/cel_job_dispatch.sv rtl/job/cel_job_cpl.sv rtl/job/cel_job_mgr.sv \
  dv/unit/axi/tb_axi_mem.sv dv/unit/job/tb_cel_job_mgr.sv
# properties of the job table's done bit, shared with its proof
JOB_UNIT_PROPS := dv/formal/cel_job_table_props.sv dv/formal/cel_job_table_bind.sv
# the bench flips bits in the flop model of the table RAMs
JOB_DEFINE_large := -DCEL_SRAM_BEHAVIOURAL
JOB_DEFINE_small := -DCEL_SMALL -DCEL_SRAM_BEHAVIOURAL

UNIT_TESTS += unit-job-large unit-job-small

.PHONY: unit-job-large unit-job-small

# the run is short against the C++ compile, so the bench is compiled at -O0
unit-job-large unit-job-small: SIM_CXX_OPT := -O0

# random initial state, fixed seed
unit-job-large unit-job-small: unit-job-%:
	@mkdir -p $(BUILD)/unit-job-$*
	$(VERILATOR) $(VFLAGS_SIM) $(JOB_DEFINE_$*) --Mdir $(BUILD)/unit-job-$* \
	  --top-module tb_cel_job_mgr -o tb $(JOB_UNIT_SRC) $(JOB_UNIT_PROPS) \
	  > $(BUILD)/unit-job-$*/build.log 2>&1 || (tail -20 $(BUILD)/unit-job-$*/build.log; exit 1)
	$(BUILD)/unit-job-$*/tb +verilator+seed+7 +verilator+rand+reset+2
