# Celestite-LDPC

Celestite-LDPC is a QC-LDPC codec and read-recovery subsystem for enterprise NAND SSD
controllers, written in SystemVerilog. One instance serves four ONFI channels (large build) or two
(small build). Write jobs are scrambled, protected by a CRC-32C and encoded at one block column
per cycle. Read jobs are prechecked, decoded by Relaxed Half-Stochastic hard-decision engines and
re-checked by an independent syndrome and CRC check, so every sector leaves the block either
correct or flagged.

```
            APB4                                   AXI4 manager (descriptors, payload, data, completions)
             |                                              |
        +----------+   +----------------+   +-------------------------------+
        | cel_regs |---| cel_code_table |   |          cel_axi_mgr          |
        +----------+   +----------------+   +-------------------------------+
             |  cel_rl_tracker (offset per die)
             |           | broadcast to every reader's own copy   |   |
        +-------------+  |                                        |   |
        | cel_job_mgr |--+--- write jobs ---> cel_encoder --------+   |
        +-------------+  |                       | codewords          |
             | read jobs |                       v                    |
        +------------------+   requests   +---------------+           |
        | cel_recovery_seq |------------->| cel_chan_port |x4 <--> channel sequencers
        +------------------+              +---------------+
             |    planes -> cel_frame_buf -> cel_precheck
             |                    |   \
             |                    |    cel_fb_soft -> cel_t2_engine --+
             |                    |                                   v
             |              cel_t1_engine x4 --------------> cel_out_check ---+
             |                                                  |
             +--------- results -------------> cel_err_log (events, histograms, hints)
```

## Features

- Large build: Z = 256, four channels, four tier-1 engines, 256-bit AXI. Small build: Z = 128,
  two channels, one tier-1 engine, 128-bit AXI, two frames per 4 KiB sector.
- Eight resident QC codes with 8 to 16 block rows, up to 160 block columns and 704 circulants,
  shortened to the payload, broadcast into every reader's own copy when enabled.
- Host and GC submission rings, one completion ring, per-job timeouts, abort by tag or channel
  mask, flush, exactly-once completion.
- Encoder: scrambling, CRC-32C, dual-diagonal back-substitution, store-and-forward channel
  buffers.
- Read path at the top level: per-channel request ids and credits, frame buffer in SRAM macros
  with SECDED, precheck (erased page, zero-syndrome bypass), tier-1 RHS decode, output checker
  with an independent H·x̂ re-check, descrambling and CRC-32C, data and metadata writes. The
  checker also writes a frame's 4-bit LLRs to `soft_addr` in the layout of the interface chapter.
- SRAM ECC through shared wrappers (`cel_sram_secded_1rw`, `cel_sram_secded_1r1w`,
  `cel_sram_parity_1r1w`): SECDED on the frame buffer, the code table's entries, the code copies
  of the encoder, precheck, checker, tier 2 and tier-1 engines, the encoder's output buffers, the job
  manager's and the sequencer's tables, every FIFO held in RAM and tier 2's memories, and parity
  on the tier-1 edge and frame memories. Each memory has one specified outcome for a corrected
  and for an uncorrectable word (units chapter), and every event reaches the error log and
  `IRQ_STATUS`. A bad code copy fails the frames that read it until its code is broadcast again.
  The frame-buffer banks register their requests before the macros, one address copy per row of
  tiles.
- Recovery ladder in the sequencer: hard retries at the latched base plus `RETRY_TABLE`, one soft
  read folded through the die's `LLR_TABLE`, tier 2 in normal and relaxed mode, and the frame's
  4-bit LLRs written to `soft_addr` when every rung has failed. A syndrome-weight skip sends a
  first read to tier 2. Frames past rung 0 hold one of 8 (large) or 2 (small) recovery slots,
  granted in order within the `LADDER` in-flight limit and per-channel share. Retry and tier-2
  work is decoded ahead of first reads, and host ahead of GC under the GC guard, counted in
  tier-1 passes. `HARD_SHARE` caps the hard-read slots that one channel may hold.
- Tier-2 engine in `cel_top`: layered normalized min-sum, two circulants per cycle, relaxed mode
  with β = 2^−m and sign-symmetric rounding, one copy of every memory with an edge FIFO from
  pass 1 to pass 2, an APP bypass for columns shared by consecutive layers, SECDED on its APP,
  message, edge FIFO, hard-decision, row-list and replay-queue memories.
- Read-level tracker: one offset per die, moved by up to seven steps at once from the ones-count
  and corrected-bit disparity of the page type read at an odd number of levels, taking the offset
  of a retry rung that succeeds unless firmware wrote or froze it since the job began, readable,
  writable and frozen by firmware.
- Error log of 32 events over APB with a drop count, each event with its memory, job tag, channel,
  die, page, rung and tier, corrected-bit histograms per tier, sector counts per rung, refresh
  hints with a per-die count, and the bad codes of every code copy in `COPY_BAD0` and `COPY_BAD1`.
  A freed job slot is held out of allocation until every event of its job has left the log's
  merge, so each event names the job that raised it.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file, file lists `cel_large.f` and `cel_small.f`, tier-2 list `rtl/t2/cel_t2.f` |
| `dv/` | top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), Python models (`dv/model`), test codes (`dv/tests/cases`), mutant table and waivers (`dv/mutants`) |
| `doc/` | specification: interface, codec, tier-1 engine, tier-2 engine, units, design review, test plan, synthesis |
| `sw/` | register header `cel_regs.h` |
| `syn/` | synthesis and timing set-up for the OpenROAD flow on ASAP7 |

## Running

The test command, which CI runs through `.ci/run`:

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on both builds and on the tier-2 file list), `elab`
(Yosys: no latch, loop, undriven or multiply driven net; the tier-1 engine is elaborated once on
its own and `cel_top` with its engines as black boxes), `test` (every model test, every unit
test of both builds except `test-t1-large`, and the small build's top-level bench with its tests,
each with a 40-minute wall-clock limit, longest first from `dv/test_durations.txt`), `formal`
(the proofs of `PROVE_TARGETS` in `dv/formal/*.mk`, under five minutes together; `make
formal-all` adds the longer ones) and `mutants` (the 30 rows of `dv/mutants/ci_rows.txt`, each on a copy of the
tree, rows on the longest tests first, and `make mutants-all` every row of `dv/mutants/mutants.tsv`; a row whose test is listed in `dv/known_failures.txt` is reported as not run, because a test that fails unmutated cannot kill it, and so is a row listed in `dv/mutants/pending.txt` with its reason). Tools: Verilator 5, slang, Yosys with `read_slang`,
Python 3 with NumPy and galois. `.ci/run` installs, only where missing, ccache, make, g++ and
util-linux (apt) and NumPy and galois (pip); it fails when Verilator, slang or Yosys is missing.
It makes `lint`, `elab` and `formal` in one make call on all `JOBS`, because their targets are
independent single-thread runs, and then `test` and `mutants` together as `make test-mutants`,
whose runner starts a mutant row once its test has finished and no test is ready, so the rows
fill the cores that the last tests leave idle.

The large build's top-level bench, its tests and `test-t1-large` (which takes the engine's
objects from the compile cache that this bench fills) run in `make test-large`, outside `make ci`,
because that bench alone takes about 1,000 CPU seconds to build (669 s in `make test-all` at `JOBS=3`) and its tests about 7,400 more; `make test-all` runs both
selections. Each top-level bench is built once per run, before its own tests and while the model
and unit tests run, and the two benches of `make test-all` build side by side, each under a lock
of its own folder. The register cases through `cel_top` run on it as `tb-regs` and `tb-small-regs`. Every
mutant row builds only the unit bench its test names, through the compile cache that `test` has
filled, so it compiles only the C++ files that its changed line alters. `dv/run_tests.py` writes
the wall time of every target of a run to `durations.txt` in its log folder, and
`dv/test_durations.txt` holds that file from a two-core `.ci/run`, with the targets it did not run taken from earlier runs.

Seven of the longest top-level tests run in `make test` and `make test-large` with fewer pages on seed `TB_SEED` (1). Their
full-length runs have their own targets and are kept out of `make ci` for their run time. The
section Short runs of `doc/test_plan.rst` gives each short run and what it still finds.

| in `make ci` | full length, outside `make ci` |
| --- | --- |
| `tb-write-all`, `tb-small-write-all` | `tb-write-all-full`, `tb-small-write-all-full` |
| `tb-read-all`, `tb-small-read-all` | `tb-read-all-full`, `tb-small-read-all-full` |
| `tb-read-reset`, `tb-small-read-reset` | `tb-read-reset-full`, `tb-small-read-reset-full` |
| `tb-read-abort`, `tb-small-read-abort` | `tb-read-abort-full`, `tb-small-read-abort-full` |
| `tb-read-codes`, `tb-small-read-codes` | `tb-read-codes-full`, `tb-small-read-codes-full` |
| `tb-gc-guard` | `tb-gc-guard-full` |
| `tb-rl-tracker`, `tb-small-rl-tracker` | `tb-rl-tracker-full`, `tb-small-rl-tracker-full` |

Other targets kept out of `make ci` because of their run time: `make test-large`,
`make test-all`, `make mutant-proof-31`, `make t2-target`,
`make tb-read-throughput`, `make synth`, `make -C syn synth-top`, `synth-t1` and `synth-t2`.

`make synth` synthesizes both builds unit by unit and times each engine with its unit netlists
linked and each top against the engines' timing models. `make pnr` lays the block out unit by
unit, because it is far past 40,000 cells: the 34 units of `cel_top` and of both engines, with the
frame buffer's bank beside the frame buffer. The 16 units under 40,000 cells in the large build are
laid out at its size and the other 18 at the small build's, from the one configuration and
constraint file in `syn/` (the synthesis chapter, Unit layouts). Both run outside CI and need
`FLOW_HOME`.

Coverage is collected by a separate build of the top-level benches: `make BUILD=<folder>
TB_COVERAGE=1 test test-large coverage` builds them with covergroups and line and branch
coverage, runs the tests and writes the report of every bin and every RTL file, and `make
coverage-unit` does the same for the unit benches.

Unit benches whose run is short against their C++ compile (`unit-lib-*`, `unit-job-*`,
`unit-axi-*`, `unit-regs-*`, `unit-code-table-*`, `test-oc-*`, `unit-log-large` and
`test-seq-large`) are compiled at -O0, the other
unit benches at -O1. At -O0 the fast and slow files of a bench take the same flags, so they load
one precompiled header (`dv/unit/sim_cxx.mk`) instead of two. The top-level benches compile their evaluation code at -O1 and the rest at
-O0, because -O0 simulated the read path five times slower. Their generated files are split at
40,000 statements instead of the 5,000 of the unit benches, because every file loads a
precompiled header of 95 to 130 MB.

The tier-1 engine is verilated as a hierarchical block in both top-level benches
(`dv/tb/cel_tb_hier.vlt`), so its C++ is generated and compiled once per build instead of once per
engine instance, and the tier-1 unit bench is built from the same sources after its top-level
bench and takes the engine's objects from the compile cache. The RAM fault hook keeps its registry
in C (`dv/tb/cel_tb_ram_fault.cpp`), so that hooks inside the engine block and the bench share it.

Measured time of `.ci/run` on two cores (`taskset -c 6,7`, `JOBS=2`, `CI=true`, empty HOME, cold
compile cache, clean clone of the release before this one, with a unit layout and top-level bench
builds running on the other cores): 3,278 s in all, of which 333 s for lint, elab and the proofs
and 2,944 s for the tests and the 30 mutant rows. This is within the hour that the two-core run
must fit, by 322 s. This release's `.ci/run` was not timed on two cores. It ran with `JOBS=3`
(`CI=true`, empty HOME, cold compile cache, clean clone) beside synthesis, three layouts and the
full-length tests on the 8-core machine and took 2,787 s (354 s for lint, elab and the proofs, and
2,433 s for the tests and the mutant rows): 96 tests passed and 1 failed,
`tb-small-ladder-attribution` (a known issue), and all 30 mutant rows were killed.

## Measured results

Each figure was measured by the make target named beside it, in simulation unless stated.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| tier-1 cycles per codeword, 200 hard-read codewords at raw BER 1e-3, 9-row code, one engine back to back | at most 600 | 523.1 | `make test-t1-large` |
| tier-1 cycles per pass, 9-row code (E = 440) | ceil(E/8) = 55 | 69 (known issue below) | `make test-t1-large` |
| tier-1 model, same conditions, with the chosen k = 4, β = 1/2, α = 3/4 | at most 600 | 516.5 | `make t1-explore` |
| tier 2 with two soft reads against floating-point sum-product at FER 1e-2, 2,000 frames per point, 9-row code, upper-page TLC reads, bit-exact model | within 0.25 dB | 0.079 dB (13.939 dB against 14.019 dB) | `make t2-target` |
| the same, 150 frames per point | within 0.25 dB | 0.098 dB | `make test-t2-target-short` |
| tier-2 cycles per iteration, 9-row code | 220 (two circulants per cycle) | 297 in both builds | `make test-t2-large`, `make test-t2-small` |
| encoder cycles per codeword, 131 payload columns, unit level | one column per cycle | 131.0 | `make test-enc-large` |
| encoder cycles per codeword at the top level, 131 + 9 columns | one column per cycle | 139.5 | `make tb-enc-throughput` |
| read-level tracker model on the NAND channel model: counted reads within one step of the best level, 2,048 reads of one channel at 60, 120, 180 and 240 mV, all three page types, the first 16 reads of each die not counted | 95% | 98.8% (1,517 of 1,536; 99.7%, 100.0%, 99.5% and 95.8% by retention level) | `make rl-tracker-drift` |
| read-level tracker at the top level, RTL tracker on the NAND model, small build, seed 1: counted reads within one step of the best level (fewest raw bit errors over the model's sweep of every offset), 1,536 drifted reads on every die of two channels at 60, 120, 180 and 240 mV, all three page types, the first 16 reads of each die not counted | 95% | 97.9% (1,002 of 1,024; 100.0% at 60 mV, 100.0% at 120 mV, 97.7% at 180 mV, 93.8% at 240 mV) in 10,587,248 cycles (3,910 s), with every rung-0 offset of the 1,536 reads as the tracker model predicts (`trk_check.py`, 76 adopted retry offsets checked), on this release's RTL | `make tb-small-rl-tracker-full` |
| read-level tracker at the top level, RTL tracker on the NAND model, large build, seed 1: counted reads within one step of the best level, 1,536 drifted reads on every die of four channels at 60, 120, 180 and 240 mV, all three page types, the first 16 reads of each die not counted | 95% | 98.9% (1,013 of 1,024; 252 of 256 at 180 mV and at 240 mV) in 3,838,574 cycles (7,182 s), with every rung-0 offset of the 1,536 reads as the tracker model predicts (`trk_check.py`, 38 adopted retry offsets checked), on this release's RTL | `make tb-rl-tracker-full` |
| corrected user data per second at 425 MHz, tR = 50 µs, four channels, bound tier-1 check network | 8.9 GB/s | 9.06 GB/s (299 sectors in 57,434 cycles at a raw BER of 9.68e-4, every one of 800 jobs `OK`; the read model gives 9.41 GB/s over 359 sectors in 66,423 cycles at 9.73e-4), on this release's RTL | `make tb-read-throughput` |
| span of 96 decoded reads on the weight-5 code alternating between two code slots against the same reads on one slot, noiseless dies with one planted error per 500 bits | no reload stall (the test's bound: at most n·E/(8·NUM_T1) = 2,064 cycles more) | 22,472 against 22,472 cycles, bound 24,536, on this release's RTL | `make tb-read-codes` |
| silent corruptions | zero | zero in every test that ran on this release's RTL, among them 192 jobs of `tb-small-ram-ecc-sweep-full` with 37 single and 34 double faults placed (191 `OK`, one `ECC_ERROR`), 64 jobs of its short run in `make test` (12 single and 10 double faults, all `OK`) and 384 jobs of `tb-ram-ecc-sweep` with 25 single and 36 double faults placed (all `OK`). One `OK` read of `tb-ram-ecc-sweep` carries the miscorrection flag, which the bench allows once a fault has been placed, and its data were checked exact; neither sweep of the small build raised the flag | `make test`, `make test-large`, `make test-full` |
| deliberate test bugs caught | every row of the mutant table | of 206 rows: 188 killed, 9 proved equivalent (31, 49, 65, 76, 95, 110, 111, 124 and 125, `dv/mutants/equivalent.txt`), 2 waived (116 and 122, `dv/mutants/waivers.txt`) and 7 surviving (106, 109, 134, 142, 172, 186 and 187, known issue). Rows 5, 7, 17 and 134, whose lines moved, ran on this release's RTL (the first three killed, 134 surviving and proved equivalent again on the small build), the 30 rows of `make mutants` in its `.ci/run`, and the other rows on earlier RTL; the whole table has not run on this release's RTL | `make mutants`, `make mutants-all`, `make mutant-proofs` |
| tier-1 frame memory, small build, alone, slow corner before placement | 0 ps or more at 2,353 ps | +622.5 ps, 50,480 instances, 96 `fakeregfile_32x46` | `make -C syn synth-t1 T1_UNIT=cel_t1_frame_mem` |
| tier-1 edge memory, small build, alone, slow corner before placement | 0 ps or more at 2,353 ps | +1,274.9 ps | `make -C syn synth-t1 T1_UNIT=cel_t1_edge_mem` |
| `cel_top` with empty engines, large build, slow corner before placement, ABC's speed script, reset paths timed with a 300 ps allowance for the reset tree | 0 ps or more at 2,353 ps | +199.9 ps (recovery wait queue into the sequencer's drop registers); paths from `i_rst_n` +455.2 ps; hold +1.7 ps with ideal clocks; 1,614,987 instances | `make -C syn synth-top-alone TOP_BUILD=large` |
| `cel_top` with empty engines, small build, as above | 0 ps or more at 2,353 ps | +347.5 ps (sequencer event register into its hold table); paths from `i_rst_n` +437.1 ps; hold −1.6 ps at a frame-buffer macro's write data with ideal clocks; 699,964 instances | `make -C syn synth-top-alone TOP_BUILD=small` |
| tier-2 engine, small build, slow corner before placement | 0 ps or more at 2,353 ps | +896.2 ps (broadcast input into a row-list address register); 565,519 instances, 84,193 flip-flops, 414 `fakeregfile_128x64` | `make -C syn synth-t2 T2_BUILD=small` |
| tier-1 code copy, small build, alone, slow corner before placement | 0 ps or more at 2,353 ps | +183.4 ps, hold +19.1 ps | `make -C syn synth-t1 T1_UNIT=cel_t1_code_copy T1_BUILD=small` |
| unit layout of `cel_code_table`, large build, slow (WC) and fast (BC) corners | no negative slack, every net routed, no router DRC violation | setup +114.1 ps (WC) and +822.6 ps (BC), hold +19.0 ps (BC) and +23.0 ps (WC); 0 DRC violations, 0 unrouted, 0 unextracted and 0 open nets; 5,569 instances and 4 macros at 65.5% utilization. The routed netlist passes `unit-code-table-large` and leaves reset from X with its 7 control outputs known | `make pnr PNR_UNIT=cel_code_table`, `make gls-code-table GLS_NETLIST=6_final.v` |
| unit layout of `cel_chan_port`, large build, slow (WC) and fast (BC) corners | no negative slack, every net routed, no router DRC violation | setup +289.1 ps (WC) and +781.4 ps (BC), hold +50.3 ps (BC) and +53.1 ps (WC); 0 DRC violations, 0 unrouted, 0 unextracted and 0 open nets; 28,786 instances at 52.2% utilization, 8,568 s of layout. The worst setup path runs from the plane packer into the output queue. Laid out from the RTL before the write TLAST was qualified with TVALID and before the layout settings of this release, and not run again since, so its routed netlist fails `make gls-chan-port` (known issue) | `make pnr PNR_UNIT=cel_chan_port`, `make gls-chan-port GLS_NETLIST=6_final.v` |
| unit layout of `cel_regs`, large build, slow (WC) and fast (BC) corners | no negative slack, every net routed, no router DRC violation | setup +595.7 ps (WC) and +803.6 ps (BC), hold +44.5 ps (BC) and +40.9 ps (WC); 0 DRC violations, 0 unrouted, 0 unextracted and 0 open nets; 12,465 instances at 34.3% utilization. The routed netlist passes `unit-regs-large` and leaves reset from X with its 8 control outputs known. Laid out before the layout settings of this release, and not run again since | `make pnr PNR_UNIT=cel_regs`, `make gls-regs GLS_NETLIST=6_final.v` |
| unit layout of `cel_axi_mgr`, large build, slow (WC) and fast (BC) corners | no negative slack, every net routed, no router DRC violation | setup +563.9 ps (WC) and +769.5 ps (BC), hold +49.0 ps (BC) and +45.6 ps (WC); 0 DRC violations, 0 unrouted, 0 unextracted and 0 open nets; 8,575 instances at 37.1% utilization, 5,016 s of layout and sign-off beside other runs. The routed netlist passes the bench of `unit-axi-large` and leaves reset from X with its 15 control outputs known | `make pnr PNR_UNIT=cel_axi_mgr`, `make gls-axi GLS_NETLIST=6_final.v` |
| unit layout of `cel_fb_bank`, large build, slow (WC) and fast (BC) corners | no negative slack, every net routed, no router DRC violation | setup +75.5 ps (WC) and +546.3 ps (BC), hold +0.1 ps (BC) and +52.8 ps (WC); 0 DRC violations, 0 unrouted, 0 unextracted and 0 open nets; 13,660 instances and 35 macros at 57.0% utilization, 13,565 s of layout and sign-off beside other runs, 3 h 21 min of it in detailed routing on one thread | `make pnr PNR_UNIT=cel_fb_bank` |
| unit layouts of tier-1 units at the small build's size, slow (WC) and fast (BC) corners (since moved to the large build in `syn/pnr.mk`, known issue) | no negative slack, every net routed, no router DRC violation | `cel_t1_word_pipe` setup +581.9 ps (WC), hold +26.1 ps (BC); `cel_t1_sched` +523.1 ps, +30.4 ps; `cel_t1_frame_ctrl` +17.6 ps, +50.0 ps; `cel_t1_unload` +816.8 ps, +35.2 ps; each with 0 DRC violations and 0 unrouted, unextracted and open nets, and positive setup BC and hold WC (synthesis chapter, Unit layouts) | `make pnr PNR_UNIT=<unit>` |
| tier-1 front, back and check network, small build, each alone, slow corner before placement | 0 ps or more at 2,353 ps | +582.2 ps (635,655 instances), +522.0 ps (126,486) and +635.0 ps (119,535) | `make -C syn synth-t1 T1_UNIT=<unit> T1_BUILD=small` |
| tier-1 variable-node stage, small build, alone, slow corner before placement | 0 ps or more at 2,353 ps | −452.5 ps, every failing endpoint on the port-to-port path to `o_edge_wdata` under the two 30 % port budgets; +200.1 ps inside the unit; 701,744 instances | `make -C syn synth-t1 T1_UNIT=cel_t1_vn T1_BUILD=small` |
| `tb-small-read-weak-die` on seeds 1 to 5: host reads beside the weak die against twice their latency alone plus 2,000 cycles | within the bound | every seed passes; worst margin 3,403 cycles (seed 4: 35,285 against 38,688) | `make tb-small-read-weak-die TB_SEED=<n>` |
| short top-level tracker run, large build, 32 pages of die 0 of each level, seed 1 | 95% within one step, every rung-0 offset as the model predicts | 64 of 64 counted reads (100.0%) in 461,657 cycles; all 128 rung-0 offsets as the tracker model predicts and 3 adoptions checked | `make tb-rl-tracker` |
| soft rung of the tracker run's drifted upper pages on the models, 48 sectors per retention level | none | 180 mV: sum-product with exact LLRs 96 of 96 frames (small) and 48 of 48 (large); tier 2 with the bench's table 31 of 96 and 7 of 48 from a base one step below the best offset, 94 of 96 and 48 of 48 at it; with a table built for the drift 96 of 96 and 48 of 48. 240 mV: 0 in every case (raw BER 1.57e-2) | `make soft-trace` |
| formal proofs: SECDED at every width, CRC-32C word update, recovery and hard-read slot allocators, channel credits, the job table's done bit | proved | 19 of 19 pass (k-induction or ABC PDR, unbounded), 2 min 7 s on 8 cores | `make formal` |
| longer proofs: SECDED words of 168 to 256 bits, the parity wrapper at 256 bits, the ECC FIFO head at 8 bits | proved | pass on their own runs (72 to 331 s each; the FIFO bounded at depth 8) | `make formal-all` |
| functional and code coverage, small build, 28 top-level runs | every bin hit or waived; 90% of lines and branches | 247 of 350 bins hit, 22 waived, 103 gaps; lines 94.8%, branches 96.2%; taken from a bench built before its own main was added (known issues) | `make BUILD=<folder> TB_COVERAGE=1 test coverage` |
| code coverage of the unit benches (all but tier 1, tier 2, the tracker and part of the sequencer) | 90% of lines and branches | 94.8% and 96.3% (large), 95.6% and 97.6% (small) | `make coverage-unit` |

`doc/synthesis.rst` has every synthesis figure and how it was taken.

## Known issues

| item | reason |
| --- | --- |
| Mutant rows 116 and 122 are waived, and rows 106, 109, 134, 142, 172, 186 and 187 survive (`dv/mutants/pending.txt`, left out of `make mutants`) | 116 and 122 change only the tier-2 result latency of a stopped frame and extra message-memory reads whose data pass 1 ignores (`dv/mutants/waivers.txt`). 106 needs a memory fault case in the tier-1 unit bench. 109 writes one stale seed before the first start, which the next start overwrites, and 142 changes a reset value that the first word loaded replaces; neither has an equivalence proof. 134 is proved equivalent on the small build only (the large build's proof ran out of memory). 172 is reached only by the small build's soft-data dump, and its row names the large build's test. 186 and 187 change which form a RAM wrapper elaborates at one size; slang rejects 186 at the sizes where it matters, and 187 differs at the unit bench's size on addresses that an assertion forbids and the proof cannot assume |
| An error-log event that a unit raises for a job slot after the slot has been given to a new job carries the new job's tag, channel, die and page | a freed slot is held out of allocation for 99 to 196 cycles (69 to 136 in the small build) after its completion is posted, which covers every event in the merge, and an event of a posted slot that is not yet reallocated is logged with no tag. How late a unit can report after its job ends is not bounded by the specification, and no test raises an event that late. `tb-err-attribution` (every slot held, slots refilled at once, aborts in bursts) did not provoke the merge window on the RTL before the hold either, because a job's ending event reaches the log before its completion is taken; the window is provoked and checked in `unit-log-*` |
| The switch-cost check of `tb-read-codes` assumes the order in which frames reach the engines | a reload stall is counted after every other decoded frame, as when frames reach the engines near read order; the top level does not show which engine took a frame, so in the large build this is not checked. On seed 1 the check's margin is 1,790 cycles in the short run, 1,582 in the full run and 3,283 in the small build |
| `tb-small-read-weak-die` passes with 8.8% margin on its worst seed | seeds 1 to 5 pass; seed 4's host reads take up to 35,285 cycles beside the weak die against a bound of 38,688, with `HARD_SHARE` = 2 as the test sets it. Run on this release's RTL before the slot hold |
| `tb-err-log` places no double flip in tier 2's code copy | the read model does not model a bad code copy, which changes reads and iteration counts; tier 2's single report is checked by `test-t2-small` and `test-t2-large` and seen in `tb-small-ram-ecc` |
| Upper pages at 240 mV of retention end `UNCORRECTABLE` in both builds, and 13 of 128 small-build upper pages at 180 mV | at 240 mV the pages are beyond the code as read: one offset for all four levels of an upper page leaves 0.937 bit per cell in the soft read against a code rate of 0.934 (raw BER 1.57e-2), and sum-product with exact LLRs decodes 0 of 96 small-build and 0 of 48 large-build frames (`make soft-trace`). An offset per level would give 0.954 (hard) and 0.973 (soft); that needs a decision in the specification and the NAND model. At 180 mV the loss is the tests' fixed `LLR_TABLE`: with a table built for the drift, tier 2 decodes every frame |
| `tb-read-abort` checks aborted and timed-out reads against 4,000 cycles of its own | the bound is tighter than the one the interface chapter gives for reads on any rung (9,911 cycles, 6,012 in the small build), which `tb-read-ladder-abort` checks, so a read of `tb-read-abort` killed in a later rung can fail it within the chapter's bound |
| A channel that returns nothing holds its credits until a channel reset | its dropped reads end at once, but their entries stay in the port to absorb late planes |
| The read model's error predictions rest on readings the specification leaves open | a double frame-buffer fault on a page judged erased is taken to fail the read; after the rung-0 retry rule the model applies the same to later rungs; a refused soft-data write in a small-build sector is not tied to a frame by the log, so that sector may end `UNCORRECTABLE` or `BUS_ERROR`; a skipped first read followed by a hard read at its offset, where rung 1 would read elsewhere, is taken as the page read again past the tier-2 wait limit; tier-2 corrected counts follow the sign of the channel LLR, as the tier-2 model counts them; a soft read with a read error or a wrong length is checked only for `UNCORRECTABLE`; a frame whose write is skipped altogether is caught only by the data comparison; the rate check's two-sensing-time window and 0.9e-3 floor of the raw error rate are the model's reading of "sustained" and "at 1e-3" |
| The frame-buffer fault hook of the bench knows only the two macro tilings and the flop model in use, and finds the plane from the channel model's last plane start | another tiling makes `fb_fault_arm` fail at run time; a plane whose first 16 columns are not written before the next plane starts would be misattributed |
| Tier 2 takes 297 cycles per iteration against 220 | the even and odd lists of a row differ in length, so 237 pairs is the floor of this pairing; the rest is columns that lead one row and are shared with the row before (putting those last too would give about 275, by the scheduler's estimate) |
| `make synth` fails: the tier-1 engine misses 425 MHz in the small build, and the large build's tier-1 engine, tier-2 engine and top are not timed | the run was made on the RTL before the frame-buffer bank's registered outputs and the AXI and channel-port reset fixes (the engines do not contain those units). Every unit run of both builds and the small build's tier-2 engine (700,977 instances, +596.1 ps) were timed. The small build's tier-1 engine (1,876,678 instances with its units linked) has −114.1 ps at 32 endpoints: the path runs from `i_load_job` under the 30 % input budget through the frame control and a chain of 15 XOR gates that ABC's area script made of the frame memory's write parity, into a `fakeregfile_32x46` macro, and needs an RTL change (a registered load or a parity tree). Its timing run took 9.7 GB, and the large build's tier-1 engine (3,571,244 instances before repair) needs about twice that, which this 23 GB machine does not hold beside any other job; one attempt was stopped by hand to keep the memory for the layouts and another small-build attempt was killed by the kernel for memory. The small build's top was timed against both engine models (+347.5 ps). The large build's tier-2 engine and top were not timed, so no figure of the large build's whole design with its engines is known. With empty engines, every path of the top met 425 MHz in both builds (+199.9 ps large, +347.5 ps small) on earlier RTL |
| The large-build tier-2 engine has no timing figure | its units were all synthesized by `make synth` (`cel_t2_pass2` 601,300 instances, `cel_t2_pass1` 337,600), but the engine's timing run with them linked was not run, for the memory reason of the row above; its RAM and flip-flop bits in `doc/tier2.rst` come from the design parameters and `make -C syn flops-t2` |
| The synthesis chapter's table of mapped memories gives the code table's entries and the encoder's column memory at 20 and 65 bits | with SECDED they store 28 and 81 bits; the tilings of every protected memory in that chapter come from `cel_macro_pkg`, not from a run. The unit runs of `make synth` time the tier-1 and tier-2 code copies with their decoders, but the tops, which hold the sequencer tables and the other protected memories, were not timed |
| A tier-1 pass takes 69 cycles on the 9-row code against ceil(E/8) = 55 | the bound check network places every column in one cycle and each row in one of three slots, so a weight-3 column shares a cycle with at most one column of weight 2 or 3; letting a column spread over two cycles would give 56 (`make t1-explore`), at the cost of a variable-node stage that sums over three words. The 600-cycle codeword target still holds (table above) |
| The code-switch span of `tb-read-codes` before this release was measured with the unbound tier-1 check network | the results table now gives the span of the weight-5 code groups with the bound network. Verilator writes 101.8 MB of C++ for the engine, once as a hierarchical block, and 113.6 MB for the rest of the large bench; the flat bench of the unbound network was not verilated again for a comparison |
| The tier-1 check network's size is known only for the bound network (118,991 and 237,775 Yosys generic cells in the small and large builds, `make -C syn cells-t1-checks`) | the same count of the unbound network (every source to every row, recorded at 320,223 generic cells in the small build before the binding) was still in ABC 95 minutes after its start on the loaded machine and was not finished, and there is no mapped-instance count of the network because no whole engine synthesis has finished |
| The tier-1 edge memory holds 176 words per slot, twice the 704 × 2,560 bits per engine of one word per circulant (2,624 `fakeregfile_128x64` in the large build where 1,312 would do) | it is addressed by packed cycle, and a code can take up to 160 cycles; numbering the entries within their slot still needs at least 147 words for some legal codes, and storing one word per circulant (88 per bank) needs a crossbar from eight banks to eight slots on the read and write data, which is not built. The tier-1 chapter compares the three layouts |
| A channel sequencer that stops accepting in the middle of a codeword holds that write job until the block is reset | AXI4-Stream does not allow a started packet to be withdrawn |
| `elab` does not search loops through the combinational read port of a memory held in flops | `scc` skips memory cells; the engine's own input-to-output check counts them as combinational |
| `tb-ladder-attribution` and `tb-small-ladder-attribution` fail (listed in `dv/known_failures.txt`) | two RTL causes, traced in the small build and not mended. Tier-1 edge-state and frame-memory events (memories 32 + e and 40 + e) are raised without a job slot, so they are logged with tag, channel, die and page 0, while the interface chapter has every event name its job. Tier 2 still reads its memories after the sequencer has returned an aborted or timed-out job, and those events are logged after the job manager's end has emptied the slot's record, so they carry the tag but channel, die and page 0. The runs also find ends and faults that are never logged (7 small, 12 large); in the small run all seven follow from the same two causes, and the large run's are not traced, nor its one placed frame-memory fault that is never applied |
| No test checks the rate of the AXI address channels | the AXI manager bench checks that write beats follow in consecutive cycles, but not addresses: with the write and read address registers changed to take a new burst only when empty (one address every other cycle), `unit-axi-large` and `unit-axi-small` still pass. The write address may also wait while four bursts of write data are queued, a depth that the interface chapter does not give. How such a slower address channel would move the throughput figures has not been measured |
| `make ci` does not run coverage | the coverage build of the small bench is a second build of about the same cost as the test build, which the two-core hour does not hold; coverage runs by hand (`make BUILD=<folder> TB_COVERAGE=1 test coverage`) |
| `make pnr` fails: most of its 34 units have no layout with this release's settings | `syn/pnr.mk` lists every unit of the top and of both engines, and `make pnr` fails each unit without a passing layout. Laid out with this release's settings and passing: `cel_fb_bank`, `cel_axi_mgr` and `cel_code_table`. `cel_regs` and `cel_chan_port` passed with the flow settings before the clock-pin, clock-tree and hold-cell changes (the channel port also on RTL before its TLAST fix) and were not run again, so the channel port's routed netlist still fails `make gls-chan-port GLS_NETLIST=6_final.v`; its synthesized netlist passes. `cel_t1_word_pipe`, `cel_t1_sched`, `cel_t1_frame_ctrl` and `cel_t1_unload` passed at the small build's size (synthesis chapter) before the list moved every unit under 40,000 cells to the large build, which is no sign-off of their configured size. `cel_rl_tracker` has no sign-off: its detailed routing needs 6.5 GB on one thread, one run was killed by the kernel for memory while synthesis timing ran beside it, and the next was stopped before detailed routing to keep the memory for the synthesis runs. Not laid out at all: the other tier-1 and tier-2 units at either size, and the job manager, encoder, frame buffer, precheck, recovery sequencer, checker, error log and log buffers at the small build's size. The detailed router took about an hour per pass on the 13,660-instance bank here, and the largest small-build units (`cel_t1_vn` 701,744, `cel_t1_front` 635,655 and `cel_t2_pass2` 295,122 instances) are far beyond what this machine routes in a session. The logic that each engine holds between its units (the tier-1 engine's own 23,218 cells in the small build, and the tier-2 bypass and message memories) is in no unit of the list. No layout covers the top or the engines whole, so the reset tree of the whole block is timed only by the synthesis allowance |
| `.ci/run` on two cores is near its hour, and far above the ten-minute aim of the requirements | the two-core run of the release before this one took 3,278 s (above), 322 s inside the hour, and the one before that 3,665 s; this release's run was not timed on two cores, and its tests are those of the release before with a frame-buffer read one cycle longer; this machine's speed varies from run to run by more than the margin (unchanged tests have run 25 to 80% slower from one measurement to the next). The small bench build (816 s in that run), its top-level tests and the unit benches are most of the time. `make test` leaves out the large build's top-level bench and `test-t1-large`, which run in `make test-large`, outside CI |
| Coverage: 103 small-build bins and 144 line and branch points have no test and no waiver, and the large build's coverage has not been measured | the figures come from a small bench built before the bench's own main was added (which writes the data before the tier-1 block's final process deletes its counters), run with a malloc setting that keeps the freed counters readable; the committed coverage build (`TB_COVERAGE=1`) has not been built or run. The gaps: the ladder and stop crosses (52 bins, most of them impossible pairs not yet waived), skip then re-read, a soft rung with one soft read, tracker steps of 3 to 7, log drops of 1 and of 16 or more, AXI `DECERR` on completions and soft data, `SLVERR` on metadata, and a refused code write with nothing in flight. Under `--coverage-line` alone, `test-oc-large` stops on `a_col_present` in `cel_oc_syndrome` in its double-flip phase; it passes in the normal build, and the cause is not known |
| Formal proofs stop short in places | `cel_sram_parity_1r1w` is proved at 256 bits only (512, 1,280 and 2,560 do not finish in 600 s) and with a RAM model that returns the word in the same cycle; the ECC FIFO head is proved to depth 8 from reset at 8 bits; the short-beat stage of `cel_crc32c`, the registered output of the SECDED units and errors of three bits or more are not proved. `prove-chan-credits` assumes that the reader retires only outstanding requests, and `prove-job-done` that the dispatch queues never hand out a completed job; both assumptions are checked in the unit benches, not proved |
| The tracker runs do not pass their logs through the read model, and every die of the benches uses one `LLR_TABLE` | the ladder outcomes of the tracker runs' reads are not checked against the model, and the fixed table is what loses the 180 mV upper pages above |
| `tb-read-dead` runs at full length in `make test-large` | its cycles are spent in the dead channel's timeouts and the drains after them, so 28 pages instead of 32 took no less CPU time (138 s against 123 s of simulation) |
| `model-read` takes 1.5 to 2.5 minutes | galois matrix products, the tier-1 model and the bit-serial scrambler of `dv/model/codec.py` |
