# Celestite-LDPC

Celestite-LDPC is a QC-LDPC codec and read-recovery subsystem for enterprise NAND SSD
controllers, written in SystemVerilog. One instance serves four ONFI channels. Write jobs are
scrambled, protected by a CRC-32C and encoded at one block column per cycle. Read jobs are decoded
by Relaxed Half-Stochastic hard-decision engines, and every sector leaves the block either correct
or flagged.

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
```

## Status

Working at the top level (`rtl/cel_top.sv`, both builds): registers, code table with its
broadcast, job manager with host and GC rings, AXI manager, encoder with store-and-forward channel
buffers, and the channel ports. Write jobs run end to end.

Built with unit tests, not yet wired into the top level: the tier-1 engine (bit-exact with its
model), frame buffer, precheck and output checker. The recovery sequencer, tier 2, the soft ladder
rungs, the read-level tracker and the error log are not built. See the known issues below.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | RTL, one module per file, file lists `cel_large.f` and `cel_small.f` |
| `dv/` | top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), Python models (`dv/model`), test codes (`dv/tests/cases`), mutant table (`dv/mutants`) |
| `doc/` | specification: interface, codec, tier-1 engine, units, design review, test plan, synthesis |
| `sw/` | register header `cel_regs.h` |
| `syn/` | synthesis and timing set-up for the OpenROAD flow on ASAP7 |

## Running

The test command, which CI runs through `.ci/run`:

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on both builds), `elab` (Yosys: no latch, loop,
undriven or multiply driven net), `test` (every model, unit and top-level test) and `mutants`.
Tools: Verilator 5, slang, Yosys with `read_slang`, Python 3 with NumPy and galois.

## Measured results

Each figure was measured by the make target named beside it, in simulation unless stated.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| tier-1 cycles per codeword, 200 hard-read codewords at raw BER 1e-3, 9-row code, one engine back to back | at most 600 | 431.3 | `make test-t1-large` |
| tier-1 cycles per pass, 9-row code (E = 440) | ceil(E/8) = 55 | 55 | `make test-t1-large` |
| tier-1 model, same conditions, with the chosen k = 4, β = 1/2, α = 3/4 | at most 600 | 421.4 | `make t1-explore` |
| encoder cycles per codeword, 131 payload columns, unit level | one column per cycle | 131.0 | `make test-enc-large` |
| encoder cycles per codeword at the top level, 131 + 9 columns | one column per cycle | 139.5 | `make tb-enc-throughput` |
| silent corruptions | zero | zero in every test that ran | `make test` |
| deliberate test bugs caught | every row of the mutant table | 30 of 30: 28 in a full run, and the 2 that hung rerun after the bench watchdogs were cut | `make mutants` |
| worst setup slack of the large-build top level (write path), slow corner, before placement | 0 ps or more at 2,353 ps | −246.5 ps, through the encoder's CRC-32C | `make synth` |

The corrected-data rate (8.9 GB/s), the tier-2 distance to sum-product (0.25 dB at FER 1e-2) and
the tracker target (95% within one step) have not been measured, because the units they need are
not yet integrated or built. `make synth` ran once, before the last encoder and job-manager
fixes. `doc/synthesis.rst` has its details and the tier-1 engine's unit-by-unit figures.

## Known issues

| item | reason |
| --- | --- |
| Read jobs are not served at the top level | the frame buffer, precheck, tier-1 engines, output checker and recovery sequencer pass their unit tests but are not yet wired into `cel_top`; a read job waits until it times out or is aborted |
| Tier 2, the retry, soft and relaxed rungs, the read-level tracker, the error log, histograms and refresh hints are not built | later work on the ladder; `IRQ_STATUS` bits 5 to 7 stay zero |
| 8.9 GB/s, tier-2 0.25 dB and tracker 95% targets not measured | they need the read path at the top level, tier 2 and the tracker |
| Code copies, the tier-1 edge, channel and decision memories, the encoder output buffers and the checker's own path have no parity or SECDED | the plan asks for it; only the frame buffer has SECDED |
| Small build: a dropped job can leave a drop entry in a channel port after its completion | the channel port releases an entry after reporting its last plane, which the sequencer cannot tell from another entry's release (`test-seq-small` counts these) |
| `SKIP_THRESHOLD[19:16]` cannot hold 16, the large build's hard-read slot count, and `BUILD` does not report the slot counts | register layout |
| A channel sequencer that stops accepting in the middle of a codeword holds that write job until the block is reset | AXI4-Stream does not allow a started packet to be withdrawn |
| Tier-1 register writes during a decode are not tested | the unit bench changes registers only while the engine is idle |
| `check_encoded.py` needs about 2 GB per log | it builds a dense H for galois |
| Coverage, formal and layout (`make pnr`) are not set up | they start once every unit runs at the top level |
| 425 MHz is not met: −246.5 ps on the top level's encoder CRC path, −964.3 ps into the tier-1 edge memories | one synthesis run each, before placement; see `doc/synthesis.rst` |
| The whole tier-1 engine has not been synthesized, and two of its units have no figure yet | the whole-engine run did not finish in an hour; `cel_t1_front` and `cel_t1_vn` were still running |
