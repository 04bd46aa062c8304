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
   * - None
     - Every unit of the requirements is built and runs at the top level.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best measured figure and reason
   * - Layout of the lane (``make pnr PNR_UNITS=lane``)
     - Not finished, so no routed figure. The first run, on the lane before its area cuts, stopped in clock tree synthesis when hold repair reached the flow's buffer limit (8,651 buffers, worst hold -64 ps at the fast corner), because every lane input had a minimum delay of 0 against the ideal port clock. With a 120 ps minimum input delay (Synthesis and timing document, section Layout) the second run passed clock tree synthesis with 4,528 hold buffers and global route, and had 2,040 route violations at the halfway point of the first detailed-route pass after 70 minutes, when it was stopped. A third run, on the lane with its area cuts, passed clock tree synthesis and global route but did not finish detailed route in the time available.

Checks that fail or have not run
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Status
   * - Quick test ``cov_sweep`` (``make -f dv/tb/tb.mk tb-test`` and ``tb-test-macro``)
     - Fails one check. A block of K = 4,224 at R = 8/9 with 5 iterations at Es/N0 of 5 dB, decoded under the 16-bit CRC of parameter set 0, completes OK with 358 wrong bits in 287 of its 528 bytes. The design and the model agree on every bit and on the status. Long division of the decoded block by the generator gives its own CRC field (0x7166, against 0x71E7 sent), so this is a chance miss of the 16-bit CRC and not a fault of the check, which agrees with an independent long division on 1,280 random blocks of every K class (``make -f dv/model/model.mk model-test-crc``, which also rebuilds this block). A wrong block passes a 16-bit CRC with a probability of about 2^-16, about 0.2 % per quick run with its 130 failed blocks. A 16-bit CRC alone therefore cannot meet the rule that no bad block is reported good, and a parameter set with a 24-bit CRC lowers that probability to about 2^-24. The test stays in the suite and is listed in ``dv/tb/known_failures.tsv``, which reports it without failing the run.
   * - Coverage of the shipped configuration
     - The shipped build carries no coverage counters, because its 128-lane build is already the longest step of ``make test``. ``engine-test-32`` stands in for the 32-lane engine, and paths that only four engines of 32 lanes reach at the top level are not measured.
   * - Surviving mutant M69 (``make mutants``)
     - Survives ``engine-test`` and ``engine-test-32`` and is listed with its reason in ``dv/mutants/survivors.tsv``, which the run reports without failing. The fault stops zeroing lane m of a rotated channel row in a block of m windows, a lane whose step valids stay low and whose outputs are masked before every memory write. This is argued and not proven, and it cannot be waived, because both waivers are taken (M49 and M56, each with a finished eqy proof).
   * - Gate-level lane test on the routed netlist (``make lane-gate``)
     - Not run, because no lane layout finished detailed route. The test passes on the synthesized netlist of the lane before its area cuts.
   * - Reset from unknown state in four-state simulation
     - Run on the lane only. ``make lane-xstart`` (in ``make test``) and ``make lane-gate-xstart`` start the lane RTL and its netlist from unknown state in Icarus and find no unknown control output after reset (16,222 checks each). The reduced top is not run in four-state simulation, because Icarus cannot read the RTL packages or the class-based testbench. At the top level, ``tb-test`` runs smoke from six random two-state initial states of every register and requires one output signature (Test plan, section Reset), which never shows an unknown value.
   * - Synthesis and timing
     - Every unit except the engine and the HARQ combiner is timed after global placement (``make synth``). The engine was timed on its synthesized netlist only, before its hard-decision and boundary stores were changed, and has not been synthesized since. The HARQ combiner has not been synthesized with its present schedule. The channel loader was not timed again after its stalled row was made to read again in every cycle. The fast corner and hold timing have been checked only in the lane layout runs.
   * - Timing between units (``make synth-top``)
     - Timed once, on the synthesized netlist of the top with the engines and the HARQ combiner as register boxes, without placement. Every pair of units has at least +124 ps except the path from each engine's ``ld_ready`` register to the channel loader's ``stage_row`` registers, at -2,516 ps in 7 levels, which points at unbuffered fanout in the loader. It has not been timed after placement or fixed (Synthesis and timing document, section Timing between units).
   * - Yosys elaboration of the shipped configuration
     - ``make elab`` checks the reduced configuration (one engine of four lanes), which holds every module of the design. The Yosys frontend inlines the whole hierarchy, and the shipped configuration with 128 lanes did not finish in 7 minutes, so it is checked by the two linters only.
   * - Completion latency of a collision found after dispatch
     - The testbench times a job that issues no request from its descriptor read, except a job that fails its HARQ header check. If the block finds ILV_COLLISION of a decode job only after it has waited for an engine, a low-priority queue kept waiting by busier queues would fail this stricter check although its real dispatch meets the bound. No campaign has shown it yet.
   * - Completion-latency proof at the top level
     - Not set up. ``make formal`` proves ordering, progress and ownership properties of single units only.
   * - CI time on two cores
     - Not measured under ``taskset``. The figure in the README is estimated from the processor time of a run on the eight-core machine.

Weaknesses found
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Detail
   * - Lane area
     - One lane is 33,341 cells and 4,528 um\ :sup:`2` with its submodules kept (42,509 cells before the four area cuts), about 4.3 million cells for 128 lanes. The Synthesis and timing document, section Lane area, gives the breakdown.
   * - Rate recovery area
     - 215,029 cells, 62 % of them in the depuncturing pipeline. Three cuts that keep every bit are proposed in the Synthesis and timing document, section Rate recovery area, and none is applied.
   * - Scheduler RAMs
     - The four RAMs of the scheduler are flip-flop arrays (69,747 of its 109,824 cells). On register files it shrank to 60,409 cells but missed timing by 183.5 ps, because the dispatch nets then also drive the macro read pins. Registering the read address at dispatch would let it use them.
   * - Encoder area
     - 135,135 of the encoder's 199,463 cells are the interleaved copies of its three input buffers, built from flip-flops because each bank is below the macro threshold.
   * - Overlapping buffers
     - Output and HARQ buffers that overlap, or HARQ buffers whose ranges overlap under different bases, have an undefined outcome and no check (finding HS-12 of the design review).
   * - Decode bound under output backpressure
     - An engine can start a block late, beyond T(K, I) after its load, when the packer is held back long enough for both hard-decision buffers and the four-entry result queue to fill. The campaign holds the AXI write channels for long stretches and found no violation of the completion-latency bound, in which those held cycles count as H, but no test bounds the start delay itself.
   * - Encoder intake
     - ``job_ready`` also needs room in the encoder's eight-entry completion table, because jobs report in intake order. Eight jobs that fail (ILV_COLLISION or an input status) behind a block held by coded-stream backpressure therefore hold intake low while a buffer is free, until that block's last beat is accepted.
   * - Scheduler hazard tests
     - The unit-test cases for the registered HARQ hazard flag also pass on the design before its fix, because dispatch never fires in the cycle after a dispatch. They guard the fix against a later change of that timing, and the dispatch assertion checks every dispatched head against the table.
