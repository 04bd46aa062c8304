# Allegheny-FEC 1.3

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
- K from 128 to 8,192 in steps of 128 (multiples of 7 rejected), code rates from 1/12 to 8/9, up to 16 iterations, early termination on CRC pass with stable decisions.
- Repetition below rate 1/3: each rate entry sends every kept value one to four times in a row. Rate recovery adds the copies of a value exactly before the scale, and the encoder repeats every coded bit on its way to the port.
- A duo-binary constituent mode, selected per parameter set by its CODE field: two 8-state circular recursive systematic constituents of the DVB-RCS family over couples of bits, a couple interleaver with the A/B swap, and a symbol Max-Log-MAP decoder on the same radix-4 lanes through a state relabeling. Binary and duo-binary blocks share every rate entry, the HARQ buffers (whose headers carry CODE) and every engine, and follow each other on one engine with nothing carried across.
- Scaled Max-Log-MAP with radix-4 recursions, branch-metric recomputation, X-shaped window schedule, a 16-step warm-up on each side of every window and next-iteration initialization of window boundaries.
- 16 parameter sets, four descriptor and completion rings, strict priority, per-queue in-order completion, one completion per descriptor.
- Input requests with block-assigned IDs and 16-bit check words that carry EPOCH in a byte of their own and change every 256 requests, so a packet of a request issued before a reset is drained once software writes a new EPOCH, input timeout, short and long stream detection and error containment per job, by one stream matcher that serves both input streams at one beat per cycle. The matcher keeps the last four requests of each stream that failed by timeout or label, so that their late packets are drained without failing the requests behind them.
- HARQ soft combining with separate source and destination buffers: header check, prefetching source reads against a 200-cycle latency, saturating 8-bit sums written in bursts aligned to 1 KB, each buffer kept as 8-bit sums (64 + 3K bytes) or as 4-bit codes of eight levels with dithered rounding (64 + 3K/2 bytes), read and written in either format by one job, write-back with an invalid header first and a commit after the decoded output, end marks that do not wait for write responses, source reads cancelled on a failure, up to sixteen storing jobs in flight, and a wait on any job that touches the destination of a job in flight.
- AXI4 master with 16 read bursts in flight per read client and 32 write bursts in flight.
- Encoder from a 64-bit bit stream to a 128-bit coded stream: two-pass circulation-state encoding at 32 trellis steps per cycle per constituent, interleaving from banked input buffers, puncturing and packing.
- 64-bit statistics counters per queue for decoded and encoded blocks, CRC failures, clipped inputs and errors, and a 64-bit drop counter.

Release 1.0 holds every unit of the requirements, tested at the top level in the reduced configuration (one engine of four lanes) and the shipped one (four engines of 32 lanes). Release 1.1 adds repetition below rate 1/3 and the late-packet rule of the stream matchers. Release 1.2 adds compressed HARQ storage, in which a descriptor's HARQ_FMT writes its destination buffer as 4-bit codes and a source is read in the format that its header names. Release 1.3 adds the duo-binary constituent mode (CODE = 1 in PS_CTRL bits 2:1), and a duo-binary K that is an odd multiple of 128 is decoded on 16 windows up to 3,968 and rejected with K_INVALID above 4,096. The lanes now take radix-8 steps and the descriptor checker applies the mod-4 rule to both codes, while the engines still present pairs to every block, and the Known issues document in `doc/` lists what is not built. The present design also widens the check word to 16 bits (TUSER of both input streams to 24 bits) and releases the reset of every unit through a stage of its own, three clock edges after `rst_n` rises, so that the release is timed as recovery and removal in the unit runs.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, one module per file, file list `rtl/alf.f` |
| `dv/model/` | C reference model and its DPI layer |
| `dv/unit/` | unit testbenches |
| `dv/tb/` | top-level testbench and its list of known failures |
| `dv/ram/` | simulation models of the RAM macros that the wrappers map to |
| `dv/formal/` | unit proofs: proof files, harnesses and property modules bound into the unit tests |
| `dv/coverage/` | coverage report, exclusions and the gaps listed in the known issues |
| `dv/mutants/` | mutant table, dropped rows, waivers, listed survivors and scripts |
| `dv/tests/` | test inputs written for the project and the CRC check |
| `doc/` | interface, algorithm, microarchitecture, reference model, synthesis and timing, design review, test plan, known issues |
| `sw/alf_regs.h` | register header for software |
| `syn/` | elaboration script, unit synthesis, top synthesis and layout configurations |

## Building and testing

The test command is `make ci`, which runs `lint`, `elab`, `test`, `coverage`, `formal` and `mutants`. `.ci/run` installs what they need and runs the same targets, with `elab` and `lint` in the background beside the others, because each holds one core for minutes: Yosys about a minute and 1 GB on the first, and Verilator about three minutes and 6.6 GB on the shipped configuration's lint. Lint runs Verilator at `-O0`, which reports the same warnings faster. You need Verilator 5, slang, Yosys with the slang frontend, Icarus Verilog, SymbiYosys with Yices and Bitwuzla, Python 3, gcc, GNU make and ccache. Without ccache the testbenches build uncached, which is correct but slower.

`make test` also builds the shipped configuration (four engines of 32 lanes). Its testbench is verilated hierarchically, with one SISO lane compiled once for all 128 instances. Every other testbench is built with coverage counters, and `make test` also runs the 32-lane engine test, whose counters stand in for the shipped build, so `make coverage` only merges and reports what `make test` left. The testbenches are verilated into pieces of about 6,000 statements, each compiled on its own through ccache, whose cache is kept in `build/ccache`. The code that runs once (constructors, coverage points, initial blocks) is compiled without optimization and the rest at `-O1` (`dv/verilator.mk`), except in the 32-lane engine test, the interleaver test and the lane's step test, which compile all of it without optimization. The four-lane engine tests verilate the SISO lane hierarchically, once for all its instances, and without the lane's coverage counters, because this Verilator leaves the counters of a hierarchical block at random values. The lane's own tests and the 32-lane engine test count the lane's lines. A mutant copy is built with exactly the options of `make test`, so only the pieces that hold its changed line are compiled again. The RAM users' tests and the quick top-level tests run a second time with the wrappers on the macro models (`<unit>-test-macro`, `make -f dv/tb/tb.mk tb-test-macro`), and both variants must leave one output signature from six random initial states.

`.ci/run` passes every step on the present design, on a clean clone with an empty HOME, and the Measured results below give its time on eight and on two cores.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped and the reduced configuration |
| `make elab` | Yosys reads the whole design in the reduced configuration and checks for latches, loops, undriven and multiply driven nets |
| `make test` | model self test, unit testbenches with their macro variants, the four-state start of the lane, and top-level tests in both configurations |
| `make coverage` | line and branch coverage of every RTL file and the covergroup bins of the top-level testbench, against the exclusions and listed gaps in `dv/coverage` |
| `make formal` | SymbiYosys proofs of unit properties under `dv/formal`, each decided unbounded |
| `make mutants` | applies each fault of the mutant table to a copy and runs its test |
| `make fer` | fixed-point loss against the floating-point decoder (not in CI) |
| `make lane-formal` | the state-metric spread proof of both add-compare-select units alone, which fails until the proof of the radix-8 units is in the suite |
| `make synth` | stock-flow synthesis and timing of every unit after global placement, `SYNTH_UNITS` to pick units (needs `FLOW_HOME`) |
| `make synth-top` | synthesis of the shipped top with the engines as register boxes, and timing of the paths between units on its netlist (needs `FLOW_HOME`) |
| `make pnr` | stock-flow layout through detailed route of each unit in `PNR_UNITS` (every unit and layout part by default, up to three at a time within the machine's memory), with a summary of setup, hold, recovery and removal slack at both corners, area, route violations and unrouted nets, failing on any miss (needs `FLOW_HOME`) |
| `make lane-gate`, `make lane-gate-xstart` | the lane unit test, and a four-state start from unknown state, on the lane's layout netlist (after `make pnr PNR_UNITS=lane`) |
| `make top-gate`, `make top-gate-xstart` | the top-level test `gate`, and a four-state start from unknown state in Icarus, on a flat netlist of the reduced top that they synthesize with Yosys (needs `FLOW_HOME`) |
| `make lane-lec` | a proof that the lane's synthesized netlist is equivalent to its RTL (after `make pnr PNR_UNITS=lane`) |
| `make lane-xstart` | four-state start of the lane RTL from unknown state in Icarus (also part of `make test`) |
| `make synth-lane`, `make synth-bank-net` | stock-flow synthesis and timing of one lane and one rotation network (needs `FLOW_HOME`) |

The whole decoder, with 128 lanes, is too large to lay out on one machine of 24 GB, so layout goes unit by unit, and plain `make pnr` lays out every unit and part in turn, the largest first and up to three at a time as their expected peaks (`syn/pnr/memory.tsv`) fit the machine's memory. The lane, the engine controller, the channel buffers, the metric stack, the address generator, both bank networks, the engine output stage, the CRC in both widths, the AXI master, the statistics, the output packer and the matchers and repeater are laid out whole. The scheduler, rate recovery, the encoder, the HARQ combiner, the host registers, the extrinsic memory and the hard-decision and boundary stores are laid out in parts, each large submodule alone and the rest of the unit with those submodules as boxes (`make pnr PNR_UNITS=sched_top`, for example), and the Synthesis and timing document, section Layout parts of the large units, lists the parts. The depuncturing pipeline of rate recovery is divided into three parts (`rr_depunct_top`, `rr_expand` and `rr_align`), and the host registers into their top part and one of their 16 alike parameter sets (`host_top`, `host_pset`). Four parts are laid out at reduced sizes, each with its full part's RTL and boxes and a smaller configuration (`syn/unit/alf_layout_pkg.sv`): the channel loader with 8 lanes and a largest K of 2,048 (`make pnr PNR_UNITS=loader_l8`), the engine top with 8 lanes (`engine_top_l8`), the hard-decision store's top part with a largest K of 2,048 (`hd_store_top_k2048`) and the boundary store's top part with 16 lanes (`boundary_top_l16`). `PNR_RESUME=1` takes a stopped layout run on from its last finished step. Plain `make pnr` does not pass yet, because several units have no clean route (Known issues document, section Missed targets).

## Measured results

Every figure below was measured on the present design (release 1.3 with the radix-8 lanes, the 16-bit check word and the unit release stages), except where a row names the design that it was measured on. A decoded-throughput row is timed from the 4th to the 20th of 24 completion records (the repetition rows from the 4th to the 12th of 16), while all four engines are busy, so from the doorbell the same blocks take longer.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Decoded throughput, 4 engines, K = 8,192, R = 8/9, 6 iterations, 200-cycle read latency | at least 9 Gb/s | 9.56 Gb/s (16 blocks in 7,304 cycles), every block in pairs (the triple schedule of the plan, 12.4 Gb/s, is not built, see the known issues) | `make -f dv/tb/tb.mk tb-ship` |
| Decoded throughput as above, every job combining and storing HARQ | at least 9 Gb/s | 9.83 Gb/s (16 blocks in 7,110 cycles) | `make -f dv/tb/tb.mk tb-ship-harq` (`throughput_harq`) |
| Decoded throughput as above, with HARQ and write responses 200 cycles late | at least 9 Gb/s | 9.82 Gb/s (16 blocks in 7,112 cycles) | `make -f dv/tb/tb.mk tb-ship-harq` (`throughput_harq_bresp`) |
| Decoded throughput as above, every job combining a 4-bit source and storing a 4-bit destination | at least 9 Gb/s | 9.63 Gb/s (16 blocks in 7,252 cycles) | `make -f dv/tb/tb.mk tb-ship-harq` (`throughput_harq4`) |
| Decoded throughput as above, every job combining an 8-bit source and storing a 4-bit destination | at least 9 Gb/s | 9.63 Gb/s (16 blocks in 7,252 cycles) | `make -f dv/tb/tb.mk tb-ship-harq` (`throughput_harq_8to4`) |
| Duo-binary decoded throughput, 4 engines, K = 8,192, R = 8/9, 6 iterations, early termination off, 200-cycle read latency | at least 9 Gb/s | 9.56 Gb/s (16 blocks in 7,304 cycles) | `make -f dv/tb/tb.mk tb-ship` (`throughput_duo`) |
| Duo-binary decoded throughput as above, every job combining and storing HARQ | reported beside the 9 Gb/s figure | 9.83 Gb/s (16 blocks in 7,106 cycles) | `make -f dv/tb/tb.mk tb-ship-harq` (`throughput_duo_harq`) |
| Duo-binary decoded throughput at K = 1,152 (16 windows), R = 8/9, 6 iterations | reported | 3.40 Gb/s (16 blocks in 2,888 cycles) | `make -f dv/tb/tb.mk tb-ship` (`throughput_duo_1152`) |
| HARQ combining and storing job at K = 8,192, 200-cycle read latency | reported beside the 9 Gb/s figure | 387 cycles per job, 0.99 source beats per cycle; in 4-bit buffers 387 cycles per job, 0.50 source beats per cycle | `make -f dv/unit/harq/harq.mk harq-test` |
| Encoder throughput, K = 8,192, R = 1/3 and 8/9 | at least 12 Gb/s | 257 cycles per block, 16.99 Gb/s at both rates | `make -f dv/tb/tb.mk tb-test` (`enc_throughput`) |
| Duo-binary encoder throughput, K = 8,192, R = 1/3 and 8/9 | at least 12 Gb/s | 257 cycles per block, 16.99 Gb/s at both rates, and with binary and duo-binary blocks in turn | `make -f dv/unit/enc/enc.mk enc-test`, `make -f dv/tb/tb.mk tb-test` (`enc_throughput_duo`) |
| Decoded throughput with repetition, 4 engines, K = 8,192, 6 iterations, 200-cycle read latency | reported beside the bound of the LLR stream (5.69 Gb/s at R = 1/6, 2.84 Gb/s at R = 1/12) | 5.68 Gb/s at R = 1/6 (8 blocks in 6,150 cycles), 2.84 Gb/s at R = 1/12 (8 blocks in 12,292 cycles) | `make -f dv/tb/tb.mk tb-ship` (`throughput_rep2`, `throughput_rep4`) |
| Encoder throughput with repetition, K = 8,192, 1/3 masks | 12 Gb/s, not reachable below R = 0.176 (see the known issues) | 384 cycles per block and 11.37 Gb/s at R = 1/6, 768 cycles and 5.69 Gb/s at R = 1/12, each the bound of the coded stream | `make -f dv/unit/enc/enc.mk enc-test`, `make -f dv/tb/tb.mk tb-test` (`enc_throughput_rep`) |
| Fixed-point loss at FER 1e-2, K = 1,024, R = 1/3, 8 iterations | at most 0.2 dB | 0.015 dB | `make fer FER_WORKERS=2` |
| Fixed-point loss at FER 1e-2, K = 1,024, R = 8/9, 8 iterations | at most 0.2 dB | 0.141 dB | `make fer FER_WORKERS=2` |
| Duo-binary fixed-point loss at FER 1e-2, K = 1,024, R = 1/3 and 8/9, 8 iterations, P = 481 and S = [34, 24, 30, 36] | at most 0.2 dB | 0.018 dB at R = 1/3, 0.108 dB at R = 8/9 | `make fer FER_WORKERS=2` |
| Fixed-point loss at FER 1e-2, K = 1,024, 8 iterations, R = 1/6 and 1/12 (REP 2 and 4 on the 1/3 masks) | reported | 0.019 dB at R = 1/6, 0.017 dB at R = 1/12 | `make fer FER_WORKERS=2` |
| Fixed-point loss at FER 1e-2, K = 1,024, 8 iterations, a REP = 1 and a REP = 4 transmission of the 1/3 entry combined in HARQ at one LLR scale | reported | 0.012 dB | `make fer FER_WORKERS=2` |
| Loss of 4-bit against 8-bit HARQ buffers at FER 1e-2, K = 1,024, 8 iterations | reported | 0.130, 0.243 and 0.523 dB for 2, 4 and 8 chase transmissions at R = 8/9; 0.082 dB for incremental redundancy (R = 8/9, then the 1/3 positions); 0.065 dB for a REP = 1 and a REP = 4 transmission; no crossing up to 21.75 dB (above 6.8 dB) for four transmissions of which the last is saturated with the wrong sign | `make fer FER_WORKERS=2` |
| Late packets, REP = 4, source at 30 % of the stream rate, one packet held back 2,100 cycles, 20 jobs | only the held job fails | only the held job fails, the 19 others decode bit-exact, on the LLR stream with a timeout and with a label swap, and on the bit stream | `make -f dv/tb/tb.mk tb-test` (`rep_late`, `rep_late_label`, `rep_late_bits`) |
| RTL bit-exact to the model | every block | every block of every unit and top-level test, checked bit by bit | `make test` |
| Completion within 4,000 cycles of the last input beat plus the iteration bound, seeded campaign of 2,000 jobs | no violation, no cross-job corruption | no violation in 2,000 records with CODE drawn (536 duo-binary jobs), REP drawn from 1 to 4 and HARQ buffers in both formats, smallest margin 2,294 cycles; every output and HARQ buffer equal to the model's. In the shipped configuration, 204 records with 57 duo-binary jobs, 6 of them at K = 3,968 with 16 iterations on busy engines, no violation, smallest margin 2,592 cycles | `make -f dv/tb/tb.mk tb-campaign`, `make -f dv/tb/tb.mk tb-ship` (`campaign`) |
| Half-iteration at K = 8,192, 32 lanes | at most 152 cycles | 152 cycles | `make -f dv/unit/engine/engine.mk engine-test-32` |
| Block at K = 8,192, 6 iterations, 32 lanes | at most 1,864 cycles | 1,825 cycles | `make -f dv/unit/engine/engine.mk engine-test-32` |
| Duo-binary half-iteration and block at 6 iterations, 32 lanes | half-iteration at most W + 24 cycles | K = 8,192: 152 and 1,825 cycles (W = 128); K = 1,152 on 16 windows: 60 and 721 (W = 36); K = 3,968 on 16 windows: 148 and 1,777 (W = 124) | `make -f dv/unit/engine/engine.mk engine-test-32` |
| Worst setup slack of every unit after global placement, slow corner, 533 MHz | at least 0 | every unit meets, with positive recovery slack or, for the engine top and the metric stack, no reset in use. Smallest: extrinsic memory +37.4 ps, rate recovery's stream matcher alone +111.5 ps, encoder +128.9 ps, metric stack +163.9 ps, statistics +172.6 ps, channel loader +191.3 ps, scheduler +191.9 ps, radix-8 lane +195.7 ps; every other unit +218 ps or more (Synthesis and timing document, section Timing after placement) | `make synth`, and `make synth SYNTH_UNITS="sched_check rr_match enc_match harq_hdr"` |
| Area of the lane and of one engine, duo-binary mode against release 1.2 | reported | lane 5,471 um² against 4,528 um² (+20.8 %, 41,931 against 33,341 cells); one engine 348,094 um² against 303,673 um² (+14.6 %), as the sum of its parts with the engine top and its box registers | `make synth SYNTH_UNITS="lane agen ext_mem engine_ctrl engine_top"` on both releases, and the unchanged parts on release 1.3 |
| Area of the lane and of one engine, radix-8 lane against release 1.3 | reported | lane 12,529.5 um² against 5,471 um² (2.29 times, 99,365 against 41,931 cells); one engine 578,283 um² against 348,094 um² (+66.1 %), as the sum of its parts with the engine top and its box registers | `make synth` on the present design and on release 1.3 |
| Worst setup slack between units, shipped top with the engines as boxes | at least 0 | +379.2 ps, from rate recovery's matcher to the drop counter of the statistics, and positive slack between every pair of units, on the synthesized netlist without placement (834,933 cells); the reset release from the synchronizer to the 15 unit stages has +1,740.6 ps of recovery slack | `make synth-top` |
| Layout, 533 MHz, 25 of the 44 units and parts | no negative setup, hold, recovery or removal slack at either corner, no route violation | the encoder's coded-stream repeater, bit-stream matcher and top part, rate recovery's stream matcher, repetition combiner, scale slice (no reset) and top part, the HARQ combiner's quantizer, header stage, read port, write port and combining stage, the scheduler's fetch part, checker part, completion part and hazard part, the interleaver address generator, the engine controller, the CRC, the output packer, the statistics unit, the AXI master, the 128-bit CRC of the hard-decision store and the host registers' top part and parameter set, each routed with TNS 0 and no route violation, and the last three with no unrouted net; smallest setup slack +183.9 ps (rate recovery's stream matcher, slow corner), hold +3.5 ps (rate recovery's top part, fast corner), recovery +879.3 ps (scheduler's completion part, slow corner), removal +24.9 ps (AXI master, fast corner); the scale slice was laid out on release 1.2 and its file has not changed since; the figures per unit are in the Synthesis and timing document, section Layout | `make pnr PNR_UNITS="enc_repeat enc_match enc_top rr_match rr_rep rr_scale rate_rec_top harq_quant harq_hdr harq_rd harq_wr harq_comb sched_fetch sched_check sched_cpl sched_hazard agen engine_ctrl crc crc128 packer stats axi host_top host_pset"` |
| Layout of the other 19 units and parts, among them the radix-8 lane | as above | no clean route; the Known issues document, section Layout without a clean route, gives the best run of each | `make pnr` |
| Lane netlist equivalent to its RTL | proof decided | proved on the synthesized netlist of the radix-8 lane (no layout netlist exists, see the known issues), 1,277 s in ABC | `make lane-lec` with `LANE_NETLIST` and `LANE_SYNTH_NETLIST` set to the netlist of `make synth SYNTH_UNITS=lane` |
| Lane unit test on the lane netlist | no failed check | 148,653 checks, 0 failed, without the path metric checks, on the synthesized netlist of the radix-8 lane | `make lane-gate` with the netlist as above |
| Lane started from unknown state, every control output known after reset | no unknown output | 16,277 checks, 0 failed, on the synthesized netlist of the radix-8 lane, and on the RTL in every `make test` | `make lane-xstart`, `make lane-gate-xstart` with the netlist as above |
| Reduced top started from unknown state, every output known after reset | no unknown output | 3,234 checks, 0 failed, on the flat synthesized netlist (962,425 cells), every output port known in each of the 401 cycles after reset, and five registers read back over AXI4-Lite | `make top-gate-xstart` |
| Top-level test on the netlist of the reduced top | no failed check | 38 checks, 0 failed, on the flat synthesized netlist (962,425 cells), with the same ten port signatures as the test `gate` on the RTL | `make top-gate` |
| Reset from random initial state, reduced top | one output signature | one signature from six initial states, with the behavioral RAMs and with the macro models | `make -f dv/tb/tb.mk tb-test`, `tb-test-macro` |
| Line and branch coverage of every RTL file | at least 90 % of each | every file at 90 % or more of both but one, the lowest at 91.3 % of branches (`alf_rr_depunct`, whose expansion network and group alignment moved into `alf_rr_expand` at 100 % and `alf_rr_align` at 94.7 % of branches); the radix-8 lane's files, the CRC and the checker at 100 % of both, the hard-decision store at 94.6 % of branches and the engine controller at 97.2 %; 403 of the 414 covergroup bins hit and 11 excluded with reasons, among them the binary pair blocks of the step-kind cover point, which only the shipped build decodes | `make coverage` |
| Unit proofs | every proof decided | all 10 proof tasks of the 7 proofs decided unbounded, among them the encoder request table bound on the whole encoder and the late-packet table of the stream matcher; the state-metric spread proof of the radix-8 add-compare-select units is not decided and not in the suite (see the known issues) | `make formal` |
| Mutants | every row killed, or proved equivalent and waived (at most two) | 139 of 147 killed, 2 waived with eqy proofs (M49, M56), 6 survivors listed in the known issues (M62 and M94 proven equivalent with eqy, M144, M145, M146 and M148 equivalent by their lines and not proven); the 23 rows of the radix-8 lane, the checker's mod-4 rule, the 128-bit CRC and the hard-decision store's reader are M142 to M164, 19 of them killed, and the four rows of the stream matcher drawn with the 16-bit check word, M166 to M169, are all killed | `make mutants` |
| CI time | under 30 minutes on eight cores, under 90 minutes on two | 26 minutes (1,552 s: test 924 s, coverage 8 s, formal 41 s, mutants 579 s) on the eight cores of an otherwise idle machine, and 95 minutes (5,672 s: test 3,555 s, coverage 8 s, formal 63 s, mutants 2,046 s) pinned to two cores with `taskset` on an otherwise idle machine, over the two-core target (see the known issues); every step passed in both, on a clean clone with an empty HOME | `.ci/run` (the targets of `make ci`) |

The area of the whole decoder is estimated from the unit runs of `make synth`, and no top-level run has measured it. The parts of one engine, each synthesized as its own unit (32 radix-8 lanes of 99,365 cells, two address generators, both stores, the controller, the channel buffers, the extrinsic memory with its bank networks, the metric stacks and the output stage), add up to 3,651,132 cells, and 3,747,104 with the engine top and its box registers, so four engines are about 15 million cells. The rest (scheduler, AXI master, host registers with statistics, rate recovery, loader, four packers, encoder and HARQ combiner) is 820,776 cells by the same runs. By area after synthesis, one engine is 578,283 um² and the rest 138,775 um², among them the encoder with 28,833 um² and its three macros (Synthesis and timing document, section Area against earlier releases).

The top-level tests run in the reduced configuration, except those of `tb-ship` and `tb-ship-harq`, which run in the shipped one. The engine and lane testbenches also cover 32 lanes. A test that is listed in the Known issues document and in `dv/tb/known_failures.tsv` with its count of failed checks is reported without failing the run when it ends with exactly that count, and fails the run with any other outcome.

The mutant table (`dv/mutants/mutants.tsv`) holds deliberate one-line test bugs, drawn by `dv/mutants/draw.sh` across every unit. A row leaves the table for `dv/mutants/dropped.tsv`, with its reason, only when its fault no longer builds or its line is gone. A survivor is waived only as an equivalent fault proven with eqy (`dv/mutants/waived.tsv`), and the survivors that are not waived are listed in `dv/mutants/survivors.tsv` and in the Known issues document.
