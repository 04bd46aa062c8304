# Allegheny-FEC

Allegheny-FEC is a rate-compatible, tail-biting turbo encoder and decoder subsystem in SystemVerilog for the baseband SoC of a D-band point-to-point backhaul radio. Software queues jobs in four prioritized descriptor rings in memory. The block fetches and checks each descriptor, takes the soft input from an LLR stream, optionally combines it with a stored HARQ buffer, decodes it on one of four radix-4 engines of 32 SISO lanes, writes the hard decisions over AXI4 and returns one completion record per descriptor. Encode jobs from the same rings take their bits from a bit stream and leave on a coded stream. The block runs on one 533 MHz clock on ASAP7.

```
 AXI4-Lite --> alf_host_regs (statistics inside)                     irq <--
                    |
 memory <--> alf_axi_master <--> alf_sched --job--> alf_harq --job--> alf_rate_rec <-- LLR stream (512 bit)
               ^  ^   ^            |  ^  ^            |  ^               |   --> LLR requests
               |  |   +------------|--|--|------------+  +----groups-----+
               |  |                |  |  |               |
               |  |                |  |  +--reports--- rate recovery, alf_harq, packers, encoder
               |  |                |  |                  v
               |  |                |  |           alf_chan_loader (two staging buffers)
               |  |                |  |                  |  rows
               |  |                |  |                  v
               |  +---- alf_out_packer x4 <------- alf_engine x4 (32 lanes, interleaver, CRC)
               |                   |
               |                   +--enc job--> alf_encoder <-- bit stream (64 bit), --> bit requests
               |                                      +--> coded stream (128 bit)
               +-- descriptors, completions, HARQ buffers, outputs
```

## Features

- Two 8-state (13, 15) recursive systematic constituents with circular termination, almost regular permutation interleaver, periodic puncturing of period up to 16.
- K from 128 to 8,192 in steps of 128 (multiples of 7 rejected), code rates from 1/3 to 8/9, up to 16 iterations, early termination on CRC pass with stable decisions.
- Scaled Max-Log-MAP with radix-4 recursions, branch-metric recomputation, X-shaped window schedule, a 16-step warm-up on each side of every window and next-iteration initialization of window boundaries.
- 16 parameter sets, four descriptor and completion rings, strict priority, per-queue in-order completion, one completion per descriptor.
- Input requests with block-assigned IDs and check words, input timeout, short and long stream detection, error containment per job, on both input streams.
- HARQ soft combining with separate source and destination buffers: header check, prefetching source reads against a 200-cycle latency, saturating 8-bit sums, write-back with an invalid header first and a commit after the decoded output, and a wait on any job that touches the destination of a job in flight.
- Encoder from a 64-bit bit stream to a 128-bit coded stream: two-pass circulation-state encoding at 32 trellis steps per cycle per constituent, interleaving from banked input buffers, puncturing and packing.
- 64-bit statistics counters per queue for decoded and encoded blocks, CRC failures, clipped inputs and errors, and a 64-bit drop counter.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, one module per file, file list `rtl/alf.f` |
| `dv/model/` | C reference model and its DPI layer |
| `dv/unit/` | unit testbenches |
| `dv/tb/` | top-level testbench |
| `dv/mutants/` | mutant table and scripts |
| `doc/` | interface, algorithm, microarchitecture, synthesis and timing, design review, test plan, known issues |
| `sw/alf_regs.h` | register header for software |
| `syn/` | elaboration script and synthesis configurations |

## Building and testing

The test command is `make ci`, which runs `lint`, `elab`, `test` and `mutants`. `.ci/run` installs what they need and runs the same four targets, with `elab` in the background beside the others, because Yosys spends several minutes on one core (and about 11 GB) on it. You need Verilator 5, slang, Yosys with the slang frontend, gcc and GNU make.

`make test` also builds the shipped configuration (four engines of 32 lanes). Its testbench is verilated hierarchically, with one SISO lane compiled once for all 128 instances, and builds in about 6 minutes (`make -f dv/tb/tb.mk tb-build-ship`).

On an eight-core machine, `.ci/run` on a clean clone took 24 minutes: lint 2, test 5 and mutants 17, with elab beside them. Most of the mutant time went to two engine mutants that hang until the engine testbench's cycle watchdog fires. That watchdog has since been cut from 2,000,000 to 200,000 cycles (about six times the test's own run), which brings each of them under 2 minutes.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped and the reduced configuration |
| `make elab` | Yosys reads the whole design in the reduced configuration and checks for latches, loops, undriven and multiply driven nets |
| `make test` | model self test, unit testbenches and top-level tests |
| `make fer` | fixed-point loss against the floating-point decoder (not in CI) |
| `make lane-formal` | state-metric spread proof on the radix-4 add-compare-select (not yet decided, see the known issues) |
| `make synth` | stock-flow synthesis and timing of every unit after global placement, `SYNTH_UNITS` to pick units (needs `FLOW_HOME`) |
| `make synth-lane`, `make synth-bank-net` | stock-flow synthesis and timing of one lane and one rotation network (needs `FLOW_HOME`) |
| `make mutants` | applies each fault of the mutant table to a copy and runs its test |

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Half-iteration at K = 8,192, 32 lanes | at most 152 cycles | 151 cycles | `make -f dv/unit/engine/engine.mk engine-test-32` |
| Block at K = 8,192, 6 iterations, 32 lanes | at most 1,864 cycles | 1,813 cycles | `make -f dv/unit/engine/engine.mk engine-test-32` |
| Fixed-point loss at FER 1e-2, K = 1,024, R = 1/3 | at most 0.2 dB | 0.016 dB | `make fer` |
| Fixed-point loss at FER 1e-2, K = 1,024, R = 8/9 | at most 0.2 dB | 0.141 dB | `make fer` |
| Worst setup slack of one lane, slow corner, 533 MHz | at least 0 | +310 ps after global placement | `make synth-lane`, then the flow's placement step |
| Worst setup slack of one rotation network | at least 0 | +357 ps after global route | `make synth-bank-net` |
| Worst setup slack of every unit, slow corner, 533 MHz | at least 0 | -179 ps (rate recovery, synthesized netlist, measured before its matcher was restructured), scheduler +26 ps and channel loader +48 ps after placement, the other units above +260 ps | `make synth` |
| Decoded throughput, 4 engines, K = 8,192, R = 8/9 | at least 9 Gb/s | 9.63 Gb/s (16 blocks in 7,256 cycles) | `make tb-ship` |
| Decoded throughput as above, every job combining and storing HARQ | reported beside the 9 Gb/s figure | 8.21 Gb/s (16 blocks in 8,507 cycles) | `make -f dv/tb/tb.mk tb-ship-harq` |
| Completion latency, 2,000 campaign jobs | within 4,000 + T_I + H cycles | no violation, smallest margin 1,863 cycles | `make tb-campaign` |
| HARQ combining and storing job at K = 8,192, 200-cycle read latency | reported beside the 9 Gb/s figure | 414 cycles per job, 0.93 source beats per cycle | `make -f dv/unit/harq/harq.mk harq-test` |
| Encoder throughput, K = 8,192, R = 1/3 and 8/9 | at least 12 Gb/s | 257 cycles per block, 16.99 Gb/s at both rates | `make tb-test` (`enc_throughput`), and the encoder alone in `make -f dv/unit/enc/enc.mk enc-test` |

The Known issues document in `doc/` lists every missed target, every check that has not run and every feature not yet built. The top-level tests run in the reduced configuration (one engine of four lanes), except those of `make tb-ship`, which run in the shipped one. The engine and lane testbenches also cover 32 lanes.

A table of 33 deliberate one-line test bugs (`dv/mutants/mutants.tsv`) is run with `make mutants`. A row leaves the table only when its fault no longer builds or its line is gone. A survivor is waived only as an equivalent fault, with its reason in `dv/mutants/waived.tsv`. One row (M35) is waived there on an unproven reachability argument, which the Known issues document lists.
