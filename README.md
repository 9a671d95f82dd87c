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
each with a 40-minute wall-clock limit, longest first from `dv/test_durations.txt`) and `mutants` (every row of `dv/mutants/mutants.tsv` on a copy of the
tree, rows on the longest tests first; a row whose test is listed in `dv/known_failures.txt` is reported as not run, because a test that fails unmutated cannot kill it). Tools: Verilator 5, slang, Yosys with `read_slang`,
Python 3 with NumPy and galois. `.ci/run` installs, only where missing, ccache, make, g++ and
util-linux (apt) and NumPy and galois (pip); it fails when Verilator, slang or Yosys is missing.

The large build's top-level bench, its tests and `test-t1-large` (which takes the engine's
objects from the compile cache that this bench fills) run in `make test-large`, outside `make ci`,
because that bench alone takes about an hour to build on two cores; `make test-all` runs both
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

Unit benches whose run is short against their C++ compile (`unit-lib-*`, `unit-job-*`,
`unit-axi-*`, `unit-regs-*`, `unit-code-table-*` and `test-oc-*`) are compiled at -O0, the other
unit benches at -O1. The top-level benches compile their evaluation code at -O1 and the rest at
-O0, because -O0 simulated the read path five times slower.

The tier-1 engine is verilated as a hierarchical block in both top-level benches
(`dv/tb/cel_tb_hier.vlt`), so its C++ is generated and compiled once per build instead of once per
engine instance, and the tier-1 unit bench is built from the same sources after its top-level
bench and takes the engine's objects from the compile cache. The RAM fault hook keeps its registry
in C (`dv/tb/cel_tb_ram_fault.cpp`), so that hooks inside the engine block and the bench share it.

Measured times of `.ci/run`:

| run | lint | elab | test | mutants | total |
| --- | --- | --- | --- | --- | --- |
| 6 cores (`taskset -c 0-5`, `JOBS=6`, `CI=true`, empty HOME, cold compile cache, clean clone of this release's final RTL). Its mutants stage was stopped because 13 rows did not match their moved lines; after the table was corrected the stage ran again in the same clone at `JOBS=8`, beside `make test-large` | 133 s | 141 s | 1,373 s, of which 993 s building the small bench; every target passed | 1,176 s (the rerun) | not measured as one run |
| 2 cores (`taskset -c 6,7`, `JOBS=2`, `CI=true`, empty HOME, cold compile cache, clean clone of this release with `make test` as it stands, before the merges of the slot share, the RAM ECC, error-log, tracker and code-switch test changes, so without the small build's short tracker run). Other builds ran on cores 0 to 5, kept off cores 6 and 7 | 195 s | 233 s | 2,490 s, of which 1,765 s building the small bench beside the model and unit tests; 78 targets, the 3 failures listed | 1,504 s, 84 rows, each killed, proved equivalent or waived | 4,424 s |
| 4 cores (`taskset -c 0-3`, `JOBS=4`, `CI=true`, empty HOME, cold compile cache, clean clone of this release before the fixes of the error log, the sequencer's and tier 2's ECC, the tier-1 edge reads and the RAM tests). Other builds ran on the remaining four cores | 203 s | 222 s | 6,553 s, ended by the failure of `tb-read-codes` (now listed); `tb-build` took 1,882 s and `tb-small-build` 2,222 s one after the other, `tb-rl-tracker` reached its 2,400 s limit, and the other 108 targets took 16,727 s between them | not reached | 6,978 s |
| 2 cores (`taskset -c 0,1`, `JOBS=2`, `CI=true`, empty HOME, cold compile cache, clean clone of this release before its last merges: the tier-1 binding, the ladder, the tracker and log wiring and SECDED everywhere were in, the later fixes, the per-memory log wiring and the RAM ECC tests were not). Other builds ran on the remaining six cores, kept off cores 0 and 1 | 226 s | 413 s | stopped after about 6,250 s with 40 of its 103 targets done. `tb-build` took 3,442 s and `tb-small-build` 1,855 s beside the unit tests, and `tb-read-ladder` 1,090 s | not reached | over 6,890 s |
| 2 cores (`taskset -c 0,1`, `JOBS=2`, `CI=true`, empty HOME, clean clone of the previous release before its last commits, which change comments, the two wall-clock limits and the README, nothing else running) | 149 s | 191 s | not finished: stopped after 4,331 s with 18 of 90 targets done. `tb-build` took 2,641 s and `tb-small-build` 1,219 s beside the unit tests, and `test-t1-large` passed the 20-minute limit of that run (now 40 minutes) | not reached | over 4,671 s |
| 2 cores (`taskset -c 6,7`, `JOBS=2`, empty HOME, clean clone), before the small-build bench, the short runs and `tb-regs`, other builds on the remaining cores | 146 s | 171 s | 4,591 s, of which about 1,490 s waiting for a bench lock held by other builds | 1,625 s | 6,536 s |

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
| read-level tracker at the top level, RTL tracker on the NAND model, small build, seed 1: counted reads within one step of the best level (fewest raw bit errors over the model's sweep of every offset), 1,536 drifted reads on every die of two channels at 60, 120, 180 and 240 mV, all three page types, the first 16 reads of each die not counted | 95% | 97.9% (1,002 of 1,024; 100.0% at 60 mV, 100.0% at 120 mV, 97.7% at 180 mV, 93.8% at 240 mV) in 10,582,435 cycles, with every rung-0 offset of the 1,536 reads as the tracker model predicts (`trk_check.py`, 76 adopted retry offsets checked); run on the RTL of the previous release, before the dispatch and ECC changes of this one, which leave the tracker itself unchanged | `make tb-small-rl-tracker-full` |
| corrected user data per second at 425 MHz, tR = 50 µs, raw BER 1.02e-3, four channels, bound tier-1 check network | 8.9 GB/s | 9.00 GB/s (299 sectors in 57,838 cycles, every one of 800 jobs `OK`; the read model gives 9.33 GB/s over 359 sectors in 66,963 cycles); run on the RTL of the previous release | `make tb-read-throughput` |
| span of 96 decoded reads on the weight-5 code alternating between two code slots against the same reads on one slot, noiseless dies with one planted error per 500 bits | no reload stall (the test's bound: at most n·E/(8·NUM_T1) = 2,064 cycles more) | 22,348 against 22,348 cycles; a reader with a reload stall would need at least 26,202 | `make tb-read-codes` |
| silent corruptions | zero | zero in every test that ran. On this release's final RTL: 192 jobs of `tb-small-ram-ecc-sweep` with 29 single and 33 double faults placed (191 `OK`, one `ECC_ERROR`), in a `.ci/run` on six cores, and 384 jobs of `tb-ram-ecc-sweep` with 28 single and 30 double faults placed (383 `OK`, one `ECC_ERROR`) in `make test-large` | `make test`, `make test-large` |
| deliberate test bugs caught | every row of the mutant table | 79 of the 83 rows killed, rows 31, 49 and 76 proved equivalent (`dv/mutants/equivalent.txt`) and row 65 waived (`dv/mutants/waivers.txt`, known issues), in a whole `make mutants` run on this release's final RTL (8 cores, beside `make test-large`, 1,176 s). Rows 13, 21 and 24 left the table because their lines are gone | `make mutants` |
| tier-1 frame memory, small build, alone, slow corner before placement | 0 ps or more at 2,353 ps | +622.5 ps, 50,480 instances, 96 `fakeregfile_32x46` | `make -C syn synth-t1 T1_UNIT=cel_t1_frame_mem` |
| tier-1 edge memory, small build, alone, slow corner before placement | 0 ps or more at 2,353 ps | +1,274.9 ps | `make -C syn synth-t1 T1_UNIT=cel_t1_edge_mem` |
| `cel_top` without its tier-1 engines, large build, slow corner before placement | 0 ps or more at 2,353 ps | +606.9 ps, no failing endpoint (frame-buffer banks +883.3 ps or more); 947,785 instances; taken before the tracker, the error log and the SECDED wrappers of the code copies were added | `make -C syn synth-top` |
| tier-2 engine, small build, slow corner before placement | 0 ps or more at 2,353 ps | +896.2 ps (broadcast input into a row-list address register); 565,519 instances, 84,193 flip-flops, 414 `fakeregfile_128x64` | `make -C syn synth-t2 T2_BUILD=small` |

`doc/synthesis.rst` has every synthesis figure and how it was taken.

## Known issues

| item | reason |
| --- | --- |
| The large build has no top-level tracker figure (`tb-rl-tracker` is listed in `dv/known_failures.txt`) | the small build's full run meets the target (97.9%, results table). The large bench simulates about 270 to 310 cycles per second here, and its one tier-2 engine sets the pace, finishing a soft-rung read about every 7,000 cycles. `tb-rl-tracker-full` is projected at 2.6 to 3.0 million cycles (2.5 to 3 hours) and the short run at about 1.1 million (about an hour), so the short run reaches its 25-minute limit in `make test-large` |
| Mutant row 65 is waived | it sets `skip_held` of a frame that a drop ends at its tier-2 dispatch. `make mutant-proof-65` proves with SAT on `cel_seq_step` that the step agrees outside that field, and that `cel_recovery_seq` only stores the field and returns it to the step was checked by reading, not by a tool. Rows 31, 49 and 76 are proved equivalent (`make mutant-proofs`, `dv/mutants/equivalent.txt`); `make mutant-proof-31` takes about 8 and 3 minutes and is not part of `make ci` |
| The error log reads a job's page and tag when the event leaves its merge | channel and die are taken as an event enters the merge, but the page and the tag are read as it leaves, after at most about two cycles per merge source (about 80 in the large build); a completion posted and its slot given to a new job within that time would give the event the new job's page and tag. The page table is a single-port RAM and the tag lives only in the job manager's flops, which change when a new job is allocated, unseen by the log; taking both at entry needs the tag handed on with each job and carried by the sources with the page, or a tag port per source (about 35 16-bit 256:1 multiplexers). No test provokes it |
| The switch-cost check of `tb-read-codes` assumes the order in which frames reach the engines | a reload stall is counted after every other decoded frame, as when frames reach the engines near read order; the top level does not show which engine took a frame, so in the large build this is not checked. On seed 1 the check's margin is 1,790 cycles in the short run, 1,582 in the full run and 3,283 in the small build |
| `tb-small-read-weak-die` passes with about 10% margin | seed 1: host reads take up to 35,817 cycles beside the weak die against a bound of 39,946, with `HARD_SHARE` = 2 as the test sets it; other seeds were not run |
| `HARD_SHARE` and the pass-counted GC guard have no synthesis figure | the per-channel slot counts in `cel_fb_slots` and the registered 8×8 product in `cel_seq_events` were added after the synthesis runs in `doc/synthesis.rst`; their timing was reasoned from registered inputs, not measured |
| `tb-err-log` places no double flip in tier 2's code copy | the read model does not model a bad code copy, which changes reads and iteration counts; tier 2's single report is checked by `test-t2-small` and `test-t2-large` and seen in `tb-small-ram-ecc` |
| In the small build every upper page read at 240 mV ends `UNCORRECTABLE` after the relaxed rung | 142 of 142 in `tb-small-rl-tracker-full`, and 13 of 128 at 180 mV, although 84 of the 95 counted upper pages at 240 mV were read within one step of the best level; the raw error rate at that drift is the likely cause, and it was not traced further |
| `tb-read-abort` checks aborted and timed-out reads against 4,000 cycles of its own | the bound is tighter than the one the interface chapter gives for reads on any rung (9,911 cycles, 6,012 in the small build), which `tb-read-ladder-abort` checks, so a read of `tb-read-abort` killed in a later rung can fail it within the chapter's bound |
| A channel that returns nothing holds its credits until a channel reset | its dropped reads end at once, but their entries stay in the port to absorb late planes |
| The channel port's early release of drop entries has no mutant row, and neither do the tier-2 bypass, edge FIFO and message bank assignment and the shared CRC-32C | rows are added only by a new draw of `make mutants-draw` |
| The read model's error predictions rest on readings the specification leaves open | a double frame-buffer fault on a page judged erased is taken to fail the read; after the rung-0 retry rule the model applies the same to later rungs; a refused soft-data write in a small-build sector is not tied to a frame by the log, so that sector may end `UNCORRECTABLE` or `BUS_ERROR`; a skipped first read followed by a hard read at its offset, where rung 1 would read elsewhere, is taken as the page read again past the tier-2 wait limit; tier-2 corrected counts follow the sign of the channel LLR, as the tier-2 model counts them; a soft read with a read error or a wrong length is checked only for `UNCORRECTABLE`; a frame whose write is skipped altogether is caught only by the data comparison; the rate check's two-sensing-time window and 0.9e-3 floor of the raw error rate are the model's reading of "sustained" and "at 1e-3" |
| The frame-buffer fault hook of the bench knows only the two macro tilings and the flop model in use, and finds the plane from the channel model's last plane start | another tiling makes `fb_fault_arm` fail at run time; a plane whose first 16 columns are not written before the next plane starts would be misattributed |
| Tier 2 takes 297 cycles per iteration against 220 | the even and odd lists of a row differ in length, so 237 pairs is the floor of this pairing; the rest is columns that lead one row and are shared with the row before (putting those last too would give about 275, by the scheduler's estimate) |
| 425 MHz is not shown for the whole design | `cel_top` without its engines meets the clock (`make -C syn synth-top`, +606.9 ps), but that run predates the read-level tracker, the error log and the SECDED wrappers of the code copies, and paths into and out of the engines are not timed there. No whole tier-1 engine has been timed, so `make synth` has not linked the engines and the in-context edge-memory figure is missing. The large-build engine run (`make -C syn synth-t1 T1_BUILD=large`) was stopped after 2 hours 10 minutes at 13 GB, 41 minutes into ABC on `cel_t1_checks`, before that unit was split by row and slot, and has not been run since. With the check network, front and variable-node stage split, the small-build engine run (`make -C syn synth-t1 T1_BUILD=small`) was stopped after 2 hours 3 minutes at 6.3 GB, in ABC on the last row of `cel_t1_checks` (98 modules mapped) with `cel_t1_front`, `cel_t1_vn` and the smaller units still ahead. Linking four large engines flat in OpenSTA may not fit in 23 GB. The small-build tier-2 engine meets the clock (+896.2 ps, `make -C syn synth-t2 T2_BUILD=small`), and the large-build one has no figure (next row) |
| The large-build tier-2 engine has no synthesis figure | `make -C syn synth-t2 T2_BUILD=large` did not finish in two attempts: the first was stopped after 50 minutes in the Yosys synth pass on a loaded machine, and the second was cut off after more than 2 hours 20 minutes, still in ABC on the pass-1 unit; its RAM and flip-flop bits in `doc/tier2.rst` come from the design parameters and `make -C syn flops-t2` |
| The synthesis chapter's table of mapped memories gives the code table's entries and the encoder's column memory at 20 and 65 bits | with SECDED they store 28 and 81 bits; the tilings of every protected memory in that chapter come from `cel_macro_pkg`, not from a run. `make synth` has not been run since the check bits were added, so no timing of the added decoders (tier-1 code copies, sequencer tables and the others) is known |
| A tier-1 pass takes 69 cycles on the 9-row code against ceil(E/8) = 55 | the bound check network places every column in one cycle and each row in one of three slots, so a weight-3 column shares a cycle with at most one column of weight 2 or 3; letting a column spread over two cycles would give 56 (`make t1-explore`), at the cost of a variable-node stage that sums over three words. The 600-cycle codeword target still holds (table above) |
| The code-switch span of `tb-read-codes` before this release was measured with the unbound tier-1 check network | the results table now gives the span of the weight-5 code groups with the bound network. Verilator writes 101.8 MB of C++ for the engine, once as a hierarchical block, and 113.6 MB for the rest of the large bench; the flat bench of the unbound network was not verilated again for a comparison |
| The tier-1 check network's size is known only for the bound network (118,991 and 237,775 Yosys generic cells in the small and large builds, `make -C syn cells-t1-checks`) | the same count of the unbound network (every source to every row, recorded at 320,223 generic cells in the small build before the binding) was still in ABC 95 minutes after its start on the loaded machine and was not finished, and there is no mapped-instance count of the network because no whole engine synthesis has finished |
| The tier-1 edge memory holds 176 words per slot, twice the 704 × 2,560 bits per engine of one word per circulant (2,624 `fakeregfile_128x64` in the large build where 1,312 would do) | it is addressed by packed cycle, and a code can take up to 160 cycles; numbering the entries within their slot still needs at least 147 words for some legal codes, and storing one word per circulant (88 per bank) needs a crossbar from eight banks to eight slots on the read and write data, which is not built. The tier-1 chapter compares the three layouts |
| A channel sequencer that stops accepting in the middle of a codeword holds that write job until the block is reset | AXI4-Stream does not allow a started packet to be withdrawn |
| `elab` does not search loops through the combinational read port of a memory held in flops | `scc` skips memory cells; the engine's own input-to-output check counts them as combinational |
| Coverage, formal and layout (`make pnr`) are not set up | they start once every unit runs at the top level |
| The tier-1 mid-decode register-write case has no mutant row | its trial mutant hit the runner's wall-clock limit while compiling on the loaded machine |
| `.ci/run` takes 74 minutes on two cores, against the 60-minute goal, and CI is far above the ten-minute aim of the requirements | the best 2-core figure is 4,424 s (Running), measured on this release before its last merges, which add the small build's short tracker run (about 200 s of CPU alone); no 2-core run of the final tree was measured. Of that run's 137 CPU minutes, the small bench's build takes about 27 (one C++ compile of 144 MB, most of it the tier-1 engine block and tier 2), the small top-level tests about 25, the unit tests about 25 and the 85 mutant rows about 50, each row verilating its unit bench again. `make test` leaves out the large build's top-level bench, which takes about an hour to build on two cores, and `test-t1-large`; they run in `make test-large`, outside CI. `make test-large` ran whole on this release's final RTL, with the large bench built beforehand, in 25 minutes at `JOBS=6` beside the mutant run: 33 targets passed and `tb-rl-tracker` reached its limit (listed) |
| `tb-read-dead` runs at full length in `make test-large` | its cycles are spent in the dead channel's timeouts and the drains after them, so 28 pages instead of 32 took no less CPU time (138 s against 123 s of simulation) |
| `model-read` takes 1.5 to 2.5 minutes | galois matrix products, the tier-1 model and the bit-serial scrambler of `dv/model/codec.py` |
