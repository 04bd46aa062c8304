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
     - HARQ unit test (``make -f dv/unit/harq/harq.mk harq-test``): failed end marks mid-job and before the packet, bus errors, reset in mid-job, and the source checked unchanged. Top-level tests ``harq_dr4`` and ``harq4_dr4``.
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
     - Encoder unit test (``make -f dv/unit/enc/enc.mk enc-test``), its reference interleaver and throughput phases, and the top-level test ``enc_throughput`` (257 cycles per K = 8,192 block at R = 1/3 and 8/9).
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
     - The spread and candidate assertions of the add-compare-select units in every lane simulation, the all-saturated opposite-sign cases of the lane test and the lane step test (``make -f dv/unit/lane/lane.mk lane-test lane-step-test``). The unbounded proof of release 1.3 covered the radix-4 units, and the proof of the radix-8 units is not decided yet (Known issues document).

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
   * - R2-1
     - A packet that stops mid-block without TLAST is never timed out, and a packet whose TUSER changes mid-block is completed with the next job's beats.
     - critical
     - The timeout restarts on every beat of the packet, and a TUSER change ends the packet (INPUT_SHORT for its job).
     - Rate-recovery unit test, top-level tests ``input_stall`` and ``input_tuser_change``.
   * - R2-2
     - A packet labeled with a later outstanding ID fails two jobs and decodes as a third, which reports OK with another job's data.
     - critical
     - Each request carries a check word (from EPOCH and the ID) that TUSER must repeat.
     - Top-level test ``input_mislabel``.
   * - R2-3
     - The parameter set is checked at prefetch but copied at dispatch, so a set rewritten in between reaches the job unchecked.
     - major
     - The set is copied into the job when its check starts, and only the copy is used.
     - Top-level test ``pset_rewrite``.
   * - R2-4
     - A lost encoder input packet blocks its queue forever.
     - major
     - The bit stream follows the same ID, check word, length and timeout rules.
     - Encoder unit test, its stall, timeout sweep and protocol-error phases, and the top-level test ``enc_stall`` (a request never answered).
   * - R2-5
     - After a reset, packets meant for requests from before it are decoded as new jobs.
     - major
     - EPOCH is part of the check word, and software writes a new EPOCH after reset.
     - Top-level test ``reset_traffic``.
   * - R2-6
     - The lead-time rule ignores a job assigned to an engine but not started, so a short job waits behind a long one beyond the completion bound.
     - major
     - The remaining time of an engine includes the full bound of every assigned job that has not started.
     - Top-level test ``lead_time``.

Review of the window warm-up
----------------------------

The window warm-up changed the engine's schedule, so the changed specification was reviewed again in the same way. The reviewer traced every lane, cycle, row, class and rotation of the warm-up for K = 128, 256, 384, 640, 1,024, 1,152, 2,048 and 3,200 at 4 and 32 lanes, with every odd P below 200 that is coprime with K, and found no fault that changes bits. Two wordings allowed a second reading.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WR-1
     - The hand-over of captured boundary vectors was described as a rotation by r lanes without its modulus. A ring over all 32 lanes gives lane 0 the vector of lane 31 at K = 384 (M = 12), which this block never wrote.
     - minor
     - The specification gives the hand-over as a formula: lane j takes the forward vector of lane (j - r) mod M and the backward vector of lane (j + r) mod M.
     - Engine cases ``k384-m12`` (8 iterations) and ``k640-m20`` (4 iterations) after K = 1,024 blocks on the same engine (``make -f dv/unit/engine/engine.mk engine-test-32``), bit-exact with the model.
   * - WR-2
     - The decode bound T(K, I) used M without defining it, so a checker that took M as the lane count computed 872 cycles instead of 1,320 at K = 128 and I = 16.
     - minor
     - The interface specification defines M = min(L, K/32) with L from CONFIG.
     - The completion-latency check of the top-level scoreboard, which computes T from CONFIG in every test.

Review of the HARQ combiner, the encoder and the scheduler changes
------------------------------------------------------------------

The HARQ combiner, the encoder and the scheduler's HARQ and encode dispatch were reviewed in the same way before they were merged. Each finding below held for the text the reviewer had, and was fixed as the fix column says.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HR-1
     - The HARQ hazard flag of a queue head is registered. A combining head that reaches an empty queue in the cycle after a STORE to its source was dispatched uses a flag computed for the empty head, and can combine with a buffer that is being written. A STORE head can enter a full table the same way.
     - critical
     - A HARQ head leaves only when its flag was computed for that head after the last table addition, and an assertion compares every dispatched head with the table in the dispatch cycle.
     - Scheduler unit test, hazard cases around a STORE dispatch and a filling table (``make -f dv/unit/sched/sched.mk sched-test``), and the assertion on every dispatch.
   * - HR-2
     - The texts disagreed on whether a job that fails before its packet gets an end mark. Without one, ``alf_harq`` pairs the next job's groups with the failed job's source.
     - critical
     - Every job gets exactly one end mark from rate recovery, stated once, and ``alf_harq`` asserts that every group and end mark belongs to the job at the head of its queue.
     - HARQ unit test, INPUT_LABEL and INPUT_TIMEOUT before the first group for every flag combination, each followed by a job without flags (``make -f dv/unit/harq/harq.mk harq-test``).
   * - HR-3
     - Rate recovery reported a HARQ job's input failure at once, while the job's source reads and destination writes were still under way, so they continued after its completion and after its hazard entry was released.
     - major
     - Rate recovery puts the failure in the end mark of a HARQ job, and ``alf_harq`` reports it after every read and write response of the job has returned.
     - HARQ unit test with write responses at least 600 cycles late and a monitor that ties every burst to its job, and the top-level scoreboard's check that no HARQ access follows its job's completion.
   * - HR-4
     - A job that fails before input, queued behind a job still waiting for its input, cannot complete within 4,000 cycles plus T_I of its own dispatch, because completions are written in ring order.
     - major
     - The latency bound is measured from the latest of the job's own reference point and the input end of every earlier job of its queue still in flight.
     - The completion-latency check of the top-level scoreboard in every test and in the campaign.
   * - HR-5
     - A held coded stream delays the completion of an encode job and of every later job of its queue without limit, and MAX_ITER of an encode job, which is ignored, entered T_I.
     - major
     - Held cycles of the coded stream count in H, and an encode job's own bound is 0.
     - The completion-latency check of the top-level scoreboard, with coded-stream backpressure in ``enc_backpressure`` and in the campaign.
   * - HR-6
     - A block whose coded length is a multiple of 128 bits might leave its last full beat before the flush cycle, with no TLAST.
     - major
     - No fault in the design: the beat that completes the block carries TLAST. Assertions now check exactly one TLAST per block and the last beat's bit count.
     - Encoder unit test, full-beat blocks at K = 1,024 and 8,192 at the three reference rates with and without backpressure (``make -f dv/unit/enc/enc.mk enc-test``).
   * - HR-7
     - The interface and the microarchitecture disagreed on the status of a job with both an input failure and a HARQ bus error.
     - major
     - An input failure always decides the status.
     - HARQ unit test, read and write errors before, during and after an input failure.
   * - HR-8
     - The interface said a job whose header check fails writes nothing, while the header stage writes the destination header invalid.
     - major
     - A storing job writes its destination header invalid whatever its header check finds, and the interface says so.
     - Top-level test ``harq_mismatch``, which expects the invalid destination header.
   * - HR-9
     - A combine-only job reading buffer A and a later STORE job writing A race between the header read and the invalidating write on two AXI IDs.
     - minor
     - A header write is issued only after every earlier header read has returned.
     - HARQ unit test, a memory that serves the write before the read, and the assertion on the header stage.
   * - HR-10
     - "A reset leaves the destination header invalid" is false between the commit response and the completion record.
     - minor
     - After a failure or a reset the destination must be treated as invalid. Its header is then invalid, a complete commit of the job, or its previous contents after an error on the invalidating write.
     - Wording. The top-level test ``harq_reset`` checks the destination after a reset in mid-combine.
   * - HR-11
     - Two texts gave different release points for the HARQ hazard (the completion record or the scheduler's report).
     - minor
     - The hazard is released at the scheduler's report of the STORE job, which follows its commit response, stated once.
     - Scheduler unit test hazard cases and top-level test ``harq_order``.
   * - HR-12
     - Chase combining of unclipped inputs reported clipped sums in CLIP_COUNT, and so in the inputs-clipped statistic.
     - minor
     - CLIP_COUNT counts the inputs clipped by rate recovery only.
     - HARQ unit test with saturating sums and the model self test.
   * - HR-13
     - The encoder lowered its stream ready one cycle before its timeout fired, unlike the rule of the interface.
     - minor
     - The bit-stream timeout fires in the INPUT_TIMEOUT-th ready cycle without a beat, and a beat offered in that cycle wins.
     - Timeout sweeps around INPUT_TIMEOUT = 1, 2 and 4 in the encoder and rate-recovery unit tests.
   * - HR-14
     - The three texts gave different register maps, LEAD_TIME reset values and read limits.
     - major
     - One map (the 64-bit statistics), LEAD_TIME 1,632 and 16 reads in flight per read client.
     - Top-level test ``regs`` and the AXI master unit test.

Review of the HARQ schedule change
----------------------------------

The schedule that lets HARQ end marks leave before their sum responses, sends store outcomes to the packers, cancels the source reads of a failed job and commits between packer results was reviewed in the same way, from the requirements and the changed specification. Each finding below held for that text.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HS-1
     - A storing job at K = 8,192 and MAX_ITER = 16 whose first sum write returns SLVERR decodes before it reports BUS_ERROR, about 4,500 cycles after its last input beat, while the latency rule gave it no decode bound.
     - major
     - A job keeps its own bound when it completes with BUS_ERROR from a write of its output, its sums or its committing header.
     - Completion-latency check of the top-level scoreboard in ``harq_dr5``, ``harq_bus_error`` and the campaign, whose destination write errors count the job's bound.
   * - HS-2
     - A packer issues its 16-beat output request as soon as it takes a result and then fills it at one beat per eight cycles, so the shared write data channel is held for about 128 cycles per block, ahead of the HARQ sums.
     - major
     - The packer requests every output beat and the header as one-beat bursts, each only when the beat is complete.
     - Output packer unit test, which fails a write request offered without its data beat, and ``throughput_harq`` (``make -f dv/tb/tb.mk tb-ship-harq``).
   * - HS-3
     - Sum write requests start at HARQ_DST + 64, so about one in four is split at a 4 KB boundary, and the write budget at 9 Gb/s was shown for no write response latency.
     - minor
     - Sum requests end on a 1 KB boundary at the latest, as the source reads do, so none is split. The figure with HARQ is also measured with write responses 200 cycles late.
     - Assertion ``a_sum_aligned`` in ``make formal`` (``harq_wr``), the HARQ unit test (no write across 1 KB, one burst per 1 KB of sums at full rate), ``throughput_harq`` and ``throughput_harq_bresp``.
   * - HS-4
     - After an input failure the specification said the job stops its reads and writes, but groups built before the failure still reach the combiner and issue reads and sum writes.
     - minor
     - The interface bounds what a failing job can still issue, 256 source beats beyond those combined and sums only of positions before the failure.
     - HARQ unit test, phases ``failed jobs stop their source reads`` and ``input failures during slow write-back``.
   * - HS-5
     - The drain count of a cancelled job could be read as every requested beat, which drains the next job's first beats, or as missing a request loaded in the cancel cycle.
     - major
     - The fetcher loads no request for the job in the cancel cycle, and the combiner drains until the beats combined and drained reach the count of requests loaded before it.
     - HARQ unit test, phase ``failed jobs stop their source reads``, where the good job after each failed one is compared with the model.
   * - HS-6
     - A source read error of a beat fetched ahead for the next job could be taken as a failure of the job in the combine stage.
     - minor
     - The error bit travels with the beat, and a job fails when it consumes such a beat.
     - HARQ unit test, directed and random source read errors.
   * - HS-7
     - "Between two results, ahead of the next one" could be read as writing a commit only when a next result arrives, so the last storing job of an engine would never report.
     - major
     - Every pending commit is written whenever the packer is between results, also while idle.
     - Output packer unit test (``make -f dv/unit/packer/packer.mk packer-test``), phases ``late store outcomes`` and ``after reset``, and ``harq_order`` at the top level.
   * - HS-8
     - The wording allowed a full request and a shorter rest both to carry the last flag, so the first would close the outcome before the last sum is answered.
     - minor
     - Only the request that holds the last beat carries the flag, checked by ``a_last_whole``.
     - HARQ unit test, every good storing job, whose outcome is checked against its poisoned lines with no destination write open.
   * - HS-9
     - The interface's commit condition did not exclude a job with a sum write error, which has no output writes.
     - minor
     - The condition also requires that no sum write of the job returned an error.
     - ``harq_dr5`` and ``harq_bus_error``, which check the destination left invalid.
   * - HS-10
     - A job with both flags whose header check fails and whose invalidating header write returns an error had two stated statuses.
     - minor
     - BUS_ERROR decides.
     - HARQ unit test, directed job with VALID clear and a poisoned destination header.
   * - HS-11
     - The order of an earlier job's source data reads and a later job's sum writes to the same buffer was not stated at the ports.
     - minor
     - The interface states that every source read of the earlier job returns before the first sum write of the later job.
     - HARQ unit test, phase ``store to a source being read``, whose AXI monitor fails a write that overlaps an open read.
   * - HS-12
     - Output and HARQ buffers that overlap each other, or HARQ buffers whose ranges overlap under different bases, had no stated outcome, and commits can now follow later outputs.
     - minor
     - You must not submit such buffers, and the outcome is undefined.
     - Quick test ``hs12_overlap``: jobs with overlapping output and HARQ buffers each complete once within the latency bound, and clean jobs match the model afterwards. Memory contents are not checked, as the outcome is undefined.

Review of the common stream matcher
-----------------------------------

The change folds the two stream matchers into one, with a registered ready and a beat stage, and states the timeout cycle once for both streams. The review read only the requirements and the changed specification. Rows MR-1, MR-4 and MR-6 are wording faults of the microarchitecture's ready rule, which the RTL does not share: it holds ``s_tready`` low while the second register holds a beat and while an idle cycle is owed behind a waiting beat, as three assertions check. The other rows were then worked through against the RTL, each with a directed test. MR-3 changed the check word, and the others changed only the text.

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 22 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - MR-1
     - The ready rule lowered ``s_tready`` for one cycle after the second register was written, so a beat could be taken with both registers full while a beat is classified again or the output is held.
     - major
     - The microarchitecture now states the rule of the RTL: ready is low in every cycle in which the second register holds a beat.
     - Assertions ``a_no_overrun`` and ``a_second_behind_front`` in every rate-recovery, encoder and top-level test, and the label and held-output phases of the rate-recovery unit test.
   * - MR-2
     - An owed idle cycle and a new idle cycle in one cycle could step the timer past INPUT_TIMEOUT without the equality flag firing, so the head would never time out.
     - major
     - Not a fault of the RTL. One event is classified per cycle, so the timer steps by at most one, and the limit flag compares with greater-or-equal. The microarchitecture states this and the one-cycle lag of an owed cycle.
     - ``make formal`` (``stream_match``), and the rate-recovery unit phase ``timeout with held output``: beats after INPUT_TIMEOUT - 1 and INPUT_TIMEOUT counted cycles at INPUT_TIMEOUT = 1, 2, 3 and 7 with the group output held, good before and INPUT_TIMEOUT at the limit.
   * - MR-3
     - A request ID is eight bits, so 256 requests after a request failed a late packet for it carries the same TUSER as a new request and is taken as its input.
     - major
     - A 16-bit request number, whose low byte is the ID and whose high byte enters the check word. An ID comes back after 256 requests with another check word, so the late packet is drained. ID and check word repeat after 65,536 requests under one EPOCH, which the interface states as the limit.
     - Rate-recovery unit phase ``request ID reuse``: a packet of a timed-out request, sent when its ID is in use again 256 requests later, is drained, and the new request takes its own packet. The rate-recovery and encoder unit tests and the top-level stream sources check every request's ID and check word against its number.
   * - MR-4
     - One owed-idle flag could lose a second ready cycle without a beat while the front register waits, so the timeout would fire later than the interface counts.
     - minor
     - As MR-1: the RTL holds ready low while an idle cycle is owed behind a waiting beat, so no second such cycle exists. The microarchitecture states it.
     - Assertion ``a_one_idle_owed``, and the held-output timeout corner of the rate-recovery unit test.
   * - MR-5
     - A beat in the last counted cycle that answers a later request or cuts the packet meets the timeout in one classification, and the microarchitecture gives no priority.
     - minor
     - The beat decides, as the interface says. A beat that fails the head with its own status is not a counted event, so the timeout does not fire with it, which the microarchitecture now states.
     - Rate-recovery unit phase ``last counted cycle``: the next request's first beat inside and before the head's packet, in the last counted cycle (INPUT_SHORT, INPUT_LABEL) and one counted cycle later (INPUT_TIMEOUT), the next job good in each case.
   * - MR-6
     - The ready pattern of the interface (reasons) and the microarchitecture (cycles) differed.
     - minor
     - The interface names the two conditions of the RTL.
     - As MR-1.
   * - MR-7
     - A packet that carries every LLR without TLAST and then ends by a TUSER change, or by a TLAST beat with no TKEEP bit set, has no stated status.
     - minor
     - Both end with INPUT_SHORT, because the packet did not end on its last LLR, as the RTL did. The interface states it for both streams.
     - Rate-recovery unit phase ``every LLR without TLAST`` (a TUSER change and an empty TLAST beat) and encoder unit phase ``end without TLAST and long packets``.
   * - MR-8
     - The INPUT_LONG beat of the bit stream could be read as a data item written at row K/64 of the job's buffer.
     - minor
     - The beat that gives INPUT_LONG is a failure item without data and is never written. The microarchitecture states it.
     - Encoder unit phase ``end without TLAST and long packets`` at K up to 8,192, with every buffer write checked against its job's rows, and assertions ``a_data_in_length`` and ``a_row_no_wrap``.

Review of the dispatch pipeline, the request number and the aligned sum writes
------------------------------------------------------------------------------

Three changes were reviewed together from the requirements and the changed specification alone: the scheduler reads its RAMs from a registered slot and builds the job a cycle later, the input requests carry a 16-bit request number whose high byte enters the check word, and the HARQ sum writes are aligned to 1 KB. The review worked two STORE jobs to one HARQ_DST back to back, a combining job behind a STORE to its source, the wrap of the request number, and sum regions that start just below a 4 KB boundary, and found them sound. The rows below are what it found otherwise.

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 22 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - SR-1
     - EPOCH was said to keep out every packet sent before a reset. With the request number's high byte in the check word, an old packet of request 0x0103 under EPOCH 0 has the check word of the new request 3 under EPOCH 1, and is taken as its input.
     - major
     - The interface said that the stream sources must be reset with the block and that a new EPOCH alone does not keep every old packet out. An 8-bit check word cannot separate both a new EPOCH and a request 256 later, and the late packet of MR-3 was preferred. The check word was later widened to 16 bits (CW-1 below).
     - As CW-1.
   * - SR-2
     - The dispatch table said that every head takes an engine assignment and a hazard entry in cycle 0. Read literally, a failed decode descriptor would hold an engine entry forever and stop dispatch.
     - major
     - Wording only. The RTL assigns an engine only to a decode job that passed its checks, and adds a STORE job to the hazard table in cycle 1, from the dispatch stage. The table now says so.
     - Quick test ``k_invalid``: eight descriptors that fail K_INVALID ahead of two decode jobs that complete, on the one engine of the reduced configuration.
   * - SR-3
     - A write to INPUT_TIMEOUT while a request is timed has no stated effect at the ports.
     - minor
     - The RTL applies a new value at once, which is sound. The limit is compared greater-or-equal with the count, so a raised value gives the request more time, a value lowered to its count or below fails the job with its next counted cycle, and no count passes the value in force. The interface now states the cycle from which a written value is in force and that the request keeps the cycles it has counted (section Input timeout).
     - Rate-recovery unit phase ``timeout write`` (``make -f dv/unit/rate_rec/rate_rec.mk rate-rec-test``): the value raised in the last counted cycle of the old one and one cycle too late, and lowered below and above the count, each with the first beat in the last cycle that meets the limit and one cycle later. Host register unit phase ``INPUT_TIMEOUT writes`` (``make -f dv/unit/host/host.mk host-test``), with a check in every cycle that the register output moves only in the first cycle of its write response. Quick test ``sr3_timeout_write``: INPUT_TIMEOUT lowered below and above the count of an unanswered LLR request, raised before a late packet, and lowered below the count of an unanswered bit request.
   * - SR-4
     - The interface did not say which EPOCH value the check word takes, and it is stored when the job is taken, some requests before the request is offered.
     - minor
     - The interface now says that the check word takes EPOCH when the job enters the request table, and that EPOCH should change only while no request waits to be issued.
     - Quick test ``sr4_epoch``: EPOCH changed with no request waiting and while an LLR and a bit request are offered and held. A packet with the other EPOCH's check word is drained and counted ahead of each job's own packet.
   * - SR-5
     - Whether the rest of a packet after INPUT_LONG counts in DROP_COUNT is not stated.
     - minor
     - The RTL counts a drained packet at its first beat only, and a packet that started as a job's input is not counted, so the rest after INPUT_LONG is drained without a count. The interface now states that DROP_COUNT counts packets and that this rest is not counted (section Input requests and the LLR stream).
     - Rate-recovery unit phase ``rest after INPUT_LONG`` (``rate-rec-test``): rests of six and of eight beats, the second across a timeout of the next request, count nothing, and a five-beat packet of an unknown ID counts once. Quick test ``sr5_long_rest``: INPUT_LONG on both streams, with the extra value in the TLAST beat, on a beat of its own and with beats behind it, counts nothing. A rest that covers the next request's timeout fails that request, and its late packet counts once.
   * - SR-6
     - The last LLR on a beat without TLAST, followed by no beat at all, could be read as INPUT_SHORT from the status table.
     - minor
     - The input list now gives INPUT_TIMEOUT for this case.
     - Quick test ``match_packet_end``: a packet that carries every LLR without TLAST and then stops ends in INPUT_TIMEOUT.
   * - SR-7
     - A failed descriptor's report may be taken in cycle 2, when its reorder entry's descriptor fields are written, so one entry could see two writes in a cycle.
     - minor
     - No change to the logic. The descriptor fields and the report are kept in two RAMs with their own write ports, and a report is written in the cycle after the arbiter takes it, so a report taken in cycle 2 is written in cycle 3, after the fields. The microarchitecture states the rule (section Scheduler), and the assertion ``a_fields_before_report`` of ``alf_sched_cpl`` checks it. The completion unit proof assumes that the two writes never meet on one entry, which the assertion now checks in every simulation.
     - Scheduler unit case ``failed descriptors reported in dispatch cycle 2`` (``make -f dv/unit/sched/sched.mk sched-test``): six descriptors that fail their checks (BUS_ERROR, DESC_INVALID, K_INVALID and three PSET_INVALID cases) with no other report pending, all six reports taken in cycle 2, and twelve failures among good jobs, with every record equal to the expected one. The assertion runs in every scheduler and top-level test.
   * - SR-8
     - The condition under which the 9 Gb/s figure with HARQ holds (write responses returned at once) was removed from the text.
     - minor
     - The measured figures with late write responses are given in the README and the Known issues document.
     - ``throughput_harq_bresp`` in ``make -f dv/tb/tb.mk tb-ship-harq``.
   * - SR-9
     - The destination header states after a failure left out a reset before the invalidating write, which keeps the previous header, possibly valid.
     - minor
     - The interface now includes that case.
     - Quick test ``sr9_reset_store``: resets while the invalidating header write of store-only and combine-and-store jobs is held on AW or W. The destinations keep their valid commits and the source its contents, and both commits are combined again afterwards.

Review of the dispatch-stage HARQ add
-------------------------------------

The scheduler now adds a STORE job to the HARQ hazard table in cycle 1 from the dispatch stage, and registers the hold of each queue head from the previous cycle's compare. The review read only the requirements and the changed specification, and worked two STORE jobs to one HARQ_DST two to four cycles apart in different queues and back to back in one queue, a combining job two cycles after a STORE to its source, a table filling at the add, a release in the cycle of an add, a reset between dispatch and add, and four HARQ heads at once, and found them sound. The rows below are what it found otherwise.

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 22 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - SD-1
     - The hold rule named no exception for a descriptor that failed its checks, so a failed descriptor with HARQ_STORE to the buffer of a STORE job in flight would wait for that job's report and could miss its completion-latency bound.
     - major
     - Wording. The RTL lets a failed head leave through the report path whatever its HARQ flags, and adds only dispatched decode jobs that passed their checks to the table (assertion ``a_add_follows_store``). The interface and the Microarchitecture document now say so.
     - Scheduler unit case ``failed descriptors on a buffer being stored``: four descriptors that fail K_INVALID or DESC_INVALID and store to or combine from the buffer of a STORE job whose report is held for 3,000 cycles each complete within 200 cycles of their read data, and a good job combining from that buffer waits for the report (``make -f dv/unit/sched/sched.mk sched-test``).
   * - SD-2
     - The text did not say how a head that becomes checked at the front of an empty queue is compared before it leaves.
     - minor
     - Wording. A slot's HARQ fields are written at its fetch, before its check starts, so a head still being checked at the front already shows its flags and is held in its first checked cycle. The Microarchitecture document now says so.
     - Scheduler unit cases ``HARQ heads arriving around a STORE dispatch`` and ``STORE heads arriving as the HARQ table fills``, and the dispatch assertion ``a_take_clear``, which checks every dispatched head against the table and the entry being added.
   * - SD-3
     - The table entry was said to hold from the cycle after the dispatch, but the entry written in cycle 1 is seen by the compare only from cycle 2.
     - minor
     - Wording. The add term of the hold covers cycle 1, and the text now gives cycle 2.
     - Assertion ``a_take_clear`` in every scheduler and top-level test.
   * - SD-4
     - A HARQ head is held in the second cycle after any STORE dispatch, whatever its buffers, so a lower-priority queue can dispatch before it although both look ready at the ports.
     - minor
     - Kept, because the hold is taken from a register. The interface now states the exception under Where requests meet.
     - No directed test.

Review of the HARQ input slice parts
------------------------------------

The HARQ combiner's two-entry input slice was split into 18 two-entry FIFO parts with pointers of their own, and its beat register into eight one-hot copies, with every port and cycle unchanged. The review read only the requirements and the changed specification, and worked a full slice whose head is taken in the same cycle, output stalls of one and many cycles, a combining job followed by one without HARQ flags, a reset in mid-group, a job cancelled in mid-stream and the first beat after an idle period. The rows below are what it found otherwise.

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 22 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - HQ-1
     - The text said that a part's entry is written on the input valid alone. Read literally, a full part would overwrite its head when a group of the next job arrives at full rate behind a combining group, which mixes the flags of two jobs and loses one group.
     - major
     - Wording. A part writes an entry only when the input is valid and its own count shows room, and the assertion ``a_parts_handshake`` keeps every part's ready equal. The Microarchitecture and the Synthesis and timing documents now say so.
     - HARQ unit test phases ``full rate`` and ``random``, where every sum is compared with the model, and the assertions ``a_no_overflow`` of every part and ``a_parts_handshake`` (``make -f dv/unit/harq/harq.mk harq-test``).
   * - HQ-2
     - The beat copies were described only as rotating, without their value at reset or after a dropped group, so a copy could stay at beat 1 or 2 into the next job.
     - minor
     - Wording. Every copy resets to beat 0 and returns to beat 0 with the counter, which ``a_beat_copy`` checks in every cycle.
     - HARQ unit test phase ``failed jobs stop their source reads``, where the good job after each failed one is compared with the model, and the assertion ``a_beat_copy``.
   * - HQ-3
     - Two sentences kept the words of the register slice (the input queue's write rule and which flip-flops the ready moves).
     - minor
     - Wording only, corrected in both documents.
     - No test, as no behaviour changed.

Review of repetition
--------------------

Before repetition and compressed HARQ storage were designed, their plan was reviewed by a reviewer who had only the requirements, the plan and the released interface specification. The rows below are its findings on repetition, and its finding on compressed storage, LW-2, is in section Review of compressed HARQ storage. The plan said that the excused beats of a late packet do not count toward the oldest request's timeout. Read that way, the gaps inside a late packet sent at 30 % of the stream rate would still be counted and would fail the next job, so this specification restarts the count on each excused beat instead, as a beat of the request's own packet does.

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 22 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - LW-1
     - REP = 4 at K = 8,192. A request times out, its 1,536-beat packet arrives afterwards and is drained, and every drained beat counts toward the next request's timeout, so that one fails too. With a source at 30 % of the stream rate every later job fails for as long as traffic continues.
     - major
     - The stream matcher keeps the last four requests that failed with INPUT_TIMEOUT or INPUT_LABEL. A packet that matches one is drained and counted, and each of its first planned-length beats restarts the oldest request's count (Interface, section Late packets). INPUT_TIMEOUT is stated against the longest gap of the source. The rule holds on both streams.
     - Top-level tests ``rep_late``, ``rep_late_label`` and ``rep_late_bits``. Rate recovery unit test, late-packet cases (``make -f dv/unit/rate_rec/rate_rec.mk rate-rec-test``). Proof task ``late`` of the stream matcher (``make formal``).
   * - LW-3
     - Firmware lowers LLR_SCALE with REP. A REP = 1 transmission at scale 16 combined with a REP = 4 one at scale 4 weighs the second as one copy instead of four, and small sums round to 0.
     - medium
     - LLR_SCALE is a scale per LLR and stays the same for every transmission of a HARQ process (Code and fixed-point algorithm document, section Rate recovery).
     - Top-level test ``rep_harq_scale``. The ``make fer`` point of a REP = 1 and a REP = 4 transmission combined at one scale.
   * - LW-4
     - The encoder's 12 Gb/s target at K = 8,192 cannot be met at REP = 2 on the 1/3 masks (11.4 Gb/s) or at any rate below 0.176, because the 128-bit coded stream carries 68.2 Gb/s times R.
     - low
     - Listed in the Known issues document as a target not met at those rates. The figures at R = 1/3 and 8/9 stay as measured.
     - Top-level test ``enc_throughput_rep`` and the throughput cases of the encoder unit test (``make -f dv/unit/enc/enc.mk enc-test``).

Review of the late-packet rule
------------------------------

The late-packet rule of the stream matcher changed its schedule, so it was reviewed in the same way, from the requirements and the changed specification alone. The review worked a late packet whose first beat meets a request handshake, a timeout of the oldest request or a new INPUT_LABEL failure, a full table, an entry evicted in mid-packet, late packets that end short or run long or change TUSER, a change of INPUT_TIMEOUT while a late packet drains, a reset in mid-packet, the wrap of the ID, the bit stream and both streams dropping in one cycle, and found them sound. The rows below are what it found otherwise.

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 22 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - LP-1
     - The reference point of a request that times out did not include the excused beats of a late packet, so a request held back by a 1,536-beat late packet at 30 % of the stream rate, whose own packet never comes, could complete more than 1,100 cycles after its stated bound.
     - major
     - The timeout candidate of the completion latency rule now runs from the last excused beat taken while the request was the oldest (Interface, section Completion latency), and the worst hold is stated in section Late packets.
     - The latency check of every top-level test and of the campaign, which records every excused beat (``make -f dv/tb/tb.mk tb-campaign``).
   * - LP-2
     - The rest of a packet after INPUT_LONG, or after a cut by another TUSER, is not excused. A source that sends a REP = 4 packet for a REP = 1 rate entry makes the next request time out although its own packet follows at once.
     - minor
     - No change. Such a source sends more LLRs than its request plans, which the interface now forbids, and excusing the rest would let a source that never stops hold the next request for a whole packet of the largest length. Listed in the Known issues document.
     - Top-level test ``rep_short_long`` (INPUT_LONG with repetition, next job good with a source at full rate).
   * - LP-3
     - After a fade in which five or more requests of a stream time out, the first of them has left the four-entry table. Its packet is then counted, the next request times out, and at 30 % of the stream rate the source never catches up, so every later job fails INPUT_TIMEOUT while jobs keep coming.
     - major
     - The four entries of the plan are kept. The interface states the limit and asks you to reset the source with the block, or to stop issuing jobs on the stream until the source has sent its backlog, when more than four requests of a stream fail in a row. Listed in the Known issues document.
     - Rate recovery unit test, late-packet case of a fifth failure evicting the oldest entry.
   * - LP-4
     - The reviewed text of the encoder packed up to 96 mother bits per chunk into a 256-bit accumulator with no repetition, so REP = 2 would overflow it.
     - major
     - The reviewed text predates the encoder's part of the change. The repeater sits behind the coded-stream queue, so pass 2 and its accumulator are unchanged, and the queue holds the repeated length of each beat (Microarchitecture, section Encoder).
     - Encoder unit test at every REP with backpressure (``make -f dv/unit/enc/enc.mk enc-test``) and top-level test ``rep_closed_loop``.
   * - LP-5
     - Section Input timeout still said that a beat of any drained packet does not stop the count, and a packet was said to end with a timeout, so a late packet with a long gap could be read as two packets.
     - minor
     - Wording. Input timeout names the excused beats as the exception, and section Late packets says that a drained packet, late or not, never ends with a timeout.
     - No test, as no behaviour changed.
   * - LP-6
     - The text gave the repetition of the check word after 65,536 requests as the reason that a beat of an outstanding request is never taken as late, which fails after a change of EPOCH.
     - minor
     - Wording. The reason is that the outstanding requests are matched first, which the matcher proof checks.
     - Proof task ``late`` of the stream matcher (``make formal``).

Review of compressed HARQ storage
---------------------------------

Row LW-2 comes from the review of the plan. The changed specification (the 4-bit format, the rounding and its dither, and the combiner's half-beat source, quantize stage and drain rule) was then reviewed from the requirements and that specification alone. The review worked conversions in both directions at K = 128 and 8,192, failures in either half of a 4-bit beat, back-to-back jobs of different source formats, the prefetch and 1 KB rules at many bases, FORMAT 2 and 3 beside other header faults, every sum at every dither value, a reset during a 4-bit write-back, and the 9 Gb/s and latency budgets, and found them sound. CH-1 to CH-4 are what it found otherwise.

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 22 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - LW-2
     - 4-bit storage with nearest-level rounding and levels up to 31. Chase transmissions of +2 each freeze the stored value at 6, and three transmissions of +20 stored as 31 followed by a saturated -31 give the decoder 0 instead of +29.
     - medium
     - The levels reach 56, and a sum between two levels is rounded up or down against a 4-bit dither of the value index and COUNT, so the stored value is unbiased on average and bit-exact in the model (Code and fixed-point algorithm, section HARQ storage).
     - Quantizer sweep of the HARQ unit test, every sum from -127 to 127 at every dither value against the model (``make -f dv/unit/harq/harq.mk harq-test``). Model self test of the rounding. Top-level test ``harq4_levels``. The storage points of ``make fer``.
   * - CH-1
     - The COUNT term of the dither was c[3:0] xor c[7:4], which gives the same dither at COUNT 127 and 128, so a value could round the same way in two transmissions in a row. Its bit 3 also stays 0 for COUNT 1 to 7.
     - minor
     - The COUNT term is the bit-reversed sum (c[3:0] + c[7:4]) mod 16, which changes at every step of COUNT up to 255. The specification states that the dither is fixed once COUNT has saturated at 255.
     - Model self test, the dither of a value changes at every COUNT step (``make -f dv/model/model.mk model-test``). Quantizer sweep of the HARQ unit test.
   * - CH-2
     - With a quantize stage between the combine step and the write buffer, the last beat of a storing job enters the write buffer a cycle after its last combine cycle. An end mark that issued the flagged request at once would issue it ahead of its data, or size it from the beats already in the buffer and leave the last beat unwritten under a committed header.
     - minor
     - The last request of a good job is flushed only when the quantize stage is empty (Microarchitecture, section Quantize stage), and the flagged request holds the job's last beat in either format.
     - Assertions ``a_last_whole`` and ``a_good_end_whole``. Formats and conversions, back-to-back formats and full-rate 4-bit phases of the HARQ unit test. Top-level tests ``harq4_chase`` and ``harq_fmt_alternate``.
   * - CH-3
     - The number of source beats that a combining job reads depends on its source header at read time. A buffer given 64 + 3K/2 bytes for 4-bit codes still holds an 8-bit header when the invalidating write of the job that was to rewrite it failed, and a combining job then reads 3K bytes past it, into another job's buffer.
     - minor
     - The interface states that a buffer that may ever hold the 8-bit format must be given 64 + 3K bytes, also while it holds 4-bit codes (Interface, section HARQ buffers).
     - No test, as no behaviour changed. The top-level memory model sizes every buffer by its format and fails any access past the end.
   * - CH-4
     - The text did not say how the source format reaches the fetcher and the combine stage. A conversion job that took the destination's HARQ_FMT as the source format would wait for source beats that are never read, or take the next job's beats.
     - minor
     - The header stage writes the source header's FORMAT into the job as ``harq_src_fmt``, and the fetcher, the combine stage and the cancel count use it (Microarchitecture, section HARQ combiner).
     - Assertions ``a_good_source_used`` and ``a_src_bound``. Back-to-back formats and conversions of the HARQ unit test. Top-level tests ``harq_fmt_alternate`` and ``harq_fmt_mixed``, and the campaign's format draws.

Review of the duo-binary mode
-----------------------------

Rows DB-1 to DB-5 come from the review of the plan. The specification of the mode (the CODE field, the code, the couple interleaver and its rules, the windows, the symbol decoder, the radix-4 wiring and the fixed-point bounds) was then reviewed from the requirements and that specification alone. The review recomputed the trellis, the circulation table, the relabeling and the path table, the window rule for every K at 4 and 32 lanes, the interleaver rules against an exhaustive bijection test, the half-iteration table with a decoder written from the text alone, the spread bounds with all-saturated inputs, the status order of the checks and the decode bounds, and found them sound. DS-1 to DS-4 are what it found otherwise.

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 22 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DB-1
     - Duo-binary K = 4,224 has W = 66 at 32 windows, so 16 windows would give W = 132 couples, beyond the 64-row per-window memories. At K = 3,968 and 16 iterations the block takes 4,776 cycles while a T(K, I) with the binary W says 2,792, so the lead-time rule over-assigns the engine. A loader that lays K = 1,152 out as 32 windows of 18 rows while the engine reads 16 of 36 decodes garbage.
     - high
     - 16 windows only for odd multiples of 128 from 1,152 to 3,968 with 32 lanes. A duo-binary K that is an odd multiple of 128 above 4,096 fails K_INVALID. M and W are in the job context, and the loader, the engine, the natural-order reader, the address generator's setup, T(K, I) and the lead-time rule use them (Code and fixed-point algorithm, section Duo-binary mode, and Interface, sections Descriptor checks and Dispatch).
     - Engine test at 32 lanes, duo-binary K = 1,152 and 3,968 on 16 windows bit-exact (``make -f dv/unit/engine/engine.mk engine-test-32``). Loader test at M = 16. Checker test of M, W and the bound 4,776 at K = 3,968 (``make -f dv/unit/sched/sched.mk sched-test``). Top-level tests ``duo_closed_loop`` and ``duo_checks`` (K = 4,224 and 7,808 in the shipped configuration), ``throughput_duo_1152``, and the shipped campaign with duo-binary K = 3,968 at 16 iterations.
   * - DB-2
     - The relabeling matches the wiring of the radix-4 trellis but not the labels of its edges. With only the branch metrics rerouted, the maximum for symbol 00 mixes 00 and 11 edges, and every symbol value and hard decision is wrong.
     - high
     - The lane chooses a branch metric per path by the mode, and both LLR units form four symbol maxima with a mode-selected grouping of the 32 paths, outside the loop and with equal latency. No relabeling maps the 16 binary branches one to one onto the duo-binary ones, so the choice is per path (Code and fixed-point algorithm, section Radix-4 wiring).
     - Lane test in duo-binary mode, every path metric, symbol value, extrinsic and hard decision of every step against the model (``make -f dv/unit/lane/lane.mk lane-test``).
   * - DB-3
     - CODE = 1, K = 1,024, P = 1, S = (0, 0, 2, 2). All S are even, so the two couples of a cycle never share a class memory and the run-time detector never fires, but the permutation is no bijection: couples 2 and 3 mod 4 are never visited in D2, their decisions are never written, and a job with CRC length 0 completes NO_CRC with the previous block's bits.
     - high
     - For CODE = 1 the checker tests the mod-4 rule and the parity rule on the set snapshot and fails the job with ILV_COLLISION before it uses an engine or issues a request. The run-time detector stays as a backstop.
     - Checker test of every duo-binary rule and the status order. Top-level test ``duo_checks``: that set with CRC length 0 and 16 right after another block, decode and encode, ILV_COLLISION with no output and the destination header untouched.
   * - DB-4
     - A natural couple (A, B) = (1, 0) read as an even interleaved couple is symbol 01 to D2, which decides 01 and stores A = 0, B = 1: about K/4 bit errors on random data and every block CRC_FAIL.
     - medium
     - The swap is applied to the hard-decision write and to its stable compare.
     - Engine tests, every decision written in every half-iteration against the model. Top-level test ``duo_closed_loop``, noiseless blocks with a CRC end OK with exact bits.
   * - DB-5
     - A warm-up of 16 couples takes 16 cycles, so K = 8,192 at 6 iterations takes 1,960 cycles, 8.9 Gb/s for four engines, and exceeds the W + 24 half-iteration bound.
     - medium
     - The duo-binary warm-up is 8 couples, the same 16 bits as the binary one, in the specification and the model, and the fixed-point loss is measured with it.
     - Engine test at 32 lanes, every half-iteration within W + 24 cycles in both modes. Top-level test ``throughput_duo`` against 9 Gb/s.
   * - DS-1
     - The K rule said a K is rejected when the halved M exceeds the window limit of 128 couples, but M is a window count and 16 never exceeds 128, so read literally no K is rejected.
     - low
     - The rule names the window W = K/(2M) after halving (Code and fixed-point algorithm, section Duo-binary mode, Windows).
     - Model self test of the K rule against the interface rule for every multiple of 128 at 4, 16 and 32 lanes. Checker test of the K rule.
   * - DS-2
     - CODE = 1, K = 128, P = 2, S = (0, 1, 1, 0) passes the mod-4 and parity rules but P is not coprime with K/2. The algorithm text gave ILV_COLLISION for the bijection rule and the interface gave PSET_INVALID.
     - low
     - The algorithm text gives ILV_COLLISION for the mod-4 and parity rules only, and P is tested with the parameter-set checks (PSET_INVALID).
     - Checker test of the status order: a duo-binary set with an even P gives PSET_INVALID, also where its S fails the mod-4 rule (``make -f dv/unit/sched/sched.mk sched-test``).
   * - DS-3
     - The reason for the parity rule pointed to a text that said neither which two couples a lane touches in one cycle nor what a duo-binary class is, so the rule could not be checked from the specification. P = 1, S = (0, 0, 1, 3) is a bijection that the rule rejects.
     - low
     - The interleaver section states that a lane touches couples x and W-1-x in every cycle, warm-up included, that the duo-binary classes are the couple parities, and why the rule is exactly the condition for different classes.
     - Interleaver unit test, every duo-binary address set checked and the collision flag raised for sets that fail the parity rule (``make -f dv/unit/ilv/ilv.mk ilv-test``).
   * - DS-4
     - A duo-binary storing job that fails ILV_COLLISION at the checks makes no HARQ access, so its destination keeps a committed header, while the interface's list of destination states after a failure allowed old contents only after a failed invalidating write or a reset.
     - low
     - The list names a failure at the descriptor checks, among them a duo-binary ILV_COLLISION.
     - Top-level test ``duo_checks``, destination header unchanged after that failure.

The microarchitecture of the mode was reviewed afterwards from the requirements, the specification and the microarchitecture document alone. The review worked binary and duo-binary blocks back to back on one engine, the 16-window sizes through the loader, the channel buffers, the address generator and the boundary ring, the couple addresses of every cycle, the swap on reads, writes and decisions, the lane latencies, the spread proof's induction, the 12-bit packing, the encoder's couple banks, the checker order and the HARQ header CODE, and found them sound. DU-1 and DU-2 are what it found otherwise. Both were faults of the text only: the RTL already did what the fixed text says.

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 22 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DU-1
     - The address generator's text gave the backward pair of duo-binary trackers the same deltas as the forward pair without saying that it subtracts them. Read as an add, at K = 1,152, P = 181, S = (311, 100, 60, 321) the backward tracker goes from couple 40 to couple 482 instead of 174 in its second cycle, a wrong row and rotation.
     - low
     - The text says that the backward pair walks down and subtracts the deltas in the order 2, 1, 0, 3.
     - Interleaver unit test, every duo-binary address set of every D2 cycle against the couple interleaver computed from the specification (``make -f dv/unit/ilv/ilv.mk ilv-test``).
   * - DU-2
     - The first-iteration mask was described for the released 8-bit values. A mask of bits 7:0 only would hand a duo-binary block the high bits of E(10) and E(11) that the previous block left in bits 11:8 of the elements.
     - low
     - The text says that the mask zeroes whole rows of the read network, all 12 bits of every element.
     - Engine tests and the top-level test ``duo_alternate``: duo-binary blocks right after duo-binary blocks on one engine, bit-exact against the model.

Review of the radix-8 recursions
--------------------------------

Rows RX-1 to RX-3 come from the review of the plan, which also confirmed the step counts, the bank bound when 8 divides N, the channel-buffer split, the pairing of the storing and emitting halves through the reuse memory, the 12-bit metric and the exactness of radix-8 Max-Log-MAP at the released boundaries. The specification of the steps (the step kinds, the partition of a triple block, the recursions over a step, the local SOVA in its exact form and its merge order, the bounds, the decode bounds and the mod-4 rule at the checker) was then reviewed from the requirements and that specification alone. The review listed the steps of both recursions for N = 32 to 2,048, checked every boundary and the pairing of the two halves, compared triples, pairs and singles and the local SOVA in the stated order and in random orders with the single-step decoder on 120,000 random, all-saturated and tie-heavy steps and 6,300 windows with 12-bit modulo metrics, searched the bounds exhaustively and by hill climbing, and recomputed the decode bounds, and found them sound. RS-1 to RS-7 are what it found otherwise.

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 22 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - RX-1
     - K = 7,808 (N = 244), P = 59, S = (3, 13, 27, 5) passes the checks, but with N = 4 mod 8 the bank of a D2 offset shifts by 4 at every window wrap, and 4P = N - 8, so one bank takes 12 requests in 8 cycles. Its queue reaches 10 and a read waits 9 cycles (K = 3,200 with P = 73: queue 5, wait 4), so the backstop would fail a legal job with ILV_COLLISION.
     - high
     - Triples only when 8 divides N. Binary blocks with N = 4 mod 8 are pair blocks, whose four positions are distinct mod 8 for any N, with the released cycle counts (Code and fixed-point algorithm, section Radix-8 steps, Step kinds and Bank residues).
     - Engine test at 32 lanes and top-level test ``r8_sizes``: K = 7,808 with P = 59 and K = 3,200 with P = 73 bit-exact with no ILV_COLLISION. The assertion of the bank queue bound waits for the engine's bank queues (Known issues document).
   * - RX-2
     - One pipeline depth for every step kind with a 28-cycle allowance makes a duo-binary K = 8,192 block at 6 iterations take 2,008 cycles, 8.70 Gb/s for four engines against 9, while T(K, I) keeps the released 1,864, and binary blocks at N = 32 take 46 cycles per half-iteration against the released 40.
     - high
     - The pipeline depth is a constant per block by step kind. Pair blocks, binary or duo-binary, keep the bound W + 24, and triple blocks get S + 20 (Code and fixed-point algorithm, section Radix-8 steps, Decode bound).
     - Engine test at 32 lanes, every half-iteration within the bound of its kind per N. Top-level tests ``throughput_duo`` against 9 Gb/s and ``throughput``.
   * - RX-3
     - K = 8,192 with early termination: the natural-order reader needs 128 cycles for the CRC at 64 bits per cycle, but a triple half-iteration takes at most 114, so the CRC of an iteration is not done at the next check and the iterations used differ from the model's.
     - high
     - The natural-order reader and the early-termination CRC take 128 bits per cycle, 64 cycles at K = 8,192.
     - Assertion that the early-termination CRC ends within every half-iteration, in every engine run. Engine test at 32 lanes and top-level test ``r8_et``: K = 8,192 and 7,936 with the CRC passing in the second iteration, iterations used equal to the model's.
   * - RS-1
     - With triples a lane reads three offsets in each recursion, six in all, and the four classes by offset mod 4 of the pair schedule take two of them each in 84 of the 94 cycles at N = 256, whatever the permutation, while the specification said that the mod-4 rule keeps the banks free of conflicts.
     - medium
     - The specification states the eight banks by natural offset mod 8 of triple blocks and proves that the mod-4 rule makes x -> pi(x) mod 8 one to one on the residues mod 8, which bounds each bank at 3 requests per recursion in 8 cycles (section Radix-8 steps, Bank residues). The class memories of four classes serve pair steps only.
     - Model self test of the residue property. The bank schedule of triple blocks waits for the engine's banks (Known issues document).
   * - RS-2
     - An all-erasure triple (every Lu and Lp 0, zero vectors): every merge ties, so the survivor's label is 000 or 111 by the tie rule, and an RTL that takes the hard decision from the survivor's label decides 1 where the specification's L = 0 decides 0.
     - medium
     - The tie rule is fixed (the node with 0 in the merged bit survives), and the hard decision is taken from the sign of L, 1 only when L < 0.
     - Lane step test, tie-heavy and all-zero steps of every kind against the model (``make -f dv/unit/lane/lane.mk lane-step-test``). Engine and top-level all-erasure blocks.
   * - RS-3
     - K = 1,024, P = 2, S = (0, 0, 0, 0) breaks the mod-4 rule and P is not coprime with K. The check order gives PSET_INVALID, but two sentences said that such a job fails with ILV_COLLISION.
     - low
     - Both sentences say that the job fails with the first failing status of the check order, ILV_COLLISION when only the permutation rules fail.
     - Checker test of the status order with a set that fails both (``make -f dv/unit/sched/sched.mk sched-test``). Model self test of ``alf_job_status``.
   * - RS-4
     - The pair blocks at 32 lanes were given as K an odd multiple of 128 from 1,152 to 8,064, but 8,064 = 7 x 1,152 is rejected with K_INVALID, as are 2,688, 4,480 and 6,272.
     - low
     - The range is 1,152 to 7,808, less the multiples of 7.
     - Model self test of the step-kind rule at 32 lanes.
   * - RS-5
     - The completion ring and the HARQ text still listed ILV_COLLISION beside the failures after the checks and allowed partly written data beats for it, which a check failure never causes.
     - low
     - ILV_COLLISION is named among the check statuses, and a job that fails at the checks leaves both buffers as they were.
     - Top-level test ``ilv_binary_check``: no input request, no output and no HARQ write for a binary set that breaks the mod-4 rule, decode and encode.
   * - RS-6
     - The algorithm text gave the triple decode bound (1,408 cycles at K = 8,192, 32 lanes, 6 iterations) while the engines present pairs and take the pair bound (1,864), so a model written from that section alone computes a different remaining time and dispatch.
     - low
     - Both documents say that every block takes the pair bound while the engines present pairs, and the model's bound takes the kind as an argument.
     - Model self test of both bounds, and the scoreboard's latency check with the pair bound in every top-level test.
   * - RS-7
     - "An unbounded reliability held as the largest value" could mean 5,038 or 16,383. A merge cell that applies the rule of Battail to every agreeing bit would add up to 4,914 to 5,038 and wrap in 14 bits.
     - low
     - The unbounded value is 8,191, and the merge order never adds Delta to an unbounded reliability, which the specification now states.
     - Lane step test of every kind on saturated and tie-heavy inputs (``make -f dv/unit/lane/lane.mk lane-step-test``). The soft-output unit holds no unbounded reliability at all: each merge node keeps only the bits that the rounds have separated, so no update can add to one (Microarchitecture document, section SISO lane).

The microarchitecture of the radix-8 lane, the early-termination check at 128 bits per cycle, the checker's mod-4 rule for both codes and the largest LEAD_TIME was reviewed afterwards from the requirements, the specification and the microarchitecture document alone. The review recomputed the masks of every kind, the local SOVA against brute-force Max-Log-MAP for one, two and three trellis steps with and without ties, the widths, the pair half-iteration and the boundary capture with the lane's new latency, the check's busy time against both half-iterations at every K at 4 to 32 lanes, the checker's status order in both codes, and the LEAD_TIME derivation on worked cases, and found them sound. RU-1 to RU-5 are what it found otherwise.

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 22 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - RU-1
     - The text of the early-termination check gave a pair half-iteration as W + 23 cycles (151 at K = 8,192 with 32 lanes) while the engine text and the decode bound give W + 24 (152), so a check written from the table would be one cycle off.
     - low
     - The text gives W + 24 with the breakdown of its 14 cycles of pipeline, and the table 152 and 1,048.
     - Engine tests, every half-iteration against its bound (``make -f dv/unit/engine/engine.mk engine-test engine-test-32``), and the assertion ``a_check_fits``.
   * - RU-2
     - The microarchitecture text named no test that compares triples and singles with the model, and the spread proof section spoke of pairs only, so a soft-output fault on triples (the rule of Battail taking the survivor's reliability) would pass every test it listed.
     - medium
     - The lane step test compares triples, pairs and singles mixed within recursions, and couples, with the model's step functions, and the spread proof takes the step kind free in binary mode.
     - ``make -f dv/unit/lane/lane.mk lane-step-test``. The spread proof with the kind free is not decided yet (Known issues document), and the bounds are asserted in every lane simulation.
   * - RU-3
     - The output stage waits for its grant while an early-termination check reads the hard-decision store, up to K/128 + 6 = 70 cycles per check, and the largest LEAD_TIME has no term for it. With write backpressure timed so that each of the next block's 14 checks (16 iterations) stalls the output of the block before it, the completion bound at the largest LEAD_TIME can be missed by up to 70 cycles per stall, because only the held AXI cycles count as H.
     - low
     - Not fixed in this release. The stall exists since release 1.0, when the check took K/64 + 6 cycles, and the 128-bit reader halves it. The largest LEAD_TIME of the interface leaves this term out, which the Known issues document lists.
     - Known issues document, row Completion latency with a raised LEAD_TIME. No test times the stall.
   * - RU-4
     - The pipeline of 14 cycles had no breakdown, and with the write network after LANE_EXT_LAT of 11 the last D2 decisions are written in the first cycle of the next D1, so a reader of the text could let the early-termination check read stale decisions in that cycle.
     - low
     - The text gives the breakdown and states that the check's first read follows the last D2 write.
     - Assertion ``a_write_not_read`` in every engine run, and the engine and top-level early-termination cases, iterations used equal to the model's.
   * - RU-5
     - The algorithm text gave reliabilities and LLRs one 14-bit width while the microarchitecture gave 13-bit reliabilities, and the soft output's fourth stage named "the middle bit", which a pair does not have.
     - low
     - One width table (reliability 13 bits unsigned, LLR 14 bits signed) and the bit named u_(n-2).
     - Lane step test, the assertion ``a_value_bound`` of the soft-output unit.

Check word across a reset
-------------------------

Finding SR-1 was first answered by asking you to reset the stream sources with the block. The row below gives the full failing case of the 8-bit check word and the change that closes it.

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 22 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - CW-1
     - After reset with EPOCH 0x20, 256 decode jobs of K = 128 complete (requests 0 to 255). The request of job X, number 256, is taken with ID 0x00 and check word 0x7B (0x20 xor bitreverse(0x00) xor 0x01 xor 0x5A), and the LLR source keeps its packet. After a reset, software writes EPOCH 0x21 and submits job Y, whose request 0 gets ID 0x00 and check word 0x21 xor 0x5A = 0x7B. The source sends X's packet and then Y's, and Y completes OK with X's hard decisions, which pass X's CRC. The bit stream shares the matcher and the fault.
     - critical
     - The check word is 16 bits wide, with EPOCH in bits 15:8 and bitreverse(ID) xor (bits 15:8 of N) xor 0x5A in bits 7:0, and TUSER is 24 bits wide on both streams. A request never matches a packet that carries another EPOCH, and under one EPOCH the ID and check word still repeat only after 65,536 requests, so MR-3 holds. Software must write a new EPOCH after every reset and keep the EPOCH rule (Interface, section Reset).
     - Rate-recovery and encoder unit phases ``reset with a held packet of an earlier epoch``: request 256 is taken with ID 0 and its packet held over a reset, and the new EPOCH gives the first request after reset the same ID and the same 8-bit folded word. The held packet, as long as the new job's own, must be drained and counted once, and the new job must take its own packet. Both phases fail on the former 8-bit check word. At the top level, ``sr1_reset_epoch`` and ``sr1_reset_epoch_bits`` run the case above on the LLR stream and on the bit stream, with the source keeping its packet over the reset, and fail on a copy of the design with the former check word (job Y decoded job X's block, or sent coded beats unlike its model).

Review of the check word and the reset release
----------------------------------------------

The 16-bit check word and the release stage of every unit were reviewed from the requirements and the changed specification alone. The review worked the failing case of CW-1, resets with requests outstanding and late packets kept, EPOCH changes with and without a reset, the wrap of the request number and an access on every port in the first cycle after the release. Every finding below changed only the text of the specification.

.. list-table::
   :header-rows: 1
   :widths: 8 42 8 22 20

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - RC-1
     - After a reset, software writes a new EPOCH 0x21 as the Reset text asked, issues two requests, and then returns to EPOCH 0x20, the value before the reset, while no request waits. The source, not reset, still holds the packet of the old request 3 (0x209A03), which the new request 3 then matches, so new requests 0 to 2 fail with INPUT_LABEL and job 3 decodes the old job's LLRs.
     - high
     - The EPOCH rule binds every write: an EPOCH must differ from that of every request whose packet can still arrive, so a value carried before a reset is not written again until the sources have been reset.
     - Interface, section Reset. ``sr1_reset_epoch`` and ``sr1_reset_epoch_bits`` at the top level and the unit phases of CW-1 check the rule kept. Breaking it gives the stated collision, which no test exercises.
   * - RC-2
     - The Reset text said that the stream sources need not be reset. A source that still owes 20 packets of 384 beats drains them against the new requests' timeouts, because reset empties the late-packet table, so the first new requests fail with INPUT_TIMEOUT, and with REP = 4 more than four fail and the late-packet table overflows.
     - medium
     - The text asks you to reset the stream sources with the block again, and states that an unreset source cannot feed a new job but can fail new requests by timeout.
     - Interface, section Reset. Known issues document, row Unreset stream sources after a reset. No test times the drain.
   * - RC-3
     - EPOCH has 256 values. A count of resets used as EPOCH wraps after 256 resets without a source reset, and the rule then has no value left.
     - medium
     - The text states that a source must be reset at least once every 256 changes of EPOCH.
     - Interface, section Reset. No test.
   * - RC-4
     - Software that does not write EPOCH after a reset uses 0 in every run, and a held packet of an old request is taken by the new request with the same number. The specification gave no outcome.
     - medium
     - The outcome is stated. No hardware guard is added: a flag that blocks a queue until EPOCH is written would change the register map, and the rule is one of software, as before the change.
     - Interface, section Reset. Known issues document, row Unreset stream sources after a reset.
   * - RC-5
     - The bound of 65,536 requests was phrased per EPOCH. A request that fails under E1, 65,530 requests under E2 and a return to E1 give a request with the failed one's ID and check word after only six requests under E1.
     - low
     - The bound counts the requests of the stream under any EPOCH.
     - Interface, section Input requests and the LLR stream. ``match_id_reuse`` and ``match_id_wrap`` check reuse under one EPOCH.
   * - RC-6
     - The interface said that DROP_COUNT advances at the first beat of a drained packet, while the matcher counts it after the beat's classification, one cycle later or more. A clear in between gave 0 by one document and 1 by the other.
     - medium
     - The interface states that a read or a clear accepted between the handshake of the first beat and its classification may see the count before or after that packet.
     - Interface, section Input requests and the LLR stream. The drop tests read DROP_COUNT after the stream is idle (``drop_both``, ``match_id_reuse``, ``sr1_reset_epoch``).
   * - RC-7
     - The cycle from which an EPOCH write is in force was not stated, so the check word of a job taken into the request table in that cycle could not be predicted.
     - low
     - A job that enters the table in that cycle may take either value.
     - Interface, section Input requests and the LLR stream. ``sr4_epoch`` changes EPOCH while no request waits.
   * - RC-8
     - The test plan still checked a release of two clock edges, and the Known issues document still listed the stale packets and asked for a source reset.
     - low
     - The port monitor checks three edges, and the stale-packet row is gone.
     - Top-level port monitor in every top-level test.
   * - RC-9
     - The microarchitecture still gave the late-packet compare as 16 bits wide. Left without the EPOCH byte, it would take a packet of another EPOCH as the late packet of a kept request.
     - low
     - The text gives one 24-bit compare per entry, and a repeated TUSER only after 65,536 requests.
     - Rate-recovery unit phases of late packets and of CW-1, and the matcher proofs of ``make formal``, which keep the whole TUSER.
   * - RC-10
     - ``s_tready`` is a register, so it is still low in the first cycle after the release, which the list of its low cycles left out. When ``rst_n`` rises close to an edge, the synchronizer takes one edge more.
     - low
     - The Reset section gives at least three edges, and the stream section lists the first cycle after reset among the low cycles of ``s_tready``.
     - ``reset_traffic``, ``enc_reset`` and ``harq_reset`` offer a beat from the first cycle after reset and wait for its handshake.
   * - RC-11
     - A request valid falls with reset without a handshake, and a coded block cut by reset has no TLAST, so an unreset sink joins it to the next block.
     - low
     - The Reset section states both and asks for the coded-stream sink to be reset with the block.
     - Interface, section Reset. ``enc_reset`` abandons the coded-stream sink's open block with the block's reset.
