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

        cel_t2_engine (layered min-sum, unit level, not yet in cel_top)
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
  with β = 2^−m and sign-symmetric rounding, SECDED on its APP and message memories.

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
(Yosys: no latch, loop, undriven or multiply driven net), `test` (every model, unit and top-level
test, each with a 20-minute wall-clock limit) and `mutants`. Tools: Verilator 5, slang, Yosys
with `read_slang`, Python 3 with NumPy and galois; `.ci/run` installs ccache, the compilers and
the Python packages. Targets kept out of `make ci` because of their run time: `make t2-target`,
`make tb-read-throughput`, `make synth` and `make -C syn synth-t1` / `synth-t2`.

Measured times of `.ci/run` stages: lint 168 s and elab 780 s on the 8-core build machine while
other builds ran, and lint 97 s and elab 1,283 s on 2 cores (`taskset -c 0,1`, `JOBS=2`) of the
same busy machine. The test and mutants stages have not been timed in a complete run: the
top-level bench build took 35 minutes when its test coroutine was compiled at -O1, and that file
now compiles at -O0 in about 2 minutes (`dv/tb/tb_opt.mk`), the read tests take 2.5 to 12 minutes
each, and every test target has a 20-minute wall-clock limit.

## Measured results

Each figure was measured by the make target named beside it, in simulation unless stated.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| tier-1 cycles per codeword, 200 hard-read codewords at raw BER 1e-3, 9-row code, one engine back to back | at most 600 | 432.3 | `make test-t1-large` |
| tier-1 cycles per pass, 9-row code (E = 440) | ceil(E/8) = 55 | 55 | `make test-t1-large` |
| tier-1 model, same conditions, with the chosen k = 4, β = 1/2, α = 3/4 | at most 600 | 421.4 | `make t1-explore` |
| tier 2 with two soft reads against floating-point sum-product at FER 1e-2, 2,000 frames per point, 9-row code, upper-page TLC reads, bit-exact model | within 0.25 dB | 0.079 dB (13.939 dB against 14.019 dB) | `make t2-target` |
| the same, 150 frames per point | within 0.25 dB | 0.098 dB | `make test-t2-target-short` |
| tier-2 cycles per iteration, 9-row code | 220 (two circulants per cycle) | 398, 379 in the first iteration | `make test-t2-large` |
| encoder cycles per codeword, 131 payload columns, unit level | one column per cycle | 131.0 | `make test-enc-large` |
| encoder cycles per codeword at the top level, 131 + 9 columns | one column per cycle | 139.5 | `make tb-enc-throughput` |
| silent corruptions | zero | zero in every test that ran | `make test` |
| deliberate test bugs caught | every row of the mutant table | 33 of 34 killed on the RTL of this release, and row 31 waived as equivalent (`dv/mutants/waivers.txt`); the rows were run in groups with `dv/mutants/run_mutants.py`, not in one `make mutants` run | `make mutants` |
| tier-1 frame memory, small build, alone, slow corner before placement | 0 ps or more at 2,353 ps | +622.5 ps, 50,480 instances, 96 `fakeregfile_32x46` | `make -C syn synth-t1 T1_UNIT=cel_t1_frame_mem` |
| tier-1 edge memory, small build, alone, slow corner before placement | 0 ps or more at 2,353 ps | +1,274.9 ps | `make -C syn synth-t1 T1_UNIT=cel_t1_edge_mem` |

The corrected-data rate (8.9 GB/s, `make tb-read-throughput`) and the tracker target (95% within
one step) have not been measured. Timing of the whole design at 425 MHz has not been measured:
`make synth` has not run since the read path was added, and `doc/synthesis.rst` has the unit
figures and how they were taken.

## Known issues

| item | reason |
| --- | --- |
| The ladder past rung 0 is not built: no retry rungs, recovery slots or recovery queue, soft reads, tier-2 rungs or soft-data write | the sequencer runs rung 0 only, so a frame that fails rung 0 completes `UNCORRECTABLE` with poison at rung 0 (the interface chapter gives R + 2) and writes nothing to `soft_addr`; the top-level tests and the read model run with `TB_LADDER=rung0` (`--ladder-rung0-only`) |
| Tier 2 is not in `cel_top` | the engine passes its unit tests but is not wired; a skip verdict is decoded by tier 1, the tier-2 wait limit of `SKIP_THRESHOLD` has no effect, and `T2_CTRL`, `LADDER`, `RETRY_TABLE` and `TRACKER` have no consumer |
| The read-level tracker, the error log, corrected-bit histograms and refresh hints are not built | the refresh-hint flag of a completion is always 0 and has no rule, and the soft-data layout is not specified |
| `tb-read-dead` fails: after `CHAN_RESET` of the channel that stopped returning data, 6 of the 8 reads then submitted on it have not completed 200,000 cycles later | a hang of the reset channel that has not been traced; the test stays in `dv/known_failures.txt` |
| 8.9 GB/s and the tracker's 95% are not measured | `make tb-read-throughput` has not been run; the tracker is not built |
| The top-level bench builds the large build only | the small build's two-frame sectors and its stale-drop case are tested at unit level only (`test-seq-small`, `unit-chan-port-small`) |
| Review findings 4 (weak die) and 10 (tracker moving mid-ladder) have no test | they need the recovery slots and the tracker |
| `tb-read-codes` does not measure reload stalls | it checks results only |
| Reads with an ECC or bus error are not tested at the top level | the read tests inject no frame-buffer or AXI error, and the read model does not predict `ECC_ERROR` or `BUS_ERROR` |
| Tier 2 takes 398 cycles per iteration against 220 | consecutive block rows share columns, so pass 1 waits up to 14 cycles for pass 2's write on most layers; an order with shared columns last saved about 5% |
| Tier-2 message and APP memories are held twice, and a message bank has 400 words | about four times the plan's 704 × Z × 9 bits of message storage, so that pass 1 of one layer and pass 2 of the next read in the same cycle |
| Tier 2's hard-decision memory has no ECC, and its corrected single-bit errors are not reported | a fault there miscounts corrected bits; there is no error log |
| `T2_CTRL` resets to n = 0 (plain min-sum) | the target was measured at n = 4, which firmware must set |
| The tier-2 engine has not been synthesized | a small-build run was stopped unfinished after 36 minutes on the loaded build machine |
| 425 MHz is not shown for the whole design | `make synth` has not run with the read path; the whole tier-1 engine run was stopped by the out-of-memory killer at 6.3 GB under load; the slang frontend makes one module per instance, so hierarchical synthesis builds the four engines four times; `cel_t1_front`, `cel_t1_vn`, `cel_t1_back`, `cel_t1_frame_ctrl` and `cel_t1_checks` have no current figure; the encoder and checker CRC fixes are not re-timed |
| Code copies, the tier-1 edge and frame memories, the encoder output buffers and the checker's own path have no parity or SECDED | only the frame buffer and tier 2 have SECDED |
| A channel sequencer that stops accepting in the middle of a codeword holds that write job until the block is reset | AXI4-Stream does not allow a started packet to be withdrawn |
| `elab` does not search loops through the combinational read port of a memory held in flops, and Yosys does not flag an undriven net that feeds a submodule input | `scc` skips memory cells; Verilator's lint (`UNDRIVEN`) covers the second |
| `cel_crc32c` is no longer instanced, and its matrix functions are written again in `cel_enc_scramble` and `cel_oc_payload` | the encoder and the checker moved the short-column fix-up out of the CRC loop each in its own copy; one shared module or package should serve both, and the library module with its unit test and mutant row 1 should then go |
| Coverage, formal and layout (`make pnr`) are not set up | they start once every unit runs at the top level |
| Tier-2 mutant 31 is waived as equivalent without a tool proof | eqy and `equiv_simple` did not finish on the full module; the reason is in `dv/mutants/waivers.txt` |
| The tier-1 mid-decode register-write case has no mutant row | its trial mutant hit the runner's wall-clock limit while compiling on the loaded machine |
| CI is far above the ten-minute aim of the requirements, and no complete run of `.ci/run` on 2 cores has been timed | see Running; `elab-large` alone takes 13 minutes on one core, and the tier-2 target run in `make test` about 12 |
