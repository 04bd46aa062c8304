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
   * - HARQ combiner
     - Not built. A descriptor with HARQ_COMBINE or HARQ_STORE set completes with DESC_INVALID, and the HARQ client slots of the AXI master stay idle. Design-review finding DR-4 is therefore not covered.
   * - Encoder
     - Not built. An encode descriptor completes with DESC_INVALID, ``bit_req_valid`` and ``m_cod_tvalid`` stay low, and the bit stream is accepted and dropped. Findings DR-7 and SR-4 are not covered, and the 12 Gb/s encoder target is not measured.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best measured figure and reason
   * - Fixed-point loss at R = 8/9
     - 0.417 dB against 0.2 dB at FER 1e-2 (``make fer``). R = 1/3 meets it at 0.138 dB. The loss comes from the 32-step windows that M = min(32, K/32) gives at K = 1,024: with one window the loss is about 0.05 dB. A model study of a 16-step warm-up before every window, started from the previous iteration's metrics, measured 0.144 dB at R = 8/9 and 0.014 dB at R = 1/3, at a cost of 8 cycles per half-iteration (9.37 Gb/s at the throughput point by the decode-bound formula). The engine does not have the warm-up yet.
   * - 9 Gb/s decode throughput
     - Not measured at the top level. The shipped configuration (4 engines of 32 lanes) takes over an hour to build in Verilator, because it generates code for each of the 128 lane instances, so the ``throughput`` test has not run. The engine testbench measures 1,717 cycles per K = 8,192 block at 6 iterations (``make -f dv/unit/engine/engine.mk engine-test-32``), which would give 10.2 Gb/s with four engines if the front end keeps them fed.
   * - Setup timing at 533 MHz
     - The channel loader misses by 525 ps after placement and rate recovery by 179 ps on its synthesized netlist, both on paths from their input ports (``make synth``). The proposed pipelining is in the Synthesis and timing document, section Failing paths.

Checks that fail or have not run
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Status
   * - State-metric spread proof (``make lane-formal``)
     - Undecided, so failed. The bounded proof of depth 4 on the add-compare-select unit did not finish in 20 minutes with any solver. The same properties hold as concurrent assertions in every lane test, which is simulation, not proof.
   * - Top-level tests in the shipped configuration (``make tb-ship``)
     - Not run, for the build time given above.
   * - Seeded campaign of 2,000 jobs (``make tb-campaign``)
     - Not run. The quick suite runs a shorter random campaign on a fixed seed.
   * - Coverage, formal and completion-latency proofs at the top level
     - Not yet set up. They join CI once the encoder and the HARQ combiner run at the top level.
   * - Yosys elaboration of the shipped configuration
     - ``make elab`` checks the reduced configuration (one engine of four lanes), which holds every module of the design. The Yosys frontend inlines the whole hierarchy, and the shipped configuration with 128 lanes did not finish in 7 minutes, so it is checked by the two linters only.
   * - Synthesis and timing
     - Every unit is synthesized and timed on its own (``make synth``), most of them after global placement. The engine, the scheduler and rate recovery were timed on their synthesized netlists only, the engine with its lanes as register boxes, and the whole decoder has not been synthesized as one netlist. Nothing has been laid out (``make pnr``), and the fast corner and hold timing have not been checked.

Weaknesses found
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Detail
   * - Lane area
     - One lane is 37,614 cells after a flat synthesis, about 4.8 million cells for 128 lanes, and the two LLR units are 56 % of it. The Synthesis and timing document, section Lane area, gives the breakdown and four cuts that keep every output bit.
   * - RAM macro read data
     - The macro mapping of the RAM wrappers has not been simulated. A macro's read data is only defined in the cycle after a read, while the behavioral array holds it, and the users have not been checked for reading it later.
   * - Decode bound under output backpressure
     - An engine can start a block late, beyond T(K, I) after its load, when the packer is held back long enough for both hard-decision buffers and the four-entry result queue to fill. This has not been tested with heavy backpressure.
   * - Lane-level testbench dependence
     - The host-register test takes the timing of counter clears from internal signals, and the scheduler test reads one internal count. Their expected values are computed independently.
