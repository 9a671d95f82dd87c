# top-level testbench of the large build; include from the repository root Makefile

TB_DIR ?= $(if $(BUILD),$(BUILD),build)/tb
TB_OBJ := $(TB_DIR)/obj
TB_BIN := $(TB_OBJ)/Vcel_tb_top
TB_SEED ?= 1
# rung0 while the block builds rung 0 of the ladder only, full for the ladder of the interface chapter
TB_LADDER ?= rung0
PYTHON ?= python3
TB_RTL_LIST := rtl/cel_large.f
TB_SOURCES := dv/tb/cel_tb_pkg.sv dv/tb/cel_tb_apb.sv dv/tb/cel_tb_axi_mem.sv \
	dv/tb/cel_tb_chan_seq.sv dv/tb/cel_tb_top.sv
TB_INCLUDES := $(wildcard dv/tb/tests/*.sv)
TB_RTL := $(filter %.sv %.v %.svh,$(shell cat $(TB_RTL_LIST) 2>/dev/null))
TB_WRITE_TESTS := write-all write-buserr bad-desc code-rewrite code-enable-race abort reset \
	enc-throughput irq gc-guard fatal
TB_MODEL_TESTS := nand-model
TB_READ_TESTS := read-all read-special read-abort read-dead read-reset read-codes
TB_WRITE_TARGETS := $(addprefix tb-,$(TB_WRITE_TESTS))
TB_MODEL_TARGETS := $(addprefix tb-,$(TB_MODEL_TESTS))
TB_READ_TARGETS := $(addprefix tb-,$(TB_READ_TESTS))
TB_TARGETS := $(TB_WRITE_TARGETS) $(TB_MODEL_TARGETS) $(TB_READ_TARGETS)
TB_TESTS += $(TB_TARGETS)

# lint belongs to its own target, so only lint and style warnings are off here
# the generated code is compiled at -O1, because -O0 simulated the read path five times slower;
# the test tasks are inlined into one coroutine that no split can divide, and tb_opt.mk drops
# that one file to -O0
TB_JOBS := $(shell echo $$(( $(JOBS) < 4 ? $(JOBS) : 4 )))
TB_LOCK ?= $(TB_DIR)/build.lock
TB_VFLAGS := --binary --timing --assert -Wno-lint -Wno-style --x-assign unique \
	--x-initial unique --top-module cel_tb_top -Idv/tb -j $(TB_JOBS) --output-split 5000 \
	--output-split-cfuncs 1000 --output-groups 0 -MAKEFLAGS OPT_FAST=-O1 \
	-MAKEFLAGS -f -MAKEFLAGS $(abspath dv/tb/tb_opt.mk)

.PHONY: tb-build $(TB_TARGETS) tb-read-throughput

tb-build: $(TB_BIN)

$(TB_BIN): $(TB_RTL_LIST) $(TB_RTL) $(TB_SOURCES) $(TB_INCLUDES) dv/tb/tb_opt.mk
	@mkdir -p $(TB_DIR)
	flock $(TB_LOCK) verilator $(TB_VFLAGS) -f $(TB_RTL_LIST) $(TB_SOURCES) \
		--Mdir $(TB_OBJ) -o Vcel_tb_top > $(TB_DIR)/build.log 2>&1 || \
		{ tail -40 $(TB_DIR)/build.log; exit 1; }

TB_RUN = $(TB_BIN) +TEST=$* +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) +SEED=$(TB_SEED) \
	+ENC_LOG=$(TB_DIR)/tb-$*.enc.log +NAND_LOG=$(TB_DIR)/tb-$*.nand.log \
	+JOB_LOG=$(TB_DIR)/tb-$*.job.log +LADDER=$(TB_LADDER) > $(TB_DIR)/tb-$*.log 2>&1; \
	status=$$?; cat $(TB_DIR)/tb-$*.log; exit $$status

# write tests also check every logged codeword against the codec model and H
$(TB_WRITE_TARGETS): tb-%: $(TB_BIN)
	$(TB_RUN)
	$(PYTHON) dv/model/check_encoded.py $(TB_DIR)/tb-$*.enc.log

$(TB_MODEL_TARGETS): tb-%: $(TB_BIN)
	$(TB_RUN)

# read tests check the codewords they programmed, then every read job against the read-path model
TB_READ_MODEL = $(PYTHON) dv/model/read_model.py $(if $(filter rung0,$(TB_LADDER)),--ladder-rung0-only) \
	--nand $(TB_DIR)/tb-$*.nand.log --read $(TB_DIR)/tb-$*.job.log

$(TB_READ_TARGETS): tb-%: $(TB_BIN)
	$(TB_RUN)
	$(PYTHON) dv/model/check_encoded.py $(TB_DIR)/tb-$*.enc.log
	$(TB_READ_MODEL)

# long run, kept out of make test
tb-read-throughput: tb-%: $(TB_BIN)
	$(TB_RUN)
	$(TB_READ_MODEL) --rate
