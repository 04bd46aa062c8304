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

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best measured figure and reason
   * - 9 Gb/s decode throughput
     - Not measured at the top level. The shipped configuration (4 engines of 32 lanes) takes over an hour to build in Verilator, because it generates code for each of the 128 lane instances, so the ``throughput`` test has not run. The engine testbench measures 1,813 cycles per K = 8,192 block at 6 iterations (``make -f dv/unit/engine/engine.mk engine-test-32``), which would give 9.63 Gb/s with four engines if the front end keeps them fed.
   * - Decode throughput with HARQ combining
     - Not measured. ``throughput_harq`` (``make -f dv/tb/tb.mk tb-ship-harq``) needs the HARQ combiner, and its descriptors complete with DESC_INVALID until then. It is not part of ``make test``.

Checks that fail or have not run
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Status
   * - State-metric spread proof (``make lane-formal``)
     - Undecided, so failed. The bounded proof of depth 4 on the add-compare-select unit did not finish in 20 minutes with any solver. The same properties hold as concurrent assertions in every lane test, which is simulation, not proof.
   * - Encoder and HARQ top-level tests (``enc_*`` and ``harq_*`` in ``make tb-test``)
     - Fail until the encoder, the HARQ combiner and their dispatch are built, because the block still rejects their descriptors with DESC_INVALID. ``desc_checks`` fails for the same reason, since its encode and HARQ descriptors are now valid.
   * - Top-level tests in the shipped configuration (``make tb-ship``)
     - Not run, for the build time given above.
   * - Seeded campaign of 2,000 jobs (``make tb-campaign``)
     - Not run. The quick suite runs a shorter random campaign on a fixed seed.
   * - Reset from a random initial state (``tb-test``, smoke from initial-state seeds 2 to 6)
     - Fails. From the random initial state of each of these seeds, the ``a_reset_quiet`` assertion of ``alf_host_regs`` or of ``alf_out_packer`` fails at the first clock edge while ``rst_n`` is low, and the run stops. The testbench's own check of the ports in reset passes in the same runs, so the fault lies in an internal signal that the assertion watches, or in the assertion. Seed 1, on which every other test runs, passes, and the campaigns start from its initial state.
   * - Statistics registers in the campaign (``tb-campaign``, ``tb-ship``)
     - Fails. The campaign reads the 64-bit event counters at 0x200 + 0x40*q, which the statistics block does not have yet, so every read returns SLVERR. Every other check of the campaign runs.
   * - HARQ and encode jobs in the campaign
     - Not drawn. Their kinds (combine, store, header mismatch, HARQ bus error, encode, encode input fault) have weight 0 in the campaign's weight table until the HARQ combiner and the encoder are built, so HARQ_MISMATCH is never drawn.
   * - Coverage, formal and completion-latency proofs at the top level
     - Not yet set up. They join CI once the encoder and the HARQ combiner run at the top level.
   * - Yosys elaboration of the shipped configuration
     - ``make elab`` checks the reduced configuration (one engine of four lanes), which holds every module of the design. The Yosys frontend inlines the whole hierarchy, and the shipped configuration with 128 lanes did not finish in 7 minutes, so it is checked by the two linters only.
   * - Synthesis and timing
     - Only one lane and one rotation network were taken through the stock flow, to global placement and global route (``make synth-lane``, ``make synth-bank-net``). The full design has not been synthesized (``make synth``) or laid out (``make pnr``), and the other units are not timed.
   * - Encoder timing
     - Not synthesized. The paths most at risk at 533 MHz are the packing stage (a 96-bit shift by up to 127 places into a 256-bit accumulator, in one cycle), the interleaved read (three-way table select, then a 32-to-1 bank select for each step) and the row computation of the 32 banks.

Weaknesses found
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Detail
   * - Lane area
     - One lane is 37,614 cells after synthesis, about 4.8 million cells for 128 lanes. The path-metric arrays of the LLR units are the first place to cut.
   * - Decode bound under output backpressure
     - An engine can start a block late, beyond T(K, I) after its load, when the packer is held back long enough for both hard-decision buffers and the four-entry result queue to fill. This has not been tested with heavy backpressure.
   * - HARQ combining rate
     - A combining and storing job at K = 8,192 takes 414 cycles against the 384 of its source beats (0.93 beats per cycle, ``make -f dv/unit/harq/harq.mk harq-test``). The end mark of each job waits until its last 16 sums are written and their response has returned, and the next job's groups wait behind it. Requesting the last burst ahead of its data would shorten this, but would let a stalled input hold the shared write data channel.
   * - HARQ source of a failed job
     - The source of a combining job is read in full even when the job fails in its input or on a bus error, and the beats it did not use are discarded. This costs read bandwidth, and these reads can continue after the job has completed.
   * - Packer during a HARQ commit
     - The output packer takes no new result from its engine between the output of a storing job and the hand-over of its committing header write, which is one write round trip per storing job.
   * - Encoder intake
     - ``job_ready`` also needs room in the encoder's eight-entry completion table, so a long run of jobs that fail with ILV_COLLISION behind a block held by coded-stream backpressure can hold intake low while a buffer is free.
