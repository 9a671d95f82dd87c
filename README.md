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
             |           | broadcast to every reader's own copy   |   |
        +-------------+  |                                        |   |
        | cel_job_mgr |--+--- write jobs ---> cel_encoder --------+   |
        +-------------+  |                       | codewords          |
             | read jobs |                       v                    |
        +------------------+   requests   +---------------+           |
        | cel_recovery_seq |------------->| cel_chan_port |x4 <--> channel sequencers
        +------------------+              +---------------+
             |    planes -> cel_frame_buf -> cel_precheck
             |                    |
             |              cel_t1_engine x4 -> cel_out_check ------------+

        cel_t2_engine (layered min-sum, unit level, not wired into cel_top)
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
  with an independent H·x̂ re-check, descrambling and CRC-32C, data and metadata writes.
- Tier-2 engine (unit level): layered normalized min-sum, two circulants per cycle, relaxed mode
  with β = 2^−m and sign-symmetric rounding, a pass-2 bypass for columns shared by consecutive
  layers, SECDED on its APP, message and hard-decision memories.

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
its own and `cel_top` with its engines as black boxes), `test` (every model, unit and top-level
test of both builds, each with a 20-minute wall-clock limit, longest first from
`dv/test_durations.txt`) and `mutants`. Tools: Verilator 5, slang, Yosys with `read_slang`,
Python 3 with NumPy and galois. `.ci/run` installs, only where missing, ccache, make, g++ and
util-linux (apt) and NumPy and galois (pip); it fails when Verilator, slang or Yosys is missing.
Targets kept out of `make ci` because of their run time: `make t2-target`,
`make tb-read-throughput`, `make synth`, `make -C syn synth-top`, `synth-t1` and `synth-t2`.

Measured times of `.ci/run`:

| run | lint | elab | test | mutants | total |
| --- | --- | --- | --- | --- | --- |
| 2 cores (`taskset -c 6,7`, `JOBS=2`, empty HOME, clean clone), before the small-build bench was added, other builds on the remaining cores | 146 s | 171 s | 4,591 s, of which about 1,490 s waiting for a bench lock held by other builds | 1,625 s | 6,536 s |
| 8 cores, `JOBS=4`, empty HOME, clean clone of this release's RTL and tests, a synthesis run beside it | 77 s | 123 s | 1,705 s (75 targets pass; `tb-small-read-codes` fails as listed) | 396 s | 2,303 s |

The large top-level bench takes about 930 s to build on 2 cores (821 s of it C++), and
`unit-top-regs-large` compiles the whole `cel_top` again for its register cases (605 s of its
705 s).

## Measured results

Each figure was measured by the make target named beside it, in simulation unless stated.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| tier-1 cycles per codeword, 200 hard-read codewords at raw BER 1e-3, 9-row code, one engine back to back | at most 600 | 432.3 | `make test-t1-large` |
| tier-1 cycles per pass, 9-row code (E = 440) | ceil(E/8) = 55 | 55 | `make test-t1-large` |
| tier-1 model, same conditions, with the chosen k = 4, β = 1/2, α = 3/4 | at most 600 | 421.4 | `make t1-explore` |
| tier 2 with two soft reads against floating-point sum-product at FER 1e-2, 2,000 frames per point, 9-row code, upper-page TLC reads, bit-exact model | within 0.25 dB | 0.079 dB (13.939 dB against 14.019 dB) | `make t2-target` |
| the same, 150 frames per point | within 0.25 dB | 0.098 dB | `make test-t2-target-short` |
| tier-2 cycles per iteration, 9-row code | 220 (two circulants per cycle) | 297 in both builds | `make test-t2-large`, `make test-t2-small` |
| encoder cycles per codeword, 131 payload columns, unit level | one column per cycle | 131.0 | `make test-enc-large` |
| encoder cycles per codeword at the top level, 131 + 9 columns | one column per cycle | 139.5 | `make tb-enc-throughput` |
| corrected user data per second at 425 MHz, tR = 50 µs, raw BER 1.03e-3, four channels | 8.9 GB/s | 11.27 GB/s (297 sectors in 45,885 cycles; the read model gives 11.32 GB/s) | `make tb-read-throughput` |
| span of 64 decoded reads alternating between two code slots against the same reads on one slot | no reload stall (the test's bound: at most n·E/(8·NUM_T1) = 880 cycles more) | 10,889 against 10,905 cycles | `make tb-read-codes` |
| silent corruptions | zero | zero in every test that ran | `make test` |
| deliberate test bugs caught | every row of the mutant table | 33 of 34 killed and row 31 waived as equivalent (`dv/mutants/waivers.txt`), in the mutants stage of `.ci/run` on this release | `make mutants` |
| tier-1 frame memory, small build, alone, slow corner before placement | 0 ps or more at 2,353 ps | +622.5 ps, 50,480 instances, 96 `fakeregfile_32x46` | `make -C syn synth-t1 T1_UNIT=cel_t1_frame_mem` |
| tier-1 edge memory, small build, alone, slow corner before placement | 0 ps or more at 2,353 ps | +1,274.9 ps | `make -C syn synth-t1 T1_UNIT=cel_t1_edge_mem` |
| `cel_top` without its tier-1 engines, large build, slow corner before placement | 0 ps or more at 2,353 ps | −460.7 ps in the frame-buffer banks (759 endpoints), every other unit +700.9 ps or more; 939,957 instances | `make -C syn synth-top` |
| tier-2 engine, small build, slow corner before placement | 0 ps or more at 2,353 ps | −661.1 ps (1,358 endpoints: the set-aside and release path of the scheduler, and the store read addresses); 646,725 instances | `make -C syn synth-t2 T2_BUILD=small` |

The tracker target (95% within one step) has not been measured, because the tracker is not built.
`doc/synthesis.rst` has every synthesis figure and how it was taken.

## Known issues

| item | reason |
| --- | --- |
| The ladder past rung 0 is not built: no retry rungs, recovery slots or recovery queue, soft reads, tier-2 rungs or soft-data write | the sequencer runs rung 0 only, so a frame that fails rung 0 completes `UNCORRECTABLE` with poison at rung 0 (the interface chapter gives R + 2) and writes nothing to `soft_addr`; the top-level tests and the read model run with `TB_LADDER=rung0` (`--ladder-rung0-only`). At raw BER 1e-3, 3 of 400 sectors of `tb-read-throughput` end this way and are left out of its rate |
| Tier 2 is not in `cel_top` | the engine passes its unit tests but is not wired; a skip verdict is decoded by tier 1, the tier-2 wait limit of `SKIP_THRESHOLD` has no effect, and `T2_CTRL`, `LADDER`, `RETRY_TABLE` and `TRACKER` have no consumer |
| The read-level tracker, the error log, corrected-bit histograms and refresh hints are not built | the refresh-hint flag of a completion is always 0 and has no rule, the soft-data layout is not specified, and the tracker's 95% target is not measured |
| Review findings 4 (weak die) and 10 (tracker moving mid-ladder) have no test | they need the recovery slots and the tracker |
| `tb-small-read-codes` fails its own sensitivity check (listed in `dv/known_failures.txt`) | a small-build completion gives only the larger pass count of its two frames, so the test cannot show that a reload stall would exceed its bound; both groups decode alike in 32,636 cycles. At 57 mV instead of 65 mV the large-build check could not show it either (margin about 4%), and it assumes frames reach the engines near read order |
| No chapter gives a bound on how soon an aborted or timed-out job completes | `tb-read-abort` uses 4,000 cycles of its own choosing |
| A channel that returns nothing holds its credits until a channel reset | its dropped reads end at once, but their entries stay in the port to absorb late planes |
| The channel port's early release of drop entries has no mutant row, and neither do the tier-2 bypass and the shared CRC-32C | rows are added only by a new draw of `make mutants-draw` |
| The read model's error predictions rest on readings the specification leaves open | a double frame-buffer fault on a page judged erased is taken to fail the read; after the rung-0 retry rule the model applies the same to later rungs; a refused soft-data write may end `UNCORRECTABLE` or `BUS_ERROR`; a frame whose write is skipped altogether is caught only by the data comparison; the rate check's two-sensing-time window and 0.9e-3 floor of the raw error rate are the model's reading of "sustained" and "at 1e-3" |
| The frame-buffer fault hook of the bench knows only the two macro tilings and the flop model in use, and finds the plane from the channel model's last plane start | another tiling makes `fb_fault_arm` fail at run time; a plane whose first 16 columns are not written before the next plane starts would be misattributed |
| Tier 2 takes 297 cycles per iteration against 220 | the even and odd lists of a row differ in length, so 237 pairs is the floor of this pairing; the rest is columns that lead one row and are shared with the row before (putting those last too would give about 275, by the scheduler's estimate) |
| Tier-2 message and APP memories are held twice, and a message bank has 400 words | about four times the plan's 704 × Z × 9 bits of message storage, so that pass 1 of one layer and pass 2 of the next read in the same cycle; the bypass adds 2 × 2 × Z·8 history flip-flops per slot and pass |
| Tier 2's corrected single-bit errors are not reported | there is no error log |
| The bypass of tier-2 pass 2 is reached only by rows of one or two pairs | only the derived test code of `dv/unit/t2` has them (16 to 19 reads per run), and the bench's cycle check covers one frame pair on `code_mb9` |
| 425 MHz is not shown for the whole design | `cel_top` without its engines misses by 460.7 ps in the frame-buffer banks (`make -C syn synth-top`): about 1,160 ps of logic from the channel port's read side through the write port's slot address and the bank arbitration, then one gate driving the enables of the bank's 35 macros, so the bank request needs a register stage before the RAM. No whole tier-1 engine has been timed, so `make synth` has not linked the engines and the in-context edge-memory figure is missing. The large-build engine run (`make -C syn synth-t1 T1_BUILD=large`, the first step of `make synth`) was stopped after 2 hours 10 minutes at 13 GB, 41 minutes into ABC on `cel_t1_checks`, before that unit was split by row and slot; it has not been run since. With the check network, front and variable-node stage split, the small-build engine run (`make -C syn synth-t1 T1_BUILD=small`) was stopped after 2 hours 3 minutes at 6.3 GB, in ABC on the last row of `cel_t1_checks` (98 modules mapped) with `cel_t1_front`, `cel_t1_vn` and the smaller units still ahead, because at that rate it would have needed about another hour before its timing run. Linking four large engines flat in OpenSTA may not fit in 23 GB. The tier-2 engine (small build) missed by 591.3 ps on address nets into macros; with those nets registered it misses by 661.1 ps, now on the path from pass 2 through the scheduler's set-aside and release logic into its replay queue, and by 402.3 ps on the store read addresses, which still come straight from the issue logic, one net per RAM copy (84 tiles per message store). The large build has not been synthesized |
| The tier-1 check network is not bound to row groups | every one of the 12 update sources reaches every one of the 16 rows, and each of the 8 read slots selects among all 16 (320,223 Yosys generic cells for `cel_t1_checks` alone in the small build). A binding of slots to rows changes the packing of the code copy, the compacted schedule of the issue stage, the column window of the variable-node stage, the held parts of stage 7 and the model's schedule, and was not built; the network is split into one module per row and one per read slot instead |
| Code copies, the tier-1 edge and frame memories, the encoder output buffers and the checker's own path have no parity or SECDED | only the frame buffer and tier 2 have SECDED |
| A channel sequencer that stops accepting in the middle of a codeword holds that write job until the block is reset | AXI4-Stream does not allow a started packet to be withdrawn |
| `elab` does not search loops through the combinational read port of a memory held in flops | `scc` skips memory cells; the engine's own input-to-output check counts them as combinational |
| Coverage, formal and layout (`make pnr`) are not set up | they start once every unit runs at the top level |
| Tier-2 mutant 31 is waived as equivalent without a tool proof | eqy and `equiv_simple` did not finish on the full module; the reason is in `dv/mutants/waivers.txt` |
| The tier-1 mid-decode register-write case has no mutant row | its trial mutant hit the runner's wall-clock limit while compiling on the loaded machine |
| CI is far above the ten-minute aim of the requirements, and this release has not been timed on 2 cores | see Running: the 2-core run predates the small-build bench (a build of about 5 minutes and nine tests on this machine); most of the test stage is C++ compilation from a cold compile cache (the top-level benches, `unit-top-regs-*` and the tier-1 and tier-2 benches). Verilator's hierarchical build of the tier-1 engine cut `unit-top-regs-large` from 669 s to 436 s with the cache off, but raced in parallel builds with the cache on, so it is not used |
| `model-read` takes 1.5 to 2.5 minutes | galois matrix products, the tier-1 model and the bit-serial scrambler of `dv/model/codec.py` |
