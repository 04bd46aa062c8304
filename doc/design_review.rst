Design review
=============

The architecture was reviewed twice before design work, by reviewers who had only the requirements and the plan. Each finding below held for the plan. The plan and this specification were changed as the fix column says, and the last column names the test or run that covers the finding. Whether each test passes is kept in the known-issues list.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - One long job on queue 0 while 16 or more later jobs of the queue complete. The 17th overruns the 16-entry reorder buffer, so a completion is lost, duplicated or misordered.
     - critical
     - A descriptor leaves its queue only with a free reorder entry and a reserved completion slot.
     - Top-level test ``dr1_reorder`` (one long job, then 40 short and malformed jobs on one queue).
   * - DR-2
     - A timed-out job's late packet is taken as the next job's input (same tag), which may report OK with another job's data. With no timeout an unanswered request stalls the stream.
     - critical
     - Block-assigned request IDs with a check word on TUSER, oldest-first matching, draining of unknown IDs, and a timeout that cannot be switched off.
     - Top-level tests ``input_skip``, ``input_late``, ``input_unknown`` and ``input_unanswered``.
   * - DR-3
     - CRC length 16 with polynomial 0. An all-erasure block decodes to zeros and passes the CRC.
     - critical
     - The checker rejects a CRC length above 0 with polynomial bit 0 clear (PSET_INVALID).
     - Top-level test ``dr3_crc_poly`` and the model self test.
   * - DR-4
     - A truncated retransmission overwrites the stored HARQ buffer in place, so the earlier transmissions are lost.
     - major
     - Separate source and destination buffers, and a commit only after a good decode.
     - HARQ unit test (``make -f dv/unit/harq/harq.mk harq-test``): failed end marks mid-job and before the packet, bus errors, reset in mid-job, and the source checked unchanged. Top-level test ``harq_dr4`` once HARQ descriptors are accepted.
   * - DR-5
     - A permutation that is not contention-free commits HARQ data before the collision is found.
     - major
     - Commit at the end of a good decode, a coprime check in the checker, and the run-time collision detector before any output.
     - Engine case ``collision``, top-level tests ``ilv_collision`` and ``p_not_coprime``.
   * - DR-6
     - With early termination on, the first iteration is compared with the previous block's decisions and the block stops one iteration early.
     - major
     - Stable is forced false in every block's first iteration.
     - Engine cases ``et-after-reset`` and ``et-same-again``, top-level test ``dr6_et``.
   * - DR-7
     - Encoder pass 2 needs a natural and an interleaved read of one bank in one cycle.
     - major
     - Encoder input banks with two read ports or a second copy.
     - Encoder unit test (``make -f dv/unit/enc/enc.mk enc-test``), its reference interleaver and throughput phases.
   * - DR-8
     - The producer index moves when the completion write is issued, so the host reads a stale record.
     - major
     - CQ_PROD and the interrupt follow the record's own write response.
     - Top-level test ``dr8_slow_bresp``.
   * - DR-9
     - A 16-beat burst from a HARQ buffer at base + 64 crosses a 4 KB boundary.
     - major
     - The AXI master splits every request at 4 KB boundaries.
     - Assertion in the testbench memory model (every top-level test) and the AXI master unit test.
   * - DR-10
     - HARQ combining on every job at K = 8,192 and R = 8/9 through one staging buffer gives 8.5 Gb/s.
     - major
     - Two staging buffers, HARQ reads issued ahead, and the target measured without combining.
     - Throughput test ``throughput`` (without combining).
   * - DR-11
     - All-saturated inputs push the radix-4 candidate spread beyond a 10-bit modulo range.
     - minor
     - The state-metric width follows from the spread bound (12 bits, see the algorithm specification).
     - Lane proof ``lane-formal`` (undecided, see the known issues), the lane test with saturated opposite-sign inputs, and the spread assertions of the lane.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - A packet that stops mid-block without TLAST is never timed out, and a packet whose TUSER changes mid-block is completed with the next job's beats.
     - critical
     - The timeout restarts on every beat of the packet, and a TUSER change ends the packet (INPUT_SHORT for its job).
     - Rate-recovery unit test, top-level tests ``input_stall`` and ``input_tuser_change``.
   * - SR-2
     - A packet labeled with a later outstanding ID fails two jobs and decodes as a third, which reports OK with another job's data.
     - critical
     - Each request carries a check word (from EPOCH and the ID) that TUSER must repeat.
     - Top-level test ``input_mislabel``.
   * - SR-3
     - The parameter set is checked at prefetch but copied at dispatch, so a set rewritten in between reaches the job unchecked.
     - major
     - The set is copied into the job when its check starts, and only the copy is used.
     - Top-level test ``pset_rewrite``.
   * - SR-4
     - A lost encoder input packet blocks its queue forever.
     - major
     - The bit stream follows the same ID, check word, length and timeout rules.
     - Encoder unit test, its stall, timeout sweep and protocol-error phases, and the top-level test ``enc_stall`` (a request never answered).
   * - SR-5
     - After a reset, packets meant for requests from before it are decoded as new jobs.
     - major
     - EPOCH is part of the check word, and software writes a new EPOCH after reset.
     - Top-level test ``reset_traffic``.
   * - SR-6
     - The lead-time rule ignores a job assigned to an engine but not started, so a short job waits behind a long one beyond the completion bound.
     - major
     - The remaining time of an engine includes the full bound of every assigned job that has not started.
     - Top-level test ``lead_time``.
