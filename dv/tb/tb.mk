# top-level testbench of both builds; include from the repository root Makefile

TB_DIR ?= $(if $(BUILD),$(BUILD),build)/tb
TB_SMALL_DIR ?= $(if $(BUILD),$(BUILD),build)/tb-small
TB_BIN := $(TB_DIR)/obj/Vcel_tb_top
TB_SMALL_BIN := $(TB_SMALL_DIR)/obj/Vcel_tb_top
TB_SEED ?= 1
PYTHON ?= python3
TB_RTL_LIST := rtl/cel_large.f
TB_SMALL_RTL_LIST := rtl/cel_small.f
TB_SOURCES := dv/tb/cel_tb_pkg.sv dv/tb/cel_tb_ram_fault_pkg.sv dv/tb/cel_tb_apb.sv \
	dv/tb/cel_tb_axi_mem.sv dv/tb/cel_tb_chan_seq.sv dv/tb/cel_tb_ram_fault_1rw.sv \
	dv/tb/cel_tb_ram_fault_1r1w.sv dv/tb/cel_tb_fb_fault.sv dv/tb/cel_tb_t2_fault.sv dv/tb/cel_tb_cov.sv dv/tb/cel_tb_top.sv \
	dv/tb/cel_tb_ram_fault.cpp
TB_INCLUDES := $(wildcard dv/tb/tests/*.sv) dv/tb/cel_tb_ram_fault_body.svh
TB_RTL := $(filter %.sv %.v %.svh,$(shell cat $(TB_RTL_LIST) $(TB_SMALL_RTL_LIST) 2>/dev/null))
TB_WRITE_TESTS := write-all write-buserr bad-desc code-rewrite code-enable-race abort reset \
	enc-throughput irq gc-guard fatal log-queued-kill
TB_MODEL_TESTS := nand-model
TB_READ_TESTS := read-all read-special read-abort read-dead read-reset read-codes read-buserr \
	read-ecc kill-waiting kill-stalled-plane kill-queue-room t1-ctrl meta-zero t2-full-code \
	axi-ready-wait
TB_LADDER_TESTS := read-ladder read-weak-die read-ladder-abort read-ladder-ecc
TB_READ_TESTS += $(TB_LADDER_TESTS)
TB_WRITE_TARGETS := $(addprefix tb-,$(TB_WRITE_TESTS))
TB_MODEL_TARGETS := $(addprefix tb-,$(TB_MODEL_TESTS))
TB_READ_TARGETS := $(addprefix tb-,$(TB_READ_TESTS))
TB_TARGETS := $(TB_WRITE_TARGETS) $(TB_MODEL_TARGETS) $(TB_READ_TARGETS)

# tests of the small build (two channels, two frames per sector, Z = 128) on the same bench
TB_SMALL_WRITE_TESTS := write-all reset write-buserr bad-desc code-rewrite abort irq fatal \
	log-queued-kill
TB_SMALL_READ_TESTS := read-all read-special read-abort read-dead read-reset read-codes read-buserr \
	read-ecc kill-waiting kill-stalled-plane kill-queue-room t1-ctrl meta-zero t2-full-code \
	axi-ready-wait
TB_SMALL_READ_TESTS += $(TB_LADDER_TESTS)
TB_SMALL_WRITE_TARGETS := $(addprefix tb-small-,$(TB_SMALL_WRITE_TESTS))
TB_SMALL_READ_TARGETS := $(addprefix tb-small-,$(TB_SMALL_READ_TESTS))
TB_SMALL_TARGETS := $(TB_SMALL_WRITE_TARGETS) $(TB_SMALL_READ_TARGETS)

# the RAM fault hook inside the tier-1 engines, both builds; the faults change outcomes, so the
# read model is not run
TB_HOOK_TARGETS := tb-ram-fault tb-small-ram-fault
TB_TESTS += $(TB_HOOK_TARGETS)
.PHONY: $(TB_HOOK_TARGETS)

tb-ram-fault: $(TB_BIN)
	$(call TB_RUN_IN,$(TB_DIR),tb-ram-fault,ram-fault)
	$(PYTHON) dv/model/check_encoded.py $(TB_DIR)/tb-ram-fault.enc.log

tb-small-ram-fault: $(TB_SMALL_BIN)
	$(call TB_RUN_IN,$(TB_SMALL_DIR),tb-small-ram-fault,ram-fault)
	$(PYTHON) dv/model/check_encoded.py $(TB_SMALL_DIR)/tb-small-ram-fault.enc.log

# the fault hook inside one tier-1 engine block, without the rest of the bench
TB_PROBE_DIR := $(if $(BUILD),$(BUILD),build)/tb-probe
TB_PROBE_BIN := $(TB_PROBE_DIR)/obj/Vcel_tb_hook_probe
TB_TESTS += tb-hook-probe
.PHONY: tb-hook-probe

$(TB_PROBE_BIN): TB_VSOURCES += dv/tb/cel_tb_hook_probe.sv
$(TB_PROBE_BIN): $(TB_RTL_LIST) $(TB_RTL) $(TB_VSOURCES) dv/tb/cel_tb_hook_probe.sv $(TB_HIER)
	@mkdir -p $(TB_PROBE_DIR)
	$(call TB_VERILATE,$(TB_PROBE_DIR)/obj,$(TB_RTL_LIST),cel_tb_hook_probe,Vcel_tb_hook_probe,$(TB_PROBE_DIR)/build.log) \
	  || { tail -40 $(TB_PROBE_DIR)/build.log; exit 1; }

tb-hook-probe: $(TB_PROBE_BIN)
	$(TB_PROBE_BIN) > $(TB_PROBE_DIR)/tb-hook-probe.log 2>&1; status=$$?; \
	  cat $(TB_PROBE_DIR)/tb-hook-probe.log; exit $$status

# register file and code table through the top, no job submitted
TB_REGS_TARGETS := tb-regs tb-small-regs
TB_TESTS += $(TB_TARGETS) $(TB_SMALL_TARGETS) $(TB_REGS_TARGETS)

# make test runs the long tests short, with the plusargs below on seed TB_SEED, and the full runs
# are tb-<test>-full and tb-small-<test>-full (the test plan gives what each short run still finds)
TB_LONG_TESTS := gc-guard read-abort read-codes read-all read-reset write-all
TB_SHORT_gc-guard := +SECTORS=22
TB_SHORT_read-abort := +SECTORS=48
TB_SHORT_read-codes := +SECTORS=16
TB_SHORT_read-all := +SECTORS=32
TB_SHORT_read-reset := +SECTORS=24
TB_SHORT_write-all := +SECTORS=36
# these run short in the small build only, whose bench make test builds
TB_SMALL_LONG_TESTS := read-weak-die read-ladder-abort ram-ecc-sweep
TB_SMALL_SHORT_read-weak-die := +SECTORS=12
TB_SMALL_SHORT_read-ladder-abort := +SECTORS=12
TB_SMALL_SHORT_ram-ecc-sweep := +SECTORS=8
TB_FULL_WRITE_TARGETS := $(patsubst %,tb-%-full,$(filter $(TB_WRITE_TESTS),$(TB_LONG_TESTS)))
TB_FULL_READ_TARGETS := $(patsubst %,tb-%-full,$(filter $(TB_READ_TESTS),$(TB_LONG_TESTS)))
TB_SMALL_FULL_WRITE_TARGETS := $(patsubst %,tb-small-%-full,$(filter $(TB_SMALL_WRITE_TESTS), \
	$(TB_LONG_TESTS) $(TB_SMALL_LONG_TESTS)))
TB_SMALL_FULL_READ_TARGETS := $(patsubst %,tb-small-%-full,$(filter $(TB_SMALL_READ_TESTS), \
	$(TB_LONG_TESTS) $(TB_SMALL_LONG_TESTS)))
TB_SMALL_FULL_ECC_TARGETS := $(patsubst %,tb-small-%-full,$(filter ram-ecc-sweep, \
	$(TB_SMALL_LONG_TESTS)))
TB_FULL_TARGETS := $(TB_FULL_WRITE_TARGETS) $(TB_FULL_READ_TARGETS) \
	$(TB_SMALL_FULL_WRITE_TARGETS) $(TB_SMALL_FULL_READ_TARGETS) $(TB_SMALL_FULL_ECC_TARGETS)
TB_FULL_TESTS := $(TB_FULL_TARGETS) tb-rl-tracker-full tb-small-rl-tracker-full

# lint belongs to its own target, so only lint and style warnings are off here
# The tier-1 engine is a hierarchical block (dv/tb/cel_tb_hier.vlt), so its C++ is generated and
# compiled once however many engines the build has. The tier-1 unit bench verilates the same
# sources without the coverage options, so its engine block is compiled apart from the bench's.
# the generated code is compiled at -O1, because -O0 simulated the read path five times slower
TB_JOBS := $(shell echo $$(( $(JOBS) < 4 ? $(JOBS) : 4 )))
TB_LOCK ?=
TB_HIER := dv/tb/cel_tb_hier.vlt
# Every generated file loads a precompiled header of 95 to 130 MB, so the files are split at
# 40,000 statements rather than 5,000, which took about 15% off the small bench's build and 40%
# off the tier-1 unit bench's.
TB_VFLAGS := --cc --exe --timing --assert -Wno-lint -Wno-style --x-assign unique \
	--x-initial unique --timescale 1ns/1ps -Idv/tb --output-split 40000 --output-split-cfuncs 1000 \
	--output-groups 0 --hierarchical $(TB_HIER)
TB_VSOURCES = $(TB_SOURCES) dv/unit/t1/tb_t1_engine.sv
# With TB_COVERAGE set, the top-level bench collects its covergroups and the line and branch
# points of the RTL for make coverage, so build it in a folder of its own (BUILD). It then has a
# main of its own, which writes the data before the final processes run: the final process of the
# tier-1 block deletes the block's model, and with it the counters. make test and make test-large
# build the bench without coverage.
TB_COVERAGE ?=
TB_COV_VFLAGS := --coverage-user --coverage-line dv/tb/cel_tb_cov.vlt
TB_TOP_VFLAGS = $(if $(and $(TB_COVERAGE),$(filter cel_tb_top,$(1))),$(TB_COV_VFLAGS) dv/tb/cel_tb_main.cpp,--main)
TB_CXX_OPT := OPT_FAST=-O1

# Verilator runs the block's verilation and the top's one after the other, then make compiles
# the block's library and the bench in its own object folder. The goal hier_build of
# V<top>_hier.mk would start the bench's files only once the library is done, so V<top>.mk,
# which holds the library's rule, is made instead and both compile side by side.
TB_CXX_MK := dv/tb/cel_tb_cxx.mk
# $(1) object folder, $(2) file list, $(3) top module, $(4) executable, $(5) log
define TB_VERILATE
	verilator $(TB_VFLAGS) $(call TB_TOP_VFLAGS,$(3)) --top-module $(3) -f $(2) $(TB_VSOURCES) --Mdir $(1) -o $(4) \
		> $(5) 2>&1 && \
	$(MAKE) --no-print-directory -C $(1) -f V$(3).mk $(if $(filter cel_tb_top,$(3)),-f $(abspath $(TB_CXX_MK))) \
		-j $(TB_JOBS) $(TB_CXX_OPT) >> $(5) 2>&1
endef

.PHONY: tb-build tb-small-build tb-build-all $(TB_TARGETS) $(TB_SMALL_TARGETS) tb-read-throughput \
	$(TB_REGS_TARGETS) $(TB_FULL_TARGETS)

tb-build: $(TB_BIN)

tb-small-build: $(TB_SMALL_BIN)

# both benches
tb-build-all: $(TB_BIN) $(TB_SMALL_BIN)

# bench binary: $(1) bench folder, $(2) file list
define TB_COMPILE
	@mkdir -p $(1) $(dir $(or $(TB_LOCK),$(1)/build.lock))
	flock $(or $(TB_LOCK),$(1)/build.lock) sh -c '$(call TB_VERILATE,$(1)/obj,$(2),cel_tb_top,Vcel_tb_top,$(1)/build.log)' \
		|| { tail -40 $(1)/build.log; exit 1; }
endef

$(TB_BIN): $(TB_RTL_LIST) $(TB_RTL) $(TB_VSOURCES) $(TB_INCLUDES) $(TB_HIER) dv/tb/cel_tb_cov.vlt \
	dv/tb/cel_tb_main.cpp $(TB_CXX_MK)
	$(call TB_COMPILE,$(TB_DIR),$(TB_RTL_LIST))

$(TB_SMALL_BIN): $(TB_SMALL_RTL_LIST) $(TB_RTL) $(TB_VSOURCES) $(TB_INCLUDES) $(TB_HIER) dv/tb/cel_tb_cov.vlt \
	dv/tb/cel_tb_main.cpp $(TB_CXX_MK)
	$(call TB_COMPILE,$(TB_SMALL_DIR),$(TB_SMALL_RTL_LIST))

# coverage data of one run: $(1) bench folder, $(2) target name
TB_COV_FILE = +verilator+coverage+file+$(1)/$(2).cov.dat

# one test run: $(1) bench folder, $(2) target name, $(3) test name, $(4) set for the full length
TB_RUN_IN = $(1)/obj/Vcel_tb_top +TEST=$(3) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) \
	+SEED=$(TB_SEED) +ENC_LOG=$(1)/$(2).enc.log +NAND_LOG=$(1)/$(2).nand.log \
	+JOB_LOG=$(1)/$(2).job.log $(call TB_COV_FILE,$(1),$(2)) \
	$(if $(4),,$(TB_SHORT_$(3)) $(if $(filter tb-small-%,$(2)),$(TB_SMALL_SHORT_$(3)))) \
	> $(1)/$(2).log 2>&1; status=$$?; cat $(1)/$(2).log; exit $$status

# read tests check the codewords they programmed, then every read job against the read-path model
TB_READ_MODEL_IN = $(PYTHON) dv/model/read_model.py --nand $(1)/$(2).nand.log \
	--read $(1)/$(2).job.log

TB_RUN = $(call TB_RUN_IN,$(TB_DIR),tb-$*,$*)
TB_READ_MODEL = $(call TB_READ_MODEL_IN,$(TB_DIR),tb-$*)

# write tests also check every logged codeword against the codec model and H
$(TB_WRITE_TARGETS): tb-%: $(TB_BIN)
	$(TB_RUN)
	$(PYTHON) dv/model/check_encoded.py $(TB_DIR)/tb-$*.enc.log

$(TB_MODEL_TARGETS): tb-%: $(TB_BIN)
	$(TB_RUN)

$(TB_READ_TARGETS): tb-%: $(TB_BIN)
	$(TB_RUN)
	$(PYTHON) dv/model/check_encoded.py $(TB_DIR)/tb-$*.enc.log
	$(TB_READ_MODEL)

$(TB_SMALL_WRITE_TARGETS): tb-small-%: $(TB_SMALL_BIN)
	$(call TB_RUN_IN,$(TB_SMALL_DIR),tb-small-$*,$*)
	$(PYTHON) dv/model/check_encoded.py $(TB_SMALL_DIR)/tb-small-$*.enc.log

$(TB_SMALL_READ_TARGETS): tb-small-%: $(TB_SMALL_BIN)
	$(call TB_RUN_IN,$(TB_SMALL_DIR),tb-small-$*,$*)
	$(PYTHON) dv/model/check_encoded.py $(TB_SMALL_DIR)/tb-small-$*.enc.log
	$(call TB_READ_MODEL_IN,$(TB_SMALL_DIR),tb-small-$*)

tb-regs: $(TB_BIN)
	$(call TB_RUN_IN,$(TB_DIR),tb-regs,regs)

tb-small-regs: $(TB_SMALL_BIN)
	$(call TB_RUN_IN,$(TB_SMALL_DIR),tb-small-regs,regs)

# full-length runs, kept out of make test
$(TB_FULL_WRITE_TARGETS): tb-%-full: $(TB_BIN)
	$(call TB_RUN_IN,$(TB_DIR),tb-$*-full,$*,full)
	$(PYTHON) dv/model/check_encoded.py $(TB_DIR)/tb-$*-full.enc.log

$(TB_FULL_READ_TARGETS): tb-%-full: $(TB_BIN)
	$(call TB_RUN_IN,$(TB_DIR),tb-$*-full,$*,full)
	$(PYTHON) dv/model/check_encoded.py $(TB_DIR)/tb-$*-full.enc.log
	$(call TB_READ_MODEL_IN,$(TB_DIR),tb-$*-full)

$(TB_SMALL_FULL_WRITE_TARGETS): tb-small-%-full: $(TB_SMALL_BIN)
	$(call TB_RUN_IN,$(TB_SMALL_DIR),tb-small-$*-full,$*,full)
	$(PYTHON) dv/model/check_encoded.py $(TB_SMALL_DIR)/tb-small-$*-full.enc.log

$(TB_SMALL_FULL_READ_TARGETS): tb-small-%-full: $(TB_SMALL_BIN)
	$(call TB_RUN_IN,$(TB_SMALL_DIR),tb-small-$*-full,$*,full)
	$(PYTHON) dv/model/check_encoded.py $(TB_SMALL_DIR)/tb-small-$*-full.enc.log
	$(call TB_READ_MODEL_IN,$(TB_SMALL_DIR),tb-small-$*-full)

# long run, kept out of make test
tb-read-throughput: tb-%: $(TB_BIN)
	$(TB_RUN)
	$(TB_READ_MODEL) --rate

# read-level tracker and error log at the top level, both builds
TB_TRK_TESTS := rl-tracker rl-tracker-ladder err-log log-stats
TB_TRK_TARGETS := $(addprefix tb-,$(TB_TRK_TESTS)) $(addprefix tb-small-,$(TB_TRK_TESTS))
TB_TESTS += $(TB_TRK_TARGETS)
.PHONY: $(TB_TRK_TARGETS)

# the tracker runs with the model's reset word and its enable bit set
TB_TRK_WORD = $(shell $(PYTHON) -c "import sys; sys.path.insert(0, 'dv/model'); \
	import rl_tracker as t; print('%x' % (t.TRACKER_RESET | t.TRACKER_ENABLE))")

# $(1) bench folder, $(2) target name, $(3) test name, $(4) more plusargs
TB_TRK_RUN_IN = $(1)/obj/Vcel_tb_top +TEST=$(3) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) \
	+SEED=$(TB_SEED) +ENC_LOG=$(1)/$(2).enc.log +NAND_LOG=$(1)/$(2).nand.log \
	+JOB_LOG=$(1)/$(2).job.log +TRK_LOG=$(1)/$(2).trk.log $(call TB_COV_FILE,$(1),$(2)) \
	+TRACKER=$(TB_TRK_WORD) $(4) > $(1)/$(2).log 2>&1; status=$$?; cat $(1)/$(2).log; exit $$status

# make test reads the first TB_TRK_SHORT_READS pages of the first TB_TRK_SHORT_DIES dies of each
# level (plusarg +TRK_DIES), and the -full targets all 48 pages of all eight dies; both need more
# cycles than the bench's default limit. The first 16 reads of every die are not counted, so one
# die of 32 pages gives the 64 counted reads in fewer reads than more dies with fewer pages.
TB_TRK_SHORT_READS := 32
TB_TRK_SHORT_DIES := 1

# make test gives the two short runs 25 minutes of wall-clock time instead of 40. On seed 1 the
# large build's short run takes 460,915 cycles and the small build's 869,905. At 380 and 1,200
# cycles per second, rates measured on a shared machine, each cycle limit ends a hung run within
# about 1,400 s and 920 s, before the wall-clock limit.
TB_TRK_SHORT_TARGETS := tb-rl-tracker tb-small-rl-tracker
TB_TRK_SHORT_LIMIT := 1500
TB_TRK_SHORT_CYCLES := 520000
TB_TRK_SMALL_SHORT_CYCLES := 1100000
TB_TRK_FULL_CYCLES := 20000000

# make test-full gives the two full runs 12,000 s of wall-clock time instead of 2,400. The large
# build's full run took 3,777,344 cycles in 7,495 s when last measured, and the small build's
# 10,582,435 cycles, whose time was not recorded. At the shared-machine rates above, 380 and 1,200
# cycles per second, they would take about 9,940 s and 8,820 s. A hung run reaches its cycle limit only
# long after this limit, which therefore ends it.
TB_TRK_FULL_TARGETS := tb-rl-tracker-full tb-small-rl-tracker-full
TB_TRK_FULL_LIMIT := 12000

# The offsets are checked against the model even when the bench fails, so that a run that misses
# the target still shows whether the tracker followed the model.
# $(1) bench folder, $(2) target name, $(3) Z, $(4) channels, $(5) pages per die, empty for all,
# $(6) cycle limit, $(7) dies per level, empty for all
define TB_TRK_TARGET_RUN
	$(PYTHON) dv/model/trk_pages.py --z $(3) --channels $(4) --seed $(TB_SEED) \
		$(if $(5),--reads $(5)) $(if $(7),--dies $(7)) --out $(1)/$(2).pages
	failed=0; \
	($(call TB_TRK_RUN_IN,$(1),$(2),rl-tracker,+PAGES=$(1)/$(2).pages $(if $(5),+SECTORS=$(5)) \
		$(if $(7),+TRK_DIES=$(7)) +MAX_CYCLES=$(6))) || failed=1; \
	$(PYTHON) dv/model/trk_check.py --self-test $(1) || failed=1; \
	$(PYTHON) dv/model/trk_check.py --pages $(1)/$(2).pages --nand $(1)/$(2).nand.log \
		--job $(1)/$(2).job.log --trk $(1)/$(2).trk.log || failed=1; \
	exit $$failed
endef

tb-rl-tracker: $(TB_BIN)
	$(call TB_TRK_TARGET_RUN,$(TB_DIR),tb-rl-tracker,256,4,$(TB_TRK_SHORT_READS),$(TB_TRK_SHORT_CYCLES),$(TB_TRK_SHORT_DIES))

tb-small-rl-tracker: $(TB_SMALL_BIN)
	$(call TB_TRK_TARGET_RUN,$(TB_SMALL_DIR),tb-small-rl-tracker,128,2,$(TB_TRK_SHORT_READS),$(TB_TRK_SMALL_SHORT_CYCLES),$(TB_TRK_SHORT_DIES))

# full-length runs, kept out of make test
.PHONY: tb-rl-tracker-full tb-small-rl-tracker-full
tb-rl-tracker-full: $(TB_BIN)
	$(call TB_TRK_TARGET_RUN,$(TB_DIR),tb-rl-tracker-full,256,4,,$(TB_TRK_FULL_CYCLES))

tb-small-rl-tracker-full: $(TB_SMALL_BIN)
	$(call TB_TRK_TARGET_RUN,$(TB_SMALL_DIR),tb-small-rl-tracker-full,128,2,,$(TB_TRK_FULL_CYCLES))

tb-rl-tracker-ladder: $(TB_BIN)
	$(call TB_TRK_RUN_IN,$(TB_DIR),tb-rl-tracker-ladder,rl-tracker-ladder)
	$(PYTHON) dv/model/check_encoded.py $(TB_DIR)/tb-rl-tracker-ladder.enc.log

tb-small-rl-tracker-ladder: $(TB_SMALL_BIN)
	$(call TB_TRK_RUN_IN,$(TB_SMALL_DIR),tb-small-rl-tracker-ladder,rl-tracker-ladder)
	$(PYTHON) dv/model/check_encoded.py $(TB_SMALL_DIR)/tb-small-rl-tracker-ladder.enc.log

tb-err-log tb-log-stats: tb-%: $(TB_BIN)
	$(call TB_TRK_RUN_IN,$(TB_DIR),tb-$*,$*)
	$(PYTHON) dv/model/check_encoded.py $(TB_DIR)/tb-$*.enc.log
	$(TB_READ_MODEL)

tb-small-err-log tb-small-log-stats: tb-small-%: $(TB_SMALL_BIN)
	$(call TB_TRK_RUN_IN,$(TB_SMALL_DIR),tb-small-$*,$*)
	$(PYTHON) dv/model/check_encoded.py $(TB_SMALL_DIR)/tb-small-$*.enc.log
	$(call TB_READ_MODEL_IN,$(TB_SMALL_DIR),tb-small-$*)

# memory faults placed by the hook in every RAM class, both builds. The read model knows no RAM
# fault, so the scoreboard checks every completion and check_encoded.py every codeword sent.
TB_ECC_TESTS := ram-ecc ram-ecc-sweep
TB_ECC_TARGETS := $(addprefix tb-,$(TB_ECC_TESTS)) $(addprefix tb-small-,$(TB_ECC_TESTS))
TB_TESTS += $(TB_ECC_TARGETS)
.PHONY: $(TB_ECC_TARGETS)

$(addprefix tb-,$(TB_ECC_TESTS)): tb-%: $(TB_BIN)
	$(TB_RUN)
	$(PYTHON) dv/model/check_encoded.py $(TB_DIR)/tb-$*.enc.log

$(addprefix tb-small-,$(TB_ECC_TESTS)): tb-small-%: $(TB_SMALL_BIN)
	$(call TB_RUN_IN,$(TB_SMALL_DIR),tb-small-$*,$*)
	$(PYTHON) dv/model/check_encoded.py $(TB_SMALL_DIR)/tb-small-$*.enc.log

$(TB_SMALL_FULL_ECC_TARGETS): tb-small-%-full: $(TB_SMALL_BIN)
	$(call TB_RUN_IN,$(TB_SMALL_DIR),tb-small-$*-full,$*,full)
	$(PYTHON) dv/model/check_encoded.py $(TB_SMALL_DIR)/tb-small-$*-full.enc.log

# error-log attribution with every job slot held, both builds. The corrected flips change no
# outcome, but the read model is not run, because it knows no RAM fault.
TB_ATTR_TARGETS := tb-err-attribution tb-small-err-attribution
TB_TESTS += $(TB_ATTR_TARGETS)
.PHONY: $(TB_ATTR_TARGETS)

tb-err-attribution: $(TB_BIN)
	$(call TB_RUN_IN,$(TB_DIR),tb-err-attribution,err-attribution)
	$(PYTHON) dv/model/check_encoded.py $(TB_DIR)/tb-err-attribution.enc.log

tb-small-err-attribution: $(TB_SMALL_BIN)
	$(call TB_RUN_IN,$(TB_SMALL_DIR),tb-small-err-attribution,err-attribution)
	$(PYTHON) dv/model/check_encoded.py $(TB_SMALL_DIR)/tb-small-err-attribution.enc.log
# error-log attribution of tier-1 and tier-2 memory faults on ladder reads that are aborted or time
# out, both builds; the faults change outcomes, so the read model is not run
TB_LADDER_ATTR_TARGETS := tb-ladder-attribution tb-small-ladder-attribution
TB_TESTS += $(TB_LADDER_ATTR_TARGETS)
.PHONY: $(TB_LADDER_ATTR_TARGETS)

tb-ladder-attribution: $(TB_BIN)
	$(call TB_RUN_IN,$(TB_DIR),tb-ladder-attribution,ladder-attribution)
	$(PYTHON) dv/model/check_encoded.py $(TB_DIR)/tb-ladder-attribution.enc.log

tb-small-ladder-attribution: $(TB_SMALL_BIN)
	$(call TB_RUN_IN,$(TB_SMALL_DIR),tb-small-ladder-attribution,ladder-attribution)
	$(PYTHON) dv/model/check_encoded.py $(TB_SMALL_DIR)/tb-small-ladder-attribution.enc.log

# the tracker frozen and its offset written by firmware with reads of the die in flight, both
# builds; the scoreboard checks every read and the test every offset against the interface chapter
TB_FREEZE_TARGETS := tb-trk-freeze tb-small-trk-freeze
TB_TESTS += $(TB_FREEZE_TARGETS)
.PHONY: $(TB_FREEZE_TARGETS)

tb-trk-freeze: $(TB_BIN)
	$(call TB_TRK_RUN_IN,$(TB_DIR),tb-trk-freeze,trk-freeze)
	$(PYTHON) dv/model/check_encoded.py $(TB_DIR)/tb-trk-freeze.enc.log

tb-small-trk-freeze: $(TB_SMALL_BIN)
	$(call TB_TRK_RUN_IN,$(TB_SMALL_DIR),tb-small-trk-freeze,trk-freeze)
	$(PYTHON) dv/model/check_encoded.py $(TB_SMALL_DIR)/tb-small-trk-freeze.enc.log
