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
- Input requests with block-assigned IDs and check words, input timeout, short and long stream detection and error containment per job, by one stream matcher that serves both input streams at one beat per cycle.
- HARQ soft combining with separate source and destination buffers: header check, prefetching source reads against a 200-cycle latency, saturating 8-bit sums, write-back with an invalid header first and a commit after the decoded output, end marks that do not wait for write responses, source reads cancelled on a failure, up to sixteen storing jobs in flight, and a wait on any job that touches the destination of a job in flight.
- Encoder from a 64-bit bit stream to a 128-bit coded stream: two-pass circulation-state encoding at 32 trellis steps per cycle per constituent, interleaving from banked input buffers, puncturing and packing.
- 64-bit statistics counters per queue for decoded and encoded blocks, CRC failures, clipped inputs and errors, and a 64-bit drop counter.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, one module per file, file list `rtl/alf.f` |
| `dv/model/` | C reference model and its DPI layer |
| `dv/unit/` | unit testbenches |
| `dv/tb/` | top-level testbench |
| `dv/ram/` | simulation models of the RAM macros that the wrappers map to |
| `dv/formal/` | unit proofs: proof files, harnesses and property modules bound into the unit tests |
| `dv/coverage/` | coverage report, exclusions and the gaps listed in the known issues |
| `dv/mutants/` | mutant table, dropped rows, waivers, listed survivors and scripts |
| `doc/` | interface, algorithm, microarchitecture, synthesis and timing, design review, test plan, known issues |
| `sw/alf_regs.h` | register header for software |
| `syn/` | elaboration script, unit synthesis, top synthesis and layout configurations |

## Building and testing

The test command is `make ci`, which runs `lint`, `elab`, `test`, `coverage`, `formal` and `mutants`. `.ci/run` installs what they need and runs the same targets, with `elab` in the background beside the others, because Yosys spends several minutes on one core (and about 11 GB) on it. You need Verilator 5, slang, Yosys with the slang frontend, SymbiYosys with Yices and Bitwuzla, Python 3, gcc and GNU make.

`make test` also builds the shipped configuration (four engines of 32 lanes). Its testbench is verilated hierarchically, with one SISO lane compiled once for all 128 instances, and builds in about 6 minutes (`make -f dv/tb/tb.mk tb-build-ship`). Every other testbench is built with coverage counters, so `make coverage` only merges and reports what `make test` left. The RAM users' tests and the quick top-level tests run a second time with the wrappers on the macro models (`<unit>-test-macro`, `make -f dv/tb/tb.mk tb-test-macro`).

A rehearsal of `.ci/run` on a clean clone with an empty HOME, on the eight-core machine while other builds ran, took 32 minutes (lint 2.6, test 12.8, coverage 4.9, formal 2.7 and mutants 9.1 minutes, with elab beside them) and 134 minutes of processor time. It failed in test, coverage, formal and elab on faults that have been fixed since: the reset-signature comparison in the macro variant of the quick tests, a top-level test that is now listed as a known failure, coverage exclusions whose lines had moved, the file paths of one proof and the frontend's unroll limit in elab. Each fixed step was run again on its own, and the whole run was not repeated. By its processor time, `.ci/run` should take about 70 to 80 minutes on two cores, which has not been measured under `taskset`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped and the reduced configuration |
| `make elab` | Yosys reads the whole design in the reduced configuration and checks for latches, loops, undriven and multiply driven nets |
| `make test` | model self test, unit testbenches with their macro variants, and top-level tests in both configurations |
| `make coverage` | line and branch coverage of every RTL file and the covergroup bins of the top-level testbench, against the exclusions and listed gaps in `dv/coverage` |
| `make formal` | SymbiYosys proofs of unit properties under `dv/formal`, each decided unbounded |
| `make mutants` | applies each fault of the mutant table to a copy and runs its test |
| `make fer` | fixed-point loss against the floating-point decoder (not in CI) |
| `make lane-formal` | the state-metric spread proof of both add-compare-select units alone (also part of `make formal`) |
| `make synth` | stock-flow synthesis and timing of every unit after global placement, `SYNTH_UNITS` to pick units (needs `FLOW_HOME`) |
| `make synth-top` | synthesis of the shipped top with the engines and the HARQ combiner as register boxes, and timing of the paths between units on its netlist (needs `FLOW_HOME`) |
| `make pnr` | stock-flow layout through detailed route of each unit in `PNR_UNITS` (`lane` by default), with a summary of slack at both corners, area and route violations (needs `FLOW_HOME`) |
| `make lane-gate`, `make lane-lec` | the lane unit test on the lane's layout netlist, and equivalence of its synthesized netlist with the RTL (after `make pnr PNR_UNITS=lane`) |
| `make synth-lane`, `make synth-bank-net` | stock-flow synthesis and timing of one lane and one rotation network (needs `FLOW_HOME`) |

The whole decoder, with 128 lanes, is too large to lay out on one machine of 24 GB, so layout goes unit by unit. No unit has finished layout yet (see the known issues).

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Half-iteration at K = 8,192, 32 lanes | at most 152 cycles | 151 cycles | `make -f dv/unit/engine/engine.mk engine-test-32` |
| Block at K = 8,192, 6 iterations, 32 lanes | at most 1,864 cycles | 1,813 cycles | `make -f dv/unit/engine/engine.mk engine-test-32` |
| Fixed-point loss at FER 1e-2, K = 1,024, R = 1/3 | at most 0.2 dB | 0.016 dB | `make fer` |
| Fixed-point loss at FER 1e-2, K = 1,024, R = 8/9 | at most 0.2 dB | 0.141 dB | `make fer` |
| Decoded throughput, 4 engines, K = 8,192, R = 8/9, 6 iterations | at least 9 Gb/s | 9.63 Gb/s (16 blocks in 7,256 cycles) | `make tb-ship` |
| Decoded throughput as above, every job combining and storing HARQ | at least 9 Gb/s | 9.92 Gb/s (16 blocks in 7,042 cycles) | `make -f dv/tb/tb.mk tb-ship-harq` |
| HARQ combining and storing job at K = 8,192, 200-cycle read latency | reported beside the 9 Gb/s figure | 387 cycles per job, 0.99 source beats per cycle | `make -f dv/unit/harq/harq.mk harq-test` |
| Encoder throughput, K = 8,192, R = 1/3 and 8/9 | at least 12 Gb/s | 257 cycles per block, 16.99 Gb/s at both rates | `make -f dv/tb/tb.mk tb-test` (`enc_throughput`) |
| Completion latency, 2,000 campaign jobs | within 4,000 + T_I + H cycles | no violation in 2,000 records, smallest margin 2,315 cycles | `make tb-campaign` |
| Worst setup slack of one lane, slow corner, 533 MHz | at least 0 | +104 ps after global placement | `make synth SYNTH_UNITS=lane` |
| Cells and area of one lane, submodules kept | reported beside the slack | 33,341 cells, 4,528 um² (42,509 cells before the area cuts) | `make synth SYNTH_UNITS=lane` |
| Worst setup slack of every unit, slow corner, 533 MHz | at least 0 | scheduler +26 ps, channel loader +48 ps, rate recovery +199 ps, encoder +205 ps, the other units above +260 ps, each after global placement; the engine +264 ps on its netlist only, before its stores were changed; the HARQ combiner not synthesized | `make synth` |
| Worst setup slack of the stream matcher, slow corner, 533 MHz | at least 0 | +268 ps with the LLR stream's parameters, +492 ps as the bit-stream matcher, after placement | `make synth SYNTH_UNITS="rr_match enc_match"` |
| Worst setup slack between units, shipped top with the engines and the HARQ combiner as boxes | at least 0 | -2,516 ps from each engine's `ld_ready` to the channel loader, on the synthesized netlist without placement; every other pair of units +124 ps or more | `make synth-top` |
| Worst setup slack of one rotation network | at least 0 | +357 ps after global route | `make synth-bank-net` |
| Layout of the lane, both corners | no negative slack, no route violation | not finished (see the known issues) | `make pnr` |
| Line and branch coverage of every RTL file | at least 90 % of each | every file except three, listed in the known issues with their reasons: `alf_engine_ctrl` and `alf_sched_engines` at 88.9 % and `alf_harq_rd` at 87.0 % of branches; 297 of the 303 covergroup bins hit and 6 excluded with reasons | `make coverage` |
| Unit proofs | every proof decided | all 24 proof tasks of the 7 proofs decided unbounded, among them the state-metric spread of both add-compare-select units (16 tasks); the encoder request table bound has no proof | `make formal` |
| Mutants | every row killed, or proved equivalent and waived (at most two) | 59 of 66 killed, 1 waived with an eqy proof (M49), 6 survivors listed in the known issues (M48, M53, M56, M62, M66, M69) | `make mutants` |

The area of the whole decoder is estimated from the unit runs of `make synth`, and no top-level run has measured it. One engine was 445,000 cells with its lanes as boxes before its hard-decision and boundary stores were cut, which took about 66,600 cells off the two stores synthesized alone. With 32 lanes of 33,341 cells, one engine is therefore about 1.45 million cells and four engines about 5.8 million. The rest (scheduler, AXI master, host registers with statistics, rate recovery, loader, four packers and encoder) is about 724,000 cells, without the HARQ combiner, which has not been synthesized. Of the areas, only the lane's (4,528 um²) and the encoder's (28,233 um², with its three macros) were read.

The Known issues document in `doc/` lists every missed target, every check that fails or has not run and every weakness found. The top-level tests run in the reduced configuration (one engine of four lanes), except those of `make tb-ship` and `tb-ship-harq`, which run in the shipped one. The engine and lane testbenches also cover 32 lanes.

The mutant table (`dv/mutants/mutants.tsv`) holds deliberate one-line test bugs, drawn by `dv/mutants/draw.sh` across every unit. A row leaves the table for `dv/mutants/dropped.tsv`, with its reason, only when its fault no longer builds or its line is gone. A survivor is waived only as an equivalent fault proven with eqy (`dv/mutants/waived.tsv`), and the survivors that are neither killed nor proven are listed in `dv/mutants/survivors.tsv` and in the Known issues document.
