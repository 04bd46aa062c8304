Known issues
============

This list holds every feature not yet built, every missed target and every check that fails or has not run, one line and a reason each. Work may land with these open, but a release has all its features and no known data corruption or hang.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
   * - Radix-8 recursions in the engines
     - The lanes take triples, pairs and singles with the exact local SOVA (Code and fixed-point algorithm document, section Radix-8 steps), the descriptor checker applies the mod-4 rule to both codes, and the early-termination check reads 128 bits per cycle, but the engines still present pairs to every block. Not built are the eight extrinsic banks with their bank scheduler, queues, reorder and write buffers, the address generator's three positions per recursion in both domains with the partition of triple blocks, the six-port bank networks, the hard-decision store's eight banks, the even and odd rows of the channel buffers and the loader's placement by row parity, the metric stacks and boundary capture at the step boundaries of a triple block, the controller's step schedule of both kinds, and the triple decode bound in the checker and the lead-time rule. Every block therefore decodes in pairs, in W + 24 cycles per half-iteration, and has the pair decode bound, so the decoded throughput at K = 8,192 stays near 9.6 Gb/s instead of the 12.4 Gb/s that the triple schedule allows, and the assertions of the bank queues (at most 3 entries and 3 cycles of wait, writes drained before the next half-iteration's reads) have nothing to check yet.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best measured figure and reason
   * - Layout of every unit and part with no negative slack at either corner, no route violation and no unrouted net (plain ``make pnr``)
     - Plain ``make pnr`` fails, because 19 of its 44 units and parts have no clean route on the present design. Section Layout without a clean route gives the best run of each.
   * - ``.ci/run`` under 90 minutes on two cores
     - Missed by 5 minutes: 5,672 s (95 minutes) on a clean clone with an empty HOME, pinned to two cores with ``taskset`` on an otherwise idle machine, with every step passed. The test step took 3,555 s, among them the builds of the quick top-level tests (617 s) and of the shipped configuration (600 s), ``engine-test-32`` (852 s) and ``tb-test-macro`` (701 s), and the mutants took 2,046 s for 147 rows. On eight cores of the same machine it passed in 1,552 s, within its target of 30 minutes, and on two cores it stays within the 120 minutes past which a run does not land.
   * - Binary decode at K = 1,024 no slower than release 1.3 (design review RX-2)
     - Not met while the engines present pairs. The soft output of the radix-8 lane takes one cycle more than the radix-4 LLR unit, so every pair half-iteration takes W + 24 cycles against W + 23 in release 1.3, within its bound, and a binary block at K = 1,024 with 32 lanes (N = 32) takes 40 cycles per half-iteration against 39 (``make -f dv/unit/engine/engine.mk engine-test-32``), 2.5 % slower. The triple schedule, which takes S + 20 = 38 cycles at N = 32, removes the gap once the engines take triples.
   * - Encoder throughput of 12 Gb/s below R = 0.176
     - Not met at K = 8,192 with repetition on the 1/3 masks: 384 cycles per block and 11.37 Gb/s at REP = 2 (R = 1/6), 768 cycles and 5.69 Gb/s at REP = 4 (R = 1/12), each exactly the bound of the coded stream (``make -f dv/unit/enc/enc.mk enc-test``). The 128-bit coded stream carries at most 68.2 Gb/s times R, so no rate below 0.176 can reach 12 Gb/s (finding LW-4 of the design review). The target holds at R = 1/3 and 8/9 with REP = 1.

Layout without a clean route
----------------------------

The 25 units and parts that are routed clean are in the Synthesis and timing document, section Layout. The table gives the best run of each of the other 19 and the design that it ran on. Release 1.2 and release 1.3 there mean those releases' RTL, laid out with ``rst_n`` as a false path, so their runs give no recovery or removal figure. The whole decoder, with its 128 lanes, is several million cells and does not fit the 24 GB of one machine, so it is not laid out as one.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Part
     - Best run
   * - ``lane``
     - Present design: passed clock tree synthesis and global route, and the out-of-memory killer ended its detailed route at 15.1 GB, 10 % into the first pass with no violation, while other runs shared the machine. The radix-8 lane before its reset was timed: +261.4 ps of setup slack at the slow corner after global route and no hold violation, and its detailed route did not finish within the time available.
   * - ``engine_top_l8``
     - Present design: the out-of-memory killer ended its detailed route at 11.8 GB, 20 % into the first pass with no violation, while other runs shared the machine. Release 1.3: routed clean, setup +1,104.3 ps at the slow corner, hold +17.3 ps at the fast corner, 34,182 cells, 9,077 um\ :sup:`2`, 43.6 % utilization.
   * - ``boundary_top_l16``
     - Present design: the out-of-memory killer ended its detailed route twice, the second time at 13.2 GB after 57 minutes, while other runs shared the machine. Release 1.3: clock tree synthesis and global route passed with +263.4 ps and no hold violation.
   * - ``rr_expand``
     - Present design: passed clock tree synthesis and global route, left 2,769 violations after its first detailed-route pass, and was stopped in its second pass to free the machine.
   * - ``rr_align``, ``rr_depunct_top``
     - Not laid out.
   * - ``harq_top``
     - Release 1.3: met hold after clock tree synthesis and passed global route with +583.2 ps, and the out-of-memory killer ended its detailed route at 14.7 GB, 80 % into the first pass with 2,855 violations. Its run on the present design was stopped in placement to free the machine's memory.
   * - ``sched_top``
     - Release 1.2: routed clean, setup +398.3 ps, hold +10.2 ps, 52,652 cells, 8,631 um\ :sup:`2`, 52.2 % utilization, with port delays counted from its median flip-flop. Not laid out on the present design.
   * - ``enc_pass2``
     - Release 1.2: routed clean, setup +231.1 ps, hold +20.5 ps, 44,317 cells, 5,869 um\ :sup:`2`, 44.1 % utilization. Not laid out on the present design.
   * - ``enc_buf``
     - Release 1.2: routed clean, setup +458.6 ps, hold +45.0 ps, 45,261 cells, 6,750 um\ :sup:`2`, 41.5 % utilization. Not laid out on the present design.
   * - ``hd_store_top_k2048``
     - Release 1.3, before the 128-bit reader: clock tree synthesis and global route passed with +396.5 ps and no hold violation, and its detailed route left 17,625 violations after the first pass and 10,891 at 60 % of the second, when it was stopped to free memory. Not laid out on the present design.
   * - ``loader_l8``
     - Release 1.3: clock tree synthesis and global route passed with +226.9 ps and no hold violation, and its detailed route left 11,526 violations after the first pass, at up to 14.8 GB, where it was stopped. Not laid out on the present design.
   * - ``boundary_bank``
     - Release 1.3: global route passed with +328.1 ps, and the detailed route was stopped at 19.2 GB with 8,923 violations at 70 % of its first pass. Not laid out on the present design.
   * - ``engine_out``
     - Release 1.2, at 40 % utilization: passed clock tree synthesis and global route, and its detailed route was stopped with 4,104 violations at 20 % of the first pass. Not laid out on the present design.
   * - ``bank_net_read``
     - Present design, at 25 % utilization with a placement density of 0.30 and two tracks between pins: passed clock tree synthesis and global route with no overflow and +332.3 ps. Its detailed route has not run. On release 1.2, with 8-bit elements, its first detailed-route pass left 3,915 violations halfway through at 41 % utilization and 19,183 at its end at 20 %.
   * - ``bank_net_write``
     - Release 1.2, with 8-bit elements: its first detailed-route pass left 3,733 violations at 40 % of the pass at 30 % utilization, and 3,614 halfway through at 20 %, where the out-of-memory killer ended it at 9.5 GB. Not laid out on the present design or with the settings of the read network.
   * - ``metric_stack``
     - Release 1.2: its macros' clock arrives hundreds of picoseconds after its registers' clock. With the port delays counted from one of its registers, setup was met and hold was repaired with 8,330 buffers that detailed placement could not legalize. Without that, hold missed at every macro input by up to 615 ps, and repair stopped at the buffer limit. Not laid out on the present design.
   * - ``chan_buf``
     - Release 1.2: its macros' clock arrives late, as in the metric stack. With wider channels between the macros, setup missed behind the macros' read data by up to 428 ps and hold at their write data by up to 633 ps, and hold repair stopped at the buffer limit with -481 ps left. With narrow channels, detailed placement failed with no row left between the macros. Not laid out on the present design.
   * - ``ext_mem_top``
     - Release 1.2, before the 12-bit elements, with both bank networks as boxes: hold met after clock tree synthesis, and the repair after global route stopped with -35.0 ps left at a class memory's write data. Holding both bank networks, it left hold at -177 ps on its macros' write data and 13,775 congested edges in global route. Not laid out on the present design.

Checks that fail or have not run
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Status
   * - Quick test ``cov_crc_miss`` (``make -f dv/tb/tb.mk tb-test`` and ``tb-test-macro``)
     - Fails one check. The test rebuilds from its seed a block of K = 4,224 at R = 8/9 with 5 iterations at Es/N0 of 5 dB, decoded under the 16-bit CRC of parameter set 0, which completes OK with 358 wrong bits in 287 of its 528 bytes. The design and the model agree on every bit and on the status. Long division of the decoded block by the generator gives its own CRC field (0x7166, against 0x71E7 sent), so this is a chance miss of the 16-bit CRC and not a fault of the check, which agrees with an independent long division on 1,280 random blocks of every K class (``make -f dv/model/model.mk model-test-crc``, which also rebuilds this block). A wrong block passes a 16-bit CRC with a probability of about 2^-16, so a 16-bit CRC alone cannot meet the rule that no bad block is reported good, and a parameter set with a 24-bit CRC lowers that probability to about 2^-24. The test stays in the suite and is listed in ``dv/tb/known_failures.tsv`` with its one failed check, so the run reports it without failing as long as exactly that one check fails, and fails on any other count.
   * - Spread proof of the radix-8 lane (``make lane-formal``)
     - Not decided. A proof of ``alf_acs_r8`` with its branch unit and the step kind free has lemmas for the branch contracts and the candidate bounds, which are decided, but its step tasks stay undecided after 300 s each, so it is not in ``dv/formal``, ``make formal`` runs the other proofs only, and ``make lane-formal`` finds no proof and fails. The same pair bounds, spreads and candidate bounds are asserted in every simulation of the lane (``a_metric_pair_bound``, ``a_metric_spread``, ``a_candidates_close``), and the lane step test checks every step kind against the model.
   * - Gate-level checks of the radix-8 lane on a layout netlist
     - Not run, because the lane has no routed layout (section Layout without a clean route). ``make lane-gate`` (148,653 checks), ``make lane-gate-xstart`` (16,277 checks) and ``make lane-lec`` pass on the synthesized netlist of ``make synth``, given as ``LANE_NETLIST`` and ``LANE_SYNTH_NETLIST`` (Synthesis and timing document, section Gate-level checks). The proof of ``lane-lec`` took 1,277 s of its 1,800 s limit in ABC on a machine shared with other runs.
   * - Recovery and removal after routing
     - The 19 units and parts of section Layout without a clean route have no recovery or removal figure after routing. ``make synth`` gives the recovery slack of every unit after placement, and none is negative (Synthesis and timing document, section Timing after placement).
   * - Coverage of the shipped configuration
     - The shipped build carries no coverage counters, because its 128-lane build is already the longest step of ``make test``. ``engine-test-32`` stands in for the 32-lane engine, and paths that only four engines of 32 lanes reach at the top level are not measured.
   * - Macro variant of the rate recovery unit test
     - Not built. The job RAM of rate recovery (16 words of 484 bits) is above the macro threshold and maps onto register files, but the rate recovery unit test runs only on the behavioral array. The macro variant of the quick top-level tests (``make -f dv/tb/tb.mk tb-test-macro``) runs it on the macro models.
   * - Surviving mutant M62 (``make mutants``)
     - Survives ``harq-test`` and is proven equivalent with eqy (``dv/mutants/prove.sh M62``, 89 s on the shipped combiner with its input slice parts), because at a sum equal to the negative limit the changed compare assigns the same limit. It stays in the table as a listed survivor in ``dv/mutants/survivors.tsv``, because both waivers are taken and a row leaves the table only when it does not build or its line is gone.
   * - Surviving mutant M94 (``make mutants``)
     - Survives ``enc-test`` and is proven equivalent with eqy (``dv/mutants/prove.sh M94``, 650 s), because the fault only narrows the constant 1 of a subtraction in the encoder's second pass from FILL_W + REP_W to FILL_W - REP_W bits, and the constant is extended to the other operand's width either way. It stays in the table as a listed survivor in ``dv/mutants/survivors.tsv``, because both waivers are taken.
   * - Surviving mutant M144 (``make mutants``)
     - Survives ``crc-test``. Its line is the elaboration check of the CRC unit's data width, which generates no logic, so the fault leaves the unit's logic unchanged and no test can catch it. Listed in ``dv/mutants/survivors.tsv``, because both waivers are taken.
   * - Surviving mutant M145 (``make mutants``)
     - Survives ``engine-test``. The fault narrows the window count (1 to 4) of the hard-decision reader's first-slot product to R_W - 2 bits, which hold it exactly, so it is equivalent. An eqy proof on the shipped store did not finish within 20 minutes. Listed in ``dv/mutants/survivors.tsv``.
   * - Surviving mutant M146 (``make mutants``)
     - Survives ``engine-test``. The fault turns the clamp of the reader's first slot from above NUM_SLOTS to at or above it, and at NUM_SLOTS both assign the same value, so it is equivalent. An eqy proof on the shipped store did not finish within 20 minutes. Listed in ``dv/mutants/survivors.tsv``.
   * - Surviving mutant M148 (``make mutants``)
     - Survives ``engine-test``. The fault narrows the row operand of the reader's window-edge sum to R_W - 2 bits, and a cursor row is always below the rows of a window, which that width holds (asserted by ``a_row_in_window``), so it is equivalent in every reachable state. Not proven with eqy. Listed in ``dv/mutants/survivors.tsv``.
   * - Placement of the engine
     - The engine is placed in parts (``make synth``), its top (``engine_top``, 95,972 cells with boxes, +380.5 ps) holding every submodule that has a row of its own as a box. Paths across a box are timed in two parts, each against the 20 % port delay, and never in one piece. The fast corner and hold timing are checked only in the layout runs.
   * - Yosys elaboration of the shipped configuration
     - ``make elab`` checks the reduced configuration (one engine of four lanes), which holds every module of the design. The shipped configuration with 128 lanes is checked by the two linters only, because the Yosys frontend inlines the whole hierarchy.
   * - Coverage exclusions on simulation assertions
     - Branches of ``alf_engine_ctrl``, ``alf_sched_engines``, ``alf_harq_rd`` and ``alf_harq_comb`` are excluded as unreachable (``dv/coverage/exclusions.tsv``) under assertions (``a_check_in_half``, ``a_start_after_done``, ``a_second_not_started``, ``a_cancel_fetched`` and others) that hold in every test but have no formal proof.
   * - Completion-latency proof at the top level
     - Not set up. ``make formal`` proves ordering, progress and ownership properties of single units only.


Weaknesses found
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Detail
   * - Lane area
     - One radix-8 lane is 99,365 cells and 12,529.5 um\ :sup:`2` after synthesis, against 41,931 cells and 5,471 um\ :sup:`2` for the radix-4 lane of release 1.3 (``make synth SYNTH_UNITS=lane``), about 12.7 million cells for 128 lanes. The growth is the 28 comparisons of every state in both add-compare-select units, the 64 path metrics and mask bits in front of each of them and the 64 path sums of each soft-output unit. The Microarchitecture document, section Decoder engine, SISO lane, gives the breakdown.
   * - Rate recovery area
     - 182,100 cells, about two thirds of them in the depuncturing pipeline with its eight scale slices (119,999 cells by its layout parts). A further cut that keeps every bit is not applied: reading the owner jobs for the group output from the job RAM by slot, instead of copying them into the queue of packet owners, would save 1,836 flip-flops by an estimate made on release 1.1, but it changes when intake stalls on a full table.
   * - Scheduler RAMs
     - The descriptor store and the reorder entries are register files, and the snapshots and results are flip-flop arrays. On the scheduler of release 1.0, forcing them onto register files as well cost 59 ps of slack (-78.4 ps against -19.1 ps). That variant has not been run on the present scheduler (+191.9 ps).
   * - Encoder area
     - The encoder is 204,421 cells, of which its three input buffers are 136,299 (45,433 each as the layout part ``enc_buf``). They are built from flip-flops, because each bank of their interleaved copies is below the macro threshold.
   * - HARQ throughput with late write responses
     - With every job combining and storing HARQ, the decoded throughput is 9.82 Gb/s with write responses 200 cycles late (``make -f dv/tb/tb.mk tb-ship-harq``). It has not been measured past 200 cycles on the present design. On release 1.1 it fell below 9 Gb/s between 256 and 320 cycles late (7.70 Gb/s at 320), for a cause that was not found. One likely limit is the 16-entry request queues of the HARQ write path (``+b_latency`` sets the delay).
   * - Unreset stream sources after a reset
     - The 16-bit check word keeps every packet of a request issued before a reset out of the new jobs only while software keeps the EPOCH rule of the Interface document (section Reset): a new EPOCH after every reset, no return to an EPOCH whose packets can still arrive, and a source reset at least once every 256 changes. The block has no guard that holds a queue until EPOCH is written, so software that leaves EPOCH at 0 after a reset lets a held packet be taken by the new request with the same number (finding RC-4 of the design review). An unreset source that still owes packets also fails new requests with INPUT_TIMEOUT, because reset empties the late-packet table and the old beats count toward the new requests' timeouts (RC-2), so you should reset the stream sources with the block.
   * - 16-bit CRC
     - A wrong block passes a 16-bit CRC with a probability of about 2^-16, so a parameter set with a 16-bit polynomial reports about one wrong block in 65,536 wrongly decoded blocks as good (see ``cov_crc_miss`` above). The 24-bit polynomials lower this to about 2^-24.
   * - Overlapping buffers
     - Output and HARQ buffers that overlap, or HARQ buffers whose ranges overlap under different bases, have an undefined outcome and no check (finding HS-12 of the design review). The quick test ``hs12_overlap`` checks that such jobs complete within the latency bound and that clean jobs decode afterwards, but not the memory contents.
   * - Decode bound under output backpressure
     - An engine can start a block late, beyond T(K, I) after its load, when the packer is held back long enough for both hard-decision buffers and the four-entry result queue to fill. The campaign holds the AXI write channels for long stretches and found no violation of the completion-latency bound, in which those held cycles count as H, but no test bounds the start delay itself.
   * - Encoder intake
     - ``job_ready`` also needs room in the encoder's eight-entry completion table, because jobs report in intake order. Eight jobs that fail with an input status behind a block held by coded-stream backpressure therefore hold intake low while a buffer is free, until that block's last beat is accepted.
   * - Rest of an overlong packet
     - The rest of a packet after INPUT_LONG, or after a cut by another TUSER, is drained without the excuse of a late packet, so its beats count toward the next request's timeout. A source that sends a REP = 4 packet for a REP = 1 rate entry can therefore fail the next job with INPUT_TIMEOUT although that job's packet follows at once (finding LP-2 of the design review).
   * - More than four failed requests in a row
     - The stream matcher keeps four failed requests per stream. When a source falls further behind, for example after a fade in which five or more requests time out, the packet of an evicted request is counted as an ordinary drained packet, and with a source at 30 % of the stream rate every later request can time out while jobs keep coming (finding LP-3). The interface asks you to reset the source with the block, or to stop issuing jobs on the stream until the source has sent its backlog.
   * - Completion latency with a raised LEAD_TIME
     - The completion latency bound holds only up to the largest LEAD_TIME that the Interface document gives (section Dispatch, Largest LEAD_TIME), 2,988 cycles in the shipped configuration with write responses within 200 cycles. The block does not limit the register. With LEAD_TIME raised far above it, a job can be assigned to an engine behind a whole block and miss the bound: on release 1.1, with LEAD_TIME at 0xFFFF, one engine with 20 jobs of K = 8,192 and MAX_ITER 4 on one queue missed it by up to about 3,200 cycles. The quick test ``lead_time_max`` runs the worst case of the rule with 200-cycle write responses at its value for one engine of four lanes (2,220 cycles), where its smallest margin is 204 cycles (``make -f dv/tb/tb.mk tb-test``), and on the shipped build at 2,988 cycles it passes with a smallest margin of 373 cycles (``dv/tb/run_tests.sh`` on the build of ``tb-ship``, seed 1). It is not part of ``tb-ship``. The rule leaves out the output stage's wait while an early-termination check reads the hard-decision store, up to K/128 + 6 cycles per check (finding RU-3 of the design review). With write backpressure timed so that the checks of a long next block each stall the output of the block before it, the bound at that LEAD_TIME can be missed by up to 70 cycles per stall. No test times this case.
   * - 4-bit HARQ buffers
     - The 4-bit format rounds a stored sum again in every combining job. Against 8-bit buffers it loses 0.52 dB at FER 1e-2 with eight chase transmissions, and with four transmissions of which the last is saturated with the wrong sign it stays above FER 1e-2 up to 21.75 dB, where the 8-bit buffers cross at 14.9 dB (``make fer FER_WORKERS=2``). Once COUNT has saturated at 255 the dither of each value stays fixed, so further weak transmissions can stop adding. The Code and fixed-point algorithm document, section HARQ storage, names the cases in which the format should not be used.
   * - Duo-binary permutations and the reference masks
     - A duo-binary set that passes both permutation rules can still leave a rate entry undecodable. With the reference R = 8/9 masks, four of the 16 class maps that the rules allow give two code words for every transmitted stream, and three others never decode the reference R = 2/3 masks, although the code has full rank there. The reference permutation S = [3, 13, 27, 5] is among them for every P. The block does not reject these sets, because the failure depends on the rate entry, and the Code and fixed-point algorithm document, section Duo-binary mode, tells you to choose S from the nine class maps that decode every reference rate. The top-level test ``duo_closed_loop`` checks the blocks of the R = 8/9 masks at K = 128 with P = 9 against the model only, for this reason.
   * - Run-time collision check in duo-binary mode
     - The engine's class-memory detector sees only two classes in duo-binary mode, so it catches a set that fails the parity rule but not one that fails only the mod-4 rule, which is the bijection condition. Only the descriptor checker rejects such a set (finding DB-3 of the design review).
   * - Reset release stage
     - The release stage of each unit cannot be seen at the ports, because the Interface document gives three edges only as a lower bound, so a top-level test passes with or without it, and no mutant row lies on it. Its simulation view also holds the output low while its input is low, because Verilator sees no falling edge on an input that starts low from a random initial state. The synthesized stage clears through its flip-flop alone, which the four-state start of the reduced top's netlist (``make top-gate-xstart``) exercises.
   * - Matcher proof and EPOCH
     - The proofs of the stream matcher keep EPOCH constant, so matching across EPOCH values is checked by the unit and top-level simulations only (``sr1_reset_epoch``, ``sr1_reset_epoch_bits`` and the rate-recovery and encoder unit phases of finding CW-1).
   * - Scheduler hazard tests
     - The unit-test cases for the registered HARQ hazard hold also pass on the design before their fix, because dispatch never fires in the cycle after a dispatch. The hold now relies on that rule, which the assertion ``a_dispatch_spaced`` checks in every test, and another assertion checks every dispatched head against the table and the entry being added.
