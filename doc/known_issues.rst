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
   * - Lane-level testbench dependence
     - The host-register test takes the timing of counter clears from internal signals, and the scheduler test reads one internal count. Their expected values are computed independently.
