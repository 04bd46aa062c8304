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
   * - Setup timing at 533 MHz
     - Rate recovery missed by 179 ps on its synthesized netlist, on a path from its input ports through the length check of a last beat to the stream ready (``make synth``). The matcher has since been restructured so that the length count and the timeout compare no longer feed the ready and the table pointers, but it has not been synthesized again, and the remaining path from TUSER through the request match to the ready is estimated at about 25 levels. The channel loader, which missed by 525 ps, now meets timing after placement with +48 ps.

Checks that fail or have not run
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Status
   * - State-metric spread proof (``make lane-formal``)
     - Undecided, so failed. The bounded proof of depth 4 on the add-compare-select unit did not finish in 20 minutes with any solver. The same properties hold as concurrent assertions in every lane test, which is simulation, not proof.
   * - Decode throughput with HARQ combining on every job (``tb-ship-harq``)
     - Fails its own 9 Gb/s check and is not part of ``make test``: 8.21 Gb/s at K = 8,192, R = 8/9, 6 iterations, with every job combining and storing (``throughput_harq``, ``make -f dv/tb/tb.mk tb-ship-harq``), against 9.63 Gb/s without HARQ (``throughput``). The requirements give the 9 Gb/s target without HARQ and ask for the combining figure beside it. A job takes 532 cycles against the 466 that four engines need at this point, which matches the combining rate of the HARQ unit (see Weaknesses found).
   * - Completion latency of a collision found after dispatch
     - The testbench times a job that issues no request from its descriptor read, except a job that fails its HARQ header check. If the block finds ILV_COLLISION of a decode job only after it has waited for an engine, a low-priority queue kept waiting by busier queues would fail this stricter check although its real dispatch meets the bound. No campaign has shown it yet.
   * - Coverage, formal and completion-latency proofs at the top level
     - Not yet set up. The encoder and the HARQ combiner now run at the top level.
   * - Yosys elaboration of the shipped configuration
     - ``make elab`` checks the reduced configuration (one engine of four lanes), which holds every module of the design. The Yosys frontend inlines the whole hierarchy, and the shipped configuration with 128 lanes did not finish in 7 minutes, so it is checked by the two linters only.
   * - Synthesis and timing
     - Every unit is synthesized and timed on its own (``make synth``), most of them after global placement. The engine, the scheduler and rate recovery were timed on their synthesized netlists only, the engine with its lanes as register boxes, and the whole decoder has not been synthesized as one netlist. Nothing has been laid out (``make pnr``), and the fast corner and hold timing have not been checked.
   * - Mutant M35 of the mutant table (``make mutants``)
     - Survives ``enc-test``. The fault lets the encoder's request table take a job when all four of its entries are in use. Every job in the table also holds one of the three input buffers, and a buffer is freed only after its entry, so the table should never hold more than three jobs and the fault should never take effect. The row is waived in the waiver list on this argument, which has not been checked with eqy or a proof, so the waiver does not yet meet the project's rule for equivalent mutants.
   * - Encoder timing
     - The encoder and the HARQ combiner have not been through ``make synth``. The paths of the encoder most at risk at 533 MHz are the packing stage (a 96-bit shift by up to 127 places into a 256-bit accumulator, in one cycle), the interleaved read (three-way table select, then a 32-to-1 bank select for each step) and the row computation of the 32 banks.

Weaknesses found
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Detail
   * - Lane area
     - One lane is 37,614 cells after a flat synthesis and 42,509 with its submodules kept, about 4.8 million cells for 128 lanes, and the two LLR units are 56 % of it. None of the cuts has been applied. The Synthesis and timing document, section Lane area, gives the breakdown and four cuts that keep every output bit.
   * - RAM macro read data
     - The macro mapping of the RAM wrappers has not been simulated. A macro's read data is only defined in the cycle after a read, while the behavioral array holds it, and the users have not been checked for reading it later.
   * - Decode bound under output backpressure
     - An engine can start a block late, beyond T(K, I) after its load, when the packer is held back long enough for both hard-decision buffers and the four-entry result queue to fill. The campaign holds the AXI write channels for long stretches and found no violation of the completion-latency bound, in which those held cycles count as H, but no test bounds the start delay itself.
   * - HARQ combining rate
     - A combining and storing job at K = 8,192 takes 414 cycles against the 384 of its source beats (0.93 beats per cycle, ``make -f dv/unit/harq/harq.mk harq-test``). The end mark of each job waits until its last 16 sums are written and their response has returned, and the next job's groups wait behind it. Requesting the last burst ahead of its data would shorten this, but would let a stalled input hold the shared write data channel.
   * - HARQ source of a failed job
     - The source of a combining job is read in full even when the job fails in its input or on a bus error, and the beats it did not use are discarded. This costs read bandwidth and delays the report of the failed job until the last of those reads has returned.
   * - HARQ header write behind reads
     - The invalidating header write of a storing job waits until every header read queued before it has returned, so a storing job behind a combining job leaves the header stage one read latency plus one write round trip after it arrived, even when the two buffers differ.
   * - Packer during a HARQ commit
     - The output packer takes no new result from its engine between the output of a storing job and the hand-over of its committing header write, which is one write round trip per storing job.
   * - Encoder intake
     - ``job_ready`` also needs room in the encoder's eight-entry completion table, because jobs report in intake order. Eight jobs that fail (ILV_COLLISION or an input status) behind a block held by coded-stream backpressure therefore hold intake low while a buffer is free, until that block's last beat is accepted.
   * - Stream timeouts of the two matchers
     - Both streams count INPUT_TIMEOUT ready cycles without a beat, and a beat in the last of them is taken. The bit stream fails the job in that cycle with ``s_bit_tready`` still high, while the LLR stream lowers ``s_llr_tready`` for one cycle after it and fails the job there. Which jobs pass or time out is the same, and both behaviours meet the interface specification. The bit-stream matcher is a sibling of the LLR-stream matcher rather than the same module, so a fix in one must be carried to the other.
   * - Scheduler hazard tests
     - The unit-test cases for the registered HARQ hazard flag also pass on the design before its fix, because dispatch never fires in the cycle after a dispatch. They guard the fix against a later change of that timing, and the dispatch assertion checks every dispatched head against the table.
